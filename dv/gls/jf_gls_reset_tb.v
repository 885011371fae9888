// ============================================================================
// jf_gls_reset_tb.v : netlist reset from unknown state in Icarus
// ============================================================================

`timescale 1ns / 10ps

module jf_gls_reset_tb;
  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer PRE_RESET_CYCLES = 4;
  localparam integer RESET_CYCLES     = 4;
  localparam integer INIT_LIMIT       = 4096;
  localparam integer READ_LIMIT       = 64;
  localparam integer IDLE_CYCLES      = 64;
  localparam integer CONTROL_W        = 8;
  localparam [JF_AXIL_AW-1:0] REG_STATUS = 12'h004;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================

  reg                      clk;
  reg                      rst_n;
  reg                      s_enq_tvalid;
  wire                     s_enq_tready;
  reg  [JF_ENQ_DATA_W-1:0] s_enq_tdata;
  wire                     m_rsp_tvalid;
  reg                      m_rsp_tready;
  wire [JF_RSP_DATA_W-1:0] m_rsp_tdata;
  wire                     m_deq_tvalid;
  reg                      m_deq_tready;
  wire [JF_DEQ_DATA_W-1:0] m_deq_tdata;
  reg                      mac_credit_valid;
  reg  [  JF_CREDIT_W-1:0] mac_credit_count;
  reg  [    JF_TIME_W-1:0] time_ns;
  reg                      s_axil_awvalid;
  wire                     s_axil_awready;
  reg  [   JF_AXIL_AW-1:0] s_axil_awaddr;
  reg  [              2:0] s_axil_awprot;
  reg                      s_axil_wvalid;
  wire                     s_axil_wready;
  reg  [             31:0] s_axil_wdata;
  reg  [              3:0] s_axil_wstrb;
  wire                     s_axil_bvalid;
  reg                      s_axil_bready;
  wire [              1:0] s_axil_bresp;
  reg                      s_axil_arvalid;
  wire                     s_axil_arready;
  reg  [   JF_AXIL_AW-1:0] s_axil_araddr;
  reg  [              2:0] s_axil_arprot;
  wire                     s_axil_rvalid;
  reg                      s_axil_rready;
  wire [             31:0] s_axil_rdata;
  wire [              1:0] s_axil_rresp;

  jf_pifo_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_enq_tvalid    (s_enq_tvalid),
      .s_enq_tready    (s_enq_tready),
      .s_enq_tdata     (s_enq_tdata),
      .m_rsp_tvalid    (m_rsp_tvalid),
      .m_rsp_tready    (m_rsp_tready),
      .m_rsp_tdata     (m_rsp_tdata),
      .m_deq_tvalid    (m_deq_tvalid),
      .m_deq_tready    (m_deq_tready),
      .m_deq_tdata     (m_deq_tdata),
      .mac_credit_valid(mac_credit_valid),
      .mac_credit_count(mac_credit_count),
      .time_ns         (time_ns),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp)
  );

  // ==========================================================================
  // Clock, 360 MHz
  // ==========================================================================

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  always @(posedge clk) time_ns <= time_ns + 48'd3;

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  wire [CONTROL_W-1:0] controls = {
    s_enq_tready,
    m_rsp_tvalid,
    m_deq_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  wire readies_high = (s_enq_tready === 1'b1) && (s_axil_awready === 1'b1) &&
                      (s_axil_wready === 1'b1) && (s_axil_arready === 1'b1);

  integer errors;
  integer checked;
  integer cycle;
  integer phase_cycle;
  reg unknown_before_reset;
  reg init_seen;
  reg read_seen;

  task report_controls;
    input [8*24-1:0] phase;
    begin
      $display(
          "ERROR %0s cycle %0d: enq_tready %b rsp_tvalid %b deq_tvalid %b awready %b wready %b bvalid %b arready %b rvalid %b",
          phase, phase_cycle, s_enq_tready, m_rsp_tvalid, m_deq_tvalid, s_axil_awready,
          s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid);
    end
  endtask

  // Sampled at the falling edge, half a cycle after the state changed
  task check_known;
    input [8*24-1:0] phase;
    begin
      checked = checked + 1;
      if (^controls === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20) report_controls(phase);
      end
    end
  endtask

  task check_low;
    input [8*24-1:0] phase;
    begin
      if (controls !== {CONTROL_W{1'b0}}) begin
        errors = errors + 1;
        if (errors <= 20) report_controls(phase);
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors               = 0;
    checked              = 0;
    unknown_before_reset = 1'b0;
    init_seen            = 1'b0;
    read_seen            = 1'b0;

    // Idle inputs, every output taken when offered
    rst_n                = 1'b1;
    s_enq_tvalid         = 1'b0;
    s_enq_tdata          = {JF_ENQ_DATA_W{1'b0}};
    m_rsp_tready         = 1'b1;
    m_deq_tready         = 1'b1;
    mac_credit_valid     = 1'b0;
    mac_credit_count     = {JF_CREDIT_W{1'b0}};
    time_ns              = 48'd1000000;
    s_axil_awvalid       = 1'b0;
    s_axil_awaddr        = {JF_AXIL_AW{1'b0}};
    s_axil_awprot        = 3'd0;
    s_axil_wvalid        = 1'b0;
    s_axil_wdata         = 32'd0;
    s_axil_wstrb         = 4'd0;
    s_axil_bready        = 1'b1;
    s_axil_arvalid       = 1'b0;
    s_axil_araddr        = {JF_AXIL_AW{1'b0}};
    s_axil_arprot        = 3'd0;
    s_axil_rready        = 1'b1;

    // Clocked from unknown state, no reset yet
    for (phase_cycle = 0; phase_cycle < PRE_RESET_CYCLES; phase_cycle = phase_cycle + 1) begin
      @(negedge clk);
      if (^controls === 1'bx) unknown_before_reset = 1'b1;
    end

    if (!unknown_before_reset) begin
      errors = errors + 1;
      $display("ERROR control outputs known before reset, so the state did not start unknown");
    end

    // Reset asserted between clock edges, as the asynchronous reset allows
    rst_n = 1'b0;
    #0.1;
    phase_cycle = 0;
    check_known("in reset");
    check_low("in reset");
    for (phase_cycle = 1; phase_cycle <= RESET_CYCLES; phase_cycle = phase_cycle + 1) begin
      @(negedge clk);
      check_known("in reset");
      check_low("in reset");
    end
    rst_n = 1'b1;

    // Initialization sweep, until all four ready outputs rise together
    phase_cycle = 0;
    while (!init_seen && phase_cycle < INIT_LIMIT) begin
      @(negedge clk);
      phase_cycle = phase_cycle + 1;
      check_known("initialization");
      if (readies_high) init_seen = 1'b1;
      else if (s_enq_tready !== 1'b0 || s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 ||
               s_axil_arready !== 1'b0) begin
        errors = errors + 1;
        if (errors <= 20) report_controls("partial ready");
      end
    end
    if (!init_seen) begin
      errors = errors + 1;
      $display("ERROR ready outputs did not all rise within %0d cycles of reset", INIT_LIMIT);
    end else begin
      $display("INFO ready outputs rose %0d cycles after reset", phase_cycle);
    end

    // One register read of STATUS, whose INIT_DONE bit must read 1
    if (init_seen) begin
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = REG_STATUS;
      phase_cycle    = 0;
      while (!read_seen && phase_cycle < READ_LIMIT) begin
        @(posedge clk);
        if (s_axil_arvalid && s_axil_arready === 1'b1) s_axil_arvalid = 1'b0;
        if (s_axil_rvalid === 1'b1) begin
          read_seen = 1'b1;
          if (s_axil_rresp !== 2'b00 || s_axil_rdata[0] !== 1'b1) begin
            errors = errors + 1;
            $display("ERROR STATUS read answered %b with %h, expected OKAY with INIT_DONE set",
                     s_axil_rresp, s_axil_rdata);
          end
        end
        @(negedge clk);
        phase_cycle = phase_cycle + 1;
        check_known("register read");
      end
      s_axil_arvalid = 1'b0;
      if (!read_seen) begin
        errors = errors + 1;
        $display("ERROR no read response within %0d cycles", READ_LIMIT);
      end
    end

    // Idle after initialization
    for (phase_cycle = 1; phase_cycle <= IDLE_CYCLES; phase_cycle = phase_cycle + 1) begin
      @(negedge clk);
      check_known("idle");
    end

    $display("INFO %0d cycles checked, %0d errors", checked, errors);
    if (errors == 0 && init_seen && read_seen) $display("PASS gls_reset");
    else $display("FAIL gls_reset: %0d errors", errors);
    $finish;
  end

endmodule
