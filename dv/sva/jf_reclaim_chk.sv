// ============================================================================
// jf_reclaim_chk.sv : flush record, walker and free list assertions
// ============================================================================

module jf_reclaim_chk (
    clk,
    rst_n,
    qm_flush_valid,
    qm_flush_count,
    aft_push_wr_count,
    aft_push_rd_count,
    push_rd_seen,
    passed_records,
    passed_any,
    record_write,
    record_count,
    record_start,
    record_size,
    record_tail,
    walk_left,
    walking,
    walk_last,
    walk_count,
    from_head,
    from_tail,
    forward_turn,
    walk_index,
    rcl_head_rd_valid,
    rcl_walk_rd_valid,
    rcl_back_rd_valid,
    recheck_push,
    recheck_full,
    rcl_qop_valid,
    rcl_qop_queue,
    rcl_qop_count,
    qm_rcl_qop_ready,
    rcl_alloc_valid,
    rcl_alloc_index,
    qm_rcl_alloc_ready,
    rcl_free_count,
    rcl_dbg_held,
    rcl_init_done
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input logic                   clk;
  input logic                   rst_n;
  input logic                   qm_flush_valid;
  input logic [ JF_COUNT_W-1:0] qm_flush_count;
  input logic [            7:0] aft_push_wr_count;
  input logic [            7:0] aft_push_rd_count;
  input logic [            7:0] push_rd_seen;
  input logic [  JF_QUEUE_AW:0] passed_records;
  input logic                   passed_any;
  input logic                   record_write;
  input logic [  JF_QUEUE_AW:0] record_count;
  input logic                   record_start;
  input logic [ JF_COUNT_W-1:0] record_size;
  input logic [ JF_INDEX_W-1:0] record_tail;
  input logic [ JF_COUNT_W-1:0] walk_left;
  input logic                   walking;
  input logic                   walk_last;
  input logic [ JF_COUNT_W-1:0] walk_count;
  input logic                   from_head;
  input logic                   from_tail;
  input logic                   forward_turn;
  input logic [ JF_INDEX_W-1:0] walk_index;
  input logic                   rcl_head_rd_valid;
  input logic                   rcl_walk_rd_valid;
  input logic                   rcl_back_rd_valid;
  input logic                   recheck_push;
  input logic                   recheck_full;
  input logic                   rcl_qop_valid;
  input logic [JF_QUEUE_AW-1:0] rcl_qop_queue;
  input logic [ JF_COUNT_W-1:0] rcl_qop_count;
  input logic                   qm_rcl_qop_ready;
  input logic                   rcl_alloc_valid;
  input logic [ JF_INDEX_W-1:0] rcl_alloc_index;
  input logic                   qm_rcl_alloc_ready;
  input logic [JF_DCOUNT_W-1:0] rcl_free_count;
  input logic [JF_DCOUNT_W-1:0] rcl_dbg_held;
  input logic                   rcl_init_done;

  logic alloc_take;
  assign alloc_take = rcl_alloc_valid && qm_rcl_alloc_ready;

  // ==========================================================================
  // Record input
  // ==========================================================================

  a_flush_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qm_flush_valid || (qm_flush_count != '0 && qm_flush_count <= JF_COUNT_W'(JF_DESCS)));

  // The push FIFO issues at most one push a cycle and holds at most its depth
  a_push_read_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      aft_push_rd_count - push_rd_seen <= 8'd1);

  a_push_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      aft_push_wr_count - aft_push_rd_count <= 8'(JF_PUSH_FIFO_DEPTH));

  a_passed_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) passed_records <= record_count);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !record_write || (record_count < (JF_QUEUE_AW + 1)'(JF_QUEUES)));

  a_free_list_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walking || (rcl_free_count < JF_DCOUNT_W'(JF_DESCS)));

  a_recheck_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !recheck_push || !recheck_full || qm_rcl_qop_ready);

  a_record_start_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) !record_start || record_size != '0);

  // A record starts in the cycle of the last return before it at the earliest
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !record_start || walk_left <= JF_COUNT_W'(1));

  // Flags kept beside their counts, so the head table and walker reads
  // start from registers
  a_walking_flag :
  assert property (@(posedge clk) disable iff (!rst_n) walking == (walk_left != '0));

  a_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n) walk_last == (walk_left == JF_COUNT_W'(1)));

  // ==========================================================================
  // Walk schedule
  // ==========================================================================

  // Position in the walk: 1 for the head, 2 for the tail, then alternately a
  // forward and a backward entry
  logic [JF_COUNT_W-1:0] walk_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_step <= '0;
    else if (record_start) walk_step <= JF_COUNT_W'(1);
    else if (walking) walk_step <= walk_step + 1'b1;
  end

  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) !walking || from_head == (walk_step == 1));

  a_tail_step :
  assert property (@(posedge clk) disable iff (!rst_n) !walking || from_tail == (walk_step == 2));

  a_turn_step :
  assert property (@(posedge clk) disable iff (!rst_n) !walking || forward_turn == walk_step[0]);

  // A chain reads only when a later return needs it, one read per cycle at most
  a_walk_read_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_walk_rd_valid == (walking && !walk_step[0] && walk_step < walk_count));

  a_back_read_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcl_back_rd_valid == (walking && walk_step[0] && walk_step != 1 && walk_step < walk_count));

  a_one_chain_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rcl_walk_rd_valid && rcl_back_rd_valid));

  // Every return comes from a read issued two cycles after the one before it
  // on the same chain, or from the head table read or the tail register
  a_forward_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walking && forward_turn && !from_head) || $past(rcl_walk_rd_valid));

  a_backward_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walking && !forward_turn && !from_tail) || $past(rcl_back_rd_valid));

  // The tail of the record, not a backward read of the walk before it, is the
  // second return
  logic [JF_INDEX_W-1:0] started_tail;

  always_ff @(posedge clk) begin
    if (record_start) started_tail <= record_tail;
  end

  a_tail_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walking && from_tail) || walk_index == started_tail);

  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(walking && from_head) || $past(rcl_head_rd_valid));

  a_passed_flag :
  assert property (@(posedge clk) disable iff (!rst_n) passed_any == (passed_records != '0));

  // ==========================================================================
  // Exactly the snapshot per record
  // ==========================================================================

  logic [JF_COUNT_W-1:0] returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) returned <= '0;
    else if (walking) returned <= recheck_push ? '0 : returned + 1'b1;
  end

  a_record_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !recheck_push || (walking && returned + 1'b1 == walk_count));

  // ==========================================================================
  // Nothing returned twice, nothing allocated that was not returned
  // ==========================================================================

  logic on_list[JF_DESCS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < JF_DESCS; i++) on_list[i] <= 1'b0;
    end else begin
      if (alloc_take) on_list[rcl_alloc_index] <= 1'b0;
      if (walking) on_list[walk_index] <= 1'b1;
    end
  end

  a_return_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !walking || !on_list[walk_index]);

  a_alloc_listed :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_take || on_list[rcl_alloc_index]);

  a_held_covers_free :
  assert property (@(posedge clk) disable iff (!rst_n) rcl_dbg_held >= rcl_free_count);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_recheck_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rcl_qop_valid && !qm_rcl_qop_ready) ||
      (rcl_qop_valid && rcl_qop_queue == $past(rcl_qop_queue) &&
       rcl_qop_count == $past(rcl_qop_count)));

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rcl_alloc_valid && !qm_rcl_alloc_ready) ||
      (rcl_alloc_valid && rcl_alloc_index == $past(rcl_alloc_index)));

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rcl_init_done) || rcl_init_done);

