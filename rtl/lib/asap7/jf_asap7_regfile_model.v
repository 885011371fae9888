// ============================================================================
// jf_asap7_regfile_model.v : simulation model of ASAP7 fakeregfile macros
// ============================================================================

module jf_asap7_regfile_model #(
    parameter WORDS  = 128,
    parameter BITS   = 64,
    parameter ADDR_W = 7
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [  BITS-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [  BITS-1:0] wdata_in,
    input      [  BITS-1:0] wmask_in
);

  reg [BITS-1:0] mem[0:WORDS-1];

  // Write port, bits with a set mask bit are written
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port, old word on a same-address write, output held while idle
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
