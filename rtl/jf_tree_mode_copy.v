// ============================================================================
// jf_tree_mode_copy.v : one level's copy of the SP mode
// ============================================================================

module jf_tree_mode_copy (
    clk,
    rst_n,
    sp_mode,
    sp_mode_q
);

  // verilog_format: off
  input  wire clk;
  input  wire rst_n;
  input  wire sp_mode;
  output reg  sp_mode_q;
  // verilog_format: on

  // Every instance holds the same value, so keep stops synthesis from merging
  // the copies back into one register that drives the whole tree.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_mode_q <= 1'b0;
    end else begin
      sp_mode_q <= sp_mode;
    end
  end

endmodule
