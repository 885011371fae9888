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
    qm_cmt_valid,
    qm_cmt_queue,
    qm_cmt_enq,
    aft_dec_valid,
    aft_dec_queue,
    aft_dec_deq,
    qm_push_valid,
    qm_push_queue,
    qm_push_gen,
    push_head_valid,
    push_head,
    push_fifo_read,
    push_fifo_level,
    push_fifo_mem,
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
    int span = 1;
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
  localparam int PUSH_W   = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW + JF_WKEY_W + JF_BACKLOG_W;
  localparam int PUSH_GEN = JF_INDEX_W;
  localparam int PUSH_Q   = JF_INDEX_W + JF_GEN_W;
  localparam int TOUCH    = 4;
  localparam int LAG      = 2;
  // verilog_format: on

  input logic clk;
  input logic rst_n;
  input logic regs_sp_mode;
  input logic [JF_WKEY_W-1:0] rank_base_w;
  input logic tree_op_valid;
  input logic tree_op_ready;
  input logic [JF_OP_W-1:0] tree_op_kind;
  input logic [EW-1:0] tree_op_entry;
  input logic [EW-1:0] tree_pop_entry;
  input logic qm_cmt_valid;
  input logic [JF_QUEUE_AW-1:0] qm_cmt_queue;
  input logic [JF_ENQREP_W-1:0] qm_cmt_enq;
  input logic aft_dec_valid;
  input logic [JF_QUEUE_AW-1:0] aft_dec_queue;
  input logic [JF_DEQREP_W-1:0] aft_dec_deq;
  input logic qm_push_valid;
  input logic [JF_QUEUE_AW-1:0] qm_push_queue;
  input logic [JF_GEN_W-1:0] qm_push_gen;
  input logic push_head_valid;
  input logic [PUSH_W-1:0] push_head;
  input logic [JF_PUSH_FIFO_AW-1:0] push_fifo_read;
  input logic [JF_PUSH_FIFO_AW:0] push_fifo_level;
  input logic [PUSH_W-1:0] push_fifo_mem[JF_PUSH_FIFO_DEPTH];
  input logic [ROOT_W-1:0] root_nodes;
  input logic [W*CHILD_W-1:0] child_nodes;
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
  wire fire = tree_op_valid && tree_op_ready;
  wire takes = fire && (tree_op_kind == JF_OP_POP || tree_op_kind == JF_OP_REPLACE);
  wire puts = fire && (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);

  wire [QG_W-1:0] put_qg = tree_op_entry[JF_ENTRY_GEN_LSB+:QG_W];
  wire [QG_W-1:0] take_qg = tree_pop_entry[JF_ENTRY_GEN_LSB+:QG_W];

  logic [(1<<QG_W)-1:0] held_q;
  logic duplicate_q;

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
  // One live entry per backlogged queue
  // ==========================================================================

  // Shadow state per queue: counts from the commit and decision buses, the
  // generation in force, and the tree entries of that generation counted at
  // the operation interface. A queue holds descriptors when its two counts
  // differ, and then has exactly one live entry in the tree, in the push FIFO
  // or on its way into the FIFO. A disable moves the generation on, which
  // turns the entries of the old one stale.
  logic [15:0] enq_count[JF_QUEUES];
  logic [15:0] deq_count[JF_QUEUES];
  logic [JF_GEN_W-1:0] queue_gen[JF_QUEUES];
  logic [1:0] live_count[JF_QUEUES];

  wire [JF_QUEUE_AW-1:0] put_queue = tree_op_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_GEN_W-1:0] put_gen = tree_op_entry[JF_ENTRY_GEN_LSB+:JF_GEN_W];
  wire [JF_QUEUE_AW-1:0] take_queue = tree_pop_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_GEN_W-1:0] take_gen = tree_pop_entry[JF_ENTRY_GEN_LSB+:JF_GEN_W];
  wire [JF_GEN_W-1:0] cmt_gen = qm_cmt_enq[JF_ENQREP_GEN_LSB+:JF_GEN_W];

  // A replace of a queue by its own next descriptor leaves its count alone
  wire take_live = takes && take_gen == queue_gen[take_queue];
  wire put_live  = puts && put_gen == ((qm_cmt_valid && qm_cmt_queue == put_queue) ? cmt_gen :
                                       queue_gen[put_queue]);
  wire same_live = take_live && put_live && take_queue == put_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < JF_QUEUES; q++) begin
        enq_count[q]  <= '0;
        deq_count[q]  <= '0;
        queue_gen[q]  <= '0;
        live_count[q] <= '0;
      end
    end else begin
      if (aft_dec_valid) deq_count[aft_dec_queue] <= aft_dec_deq[JF_DEQREP_COUNT_LSB+:16];
      if (qm_cmt_valid) begin
        enq_count[qm_cmt_queue] <= qm_cmt_enq[JF_ENQREP_COUNT_LSB+:16];
        queue_gen[qm_cmt_queue] <= cmt_gen;
      end

      if (take_live && !same_live) live_count[take_queue] <= live_count[take_queue] - 2'd1;
      if (put_live && !same_live) live_count[put_queue] <= live_count[put_queue] + 2'd1;
      if (qm_cmt_valid && cmt_gen != queue_gen[qm_cmt_queue]) live_count[qm_cmt_queue] <= '0;
    end
  end

  // Queues touched in a cycle are checked a few cycles later, once the head
  // arrival of a commit has reached the push FIFO.
  logic [JF_QUEUE_AW-1:0] touched      [LAG+1] [TOUCH];
  logic [      TOUCH-1:0] touched_valid[LAG+1];

  always_comb begin
    touched[0][0]    = qm_cmt_queue;
    touched[0][1]    = aft_dec_queue;
    touched[0][2]    = put_queue;
    touched[0][3]    = take_queue;
    touched_valid[0] = {takes, puts, aft_dec_valid, qm_cmt_valid};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= LAG; d++) touched_valid[d] <= '0;
    end else begin
      for (int d = 1; d <= LAG; d++) begin
        touched_valid[d] <= touched_valid[d-1];
        touched[d]       <= touched[d-1];
      end
    end
  end

  function automatic int entries_of(input logic [JF_QUEUE_AW-1:0] queue);
    logic [JF_PUSH_FIFO_AW-1:0] slot;
    int total;
    total = int'(live_count[queue]);
    if (qm_push_valid && qm_push_queue == queue && qm_push_gen == queue_gen[queue]) total++;
    if (push_head_valid && push_head[PUSH_Q+:JF_QUEUE_AW] == queue &&
        push_head[PUSH_GEN+:JF_GEN_W] == queue_gen[queue])
      total++;
    for (int k = 0; k < JF_PUSH_FIFO_DEPTH; k++) begin
      slot = push_fifo_read + JF_PUSH_FIFO_AW'(k);
      if ((JF_PUSH_FIFO_AW + 1)'(k) < push_fifo_level &&
          push_fifo_mem[slot][PUSH_Q+:JF_QUEUE_AW] == queue &&
          push_fifo_mem[slot][PUSH_GEN+:JF_GEN_W] == queue_gen[queue])
        total++;
    end
    return total;
  endfunction

  logic one_entry_each;
  always_comb begin
    one_entry_each = 1'b1;
    for (int t = 0; t < TOUCH; t++) begin
      if (touched_valid[LAG][t] && entries_of(
              touched[LAG][t]
          ) != ((enq_count[touched[LAG][t]] != deq_count[touched[LAG][t]]) ? 1 : 0))
        one_entry_each = 1'b0;
    end
  end

  one_live_entry_per_backlogged_queue :
  assert property (@(posedge clk) disable iff (!rst_n) one_entry_each);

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
    .qm_cmt_valid    (qm_cmt_valid),
    .qm_cmt_queue    (qm_cmt_queue),
    .qm_cmt_enq      (qm_cmt_enq),
    .aft_dec_valid   (aft_dec_valid),
    .aft_dec_queue   (aft_dec_queue),
    .aft_dec_deq     (aft_dec_deq),
    .qm_push_valid   (qm_push_valid),
    .qm_push_queue   (qm_push_queue),
    .qm_push_gen     (qm_push_gen),
    .push_head_valid (u_aft.push_head_valid_q),
    .push_head       (u_aft.push_head_q),
    .push_fifo_read  (u_aft.u_push_fifo.rd_ptr),
    .push_fifo_level (u_aft.u_push_fifo.level),
    .push_fifo_mem   (u_aft.u_push_fifo.mem),
    .root_nodes      (u_tree.u_ff.g_ff[0].nodes),
    .child_nodes     (u_tree.u_ff.g_ff[1].nodes),
    .qm_free_count   (qm_free_count),
    .qm_dbg_queued   (qm_dbg_queued),
    .aft_dbg_inflight(aft_dbg_inflight),
    .rcl_dbg_held    (rcl_dbg_held),
    .rcl_free_count  (rcl_free_count)
);
