// ============================================================================
// jf_aft_chk.sv : tracker op issue and push FIFO assertions
// ============================================================================

module jf_aft_chk (
    clk,
    rst_n,
    regs_policy,
    qm_push_valid,
    qm_push_index,
    qm_cmt_valid,
    qm_cmt_queue,
    qm_cmt_enq,
    qm_cmt_link_valid,
    qm_cmt_link_index,
    qm_cmt_link_next_index,
    enq_dc,
    head_mark_rd,
    mark_wr_en,
    mark_wr_queue,
    mark_wr_data,
    aft_push_afull,
    push_read,
    push_wait,
    push_level,
    push_id,
    turn_pop_q,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_op_clamp,
    tree_pop_entry,
    tree_empty,
    cand_valid_dc,
    cand_entry_dc,
    deq_grant,
    aft_dec_valid,
    aft_dec_stale,
    aft_dec_last,
    aft_pop_valid,
    aft_stale_valid,
    aft_free_valid,
    aft_free_index,
    aft_pop_index,
    aft_clamp_valid,
    aft_enter_wkey,
    aft_init_done,
    srpt_wkey,
    rank_base_q,
    rank_high_q,
    rank_sp_rb_q,
    rank_sp_rh_q,
    rank_sp_empty_q,
    enter_valid_q,
    enter_fresh_q
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer ENTRY_ID_W = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW;

  localparam logic [JF_PUSH_FIFO_AW:0] PUSH_FULL  = (JF_PUSH_FIFO_AW + 1)'(JF_PUSH_FIFO_DEPTH);
  localparam logic [JF_PUSH_FIFO_AW:0] PUSH_AFULL =
      (JF_PUSH_FIFO_AW + 1)'(JF_PUSH_FIFO_DEPTH - JF_PUSH_FIFO_FREE);
  // verilog_format: on

  // verilog_format: off
  input logic                              clk;
  input logic                              rst_n;
  input logic [JF_POLICY_W-1:0]            regs_policy;
  input logic                              qm_push_valid;
  input logic [JF_INDEX_W-1:0]             qm_push_index;
  input logic                              qm_cmt_valid;
  input logic [JF_QUEUE_AW-1:0]            qm_cmt_queue;
  input logic [JF_ENQREP_W-1:0]            qm_cmt_enq;
  input logic                              qm_cmt_link_valid;
  input logic [JF_INDEX_W-1:0]             qm_cmt_link_index;
  input logic [JF_INDEX_W-1:0]             qm_cmt_link_next_index;
  input logic [JF_ENQREP_W-1:0]            enq_dc;
  input logic [JF_BACKLOG_W-1:0]           head_mark_rd;
  input logic                              mark_wr_en;
  input logic [JF_QUEUE_AW-1:0]            mark_wr_queue;
  input logic [JF_BACKLOG_W-1:0]           mark_wr_data;
  input logic                              aft_push_afull;
  input logic                              push_read;
  input logic                              push_wait;
  input logic [JF_PUSH_FIFO_AW:0]          push_level;
  input logic [ENTRY_ID_W-1:0]             push_id;
  input logic                              turn_pop_q;
  input logic                              tree_op_valid;
  input logic                              tree_op_ready;
  input logic [JF_OP_W-1:0]                tree_op_kind;
  input logic [JF_ENTRY_W-1:0]             tree_op_entry;
  input logic [JF_CLAMP_W-1:0]             tree_op_clamp;
  input logic [JF_ENTRY_W-1:0]             tree_pop_entry;
  input logic                              tree_empty;
  input logic                              cand_valid_dc;
  input logic [JF_ENTRY_W-1:0]             cand_entry_dc;
  input logic                              deq_grant;
  input logic                              aft_dec_valid;
  input logic                              aft_dec_stale;
  input logic                              aft_dec_last;
  input logic                              aft_pop_valid;
  input logic                              aft_stale_valid;
  input logic                              aft_free_valid;
  input logic [JF_INDEX_W-1:0]             aft_free_index;
  input logic [JF_INDEX_W-1:0]             aft_pop_index;
  input logic                              aft_clamp_valid;
  // The middle of an SP wide round never reaches the key
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [JF_WKEY_W-1:0]              aft_enter_wkey;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                              aft_init_done;
  input logic [JF_WKEY_W-1:0]              srpt_wkey;
  input logic [JF_WKEY_W-1:0]              rank_base_q;
  input logic [JF_WKEY_W-1:0]              rank_high_q;
  input logic [8*JF_WROUND_W-1:0]          rank_sp_rb_q;
  input logic [8*JF_WROUND_W-1:0]          rank_sp_rh_q;
  input logic [7:0]                        rank_sp_empty_q;
  input logic                              enter_valid_q;
  input logic                              enter_fresh_q;
  // verilog_format: on

  // ==========================================================================
  // Operation in this cycle
  // ==========================================================================

  wire op_issue = tree_op_valid && tree_op_ready;
  wire op_pop = op_issue && (tree_op_kind == JF_OP_POP);
  wire op_replace = op_issue && (tree_op_kind == JF_OP_REPLACE);
  wire op_push = op_issue && (tree_op_kind == JF_OP_PUSH);
  wire op_enters = op_push || op_replace;
  wire live_refill = aft_dec_valid && !aft_dec_stale && !aft_dec_last;
  wire sp_mode = (regs_policy == JF_POL_SP);

  wire [JF_KEY_W-1:0] op_key = tree_op_entry[JF_ENTRY_KEY_LSB+:JF_KEY_W];
  wire [JF_KEY_W-1:0] sp_key_of_wkey = {
    aft_enter_wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W], aft_enter_wkey[JF_SPWIDE_ROUND_LSB+:JF_ROUND_W]
  };

  // ==========================================================================
  // Push FIFO
  // ==========================================================================

  a_push_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_push_valid && (push_level == PUSH_FULL) |-> push_read);

  a_push_afull :
  assert property (@(posedge clk) disable iff (!rst_n) aft_push_afull == (push_level > PUSH_AFULL));

  a_push_read_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) push_read |-> push_wait);

  // With the turn passing after every pop that took no push, a waiting push
  // is served within two cycles in which the tree is ready
  a_push_progress :
  assert property (@(posedge clk) disable iff (!rst_n) push_wait && tree_op_ready && $past(
      push_wait && tree_op_ready && !push_read
  ) |-> push_read);

  // ==========================================================================
  // Operation interface
  // ==========================================================================

  a_kind_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_op_valid == (tree_op_kind != JF_OP_NONE));

  a_valid_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !aft_init_done |-> !tree_op_valid);

  a_decision_is_pop :
  assert property (@(posedge clk) disable iff (!rst_n) aft_dec_valid == (op_pop || op_replace));

  a_push_read_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_read |-> op_push || (op_replace && !live_refill));

  a_push_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_read |-> tree_op_entry[0+:ENTRY_ID_W] == push_id);

  a_refill_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_refill |->
      op_replace &&
      tree_op_entry[JF_ENTRY_GEN_LSB+:JF_GEN_W+JF_QUEUE_AW] ==
        cand_entry_dc[JF_ENTRY_GEN_LSB+:JF_GEN_W+JF_QUEUE_AW]);

  a_pop_alone_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) op_pop |-> !push_wait);

  a_pop_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_dec_valid |-> deq_grant && cand_valid_dc && (!push_wait || turn_pop_q));

  a_push_only_without_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_push |-> !(cand_valid_dc && deq_grant && turn_pop_q));

  // The look-ahead must have read for exactly the entry that the tree takes
  a_candidate_is_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_dec_valid |-> cand_entry_dc == tree_pop_entry);

  // ==========================================================================
  // Decision outputs
  // ==========================================================================

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_pop_valid == (aft_dec_valid && !aft_dec_stale));

  a_stale_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_stale_valid == (aft_dec_valid && aft_dec_stale));

  a_last_is_live :
  assert property (@(posedge clk) disable iff (!rst_n) aft_dec_last |-> !aft_dec_stale);

  a_free_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) aft_free_valid == $past(
      aft_pop_valid
  ) && (!aft_free_valid || aft_free_index == $past(
      aft_pop_index
  )));

  // ==========================================================================
  // Enqueue replica and head mark
  // ==========================================================================

  // Shadows from the commit bus: the enqueue replica as of the commits before
  // this cycle, and the mark of every descriptor, the enqueue units just
  // after its commit. A head arrival's index appears on the push bus in the
  // cycle after its commit.
  logic [JF_ENQREP_W-1:0] enq_shadow[JF_QUEUES];
  logic [JF_BACKLOG_W-1:0] mark_shadow[JF_DESCS];

  logic cmt_valid_past;
  logic cmt_valid_past2;
  logic [JF_QUEUE_AW-1:0] cmt_queue_past;
  logic [JF_QUEUE_AW-1:0] cmt_queue_past2;
  logic [JF_BACKLOG_W-1:0] cmt_units_past;
  logic link_valid_past;
  logic [JF_INDEX_W-1:0] link_index_past;
  logic mark_wr_en_past;
  logic [JF_QUEUE_AW-1:0] mark_wr_queue_past;

  wire [JF_BACKLOG_W-1:0] cmt_units = qm_cmt_enq[JF_ENQREP_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_QUEUE_AW-1:0] cand_queue = cand_entry_dc[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_INDEX_W-1:0] cand_index = cand_entry_dc[JF_ENTRY_INDEX_LSB+:JF_INDEX_W];
  wire [JF_QUEUE_AW-1:0] enter_queue = tree_op_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_INDEX_W-1:0] enter_index = tree_op_entry[JF_ENTRY_INDEX_LSB+:JF_INDEX_W];
  wire live_pop = aft_dec_valid && !aft_dec_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < JF_QUEUES; q++) enq_shadow[q] <= '0;
      cmt_valid_past <= 1'b0;
      cmt_valid_past2 <= 1'b0;
      cmt_queue_past <= '0;
      cmt_queue_past2 <= '0;
      cmt_units_past <= '0;
      link_valid_past <= 1'b0;
      link_index_past <= '0;
      mark_wr_en_past <= 1'b0;
      mark_wr_queue_past <= '0;
    end else begin
      if (qm_cmt_valid) enq_shadow[qm_cmt_queue] <= qm_cmt_enq;
      if (qm_cmt_link_valid) mark_shadow[qm_cmt_link_next_index] <= cmt_units;
      if (qm_push_valid) mark_shadow[qm_push_index] <= cmt_units_past;
      cmt_valid_past <= qm_cmt_valid;
      cmt_valid_past2 <= cmt_valid_past;
      cmt_queue_past <= qm_cmt_queue;
      cmt_queue_past2 <= cmt_queue_past;
      cmt_units_past <= cmt_units;
      link_valid_past <= qm_cmt_link_valid;
      link_index_past <= qm_cmt_link_index;
      mark_wr_en_past <= mark_wr_en;
      mark_wr_queue_past <= mark_wr_queue;
    end
  end

  // Pops that need the forwarded units of next and the older commit forward
  wire refill_units_forwarded = live_refill && link_valid_past && link_index_past == cand_index;
  wire enq_second_forward = aft_dec_valid && cmt_valid_past2 && cmt_queue_past2 == cand_queue &&
      !(cmt_valid_past && cmt_queue_past == cand_queue);

  a_link_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) qm_cmt_link_valid |-> qm_cmt_valid);

  a_push_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) qm_push_valid |-> cmt_valid_past);

  // The replica is written a cycle after the commit and read a cycle before
  // the decision, so this holds only with both forwards in place
  a_enq_lookahead_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_dec_valid |-> enq_dc == enq_shadow[cand_queue]);

  // One write per entering entry, at its queue, with its own mark
  a_mark_write_on_enter :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_wr_en == op_enters && (!mark_wr_en || mark_wr_queue == enter_queue));

  a_mark_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_wr_en |-> mark_wr_data == mark_shadow[enter_index]);

  a_mark_of_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_pop |-> head_mark_rd == mark_shadow[cand_index]);

  // The mark is read without forwarding, because the queue of a live pop
  // was never written in the cycle of the read
  a_mark_needs_no_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_pop |-> !(mark_wr_en_past && mark_wr_queue_past == cand_queue));

  c_refill_units_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) refill_units_forwarded);

  c_enq_second_forward :
  cover property (@(posedge clk) disable iff (!rst_n) enq_second_forward);

  // ==========================================================================
  // Entering keys
  // ==========================================================================

  // The wide rank for the window leaves a cycle after its op
  a_key_from_wkey :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(op_enters) |->
      $past(op_key) == (sp_mode ? sp_key_of_wkey : aft_enter_wkey[0+:JF_KEY_W]));

  a_enter_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    enter_valid_q == $past(op_enters) && enter_fresh_q == $past(tree_empty));

  a_clamp_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    aft_clamp_valid == (op_enters && (tree_op_clamp != JF_CLAMP_NONE)));

  // An SRPT replacement skips the clamp, which is sound only while the clamp
  // would leave its backlog unchanged
  logic [  JF_KEY_W-1:0] srpt_check_key;
  logic [  JF_KEY_W-1:0] srpt_check_raw_key;
  logic [JF_CLAMP_W-1:0] srpt_check_clamp;
  logic [ JF_WKEY_W-1:0] srpt_check_wkey;

  jf_rank_clamp u_srpt_clamp (
      .policy        (regs_policy),
      .wkey          (srpt_wkey),
      .tree_empty    (tree_empty),
      .base_q        (rank_base_q),
      .high_q        (rank_high_q),
      .sp_rb_q       (rank_sp_rb_q),
      .sp_rh_q       (rank_sp_rh_q),
      .sp_empty_q    (rank_sp_empty_q),
      .enter_valid_q (enter_valid_q),
      .enter_fresh_q (enter_fresh_q),
      .enter_wkey_q  (aft_enter_wkey),
      .key           (srpt_check_key),
      .raw_key       (srpt_check_raw_key),
      .clamp         (srpt_check_clamp),
      .wkey_clamped  (srpt_check_wkey)
  );

  a_srpt_needs_no_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_refill && (regs_policy == JF_POL_SRPT) |->
      srpt_check_clamp == JF_CLAMP_NONE && srpt_check_wkey == srpt_wkey &&
      srpt_check_key == srpt_check_raw_key);

