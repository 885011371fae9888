// ============================================================================
// jf_qm_chk.sv : queue manager handshake, FIFO and index assertions
// ============================================================================

module jf_qm_chk (
    clk,
    rst_n,
    s_enq_tvalid,
    s_enq_tready,
    s_enq_tdata,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    regs_init_done,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_wdata,
    qm_qop_ready,
    qm_qop_commit,
    rcl_qop_valid,
    rcl_qop_queue,
    rcl_qop_count,
    qm_rcl_qop_ready,
    qm_status_valid,
    qm_disable_e4,
    qm_push_valid,
    aft_free_valid,
    aft_free_index,
    rcl_alloc_valid,
    rcl_alloc_index,
    qm_rcl_alloc_ready,
    qm_free_count,
    qm_init_done,
    qm_dbg_queued,
    rsp_owed,
    rsp_level,
    slot_kinds,
    alloc_take,
    alloc_avail,
    alloc_index,
    free_q_valid,
    list_count,
    list_rd,
    list_wr,
    list_rd_pending,
    pf_count,
    hold_level,
    never_used,
    stale_total,
    stale_make,
    stale_pop
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer IW        = JF_INDEX_W;
  localparam integer RSP_CW    = JF_RSP_FIFO_AW + 1;
  localparam integer SLOTS     = 5;
  localparam integer KINDS_W   = JF_SLOT_W * SLOTS;
  localparam integer PF_DEPTH  = 4;
  // verilog_format: on

  // verilog_format: off
  input logic                      clk;
  input logic                      rst_n;
  input logic                      s_enq_tvalid;
  input logic                      s_enq_tready;
  input logic [JF_ENQ_DATA_W-1:0]  s_enq_tdata;
  input logic                      m_rsp_tvalid;
  input logic                      m_rsp_tready;
  input logic [JF_RSP_DATA_W-1:0]  m_rsp_tdata;
  input logic                      regs_init_done;
  input logic                      regs_qop_valid;
  input logic                      regs_qop_write;
  input logic [JF_QOP_FIELD_W-1:0] regs_qop_field;
  input logic [JF_QUEUE_AW-1:0]    regs_qop_queue;
  input logic [31:0]               regs_qop_wdata;
  input logic                      qm_qop_ready;
  input logic                      qm_qop_commit;
  input logic                      rcl_qop_valid;
  input logic [JF_QUEUE_AW-1:0]    rcl_qop_queue;
  input logic [JF_COUNT_W-1:0]     rcl_qop_count;
  input logic                      qm_rcl_qop_ready;
  input logic                      qm_status_valid;
  input logic                      qm_disable_e4;
  input logic                      qm_push_valid;
  input logic                      aft_free_valid;
  input logic [IW-1:0]             aft_free_index;
  input logic                      rcl_alloc_valid;
  input logic [IW-1:0]             rcl_alloc_index;
  input logic                      qm_rcl_alloc_ready;
  input logic [JF_DCOUNT_W-1:0]    qm_free_count;
  input logic                      qm_init_done;
  input logic [JF_DCOUNT_W-1:0]    qm_dbg_queued;
  input logic [RSP_CW-1:0]         rsp_owed;
  input logic [RSP_CW-1:0]         rsp_level;
  input logic [KINDS_W-1:0]        slot_kinds;
  input logic                      alloc_take;
  input logic                      alloc_avail;
  input logic [IW-1:0]             alloc_index;
  input logic                      free_q_valid;
  input logic [JF_DCOUNT_W-1:0]    list_count;
  input logic                      list_rd;
  input logic                      list_wr;
  input logic                      list_rd_pending;
  input logic [2:0]                pf_count;
  input logic [1:0]                hold_level;
  input logic [JF_DCOUNT_W-1:0]    never_used;
  input logic [JF_COUNT_W-1:0]     stale_total;
  input logic                      stale_make;
  input logic                      stale_pop;
  // verilog_format: on

  wire        beat_take = s_enq_tvalid && s_enq_tready;
  wire        qop_take = regs_qop_valid && qm_qop_ready;
  wire        rcl_take = rcl_qop_valid && qm_rcl_qop_ready;
  wire        rcl_alloc_take = rcl_alloc_valid && qm_rcl_alloc_ready;

  // Cycles since reset, saturating, for properties that look back
  logic [3:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 4'd0;
    end else if (age != 4'd15) begin
      age <= age + 4'd1;
    end
  end

  // ==========================================================================
  // Enqueue and response streams
  // ==========================================================================

  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_enq_tvalid && !s_enq_tready |=> s_enq_tvalid && $stable(
      s_enq_tdata
  ));

  a_enq_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_enq_tready |-> qm_init_done && regs_init_done);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_tvalid && !m_rsp_tready |=> m_rsp_tvalid && $stable(
      m_rsp_tdata
  ));

  a_rsp_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid |-> qm_init_done);

  a_rsp_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_tvalid |-> m_rsp_tdata[JF_RSP_DATA_W-1:JF_RSP_STATUS_LSB+JF_STATUS_W] == '0);

  // Beats in the pipeline plus the FIFO never pass its depth
  logic [RSP_CW-1:0] beats_in_flight;

  always_comb begin
    beats_in_flight = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_kinds[JF_SLOT_W*k+:JF_SLOT_W] == JF_SLOT_BEAT)
        beats_in_flight = beats_in_flight + 1'b1;
    end
  end

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_owed == beats_in_flight + rsp_level);

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_owed <= RSP_CW'(JF_RSP_FIFO_DEPTH));

  // ==========================================================================
  // Register operations and rechecks
  // ==========================================================================

  a_qop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_qop_valid && !qm_qop_ready |=> regs_qop_valid &&
      $stable(
      {regs_qop_write, regs_qop_field, regs_qop_queue, regs_qop_wdata}
  ));

  a_rcl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcl_qop_valid && !qm_rcl_qop_ready |=> rcl_qop_valid &&
      $stable(
      {rcl_qop_queue, rcl_qop_count}
  ));

  a_qop_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) qm_qop_ready |=> !qm_qop_ready);

  a_rcl_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) qm_rcl_qop_ready |=> !qm_rcl_qop_ready);

  a_qop_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qm_qop_ready |-> regs_qop_valid);

  a_rcl_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qm_rcl_qop_ready |-> rcl_qop_valid);

  a_one_slot_taker :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {s_enq_tready, qm_qop_ready, qm_rcl_qop_ready}
  ));

  a_disable_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n) qm_disable_e4 |-> qm_qop_commit);

  // ==========================================================================
  // Pipeline slots
  // ==========================================================================

  // Every slot taken commits exactly JF_ENQ_COMMIT_DELAY cycles later
  a_beat_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
    age > 4'(JF_ENQ_COMMIT_DELAY) |->
      qm_status_valid == $past(
      beat_take, JF_ENQ_COMMIT_DELAY
  ));

  a_op_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
    age > 4'(JF_ENQ_COMMIT_DELAY) |->
      qm_qop_commit == $past(
      qop_take || rcl_take, JF_ENQ_COMMIT_DELAY
  ));

  a_push_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n) qm_push_valid |-> $past(alloc_take));

  // ==========================================================================
  // Free lists
  // ==========================================================================

  a_alloc_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_avail);

  a_list_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) list_rd |-> list_count != '0);

  a_list_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_wr |-> list_count < JF_DCOUNT_W'(JF_DESCS));

  // The list RAM sees registers only: the freed index taken from the decision
  // bus a cycle earlier, the list count and the prefetch fill
  logic [3:0] prefetch_filled;
  assign prefetch_filled = 4'(pf_count) + 4'(list_rd_pending);

  a_list_read_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_rd == (list_count != '0 &&
      prefetch_filled + 4'(free_q_valid && prefetch_filled < 4'(PF_DEPTH)) < 4'(PF_DEPTH)));

  a_list_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_wr == (free_q_valid && prefetch_filled >= 4'(PF_DEPTH)));

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pf_count <= 3'(PF_DEPTH));

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_level <= 2'd2);

  a_walker_take_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) rcl_alloc_take |-> hold_level < 2'd2);

  a_rcl_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcl_alloc_valid && !qm_rcl_alloc_ready |=> rcl_alloc_valid && $stable(
      rcl_alloc_index
  ));

  // Every free index sits in exactly one place
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_free_count == JF_DCOUNT_W'(JF_DESCS) - never_used + list_count +
      JF_DCOUNT_W'(list_rd_pending) + JF_DCOUNT_W'(pf_count) + JF_DCOUNT_W'(free_q_valid) +
      JF_DCOUNT_W'(hold_level));

  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(qm_free_count) + 32'(qm_dbg_queued) <= JF_DESCS);

  a_stale_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    stale_pop && !stale_make |-> stale_total != '0);

  // ==========================================================================
  // No index is allocated twice while it is live
  // ==========================================================================

  logic live         [JF_DESCS];
  logic double_alloc;
  logic free_of_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < JF_DESCS; k++) live[k] <= 1'b0;
      double_alloc <= 1'b0;
      free_of_free <= 1'b0;
    end else begin
      double_alloc <= alloc_take && live[alloc_index];
      free_of_free <= (aft_free_valid && !live[aft_free_index]) ||
          (rcl_alloc_take && !live[rcl_alloc_index]);
      if (aft_free_valid) live[aft_free_index] <= 1'b0;
      if (rcl_alloc_take) live[rcl_alloc_index] <= 1'b0;
      if (alloc_take) live[alloc_index] <= 1'b1;
    end
  end

  a_no_double_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !double_alloc);

  a_free_was_live :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_free);

