// ============================================================================
// jf_regs.v : AXI4-Lite registers, counters and drain
// ============================================================================

module jf_regs (
    clk,
    rst_n,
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
    s_axil_rresp,
    regs_init_done,
    regs_policy,
    regs_sp_mode,
    regs_queue_count,
    regs_drain,
    regs_wfq_shift,
    regs_credit_limit,
    regs_credit_load,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_wdata,
    qm_qop_ready,
    qm_qop_commit,
    qm_qop_commit_field,
    qm_qop_commit_status,
    qm_qop_rdata,
    qm_drop_valid,
    qm_drop_queue,
    qm_drop_amount,
    qm_status_valid,
    qm_status_code,
    qm_free_count,
    qm_idle,
    qm_init_done,
    aft_pop_valid,
    aft_pop_queue,
    aft_stale_valid,
    aft_clamp_valid,
    aft_idle,
    aft_init_done,
    rank_init_done,
    rcl_free_count,
    rcl_idle,
    rcl_init_done,
    deq_idle,
    deq_balance,
    tree_count,
    tree_empty,
    tree_first_valid,
    tree_first_entry
);

  // verilog_format: off
`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;

  // AXI4-Lite slave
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

  // Global configuration
  output wire                            regs_init_done;
  output wire [JF_POLICY_W-1:0]          regs_policy;
  output wire                            regs_sp_mode;
  output wire [JF_QCOUNT_W-1:0]          regs_queue_count;
  output wire                            regs_drain;
  output wire [3:0]                      regs_wfq_shift;
  output wire [JF_BALANCE_W-1:0]         regs_credit_limit;
  output wire                            regs_credit_load;

  // Per-queue operations
  output wire                            regs_qop_valid;
  output wire                            regs_qop_write;
  output wire [JF_QOP_FIELD_W-1:0]       regs_qop_field;
  output wire [JF_QUEUE_AW-1:0]          regs_qop_queue;
  output wire [31:0]                     regs_qop_wdata;
  input  wire                            qm_qop_ready;
  input  wire                            qm_qop_commit;
  input  wire [JF_QOP_FIELD_W-1:0]       qm_qop_commit_field;
  input  wire [JF_QOP_ST_W-1:0]          qm_qop_commit_status;
  input  wire [31:0]                     qm_qop_rdata;

  // Events and status
  input  wire                            qm_drop_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_drop_queue;
  input  wire [JF_COUNT_W-1:0]           qm_drop_amount;
  input  wire                            qm_status_valid;
  input  wire [JF_STATUS_W-1:0]          qm_status_code;
  input  wire [JF_DCOUNT_W-1:0]          qm_free_count;
  input  wire                            qm_idle;
  input  wire                            qm_init_done;
  input  wire                            aft_pop_valid;
  input  wire [JF_QUEUE_AW-1:0]          aft_pop_queue;
  input  wire                            aft_stale_valid;
  input  wire                            aft_clamp_valid;
  input  wire                            aft_idle;
  input  wire                            aft_init_done;
  input  wire                            rank_init_done;
  input  wire [JF_DCOUNT_W-1:0]          rcl_free_count;
  input  wire                            rcl_idle;
  input  wire                            rcl_init_done;
  input  wire                            deq_idle;
  input  wire [JF_BALANCE_W-1:0]         deq_balance;
  input  wire [15:0]                     tree_count;
  input  wire                            tree_empty;
  input  wire                            tree_first_valid;
  input  wire [JF_ENTRY_W-1:0]           tree_first_entry;
// verilog_format: on

  // ==========================================================================
  // Local definitions
  // ==========================================================================

  // verilog_format: off
  localparam [1:0] RESP_OKAY     = 2'b00;
  localparam [1:0] RESP_SLVERR   = 2'b10;

  localparam [2:0] WR_IDLE       = 3'd0;
  localparam [2:0] WR_QOP_REQ    = 3'd1;
  localparam [2:0] WR_QOP_WAIT   = 3'd2;
  localparam [2:0] WR_RESP       = 3'd3;

  localparam [2:0] RD_IDLE       = 3'd0;
  localparam [2:0] RD_DECODE     = 3'd1;
  localparam [2:0] RD_QOP_REQ    = 3'd2;
  localparam [2:0] RD_QOP_WAIT   = 3'd3;
  localparam [2:0] RD_COUNT_WAIT = 3'd4;
  localparam [2:0] RD_COUNT_READ = 3'd5;
  localparam [2:0] RD_COUNT_DATA = 3'd6;
  localparam [2:0] RD_RESP       = 3'd7;

  localparam integer FREE_W      = JF_DCOUNT_W + 1;
  // verilog_format: on

  // Per-queue register offsets
  function is_queue_reg;
    input [JF_AXIL_AW-1:0] addr;
    begin
      case (addr)
        JF_REG_QCTRL, JF_REG_QCOST, JF_REG_QBUDGET, JF_REG_QCAP, JF_REG_QDEPTH, JF_REG_QDROPS,
            JF_REG_QPOPS:
        is_queue_reg = 1'b1;
        default: is_queue_reg = 1'b0;
      endcase
    end
  endfunction

  // Per-queue registers held by the queue manager
  function is_qop_reg;
    input [JF_AXIL_AW-1:0] addr;
    begin
      case (addr)
        JF_REG_QCTRL, JF_REG_QCOST, JF_REG_QBUDGET, JF_REG_QCAP, JF_REG_QDEPTH: is_qop_reg = 1'b1;
        default:                                                                is_qop_reg = 1'b0;
      endcase
    end
  endfunction

  function [JF_QOP_FIELD_W-1:0] qop_field;
    input [JF_AXIL_AW-1:0] addr;
    begin
      case (addr)
        JF_REG_QCOST:   qop_field = JF_QF_COST;
        JF_REG_QBUDGET: qop_field = JF_QF_BUDGET;
        JF_REG_QCAP:    qop_field = JF_QF_CAP;
        JF_REG_QDEPTH:  qop_field = JF_QF_DEPTH;
        default:        qop_field = JF_QF_CTRL;
      endcase
    end
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Initialization and sampled status
  reg                       init_done_q;
  reg                       ports_open_q;
  reg                       drained_q;
  reg  [        FREE_W-1:0] free_count_q;
  reg  [              15:0] tree_count_q;
  reg  [  JF_BALANCE_W-1:0] balance_q;
  reg                       first_valid_q;
  reg  [      JF_KEY_W-1:0] first_key_q;
  wire                      init_done_next;
  wire                      drops_sweep_done;
  wire                      pops_sweep_done;

  // Write channel
  reg                       awready_q;
  reg                       wready_q;
  reg                       aw_held_q;
  reg                       w_held_q;
  reg  [    JF_AXIL_AW-1:0] aw_addr_q;
  reg  [              31:0] w_data_q;
  reg  [               3:0] w_strb_q;
  reg                       bvalid_q;
  reg  [               1:0] bresp_q;
  reg  [               2:0] wr_state_q;
  reg                       wr_global;
  reg                       wr_writable;
  wire                      aw_fire;
  wire                      w_fire;
  wire                      b_fire;
  wire                      wr_start;
  wire                      wr_queue;
  wire                      wr_error;
  wire                      wr_qop;
  wire                      wr_commit;

  // Read channel
  reg                       arready_q;
  reg                       rvalid_q;
  reg  [              31:0] rdata_q;
  reg  [               1:0] rresp_q;
  reg  [    JF_AXIL_AW-1:0] ar_addr_q;
  reg  [   JF_QUEUE_AW-1:0] rd_queue_q;
  reg                       rd_pops_q;
  reg  [               2:0] rd_state_q;
  reg  [              31:0] global_rdata;
  reg                       rd_global;
  wire                      ar_fire;
  wire                      r_fire;
  wire                      rd_queue;
  wire                      count_read;
  wire [              31:0] drops_read_data;
  wire [              31:0] pops_read_data;

  // Per-queue operation port
  reg                       qop_valid_q;
  reg                       qop_busy_q;
  reg                       qop_for_write_q;
  reg                       qop_write_q;
  reg  [JF_QOP_FIELD_W-1:0] qop_field_q;
  reg  [   JF_QUEUE_AW-1:0] qop_queue_q;
  reg  [              31:0] qop_wdata_q;
  wire                      qop_grant_write;
  wire                      qop_grant_read;
  wire                      qop_done;
  wire                      qop_done_write;
  wire                      qop_done_read;

  // Global registers
  reg                       drain_q;
  reg  [   JF_POLICY_W-1:0] policy_q;
  reg                       sp_mode_q;
  reg  [   JF_QCOUNT_W-1:0] queue_count_q;
  reg  [  JF_BALANCE_W-1:0] credit_limit_q;
  reg                       credit_load_q;
  reg  [               3:0] wfq_shift_q;
  reg  [              31:0] qsel_q;
  reg                       qsel_bad_q;
  reg                       error_policy_q;
  reg                       error_enable_q;
  wire [              14:0] queue_count_field;
  wire                      policy_legal;
  wire                      policy_refused;
  wire                      enable_refused;

  // Global counters
  reg                       status_valid_q;
  reg  [   JF_STATUS_W-1:0] status_code_q;
  reg                       pop_valid_q;
  reg                       stale_valid_q;
  reg                       clamp_valid_q;
  reg                       flush_valid_q;
  reg  [    JF_COUNT_W-1:0] flush_amount_q;
  reg  [              31:0] count_accepted_q;
  reg  [              31:0] count_qfull_q;
  reg  [              31:0] count_sfull_q;
  reg  [              31:0] count_badq_q;
  reg  [              31:0] count_disabled_q;
  reg  [              31:0] count_pops_q;
  reg  [              31:0] count_stale_q;
  reg  [              31:0] count_clamps_q;
  reg  [              31:0] count_flushed_q;

  // Protection bits and the rest of the root entry are not needed
  wire                      unused_inputs;

  assign unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, tree_first_entry};

  // ==========================================================================
  // Initialization and status sampling
  // ==========================================================================

  assign init_done_next = drops_sweep_done && pops_sweep_done && qm_init_done && aft_init_done &&
      rank_init_done && rcl_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q   <= 1'b0;
      ports_open_q  <= 1'b0;
      drained_q     <= 1'b0;
      free_count_q  <= {FREE_W{1'b0}};
      tree_count_q  <= 16'd0;
      balance_q     <= {JF_BALANCE_W{1'b0}};
      first_valid_q <= 1'b0;
      first_key_q   <= {JF_KEY_W{1'b0}};
    end else begin
      init_done_q   <= init_done_next;
      ports_open_q  <= init_done_q;
      drained_q     <= drain_q && qm_idle && aft_idle && tree_empty && deq_idle && rcl_idle;
      free_count_q  <= {1'b0, qm_free_count} + {1'b0, rcl_free_count};
      tree_count_q  <= tree_count;
      balance_q     <= deq_balance;
      first_valid_q <= tree_first_valid;
      first_key_q   <= tree_first_valid ? tree_first_entry[JF_ENTRY_KEY_LSB+:JF_KEY_W] : 0;
    end
  end

  assign regs_init_done = init_done_q;

  // ==========================================================================
  // Write channel
  // ==========================================================================

  assign aw_fire = s_axil_awvalid && awready_q;
  assign w_fire = s_axil_wvalid && wready_q;
  assign b_fire = bvalid_q && s_axil_bready;
  assign wr_start = (wr_state_q == WR_IDLE) && aw_held_q && w_held_q;

  // Write decode
  always @(*) begin
    wr_global   = 1'b1;
    wr_writable = 1'b0;
    case (aw_addr_q)
      JF_REG_CONTROL, JF_REG_POLICY, JF_REG_QUEUE_COUNT, JF_REG_CREDIT_LIMIT, JF_REG_WFQ_SHIFT,
          JF_REG_ERROR, JF_REG_QSEL:
      wr_writable = 1'b1;
      JF_REG_ID, JF_REG_STATUS, JF_REG_CREDIT_BAL, JF_REG_WINDOW_BASE, JF_REG_FREE_COUNT,
          JF_REG_TREE_COUNT, JF_REG_CNT_ACCEPTED, JF_REG_CNT_QFULL, JF_REG_CNT_SFULL,
          JF_REG_CNT_BADQ, JF_REG_CNT_DISABLED, JF_REG_CNT_POPS, JF_REG_CNT_STALE,
          JF_REG_CNT_CLAMPS, JF_REG_CNT_FLUSHED:
      wr_writable = 1'b0;
      default: wr_global = 1'b0;
    endcase
  end

  assign wr_queue  = is_queue_reg(aw_addr_q);
  assign wr_error  = (w_strb_q != 4'b1111) || !(wr_global || wr_queue) || (wr_queue && qsel_bad_q);
  assign wr_commit = wr_start && !wr_error && wr_global && wr_writable;

  // QDEPTH, QDROPS and QPOPS are read-only, so only the other four issue
  assign wr_qop    = wr_queue && is_qop_reg(aw_addr_q) && (aw_addr_q != JF_REG_QDEPTH);

  // Ready outputs rise one cycle after regs_init_done, together with
  // s_enq_tready, which jf_qm registers from regs_init_done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q  <= 1'b0;
      wready_q   <= 1'b0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      aw_addr_q  <= {JF_AXIL_AW{1'b0}};
      w_data_q   <= 32'd0;
      w_strb_q   <= 4'd0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
      wr_state_q <= WR_IDLE;
    end else if (!ports_open_q) begin
      awready_q <= init_done_q;
      wready_q  <= init_done_q;
    end else begin
      if (aw_fire) begin
        awready_q <= 1'b0;
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        wready_q <= 1'b0;
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end

      case (wr_state_q)
        WR_IDLE: begin
          if (wr_start) begin
            if (wr_error) begin
              bvalid_q   <= 1'b1;
              bresp_q    <= RESP_SLVERR;
              wr_state_q <= WR_RESP;
            end else if (wr_qop) begin
              wr_state_q <= WR_QOP_REQ;
            end else begin
              bvalid_q   <= 1'b1;
              bresp_q    <= RESP_OKAY;
              wr_state_q <= WR_RESP;
            end
          end
        end
        WR_QOP_REQ: begin
          if (qop_grant_write) begin
            wr_state_q <= WR_QOP_WAIT;
          end
        end
        WR_QOP_WAIT: begin
          if (qop_done_write) begin
            bvalid_q   <= 1'b1;
            bresp_q    <= RESP_OKAY;
            wr_state_q <= WR_RESP;
          end
        end
        default: begin
          if (b_fire) begin
            bvalid_q   <= 1'b0;
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
            awready_q  <= 1'b1;
            wready_q   <= 1'b1;
            wr_state_q <= WR_IDLE;
          end
        end
      endcase
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  // ==========================================================================
  // Global registers
  // ==========================================================================

  assign queue_count_field = w_data_q[14:0];
  assign policy_legal = (w_data_q[JF_POLICY_W-1:0] <= JF_POL_SRPT);
  assign policy_refused = wr_commit && (aw_addr_q == JF_REG_POLICY) && !(drained_q && policy_legal);

  // A refused enable sets ERROR.ENABLE whether a write or a recheck made it
  assign enable_refused = qm_qop_commit && (qm_qop_commit_status == JF_QOP_REFUSED) &&
      ((qm_qop_commit_field == JF_QF_CTRL) || (qm_qop_commit_field == JF_QF_RECHECK));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q        <= 1'b0;
      policy_q       <= JF_DEF_POLICY;
      sp_mode_q      <= (JF_DEF_POLICY == JF_POL_SP);
      queue_count_q  <= JF_QUEUES[JF_QCOUNT_W-1:0];
      credit_limit_q <= JF_DEF_CREDIT_LIMIT;
      credit_load_q  <= 1'b0;
      wfq_shift_q    <= JF_DEF_WFQ_SHIFT;
      qsel_q         <= 32'd0;
      qsel_bad_q     <= 1'b0;
      error_policy_q <= 1'b0;
      error_enable_q <= 1'b0;
    end else begin
      credit_load_q <= 1'b0;

      if (wr_commit) begin
        case (aw_addr_q)
          JF_REG_CONTROL: begin
            drain_q <= w_data_q[JF_CONTROL_DRAIN];
          end
          JF_REG_POLICY: begin
            if (drained_q && policy_legal) begin
              policy_q  <= w_data_q[JF_POLICY_W-1:0];
              sp_mode_q <= (w_data_q[JF_POLICY_W-1:0] == JF_POL_SP);
            end
          end
          JF_REG_QUEUE_COUNT: begin
            if (queue_count_field > JF_QUEUES[14:0]) begin
              queue_count_q <= JF_QUEUES[JF_QCOUNT_W-1:0];
            end else begin
              queue_count_q <= queue_count_field[JF_QCOUNT_W-1:0];
            end
          end
          JF_REG_CREDIT_LIMIT: begin
            credit_limit_q <= w_data_q[JF_BALANCE_W-1:0];
            credit_load_q  <= 1'b1;
          end
          JF_REG_WFQ_SHIFT: begin
            wfq_shift_q <= w_data_q[3:0];
          end
          JF_REG_QSEL: begin
            qsel_q     <= w_data_q;
            qsel_bad_q <= (w_data_q >= JF_QUEUES);
          end
          default: ;
        endcase
      end

      // Error flags, a new event wins over a clear in the same cycle
      if (policy_refused) begin
        error_policy_q <= 1'b1;
      end else if (wr_commit && (aw_addr_q == JF_REG_ERROR) && w_data_q[JF_ERROR_POLICY]) begin
        error_policy_q <= 1'b0;
      end
      if (enable_refused) begin
        error_enable_q <= 1'b1;
      end else if (wr_commit && (aw_addr_q == JF_REG_ERROR) && w_data_q[JF_ERROR_ENABLE]) begin
        error_enable_q <= 1'b0;
      end
    end
  end

  assign regs_policy = policy_q;
  assign regs_sp_mode = sp_mode_q;
  assign regs_queue_count = queue_count_q;
  assign regs_drain = drain_q;
  assign regs_wfq_shift = wfq_shift_q;
  assign regs_credit_limit = credit_limit_q;
  assign regs_credit_load = credit_load_q;

  // ==========================================================================
  // Per-queue operation port
  // ==========================================================================

  // One operation at a time, the write channel first
  assign qop_grant_write = !qop_busy_q && (wr_state_q == WR_QOP_REQ);
  assign qop_grant_read = !qop_busy_q && (rd_state_q == RD_QOP_REQ) && !qop_grant_write;

  // Rechecks from the walker share the commit port and are skipped here
  assign qop_done = qop_busy_q && !qop_valid_q && qm_qop_commit &&
      (qm_qop_commit_field != JF_QF_RECHECK);
  assign qop_done_write = qop_done && qop_for_write_q;
  assign qop_done_read = qop_done && !qop_for_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_valid_q     <= 1'b0;
      qop_busy_q      <= 1'b0;
      qop_for_write_q <= 1'b0;
      qop_write_q     <= 1'b0;
      qop_field_q     <= JF_QF_CTRL;
      qop_queue_q     <= {JF_QUEUE_AW{1'b0}};
      qop_wdata_q     <= 32'd0;
    end else if (qop_grant_write) begin
      qop_valid_q     <= 1'b1;
      qop_busy_q      <= 1'b1;
      qop_for_write_q <= 1'b1;
      qop_write_q     <= 1'b1;
      qop_field_q     <= qop_field(aw_addr_q);
      qop_queue_q     <= qsel_q[JF_QUEUE_AW-1:0];
      qop_wdata_q     <= w_data_q;
    end else if (qop_grant_read) begin
      qop_valid_q     <= 1'b1;
      qop_busy_q      <= 1'b1;
      qop_for_write_q <= 1'b0;
      qop_write_q     <= 1'b0;
      qop_field_q     <= qop_field(ar_addr_q);
      qop_queue_q     <= rd_queue_q;
      qop_wdata_q     <= 32'd0;
    end else begin
      if (qop_valid_q && qm_qop_ready) begin
        qop_valid_q <= 1'b0;
      end
      if (qop_done) begin
        qop_busy_q <= 1'b0;
      end
    end
  end

  assign regs_qop_valid = qop_valid_q;
  assign regs_qop_write = qop_write_q;
  assign regs_qop_field = qop_field_q;
  assign regs_qop_queue = qop_queue_q;
  assign regs_qop_wdata = qop_wdata_q;

  // ==========================================================================
  // Global counters
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= 1'b0;
      status_code_q  <= JF_ST_ACCEPT;
      pop_valid_q    <= 1'b0;
      stale_valid_q  <= 1'b0;
      clamp_valid_q  <= 1'b0;
      flush_valid_q  <= 1'b0;
      flush_amount_q <= {JF_COUNT_W{1'b0}};
    end else begin
      status_valid_q <= qm_status_valid;
      status_code_q  <= qm_status_code;
      pop_valid_q    <= aft_pop_valid;
      stale_valid_q  <= aft_stale_valid;
      clamp_valid_q  <= aft_clamp_valid;

      // A rejected beat reports its drop in the same cycle as its status, so
      // a drop without a rejection is the total of a finished flush walk
      flush_valid_q  <= qm_drop_valid && !(qm_status_valid && (qm_status_code != JF_ST_ACCEPT));
      flush_amount_q <= qm_drop_amount;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_accepted_q <= 32'd0;
      count_qfull_q    <= 32'd0;
      count_sfull_q    <= 32'd0;
      count_badq_q     <= 32'd0;
      count_disabled_q <= 32'd0;
      count_pops_q     <= 32'd0;
      count_stale_q    <= 32'd0;
      count_clamps_q   <= 32'd0;
      count_flushed_q  <= 32'd0;
    end else begin
      if (status_valid_q) begin
        case (status_code_q)
          JF_ST_ACCEPT:     count_accepted_q <= count_accepted_q + 1'b1;
          JF_ST_QUEUE_FULL: count_qfull_q <= count_qfull_q + 1'b1;
          JF_ST_STORE_FULL: count_sfull_q <= count_sfull_q + 1'b1;
          JF_ST_BAD_QUEUE:  count_badq_q <= count_badq_q + 1'b1;
          JF_ST_DISABLED:   count_disabled_q <= count_disabled_q + 1'b1;
          default:          ;
        endcase
      end
      if (pop_valid_q) begin
        count_pops_q <= count_pops_q + 1'b1;
      end
      if (stale_valid_q) begin
        count_stale_q <= count_stale_q + 1'b1;
      end
      if (clamp_valid_q) begin
        count_clamps_q <= count_clamps_q + 1'b1;
      end
      if (flush_valid_q) begin
        count_flushed_q <= count_flushed_q + {{(32 - JF_COUNT_W) {1'b0}}, flush_amount_q};
      end
    end
  end

  // ==========================================================================
  // Per-queue counters
  // ==========================================================================

  assign count_read = (rd_state_q == RD_COUNT_READ);

  jf_regs_count_table #(
      .AMOUNT_W(JF_COUNT_W)
  ) u_drops (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (qm_drop_valid),
      .event_queue (qm_drop_queue),
      .event_amount(qm_drop_amount),
      .read_valid  (count_read && !rd_pops_q),
      .read_queue  (rd_queue_q),
      .read_data   (drops_read_data),
      .sweep_done  (drops_sweep_done)
  );

  jf_regs_count_table #(
      .AMOUNT_W(1)
  ) u_pops (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (aft_pop_valid),
      .event_queue (aft_pop_queue),
      .event_amount(1'b1),
      .read_valid  (count_read && rd_pops_q),
      .read_queue  (rd_queue_q),
      .read_data   (pops_read_data),
      .sweep_done  (pops_sweep_done)
  );

  // ==========================================================================
  // Read channel
  // ==========================================================================

  assign ar_fire  = s_axil_arvalid && arready_q;
  assign r_fire   = rvalid_q && s_axil_rready;
  assign rd_queue = is_queue_reg(ar_addr_q);

  // Global read data
  always @(*) begin
    rd_global    = 1'b1;
    global_rdata = 32'd0;
    case (ar_addr_q)
      JF_REG_ID:           global_rdata = JF_ID_VALUE;
      JF_REG_STATUS: begin
        global_rdata[JF_STATUS_INIT_DONE] = init_done_q;
        global_rdata[JF_STATUS_DRAINED]   = drained_q;
        global_rdata[JF_STATUS_DRAIN_REQ] = drain_q;
      end
      JF_REG_CONTROL:      global_rdata[JF_CONTROL_DRAIN] = drain_q;
      JF_REG_POLICY:       global_rdata[JF_POLICY_W-1:0] = policy_q;
      JF_REG_QUEUE_COUNT:  global_rdata[JF_QCOUNT_W-1:0] = queue_count_q;
      JF_REG_CREDIT_LIMIT: global_rdata[JF_BALANCE_W-1:0] = credit_limit_q;
      JF_REG_CREDIT_BAL:   global_rdata[JF_BALANCE_W-1:0] = balance_q;
      JF_REG_WFQ_SHIFT:    global_rdata[3:0] = wfq_shift_q;
      JF_REG_WINDOW_BASE:  global_rdata[JF_KEY_W:0] = {first_valid_q, first_key_q};
      JF_REG_ERROR: begin
        global_rdata[JF_ERROR_POLICY] = error_policy_q;
        global_rdata[JF_ERROR_ENABLE] = error_enable_q;
      end
      JF_REG_FREE_COUNT:   global_rdata[FREE_W-1:0] = free_count_q;
      JF_REG_TREE_COUNT:   global_rdata[15:0] = tree_count_q;
      JF_REG_CNT_ACCEPTED: global_rdata = count_accepted_q;
      JF_REG_CNT_QFULL:    global_rdata = count_qfull_q;
      JF_REG_CNT_SFULL:    global_rdata = count_sfull_q;
      JF_REG_CNT_BADQ:     global_rdata = count_badq_q;
      JF_REG_CNT_DISABLED: global_rdata = count_disabled_q;
      JF_REG_CNT_POPS:     global_rdata = count_pops_q;
      JF_REG_CNT_STALE:    global_rdata = count_stale_q;
      JF_REG_CNT_CLAMPS:   global_rdata = count_clamps_q;
      JF_REG_CNT_FLUSHED:  global_rdata = count_flushed_q;
      JF_REG_QSEL:         global_rdata = qsel_q;
      default:             rd_global = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready_q  <= 1'b0;
      rvalid_q   <= 1'b0;
      rdata_q    <= 32'd0;
      rresp_q    <= RESP_OKAY;
      ar_addr_q  <= {JF_AXIL_AW{1'b0}};
      rd_queue_q <= {JF_QUEUE_AW{1'b0}};
      rd_pops_q  <= 1'b0;
      rd_state_q <= RD_IDLE;
    end else if (!ports_open_q) begin
      arready_q <= init_done_q;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_fire) begin
            arready_q  <= 1'b0;
            ar_addr_q  <= s_axil_araddr;
            rd_state_q <= RD_DECODE;
          end
        end
        RD_DECODE: begin
          rd_queue_q <= qsel_q[JF_QUEUE_AW-1:0];
          rd_pops_q  <= (ar_addr_q == JF_REG_QPOPS);
          if (rd_global) begin
            rvalid_q   <= 1'b1;
            rdata_q    <= global_rdata;
            rresp_q    <= RESP_OKAY;
            rd_state_q <= RD_RESP;
          end else if (!rd_queue || qsel_bad_q) begin
            rvalid_q   <= 1'b1;
            rdata_q    <= 32'd0;
            rresp_q    <= RESP_SLVERR;
            rd_state_q <= RD_RESP;
          end else if (is_qop_reg(ar_addr_q)) begin
            rd_state_q <= RD_QOP_REQ;
          end else begin
            rd_state_q <= RD_COUNT_WAIT;
          end
        end
        RD_QOP_REQ: begin
          if (qop_grant_read) begin
            rd_state_q <= RD_QOP_WAIT;
          end
        end
        RD_QOP_WAIT: begin
          if (qop_done_read) begin
            rvalid_q   <= 1'b1;
            rdata_q    <= qm_qop_rdata;
            rresp_q    <= RESP_OKAY;
            rd_state_q <= RD_RESP;
          end
        end
        // An event reaches the read copy four cycles after it is seen, so the
        // copy is read three cycles after the request to include every event
        // that came before it
        RD_COUNT_WAIT: begin
          rd_state_q <= RD_COUNT_READ;
        end
        RD_COUNT_READ: begin
          rd_state_q <= RD_COUNT_DATA;
        end
        RD_COUNT_DATA: begin
          rvalid_q   <= 1'b1;
          rdata_q    <= rd_pops_q ? pops_read_data : drops_read_data;
          rresp_q    <= RESP_OKAY;
          rd_state_q <= RD_RESP;
        end
        default: begin
          if (r_fire) begin
            rvalid_q   <= 1'b0;
            arready_q  <= 1'b1;
            rd_state_q <= RD_IDLE;
          end
        end
      endcase
    end
  end

  assign s_axil_arready = arready_q;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;

endmodule
