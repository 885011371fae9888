// ============================================================================
// jf_qm_commit.v : enqueue checks, commit and head-arrival push
// ============================================================================

module jf_qm_commit (
    clk,
    rst_n,
    regs_drain,
    e3_kind,
    e3_qaddr,
    e3_qfield,
    e3_real,
    e3_bad,
    e3_units,
    e3_len,
    e3_handle,
    e3_write,
    e3_field,
    e3_wdata,
    e3_cfg_next,
    e3_st_next,
    e3_deq_next,
    e3_occ_next,
    dq_valid,
    dq_qaddr,
    dq_stale,
    dq_last,
    dq_deq,
    qm_e4_valid,
    qm_e4_commit,
    qm_e4_head_pre,
    rank_e4_wkey,
    alloc_avail,
    alloc_index,
    alloc_take,
    cmt_st_wr,
    cmt_cfg_wr,
    cmt_rep_wr,
    cmt_qaddr,
    st_new,
    cfg_new,
    rep_new,
    pay_wr_en,
    pay_wr_index,
    pay_wr_data,
    link_wr_en,
    link_wr_index,
    link_wr_next,
    qm_push_valid,
    qm_push_queue,
    qm_push_gen,
    qm_push_index,
    qm_push_wkey,
    qm_e4_disable,
    qm_e4_disable_queue,
    qm_flush_valid,
    qm_flush_queue,
    qm_flush_count,
    qm_drop_valid,
    qm_drop_queue,
    qm_drop_amount,
    qm_status_valid,
    qm_status_code,
    qm_qop_commit,
    qm_qop_commit_queue,
    qm_qop_commit_field,
    qm_qop_commit_write,
    qm_qop_commit_wdata,
    qm_qop_commit_status,
    qm_qop_rdata,
    rsp_wr_en,
    rsp_wr_data,
    busy
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Local definitions
  // ==========================================================================

  // verilog_format: off
  localparam integer RSP_W = JF_STATUS_W + JF_QID_W + JF_HANDLE_W;
  localparam integer AW    = JF_QUEUE_AW;

  localparam [1:0] SLOT_NONE = 2'd0;
  localparam [1:0] SLOT_BEAT = 2'd1;
  localparam [1:0] SLOT_QOP  = 2'd2;
  localparam [1:0] SLOT_RCL  = 2'd3;

  localparam [JF_COUNT_W-1:0]  STALE_LIMIT = JF_STALE_LIMIT[JF_COUNT_W-1:0];
  // verilog_format: on

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      regs_drain;

  // Slot in E3
  input  wire [1:0]                e3_kind;
  input  wire [AW-1:0]             e3_qaddr;
  input  wire [JF_QID_W-1:0]       e3_qfield;
  input  wire                      e3_real;
  input  wire                      e3_bad;
  input  wire [JF_UNITS_W-1:0]     e3_units;
  input  wire [JF_LEN_W-1:0]       e3_len;
  input  wire [JF_HANDLE_W-1:0]    e3_handle;
  input  wire                      e3_write;
  input  wire [JF_QOP_FIELD_W-1:0] e3_field;
  input  wire [31:0]               e3_wdata;
  input  wire [JF_QCFG_W-1:0]      e3_cfg_next;
  input  wire [JF_ENQST_W-1:0]     e3_st_next;
  input  wire [JF_DEQREP_W-1:0]    e3_deq_next;
  input  wire [JF_COUNT_W-1:0]     e3_occ_next;

  // Decisions of the previous cycle
  input  wire                      dq_valid;
  input  wire [AW-1:0]             dq_qaddr;
  input  wire                      dq_stale;
  input  wire                      dq_last;
  input  wire [JF_DEQREP_W-1:0]    dq_deq;

  // Rank engine
  output wire                      qm_e4_valid;
  output wire                      qm_e4_commit;
  output wire                      qm_e4_head_pre;
  input  wire [JF_WKEY_W-1:0]      rank_e4_wkey;

  // Allocation
  input  wire                      alloc_avail;
  input  wire [JF_INDEX_W-1:0]     alloc_index;
  output wire                      alloc_take;

  // Commit bus and store writes
  output wire                      cmt_st_wr;
  output wire                      cmt_cfg_wr;
  output wire                      cmt_rep_wr;
  output wire [AW-1:0]             cmt_qaddr;
  output wire [JF_ENQST_W-1:0]     st_new;
  output wire [JF_QCFG_W-1:0]      cfg_new;
  output wire [JF_ENQREP_W-1:0]    rep_new;
  output wire                      pay_wr_en;
  output wire [JF_INDEX_W-1:0]     pay_wr_index;
  output wire [JF_PAY_W-1:0]       pay_wr_data;
  output wire                      link_wr_en;
  output wire [JF_INDEX_W-1:0]     link_wr_index;
  output wire [JF_NEXT_W-1:0]      link_wr_next;

  // Push FIFO
  output wire                      qm_push_valid;
  output wire [AW-1:0]             qm_push_queue;
  output wire [JF_GEN_W-1:0]       qm_push_gen;
  output wire [JF_INDEX_W-1:0]     qm_push_index;
  output wire [JF_WKEY_W-1:0]      qm_push_wkey;

  // Disable and flush
  output wire                      qm_e4_disable;
  output wire [AW-1:0]             qm_e4_disable_queue;
  output wire                      qm_flush_valid;
  output wire [AW-1:0]             qm_flush_queue;
  output wire [JF_COUNT_W-1:0]     qm_flush_count;

  // Counters and register operations
  output wire                      qm_drop_valid;
  output wire [AW-1:0]             qm_drop_queue;
  output wire [JF_COUNT_W-1:0]     qm_drop_amount;
  output wire                      qm_status_valid;
  output wire [JF_STATUS_W-1:0]    qm_status_code;
  output wire                      qm_qop_commit;
  output wire [AW-1:0]             qm_qop_commit_queue;
  output wire [JF_QOP_FIELD_W-1:0] qm_qop_commit_field;
  output wire                      qm_qop_commit_write;
  output wire [31:0]               qm_qop_commit_wdata;
  output wire [JF_QOP_ST_W-1:0]    qm_qop_commit_status;
  output wire [31:0]               qm_qop_rdata;

  // Response and status
  output wire                      rsp_wr_en;
  output wire [RSP_W-1:0]          rsp_wr_data;
  output wire                      busy;
  // verilog_format: on

  // ==========================================================================
  // E4 : checks and commit
  // ==========================================================================

  reg [               1:0] e4_kind;
  reg [            AW-1:0] e4_qaddr;
  reg [      JF_QID_W-1:0] e4_qfield;
  reg                      e4_real;
  reg                      e4_bad;
  reg [    JF_UNITS_W-1:0] e4_units;
  reg [      JF_LEN_W-1:0] e4_len;
  reg [   JF_HANDLE_W-1:0] e4_handle;
  reg                      e4_write;
  reg [JF_QOP_FIELD_W-1:0] e4_field;
  reg [              31:0] e4_wdata;
  reg [     JF_QCFG_W-1:0] e4_cfg;
  reg [    JF_ENQST_W-1:0] e4_st;
  reg [   JF_DEQREP_W-1:0] e4_deq;
  reg [    JF_COUNT_W-1:0] e4_occ;
  reg                      e4_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4_kind   <= SLOT_NONE;
      e4_qaddr  <= {AW{1'b0}};
      e4_qfield <= {JF_QID_W{1'b0}};
      e4_real   <= 1'b0;
      e4_bad    <= 1'b0;
      e4_units  <= {JF_UNITS_W{1'b0}};
      e4_len    <= {JF_LEN_W{1'b0}};
      e4_handle <= {JF_HANDLE_W{1'b0}};
      e4_write  <= 1'b0;
      e4_field  <= {JF_QOP_FIELD_W{1'b0}};
      e4_wdata  <= 32'd0;
      e4_cfg    <= {JF_QCFG_W{1'b0}};
      e4_st     <= {JF_ENQST_W{1'b0}};
      e4_deq    <= {JF_DEQREP_W{1'b0}};
      e4_occ    <= {JF_COUNT_W{1'b0}};
      e4_drain  <= 1'b0;
    end else begin
      e4_kind   <= e3_kind;
      e4_qaddr  <= e3_qaddr;
      e4_qfield <= e3_qfield;
      e4_real   <= e3_real;
      e4_bad    <= e3_bad;
      e4_units  <= e3_units;
      e4_len    <= e3_len;
      e4_handle <= e3_handle;
      e4_write  <= e3_write;
      e4_field  <= e3_field;
      e4_wdata  <= e3_wdata;
      e4_cfg    <= e3_cfg_next;
      e4_st     <= e3_st_next;
      e4_deq    <= e3_deq_next;
      e4_occ    <= e3_occ_next;
      e4_drain  <= regs_drain;
    end
  end

  wire e4_beat = (e4_kind == SLOT_BEAT);
  wire e4_qop = (e4_kind == SLOT_QOP);
  wire e4_rcl = (e4_kind == SLOT_RCL);

  // Fields
  wire e4_en = e4_cfg[JF_QCFG_EN];
  wire e4_req = e4_cfg[JF_QCFG_REQ];
  wire [JF_CLASS_W-1:0] e4_class = e4_cfg[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
  wire [JF_COST_W-1:0] e4_cost = e4_cfg[JF_QCFG_COST_LSB+:JF_COST_W];
  wire [JF_BUDGET_W-1:0] e4_budget = e4_cfg[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];
  wire [JF_CAP_W-1:0] e4_cap = e4_cfg[JF_QCFG_CAP_LSB+:JF_CAP_W];
  wire [JF_INDEX_W-1:0] e4_tail = e4_st[JF_ENQST_TAIL_LSB+:JF_INDEX_W];
  wire [JF_COUNT_W-1:0] e4_count = e4_st[JF_ENQST_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] e4_backlog = e4_st[JF_ENQST_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_GEN_W-1:0] e4_gen = e4_st[JF_ENQST_GEN_LSB+:JF_GEN_W];
  wire [JF_STALE_W-1:0] e4_made = e4_st[JF_ENQST_MADE_LSB+:JF_STALE_W];
  wire e4_flushing = e4_st[JF_ENQST_FLUSH];

  // Dequeue state with the pops of the previous cycle
  wire e4_dq_hit = dq_valid && (dq_qaddr == e4_qaddr);
  wire e4_pop_hit = e4_dq_hit && !dq_stale;
  wire [JF_DEQREP_W-1:0] e4_deq_fin = e4_dq_hit ? dq_deq : e4_deq;
  wire [JF_COUNT_W-1:0] e4_deq_count = e4_deq_fin[JF_DEQREP_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] e4_deq_units = e4_deq_fin[JF_DEQREP_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_STALE_W-1:0] e4_dropped = e4_deq_fin[JF_DEQREP_DROP_LSB+:JF_STALE_W];

  // A pop in the previous cycle takes one descriptor off the registered count
  wire e4_full = e4_pop_hit ? (e4_occ > e4_cap) : (e4_occ >= e4_cap);
  wire e4_head_pre = e4_pop_hit ? (e4_occ == {{(JF_COUNT_W - 1) {1'b0}}, 1'b1}) :
      (e4_occ == {JF_COUNT_W{1'b0}});
  wire [JF_COUNT_W-1:0] e4_depth = e4_occ - {{(JF_COUNT_W - 1) {1'b0}}, e4_pop_hit};

  // Status of a beat
  reg [JF_STATUS_W-1:0] e4_status;

  always @* begin
    if (e4_bad) begin
      e4_status = JF_ST_BAD_QUEUE;
    end else if (!e4_en || e4_drain) begin
      e4_status = JF_ST_DISABLED;
    end else if (e4_full) begin
      e4_status = JF_ST_QUEUE_FULL;
    end else if (!alloc_avail) begin
      e4_status = JF_ST_STORE_FULL;
    end else begin
      e4_status = JF_ST_ACCEPT;
    end
  end

  wire e4_accept = e4_beat && (e4_status == JF_ST_ACCEPT);
  wire e4_link = e4_accept && !e4_head_pre;

  // Stale entries, of the queue and in all, for the enable test
  wire dq_stale_pop = dq_valid && dq_stale;
  reg [JF_COUNT_W-1:0] stale_total;

  // Stale entries leave the tree in key order, so each generation keeps its
  // own bit. An enable is refused while the generation that the next disable
  // moves to still has a stale entry, because that entry would read as live.
  wire [JF_STALE_W-1:0] e4_stale = e4_made ^ e4_dropped;
  wire [JF_GEN_W-1:0] e4_gen_next = e4_gen + 1'b1;
  wire e4_stale_full = dq_stale_pop ? (stale_total > STALE_LIMIT) : (stale_total >= STALE_LIMIT);
  wire e4_can_enable = !e4_stale[e4_gen_next] && !e4_stale_full;

  // Register operation
  wire e4_ctrl_wr = e4_qop && e4_write && (e4_field == JF_QF_CTRL);
  wire e4_en_bit = e4_wdata[JF_QCTRL_ENABLE];
  wire e4_disable = e4_ctrl_wr && !e4_en_bit && e4_en;
  wire e4_flush = e4_disable && !e4_head_pre;
  wire e4_enable_wr = e4_ctrl_wr && e4_en_bit && !e4_en;
  wire e4_hold = e4_enable_wr && e4_flushing;
  wire e4_try = (e4_enable_wr && !e4_flushing) || (e4_rcl && e4_req);
  wire e4_cfg_wr = (e4_qop && e4_write &&
      ((e4_field == JF_QF_CTRL) || (e4_field == JF_QF_COST) ||
       (e4_field == JF_QF_BUDGET) || (e4_field == JF_QF_CAP))) || e4_rcl;

  reg en_new;
  reg req_new;
  reg [JF_CLASS_W-1:0] class_new;
  reg [JF_COST_W-1:0] cost_new;
  reg [JF_BUDGET_W-1:0] budget_new;
  reg [JF_CAP_W-1:0] cap_new;
  reg [JF_QOP_ST_W-1:0] qop_status;

  always @* begin
    en_new     = e4_en;
    req_new    = e4_req;
    class_new  = e4_class;
    cost_new   = e4_cost;
    budget_new = e4_budget;
    cap_new    = e4_cap;
    qop_status = JF_QOP_OK;

    if (e4_qop && e4_write) begin
      case (e4_field)
        JF_QF_CTRL:   class_new = e4_wdata[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   cost_new = e4_wdata[JF_COST_W-1:0];
        JF_QF_BUDGET: budget_new = e4_wdata[JF_BUDGET_W-1:0];
        JF_QF_CAP:    cap_new = e4_wdata[JF_CAP_W-1:0];
        default:      ;
      endcase
    end

    // Disable, held enable, cancel and recheck
    if (e4_ctrl_wr && !e4_en_bit) begin
      en_new  = 1'b0;
      req_new = 1'b0;
    end
    if (e4_hold) begin
      req_new    = 1'b1;
      qop_status = JF_QOP_PENDING;
    end
    if (e4_rcl) begin
      req_new = 1'b0;
    end
    if (e4_try) begin
      if (e4_can_enable) begin
        en_new = 1'b1;
      end else begin
        qop_status = JF_QOP_REFUSED;
      end
    end
  end

  assign cfg_new    = {cap_new, budget_new, cost_new, class_new, req_new, en_new};
  assign cmt_cfg_wr = e4_cfg_wr;
  assign cmt_qaddr  = e4_qaddr;

  // Enqueue state
  wire [JF_INDEX_W-1:0] tail_new = e4_accept ? alloc_index : e4_tail;
  wire [JF_COUNT_W-1:0] count_new = e4_accept ? e4_count + 1'b1 :
      e4_flush ? e4_deq_count : e4_count;
  wire [JF_BACKLOG_W-1:0] backlog_new = e4_accept ?
      e4_backlog + {{(JF_BACKLOG_W - JF_UNITS_W) {1'b0}}, e4_units} :
      e4_flush ? e4_deq_units : e4_backlog;
  wire [JF_GEN_W-1:0] gen_new = e4_flush ? e4_gen + 1'b1 : e4_gen;
  wire [JF_STALE_W-1:0] made_new = e4_flush ? e4_made ^ (1 << e4_gen) : e4_made;
  wire flushing_new = e4_flush || (e4_flushing && !e4_rcl);

  assign st_new     = {flushing_new, made_new, gen_new, backlog_new, count_new, tail_new};
  assign cmt_st_wr  = e4_accept || e4_flush || e4_rcl;

  assign rep_new    = {gen_new, backlog_new, count_new};
  assign cmt_rep_wr = e4_accept || e4_flush;

  // Global stale count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_total <= {JF_COUNT_W{1'b0}};
    end else if (e4_flush != dq_stale_pop) begin
      stale_total <= e4_flush ? stale_total + 1'b1 : stale_total - 1'b1;
    end
  end

  // Store writes
  assign alloc_take = e4_accept;
  assign pay_wr_en = e4_accept;
  assign pay_wr_index = alloc_index;
  assign pay_wr_data = {e4_len, e4_handle};
  assign link_wr_en = e4_link;
  assign link_wr_index = e4_tail;
  assign link_wr_next = {e4_units, rank_e4_wkey, alloc_index};

  // Rank engine
  assign qm_e4_valid = e4_beat;
  assign qm_e4_commit = e4_accept;
  assign qm_e4_head_pre = e4_head_pre;

  // Disable seen by the tracker in this cycle, from registers only
  assign qm_e4_disable = e4_disable;
  assign qm_e4_disable_queue = e4_qaddr;

  assign qm_flush_valid = e4_flush;
  assign qm_flush_queue = e4_qaddr;
  assign qm_flush_count = e4_depth;

  // Counters
  assign qm_drop_valid = (e4_beat && !e4_accept && e4_real) || e4_rcl;
  assign qm_drop_queue = e4_qaddr;
  assign qm_drop_amount = e4_rcl ? e4_wdata[JF_COUNT_W-1:0] : {{(JF_COUNT_W - 1) {1'b0}}, 1'b1};
  assign qm_status_valid = e4_beat;
  assign qm_status_code = e4_status;

  // Register operation result
  wire [JF_STALE_W-1:0] stale_mask_new = made_new ^ e4_dropped;
  wire [JF_QCTRL_STALE_W-1:0] stale_new = stale_mask_new[0] + stale_mask_new[1] +
      stale_mask_new[2] + stale_mask_new[3];
  wire [31:0] ctrl_view = {
    {(32 - JF_QCTRL_CLASS_LSB - JF_CLASS_W) {1'b0}},
    class_new,
    {(JF_QCTRL_CLASS_LSB - JF_QCTRL_STALE_LSB - JF_QCTRL_STALE_W) {1'b0}},
    stale_new,
    {(JF_QCTRL_STALE_LSB - JF_QCTRL_FLUSHING - 1) {1'b0}},
    flushing_new,
    req_new,
    en_new
  };

  reg [31:0] qop_rdata;

  always @* begin
    if (e4_rcl) begin
      qop_rdata = ctrl_view;
    end else begin
      case (e4_field)
        JF_QF_CTRL:   qop_rdata = ctrl_view;
        JF_QF_COST:   qop_rdata = {{(32 - JF_COST_W) {1'b0}}, cost_new};
        JF_QF_BUDGET: qop_rdata = {{(32 - JF_BUDGET_W) {1'b0}}, budget_new};
        JF_QF_CAP:    qop_rdata = {{(32 - JF_CAP_W) {1'b0}}, cap_new};
        JF_QF_DEPTH:  qop_rdata = {{(32 - JF_COUNT_W) {1'b0}}, e4_depth};
        default:      qop_rdata = 32'd0;
      endcase
    end
  end

  assign qm_qop_commit        = e4_qop || e4_rcl;
  assign qm_qop_commit_queue  = e4_qaddr;
  assign qm_qop_commit_field  = e4_rcl ? JF_QF_RECHECK : e4_field;
  assign qm_qop_commit_write  = e4_qop && e4_write;
  assign qm_qop_commit_wdata  = e4_wdata;
  assign qm_qop_commit_status = qop_status;
  assign qm_qop_rdata         = qop_rdata;

  // Response
  assign rsp_wr_en            = e4_beat;
  assign rsp_wr_data          = {e4_status, e4_qfield, e4_handle};

  // ==========================================================================
  // E5 : head arrival to the push FIFO
  // ==========================================================================

  reg                  e5_valid;
  reg                  e5_head;
  reg [        AW-1:0] e5_qaddr;
  reg [  JF_GEN_W-1:0] e5_gen;
  reg [JF_INDEX_W-1:0] e5_index;
  reg [ JF_WKEY_W-1:0] e5_wkey;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e5_valid <= 1'b0;
      e5_head  <= 1'b0;
      e5_qaddr <= {AW{1'b0}};
      e5_gen   <= {JF_GEN_W{1'b0}};
      e5_index <= {JF_INDEX_W{1'b0}};
      e5_wkey  <= {JF_WKEY_W{1'b0}};
    end else begin
      e5_valid <= e4_accept;
      e5_head  <= e4_head_pre;
      e5_qaddr <= e4_qaddr;
      e5_gen   <= e4_gen;
      e5_index <= alloc_index;
      e5_wkey  <= rank_e4_wkey;
    end
  end

  // A live pop of the queue's last descriptor in the commit cycle leaves the
  // linked beat without a tree entry, so it is pushed here. The link written
  // into the popped entry is never read.
  wire e5_fixup = dq_valid && !dq_stale && dq_last && (dq_qaddr == e5_qaddr);

  assign qm_push_valid = e5_valid && (e5_head || e5_fixup);
  assign qm_push_queue = e5_qaddr;
  assign qm_push_gen   = e5_gen;
  assign qm_push_index = e5_index;
  assign qm_push_wkey  = e5_wkey;


  assign busy          = (e4_kind != SLOT_NONE) || e5_valid;

endmodule