endmodule

bind jf_reclaim jf_reclaim_chk u_reclaim_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qm_flush_valid    (qm_flush_valid),
    .qm_flush_count    (qm_flush_count),
    .aft_push_wr_count (aft_push_wr_count),
    .aft_push_rd_count (aft_push_rd_count),
    .push_rd_seen      (push_rd_seen),
    .passed_records    (passed_records),
    .passed_any        (passed_any),
    .record_write      (flush2_valid),
    .record_count      (record_count),
    .record_start      (walk_start),
    .record_size       (record_size),
    .record_tail       (record_tail),
    .walk_left         (walk_left),
    .walking           (walking),
    .walk_last         (walk_last),
    .walk_count        (walk_count),
    .from_head         (from_head),
    .from_tail         (from_tail),
    .forward_turn      (forward_turn),
    .walk_index        (walk_index),
    .rcl_head_rd_valid (rcl_head_rd_valid),
    .rcl_walk_rd_valid (rcl_walk_rd_valid),
    .rcl_back_rd_valid (rcl_back_rd_valid),
    .recheck_push      (recheck_push),
    .recheck_full      (recheck_full),
    .rcl_qop_valid     (rcl_qop_valid),
    .rcl_qop_queue     (rcl_qop_queue),
    .rcl_qop_count     (rcl_qop_count),
    .qm_rcl_qop_ready  (qm_rcl_qop_ready),
    .rcl_alloc_valid   (rcl_alloc_valid),
    .rcl_alloc_index   (rcl_alloc_index),
    .qm_rcl_alloc_ready(qm_rcl_alloc_ready),
    .rcl_free_count    (rcl_free_count),
    .rcl_dbg_held      (rcl_dbg_held),
    .rcl_init_done     (rcl_init_done)
);
