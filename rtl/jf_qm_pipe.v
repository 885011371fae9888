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
    qm_e0_valid,
    qm_e0_queue,
    qm_e0_len,
    qm_e0_hrank,
    qm_e0_time,
    qm_e2_class,
    qm_e2_cost,
    qm_e2_budget,
    tbl_rd_en,
    tbl_rd_queue,
    cfg_rd_data,
    st_rd_data,
    aft_rep_data,
    cfg_wr_en,
    st_wr_en,
    rep_wr_en,
    tbl_wr_queue,
    cfg_wr_data,
    st_wr_data,
    rep_wr_data,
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
    cmt_st_wr,
    cmt_cfg_wr,
    cmt_rep_wr,
    cmt_qaddr,
    st_new,
    cfg_new,
    rep_new,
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

  localparam [1:0] SLOT_NONE = 2'd0;
  localparam [1:0] SLOT_BEAT = 2'd1;
  localparam [1:0] SLOT_QOP  = 2'd2;

  localparam [JF_QCFG_W-1:0] CFG_RESET = {
    JF_DEF_CAP, JF_DEF_BUDGET, JF_DEF_COST, JF_DEF_CLASS, 1'b0, 1'b1
  };
  localparam [AW-1:0]          LAST_QUEUE  = {AW{1'b1}};
  // verilog_format: on

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_n;

  // Slot intake
  input  wire [1:0]                in_kind;
  input  wire [AW-1:0]             in_qaddr;
  input  wire [JF_ENQ_DATA_W-1:0]  in_beat;
  input  wire [JF_TIME_W-1:0]      in_time;
  input  wire                      in_op_write;
  input  wire [JF_QOP_FIELD_W-1:0] in_op_field;
  input  wire [31:0]               in_op_wdata;
  input  wire [JF_QCOUNT_W-1:0]    regs_queue_count;

  // Rank engine
  output wire                      qm_e0_valid;
  output wire [AW-1:0]             qm_e0_queue;
  output wire [JF_LEN_W-1:0]       qm_e0_len;
  output wire [JF_HRANK_W-1:0]     qm_e0_hrank;
  output wire [JF_TIME_W-1:0]      qm_e0_time;
  output wire [JF_CLASS_W-1:0]     qm_e2_class;
  output wire [JF_COST_W-1:0]      qm_e2_cost;
  output wire [JF_BUDGET_W-1:0]    qm_e2_budget;

  // Per-queue tables
  output wire                      tbl_rd_en;
  output wire [AW-1:0]             tbl_rd_queue;
  input  wire [JF_QCFG_W-1:0]      cfg_rd_data;
  input  wire [JF_ENQST_W-1:0]     st_rd_data;
  input  wire [JF_DEQREP_W-1:0]    aft_rep_data;
  output wire                      cfg_wr_en;
  output wire                      st_wr_en;
  output wire                      rep_wr_en;
  output wire [AW-1:0]             tbl_wr_queue;
  output wire [JF_QCFG_W-1:0]      cfg_wr_data;
  output wire [JF_ENQST_W-1:0]     st_wr_data;
  output wire [JF_ENQREP_W-1:0]    rep_wr_data;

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
  output reg  [1:0]                e3_kind;
  output reg  [AW-1:0]             e3_qaddr;
  output reg  [JF_QID_W-1:0]       e3_qfield;
  output reg                       e3_real;
  output reg                       e3_bad;
  output reg  [JF_UNITS_W-1:0]     e3_units;
  output reg  [JF_LEN_W-1:0]       e3_len;
  output reg  [JF_HANDLE_W-1:0]    e3_handle;
  output reg                       e3_write;
  output reg  [JF_QOP_FIELD_W-1:0] e3_field;
  output reg  [31:0]               e3_wdata;
  output wire [JF_QCFG_W-1:0]      e3_cfg_next;
  output wire [JF_ENQST_W-1:0]     e3_st_next;
  output wire [JF_DEQREP_W-1:0]    e3_deq_next;
  output wire [JF_COUNT_W-1:0]     e3_occ_next;

  // Commit bus
  input  wire                      cmt_st_wr;
  input  wire                      cmt_cfg_wr;
  input  wire                      cmt_rep_wr;
  input  wire [AW-1:0]             cmt_qaddr;
  input  wire [JF_ENQST_W-1:0]     st_new;
  input  wire [JF_QCFG_W-1:0]      cfg_new;
  input  wire [JF_ENQREP_W-1:0]    rep_new;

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

  reg [               1:0] e0_kind;
  reg [            AW-1:0] e0_qaddr;
  reg [ JF_ENQ_DATA_W-1:0] e0_beat;
  reg [     JF_TIME_W-1:0] e0_time;
  reg                      e0_write;
  reg [JF_QOP_FIELD_W-1:0] e0_field;
  reg [              31:0] e0_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_kind  <= SLOT_NONE;
      e0_qaddr <= {AW{1'b0}};
      e0_beat  <= {JF_ENQ_DATA_W{1'b0}};
      e0_time  <= {JF_TIME_W{1'b0}};
      e0_write <= 1'b0;
      e0_field <= {JF_QOP_FIELD_W{1'b0}};
      e0_wdata <= 32'd0;
    end else begin
      e0_kind  <= in_kind;
      e0_qaddr <= in_qaddr;
      e0_beat  <= in_beat;
      e0_time  <= in_time;
      e0_write <= in_op_write;
      e0_field <= in_op_field;
      e0_wdata <= in_op_wdata;
    end
  end

  // Beat fields
  wire [JF_QID_W-1:0] e0_qfield = e0_beat[JF_ENQ_QUEUE_LSB+:JF_QID_W];
  wire [JF_LEN_W-1:0] e0_len = e0_beat[JF_ENQ_LEN_LSB+:JF_LEN_W];
  wire [JF_HANDLE_W-1:0] e0_handle = e0_beat[JF_ENQ_HANDLE_LSB+:JF_HANDLE_W];
  wire [JF_HRANK_W-1:0] e0_hrank = e0_beat[JF_ENQ_HRANK_LSB+:JF_HRANK_W];
  wire e0_rsvd = |e0_beat[JF_ENQ_RSVD_LSB+:JF_ENQ_RSVD_W];
  wire [JF_UNITS_W-1:0] e0_units = {1'b0, e0_len[JF_LEN_W-1:6]} +
      {{(JF_UNITS_W - 1) {1'b0}}, |e0_len[5:0]};

  // Queue field beyond the table, possible in the small build only
  wire e0_real;
  generate
    if (AW < JF_QID_W) begin : g_qfield_high
      assign e0_real = (e0_qfield[JF_QID_W-1:AW] == {(JF_QID_W - AW) {1'b0}});
    end else begin : g_qfield_full
      assign e0_real = 1'b1;
    end
  endgenerate

  wire e0_bad = e0_rsvd || !e0_real || ({1'b0, e0_qaddr} >= regs_queue_count);

  assign tbl_rd_en    = (e0_kind != SLOT_NONE);
  assign tbl_rd_queue = e0_qaddr;

  assign qm_e0_valid  = (e0_kind == SLOT_BEAT);
  assign qm_e0_queue  = e0_qaddr;
  assign qm_e0_len    = e0_len;
  assign qm_e0_hrank  = e0_hrank;
  assign qm_e0_time   = e0_time;

  // Writes that land while the reads are in flight
  wire                      e0_cmt_st_hit = cmt_st_wr && (cmt_qaddr == e0_qaddr);
  wire                      e0_cmt_cfg_hit = cmt_cfg_wr && (cmt_qaddr == e0_qaddr);
  wire                      e0_dq_hit = dq_valid && (dq_qaddr == e0_qaddr);
  wire                      e0_dqq_hit = dqq_valid && (dqq_qaddr == e0_qaddr);

  // ==========================================================================
  // E1 : read data and forwarding
  // ==========================================================================

  reg  [               1:0] e1_kind;
  reg  [            AW-1:0] e1_qaddr;
  reg  [      JF_QID_W-1:0] e1_qfield;
  reg                       e1_real;
  reg                       e1_bad;
  reg  [    JF_UNITS_W-1:0] e1_units;
  reg  [      JF_LEN_W-1:0] e1_len;
  reg  [   JF_HANDLE_W-1:0] e1_handle;
  reg                       e1_write;
  reg  [JF_QOP_FIELD_W-1:0] e1_field;
  reg  [              31:0] e1_wdata;
  reg                       e1_fwd_st_hit;
  reg  [    JF_ENQST_W-1:0] e1_fwd_st;
  reg                       e1_fwd_cfg_hit;
  reg  [     JF_QCFG_W-1:0] e1_fwd_cfg;
  reg                       e1_fwd_deq_hit;
  reg  [   JF_DEQREP_W-1:0] e1_fwd_deq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_kind        <= SLOT_NONE;
      e1_qaddr       <= {AW{1'b0}};
      e1_qfield      <= {JF_QID_W{1'b0}};
      e1_real        <= 1'b0;
      e1_bad         <= 1'b0;
      e1_units       <= {JF_UNITS_W{1'b0}};
      e1_len         <= {JF_LEN_W{1'b0}};
      e1_handle      <= {JF_HANDLE_W{1'b0}};
      e1_write       <= 1'b0;
      e1_field       <= {JF_QOP_FIELD_W{1'b0}};
      e1_wdata       <= 32'd0;
      e1_fwd_st_hit  <= 1'b0;
      e1_fwd_st      <= {JF_ENQST_W{1'b0}};
      e1_fwd_cfg_hit <= 1'b0;
      e1_fwd_cfg     <= {JF_QCFG_W{1'b0}};
      e1_fwd_deq_hit <= 1'b0;
      e1_fwd_deq     <= {JF_DEQREP_W{1'b0}};
    end else begin
      e1_kind        <= e0_kind;
      e1_qaddr       <= e0_qaddr;
      e1_qfield      <= e0_qfield;
      e1_real        <= e0_real;
      e1_bad         <= (e0_kind == SLOT_BEAT) && e0_bad;
      e1_units       <= e0_units;
      e1_len         <= e0_len;
      e1_handle      <= e0_handle;
      e1_write       <= e0_write;
      e1_field       <= e0_field;
      e1_wdata       <= e0_wdata;
      e1_fwd_st_hit  <= e0_cmt_st_hit;
      e1_fwd_st      <= st_new;
      e1_fwd_cfg_hit <= e0_cmt_cfg_hit;
      e1_fwd_cfg     <= cfg_new;
      e1_fwd_deq_hit <= e0_dq_hit || e0_dqq_hit;
      e1_fwd_deq     <= e0_dq_hit ? dq_deq : dqq_deq;
    end
  end

  // Enqueue state, newest commit first
  wire e1_cmt_st_hit = cmt_st_wr && (cmt_qaddr == e1_qaddr);
  wire [JF_ENQST_W-1:0] e1_st = e1_cmt_st_hit ? st_new : e1_fwd_st_hit ? e1_fwd_st : st_rd_data;

  // Dequeue state, newest decision first
  wire e1_dq_hit = dq_valid && (dq_qaddr == e1_qaddr);
  wire [JF_DEQREP_W-1:0] e1_deq = e1_dq_hit ? dq_deq : e1_fwd_deq_hit ? e1_fwd_deq : aft_rep_data;

  // Configuration as committed
  wire e1_cmt_cfg_hit = cmt_cfg_wr && (cmt_qaddr == e1_qaddr);
  wire [JF_QCFG_W-1:0] e1_cfg_base = e1_cmt_cfg_hit ? cfg_new : e1_fwd_cfg_hit ? e1_fwd_cfg : cfg_rd_data;

  // Register writes still ahead in E2 and E3. Their field values are known
  // now, while the enable they produce is only known at their commit and
  // reaches this slot through the commit bus in E2 and E3.
  reg e2_kind_op;
  reg e3_kind_op;
  reg [AW-1:0] e2_qaddr;
  reg e2_write;
  reg [JF_QOP_FIELD_W-1:0] e2_field;
  reg [31:0] e2_wdata;

  wire e1_e2_wr = e2_kind_op && e2_write && (e2_qaddr == e1_qaddr);
  wire e1_e3_wr = e3_kind_op && e3_write && (e3_qaddr == e1_qaddr);

  reg [JF_CLASS_W-1:0] e1_class;
  reg [JF_COST_W-1:0] e1_cost;
  reg [JF_BUDGET_W-1:0] e1_budget;
  reg [JF_CAP_W-1:0] e1_cap;

  always @* begin
    e1_class  = e1_cfg_base[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
    e1_cost   = e1_cfg_base[JF_QCFG_COST_LSB+:JF_COST_W];
    e1_budget = e1_cfg_base[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];
    e1_cap    = e1_cfg_base[JF_QCFG_CAP_LSB+:JF_CAP_W];

    // Older write first, so the younger one wins
    if (e1_e3_wr) begin
      case (e3_field)
        JF_QF_CTRL:   e1_class = e3_wdata[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   e1_cost = e3_wdata[JF_COST_W-1:0];
        JF_QF_BUDGET: e1_budget = e3_wdata[JF_BUDGET_W-1:0];
        JF_QF_CAP:    e1_cap = e3_wdata[JF_CAP_W-1:0];
        default:      ;
      endcase
    end
    if (e1_e2_wr) begin
      case (e2_field)
        JF_QF_CTRL:   e1_class = e2_wdata[JF_QCTRL_CLASS_LSB+:JF_CLASS_W];
        JF_QF_COST:   e1_cost = e2_wdata[JF_COST_W-1:0];
        JF_QF_BUDGET: e1_budget = e2_wdata[JF_BUDGET_W-1:0];
        JF_QF_CAP:    e1_cap = e2_wdata[JF_CAP_W-1:0];
        default:      ;
      endcase
    end
  end

  wire [JF_QCFG_W-1:0] e1_cfg = {
    e1_cap, e1_budget, e1_cost, e1_class, e1_cfg_base[JF_QCFG_REQ], e1_cfg_base[JF_QCFG_EN]
  };

  // ==========================================================================
  // E2 : final configuration to the rank engine
  // ==========================================================================

  reg [1:0] e2_kind;
  reg [JF_QID_W-1:0] e2_qfield;
  reg e2_real;
  reg e2_bad;
  reg [JF_UNITS_W-1:0] e2_units;
  reg [JF_LEN_W-1:0] e2_len;
  reg [JF_HANDLE_W-1:0] e2_handle;
  reg [JF_QCFG_W-1:0] e2_cfg;
  reg [JF_ENQST_W-1:0] e2_st;
  reg [JF_DEQREP_W-1:0] e2_deq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_kind    <= SLOT_NONE;
      e2_kind_op <= 1'b0;
      e2_qaddr   <= {AW{1'b0}};
      e2_qfield  <= {JF_QID_W{1'b0}};
      e2_real    <= 1'b0;
      e2_bad     <= 1'b0;
      e2_units   <= {JF_UNITS_W{1'b0}};
      e2_len     <= {JF_LEN_W{1'b0}};
      e2_handle  <= {JF_HANDLE_W{1'b0}};
      e2_write   <= 1'b0;
      e2_field   <= {JF_QOP_FIELD_W{1'b0}};
      e2_wdata   <= 32'd0;
      e2_cfg     <= {JF_QCFG_W{1'b0}};
      e2_st      <= {JF_ENQST_W{1'b0}};
      e2_deq     <= {JF_DEQREP_W{1'b0}};
    end else begin
      e2_kind    <= e1_kind;
      e2_kind_op <= (e1_kind == SLOT_QOP);
      e2_qaddr   <= e1_qaddr;
      e2_qfield  <= e1_qfield;
      e2_real    <= e1_real;
      e2_bad     <= e1_bad;
      e2_units   <= e1_units;
      e2_len     <= e1_len;
      e2_handle  <= e1_handle;
      e2_write   <= e1_write;
      e2_field   <= e1_field;
      e2_wdata   <= e1_wdata;
      e2_cfg     <= e1_cfg;
      e2_st      <= e1_st;
      e2_deq     <= e1_deq;
    end
  end

  assign qm_e2_class  = e2_cfg[JF_QCFG_CLASS_LSB+:JF_CLASS_W];
  assign qm_e2_cost   = e2_cfg[JF_QCFG_COST_LSB+:JF_COST_W];
  assign qm_e2_budget = e2_cfg[JF_QCFG_BUDGET_LSB+:JF_BUDGET_W];

  // Only the enable bits can still change
  wire e2_cmt_st_hit = cmt_st_wr && (cmt_qaddr == e2_qaddr);
  wire e2_cmt_cfg_hit = cmt_cfg_wr && (cmt_qaddr == e2_qaddr);
  wire e2_dq_hit = dq_valid && (dq_qaddr == e2_qaddr);
  wire [JF_ENQST_W-1:0] e2_st_next = e2_cmt_st_hit ? st_new : e2_st;
  wire [JF_QCFG_W-1:0] e2_cfg_next = {
    e2_cfg[JF_QCFG_W-1:JF_QCFG_CLASS_LSB],
    e2_cmt_cfg_hit ? cfg_new[JF_QCFG_REQ:JF_QCFG_EN] : e2_cfg[JF_QCFG_REQ:JF_QCFG_EN]
  };
  wire [JF_DEQREP_W-1:0] e2_deq_next = e2_dq_hit ? dq_deq : e2_deq;

  // ==========================================================================
  // E3 : occupancy
  // ==========================================================================

  reg [JF_QCFG_W-1:0] e3_cfg;
  reg [JF_ENQST_W-1:0] e3_st;
  reg [JF_DEQREP_W-1:0] e3_deq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_kind    <= SLOT_NONE;
      e3_kind_op <= 1'b0;
      e3_qaddr   <= {AW{1'b0}};
      e3_qfield  <= {JF_QID_W{1'b0}};
      e3_real    <= 1'b0;
      e3_bad     <= 1'b0;
      e3_units   <= {JF_UNITS_W{1'b0}};
      e3_len     <= {JF_LEN_W{1'b0}};
      e3_handle  <= {JF_HANDLE_W{1'b0}};
      e3_write   <= 1'b0;
      e3_field   <= {JF_QOP_FIELD_W{1'b0}};
      e3_wdata   <= 32'd0;
      e3_cfg     <= {JF_QCFG_W{1'b0}};
      e3_st      <= {JF_ENQST_W{1'b0}};
      e3_deq     <= {JF_DEQREP_W{1'b0}};
    end else begin
      e3_kind    <= e2_kind;
      e3_kind_op <= e2_kind_op;
      e3_qaddr   <= e2_qaddr;
      e3_qfield  <= e2_qfield;
      e3_real    <= e2_real;
      e3_bad     <= e2_bad;
      e3_units   <= e2_units;
      e3_len     <= e2_len;
      e3_handle  <= e2_handle;
      e3_write   <= e2_write;
      e3_field   <= e2_field;
      e3_wdata   <= e2_wdata;
      e3_cfg     <= e2_cfg_next;
      e3_st      <= e2_st_next;
      e3_deq     <= e2_deq_next;
    end
  end

  wire e3_cmt_st_hit = cmt_st_wr && (cmt_qaddr == e3_qaddr);
  wire e3_cmt_cfg_hit = cmt_cfg_wr && (cmt_qaddr == e3_qaddr);
  wire e3_dq_hit = dq_valid && (dq_qaddr == e3_qaddr);
  assign e3_st_next = e3_cmt_st_hit ? st_new : e3_st;
  assign e3_cfg_next = {
    e3_cfg[JF_QCFG_W-1:JF_QCFG_CLASS_LSB],
    e3_cmt_cfg_hit ? cfg_new[JF_QCFG_REQ:JF_QCFG_EN] : e3_cfg[JF_QCFG_REQ:JF_QCFG_EN]
  };
  assign e3_deq_next = e3_dq_hit ? dq_deq : e3_deq;

  // Pops decided in the cycle before the commit are taken out in E4
  assign e3_occ_next =
      e3_st_next[JF_ENQST_COUNT_LSB+:JF_COUNT_W] - e3_deq_next[JF_DEQREP_COUNT_LSB+:JF_COUNT_W];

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
  assign rep_wr_en = init_busy || cmt_rep_wr;
  assign tbl_wr_queue = init_busy ? init_queue : cmt_qaddr;
  assign cfg_wr_data = init_busy ? CFG_RESET : cfg_new;
  assign st_wr_data = init_busy ? {JF_ENQST_W{1'b0}} : st_new;
  assign rep_wr_data = init_busy ? {JF_ENQREP_W{1'b0}} : rep_new;

  assign busy = (e0_kind != SLOT_NONE) || (e1_kind != SLOT_NONE) || (e2_kind != SLOT_NONE) ||
      (e3_kind != SLOT_NONE);

endmodule