endmodule

bind jf_aft jf_aft_chk u_aft_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_policy           (regs_policy),
    .qm_push_valid         (qm_push_valid),
    .qm_push_index         (qm_push_index),
    .qm_cmt_valid          (qm_cmt_valid),
    .qm_cmt_queue          (qm_cmt_queue),
    .qm_cmt_enq            (qm_cmt_enq),
    .qm_cmt_link_valid     (qm_cmt_link_valid),
    .qm_cmt_link_index     (qm_cmt_link_index),
    .qm_cmt_link_next_index(qm_cmt_link_next[JF_NEXT_INDEX_LSB+:JF_INDEX_W]),
    .enq_dc                (enq_dc),
    .head_mark_rd          (head_mark_rd),
    .mark_wr_en            (u_head_mark.wr_en),
    .mark_wr_queue         (u_head_mark.wr_addr),
    .mark_wr_data          (u_head_mark.wr_data),
    .aft_push_afull        (aft_push_afull),
    .push_read             (push_read),
    .push_wait             (push_wait),
    .push_level            (push_level),
    // Queue, generation and index sit at the same offsets as in an entry
    .push_id               (push_head_q[0+:JF_INDEX_W+JF_GEN_W+JF_QUEUE_AW]),
    .turn_pop_q            (turn_pop_q),
    .tree_op_valid         (tree_op_valid),
    .tree_op_ready         (tree_op_ready),
    .tree_op_kind          (tree_op_kind),
    .tree_op_entry         (tree_op_entry),
    .tree_op_clamp         (tree_op_clamp),
    .tree_pop_entry        (jf_pifo_top.tree_pop_entry),
    .tree_empty            (tree_empty),
    .cand_valid_dc         (cand_valid_dc),
    .cand_entry_dc         (cand_entry_dc),
    .deq_grant             (deq_grant),
    .aft_dec_valid         (aft_dec_valid),
    .aft_dec_stale         (aft_dec_stale),
    .aft_dec_last          (aft_dec_last),
    .aft_pop_valid         (aft_pop_valid),
    .aft_stale_valid       (aft_stale_valid),
    .aft_free_valid        (aft_free_valid),
    .aft_free_index        (aft_free_index),
    .aft_pop_index         (aft_pop_index),
    .aft_clamp_valid       (aft_clamp_valid),
    .aft_enter_wkey        (aft_enter_wkey),
    .aft_init_done         (aft_init_done),
    .srpt_wkey             (srpt_wkey),
    .rank_base_q           (rank_base_q),
    .rank_high_q           (rank_high_q),
    .rank_sp_rb_q          (rank_sp_rb_q),
    .rank_sp_rh_q          (rank_sp_rh_q),
    .rank_sp_empty_q       (rank_sp_empty_q),
    .enter_valid_q         (enter_valid_q),
    .enter_fresh_q         (enter_fresh_q)
);
