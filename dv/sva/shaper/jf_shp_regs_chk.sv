// ============================================================================
// jf_shp_regs_chk.sv : shaper AXI4-Lite, port and counter table assertions
// ============================================================================

module jf_shp_regs_chk (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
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
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    regs_init_done,
    regs_queue_count,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_data,
    qm_qop_done,
    regs_pcfg_valid,
    regs_pcfg_write,
    regs_pcfg_field,
    regs_pcfg_queue,
    regs_pcfg_data,
    pace_pcfg_done,
    reject_valid,
    qm_dis_valid,
    qm_sent_valid,
    qm_sent_queue,
    dropped_valid,
    dropped_queue,
    dropped_amount,
    sent_sweep_active,
    sent_event_c1,
    sent_event_c0,
    sent_read_c0,
    sent_read_take,
    sent_read_queue,
    sent_done,
    sent_data,
    dropped_sweep_active,
    dropped_event_c1,
    dropped_event_c0,
    dropped_read_c0,
    dropped_read_take,
    dropped_read_queue,
    dropped_done,
    dropped_data
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  localparam integer QAW = JF_SHP_QUEUE_AW;
  localparam integer DCW = JF_SHP_DCOUNT_W;

  input logic                              clk;
  input logic                              rst_n;
  input logic                              s_axil_awvalid;
  input logic                              s_axil_awready;
  input logic [JF_SHP_AXIL_AW-1:0]         s_axil_awaddr;
  input logic                              s_axil_wvalid;
  input logic                              s_axil_wready;
  input logic [31:0]                       s_axil_wdata;
  input logic [3:0]                        s_axil_wstrb;
  input logic                              s_axil_bvalid;
  input logic                              s_axil_bready;
  input logic [1:0]                        s_axil_bresp;
  input logic                              s_axil_arvalid;
  input logic                              s_axil_arready;
  input logic [JF_SHP_AXIL_AW-1:0]         s_axil_araddr;
  input logic                              s_axil_rvalid;
  input logic                              s_axil_rready;
  input logic [31:0]                       s_axil_rdata;
  input logic [1:0]                        s_axil_rresp;
  input logic                              regs_init_done;
  input logic [12:0]                       regs_queue_count;
  input logic                              regs_qop_valid;
  input logic                              regs_qop_write;
  input logic [JF_SHP_QF_W-1:0]            regs_qop_field;
  input logic [QAW-1:0]                    regs_qop_queue;
  input logic [31:0]                       regs_qop_data;
  input logic                              qm_qop_done;
  input logic                              regs_pcfg_valid;
  input logic                              regs_pcfg_write;
  input logic                              regs_pcfg_field;
  input logic [QAW-1:0]                    regs_pcfg_queue;
  input logic [JF_SHP_GAP_W-1:0]           regs_pcfg_data;
  input logic                              pace_pcfg_done;
  input logic                              reject_valid;
  input logic                              qm_dis_valid;
  input logic                              qm_sent_valid;
  input logic [QAW-1:0]                    qm_sent_queue;
  input logic                              dropped_valid;
  input logic [QAW-1:0]                    dropped_queue;
  input logic [DCW-1:0]                    dropped_amount;
  input logic                              sent_sweep_active;
  input logic                              sent_event_c1;
  input logic                              sent_event_c0;
  input logic                              sent_read_c0;
  input logic                              sent_read_take;
  input logic [QAW-1:0]                    sent_read_queue;
  input logic                              sent_done;
  input logic [31:0]                       sent_data;
  input logic                              dropped_sweep_active;
  input logic                              dropped_event_c1;
  input logic                              dropped_event_c0;
  input logic                              dropped_read_c0;
  input logic                              dropped_read_take;
  input logic [QAW-1:0]                    dropped_read_queue;
  input logic                              dropped_done;
  input logic [31:0]                       dropped_data;
  // verilog_format: on

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Requests in service
  // ==========================================================================

  wire  aw_fire = s_axil_awvalid && s_axil_awready;
  wire  w_fire = s_axil_wvalid && s_axil_wready;
  wire  b_fire = s_axil_bvalid && s_axil_bready;
  wire  ar_fire = s_axil_arvalid && s_axil_arready;
  wire  r_fire = s_axil_rvalid && s_axil_rready;

  logic aw_open;
  logic w_open;
  logic ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_fire) aw_open <= 1'b1;
      else if (b_fire) aw_open <= 1'b0;
      if (w_fire) w_open <= 1'b1;
      else if (b_fire) w_open <= 1'b0;
      if (ar_fire) ar_open <= 1'b1;
      else if (r_fire) ar_open <= 1'b0;
    end
  end

  // ==========================================================================
  // Master channels
  // ==========================================================================

  a_aw_hold :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));

  a_w_hold :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_ar_hold :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // ==========================================================================
  // Slave channels
  // ==========================================================================

  wire b_code = (s_axil_bresp == JF_SHP_RESP_OKAY) || (s_axil_bresp == JF_SHP_RESP_SLVERR);
  wire r_code = (s_axil_rresp == JF_SHP_RESP_OKAY) || (s_axil_rresp == JF_SHP_RESP_SLVERR);

  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  a_b_code :
  assert property (s_axil_bvalid |-> b_code);

  a_r_code :
  assert property (s_axil_rvalid |-> r_code);

  a_r_slverr_zero :
  assert property (s_axil_rvalid && (s_axil_rresp == JF_SHP_RESP_SLVERR) |-> s_axil_rdata == '0);

  // ==========================================================================
  // One response per request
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

  // A response leaves the channel in the cycle it is taken
  a_b_once :
  assert property (b_fire |=> !s_axil_bvalid);

  a_r_once :
  assert property (r_fire |=> !s_axil_rvalid);

  // ==========================================================================
  // Initialization
  // ==========================================================================

  wire axil_active = s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
      s_axil_rvalid;

  a_quiet_before_init :
  assert property (!regs_init_done |-> !axil_active && !regs_qop_valid && !regs_pcfg_valid);

  a_init_stays :
  assert property (regs_init_done |=> regs_init_done);

  a_queue_count_range :
  assert property (regs_queue_count <= 13'(JF_SHP_QUEUES));

  // ==========================================================================
  // Per-queue operation ports
  // ==========================================================================

  wire [QAW+JF_SHP_QF_W+32:0] qop_payload = {
    regs_qop_write, regs_qop_field, regs_qop_queue, regs_qop_data
  };
  wire [QAW+JF_SHP_GAP_W+1:0] pcfg_payload = {
    regs_pcfg_write, regs_pcfg_field, regs_pcfg_queue, regs_pcfg_data
  };

  a_qop_hold :
  assert property (regs_qop_valid && !qm_qop_done |=> regs_qop_valid && $stable(qop_payload));

  a_qop_done_expected :
  assert property (qm_qop_done |-> regs_qop_valid);

  a_qop_release :
  assert property (qm_qop_done |=> !regs_qop_valid);

  a_qop_field :
  assert property (regs_qop_valid |-> regs_qop_field != JF_SHP_QF_RECHECK);

  a_pcfg_hold :
  assert property (regs_pcfg_valid && !pace_pcfg_done |=> regs_pcfg_valid && $stable(pcfg_payload));

  a_pcfg_done_expected :
  assert property (pace_pcfg_done |-> regs_pcfg_valid);

  a_pcfg_release :
  assert property (pace_pcfg_done |=> !regs_pcfg_valid);

  a_one_port :
  assert property (!(regs_qop_valid && regs_pcfg_valid));

  // ==========================================================================
  // Counter tables
  // ==========================================================================

  // Each table has one write port, shared by the sweep and the event pipeline
  a_sent_one_write :
  assert property (!(sent_sweep_active && sent_event_c1));

  a_dropped_one_write :
  assert property (!(dropped_sweep_active && dropped_event_c1));

  a_sent_one_read :
  assert property (!(sent_event_c0 && sent_read_c0));

  a_dropped_one_read :
  assert property (!(dropped_event_c0 && dropped_read_c0));

  // Beats and disables commit in separate pipeline slots
  a_drop_sources :
  assert property (!(reject_valid && qm_dis_valid));

  // ==========================================================================
  // Counter model
  // ==========================================================================

  // Every event counted at the table input before a read is taken is in the
  // value that read returns, and no later one
  logic [31:0] sent_model       [JF_SHP_QUEUES];
  logic [31:0] dropped_model    [JF_SHP_QUEUES];
  logic [31:0] sent_expected;
  logic [31:0] dropped_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (sent_model[i]) begin
        sent_model[i]    <= '0;
        dropped_model[i] <= '0;
      end
      sent_expected    <= '0;
      dropped_expected <= '0;
    end else begin
      if (qm_sent_valid && regs_init_done) begin
        sent_model[qm_sent_queue] <= sent_model[qm_sent_queue] + 32'd1;
      end
      if (dropped_valid && regs_init_done) begin
        dropped_model[dropped_queue] <= dropped_model[dropped_queue] + 32'(dropped_amount);
      end
      if (sent_read_take) begin
        sent_expected <= sent_model[sent_read_queue];
      end
      if (dropped_read_take) begin
        dropped_expected <= dropped_model[dropped_read_queue];
      end
    end
  end

  a_sent_value :
  assert property (sent_done |-> sent_data == sent_expected);

  a_dropped_value :
  assert property (dropped_done |-> dropped_data == dropped_expected);

endmodule

bind jf_shp_regs jf_shp_regs_chk u_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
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
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .regs_init_done      (regs_init_done),
    .regs_queue_count    (regs_queue_count),
    .regs_qop_valid      (regs_qop_valid),
    .regs_qop_write      (regs_qop_write),
    .regs_qop_field      (regs_qop_field),
    .regs_qop_queue      (regs_qop_queue),
    .regs_qop_data       (regs_qop_data),
    .qm_qop_done         (qm_qop_done),
    .regs_pcfg_valid     (regs_pcfg_valid),
    .regs_pcfg_write     (regs_pcfg_write),
    .regs_pcfg_field     (regs_pcfg_field),
    .regs_pcfg_queue     (regs_pcfg_queue),
    .regs_pcfg_data      (regs_pcfg_data),
    .pace_pcfg_done      (pace_pcfg_done),
    .reject_valid        (reject_valid),
    .qm_dis_valid        (qm_dis_valid),
    .qm_sent_valid       (qm_sent_valid),
    .qm_sent_queue       (qm_sent_queue),
    .dropped_valid       (dropped_valid),
    .dropped_queue       (dropped_queue),
    .dropped_amount      (dropped_amount),
    .sent_sweep_active   (u_sent.sweep_active_q),
    .sent_event_c1       (u_sent.event_c1),
    .sent_event_c0       (u_sent.event_c0),
    .sent_read_c0        (u_sent.read_c0),
    .sent_read_take      (u_sent.read_take),
    .sent_read_queue     (u_sent.read_queue),
    .sent_done           (sent_done),
    .sent_data           (sent_data),
    .dropped_sweep_active(u_dropped.sweep_active_q),
    .dropped_event_c1    (u_dropped.event_c1),
    .dropped_event_c0    (u_dropped.event_c0),
    .dropped_read_c0     (u_dropped.read_c0),
    .dropped_read_take   (u_dropped.read_take),
    .dropped_read_queue  (u_dropped.read_queue),
    .dropped_done        (dropped_done),
    .dropped_data        (dropped_data)
);
