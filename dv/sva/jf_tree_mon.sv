// ============================================================================
// jf_tree_mon.sv : tree operation monitor feeding the reference model
// ============================================================================

module jf_tree_mon (
    clk,
    rst_n,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_op_clamp,
    tree_pop_entry,
    tree_issue_kind,
    tree_issue_node
);
  `include "jf_params.vh"
  `include "jf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tree_op_valid;
  input logic tree_op_ready;
  input logic [JF_OP_W-1:0] tree_op_kind;
  input logic [JF_ENTRY_W-1:0] tree_op_entry;
  input logic [JF_CLAMP_W-1:0] tree_op_clamp;
  input logic [JF_ENTRY_W-1:0] tree_pop_entry;
  input logic [JF_OP_W-1:0] tree_issue_kind;
  input logic [JF_TREE_FF_LEVELS*JF_TREE_TAG_W-1:0] tree_issue_node;

  import "DPI-C" function void jf_mon_tree_op(
    input int     kind,
    input longint entry,
    input int     clamp,
    input longint pop_entry
  );

  // Node of the first RAM level that a POP or REPLACE refills from, or -1
  // when its refill ends in the flip-flop levels
  import "DPI-C" function void jf_mon_tree_path(input int first_ram_node);

  wire op_issued = tree_op_valid && tree_op_ready;
  wire head_op = (tree_op_kind == JF_OP_POP) || (tree_op_kind == JF_OP_REPLACE);

  always @(posedge clk) begin
    if (rst_n && op_issued) begin
      jf_mon_tree_op(int'(tree_op_kind), longint'(tree_op_entry), int'(tree_op_clamp),
                     longint'(tree_pop_entry));
      if (head_op) jf_mon_tree_path((tree_issue_kind != JF_OP_NONE) ? int'(tree_issue_node) : -1);
    end
  end

  // ==========================================================================
  // Operation codes
  // ==========================================================================

  op_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) op_issued |-> tree_op_kind != JF_OP_NONE);

  clamp_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_issued && tree_op_kind != JF_OP_POP |-> tree_op_clamp != 2'd3);

endmodule

bind jf_tree jf_tree_mon u_tree_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .tree_op_valid  (tree_op_valid),
    .tree_op_ready  (tree_op_ready),
    .tree_op_kind   (tree_op_kind),
    .tree_op_entry  (tree_op_entry),
    .tree_op_clamp  (tree_op_clamp),
    .tree_pop_entry (tree_pop_entry),
    .tree_issue_kind(issue_kind),
    .tree_issue_node(issue_node)
);
