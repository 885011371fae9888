// ============================================================================
// jf_pifo_top.v : Jarafuel-PIFO top level, instances and wiring
// ============================================================================

module jf_pifo_top (
    clk,
    rst_n,
    s_enq_tvalid,
    s_enq_tready,
    s_enq_tdata,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata,
    mac_credit_valid,
    mac_credit_count,
    time_ns,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp
);

  // verilog_format: off
`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            s_enq_tvalid;
  output wire                            s_enq_tready;
  input  wire [JF_ENQ_DATA_W-1:0]        s_enq_tdata;
  output wire                            m_rsp_tvalid;
  input  wire                            m_rsp_tready;
  output wire [JF_RSP_DATA_W-1:0]        m_rsp_tdata;
  output wire                            m_deq_tvalid;
  input  wire                            m_deq_tready;
  output wire [JF_DEQ_DATA_W-1:0]        m_deq_tdata;
  input  wire                            mac_credit_valid;
  input  wire [JF_CREDIT_W-1:0]          mac_credit_count;
  input  wire [JF_TIME_W-1:0]            time_ns;
  input  wire                            s_axil_awvalid;
  output wire                            s_axil_awready;
  input  wire [JF_AXIL_AW-1:0]           s_axil_awaddr;
  input  wire [2:0]                      s_axil_awprot;
  input  wire                            s_axil_wvalid;
  output wire                            s_axil_wready;
  input  wire [31:0]                     s_axil_wdata;
  input  wire [3:0]                      s_axil_wstrb;
  output wire                            s_axil_bvalid;
  input  wire                            s_axil_bready;
  output wire [1:0]                      s_axil_bresp;
  input  wire                            s_axil_arvalid;
  output wire                            s_axil_arready;
  input  wire [JF_AXIL_AW-1:0]           s_axil_araddr;
  input  wire [2:0]                      s_axil_arprot;
  output wire                            s_axil_rvalid;
  input  wire                            s_axil_rready;
  output wire [31:0]                     s_axil_rdata;
  output wire [1:0]                      s_axil_rresp;

// verilog_format: on

  // ==========================================================================
  // Wiring
  // ==========================================================================

  // Registers
  wire                      regs_init_done;
  wire [   JF_POLICY_W-1:0] regs_policy;
  wire                      regs_sp_mode;
  wire [   JF_QCOUNT_W-1:0] regs_queue_count;
  wire                      regs_drain;
  wire [               3:0] regs_wfq_shift;
  wire [  JF_BALANCE_W-1:0] regs_credit_limit;
  wire                      regs_credit_load;
  wire                      regs_qop_valid;
  wire                      regs_qop_write;
  wire [JF_QOP_FIELD_W-1:0] regs_qop_field;
  wire [   JF_QUEUE_AW-1:0] regs_qop_queue;
  wire [              31:0] regs_qop_wdata;

  // Queue manager
  wire                      qm_qop_ready;
  wire                      qm_qop_commit;
  wire [   JF_QUEUE_AW-1:0] qm_qop_commit_queue;
  wire [JF_QOP_FIELD_W-1:0] qm_qop_commit_field;
  wire                      qm_qop_commit_write;
  wire [              31:0] qm_qop_commit_wdata;
  wire [   JF_QOP_ST_W-1:0] qm_qop_commit_status;
  wire [              31:0] qm_qop_rdata;
  wire                      qm_rcl_qop_ready;
  wire                      qm_valid_e0;
  wire [   JF_QUEUE_AW-1:0] qm_queue_e0;
  wire [      JF_LEN_W-1:0] qm_len_e0;
  wire [    JF_HRANK_W-1:0] qm_hrank_e0;
  wire [     JF_TIME_W-1:0] qm_time_e0;
  wire [    JF_CLASS_W-1:0] qm_class_e2;
  wire [     JF_COST_W-1:0] qm_cost_e2;
  wire [   JF_BUDGET_W-1:0] qm_budget_e2;
  wire                      qm_valid_e4;
  wire                      qm_commit_e4;
  wire                      qm_head_pre_e4;
  wire                      qm_push_valid;
  wire [   JF_QUEUE_AW-1:0] qm_push_queue;
  wire [      JF_GEN_W-1:0] qm_push_gen;
  wire [    JF_INDEX_W-1:0] qm_push_index;
  wire [     JF_WKEY_W-1:0] qm_push_wkey;
  wire [  JF_BACKLOG_W-1:0] qm_push_mark;
  wire [      JF_PAY_W-1:0] qm_la_payload;
  wire [     JF_NEXT_W-1:0] qm_la_next;
  wire                      qm_cmt_valid;
  wire [   JF_QUEUE_AW-1:0] qm_cmt_queue;
  wire [   JF_ENQREP_W-1:0] qm_cmt_enq;
  wire                      qm_cmt_link_valid;
  wire [    JF_INDEX_W-1:0] qm_cmt_link_index;
  wire [     JF_NEXT_W-1:0] qm_cmt_link_next;
  wire                      qm_disable_e4;
  wire [   JF_QUEUE_AW-1:0] qm_disable_queue_e4;
  wire                      qm_rep_valid;
  wire [   JF_QUEUE_AW-1:0] qm_rep_queue;
  wire                      qm_flush_valid;
  wire [   JF_QUEUE_AW-1:0] qm_flush_queue;
  wire [    JF_COUNT_W-1:0] qm_flush_count;
  wire [    JF_INDEX_W-1:0] qm_flush_tail;
  wire [    JF_INDEX_W-1:0] qm_walk_next_index;
  wire [    JF_INDEX_W-1:0] qm_walk_prev_index;
  wire                      qm_rcl_alloc_ready;
  wire                      qm_drop_valid;
  wire [   JF_QUEUE_AW-1:0] qm_drop_queue;
  wire [    JF_COUNT_W-1:0] qm_drop_amount;
  wire                      qm_status_valid;
  wire [   JF_STATUS_W-1:0] qm_status_code;
  wire [   JF_DCOUNT_W-1:0] qm_free_count;
  wire                      qm_idle;
  wire                      qm_init_done;
  wire [   JF_DCOUNT_W-1:0] qm_dbg_queued;

  // Rank engine
  wire [     JF_WKEY_W-1:0] rank_wkey_e4;
  wire [     JF_WKEY_W-1:0] rank_base_w;
  wire [     JF_WKEY_W-1:0] rank_high_w;
  wire [ 8*JF_WROUND_W-1:0] rank_sp_rb;
  wire [ 8*JF_WROUND_W-1:0] rank_sp_rh;
  wire [     JF_WKEY_W-1:0] rank_base_q;
  wire [     JF_WKEY_W-1:0] rank_high_q;
  wire [ 8*JF_WROUND_W-1:0] rank_sp_rb_q;
  wire [ 8*JF_WROUND_W-1:0] rank_sp_rh_q;
  wire [               7:0] rank_sp_empty_q;
  wire                      rank_init_done;

  // Tracker
  wire                      aft_push_afull;
  wire [               7:0] aft_push_wr_count;
  wire [               7:0] aft_push_rd_count;
  wire                      aft_push_head_valid;
  wire [     JF_WKEY_W-1:0] aft_push_head_wkey;
  wire                      aft_la_valid;
  wire [    JF_INDEX_W-1:0] aft_la_index;
  wire [   JF_DEQREP_W-1:0] aft_rep_data;
  wire                      aft_dec_valid;
  wire [   JF_QUEUE_AW-1:0] aft_dec_queue;
  wire                      aft_dec_stale;
  wire                      aft_dec_last;
  wire [   JF_DEQREP_W-1:0] aft_dec_deq;
  wire                      aft_free_valid;
  wire [    JF_INDEX_W-1:0] aft_free_index;
  wire [    JF_INDEX_W-1:0] aft_head_rd_index;
  wire [     JF_WKEY_W-1:0] aft_enter_wkey;
  wire                      aft_pop_valid;
  wire [   JF_QUEUE_AW-1:0] aft_pop_queue;
  wire [    JF_INDEX_W-1:0] aft_pop_index;
  wire [      JF_KEY_W-1:0] aft_pop_key;
  wire [      JF_PAY_W-1:0] aft_pop_payload;
  wire                      aft_stale_valid;
  wire                      aft_clamp_valid;
  wire                      aft_idle;
  wire                      aft_init_done;
  wire [   JF_DCOUNT_W-1:0] aft_dbg_inflight;

  // Tree
  wire                      tree_op_valid;
  wire                      tree_op_ready;
  wire [       JF_OP_W-1:0] tree_op_kind;
  wire [    JF_ENTRY_W-1:0] tree_op_entry;
  wire [    JF_CLAMP_W-1:0] tree_op_clamp;
  wire [      JF_KEY_W-1:0] tree_op_push_key;
  wire [    JF_CLAMP_W-1:0] tree_op_push_clamp;
  wire                      tree_op_refill;
  wire [      JF_KEY_W-1:0] tree_op_refill_key;
  wire [    JF_CLAMP_W-1:0] tree_op_refill_clamp;
  wire [    JF_ENTRY_W-1:0] tree_pop_entry;
  wire                      tree_first_valid;
  wire [    JF_ENTRY_W-1:0] tree_first_entry;
  wire                      tree_first_young;
  wire                      tree_second_valid;
  wire [    JF_ENTRY_W-1:0] tree_second_entry;
  wire [              15:0] tree_count;
  wire                      tree_empty;

  // Dequeue handoff
  wire                      deq_grant;
  wire [  JF_BALANCE_W-1:0] deq_balance;
  wire                      deq_idle;

  // Reclaim
  wire                      rcl_head_rd_valid;
  wire [   JF_QUEUE_AW-1:0] rcl_head_rd_queue;
  wire                      rcl_walk_rd_valid;
  wire [    JF_INDEX_W-1:0] rcl_walk_rd_index;
  wire                      rcl_back_rd_valid;
  wire [    JF_INDEX_W-1:0] rcl_back_rd_index;
  wire                      rcl_alloc_valid;
  wire [    JF_INDEX_W-1:0] rcl_alloc_index;
  wire                      rcl_qop_valid;
  wire [   JF_QUEUE_AW-1:0] rcl_qop_queue;
  wire [    JF_COUNT_W-1:0] rcl_qop_count;
  wire [   JF_DCOUNT_W-1:0] rcl_free_count;
  wire                      rcl_idle;
  wire                      rcl_init_done;
  wire [   JF_DCOUNT_W-1:0] rcl_dbg_held;

  // ==========================================================================
  // Queue manager
  // ==========================================================================

  jf_qm u_qm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_enq_tvalid        (s_enq_tvalid),
      .s_enq_tready        (s_enq_tready),
      .s_enq_tdata         (s_enq_tdata),
      .m_rsp_tvalid        (m_rsp_tvalid),
      .m_rsp_tready        (m_rsp_tready),
      .m_rsp_tdata         (m_rsp_tdata),
      .time_ns             (time_ns),
      .regs_init_done      (regs_init_done),
      .regs_queue_count    (regs_queue_count),
      .regs_drain          (regs_drain),
      .regs_qop_valid      (regs_qop_valid),
      .regs_qop_write      (regs_qop_write),
      .regs_qop_field      (regs_qop_field),
      .regs_qop_queue      (regs_qop_queue),
      .regs_qop_wdata      (regs_qop_wdata),
      .qm_qop_ready        (qm_qop_ready),
      .qm_qop_commit       (qm_qop_commit),
      .qm_qop_commit_queue (qm_qop_commit_queue),
      .qm_qop_commit_field (qm_qop_commit_field),
      .qm_qop_commit_write (qm_qop_commit_write),
      .qm_qop_commit_wdata (qm_qop_commit_wdata),
      .qm_qop_commit_status(qm_qop_commit_status),
      .qm_qop_rdata        (qm_qop_rdata),
      .rcl_qop_valid       (rcl_qop_valid),
      .rcl_qop_queue       (rcl_qop_queue),
      .rcl_qop_count       (rcl_qop_count),
      .qm_rcl_qop_ready    (qm_rcl_qop_ready),
      .qm_valid_e0         (qm_valid_e0),
      .qm_queue_e0         (qm_queue_e0),
      .qm_len_e0           (qm_len_e0),
      .qm_hrank_e0         (qm_hrank_e0),
      .qm_time_e0          (qm_time_e0),
      .qm_class_e2         (qm_class_e2),
      .qm_cost_e2          (qm_cost_e2),
      .qm_budget_e2        (qm_budget_e2),
      .qm_valid_e4         (qm_valid_e4),
      .qm_commit_e4        (qm_commit_e4),
      .qm_head_pre_e4      (qm_head_pre_e4),
      .rank_wkey_e4        (rank_wkey_e4),
      .qm_push_valid       (qm_push_valid),
      .qm_push_queue       (qm_push_queue),
      .qm_push_gen         (qm_push_gen),
      .qm_push_index       (qm_push_index),
      .qm_push_wkey        (qm_push_wkey),
      .qm_push_mark        (qm_push_mark),
      .aft_push_afull      (aft_push_afull),
      .aft_la_valid        (aft_la_valid),
      .aft_la_index        (aft_la_index),
      .qm_la_payload       (qm_la_payload),
      .qm_la_next          (qm_la_next),
      .qm_cmt_valid        (qm_cmt_valid),
      .qm_cmt_queue        (qm_cmt_queue),
      .qm_cmt_enq          (qm_cmt_enq),
      .qm_cmt_link_valid   (qm_cmt_link_valid),
      .qm_cmt_link_index   (qm_cmt_link_index),
      .qm_cmt_link_next    (qm_cmt_link_next),
      .qm_disable_e4       (qm_disable_e4),
      .qm_disable_queue_e4 (qm_disable_queue_e4),
      .qm_rep_valid        (qm_rep_valid),
      .qm_rep_queue        (qm_rep_queue),
      .aft_rep_data        (aft_rep_data),
      .aft_dec_valid       (aft_dec_valid),
      .aft_dec_queue       (aft_dec_queue),
      .aft_dec_stale       (aft_dec_stale),
      .aft_dec_last        (aft_dec_last),
      .aft_dec_deq         (aft_dec_deq),
      .aft_free_valid      (aft_free_valid),
      .aft_free_index      (aft_free_index),
      .qm_flush_valid      (qm_flush_valid),
      .qm_flush_queue      (qm_flush_queue),
      .qm_flush_count      (qm_flush_count),
      .qm_flush_tail       (qm_flush_tail),
      .rcl_walk_rd_valid   (rcl_walk_rd_valid),
      .rcl_walk_rd_index   (rcl_walk_rd_index),
      .qm_walk_next_index  (qm_walk_next_index),
      .rcl_back_rd_valid   (rcl_back_rd_valid),
      .rcl_back_rd_index   (rcl_back_rd_index),
      .qm_walk_prev_index  (qm_walk_prev_index),
      .rcl_alloc_valid     (rcl_alloc_valid),
      .rcl_alloc_index     (rcl_alloc_index),
      .qm_rcl_alloc_ready  (qm_rcl_alloc_ready),
      .qm_drop_valid       (qm_drop_valid),
      .qm_drop_queue       (qm_drop_queue),
      .qm_drop_amount      (qm_drop_amount),
      .qm_status_valid     (qm_status_valid),
      .qm_status_code      (qm_status_code),
      .qm_free_count       (qm_free_count),
      .qm_idle             (qm_idle),
      .qm_init_done        (qm_init_done),
      .qm_dbg_queued       (qm_dbg_queued)
  );

  // ==========================================================================
  // Rank engine
  // ==========================================================================

  jf_rank u_rank (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_policy        (regs_policy),
      .regs_wfq_shift     (regs_wfq_shift),
      .qm_valid_e0        (qm_valid_e0),
      .qm_queue_e0        (qm_queue_e0),
      .qm_len_e0          (qm_len_e0),
      .qm_hrank_e0        (qm_hrank_e0),
      .qm_tick_e0         (qm_time_e0[JF_TICK_LSB+:JF_WKEY_W]),
      .qm_class_e2        (qm_class_e2),
      .qm_cost_e2         (qm_cost_e2),
      .qm_budget_e2       (qm_budget_e2),
      .qm_valid_e4        (qm_valid_e4),
      .qm_commit_e4       (qm_commit_e4),
      .qm_head_pre_e4     (qm_head_pre_e4),
      .rank_wkey_e4       (rank_wkey_e4),
      .tree_op_valid      (tree_op_valid),
      .tree_op_ready      (tree_op_ready),
      .tree_op_kind       (tree_op_kind),
      .tree_pop_entry     (tree_pop_entry),
      .tree_first_valid   (tree_first_valid),
      .tree_first_entry   (tree_first_entry),
      .tree_first_young   (tree_first_young),
      .tree_empty         (tree_empty),
      .aft_enter_wkey     (aft_enter_wkey),
      .aft_push_head_valid(aft_push_head_valid),
      .aft_push_head_wkey (aft_push_head_wkey),
      .rank_base_w        (rank_base_w),
      .rank_high_w        (rank_high_w),
      .rank_sp_rb         (rank_sp_rb),
      .rank_sp_rh         (rank_sp_rh),
      .rank_base_q        (rank_base_q),
      .rank_high_q        (rank_high_q),
      .rank_sp_rb_q       (rank_sp_rb_q),
      .rank_sp_rh_q       (rank_sp_rh_q),
      .rank_sp_empty_q    (rank_sp_empty_q),
      .rank_init_done     (rank_init_done)
  );

  // ==========================================================================
  // Active-flow tracker
  // ==========================================================================

  jf_aft u_aft (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_policy         (regs_policy),
      .qm_push_valid       (qm_push_valid),
      .qm_push_queue       (qm_push_queue),
      .qm_push_gen         (qm_push_gen),
      .qm_push_index       (qm_push_index),
      .qm_push_wkey        (qm_push_wkey),
      .qm_push_mark        (qm_push_mark),
      .aft_push_afull      (aft_push_afull),
      .aft_push_wr_count   (aft_push_wr_count),
      .aft_push_rd_count   (aft_push_rd_count),
      .aft_push_head_valid (aft_push_head_valid),
      .aft_push_head_wkey  (aft_push_head_wkey),
      .aft_la_valid        (aft_la_valid),
      .aft_la_index        (aft_la_index),
      .qm_la_payload       (qm_la_payload),
      .qm_la_next          (qm_la_next),
      .qm_cmt_valid        (qm_cmt_valid),
      .qm_cmt_queue        (qm_cmt_queue),
      .qm_cmt_enq          (qm_cmt_enq),
      .qm_cmt_link_valid   (qm_cmt_link_valid),
      .qm_cmt_link_index   (qm_cmt_link_index),
      .qm_cmt_link_next    (qm_cmt_link_next),
      .qm_disable_e4       (qm_disable_e4),
      .qm_disable_queue_e4 (qm_disable_queue_e4),
      .qm_rep_valid        (qm_rep_valid),
      .qm_rep_queue        (qm_rep_queue),
      .aft_rep_data        (aft_rep_data),
      .aft_dec_valid       (aft_dec_valid),
      .aft_dec_queue       (aft_dec_queue),
      .aft_dec_stale       (aft_dec_stale),
      .aft_dec_last        (aft_dec_last),
      .aft_dec_deq         (aft_dec_deq),
      .aft_free_valid      (aft_free_valid),
      .aft_free_index      (aft_free_index),
      .rcl_head_rd_valid   (rcl_head_rd_valid),
      .rcl_head_rd_queue   (rcl_head_rd_queue),
      .aft_head_rd_index   (aft_head_rd_index),
      .tree_op_valid       (tree_op_valid),
      .tree_op_ready       (tree_op_ready),
      .tree_op_kind        (tree_op_kind),
      .tree_op_entry       (tree_op_entry),
      .tree_op_clamp       (tree_op_clamp),
      .tree_op_push_key    (tree_op_push_key),
      .tree_op_push_clamp  (tree_op_push_clamp),
      .tree_op_refill      (tree_op_refill),
      .tree_op_refill_key  (tree_op_refill_key),
      .tree_op_refill_clamp(tree_op_refill_clamp),
      .tree_first_valid    (tree_first_valid),
      .tree_first_entry    (tree_first_entry),
      .tree_first_young    (tree_first_young),
      .tree_second_valid   (tree_second_valid),
      .tree_second_entry   (tree_second_entry),
      .tree_empty          (tree_empty),
      .rank_base_q         (rank_base_q),
      .rank_high_q         (rank_high_q),
      .rank_sp_rb_q        (rank_sp_rb_q),
      .rank_sp_rh_q        (rank_sp_rh_q),
      .rank_sp_empty_q     (rank_sp_empty_q),
      .aft_enter_wkey      (aft_enter_wkey),
      .deq_grant           (deq_grant),
      .aft_pop_valid       (aft_pop_valid),
      .aft_pop_queue       (aft_pop_queue),
      .aft_pop_index       (aft_pop_index),
      .aft_pop_key         (aft_pop_key),
      .aft_pop_payload     (aft_pop_payload),
      .aft_stale_valid     (aft_stale_valid),
      .aft_clamp_valid     (aft_clamp_valid),
      .aft_idle            (aft_idle),
      .aft_init_done       (aft_init_done),
      .aft_dbg_inflight    (aft_dbg_inflight)
  );

  // ==========================================================================
  // PIFO tree
  // ==========================================================================

  jf_tree u_tree (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tree_sp_mode        (regs_sp_mode),
      .tree_op_valid       (tree_op_valid),
      .tree_op_ready       (tree_op_ready),
      .tree_op_kind        (tree_op_kind),
      .tree_op_entry       (tree_op_entry),
      .tree_op_clamp       (tree_op_clamp),
      .tree_op_push_key    (tree_op_push_key),
      .tree_op_push_clamp  (tree_op_push_clamp),
      .tree_op_refill      (tree_op_refill),
      .tree_op_refill_key  (tree_op_refill_key),
      .tree_op_refill_clamp(tree_op_refill_clamp),
      .tree_pop_entry      (tree_pop_entry),
      .tree_first_valid    (tree_first_valid),
      .tree_first_entry    (tree_first_entry),
      .tree_first_young    (tree_first_young),
      .tree_second_valid   (tree_second_valid),
      .tree_second_entry   (tree_second_entry),
      .tree_count          (tree_count),
      .tree_empty          (tree_empty)
  );

  // ==========================================================================
  // Dequeue handoff
  // ==========================================================================

  jf_deq u_deq (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_init_done   (regs_init_done),
      .regs_credit_limit(regs_credit_limit),
      .regs_credit_load (regs_credit_load),
      .mac_credit_valid (mac_credit_valid),
      .mac_credit_count (mac_credit_count),
      .aft_pop_valid    (aft_pop_valid),
      .aft_pop_queue    (aft_pop_queue),
      .aft_pop_key      (aft_pop_key),
      .aft_pop_payload  (aft_pop_payload),
      .deq_grant        (deq_grant),
      .m_deq_tvalid     (m_deq_tvalid),
      .m_deq_tready     (m_deq_tready),
      .m_deq_tdata      (m_deq_tdata),
      .deq_balance      (deq_balance),
      .deq_idle         (deq_idle)
  );

  // ==========================================================================
  // Flush and reclaim
  // ==========================================================================

  jf_reclaim u_reclaim (
      .clk               (clk),
      .rst_n             (rst_n),
      .qm_flush_valid    (qm_flush_valid),
      .qm_flush_queue    (qm_flush_queue),
      .qm_flush_count    (qm_flush_count),
      .qm_flush_tail     (qm_flush_tail),
      .aft_push_wr_count (aft_push_wr_count),
      .aft_push_rd_count (aft_push_rd_count),
      .rcl_head_rd_valid (rcl_head_rd_valid),
      .rcl_head_rd_queue (rcl_head_rd_queue),
      .aft_head_rd_index (aft_head_rd_index),
      .rcl_walk_rd_valid (rcl_walk_rd_valid),
      .rcl_walk_rd_index (rcl_walk_rd_index),
      .qm_walk_next_index(qm_walk_next_index),
      .rcl_back_rd_valid (rcl_back_rd_valid),
      .rcl_back_rd_index (rcl_back_rd_index),
      .qm_walk_prev_index(qm_walk_prev_index),
      .rcl_alloc_valid   (rcl_alloc_valid),
      .rcl_alloc_index   (rcl_alloc_index),
      .qm_rcl_alloc_ready(qm_rcl_alloc_ready),
      .rcl_qop_valid     (rcl_qop_valid),
      .rcl_qop_queue     (rcl_qop_queue),
      .rcl_qop_count     (rcl_qop_count),
      .qm_rcl_qop_ready  (qm_rcl_qop_ready),
      .rcl_free_count    (rcl_free_count),
      .rcl_idle          (rcl_idle),
      .rcl_init_done     (rcl_init_done),
      .rcl_dbg_held      (rcl_dbg_held)
  );

  // ==========================================================================
  // Registers and counters
  // ==========================================================================

  jf_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .regs_init_done      (regs_init_done),
      .regs_policy         (regs_policy),
      .regs_sp_mode        (regs_sp_mode),
      .regs_queue_count    (regs_queue_count),
      .regs_drain          (regs_drain),
      .regs_wfq_shift      (regs_wfq_shift),
      .regs_credit_limit   (regs_credit_limit),
      .regs_credit_load    (regs_credit_load),
      .regs_qop_valid      (regs_qop_valid),
      .regs_qop_write      (regs_qop_write),
      .regs_qop_field      (regs_qop_field),
      .regs_qop_queue      (regs_qop_queue),
      .regs_qop_wdata      (regs_qop_wdata),
      .qm_qop_ready        (qm_qop_ready),
      .qm_qop_commit       (qm_qop_commit),
      .qm_qop_commit_field (qm_qop_commit_field),
      .qm_qop_commit_status(qm_qop_commit_status),
      .qm_qop_rdata        (qm_qop_rdata),
      .qm_drop_valid       (qm_drop_valid),
      .qm_drop_queue       (qm_drop_queue),
      .qm_drop_amount      (qm_drop_amount),
      .qm_status_valid     (qm_status_valid),
      .qm_status_code      (qm_status_code),
      .qm_free_count       (qm_free_count),
      .qm_idle             (qm_idle),
      .qm_init_done        (qm_init_done),
      .aft_pop_valid       (aft_pop_valid),
      .aft_pop_queue       (aft_pop_queue),
      .aft_stale_valid     (aft_stale_valid),
      .aft_clamp_valid     (aft_clamp_valid),
      .aft_idle            (aft_idle),
      .aft_init_done       (aft_init_done),
      .rank_init_done      (rank_init_done),
      .rcl_free_count      (rcl_free_count),
      .rcl_idle            (rcl_idle),
      .rcl_init_done       (rcl_init_done),
      .deq_idle            (deq_idle),
      .deq_balance         (deq_balance),
      .tree_count          (tree_count),
      .tree_empty          (tree_empty),
      .tree_first_valid    (tree_first_valid),
      .tree_first_key      (tree_first_entry[JF_ENTRY_KEY_LSB+:JF_KEY_W])
  );

endmodule
