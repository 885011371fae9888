// ============================================================================
// jf_qm.v : queue manager, enqueue pipeline and descriptor store
// ============================================================================

module jf_qm (
    clk,
    rst_n,
    s_enq_tvalid,
    s_enq_tready,
    s_enq_tdata,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    time_ns,
    regs_init_done,
    regs_queue_count,
    regs_drain,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_wdata,
    qm_qop_ready,
    qm_qop_commit,
    qm_qop_commit_queue,
    qm_qop_commit_field,
    qm_qop_commit_write,
    qm_qop_commit_wdata,
    qm_qop_commit_status,
    qm_qop_rdata,
    rcl_qop_valid,
    rcl_qop_queue,
    rcl_qop_count,
    qm_rcl_qop_ready,
    qm_valid_e0,
    qm_queue_e0,
    qm_len_e0,
    qm_hrank_e0,
    qm_time_e0,
    qm_class_e2,
    qm_cost_e2,
    qm_budget_e2,
    qm_valid_e4,
    qm_commit_e4,
    qm_head_pre_e4,
    rank_wkey_e4,
    qm_push_valid,
    qm_push_queue,
    qm_push_gen,
    qm_push_index,
    qm_push_wkey,
    qm_push_mark,
    aft_push_afull,
    aft_la_valid,
    aft_la_index,
    qm_la_payload,
    qm_la_next,
    qm_cmt_valid,
    qm_cmt_queue,
    qm_cmt_enq,
    qm_cmt_link_valid,
    qm_cmt_link_index,
    qm_cmt_link_next,
    qm_disable_e4,
    qm_disable_queue_e4,
    qm_rep_valid,
    qm_rep_queue,
    aft_rep_data,
    aft_dec_valid,
    aft_dec_queue,
    aft_dec_stale,
    aft_dec_last,
    aft_dec_deq,
    aft_free_valid,
    aft_free_index,
    qm_flush_valid,
    qm_flush_queue,
    qm_flush_count,
    qm_flush_tail,
    rcl_walk_rd_valid,
    rcl_walk_rd_index,
    qm_walk_next_index,
    rcl_back_rd_valid,
    rcl_back_rd_index,
    qm_walk_prev_index,
    rcl_alloc_valid,
    rcl_alloc_index,
    qm_rcl_alloc_ready,
    qm_drop_valid,
    qm_drop_queue,
    qm_drop_amount,
    qm_status_valid,
    qm_status_code,
    qm_free_count,
    qm_idle,
    qm_init_done,
    qm_dbg_queued
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;

  // Enqueue and response streams
  input  wire                      s_enq_tvalid;
  output wire                      s_enq_tready;
  input  wire [JF_ENQ_DATA_W-1:0]  s_enq_tdata;
  output wire                      m_rsp_tvalid;
  input  wire                      m_rsp_tready;
  output wire [JF_RSP_DATA_W-1:0]  m_rsp_tdata;
  input  wire [JF_TIME_W-1:0]      time_ns;

  // Global configuration
  input  wire                      regs_init_done;
  input  wire [JF_QCOUNT_W-1:0]    regs_queue_count;
  input  wire                      regs_drain;

  // Per-queue register operations
  input  wire                      regs_qop_valid;
  input  wire                      regs_qop_write;
  input  wire [JF_QOP_FIELD_W-1:0] regs_qop_field;
  input  wire [JF_QUEUE_AW-1:0]    regs_qop_queue;
  input  wire [31:0]               regs_qop_wdata;
  output wire                      qm_qop_ready;
  output wire                      qm_qop_commit;
  output wire [JF_QUEUE_AW-1:0]    qm_qop_commit_queue;
  output wire [JF_QOP_FIELD_W-1:0] qm_qop_commit_field;
  output wire                      qm_qop_commit_write;
  output wire [31:0]               qm_qop_commit_wdata;
  output wire [JF_QOP_ST_W-1:0]    qm_qop_commit_status;
  output wire [31:0]               qm_qop_rdata;

  // Rechecks from the walker
  input  wire                      rcl_qop_valid;
  input  wire [JF_QUEUE_AW-1:0]    rcl_qop_queue;
  input  wire [JF_COUNT_W-1:0]     rcl_qop_count;
  output wire                      qm_rcl_qop_ready;

  // Rank engine
  output wire                      qm_valid_e0;
  output wire [JF_QUEUE_AW-1:0]    qm_queue_e0;
  output wire [JF_LEN_W-1:0]       qm_len_e0;
  output wire [JF_HRANK_W-1:0]     qm_hrank_e0;
  output wire [JF_TIME_W-1:0]      qm_time_e0;
  output wire [JF_CLASS_W-1:0]     qm_class_e2;
  output wire [JF_COST_W-1:0]      qm_cost_e2;
  output wire [JF_BUDGET_W-1:0]    qm_budget_e2;
  output wire                      qm_valid_e4;
  output wire                      qm_commit_e4;
  output wire                      qm_head_pre_e4;
  input  wire [JF_WKEY_W-1:0]      rank_wkey_e4;

  // Push FIFO
  output wire                      qm_push_valid;
  output wire [JF_QUEUE_AW-1:0]    qm_push_queue;
  output wire [JF_GEN_W-1:0]       qm_push_gen;
  output wire [JF_INDEX_W-1:0]     qm_push_index;
  output wire [JF_WKEY_W-1:0]      qm_push_wkey;
  output wire [JF_BACKLOG_W-1:0]   qm_push_mark;
  input  wire                      aft_push_afull;

  // Look-ahead reads
  input  wire                      aft_la_valid;
  input  wire [JF_INDEX_W-1:0]     aft_la_index;
  output wire [JF_PAY_W-1:0]       qm_la_payload;
  output wire [JF_NEXT_W-1:0]      qm_la_next;

  // Commit bus
  output wire                      qm_cmt_valid;
  output wire [JF_QUEUE_AW-1:0]    qm_cmt_queue;
  output wire [JF_ENQREP_W-1:0]    qm_cmt_enq;
  output wire                      qm_cmt_link_valid;
  output wire [JF_INDEX_W-1:0]     qm_cmt_link_index;
  output wire [JF_NEXT_W-1:0]      qm_cmt_link_next;
  output wire                      qm_disable_e4;
  output wire [JF_QUEUE_AW-1:0]    qm_disable_queue_e4;

  // Dequeue replica and decision bus
  output wire                      qm_rep_valid;
  output wire [JF_QUEUE_AW-1:0]    qm_rep_queue;
  input  wire [JF_DEQREP_W-1:0]    aft_rep_data;
  input  wire                      aft_dec_valid;
  input  wire [JF_QUEUE_AW-1:0]    aft_dec_queue;
  input  wire                      aft_dec_stale;
  input  wire                      aft_dec_last;
  input  wire [JF_DEQREP_W-1:0]    aft_dec_deq;
  input  wire                      aft_free_valid;
  input  wire [JF_INDEX_W-1:0]     aft_free_index;

  // Reclaim
  output wire                      qm_flush_valid;
  output wire [JF_QUEUE_AW-1:0]    qm_flush_queue;
  output wire [JF_COUNT_W-1:0]     qm_flush_count;
  output wire [JF_INDEX_W-1:0]     qm_flush_tail;
  input  wire                      rcl_walk_rd_valid;
  input  wire [JF_INDEX_W-1:0]     rcl_walk_rd_index;
  output wire [JF_INDEX_W-1:0]     qm_walk_next_index;
  input  wire                      rcl_back_rd_valid;
  input  wire [JF_INDEX_W-1:0]     rcl_back_rd_index;
  output wire [JF_INDEX_W-1:0]     qm_walk_prev_index;
  input  wire                      rcl_alloc_valid;
  input  wire [JF_INDEX_W-1:0]     rcl_alloc_index;
  output wire                      qm_rcl_alloc_ready;

  // Counters and status
  output wire                      qm_drop_valid;
  output wire [JF_QUEUE_AW-1:0]    qm_drop_queue;
  output wire [JF_COUNT_W-1:0]     qm_drop_amount;
  output wire                      qm_status_valid;
  output wire [JF_STATUS_W-1:0]    qm_status_code;
  output wire [JF_DCOUNT_W-1:0]    qm_free_count;
  output wire                      qm_idle;
  output wire                      qm_init_done;
  output wire [JF_DCOUNT_W-1:0]    qm_dbg_queued;
  // verilog_format: on

  // verilog_format: off
  localparam integer AW     = JF_QUEUE_AW;
  localparam integer RSP_CW = JF_RSP_FIFO_AW + 1;

  localparam [RSP_CW-1:0] RSP_SLOTS = JF_RSP_FIFO_DEPTH[RSP_CW-1:0];
  // verilog_format: on

  // ==========================================================================
  // Slot intake
  // ==========================================================================

  wire init_done;
  wire init_ok = regs_init_done && init_done;

  reg enq_ready_q;
  reg qop_ready_q;
  reg rcl_ready_q;
  reg turn_rcl_q;
  reg [RSP_CW-1:0] rsp_owed;

  wire beat_take = s_enq_tvalid && enq_ready_q;
  wire qop_take = regs_qop_valid && qop_ready_q;
  wire rcl_take = rcl_qop_valid && rcl_ready_q;
  wire rsp_take = m_rsp_tvalid && m_rsp_tready;

  // Responses owed: beats in the pipeline plus the response FIFO
  wire [     RSP_CW-1:0] rsp_owed_next = rsp_owed + {{(RSP_CW - 1) {1'b0}}, beat_take} -
      {{(RSP_CW - 1) {1'b0}}, rsp_take};

  // An operation is granted one cycle ahead and takes the slot that the
  // lowered s_enq_tready leaves free. The one being taken now is not asked
  // for again.
  wire want_qop = init_ok && regs_qop_valid && !qop_ready_q;
  wire want_rcl = init_ok && rcl_qop_valid && !rcl_ready_q;
  wire grant_rcl = want_rcl && (!want_qop || turn_rcl_q);
  wire grant_qop = want_qop && !grant_rcl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ready_q <= 1'b0;
      qop_ready_q <= 1'b0;
      rcl_ready_q <= 1'b0;
      turn_rcl_q  <= 1'b0;
      rsp_owed    <= {RSP_CW{1'b0}};
    end else begin
      enq_ready_q <= init_ok && !grant_qop && !grant_rcl && !aft_push_afull &&
          (rsp_owed_next < RSP_SLOTS);
      qop_ready_q <= grant_qop;
      rcl_ready_q <= grant_rcl;
      if (grant_qop || grant_rcl) begin
        turn_rcl_q <= grant_qop;
      end
      rsp_owed <= rsp_owed_next;
    end
  end

  assign s_enq_tready     = enq_ready_q;
  assign qm_qop_ready     = qop_ready_q;
  assign qm_rcl_qop_ready = rcl_ready_q;

  reg [     JF_SLOT_W-1:0] in_kind;
  reg [            AW-1:0] in_qaddr;
  reg                      in_op_write;
  reg [JF_QOP_FIELD_W-1:0] in_op_field;
  reg [              31:0] in_op_wdata;

  always @* begin
    in_kind     = JF_SLOT_NONE;
    in_qaddr    = s_enq_tdata[JF_ENQ_QUEUE_LSB+:AW];
    in_op_write = 1'b0;
    in_op_field = JF_QF_RECHECK;
    in_op_wdata = {{(32 - JF_COUNT_W) {1'b0}}, rcl_qop_count};
    if (beat_take) begin
      in_kind = JF_SLOT_BEAT;
    end else if (qop_take) begin
      in_kind     = JF_SLOT_QOP;
      in_qaddr    = regs_qop_queue;
      in_op_write = regs_qop_write;
      in_op_field = regs_qop_field;
      in_op_wdata = regs_qop_wdata;
    end else if (rcl_take) begin
      in_kind  = JF_SLOT_RCL;
      in_qaddr = rcl_qop_queue;
    end
  end

  // ==========================================================================
  // Enqueue pipeline
  // ==========================================================================

  wire                      tbl_rd_en;
  wire [            AW-1:0] tbl_rd_queue;
  wire [     JF_QCFG_W-1:0] cfg_rd_data;
  wire [    JF_ENQST_W-1:0] st_rd_data;
  wire                      cfg_wr_en;
  wire                      st_wr_en;
  wire [            AW-1:0] tbl_wr_queue;
  wire [     JF_QCFG_W-1:0] cfg_wr_data;
  wire [    JF_ENQST_W-1:0] st_wr_data;
  wire                      pay_wr_en;
  wire [    JF_INDEX_W-1:0] pay_wr_index;
  wire [      JF_PAY_W-1:0] pay_wr_data;
  wire                      link_wr_en;
  wire [    JF_INDEX_W-1:0] link_wr_index;
  wire [     JF_NEXT_W-1:0] link_wr_next;
  wire                      alloc_avail;
  wire [    JF_INDEX_W-1:0] alloc_index;
  wire                      alloc_take;
  wire                      rsp_wr_en;
  wire [ JF_RSP_FIFO_W-1:0] rsp_wr_data;
  wire                      front_busy;
  wire                      commit_busy;
  wire                      pipe_busy = front_busy || commit_busy;

  // Handoff from E3 to the commit stage
  wire                      dq_valid;
  wire [            AW-1:0] dq_qaddr;
  wire                      dq_stale;
  wire                      dq_last;
  wire [   JF_DEQREP_W-1:0] dq_deq;
  wire [     JF_SLOT_W-1:0] kind_e3;
  wire [            AW-1:0] qaddr_e3;
  wire [      JF_QID_W-1:0] qfield_e3;
  wire                      real_e3;
  wire                      bad_e3;
  wire [    JF_UNITS_W-1:0] units_e3;
  wire [      JF_LEN_W-1:0] len_e3;
  wire [   JF_HANDLE_W-1:0] handle_e3;
  wire                      write_e3;
  wire [JF_QOP_FIELD_W-1:0] field_e3;
  wire [              31:0] wdata_e3;
  wire [     JF_QCFG_W-1:0] cfg_next_e3;
  wire [    JF_ENQST_W-1:0] st_next_e3;
  wire [   JF_DEQREP_W-1:0] deq_next_e3;
  wire [    JF_COUNT_W-1:0] occ_next_e3;

  // Commit bus inside the pipeline
  wire                      cmt_st_wr;
  wire                      cmt_cfg_wr;
  wire                      cmt_rep_wr;
  wire [            AW-1:0] cmt_qaddr;
  wire [    JF_ENQST_W-1:0] st_new;
  wire [     JF_QCFG_W-1:0] cfg_new;
  wire [   JF_ENQREP_W-1:0] rep_new;

  jf_qm_pipe u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_kind         (in_kind),
      .in_qaddr        (in_qaddr),
      .in_beat         (s_enq_tdata),
      .in_time         (time_ns),
      .in_op_write     (in_op_write),
      .in_op_field     (in_op_field),
      .in_op_wdata     (in_op_wdata),
      .regs_queue_count(regs_queue_count),
      .qm_valid_e0     (qm_valid_e0),
      .qm_queue_e0     (qm_queue_e0),
      .qm_len_e0       (qm_len_e0),
      .qm_hrank_e0     (qm_hrank_e0),
      .qm_time_e0      (qm_time_e0),
      .qm_class_e2     (qm_class_e2),
      .qm_cost_e2      (qm_cost_e2),
      .qm_budget_e2    (qm_budget_e2),
      .tbl_rd_en       (tbl_rd_en),
      .tbl_rd_queue    (tbl_rd_queue),
      .cfg_rd_data     (cfg_rd_data),
      .st_rd_data      (st_rd_data),
      .aft_rep_data    (aft_rep_data),
      .cfg_wr_en       (cfg_wr_en),
      .st_wr_en        (st_wr_en),
      .tbl_wr_queue    (tbl_wr_queue),
      .cfg_wr_data     (cfg_wr_data),
      .st_wr_data      (st_wr_data),
      .aft_dec_valid   (aft_dec_valid),
      .aft_dec_queue   (aft_dec_queue),
      .aft_dec_stale   (aft_dec_stale),
      .aft_dec_last    (aft_dec_last),
      .aft_dec_deq     (aft_dec_deq),
      .dq_valid        (dq_valid),
      .dq_qaddr        (dq_qaddr),
      .dq_stale        (dq_stale),
      .dq_last         (dq_last),
      .dq_deq          (dq_deq),
      .kind_e3         (kind_e3),
      .qaddr_e3        (qaddr_e3),
      .qfield_e3       (qfield_e3),
      .real_e3         (real_e3),
      .bad_e3          (bad_e3),
      .units_e3        (units_e3),
      .len_e3          (len_e3),
      .handle_e3       (handle_e3),
      .write_e3        (write_e3),
      .field_e3        (field_e3),
      .wdata_e3        (wdata_e3),
      .cfg_next_e3     (cfg_next_e3),
      .st_next_e3      (st_next_e3),
      .deq_next_e3     (deq_next_e3),
      .occ_next_e3     (occ_next_e3),
      .cmt_st_wr       (cmt_st_wr),
      .cmt_cfg_wr      (cmt_cfg_wr),
      .cmt_qaddr       (cmt_qaddr),
      .st_new          (st_new),
      .cfg_new         (cfg_new),
      .init_done       (init_done),
      .busy            (front_busy)
  );

  jf_qm_commit u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_drain          (regs_drain),
      .kind_e3             (kind_e3),
      .qaddr_e3            (qaddr_e3),
      .qfield_e3           (qfield_e3),
      .real_e3             (real_e3),
      .bad_e3              (bad_e3),
      .units_e3            (units_e3),
      .len_e3              (len_e3),
      .handle_e3           (handle_e3),
      .write_e3            (write_e3),
      .field_e3            (field_e3),
      .wdata_e3            (wdata_e3),
      .cfg_next_e3         (cfg_next_e3),
      .st_next_e3          (st_next_e3),
      .deq_next_e3         (deq_next_e3),
      .occ_next_e3         (occ_next_e3),
      .dq_valid            (dq_valid),
      .dq_qaddr            (dq_qaddr),
      .dq_stale            (dq_stale),
      .dq_last             (dq_last),
      .dq_deq              (dq_deq),
      .qm_valid_e4         (qm_valid_e4),
      .qm_commit_e4        (qm_commit_e4),
      .qm_head_pre_e4      (qm_head_pre_e4),
      .rank_wkey_e4        (rank_wkey_e4),
      .alloc_avail         (alloc_avail),
      .alloc_index         (alloc_index),
      .alloc_take          (alloc_take),
      .cmt_st_wr           (cmt_st_wr),
      .cmt_cfg_wr          (cmt_cfg_wr),
      .cmt_rep_wr          (cmt_rep_wr),
      .cmt_qaddr           (cmt_qaddr),
      .st_new              (st_new),
      .cfg_new             (cfg_new),
      .rep_new             (rep_new),
      .pay_wr_en           (pay_wr_en),
      .pay_wr_index        (pay_wr_index),
      .pay_wr_data         (pay_wr_data),
      .link_wr_en          (link_wr_en),
      .link_wr_index       (link_wr_index),
      .link_wr_next        (link_wr_next),
      .qm_push_valid       (qm_push_valid),
      .qm_push_queue       (qm_push_queue),
      .qm_push_gen         (qm_push_gen),
      .qm_push_index       (qm_push_index),
      .qm_push_wkey        (qm_push_wkey),
      .qm_push_mark        (qm_push_mark),
      .qm_disable_e4       (qm_disable_e4),
      .qm_disable_queue_e4 (qm_disable_queue_e4),
      .qm_flush_valid      (qm_flush_valid),
      .qm_flush_queue      (qm_flush_queue),
      .qm_flush_count      (qm_flush_count),
      .qm_flush_tail       (qm_flush_tail),
      .qm_drop_valid       (qm_drop_valid),
      .qm_drop_queue       (qm_drop_queue),
      .qm_drop_amount      (qm_drop_amount),
      .qm_status_valid     (qm_status_valid),
      .qm_status_code      (qm_status_code),
      .qm_qop_commit       (qm_qop_commit),
      .qm_qop_commit_queue (qm_qop_commit_queue),
      .qm_qop_commit_field (qm_qop_commit_field),
      .qm_qop_commit_write (qm_qop_commit_write),
      .qm_qop_commit_wdata (qm_qop_commit_wdata),
      .qm_qop_commit_status(qm_qop_commit_status),
      .qm_qop_rdata        (qm_qop_rdata),
      .rsp_wr_en           (rsp_wr_en),
      .rsp_wr_data         (rsp_wr_data),
      .busy                (commit_busy)
  );

  assign qm_init_done      = init_done;
  assign qm_rep_valid      = tbl_rd_en;
  assign qm_rep_queue      = tbl_rd_queue;

  // Commit bus to the tracker
  assign qm_cmt_valid      = cmt_rep_wr;
  assign qm_cmt_queue      = cmt_qaddr;
  assign qm_cmt_enq        = rep_new;
  assign qm_cmt_link_valid = link_wr_en;
  assign qm_cmt_link_index = link_wr_index;
  assign qm_cmt_link_next  = link_wr_next;

  // ==========================================================================
  // Store and free lists
  // ==========================================================================

  jf_qm_store u_store (
      .clk               (clk),
      .tbl_rd_en         (tbl_rd_en),
      .tbl_rd_queue      (tbl_rd_queue),
      .cfg_rd_data       (cfg_rd_data),
      .st_rd_data        (st_rd_data),
      .cfg_wr_en         (cfg_wr_en),
      .st_wr_en          (st_wr_en),
      .tbl_wr_queue      (tbl_wr_queue),
      .cfg_wr_data       (cfg_wr_data),
      .st_wr_data        (st_wr_data),
      .pay_wr_en         (pay_wr_en),
      .pay_wr_index      (pay_wr_index),
      .pay_wr_data       (pay_wr_data),
      .link_wr_en        (link_wr_en),
      .link_wr_index     (link_wr_index),
      .link_wr_next      (link_wr_next),
      .aft_la_valid      (aft_la_valid),
      .aft_la_index      (aft_la_index),
      .qm_la_payload     (qm_la_payload),
      .qm_la_next        (qm_la_next),
      .rcl_walk_rd_valid (rcl_walk_rd_valid),
      .rcl_walk_rd_index (rcl_walk_rd_index),
      .qm_walk_next_index(qm_walk_next_index),
      .rcl_back_rd_valid (rcl_back_rd_valid),
      .rcl_back_rd_index (rcl_back_rd_index),
      .qm_walk_prev_index(qm_walk_prev_index)
  );

  jf_qm_free u_free (
      .clk               (clk),
      .rst_n             (rst_n),
      .aft_free_valid    (aft_free_valid),
      .aft_free_index    (aft_free_index),
      .rcl_alloc_valid   (rcl_alloc_valid),
      .rcl_alloc_index   (rcl_alloc_index),
      .qm_rcl_alloc_ready(qm_rcl_alloc_ready),
      .alloc_take        (alloc_take),
      .alloc_avail       (alloc_avail),
      .alloc_index       (alloc_index),
      .free_count        (qm_free_count)
  );

  // ==========================================================================
  // Response FIFO
  // ==========================================================================

  wire                     rsp_empty;
  wire [JF_RSP_FIFO_W-1:0] rsp_rd_data;

  jf_fifo #(
      .DEPTH(JF_RSP_FIFO_DEPTH),
      .AW   (JF_RSP_FIFO_AW),
      .WIDTH(JF_RSP_FIFO_W)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (rsp_wr_en),
      .wr_data(rsp_wr_data),
      .rd_en  (m_rsp_tready),
      .rd_data(rsp_rd_data),
      .empty  (rsp_empty),
      .full   (),
      .count  ()
  );

  assign m_rsp_tvalid = !rsp_empty;
  assign m_rsp_tdata  = {{(JF_RSP_DATA_W - JF_RSP_FIFO_W) {1'b0}}, rsp_rd_data};

  // ==========================================================================
  // Queued descriptors and idle
  // ==========================================================================

  // Follows the tracker's own count: a pop leaves the queue in its decision
  // cycle and a flushed list in its commit cycle
  reg  [JF_DCOUNT_W-1:0] queued;

  wire                   live_pop = aft_dec_valid && !aft_dec_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= {JF_DCOUNT_W{1'b0}};
    end else begin
      queued <= queued + {{(JF_DCOUNT_W - 1) {1'b0}}, alloc_take} -
          {{(JF_DCOUNT_W - 1) {1'b0}}, live_pop} -
          (qm_flush_valid ? qm_flush_count[JF_DCOUNT_W-1:0] : {JF_DCOUNT_W{1'b0}});
    end
  end

  assign qm_dbg_queued = queued;
  assign qm_idle       = !pipe_busy && rsp_empty && (queued == {JF_DCOUNT_W{1'b0}});

endmodule
