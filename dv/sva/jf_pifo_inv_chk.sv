// ============================================================================
// jf_pifo_inv_chk.sv : block invariants shared with the formal proof
// ============================================================================

module jf_pifo_inv_chk (
    clk,
    rst_n,
    regs_sp_mode,
    rank_base_w,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_pop_entry,
    root_nodes,
    child_nodes,
    qm_free_count,
    qm_dbg_queued,
    aft_dbg_inflight,
    rcl_dbg_held,
    rcl_free_count
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Geometry of the two top tree levels
  // ==========================================================================

  function automatic int subtree_size(int lvl);
    int span  = 1;
    int total = 0;
    for (int l = lvl + 1; l < JF_TREE_LEVELS; l++) begin
      span  = span * JF_TREE_WAYS;
      total = total + span;
    end
    return total;
  endfunction

  function automatic int count_width(int lvl);
    int width = $clog2(subtree_size(lvl) + 1);
    return (width < 1) ? 1 : width;
  endfunction

  // verilog_format: off
  localparam int W        = JF_TREE_WAYS;
  localparam int TW       = JF_TREE_TAG_W;
  localparam int EW       = JF_ENTRY_W;
  localparam int KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam int VLD_OFF  = W * EW;
  localparam int TAG_OFF  = VLD_OFF + W;
  localparam int CNT_OFF  = TAG_OFF + W * TW;
  localparam int ROOT_CW  = count_width(0);
  localparam int CHILD_CW = count_width(1);
  localparam int ROOT_W   = CNT_OFF + W * ROOT_CW;
  localparam int CHILD_W  = CNT_OFF + W * CHILD_CW;
  localparam int QG_W     = JF_QUEUE_AW + JF_GEN_W;
  localparam int SUM_W    = JF_DCOUNT_W + 2;
  // verilog_format: on

  input logic                   clk;
  input logic                   rst_n;
  input logic                   regs_sp_mode;
  input logic [  JF_WKEY_W-1:0] rank_base_w;
  input logic                   tree_op_valid;
  input logic                   tree_op_ready;
  input logic [    JF_OP_W-1:0] tree_op_kind;
  input logic [         EW-1:0] tree_op_entry;
  input logic [         EW-1:0] tree_pop_entry;
  input logic [     ROOT_W-1:0] root_nodes;
  input logic [W*CHILD_W-1:0]   child_nodes;
  input logic [JF_DCOUNT_W-1:0] qm_free_count;
  input logic [JF_DCOUNT_W-1:0] qm_dbg_queued;
  input logic [JF_DCOUNT_W-1:0] aft_dbg_inflight;
  input logic [JF_DCOUNT_W-1:0] rcl_dbg_held;
  input logic [JF_DCOUNT_W-1:0] rcl_free_count;

  // ==========================================================================
  // Entry accounting
  // ==========================================================================

  // The walker free list is part of what reclaim holds.
  wire [SUM_W-1:0] accounted = SUM_W'(qm_free_count) + SUM_W'(qm_dbg_queued) +
      SUM_W'(aft_dbg_inflight) + SUM_W'(rcl_dbg_held);

  entries_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) accounted == SUM_W'(JF_DESCS));

  walker_list_held :
  assert property (@(posedge clk) disable iff (!rst_n) rcl_free_count <= rcl_dbg_held);

  // ==========================================================================
  // One entry per queue and generation
  // ==========================================================================

  // A disable bumps the generation, so the live entry and the stale entries
  // of one queue all differ in generation, and a second entry of one queue
  // and generation means a queue was pushed twice.
  wire fire  = tree_op_valid && tree_op_ready;
  wire takes = fire && (tree_op_kind == JF_OP_POP || tree_op_kind == JF_OP_REPLACE);
  wire puts  = fire && (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);

  wire [QG_W-1:0] put_qg  = tree_op_entry[JF_ENTRY_GEN_LSB+:QG_W];
  wire [QG_W-1:0] take_qg = tree_pop_entry[JF_ENTRY_GEN_LSB+:QG_W];

  logic [(1<<QG_W)-1:0] held_q;
  logic                 duplicate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      duplicate_q <= 1'b0;
    end else begin
      duplicate_q <= puts && held_q[put_qg] && !(takes && take_qg == put_qg);
      if (takes) held_q[take_qg] <= 1'b0;
      if (puts) held_q[put_qg] <= 1'b1;
    end
  end

  one_entry_per_queue_generation :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_q);

  // ==========================================================================
  // Keys against the window base
  // ==========================================================================

  // Entries of the two top levels lie within 2^15 - 1 above the base outside
  // SP. The base follows the root one cycle late, so it is never above a
  // live key.
  logic [W-1:0] root_valid;
  logic         window_ok;

  always_comb begin
    root_valid = root_nodes[VLD_OFF+:W];
    window_ok  = 1'b1;
    for (int s = 0; s < W; s++) begin
      if (root_valid[s] && 16'(root_nodes[s*EW+KEY_LSB+:16] - rank_base_w[15:0]) > 16'd32767)
        window_ok = 1'b0;
    end
    for (int n = 0; n < W; n++) begin
      for (int s = 0; s < W; s++) begin
        if (child_nodes[n*CHILD_W+VLD_OFF+s] && root_nodes[CNT_OFF+n*ROOT_CW+:ROOT_CW] != '0 &&
            16'(child_nodes[n*CHILD_W+s*EW+KEY_LSB+:16] - rank_base_w[15:0]) > 16'd32767)
          window_ok = 1'b0;
      end
    end
  end

  keys_within_half_window_of_base :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_sp_mode |-> window_ok);

endmodule

bind jf_pifo_top jf_pifo_inv_chk u_pifo_inv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_sp_mode    (regs_sp_mode),
    .rank_base_w     (rank_base_w),
    .tree_op_valid   (tree_op_valid),
    .tree_op_ready   (tree_op_ready),
    .tree_op_kind    (tree_op_kind),
    .tree_op_entry   (tree_op_entry),
    .tree_pop_entry  (tree_pop_entry),
    .root_nodes      (u_tree.g_ff[0].nodes),
    .child_nodes     (u_tree.g_ff[1].nodes),
    .qm_free_count   (qm_free_count),
    .qm_dbg_queued   (qm_dbg_queued),
    .aft_dbg_inflight(aft_dbg_inflight),
    .rcl_dbg_held    (rcl_dbg_held),
    .rcl_free_count  (rcl_free_count)
);
