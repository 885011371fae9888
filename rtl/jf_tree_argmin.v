// ============================================================================
// jf_tree_argmin.v : smallest subtree counter of one node
// ============================================================================

module jf_tree_argmin #(
    parameter WAYS  = 4,
    parameter TAG_W = 2,
    parameter CNT_W = 8
) (
    count,
    win,
    win_index
);

  // verilog_format: off
  input  wire [WAYS*CNT_W-1:0] count;
  output reg  [      WAYS-1:0] win;
  output reg  [     TAG_W-1:0] win_index;
  // verilog_format: on

  integer i;
  integer j;

  // Ties go to the lowest child
  always @* begin
    win       = {WAYS{1'b1}};
    win_index = {TAG_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      for (j = 0; j < WAYS; j = j + 1) begin
        if (j < i && count[i*CNT_W+:CNT_W] >= count[j*CNT_W+:CNT_W]) begin
          win[i] = 1'b0;
        end
        if (j > i && count[i*CNT_W+:CNT_W] > count[j*CNT_W+:CNT_W]) begin
          win[i] = 1'b0;
        end
      end
    end
    for (i = 0; i < WAYS; i = i + 1) begin
      if (win[i]) begin
        win_index = win_index | i[TAG_W-1:0];
      end
    end
  end

endmodule
