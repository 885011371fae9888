// ============================================================================
// jf_fifo.v : flip-flop FIFO with first-word fall-through
// ============================================================================

module jf_fifo #(
    parameter integer DEPTH = 8,
    parameter integer AW    = 3,
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             empty,
    output wire             full,
    output wire [AW:0]      count
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [AW-1:0]    wr_ptr;
  reg [AW-1:0]    rd_ptr;
  reg [AW:0]      level;

  wire do_write = wr_en && (!full || rd_en);
  wire do_read  = rd_en && !empty;

  assign rd_data = mem[rd_ptr];
  assign empty   = (level == {(AW + 1) {1'b0}});
  assign full    = (level == DEPTH[AW:0]);
  assign count   = level;

  // Storage
  always @(posedge clk) begin
    if (do_write) begin
      mem[wr_ptr] <= wr_data;
    end
  end

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      level  <= {(AW + 1) {1'b0}};
    end else begin
      if (do_write) begin
        wr_ptr <= (wr_ptr == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : wr_ptr + 1'b1;
      end
      if (do_read) begin
        rd_ptr <= (rd_ptr == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : rd_ptr + 1'b1;
      end
      level <= level + {{AW{1'b0}}, do_write} - {{AW{1'b0}}, do_read};
    end
  end

endmodule
