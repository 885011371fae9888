// ============================================================================
// jf_qm_pipe.v : enqueue pipeline front, table reads and forwarding
// ============================================================================

module jf_qm_pipe (
    clk,
    rst_n,
    in_kind,
    in_qaddr,
    in_beat,
    in_time,
    in_op_write,
    in_op_field,
    in_op_wdata,
    regs_queue_count,
    qm_valid_e0,
    qm_queue_e0,
    qm_len_e0,
    qm_hrank_e0,
    qm_time_e0,
    qm_class_e2,
    qm_cost_e2,
    qm_budget_e2,
    tbl_rd_en,
    tbl_rd_queue,
    cfg_rd_data,
    st_rd_data,
    aft_rep_data,
    cfg_wr_en,
    st_wr_en,
    tbl_wr_queue,
    cfg_wr_data,
    st_wr_data,
    aft_dec_valid,
    aft_dec_queue,
    aft_dec_stale,
    aft_dec_last,
    aft_dec_deq,
    dq_valid,
    dq_qaddr,
    dq_stale,
    dq_last,
    dq_deq,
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
    cmt_st_wr,
    cmt_cfg_wr,
    cmt_qaddr,
    st_new,
    cfg_new,
    init_done,
    busy
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Local definitions
  // ==========================================================================

  // verilog_format: off
  localparam integer AW    = JF_QUEUE_AW;

  localparam [JF_QCFG_W-1:0] CFG_RESET = {
    JF_DEF_CAP, JF_DEF_BUDGET, JF_DEF_COST, JF_DEF_CLASS, 1'b0, 1'b1
  };
  localparam [AW-1:0]          LAST_QUEUE  = {AW{1'b1}};
  // verilog_format: on

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;

  // Slot intake
  input  wire [JF_SLOT_W-1:0]      in_kind;
  input  wire [AW-1:0]             in_qaddr;
  input  wire [JF_ENQ_DATA_W-1:0]  in_beat;
  input  wire [JF_TIME_W-1:0]      in_time;
  input  wire                      in_op_write;
  input  wire [JF_QOP_FIELD_W-1:0] in_op_field;
  input  wire [31:0]               in_op_wdata;
  input  wire [JF_QCOUNT_W-1:0]    regs_queue_count;

  // Rank engine
  output wire                      qm_valid_e0;
  output wire [AW-1:0]             qm_queue_e0;
  output wire [JF_LEN_W-1:0]       qm_len_e0;
  output wire [JF_HRANK_W-1:0]     qm_hrank_e0;
  output wire [JF_TIME_W-1:0]      qm_time_e0;
  output wire [JF_CLASS_W-1:0]     qm_class_e2;
  output wire [JF_COST_W-1:0]      qm_cost_e2;
  output wire [JF_BUDGET_W-1:0]    qm_budget_e2;

  // Per-queue tables
  output wire                      tbl_rd_en;
  output wire [AW-1:0]             tbl_rd_queue;
  input  wire [JF_QCFG_W-1:0]      cfg_rd_data;
  input  wire [JF_ENQST_W-1:0]     st_rd_data;
  input  wire [JF_DEQREP_W-1:0]    aft_rep_data;
  output wire                      cfg_wr_en;
  output wire                      st_wr_en;
  output wire [AW-1:0]             tbl_wr_queue;
  output wire [JF_QCFG_W-1:0]      cfg_wr_data;
  output wire [JF_ENQST_W-1:0]     st_wr_data;

  // Decision bus
  input  wire                      aft_dec_valid;
  input  wire [AW-1:0]             aft_dec_queue;
  input  wire                      aft_dec_stale;
  input  wire                      aft_dec_last;
  input  wire [JF_DEQREP_W-1:0]    aft_dec_deq;
  output reg                       dq_valid;
  output reg  [AW-1:0]             dq_qaddr;
  output reg                       dq_stale;
  output reg                       dq_last;
  output reg  [JF_DEQREP_W-1:0]    dq_deq;

  // Slot in E3, to the commit stage
  output reg  [JF_SLOT_W-1:0]      kind_e3;
  output reg  [AW-1:0]             qaddr_e3;
  output reg  [JF_QID_W-1:0]       qfield_e3;
  output reg                       real_e3;
  output reg                       bad_e3;
  output reg  [JF_UNITS_W-1:0]     units_e3;
  output reg  [JF_LEN_W-1:0]       len_e3;
  output reg  [JF_HANDLE_W-1:0]    handle_e3;
  output reg                       write_e3;
  output reg  [JF_QOP_FIELD_W-1:0] field_e3;
  output reg  [31:0]               wdata_e3;
  output wire [JF_QCFG_W-1:0]      cfg_next_e3;
  output wire [JF_ENQST_W-1:0]     st_next_e3;
  output wire [JF_DEQREP_W-1:0]    deq_next_e3;
  output wire [JF_COUNT_W-1:0]     occ_next_e3;

  // Commit bus
  input  wire                      cmt_st_wr;
  input  wire                      cmt_cfg_wr;
  input  wire [AW-1:0]             cmt_qaddr;
  input  wire [JF_ENQST_W-1:0]     st_new;
  input  wire [JF_QCFG_W-1:0]      cfg_new;

  // Status
  output wire                      init_done;
  output wire                      busy;
  // verilog_format: on

  // ==========================================================================
  // Decision bus registers
  // ==========================================================================

  // Decisions of the previous cycle (dq) and the one before (dqq). E0 checks
  // both, so a dequeue replica written up to two cycles after its decision
  // still reads correctly.
  reg                   dqq_valid;
  reg [         AW-1:0] dqq_qaddr;
  reg [JF_DEQREP_W-1:0] dqq_deq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid  <= 1'b0;
      dq_qaddr  <= {AW{1'b0}};
      dq_stale  <= 1'b0;
      dq_last   <= 1'b0;
      dq_deq    <= {JF_DEQREP_W{1'b0}};
      dqq_valid <= 1'b0;
      dqq_qaddr <= {AW{1'b0}};
      dqq_deq   <= {JF_DEQREP_W{1'b0}};
    end else begin
      dq_valid  <= aft_dec_valid;
      dq_qaddr  <= aft_dec_queue;
      dq_stale  <= aft_dec_stale;
      dq_last   <= aft_dec_last;
      dq_deq    <= aft_dec_deq;
      dqq_valid <= dq_valid;
      dqq_qaddr <= dq_qaddr;
      dqq_deq   <= dq_deq;
    end
  end

  // ==========================================================================
  // E0 : slot register and table reads
  // ==========================================================================

  reg [     JF_SLOT_W-1:0] kind_e0;
  reg [            AW-1:0] qaddr_e0;
  reg [ JF_ENQ_DATA_W-1:0] beat_e0;
  reg [     JF_TIME_W-1:0] time_e0;
  reg                      write_e0;
  reg [JF_QOP_FIELD_W-1:0] field_e0;
  reg [              31:0] wdata_e0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_e0  <= JF_SLOT_NONE;
      qaddr_e0 <= {AW{1'b0}};
      beat_e0  <= {JF_ENQ_DATA_W{1'b0}};
      time_e0  <= {JF_TIME_W{1'b0}};
      write_e0 <= 1'b0;
      field_e0 <= {JF_QOP_FIELD_W{1'b0}};
      wdata_e0 <= 32'd0;
    end else begin
      kind_e0  <= in_kind;
      qaddr_e0 <= in_qaddr;
      beat_e0  <= in_beat;
      time_e0  <= in_time;
      write_e0 <= in_op_write;
      field_e0 <= in_op_field;
      wdata_e0 <= in_op_wdata;
    end
  end

  // Beat fields
  wire [JF_QID_W-1:0] qfield_e0 = beat_e0[JF_ENQ_QUEUE_LSB+:JF_QID_W];
  wire [JF_LEN_W-1:0] len_e0 = beat_e0[JF_ENQ_LEN_LSB+:JF_LEN_W];
  wire [JF_HANDLE_W-1:0] handle_e0 = beat_e0[JF_ENQ_HANDLE_LSB+:JF_HANDLE_W];
  wire [JF_HRANK_W-1:0] hrank_e0 = beat_e0[JF_ENQ_HRANK_LSB+:JF_HRANK_W];
  wire rsvd_e0 = |beat_e0[JF_ENQ_RSVD_LSB+:JF_ENQ_RSVD_W];
  wire [JF_UNITS_W-1:0] units_e0 = {1'b0, len_e0[JF_LEN_W-1:6]} +
      {{(JF_UNITS_W - 1) {1'b0}}, |len_e0[5:0]};

  // Queue field beyond the table, possible in the small build only
  wire real_e0;
  generate
    if (AW < JF_QID_W) begin : g_qfield_high
      assign real_e0 = (qfield_e0[JF_QID_W-1:AW] == {(JF_QID_W - AW) {1'b0}});
    end else begin : g_qfield_full
      assign real_e0 = 1'b1;
    end
  endgenerate

  wire bad_e0 = rsvd_e0 || !real_e0 || ({1'b0, qaddr_e0} >= regs_queue_count);

  assign tbl_rd_en    = (kind_e0 != JF_SLOT_NONE);
  assign tbl_rd_queue = qaddr_e0;

  assign qm_valid_e0  = (kind_e0 == JF_SLOT_BEAT);
  assign qm_queue_e0  = qaddr_e0;
  assign qm_len_e0    = len_e0;
  assign qm_hrank_e0  = hrank_e0;
  assign qm_time_e0   = time_e0;

  // Writes that land while the reads are in flight
  wire                      cmt_st_hit_e0 = cmt_st_wr && (cmt_qaddr == qaddr_e0);
  wire                      cmt_cfg_hit_e0 = cmt_cfg_wr && (cmt_qaddr == qaddr_e0);
  wire                      dq_hit_e0 = dq_valid && (dq_qaddr == qaddr_e0);
  wire                      dqq_hit_e0 = dqq_valid && (dqq_qaddr == qaddr_e0);

  // ==========================================================================
  // E1 : read data and forwarding
  // ==========================================================================

  reg  [     JF_SLOT_W-1:0] kind_e1;
  reg  [            AW-1:0] qaddr_e1;
  reg  [      JF_QID_W-1:0] qfield_e1;
  reg                       real_e1;
  reg                       bad_e1;
  reg  [    JF_UNITS_W-1:0] units_e1;
  reg  [      JF_LEN_W-1:0] len_e1;
  reg  [   JF_HANDLE_W-1:0] handle_e1;
  reg                       write_e1;
  reg  [JF_QOP_FIELD_W-1:0] field_e1;
  reg  [              31:0] wdata_e1;
  reg                       fwd_st_hit_e1;
  reg  [    JF_ENQST_W-1:0] fwd_st_e1;
  reg                       fwd_cfg_hit_e1;
  reg  [     JF_QCFG_W-1:0] fwd_cfg_e1;
  reg                       fwd_deq_hit_e1;
  reg  [   JF_DEQREP_W-1:0] fwd_deq_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_e1        <= JF_SLOT_NONE;
      qaddr_e1       <= {AW{1'b0}};
      qfield_e1      <= {JF_QID_W{1'b0}};
      real_e1        <= 1'b0;
      bad_e1         <= 1'b0;
      units_e1       <= {JF_UNITS_W{1'b0}};
      len_e1         <= {JF_LEN_W{1'b0}};
      handle_e1      <= {JF_HANDLE_W{1'b0}};
      write_e1       <= 1'b0;
      field_e1       <= {JF_QOP_FIELD_W{1'b0}};
      wdata_e1       <= 32'd0;
      fwd_st_hit_e1  <= 1'b0;
      fwd_st_e1      <= {JF_ENQST_W{1'b0}};
      fwd_cfg_hit_e1 <= 1'b0;
      fwd_cfg_e1     <= {JF_QCFG_W{1'b0}};
      fwd_deq_hit_e1 <= 1'b0;
      fwd_deq_e1     <= {JF_DEQREP_W{1'b0}};
    end else begin
      kind_e1        <= kind_e0;
      qaddr_e1       <= qaddr_e0;
      qfield_e1      <= qfield_e0;
      real_e1        <= real_e0;
      bad_e1         <= (kind_e0 == JF_SLOT_BEAT) && bad_e0;
      units_e1       <= units_e0;
      len_e1         <= len_e0;
      handle_e1      <= handle_e0;
      write_e1       <= write_e0;
      field_e1       <= field_e0;
      wdata_e1       <= wdata_e0;
      fwd_st_hit_e1  <= cmt_st_hit_e0;
      fwd_st_e1      <= st_new;
      fwd_cfg_hit_e1 <= cmt_cfg_hit_e0;
      fwd_cfg_e1     <= cfg_new;
      fwd_deq_hit_e1 <= dq_hit_e0 || dqq_hit_e0;
      fwd_deq_e1     <= dq_hit_e0 ? dq_deq : dqq_deq;
    end
  end

  // Enqueue state, newest commit first
  wire cmt_st_hit_e1 = cmt_st_wr && (cmt_qaddr == qaddr_e1);
  wire [JF_ENQST_W-1:0] st_e1 = cmt_st_hit_e1 ? st_new : fwd_st_hit_e1 ? fwd_st_e1 : st_rd_data;

  // Dequeue state, newest decision first
  wire dq_hit_e1 = dq_valid && (dq_qaddr == qaddr_e1);
  wire [JF_DEQREP_W-1:0] deq_e1 = dq_hit_e1 ? dq_deq : fwd_deq_hit_e1 ? fwd_deq_e1 : aft_rep_data;

  // Configuration as committed
  wire cmt_cfg_hit_e1 = cmt_cfg_wr && (cmt_qaddr == qaddr_e1);
  wire [JF_QCFG_W-1:0] cfg_base_e1 = cmt_cfg_hit_e1 ? cfg_new : fwd_cfg_hit_e1 ? fwd_cfg_e1 : cfg_rd_data;

  // Register writes still ahead in E2 and E3. Their field values are known
  // now, while the enable they produce is only known at their commit and
  // reaches this slot through the commit bus in E2 and E3.
  reg kind_op_e2;
  reg kind_op_e3;
  reg [AW-1:0] qaddr_e2;
  reg write_e2;
  reg [JF_QOP_FIELD_W-1:0] field_e2;
  reg [31:0] wdata_e2;

  wire wr_from_e2_e1 = kind_op_e2 && write_e2 && (qaddr_e2 == qaddr_e1);
  wire wr_from_e3_e1 = kind_op_e3 && write_e3 && (qaddr_e3 == qaddr_e1);

  reg [JF_CLASS_W-1:0] class_e1;
  reg [JF_COST_W-1:0] cost_e1;
  reg [JF_BUDGET_W-1:0] budget_e1;
  reg [JF_CAP_W-1:0] cap_e1;

  always @* begin
    class_e1  = cfg_base_e1[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
    cost_e1   = cfg_base_e1[JF_QCFG_COST_LSB+:JF_COST_W];
    budget_e1 = cfg_base_e1[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];
    cap_e1    = cfg_base_e1[JF_QCFG_CAP_LSB+:JF_CAP_W];

    // Older write first, so the younger one wins
    if (wr_from_e3_e1) begin
      case (field_e3)
        JF_QF_CTRL:   class_e1 = wdata_e3[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   cost_e1 = wdata_e3[JF_COST_W-1:0];
        JF_QF_BUDGET: budget_e1 = wdata_e3[JF_BUDGET_W-1:0];
        JF_QF_CAP:    cap_e1 = wdata_e3[JF_CAP_W-1:0];
        default:      ;
      endcase
    end
    if (wr_from_e2_e1) begin
      case (field_e2)
        JF_QF_CTRL:   class_e1 = wdata_e2[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   cost_e1 = wdata_e2[JF_COST_W-1:0];
        JF_QF_BUDGET: budget_e1 = wdata_e2[JF_BUDGET_W-1:0];
        JF_QF_CAP:    cap_e1 = wdata_e2[JF_CAP_W-1:0];
        default:      ;
      endcase
    end
  end

  wire [JF_QCFG_W-1:0] cfg_e1 = {
    cap_e1, budget_e1, cost_e1, class_e1, cfg_base_e1[JF_QCFG_REQ], cfg_base_e1[JF_QCFG_EN]
  };

  // ==========================================================================
  // E2 : final configuration to the rank engine
  // ==========================================================================

  reg [JF_SLOT_W-1:0] kind_e2;
  reg [JF_QID_W-1:0] qfield_e2;
  reg real_e2;
  reg bad_e2;
  reg [JF_UNITS_W-1:0] units_e2;
  reg [JF_LEN_W-1:0] len_e2;
  reg [JF_HANDLE_W-1:0] handle_e2;
  reg [JF_QCFG_W-1:0] cfg_e2;
  reg [JF_ENQST_W-1:0] st_e2;
  reg [JF_DEQREP_W-1:0] deq_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_e2    <= JF_SLOT_NONE;
      kind_op_e2 <= 1'b0;
      qaddr_e2   <= {AW{1'b0}};
      qfield_e2  <= {JF_QID_W{1'b0}};
      real_e2    <= 1'b0;
      bad_e2     <= 1'b0;
      units_e2   <= {JF_UNITS_W{1'b0}};
      len_e2     <= {JF_LEN_W{1'b0}};
      handle_e2  <= {JF_HANDLE_W{1'b0}};
      write_e2   <= 1'b0;
      field_e2   <= {JF_QOP_FIELD_W{1'b0}};
      wdata_e2   <= 32'd0;
      cfg_e2     <= {JF_QCFG_W{1'b0}};
      st_e2      <= {JF_ENQST_W{1'b0}};
      deq_e2     <= {JF_DEQREP_W{1'b0}};
    end else begin
      kind_e2    <= kind_e1;
      kind_op_e2 <= (kind_e1 == JF_SLOT_QOP);
      qaddr_e2   <= qaddr_e1;
      qfield_e2  <= qfield_e1;
      real_e2    <= real_e1;
      bad_e2     <= bad_e1;
      units_e2   <= units_e1;
      len_e2     <= len_e1;
      handle_e2  <= handle_e1;
      write_e2   <= write_e1;
      field_e2   <= field_e1;
      wdata_e2   <= wdata_e1;
      cfg_e2     <= cfg_e1;
      st_e2      <= st_e1;
      deq_e2     <= deq_e1;
    end
  end

  assign qm_class_e2  = cfg_e2[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
  assign qm_cost_e2   = cfg_e2[JF_QCFG_COST_LSB+:JF_COST_W];
  assign qm_budget_e2 = cfg_e2[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];

  // Only the enable bits can still change
  wire cmt_st_hit_e2 = cmt_st_wr && (cmt_qaddr == qaddr_e2);
  wire cmt_cfg_hit_e2 = cmt_cfg_wr && (cmt_qaddr == qaddr_e2);
  wire dq_hit_e2 = dq_valid && (dq_qaddr == qaddr_e2);
  wire [JF_ENQST_W-1:0] st_next_e2 = cmt_st_hit_e2 ? st_new : st_e2;
  wire [JF_QCFG_W-1:0] cfg_next_e2 = {
    cfg_e2[JF_QCFG_W-1:JF_QCFG_CLASS_LSB],
    cmt_cfg_hit_e2 ? cfg_new[JF_QCFG_REQ:JF_QCFG_EN] : cfg_e2[JF_QCFG_REQ:JF_QCFG_EN]
  };
  wire [JF_DEQREP_W-1:0] deq_next_e2 = dq_hit_e2 ? dq_deq : deq_e2;

  // ==========================================================================
  // E3 : occupancy
  // ==========================================================================

  reg [JF_QCFG_W-1:0] cfg_e3;
  reg [JF_ENQST_W-1:0] st_e3;
  reg [JF_DEQREP_W-1:0] deq_e3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_e3    <= JF_SLOT_NONE;
      kind_op_e3 <= 1'b0;
      qaddr_e3   <= {AW{1'b0}};
      qfield_e3  <= {JF_QID_W{1'b0}};
      real_e3    <= 1'b0;
      bad_e3     <= 1'b0;
      units_e3   <= {JF_UNITS_W{1'b0}};
      len_e3     <= {JF_LEN_W{1'b0}};
      handle_e3  <= {JF_HANDLE_W{1'b0}};
      write_e3   <= 1'b0;
      field_e3   <= {JF_QOP_FIELD_W{1'b0}};
      wdata_e3   <= 32'd0;
      cfg_e3     <= {JF_QCFG_W{1'b0}};
      st_e3      <= {JF_ENQST_W{1'b0}};
      deq_e3     <= {JF_DEQREP_W{1'b0}};
    end else begin
      kind_e3    <= kind_e2;
      kind_op_e3 <= kind_op_e2;
      qaddr_e3   <= qaddr_e2;
      qfield_e3  <= qfield_e2;
      real_e3    <= real_e2;
      bad_e3     <= bad_e2;
      units_e3   <= units_e2;
      len_e3     <= len_e2;
      handle_e3  <= handle_e2;
      write_e3   <= write_e2;
      field_e3   <= field_e2;
      wdata_e3   <= wdata_e2;
      cfg_e3     <= cfg_next_e2;
      st_e3      <= st_next_e2;
      deq_e3     <= deq_next_e2;
    end
  end

  wire cmt_st_hit_e3 = cmt_st_wr && (cmt_qaddr == qaddr_e3);
  wire cmt_cfg_hit_e3 = cmt_cfg_wr && (cmt_qaddr == qaddr_e3);
  wire dq_hit_e3 = dq_valid && (dq_qaddr == qaddr_e3);
  assign st_next_e3 = cmt_st_hit_e3 ? st_new : st_e3;
  assign cfg_next_e3 = {
    cfg_e3[JF_QCFG_W-1:JF_QCFG_CLASS_LSB],
    cmt_cfg_hit_e3 ? cfg_new[JF_QCFG_REQ:JF_QCFG_EN] : cfg_e3[JF_QCFG_REQ:JF_QCFG_EN]
  };
  assign deq_next_e3 = dq_hit_e3 ? dq_deq : deq_e3;

  // Pops decided in the cycle before the commit are taken out in E4
  assign occ_next_e3 =
      st_next_e3[JF_ENQST_COUNT_LSB+:JF_COUNT_W] - deq_next_e3[JF_DEQREP_COUNT_LSB+:JF_COUNT_W];

  // ==========================================================================
  // Initialization sweep and table writes
  // ==========================================================================

  reg          init_busy;
  reg [AW-1:0] init_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_queue <= {AW{1'b0}};
    end else if (init_busy) begin
      init_busy  <= (init_queue != LAST_QUEUE);
      init_queue <= init_queue + 1'b1;
    end
  end

  assign init_done = !init_busy;

  assign cfg_wr_en = init_busy || cmt_cfg_wr;
  assign st_wr_en = init_busy || cmt_st_wr;
  assign tbl_wr_queue = init_busy ? init_queue : cmt_qaddr;
  assign cfg_wr_data = init_busy ? CFG_RESET : cfg_new;
  assign st_wr_data = init_busy ? {JF_ENQST_W{1'b0}} : st_new;

  assign busy = (kind_e0 != JF_SLOT_NONE) || (kind_e1 != JF_SLOT_NONE) || (kind_e2 != JF_SLOT_NONE) ||
      (kind_e3 != JF_SLOT_NONE);

endmodule
