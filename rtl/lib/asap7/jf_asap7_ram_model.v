// ============================================================================
// jf_asap7_ram_model.v : simulation model of ASAP7 fakeram7 macros
// ============================================================================

module jf_asap7_ram_model #(
    parameter WORDS  = 256,
    parameter BITS   = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [  BITS-1:0] wd_in,
    output reg [  BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORDS-1];

  // Output changes on a read only and holds through writes
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
