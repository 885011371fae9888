// ============================================================================
// jf_qm_commit.v : enqueue checks, commit and head-arrival push
// ============================================================================

module jf_qm_commit (
    clk,
    rst_n,
    regs_drain,
    kind_e3,
    qaddr_e3,
    qfield_e3,
    real_e3,
    bad_e3,
    units_e3,
    len_e3,
    handle_e3,
    write_e3,
    field_e3,
    wdata_e3,
    cfg_next_e3,
    st_next_e3,
    deq_next_e3,
    occ_next_e3,
    dq_valid,
    dq_qaddr,
    dq_stale,
    dq_last,
    dq_deq,
    qm_valid_e4,
    qm_commit_e4,
    qm_head_pre_e4,
    rank_wkey_e4,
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
    qm_push_mark,
    qm_disable_e4,
    qm_disable_queue_e4,
    qm_flush_valid,
    qm_flush_queue,
    qm_flush_count,
    qm_flush_tail,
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
  localparam integer AW    = JF_QUEUE_AW;

  localparam [JF_COUNT_W-1:0]  STALE_LIMIT = JF_STALE_LIMIT[JF_COUNT_W-1:0];
  // verilog_format: on

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      regs_drain;

  // Slot in E3
  input  wire [JF_SLOT_W-1:0]      kind_e3;
  input  wire [AW-1:0]             qaddr_e3;
  input  wire [JF_QID_W-1:0]       qfield_e3;
  input  wire                      real_e3;
  input  wire                      bad_e3;
  input  wire [JF_UNITS_W-1:0]     units_e3;
  input  wire [JF_LEN_W-1:0]       len_e3;
  input  wire [JF_HANDLE_W-1:0]    handle_e3;
  input  wire                      write_e3;
  input  wire [JF_QOP_FIELD_W-1:0] field_e3;
  input  wire [31:0]               wdata_e3;
  input  wire [JF_QCFG_W-1:0]      cfg_next_e3;
  input  wire [JF_ENQST_W-1:0]     st_next_e3;
  input  wire [JF_DEQREP_W-1:0]    deq_next_e3;
  input  wire [JF_COUNT_W-1:0]     occ_next_e3;

  // Decisions of the previous cycle
  input  wire                      dq_valid;
  input  wire [AW-1:0]             dq_qaddr;
  input  wire                      dq_stale;
  input  wire                      dq_last;
  input  wire [JF_DEQREP_W-1:0]    dq_deq;

  // Rank engine
  output wire                      qm_valid_e4;
  output wire                      qm_commit_e4;
  output wire                      qm_head_pre_e4;
  input  wire [JF_WKEY_W-1:0]      rank_wkey_e4;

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
  output wire [JF_BACKLOG_W-1:0]   qm_push_mark;

  // Disable and flush
  output wire                      qm_disable_e4;
  output wire [AW-1:0]             qm_disable_queue_e4;
  output wire                      qm_flush_valid;
  output wire [AW-1:0]             qm_flush_queue;
  output wire [JF_COUNT_W-1:0]     qm_flush_count;
  output wire [JF_INDEX_W-1:0]     qm_flush_tail;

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
  output wire [JF_RSP_FIFO_W-1:0]  rsp_wr_data;
  output wire                      busy;
  // verilog_format: on

  // ==========================================================================
  // E4 : checks and commit
  // ==========================================================================

  reg [     JF_SLOT_W-1:0] kind_e4;
  reg [            AW-1:0] qaddr_e4;
  reg [      JF_QID_W-1:0] qfield_e4;
  reg                      real_e4;
  reg                      bad_e4;
  reg [    JF_UNITS_W-1:0] units_e4;
  reg [      JF_LEN_W-1:0] len_e4;
  reg [   JF_HANDLE_W-1:0] handle_e4;
  reg                      write_e4;
  reg [JF_QOP_FIELD_W-1:0] field_e4;
  reg [              31:0] wdata_e4;
  reg [     JF_QCFG_W-1:0] cfg_e4;
  reg [    JF_ENQST_W-1:0] st_e4;
  reg [   JF_DEQREP_W-1:0] deq_e4;
  reg [    JF_COUNT_W-1:0] occ_e4;
  reg                      drain_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_e4   <= JF_SLOT_NONE;
      qaddr_e4  <= {AW{1'b0}};
      qfield_e4 <= {JF_QID_W{1'b0}};
      real_e4   <= 1'b0;
      bad_e4    <= 1'b0;
      units_e4  <= {JF_UNITS_W{1'b0}};
      len_e4    <= {JF_LEN_W{1'b0}};
      handle_e4 <= {JF_HANDLE_W{1'b0}};
      write_e4  <= 1'b0;
      field_e4  <= {JF_QOP_FIELD_W{1'b0}};
      wdata_e4  <= 32'd0;
      cfg_e4    <= {JF_QCFG_W{1'b0}};
      st_e4     <= {JF_ENQST_W{1'b0}};
      deq_e4    <= {JF_DEQREP_W{1'b0}};
      occ_e4    <= {JF_COUNT_W{1'b0}};
      drain_e4  <= 1'b0;
    end else begin
      kind_e4   <= kind_e3;
      qaddr_e4  <= qaddr_e3;
      qfield_e4 <= qfield_e3;
      real_e4   <= real_e3;
      bad_e4    <= bad_e3;
      units_e4  <= units_e3;
      len_e4    <= len_e3;
      handle_e4 <= handle_e3;
      write_e4  <= write_e3;
      field_e4  <= field_e3;
      wdata_e4  <= wdata_e3;
      cfg_e4    <= cfg_next_e3;
      st_e4     <= st_next_e3;
      deq_e4    <= deq_next_e3;
      occ_e4    <= occ_next_e3;
      drain_e4  <= regs_drain;
    end
  end

  wire beat_e4 = (kind_e4 == JF_SLOT_BEAT);
  wire qop_e4 = (kind_e4 == JF_SLOT_QOP);
  wire rcl_e4 = (kind_e4 == JF_SLOT_RCL);

  // Fields
  wire en_e4 = cfg_e4[JF_QCFG_EN];
  wire req_e4 = cfg_e4[JF_QCFG_REQ];
  wire [JF_CLASS_W-1:0] class_e4 = cfg_e4[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
  wire [JF_COST_W-1:0] cost_e4 = cfg_e4[JF_QCFG_COST_LSB+:JF_COST_W];
  wire [JF_BUDGET_W-1:0] budget_e4 = cfg_e4[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];
  wire [JF_CAP_W-1:0] cap_e4 = cfg_e4[JF_QCFG_CAP_LSB+:JF_CAP_W];
  wire [JF_INDEX_W-1:0] tail_e4 = st_e4[JF_ENQST_TAIL_LSB+:JF_INDEX_W];
  wire [JF_COUNT_W-1:0] count_e4 = st_e4[JF_ENQST_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] backlog_e4 = st_e4[JF_ENQST_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_GEN_W-1:0] gen_e4 = st_e4[JF_ENQST_GEN_LSB+:JF_GEN_W];
  wire [JF_STALE_W-1:0] made_e4 = st_e4[JF_ENQST_MADE_LSB+:JF_STALE_W];
  wire flushing_e4 = st_e4[JF_ENQST_FLUSH];

  // Dequeue state with the pops of the previous cycle
  wire dq_hit_e4 = dq_valid && (dq_qaddr == qaddr_e4);
  wire pop_hit_e4 = dq_hit_e4 && !dq_stale;
  wire [JF_DEQREP_W-1:0] deq_fin_e4 = dq_hit_e4 ? dq_deq : deq_e4;
  wire [JF_COUNT_W-1:0] deq_count_e4 = deq_fin_e4[JF_DEQREP_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] deq_units_e4 = deq_fin_e4[JF_DEQREP_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_STALE_W-1:0] dropped_e4 = deq_fin_e4[JF_DEQREP_DROP_LSB+:JF_STALE_W];

  // A pop in the previous cycle takes one descriptor off the registered count
  wire full_e4 = pop_hit_e4 ? (occ_e4 > cap_e4) : (occ_e4 >= cap_e4);
  wire head_pre_e4 = pop_hit_e4 ? (occ_e4 == {{(JF_COUNT_W - 1) {1'b0}}, 1'b1}) :
      (occ_e4 == {JF_COUNT_W{1'b0}});
  wire [JF_COUNT_W-1:0] depth_e4 = occ_e4 - {{(JF_COUNT_W - 1) {1'b0}}, pop_hit_e4};

  // Status of a beat
  reg [JF_STATUS_W-1:0] status_e4;

  always @* begin
    if (bad_e4) begin
      status_e4 = JF_ST_BAD_QUEUE;
    end else if (!en_e4 || drain_e4) begin
      status_e4 = JF_ST_DISABLED;
    end else if (full_e4) begin
      status_e4 = JF_ST_QUEUE_FULL;
    end else if (!alloc_avail) begin
      status_e4 = JF_ST_STORE_FULL;
    end else begin
      status_e4 = JF_ST_ACCEPT;
    end
  end

  wire accept_e4 = beat_e4 && (status_e4 == JF_ST_ACCEPT);
  wire link_e4 = accept_e4 && !head_pre_e4;

  // Stale entries, of the queue and in all, for the enable test
  wire dq_stale_pop = dq_valid && dq_stale;
  reg [JF_COUNT_W-1:0] stale_total;

  // Stale entries leave the tree in key order, so each generation keeps its
  // own bit. An enable is refused while the generation that the next disable
  // moves to still has a stale entry, because that entry would read as live.
  wire [JF_STALE_W-1:0] stale_e4 = made_e4 ^ dropped_e4;
  wire [JF_GEN_W-1:0] gen_next_e4 = gen_e4 + 1'b1;
  wire stale_full_e4 = dq_stale_pop ? (stale_total > STALE_LIMIT) : (stale_total >= STALE_LIMIT);
  wire can_enable_e4 = !stale_e4[gen_next_e4] && !stale_full_e4;

  // Register operation
  wire ctrl_wr_e4 = qop_e4 && write_e4 && (field_e4 == JF_QF_CTRL);
  wire en_bit_e4 = wdata_e4[JF_QCTRL_ENABLE];
  wire disable_e4 = ctrl_wr_e4 && !en_bit_e4 && en_e4;
  wire flush_e4 = disable_e4 && !head_pre_e4;
  wire enable_wr_e4 = ctrl_wr_e4 && en_bit_e4 && !en_e4;
  wire hold_e4 = enable_wr_e4 && flushing_e4;
  wire try_e4 = (enable_wr_e4 && !flushing_e4) || (rcl_e4 && req_e4);
  wire cfg_wr_e4 = (qop_e4 && write_e4 &&
      ((field_e4 == JF_QF_CTRL) || (field_e4 == JF_QF_COST) ||
       (field_e4 == JF_QF_BUDGET) || (field_e4 == JF_QF_CAP))) || rcl_e4;

  reg en_new;
  reg req_new;
  reg [JF_CLASS_W-1:0] class_new;
  reg [JF_COST_W-1:0] cost_new;
  reg [JF_BUDGET_W-1:0] budget_new;
  reg [JF_CAP_W-1:0] cap_new;
  reg [JF_QOP_ST_W-1:0] qop_status;

  always @* begin
    en_new     = en_e4;
    req_new    = req_e4;
    class_new  = class_e4;
    cost_new   = cost_e4;
    budget_new = budget_e4;
    cap_new    = cap_e4;
    qop_status = JF_QOP_OK;

    if (qop_e4 && write_e4) begin
      case (field_e4)
        JF_QF_CTRL:   class_new = wdata_e4[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   cost_new = wdata_e4[JF_COST_W-1:0];
        JF_QF_BUDGET: budget_new = wdata_e4[JF_BUDGET_W-1:0];
        JF_QF_CAP:    cap_new = wdata_e4[JF_CAP_W-1:0];
        default:      ;
      endcase
    end

    // Disable, held enable, cancel and recheck
    if (ctrl_wr_e4 && !en_bit_e4) begin
      en_new  = 1'b0;
      req_new = 1'b0;
    end
    if (hold_e4) begin
      req_new    = 1'b1;
      qop_status = JF_QOP_PENDING;
    end
    if (rcl_e4) begin
      req_new = 1'b0;
    end
    if (try_e4) begin
      if (can_enable_e4) begin
        en_new = 1'b1;
      end else begin
        qop_status = JF_QOP_REFUSED;
      end
    end
  end

  assign cfg_new    = {cap_new, budget_new, cost_new, class_new, req_new, en_new};
  assign cmt_cfg_wr = cfg_wr_e4;
  assign cmt_qaddr  = qaddr_e4;

  // Enqueue state
  wire [JF_INDEX_W-1:0] tail_new = accept_e4 ? alloc_index : tail_e4;
  wire [JF_COUNT_W-1:0] count_new = accept_e4 ? count_e4 + 1'b1 :
      flush_e4 ? deq_count_e4 : count_e4;
  wire [JF_BACKLOG_W-1:0] backlog_new = accept_e4 ?
      backlog_e4 + {{(JF_BACKLOG_W - JF_UNITS_W) {1'b0}}, units_e4} :
      flush_e4 ? deq_units_e4 : backlog_e4;
  wire [JF_GEN_W-1:0] gen_new = flush_e4 ? gen_e4 + 1'b1 : gen_e4;
  wire [JF_STALE_W-1:0] made_new = flush_e4 ? made_e4 ^ (1 << gen_e4) : made_e4;
  wire flushing_new = flush_e4 || (flushing_e4 && !rcl_e4);

  assign st_new     = {flushing_new, made_new, gen_new, backlog_new, count_new, tail_new};
  assign cmt_st_wr  = accept_e4 || flush_e4 || rcl_e4;

  assign rep_new    = {gen_new, backlog_new, count_new};
  assign cmt_rep_wr = accept_e4 || flush_e4;

  // Global stale count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_total <= {JF_COUNT_W{1'b0}};
    end else if (flush_e4 != dq_stale_pop) begin
      stale_total <= flush_e4 ? stale_total + 1'b1 : stale_total - 1'b1;
    end
  end

  // Store writes
  assign alloc_take = accept_e4;
  assign pay_wr_en = accept_e4;
  assign pay_wr_index = alloc_index;
  assign pay_wr_data = {len_e4, handle_e4};
  assign link_wr_en = link_e4;
  assign link_wr_index = tail_e4;
  assign link_wr_next = {units_e4, rank_wkey_e4, alloc_index};

  // Rank engine
  assign qm_valid_e4 = beat_e4;
  assign qm_commit_e4 = accept_e4;
  assign qm_head_pre_e4 = head_pre_e4;

  // Disable seen by the tracker in this cycle, from registers only
  assign qm_disable_e4 = disable_e4;
  assign qm_disable_queue_e4 = qaddr_e4;

  assign qm_flush_valid = flush_e4;
  assign qm_flush_queue = qaddr_e4;
  assign qm_flush_count = depth_e4;
  assign qm_flush_tail = tail_e4;

  // Counters
  assign qm_drop_valid = (beat_e4 && !accept_e4 && real_e4) || rcl_e4;
  assign qm_drop_queue = qaddr_e4;
  assign qm_drop_amount = rcl_e4 ? wdata_e4[JF_COUNT_W-1:0] : {{(JF_COUNT_W - 1) {1'b0}}, 1'b1};
  assign qm_status_valid = beat_e4;
  assign qm_status_code = status_e4;

  // Register operation result
  wire [JF_STALE_W-1:0] stale_mask_new = made_new ^ dropped_e4;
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
    if (rcl_e4) begin
      qop_rdata = ctrl_view;
    end else begin
      case (field_e4)
        JF_QF_CTRL:   qop_rdata = ctrl_view;
        JF_QF_COST:   qop_rdata = {{(32 - JF_COST_W) {1'b0}}, cost_new};
        JF_QF_BUDGET: qop_rdata = {{(32 - JF_BUDGET_W) {1'b0}}, budget_new};
        JF_QF_CAP:    qop_rdata = {{(32 - JF_CAP_W) {1'b0}}, cap_new};
        JF_QF_DEPTH:  qop_rdata = {{(32 - JF_COUNT_W) {1'b0}}, depth_e4};
        default:      qop_rdata = 32'd0;
      endcase
    end
  end

  assign qm_qop_commit        = qop_e4 || rcl_e4;
  assign qm_qop_commit_queue  = qaddr_e4;
  assign qm_qop_commit_field  = rcl_e4 ? JF_QF_RECHECK : field_e4;
  assign qm_qop_commit_write  = qop_e4 && write_e4;
  assign qm_qop_commit_wdata  = wdata_e4;
  assign qm_qop_commit_status = qop_status;
  assign qm_qop_rdata         = qop_rdata;

  // Response
  assign rsp_wr_en            = beat_e4;
  assign rsp_wr_data          = {status_e4, qfield_e4, handle_e4};

  // ==========================================================================
  // E5 : head arrival to the push FIFO
  // ==========================================================================

  reg                    valid_e5;
  reg                    head_e5;
  reg [          AW-1:0] qaddr_e5;
  reg [    JF_GEN_W-1:0] gen_e5;
  reg [  JF_INDEX_W-1:0] index_e5;
  reg [   JF_WKEY_W-1:0] wkey_e5;
  reg [JF_BACKLOG_W-1:0] mark_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e5 <= 1'b0;
      head_e5  <= 1'b0;
      qaddr_e5 <= {AW{1'b0}};
      gen_e5   <= {JF_GEN_W{1'b0}};
      index_e5 <= {JF_INDEX_W{1'b0}};
      wkey_e5  <= {JF_WKEY_W{1'b0}};
      mark_e5  <= {JF_BACKLOG_W{1'b0}};
    end else begin
      valid_e5 <= accept_e4;
      head_e5  <= head_pre_e4;
      qaddr_e5 <= qaddr_e4;
      gen_e5   <= gen_e4;
      index_e5 <= alloc_index;
      wkey_e5  <= rank_wkey_e4;
      mark_e5  <= backlog_new;
    end
  end

  // A live pop of the queue's last descriptor in the commit cycle leaves the
  // linked beat without a tree entry, so it is pushed here. The link written
  // into the popped entry is never read.
  wire fixup_e5 = dq_valid && !dq_stale && dq_last && (dq_qaddr == qaddr_e5);

  assign qm_push_valid = valid_e5 && (head_e5 || fixup_e5);
  assign qm_push_queue = qaddr_e5;
  assign qm_push_gen   = gen_e5;
  assign qm_push_index = index_e5;
  assign qm_push_wkey  = wkey_e5;
  assign qm_push_mark  = mark_e5;


  assign busy          = (kind_e4 != JF_SLOT_NONE) || valid_e5;

endmodule