endmodule

bind jf_qm jf_qm_chk u_qm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_enq_tvalid(s_enq_tvalid),
    .s_enq_tready(s_enq_tready),
    .s_enq_tdata(s_enq_tdata),
    .m_rsp_tvalid(m_rsp_tvalid),
    .m_rsp_tready(m_rsp_tready),
    .m_rsp_tdata(m_rsp_tdata),
    .regs_init_done(regs_init_done),
    .regs_qop_valid(regs_qop_valid),
    .regs_qop_write(regs_qop_write),
    .regs_qop_field(regs_qop_field),
    .regs_qop_queue(regs_qop_queue),
    .regs_qop_wdata(regs_qop_wdata),
    .qm_qop_ready(qm_qop_ready),
    .qm_qop_commit(qm_qop_commit),
    .rcl_qop_valid(rcl_qop_valid),
    .rcl_qop_queue(rcl_qop_queue),
    .rcl_qop_count(rcl_qop_count),
    .qm_rcl_qop_ready(qm_rcl_qop_ready),
    .qm_status_valid(qm_status_valid),
    .qm_disable_e4(qm_disable_e4),
    .qm_push_valid(qm_push_valid),
    .aft_free_valid(aft_free_valid),
    .aft_free_index(aft_free_index),
    .rcl_alloc_valid(rcl_alloc_valid),
    .rcl_alloc_index(rcl_alloc_index),
    .qm_rcl_alloc_ready(qm_rcl_alloc_ready),
    .qm_free_count(qm_free_count),
    .qm_init_done(qm_init_done),
    .qm_dbg_queued(qm_dbg_queued),
    .rsp_owed(rsp_owed),
    .rsp_level(u_rsp_fifo.level),
    .slot_kinds({u_commit.kind_e4, u_pipe.kind_e3, u_pipe.kind_e2, u_pipe.kind_e1, u_pipe.kind_e0}),
    .alloc_take(alloc_take),
    .alloc_avail(alloc_avail),
    .alloc_index(alloc_index),
    .free_q_valid(u_free.free_q_valid),
    .list_count(u_free.list_count),
    .list_rd(u_free.list_rd),
    .list_wr(u_free.list_wr),
    .list_rd_pending(u_free.list_rd_pending),
    .pf_count(u_free.pf_count),
    .hold_level(u_free.u_hold.level),
    .never_used(u_free.never_used),
    .stale_total(u_commit.stale_total),
    .stale_make(u_commit.flush_e4),
    .stale_pop(u_commit.dq_stale_pop)
);
