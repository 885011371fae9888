// ============================================================================
// jf_regs.v : register file, counters and drain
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
    tree_first_key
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
  input  wire [JF_KEY_W-1:0]             tree_first_key;
// verilog_format: on

  // ==========================================================================
  // Local definitions
  // ==========================================================================

  // verilog_format: off
  localparam integer FREE_W = JF_DCOUNT_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Initialization and sampled status
  reg                     init_done_q;
  reg                     ports_open_q;
  reg                     drained_q;
  reg  [      FREE_W-1:0] free_count_q;
  reg  [            15:0] tree_count_q;
  reg  [JF_BALANCE_W-1:0] balance_q;
  reg                     first_valid_q;
  reg  [    JF_KEY_W-1:0] first_key_q;
  wire                    init_done_next;
  wire                    drops_sweep_done;
  wire                    pops_sweep_done;

  // Register access from the AXI4-Lite channels
  reg                     wr_global;
  reg                     wr_writable;
  wire [  JF_AXIL_AW-1:0] wr_addr;
  wire [            31:0] wr_data;
  wire                    wr_commit;
  reg                     rd_global;
  reg  [            31:0] rd_global_data;
  wire [  JF_AXIL_AW-1:0] rd_addr;
  wire                    count_read;
  wire                    count_pops;
  wire [ JF_QUEUE_AW-1:0] count_queue;
  wire                    count_data_valid;
  wire [            31:0] count_data;
  wire                    drops_read_valid;
  wire [            31:0] drops_read_data;
  wire                    pops_read_valid;
  wire [            31:0] pops_read_data;

  // Global registers
  reg                     drain_q;
  reg  [ JF_POLICY_W-1:0] policy_q;
  reg                     sp_mode_q;
  reg  [ JF_QCOUNT_W-1:0] queue_count_q;
  reg  [JF_BALANCE_W-1:0] credit_limit_q;
  reg                     credit_load_q;
  reg  [             3:0] wfq_shift_q;
  reg  [            31:0] qsel_q;
  reg                     qsel_bad_q;
  reg                     error_policy_q;
  reg                     error_enable_q;
  wire [            14:0] queue_count_field;
  wire                    policy_legal;
  wire                    policy_refused;
  wire                    enable_refused;

  // Global counters
  reg                     status_valid_q;
  reg  [ JF_STATUS_W-1:0] status_code_q;
  reg                     pop_valid_q;
  reg                     stale_valid_q;
  reg                     clamp_valid_q;
  reg                     flush_valid_q;
  reg  [  JF_COUNT_W-1:0] flush_amount_q;
  reg  [            31:0] count_accepted_q;
  reg  [            31:0] count_qfull_q;
  reg  [            31:0] count_sfull_q;
  reg  [            31:0] count_badq_q;
  reg  [            31:0] count_disabled_q;
  reg  [            31:0] count_pops_q;
  reg  [            31:0] count_stale_q;
  reg  [            31:0] count_clamps_q;
  reg  [            31:0] count_flushed_q;

  // Protection bits are not needed
  wire                    unused_inputs;

  assign unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot};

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
      first_key_q   <= tree_first_valid ? tree_first_key : 0;
    end
  end

  assign regs_init_done = init_done_q;

  // ==========================================================================
  // Register decode
  // ==========================================================================

  // Write decode
  always @(*) begin
    wr_global   = 1'b1;
    wr_writable = 1'b0;
    case (wr_addr)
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

  // Global read data
  always @(*) begin
    rd_global    = 1'b1;
    rd_global_data = 32'd0;
    case (rd_addr)
      JF_REG_ID:           rd_global_data = JF_ID_VALUE;
      JF_REG_STATUS: begin
        rd_global_data[JF_STATUS_INIT_DONE] = init_done_q;
        rd_global_data[JF_STATUS_DRAINED]   = drained_q;
        rd_global_data[JF_STATUS_DRAIN_REQ] = drain_q;
      end
      JF_REG_CONTROL:      rd_global_data[JF_CONTROL_DRAIN] = drain_q;
      JF_REG_POLICY:       rd_global_data[JF_POLICY_W-1:0] = policy_q;
      JF_REG_QUEUE_COUNT:  rd_global_data[JF_QCOUNT_W-1:0] = queue_count_q;
      JF_REG_CREDIT_LIMIT: rd_global_data[JF_BALANCE_W-1:0] = credit_limit_q;
      JF_REG_CREDIT_BAL:   rd_global_data[JF_BALANCE_W-1:0] = balance_q;
      JF_REG_WFQ_SHIFT:    rd_global_data[3:0] = wfq_shift_q;
      JF_REG_WINDOW_BASE:  rd_global_data[JF_KEY_W:0] = {first_valid_q, first_key_q};
      JF_REG_ERROR: begin
        rd_global_data[JF_ERROR_POLICY] = error_policy_q;
        rd_global_data[JF_ERROR_ENABLE] = error_enable_q;
      end
      JF_REG_FREE_COUNT:   rd_global_data[FREE_W-1:0] = free_count_q;
      JF_REG_TREE_COUNT:   rd_global_data[15:0] = tree_count_q;
      JF_REG_CNT_ACCEPTED: rd_global_data = count_accepted_q;
      JF_REG_CNT_QFULL:    rd_global_data = count_qfull_q;
      JF_REG_CNT_SFULL:    rd_global_data = count_sfull_q;
      JF_REG_CNT_BADQ:     rd_global_data = count_badq_q;
      JF_REG_CNT_DISABLED: rd_global_data = count_disabled_q;
      JF_REG_CNT_POPS:     rd_global_data = count_pops_q;
      JF_REG_CNT_STALE:    rd_global_data = count_stale_q;
      JF_REG_CNT_CLAMPS:   rd_global_data = count_clamps_q;
      JF_REG_CNT_FLUSHED:  rd_global_data = count_flushed_q;
      JF_REG_QSEL:         rd_global_data = qsel_q;
      default:             rd_global = 1'b0;
    endcase
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  assign queue_count_field = wr_data[14:0];
  assign policy_legal = (wr_data[JF_POLICY_W-1:0] <= JF_POL_SRPT);
  assign policy_refused = wr_commit && (wr_addr == JF_REG_POLICY) && !(drained_q && policy_legal);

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
        case (wr_addr)
          JF_REG_CONTROL: begin
            drain_q <= wr_data[JF_CONTROL_DRAIN];
          end
          JF_REG_POLICY: begin
            if (drained_q && policy_legal) begin
              policy_q  <= wr_data[JF_POLICY_W-1:0];
              sp_mode_q <= (wr_data[JF_POLICY_W-1:0] == JF_POL_SP);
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
            credit_limit_q <= wr_data[JF_BALANCE_W-1:0];
            credit_load_q  <= 1'b1;
          end
          JF_REG_WFQ_SHIFT: begin
            wfq_shift_q <= wr_data[3:0];
          end
          JF_REG_QSEL: begin
            qsel_q     <= wr_data;
            qsel_bad_q <= (wr_data >= JF_QUEUES);
          end
          default: ;
        endcase
      end

      // Error flags, a new event wins over a clear in the same cycle
      if (policy_refused) begin
        error_policy_q <= 1'b1;
      end else if (wr_commit && (wr_addr == JF_REG_ERROR) && wr_data[JF_ERROR_POLICY]) begin
        error_policy_q <= 1'b0;
      end
      if (enable_refused) begin
        error_enable_q <= 1'b1;
      end else if (wr_commit && (wr_addr == JF_REG_ERROR) && wr_data[JF_ERROR_ENABLE]) begin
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

  jf_regs_count_table #(
      .AMOUNT_W(JF_COUNT_W)
  ) u_drops (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_valid    (qm_drop_valid),
      .event_queue    (qm_drop_queue),
      .event_amount   (qm_drop_amount),
      .read_valid     (count_read && !count_pops),
      .read_queue     (count_queue),
      .read_data_valid(drops_read_valid),
      .read_data      (drops_read_data),
      .sweep_done     (drops_sweep_done)
  );

  jf_regs_count_table #(
      .AMOUNT_W(1)
  ) u_pops (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_valid    (aft_pop_valid),
      .event_queue    (aft_pop_queue),
      .event_amount   (1'b1),
      .read_valid     (count_read && count_pops),
      .read_queue     (count_queue),
      .read_data_valid(pops_read_valid),
      .read_data      (pops_read_data),
      .sweep_done     (pops_sweep_done)
  );

  assign count_data_valid = drops_read_valid || pops_read_valid;
  assign count_data = count_pops ? pops_read_data : drops_read_data;

  // ==========================================================================
  // AXI4-Lite channels and per-queue operation port
  // ==========================================================================

  jf_regs_axil u_axil (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .init_done          (init_done_q),
      .ports_open         (ports_open_q),
      .qsel_queue         (qsel_q[JF_QUEUE_AW-1:0]),
      .qsel_bad           (qsel_bad_q),
      .wr_global          (wr_global),
      .wr_writable        (wr_writable),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .wr_commit          (wr_commit),
      .rd_global          (rd_global),
      .rd_global_data     (rd_global_data),
      .rd_addr            (rd_addr),
      .count_read         (count_read),
      .count_pops         (count_pops),
      .count_queue        (count_queue),
      .count_data_valid   (count_data_valid),
      .count_data         (count_data),
      .regs_qop_valid     (regs_qop_valid),
      .regs_qop_write     (regs_qop_write),
      .regs_qop_field     (regs_qop_field),
      .regs_qop_queue     (regs_qop_queue),
      .regs_qop_wdata     (regs_qop_wdata),
      .qm_qop_ready       (qm_qop_ready),
      .qm_qop_commit      (qm_qop_commit),
      .qm_qop_commit_field(qm_qop_commit_field),
      .qm_qop_rdata       (qm_qop_rdata)
  );

endmodule
