// ============================================================================
// jf_regs_axil.v : AXI4-Lite channels and per-queue operation port
// ============================================================================

module jf_regs_axil (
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
    init_done,
    ports_open,
    qsel_queue,
    qsel_bad,
    wr_global,
    wr_writable,
    wr_addr,
    wr_data,
    wr_commit,
    rd_global,
    rd_global_data,
    rd_addr,
    count_read,
    count_pops,
    count_queue,
    count_data_valid,
    count_data,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_wdata,
    qm_qop_ready,
    qm_qop_commit,
    qm_qop_commit_field,
    qm_qop_rdata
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
  output wire                            s_axil_rvalid;
  input  wire                            s_axil_rready;
  output wire [31:0]                     s_axil_rdata;
  output wire [1:0]                      s_axil_rresp;

  // Register file
  input  wire                            init_done;
  input  wire                            ports_open;
  input  wire [JF_QUEUE_AW-1:0]          qsel_queue;
  input  wire                            qsel_bad;
  input  wire                            wr_global;
  input  wire                            wr_writable;
  output wire [JF_AXIL_AW-1:0]           wr_addr;
  output wire [31:0]                     wr_data;
  output wire                            wr_commit;
  input  wire                            rd_global;
  input  wire [31:0]                     rd_global_data;
  output wire [JF_AXIL_AW-1:0]           rd_addr;

  // Per-queue counters
  output wire                            count_read;
  output wire                            count_pops;
  output wire [JF_QUEUE_AW-1:0]          count_queue;
  input  wire                            count_data_valid;
  input  wire [31:0]                     count_data;

  // Per-queue operations
  output wire                            regs_qop_valid;
  output wire                            regs_qop_write;
  output wire [JF_QOP_FIELD_W-1:0]       regs_qop_field;
  output wire [JF_QUEUE_AW-1:0]          regs_qop_queue;
  output wire [31:0]                     regs_qop_wdata;
  input  wire                            qm_qop_ready;
  input  wire                            qm_qop_commit;
  input  wire [JF_QOP_FIELD_W-1:0]       qm_qop_commit_field;
  input  wire [31:0]                     qm_qop_rdata;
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
  wire                      aw_fire;
  wire                      w_fire;
  wire                      b_fire;
  wire                      wr_start;
  wire                      wr_queue;
  wire                      wr_error;
  wire                      wr_qop;

  // Read channel
  reg                       arready_q;
  reg                       rvalid_q;
  reg  [              31:0] rdata_q;
  reg  [               1:0] rresp_q;
  reg  [    JF_AXIL_AW-1:0] ar_addr_q;
  reg  [   JF_QUEUE_AW-1:0] rd_queue_q;
  reg                       rd_pops_q;
  reg  [               2:0] rd_state_q;
  wire                      ar_fire;
  wire                      r_fire;
  wire                      rd_queue;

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

  // ==========================================================================
  // Write channel
  // ==========================================================================

  assign aw_fire = s_axil_awvalid && awready_q;
  assign w_fire = s_axil_wvalid && wready_q;
  assign b_fire = bvalid_q && s_axil_bready;
  assign wr_start = (wr_state_q == WR_IDLE) && aw_held_q && w_held_q;

  assign wr_queue  = is_queue_reg(aw_addr_q);
  assign wr_error  = (w_strb_q != 4'b1111) || !(wr_global || wr_queue) || (wr_queue && qsel_bad);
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
    end else if (!ports_open) begin
      awready_q <= init_done;
      wready_q  <= init_done;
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

  assign wr_addr = aw_addr_q;
  assign wr_data = w_data_q;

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
      qop_queue_q     <= qsel_queue;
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
  // Read channel
  // ==========================================================================

  assign ar_fire = s_axil_arvalid && arready_q;
  assign r_fire = rvalid_q && s_axil_rready;
  assign rd_queue = is_queue_reg(ar_addr_q);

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
    end else if (!ports_open) begin
      arready_q <= init_done;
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
          rd_queue_q <= qsel_queue;
          rd_pops_q  <= (ar_addr_q == JF_REG_QPOPS);
          if (rd_global) begin
            rvalid_q   <= 1'b1;
            rdata_q    <= rd_global_data;
            rresp_q    <= RESP_OKAY;
            rd_state_q <= RD_RESP;
          end else if (!rd_queue || qsel_bad) begin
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
        // An event reaches the read copy five cycles after it is seen, and the
        // table registers the read address first, so count_read three cycles
        // after the request reads the banks late enough to include every
        // event that came before it
        RD_COUNT_WAIT: begin
          rd_state_q <= RD_COUNT_READ;
        end
        RD_COUNT_READ: begin
          rd_state_q <= RD_COUNT_DATA;
        end
        RD_COUNT_DATA: begin
          if (count_data_valid) begin
            rvalid_q   <= 1'b1;
            rdata_q    <= count_data;
            rresp_q    <= RESP_OKAY;
            rd_state_q <= RD_RESP;
          end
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

  assign rd_addr        = ar_addr_q;
  assign count_read     = (rd_state_q == RD_COUNT_READ);
  assign count_pops     = rd_pops_q;
  assign count_queue    = rd_queue_q;

endmodule
