// ============================================================================
// jf_regs_chk.sv : AXI4-Lite and register port assertions
// ============================================================================

module jf_regs_chk #(
    parameter int QUEUE_AW = 14
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [        11:0] s_axil_awaddr,
    input logic [         2:0] s_axil_awprot,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [        31:0] s_axil_wdata,
    input logic [         3:0] s_axil_wstrb,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [        11:0] s_axil_araddr,
    input logic [         2:0] s_axil_arprot,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        31:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                regs_init_done,
    input logic [         2:0] regs_policy,
    input logic                regs_sp_mode,
    input logic                regs_credit_load,
    input logic                regs_qop_valid,
    input logic                regs_qop_write,
    input logic [         2:0] regs_qop_field,
    input logic [QUEUE_AW-1:0] regs_qop_queue,
    input logic [        31:0] regs_qop_wdata,
    input logic                qm_qop_ready,
    input logic                qm_qop_commit,
    input logic [         2:0] qm_qop_commit_field,
    input logic                qm_drop_valid,
    input logic [        15:0] qm_drop_amount,
    input logic                qm_status_valid,
    input logic [         2:0] qm_status_code
);

  // verilog_format: off
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [2:0] POL_SP      = 3'd1;
  localparam logic [2:0] POL_SRPT    = 3'd4;
  localparam logic [2:0] QF_DEPTH    = 3'd4;
  localparam logic [2:0] QF_RECHECK  = 3'd7;
  localparam logic [2:0] ST_ACCEPT   = 3'd0;
  localparam logic [2:0] COUNT_READ_CYCLES = 3'd7;
  localparam logic [11:0] REG_QDROPS       = 12'h098;
  localparam logic [11:0] REG_QPOPS        = 12'h09C;
  // verilog_format: on

  // ==========================================================================
  // Transactions in service
  // ==========================================================================

  logic aw_open;
  logic w_open;
  logic ar_open;
  logic qop_open;

  wire  aw_fire = s_axil_awvalid && s_axil_awready;
  wire  w_fire = s_axil_wvalid && s_axil_wready;
  wire  b_fire = s_axil_bvalid && s_axil_bready;
  wire  ar_fire = s_axil_arvalid && s_axil_arready;
  wire  r_fire = s_axil_rvalid && s_axil_rready;
  wire  qop_fire = regs_qop_valid && qm_qop_ready;
  wire  qop_commit = qm_qop_commit && (qm_qop_commit_field != QF_RECHECK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open  <= 1'b0;
      w_open   <= 1'b0;
      ar_open  <= 1'b0;
      qop_open <= 1'b0;
    end else begin
      if (aw_fire) aw_open <= 1'b1;
      else if (b_fire) aw_open <= 1'b0;
      if (w_fire) w_open <= 1'b1;
      else if (b_fire) w_open <= 1'b0;
      if (ar_fire) ar_open <= 1'b1;
      else if (r_fire) ar_open <= 1'b0;
      if (qop_fire) qop_open <= 1'b1;
      else if (qop_commit) qop_open <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Master channels
  // ==========================================================================

  wire aw_wait = s_axil_awvalid && !s_axil_awready;
  wire w_wait = s_axil_wvalid && !s_axil_wready;
  wire ar_wait = s_axil_arvalid && !s_axil_arready;

  a_aw_hold :
  assert property (aw_wait |=> s_axil_awvalid && $stable({s_axil_awaddr, s_axil_awprot}));

  a_w_hold :
  assert property (w_wait |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}));

  a_ar_hold :
  assert property (ar_wait |=> s_axil_arvalid && $stable({s_axil_araddr, s_axil_arprot}));

  // ==========================================================================
  // Slave channels
  // ==========================================================================

  wire b_wait = s_axil_bvalid && !s_axil_bready;
  wire r_wait = s_axil_rvalid && !s_axil_rready;
  wire b_code = (s_axil_bresp == RESP_OKAY) || (s_axil_bresp == RESP_SLVERR);
  wire r_code = (s_axil_rresp == RESP_OKAY) || (s_axil_rresp == RESP_SLVERR);

  a_b_hold :
  assert property (b_wait |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold :
  assert property (r_wait |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}));

  a_b_code :
  assert property (s_axil_bvalid |-> b_code);

  a_r_code :
  assert property (s_axil_rvalid |-> r_code);

  a_r_slverr_zero :
  assert property (s_axil_rvalid && (s_axil_rresp == RESP_SLVERR) |-> s_axil_rdata == 32'd0);

  // ==========================================================================
  // One transaction per direction
  // ==========================================================================

  a_aw_single :
  assert property (s_axil_awready |-> !aw_open);

  a_w_single :
  assert property (s_axil_wready |-> !w_open);

  a_ar_single :
  assert property (s_axil_arready |-> !ar_open);

  a_b_after_request :
  assert property (s_axil_bvalid |-> aw_open && w_open);

  a_r_after_request :
  assert property (s_axil_rvalid |-> ar_open);

  // ==========================================================================
  // Initialization
  // ==========================================================================

  wire axil_active = s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
      s_axil_rvalid;

  a_quiet_before_init :
  assert property (!regs_init_done |-> !axil_active && !regs_qop_valid && !regs_credit_load);

  a_init_stays :
  assert property (regs_init_done |=> regs_init_done);

  // ==========================================================================
  // Register outputs
  // ==========================================================================

  a_policy_legal :
  assert property (regs_policy <= POL_SRPT);

  a_sp_mode :
  assert property (regs_sp_mode == (regs_policy == POL_SP));

  a_credit_load_pulse :
  assert property (regs_credit_load |=> !regs_credit_load);

  // ==========================================================================
  // Per-queue operation port
  // ==========================================================================

  wire qop_wait = regs_qop_valid && !qm_qop_ready;
  wire [QUEUE_AW+35:0] qop_payload = {
    regs_qop_write, regs_qop_field, regs_qop_queue, regs_qop_wdata
  };

  a_qop_hold :
  assert property (qop_wait |=> regs_qop_valid && $stable(qop_payload));

  a_qop_field :
  assert property (regs_qop_valid |-> regs_qop_field <= QF_DEPTH);

  a_qop_single :
  assert property (regs_qop_valid |-> !qop_open);

  // The queue manager commits a register operation only after taking one
  a_qop_commit_expected :
  assert property (qop_commit |-> qop_open);

  // CNT_FLUSHED tells a flush total from a rejected beat by the status in
  // the same cycle, so a rejected beat must drop exactly one descriptor
  wire beat_rejected = qm_status_valid && (qm_status_code != ST_ACCEPT);

  a_reject_drops_one :
  assert property (qm_drop_valid && beat_rejected |-> qm_drop_amount == 16'd1);

  // ==========================================================================
  // Per-queue counter reads
  // ==========================================================================

  logic       count_open;
  logic [2:0] count_age;

  wire        count_addr = (s_axil_araddr == REG_QDROPS) || (s_axil_araddr == REG_QPOPS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_open <= 1'b0;
      count_age  <= 3'd0;
    end else if (ar_fire) begin
      count_open <= count_addr;
      count_age  <= 3'd1;
    end else if (r_fire) begin
      count_open <= 1'b0;
    end else if (count_open && !s_axil_rvalid && (count_age != COUNT_READ_CYCLES)) begin
      count_age <= count_age + 3'd1;
    end
  end

  // Counter reads take no enqueue slot, so the copy pipeline alone sets
  // their response time, whatever the traffic
  a_count_read_bound :
  assert property (count_open && (count_age == COUNT_READ_CYCLES) |-> s_axil_rvalid);

endmodule

bind jf_regs jf_regs_chk #(
    .QUEUE_AW(JF_QUEUE_AW)
) u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awprot      (s_axil_awprot),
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
    .s_axil_arprot      (s_axil_arprot),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .regs_init_done     (regs_init_done),
    .regs_policy        (regs_policy),
    .regs_sp_mode       (regs_sp_mode),
    .regs_credit_load   (regs_credit_load),
    .regs_qop_valid     (regs_qop_valid),
    .regs_qop_write     (regs_qop_write),
    .regs_qop_field     (regs_qop_field),
    .regs_qop_queue     (regs_qop_queue),
    .regs_qop_wdata     (regs_qop_wdata),
    .qm_qop_ready       (qm_qop_ready),
    .qm_qop_commit      (qm_qop_commit),
    .qm_qop_commit_field(qm_qop_commit_field),
    .qm_drop_valid      (qm_drop_valid),
    .qm_drop_amount     (qm_drop_amount),
    .qm_status_valid    (qm_status_valid),
    .qm_status_code     (qm_status_code)
);
