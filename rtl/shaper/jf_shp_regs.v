// ============================================================================
// jf_shp_regs.v : shaper registers, counters and initialization
// ============================================================================

module jf_shp_regs (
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
    regs_pause,
    regs_queue_count,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_data,
    qm_qop_done,
    qm_qop_status,
    qm_qop_rdata,
    regs_pcfg_valid,
    regs_pcfg_write,
    regs_pcfg_field,
    regs_pcfg_queue,
    regs_pcfg_data,
    pace_pcfg_done,
    pace_pcfg_rdata,
    qm_init_done,
    pace_init_done,
    sched_init_done,
    qm_rsp_event,
    qm_rsp_status,
    qm_rsp_queue,
    qm_sent_valid,
    qm_sent_queue,
    qm_stale_valid,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_count,
    qm_free_count,
    sched_stale_valid,
    pieo_ev_valid,
    pieo_ev_removed,
    pieo_count,
    flush_slot_valid,
    flush_free_valid
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  localparam integer QUEUE_COUNT_W = 13;

  input  wire                            clk;
  input  wire                            rst_n;

  // AXI4-Lite slave
  input  wire                            s_axil_awvalid;
  output wire                            s_axil_awready;
  input  wire [JF_SHP_AXIL_AW-1:0]       s_axil_awaddr;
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
  input  wire [JF_SHP_AXIL_AW-1:0]       s_axil_araddr;
  input  wire [2:0]                      s_axil_arprot;
  output wire                            s_axil_rvalid;
  input  wire                            s_axil_rready;
  output wire [31:0]                     s_axil_rdata;
  output wire [1:0]                      s_axil_rresp;

  // Global configuration
  output wire                            regs_init_done;
  output wire                            regs_pause;
  output wire [QUEUE_COUNT_W-1:0]        regs_queue_count;

  // Per-queue operations in the queue manager
  output wire                            regs_qop_valid;
  output wire                            regs_qop_write;
  output wire [JF_SHP_QF_W-1:0]          regs_qop_field;
  output wire [JF_SHP_QUEUE_AW-1:0]      regs_qop_queue;
  output wire [31:0]                     regs_qop_data;
  input  wire                            qm_qop_done;
  input  wire [JF_SHP_QOP_ST_W-1:0]      qm_qop_status;
  input  wire [31:0]                     qm_qop_rdata;

  // Gap and tau accesses in the pacing engine
  output wire                            regs_pcfg_valid;
  output wire                            regs_pcfg_write;
  output wire                            regs_pcfg_field;
  output wire [JF_SHP_QUEUE_AW-1:0]      regs_pcfg_queue;
  output wire [JF_SHP_GAP_W-1:0]         regs_pcfg_data;
  input  wire                            pace_pcfg_done;
  input  wire [31:0]                     pace_pcfg_rdata;

  // Initialization, events and status
  input  wire                            qm_init_done;
  input  wire                            pace_init_done;
  input  wire                            sched_init_done;
  input  wire                            qm_rsp_event;
  input  wire [JF_SHP_STATUS_W-1:0]      qm_rsp_status;
  input  wire [JF_SHP_QID_W-1:0]         qm_rsp_queue;
  input  wire                            qm_sent_valid;
  input  wire [JF_SHP_QUEUE_AW-1:0]      qm_sent_queue;
  input  wire                            qm_stale_valid;
  input  wire                            qm_dis_valid;
  input  wire [JF_SHP_QUEUE_AW-1:0]      qm_dis_queue;
  input  wire [JF_SHP_DCOUNT_W-1:0]      qm_dis_count;
  input  wire [JF_SHP_DCOUNT_W-1:0]      qm_free_count;
  input  wire                            sched_stale_valid;
  input  wire                            pieo_ev_valid;
  input  wire                            pieo_ev_removed;
  input  wire [JF_SHP_QCOUNT_W-1:0]      pieo_count;
  input  wire [JF_SHP_FLUSH_SLOTS-1:0]   flush_slot_valid;
  input  wire                            flush_free_valid;

  // ==========================================================================
  // Local definitions
  // ==========================================================================

  localparam integer CW     = JF_SHP_COUNTER_W;
  localparam integer QAW    = JF_SHP_QUEUE_AW;
  localparam integer QSEL_W = JF_SHP_QID_W;

  localparam [QUEUE_COUNT_W-1:0] QUEUES_MAX  = JF_SHP_QUEUES[QUEUE_COUNT_W-1:0];
  localparam [QSEL_W-1:0]        QSEL_LIMIT  = JF_SHP_QUEUES[QSEL_W-1:0];
  localparam [JF_SHP_FLUSH_SLOTS-1:0] SLOTS_ALL = {JF_SHP_FLUSH_SLOTS{1'b1}};

  // Access sequencer
  localparam integer STATE_W    = 3;
  localparam [2:0] ACC_IDLE     = 3'd0;
  localparam [2:0] ACC_DECODE   = 3'd1;
  localparam [2:0] ACC_QOP      = 3'd2;
  localparam [2:0] ACC_HELD     = 3'd3;
  localparam [2:0] ACC_PCFG     = 3'd4;
  localparam [2:0] ACC_COUNT    = 3'd5;

  // Register classes
  localparam integer CLASS_W    = 3;
  localparam [2:0] CLS_NONE     = 3'd0;  // not mapped
  localparam [2:0] CLS_GLOBAL   = 3'd1;  // global, read-only
  localparam [2:0] CLS_GLOBAL_W = 3'd2;  // global, writable
  localparam [2:0] CLS_QOP      = 3'd3;  // per queue, in the queue manager
  localparam [2:0] CLS_PCFG     = 3'd4;  // per queue, in the pacing engine
  localparam [2:0] CLS_COUNT    = 3'd5;  // per queue, counter tables
  // verilog_format: on

  function [CLASS_W-1:0] reg_class;
    input [JF_SHP_AXIL_AW-1:0] addr;
    begin
      case (addr)
        JF_SHP_REG_CONTROL, JF_SHP_REG_QUEUE_COUNT, JF_SHP_REG_QSEL: reg_class = CLS_GLOBAL_W;
        JF_SHP_REG_ID, JF_SHP_REG_STATUS, JF_SHP_REG_LIST_COUNT, JF_SHP_REG_FREE_COUNT,
            JF_SHP_REG_FLUSH_STATUS, JF_SHP_REG_CNT_ACCEPTED, JF_SHP_REG_CNT_QFULL,
            JF_SHP_REG_CNT_SFULL, JF_SHP_REG_CNT_BADQ, JF_SHP_REG_CNT_DISABLED,
            JF_SHP_REG_CNT_SENT, JF_SHP_REG_CNT_STALE, JF_SHP_REG_CNT_SCRUBBED,
            JF_SHP_REG_CNT_FLUSHED:
        reg_class = CLS_GLOBAL;
        JF_SHP_REG_QCTRL, JF_SHP_REG_QCAP, JF_SHP_REG_QDEPTH: reg_class = CLS_QOP;
        JF_SHP_REG_QGAP, JF_SHP_REG_QTAU: reg_class = CLS_PCFG;
        JF_SHP_REG_QSENT, JF_SHP_REG_QDROPPED: reg_class = CLS_COUNT;
        default: reg_class = CLS_NONE;
      endcase
    end
  endfunction

  function [JF_SHP_QF_W-1:0] qop_field;
    input [JF_SHP_AXIL_AW-1:0] addr;
    begin
      case (addr)
        JF_SHP_REG_QCAP:   qop_field = JF_SHP_QF_CAP;
        JF_SHP_REG_QDEPTH: qop_field = JF_SHP_QF_DEPTH;
        default:           qop_field = JF_SHP_QF_CTRL;
      endcase
    end
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Initialization and sampled status
  reg                           init_done_q;
  reg  [   JF_SHP_QCOUNT_W-1:0] list_count_q;
  reg  [   JF_SHP_DCOUNT_W-1:0] free_count_q;
  reg  [JF_SHP_FLUSH_SLOTS-1:0] flush_valid_q;
  wire                          sent_sweep_done;
  wire                          dropped_sweep_done;

  // AXI4-Lite channels
  reg                           awready_q;
  reg                           wready_q;
  reg                           arready_q;
  reg                           aw_held_q;
  reg                           w_held_q;
  reg                           ar_held_q;
  reg  [    JF_SHP_AXIL_AW-1:0] aw_addr_q;
  reg  [                  31:0] w_data_q;
  reg  [    JF_SHP_AXIL_AW-1:0] ar_addr_q;
  reg                           bvalid_q;
  reg  [                   1:0] bresp_q;
  reg                           rvalid_q;
  reg  [                  31:0] rdata_q;
  reg  [                   1:0] rresp_q;
  wire                          aw_fire;
  wire                          w_fire;
  wire                          ar_fire;
  wire                          b_fire;
  wire                          r_fire;
  wire                          aw_held_next;
  wire                          w_held_next;
  wire                          ar_held_next;

  // Access sequencer
  reg  [           STATE_W-1:0] state_q;
  reg                           acc_write_q;
  reg  [    JF_SHP_AXIL_AW-1:0] acc_addr_q;
  reg  [                  31:0] acc_data_q;
  reg                           turn_read_q;
  wire                          write_waiting;
  wire                          read_waiting;
  wire                          start_write;
  wire                          start_read;
  wire [           CLASS_W-1:0] acc_class;
  wire                          acc_queue_bad;
  wire                          acc_error;
  wire                          acc_respond;
  wire                          acc_finish;
  reg  [                  31:0] acc_rdata;

  // Global registers
  reg                           pause_q;
  reg  [     QUEUE_COUNT_W-1:0] queue_count_q;
  reg  [            QSEL_W-1:0] qsel_q;
  reg                           qsel_bad_q;
  reg  [                  31:0] global_rdata;
  wire                          global_write;
  wire [     QUEUE_COUNT_W-1:0] queue_count_field;
  wire [            QSEL_W-1:0] qsel_field;

  // Per-queue operations
  reg                           qop_valid_q;
  reg                           qop_write_q;
  reg  [       JF_SHP_QF_W-1:0] qop_field_q;
  reg  [               QAW-1:0] qop_queue_q;
  reg  [                  31:0] qop_data_q;
  reg                           pcfg_valid_q;
  reg                           pcfg_write_q;
  reg                           pcfg_field_q;
  reg  [               QAW-1:0] pcfg_queue_q;
  reg  [      JF_SHP_GAP_W-1:0] pcfg_data_q;
  reg                           count_read_q;
  reg                           count_dropped_q;
  reg  [               QAW-1:0] count_queue_q;
  wire                          qop_held;
  wire                          count_done;
  wire [                CW-1:0] count_data;

  // Counter events
  reg                           rsp_event_q;
  reg  [   JF_SHP_STATUS_W-1:0] rsp_status_q;
  reg                           sent_event_q;
  reg  [                   1:0] stale_events_q;
  reg                           scrub_event_q;
  reg                           walk_event_q;
  reg  [                CW-1:0] count_accepted_q;
  reg  [                CW-1:0] count_qfull_q;
  reg  [                CW-1:0] count_sfull_q;
  reg  [                CW-1:0] count_badq_q;
  reg  [                CW-1:0] count_disabled_q;
  reg  [                CW-1:0] count_sent_q;
  reg  [                CW-1:0] count_stale_q;
  reg  [                CW-1:0] count_scrubbed_q;
  reg  [                CW-1:0] count_flushed_q;
  wire                          reject_valid;
  wire                          dropped_valid;
  wire [               QAW-1:0] dropped_queue;
  wire [   JF_SHP_DCOUNT_W-1:0] dropped_amount;
  wire                          sent_done;
  wire                          dropped_done;
  wire [                CW-1:0] sent_data;
  wire [                CW-1:0] dropped_data;

  // Protection bits and byte strobes are ignored
  wire                          unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_wstrb};

  // ==========================================================================
  // Initialization and status sampling
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q   <= 1'b0;
      list_count_q  <= {JF_SHP_QCOUNT_W{1'b0}};
      free_count_q  <= JF_SHP_DESCS[JF_SHP_DCOUNT_W-1:0];
      flush_valid_q <= {JF_SHP_FLUSH_SLOTS{1'b0}};
    end else begin
      init_done_q <= qm_init_done && pace_init_done && sched_init_done && sent_sweep_done &&
          dropped_sweep_done;
      list_count_q <= pieo_count;
      free_count_q <= qm_free_count;
      flush_valid_q <= flush_slot_valid;
    end
  end

  assign regs_init_done = init_done_q;

  // ==========================================================================
  // AXI4-Lite channels
  // ==========================================================================

  // Each channel holds one request. A ready is registered and rises again
  // only when the access that used its request has been answered.
  assign aw_fire = s_axil_awvalid && awready_q;
  assign w_fire = s_axil_wvalid && wready_q;
  assign ar_fire = s_axil_arvalid && arready_q;
  assign b_fire = bvalid_q && s_axil_bready;
  assign r_fire = rvalid_q && s_axil_rready;

  assign aw_held_next = aw_fire || (aw_held_q && !b_fire);
  assign w_held_next = w_fire || (w_held_q && !b_fire);
  assign ar_held_next = ar_fire || (ar_held_q && !r_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
      aw_addr_q <= {JF_SHP_AXIL_AW{1'b0}};
      w_data_q  <= 32'd0;
      ar_addr_q <= {JF_SHP_AXIL_AW{1'b0}};
    end else begin
      awready_q <= init_done_q && !aw_held_next;
      wready_q  <= init_done_q && !w_held_next;
      arready_q <= init_done_q && !ar_held_next;
      aw_held_q <= aw_held_next;
      w_held_q  <= w_held_next;
      ar_held_q <= ar_held_next;
      if (aw_fire) begin
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_data_q <= s_axil_wdata;
      end
      if (ar_fire) begin
        ar_addr_q <= s_axil_araddr;
      end
    end
  end

  assign s_axil_awready = awready_q;
  assign s_axil_wready = wready_q;
  assign s_axil_arready = arready_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  // ==========================================================================
  // Access sequencer
  // ==========================================================================

  // One access at a time. Reads and writes take turns when both wait.
  assign write_waiting = aw_held_q && w_held_q && !bvalid_q;
  assign read_waiting = ar_held_q && !rvalid_q;
  assign start_write = (state_q == ACC_IDLE) && write_waiting && !(turn_read_q && read_waiting);
  assign start_read = (state_q == ACC_IDLE) && read_waiting && !start_write;

  assign acc_class = reg_class(acc_addr_q);
  assign acc_queue_bad = qsel_bad_q && ((acc_class == CLS_QOP) || (acc_class == CLS_PCFG) ||
      (acc_class == CLS_COUNT));
  assign acc_error = (acc_class == CLS_NONE) || acc_queue_bad;

  // Writes of read-only registers are answered OKAY and change nothing
  assign acc_respond = (state_q == ACC_DECODE) && (acc_error || (acc_class == CLS_GLOBAL) ||
      (acc_class == CLS_GLOBAL_W) || (acc_write_q && (acc_class == CLS_COUNT)) ||
      (acc_write_q && (acc_addr_q == JF_SHP_REG_QDEPTH)));

  assign qop_held = qm_qop_done && (qm_qop_status == JF_SHP_QOP_HELD);
  assign acc_finish = acc_respond || ((state_q == ACC_QOP) && qm_qop_done && !qop_held) ||
      ((state_q == ACC_PCFG) && pace_pcfg_done) || ((state_q == ACC_COUNT) && count_done);
  assign count_done = count_dropped_q ? dropped_done : sent_done;
  assign count_data = count_dropped_q ? dropped_data : sent_data;

  // Read data of the access finishing in this cycle
  always @(*) begin
    case (state_q)
      ACC_QOP:   acc_rdata = qm_qop_rdata;
      ACC_PCFG:  acc_rdata = pace_pcfg_rdata;
      ACC_COUNT: acc_rdata = count_data;
      default:   acc_rdata = acc_error ? 32'd0 : global_rdata;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ACC_IDLE;
      acc_write_q <= 1'b0;
      acc_addr_q  <= {JF_SHP_AXIL_AW{1'b0}};
      acc_data_q  <= 32'd0;
      turn_read_q <= 1'b0;
      bvalid_q    <= 1'b0;
      bresp_q     <= JF_SHP_RESP_OKAY;
      rvalid_q    <= 1'b0;
      rdata_q     <= 32'd0;
      rresp_q     <= JF_SHP_RESP_OKAY;
    end else begin
      if (b_fire) begin
        bvalid_q <= 1'b0;
      end
      if (r_fire) begin
        rvalid_q <= 1'b0;
      end

      case (state_q)
        ACC_IDLE: begin
          if (start_write) begin
            state_q     <= ACC_DECODE;
            acc_write_q <= 1'b1;
            acc_addr_q  <= aw_addr_q;
            acc_data_q  <= w_data_q;
            turn_read_q <= 1'b1;
          end else if (start_read) begin
            state_q     <= ACC_DECODE;
            acc_write_q <= 1'b0;
            acc_addr_q  <= ar_addr_q;
            turn_read_q <= 1'b0;
          end
        end
        ACC_DECODE: begin
          if (acc_respond) begin
            state_q <= ACC_IDLE;
          end else if (acc_class == CLS_QOP) begin
            state_q <= ACC_QOP;
          end else if (acc_class == CLS_PCFG) begin
            state_q <= ACC_PCFG;
          end else begin
            state_q <= ACC_COUNT;
          end
        end
        ACC_QOP: begin
          if (qop_held) begin
            state_q <= ACC_HELD;
          end else if (qm_qop_done) begin
            state_q <= ACC_IDLE;
          end
        end
        // A disable that found the flush table full is sent again once a
        // slot is free, so the retries take no enqueue slots while it waits
        ACC_HELD: begin
          if (flush_valid_q != SLOTS_ALL) begin
            state_q <= ACC_QOP;
          end
        end
        ACC_PCFG: begin
          if (pace_pcfg_done) begin
            state_q <= ACC_IDLE;
          end
        end
        ACC_COUNT: begin
          if (count_done) begin
            state_q <= ACC_IDLE;
          end
        end
        default: begin
          state_q <= ACC_IDLE;
        end
      endcase

      // Response
      if (acc_finish) begin
        if (acc_write_q) begin
          bvalid_q <= 1'b1;
          bresp_q  <= acc_error ? JF_SHP_RESP_SLVERR : JF_SHP_RESP_OKAY;
        end else begin
          rvalid_q <= 1'b1;
          rdata_q  <= acc_rdata;
          rresp_q  <= acc_error ? JF_SHP_RESP_SLVERR : JF_SHP_RESP_OKAY;
        end
      end
    end
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  assign global_write = (state_q == ACC_DECODE) && acc_write_q && (acc_class == CLS_GLOBAL_W);
  assign queue_count_field = acc_data_q[QUEUE_COUNT_W-1:0];
  assign qsel_field = acc_data_q[QSEL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q       <= 1'b0;
      queue_count_q <= QUEUES_MAX;
      qsel_q        <= {QSEL_W{1'b0}};
      qsel_bad_q    <= 1'b0;
    end else if (global_write) begin
      case (acc_addr_q)
        JF_SHP_REG_CONTROL: begin
          pause_q <= acc_data_q[JF_SHP_CONTROL_PAUSE];
        end
        JF_SHP_REG_QUEUE_COUNT: begin
          queue_count_q <= (queue_count_field > QUEUES_MAX) ? QUEUES_MAX : queue_count_field;
        end
        JF_SHP_REG_QSEL: begin
          qsel_q     <= qsel_field;
          qsel_bad_q <= (qsel_field >= QSEL_LIMIT);
        end
        default: ;
      endcase
    end
  end

  assign regs_pause       = pause_q;
  assign regs_queue_count = queue_count_q;

  // Global read data
  always @(*) begin
    global_rdata = 32'd0;
    case (acc_addr_q)
      JF_SHP_REG_ID:           global_rdata = JF_SHP_ID_VALUE;
      JF_SHP_REG_STATUS: begin
        global_rdata[JF_SHP_STATUS_INIT_DONE]  = init_done_q;
        global_rdata[JF_SHP_STATUS_FLUSHING]   = |flush_valid_q;
        global_rdata[JF_SHP_STATUS_FLUSH_FULL] = &flush_valid_q;
      end
      JF_SHP_REG_CONTROL:      global_rdata[JF_SHP_CONTROL_PAUSE] = pause_q;
      JF_SHP_REG_QUEUE_COUNT:  global_rdata[QUEUE_COUNT_W-1:0] = queue_count_q;
      JF_SHP_REG_LIST_COUNT:   global_rdata[JF_SHP_QCOUNT_W-1:0] = list_count_q;
      JF_SHP_REG_FREE_COUNT:   global_rdata[JF_SHP_DCOUNT_W-1:0] = free_count_q;
      JF_SHP_REG_FLUSH_STATUS: global_rdata[JF_SHP_FLUSH_SLOTS-1:0] = flush_valid_q;
      JF_SHP_REG_CNT_ACCEPTED: global_rdata = count_accepted_q;
      JF_SHP_REG_CNT_QFULL:    global_rdata = count_qfull_q;
      JF_SHP_REG_CNT_SFULL:    global_rdata = count_sfull_q;
      JF_SHP_REG_CNT_BADQ:     global_rdata = count_badq_q;
      JF_SHP_REG_CNT_DISABLED: global_rdata = count_disabled_q;
      JF_SHP_REG_CNT_SENT:     global_rdata = count_sent_q;
      JF_SHP_REG_CNT_STALE:    global_rdata = count_stale_q;
      JF_SHP_REG_CNT_SCRUBBED: global_rdata = count_scrubbed_q;
      JF_SHP_REG_CNT_FLUSHED:  global_rdata = count_flushed_q;
      JF_SHP_REG_QSEL:         global_rdata[QSEL_W-1:0] = qsel_q;
      default:                 global_rdata = 32'd0;
    endcase
  end

  // ==========================================================================
  // Per-queue operations
  // ==========================================================================

  // The valid of each port falls in the cycle after its done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_valid_q     <= 1'b0;
      qop_write_q     <= 1'b0;
      qop_field_q     <= JF_SHP_QF_CTRL;
      qop_queue_q     <= {QAW{1'b0}};
      qop_data_q      <= 32'd0;
      pcfg_valid_q    <= 1'b0;
      pcfg_write_q    <= 1'b0;
      pcfg_field_q    <= JF_SHP_PF_GAP;
      pcfg_queue_q    <= {QAW{1'b0}};
      pcfg_data_q     <= {JF_SHP_GAP_W{1'b0}};
      count_read_q    <= 1'b0;
      count_dropped_q <= 1'b0;
      count_queue_q   <= {QAW{1'b0}};
    end else begin
      if (state_q == ACC_DECODE && !acc_respond) begin
        qop_valid_q     <= (acc_class == CLS_QOP);
        qop_write_q     <= acc_write_q;
        qop_field_q     <= qop_field(acc_addr_q);
        qop_queue_q     <= qsel_q[QAW-1:0];
        qop_data_q      <= acc_data_q;
        pcfg_valid_q    <= (acc_class == CLS_PCFG);
        pcfg_write_q    <= acc_write_q;
        pcfg_field_q    <= (acc_addr_q == JF_SHP_REG_QTAU) ? JF_SHP_PF_TAU : JF_SHP_PF_GAP;
        pcfg_queue_q    <= qsel_q[QAW-1:0];
        pcfg_data_q     <= acc_data_q[JF_SHP_GAP_W-1:0];
        count_read_q    <= (acc_class == CLS_COUNT);
        count_dropped_q <= (acc_addr_q == JF_SHP_REG_QDROPPED);
        count_queue_q   <= qsel_q[QAW-1:0];
      end else begin
        if (qm_qop_done) begin
          qop_valid_q <= 1'b0;
        end
        if (state_q == ACC_HELD && flush_valid_q != SLOTS_ALL) begin
          qop_valid_q <= 1'b1;
        end
        if (pace_pcfg_done) begin
          pcfg_valid_q <= 1'b0;
        end
        if (count_done) begin
          count_read_q <= 1'b0;
        end
      end
    end
  end

  assign regs_qop_valid  = qop_valid_q;
  assign regs_qop_write  = qop_write_q;
  assign regs_qop_field  = qop_field_q;
  assign regs_qop_queue  = qop_queue_q;
  assign regs_qop_data   = qop_data_q;
  assign regs_pcfg_valid = pcfg_valid_q;
  assign regs_pcfg_write = pcfg_write_q;
  assign regs_pcfg_field = pcfg_field_q;
  assign regs_pcfg_queue = pcfg_queue_q;
  assign regs_pcfg_data  = pcfg_data_q;

  // ==========================================================================
  // Global counters
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_event_q    <= 1'b0;
      rsp_status_q   <= JF_SHP_ST_ACCEPT;
      sent_event_q   <= 1'b0;
      stale_events_q <= 2'd0;
      scrub_event_q  <= 1'b0;
      walk_event_q   <= 1'b0;
    end else begin
      rsp_event_q    <= qm_rsp_event;
      rsp_status_q   <= qm_rsp_status;
      sent_event_q   <= qm_sent_valid;
      stale_events_q <= {1'b0, qm_stale_valid} + {1'b0, sched_stale_valid};
      scrub_event_q  <= pieo_ev_valid && pieo_ev_removed;
      walk_event_q   <= flush_free_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_accepted_q <= {CW{1'b0}};
      count_qfull_q    <= {CW{1'b0}};
      count_sfull_q    <= {CW{1'b0}};
      count_badq_q     <= {CW{1'b0}};
      count_disabled_q <= {CW{1'b0}};
      count_sent_q     <= {CW{1'b0}};
      count_stale_q    <= {CW{1'b0}};
      count_scrubbed_q <= {CW{1'b0}};
      count_flushed_q  <= {CW{1'b0}};
    end else begin
      if (rsp_event_q) begin
        case (rsp_status_q)
          JF_SHP_ST_ACCEPT:     count_accepted_q <= count_accepted_q + 1'b1;
          JF_SHP_ST_QUEUE_FULL: count_qfull_q <= count_qfull_q + 1'b1;
          JF_SHP_ST_STORE_FULL: count_sfull_q <= count_sfull_q + 1'b1;
          JF_SHP_ST_BAD_QUEUE:  count_badq_q <= count_badq_q + 1'b1;
          JF_SHP_ST_DISABLED:   count_disabled_q <= count_disabled_q + 1'b1;
          default:              ;
        endcase
      end
      if (sent_event_q) begin
        count_sent_q <= count_sent_q + 1'b1;
      end
      count_stale_q <= count_stale_q + {{(CW - 2) {1'b0}}, stale_events_q};
      if (scrub_event_q) begin
        count_scrubbed_q <= count_scrubbed_q + 1'b1;
      end
      if (walk_event_q) begin
        count_flushed_q <= count_flushed_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-queue counters
  // ==========================================================================

  // A rejected beat counts against its queue only when the queue field
  // names a queue of the block. Beats and disables commit in separate slots
  // of one pipeline, so the two sources never meet in a cycle.
  assign reject_valid = qm_rsp_event && (qm_rsp_status != JF_SHP_ST_ACCEPT) &&
      (qm_rsp_queue[QSEL_W-1:QAW] == {(QSEL_W - QAW) {1'b0}});
  assign dropped_valid = reject_valid || qm_dis_valid;
  assign dropped_queue = qm_dis_valid ? qm_dis_queue : qm_rsp_queue[QAW-1:0];
  assign dropped_amount = qm_dis_valid ? qm_dis_count : {{(JF_SHP_DCOUNT_W - 1) {1'b0}}, 1'b1};

  jf_shp_regs_count #(
      .AMOUNT_W(1)
  ) u_sent (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (qm_sent_valid),
      .event_queue (qm_sent_queue),
      .event_amount(1'b1),
      .read_request(count_read_q && !count_dropped_q),
      .read_queue  (count_queue_q),
      .read_done   (sent_done),
      .read_data   (sent_data),
      .sweep_done  (sent_sweep_done)
  );

  jf_shp_regs_count #(
      .AMOUNT_W(JF_SHP_DCOUNT_W)
  ) u_dropped (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_valid (dropped_valid),
      .event_queue (dropped_queue),
      .event_amount(dropped_amount),
      .read_request(count_read_q && count_dropped_q),
      .read_queue  (count_queue_q),
      .read_done   (dropped_done),
      .read_data   (dropped_data),
      .sweep_done  (dropped_sweep_done)
  );

endmodule
