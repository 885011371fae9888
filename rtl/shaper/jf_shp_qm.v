// ============================================================================
// jf_shp_qm.v : shaper queue manager and enqueue pipeline
// ============================================================================

module jf_shp_qm (
    clk,
    rst_n,
    s_enq_tvalid,
    s_enq_tready,
    s_enq_tdata,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    regs_init_done,
    regs_queue_count,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_data,
    sched_ha_room,
    pieo_pop_warn,
    pieo_ext_valid,
    pieo_ext_found,
    pieo_ext_entry,
    pieo_ext_time,
    flush_slot_valid,
    flush_slot_queue,
    flush_free_slots,
    flush_end_valid,
    flush_end_queue,
    flush_walk_valid,
    flush_walk_back,
    flush_walk_index,
    flush_free_valid,
    flush_free_index,
    qm_pace_valid,
    qm_pace_kind,
    qm_pace_queue,
    qm_pace_gen,
    qm_pace_rank,
    qm_pace_index,
    qm_pace_length,
    qm_pace_time,
    qm_pace_reinsert,
    qm_deq_valid,
    qm_deq_data,
    qm_deq_time,
    qm_pop_done,
    qm_pop_stale,
    qm_pop_reinsert,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_gen,
    qm_dis_head,
    qm_dis_tail,
    qm_dis_count,
    qm_end_ready,
    qm_walk_grant,
    qm_walk_next,
    qm_walk_prev,
    qm_qop_done,
    qm_qop_status,
    qm_qop_rdata,
    qm_rsp_event,
    qm_rsp_status,
    qm_rsp_queue,
    qm_sent_valid,
    qm_sent_queue,
    qm_stale_valid,
    qm_free_count,
    qm_init_done
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW       = JF_SHP_QUEUE_AW;
  localparam integer IW       = JF_SHP_INDEX_W;
  localparam integer CW       = JF_SHP_DCOUNT_W;
  localparam integer QCOUNT_W = 13;
  localparam integer SLOTS    = JF_SHP_FLUSH_SLOTS;
  localparam integer FREE_W   = JF_SHP_FLUSH_SLOT_W + 1;
  localparam integer RSP_CW   = JF_SHP_RSP_FIFO_AW + 1;

  localparam [RSP_CW-1:0] RSP_SLOTS = JF_SHP_RSP_FIFO_DEPTH[RSP_CW-1:0];
  localparam [RSP_CW-1:0] RSP_ONE   = {{(RSP_CW - 1) {1'b0}}, 1'b1};
  // verilog_format: on

  // verilog_format: off
  input  wire                            clk;
  input  wire                            rst_n;

  // Enqueue and response streams
  input  wire                            s_enq_tvalid;
  output wire                            s_enq_tready;
  input  wire [JF_SHP_ENQ_DATA_W-1:0]    s_enq_tdata;
  output wire                            m_rsp_tvalid;
  input  wire                            m_rsp_tready;
  output wire [JF_SHP_RSP_DATA_W-1:0]    m_rsp_tdata;

  // Register unit
  input  wire                            regs_init_done;
  input  wire [QCOUNT_W-1:0]             regs_queue_count;
  input  wire                            regs_qop_valid;
  input  wire                            regs_qop_write;
  input  wire [JF_SHP_QF_W-1:0]          regs_qop_field;
  input  wire [AW-1:0]                   regs_qop_queue;
  input  wire [31:0]                     regs_qop_data;

  // Scheduler and list
  input  wire                            sched_ha_room;
  input  wire                            pieo_pop_warn;
  input  wire                            pieo_ext_valid;
  input  wire                            pieo_ext_found;
  input  wire [JF_SHP_ENT_W-1:0]         pieo_ext_entry;
  input  wire [JF_SHP_ETIME_W-1:0]       pieo_ext_time;

  // Flush unit
  input  wire [SLOTS-1:0]                flush_slot_valid;
  input  wire [SLOTS*AW-1:0]             flush_slot_queue;
  input  wire [FREE_W-1:0]               flush_free_slots;
  input  wire                            flush_end_valid;
  input  wire [AW-1:0]                   flush_end_queue;
  input  wire                            flush_walk_valid;
  input  wire                            flush_walk_back;
  input  wire [IW-1:0]                   flush_walk_index;
  input  wire                            flush_free_valid;
  input  wire [IW-1:0]                   flush_free_index;

  // Pacing engine
  output wire                            qm_pace_valid;
  output wire                            qm_pace_kind;
  output wire [AW-1:0]                   qm_pace_queue;
  output wire [JF_SHP_GEN_W-1:0]         qm_pace_gen;
  output wire [JF_SHP_RANK_W-1:0]        qm_pace_rank;
  output wire [IW-1:0]                   qm_pace_index;
  output wire [JF_SHP_LEN_W-1:0]         qm_pace_length;
  output wire [JF_SHP_ETIME_W-1:0]       qm_pace_time;
  output wire                            qm_pace_reinsert;

  // Dequeue handoff and scheduler
  output wire                            qm_deq_valid;
  output wire [JF_SHP_DEQ_DATA_W-1:0]    qm_deq_data;
  output wire [JF_SHP_ETIME_W-1:0]       qm_deq_time;
  output wire                            qm_pop_done;
  output wire                            qm_pop_stale;
  output wire                            qm_pop_reinsert;

  // Flush unit
  output wire                            qm_dis_valid;
  output wire [AW-1:0]                   qm_dis_queue;
  output wire [JF_SHP_GEN_W-1:0]         qm_dis_gen;
  output wire [IW-1:0]                   qm_dis_head;
  output wire [IW-1:0]                   qm_dis_tail;
  output wire [CW-1:0]                   qm_dis_count;
  output wire                            qm_end_ready;
  output wire                            qm_walk_grant;
  output wire [IW-1:0]                   qm_walk_next;
  output wire [IW-1:0]                   qm_walk_prev;

  // Register unit
  output wire                            qm_qop_done;
  output wire [JF_SHP_QOP_ST_W-1:0]      qm_qop_status;
  output wire [31:0]                     qm_qop_rdata;
  output wire                            qm_rsp_event;
  output wire [JF_SHP_STATUS_W-1:0]      qm_rsp_status;
  output wire [JF_SHP_QID_W-1:0]         qm_rsp_queue;
  output wire                            qm_sent_valid;
  output wire [AW-1:0]                   qm_sent_queue;
  output wire                            qm_stale_valid;
  output wire [CW-1:0]                   qm_free_count;
  output wire                            qm_init_done;
  // verilog_format: on

  // ==========================================================================
  // Slot grants
  // ==========================================================================

  wire init_done;
  wire init_ok = regs_init_done && init_done;

  reg enq_ready_q;
  reg end_slot_q;
  reg qop_slot_q;
  reg qop_busy;
  reg [RSP_CW-1:0] rsp_owed;

  wire beat_take = s_enq_tvalid && enq_ready_q;
  wire rsp_take = m_rsp_tvalid && m_rsp_tready;

  // Responses owed: beats in E0 to E2 and words in the response FIFO
  wire [RSP_CW-1:0] rsp_owed_next = rsp_owed + (beat_take ? RSP_ONE : {RSP_CW{1'b0}}) -
      (rsp_take ? RSP_ONE : {RSP_CW{1'b0}});

  // The slot of the next cycle goes to a pop warned by the list, else to a
  // flush recheck, else to a register operation. A recheck or operation that
  // holds its slot now is not granted again.
  wire grant_end = init_ok && !pieo_pop_warn && flush_end_valid && !end_slot_q;
  wire grant_qop = init_ok && !pieo_pop_warn && !grant_end && regs_qop_valid && !qop_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ready_q <= 1'b0;
      end_slot_q  <= 1'b0;
      qop_slot_q  <= 1'b0;
      qop_busy    <= 1'b0;
      rsp_owed    <= {RSP_CW{1'b0}};
    end else begin
      enq_ready_q <= init_ok && !pieo_pop_warn && !grant_end && !grant_qop && sched_ha_room &&
          (rsp_owed_next < RSP_SLOTS);
      end_slot_q <= grant_end;
      qop_slot_q <= grant_qop;
      if (grant_qop) begin
        qop_busy <= 1'b1;
      end else if (qm_qop_done) begin
        qop_busy <= 1'b0;
      end
      rsp_owed <= rsp_owed_next;
    end
  end

  assign s_enq_tready = enq_ready_q;
  assign qm_end_ready = end_slot_q;

  // ==========================================================================
  // E0 : slot register
  // ==========================================================================

  reg                         beat_e0;
  reg                         qop_e0;
  reg                         end_e0;
  reg [               AW-1:0] queue_e0;
  reg [JF_SHP_ENQ_DATA_W-1:0] beat_data_e0;
  reg                         qop_write_e0;
  reg [      JF_SHP_QF_W-1:0] qop_field_e0;
  reg [                 31:0] qop_data_e0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_e0      <= 1'b0;
      qop_e0       <= 1'b0;
      end_e0       <= 1'b0;
      queue_e0     <= {AW{1'b0}};
      beat_data_e0 <= {JF_SHP_ENQ_DATA_W{1'b0}};
      qop_write_e0 <= 1'b0;
      qop_field_e0 <= {JF_SHP_QF_W{1'b0}};
      qop_data_e0  <= 32'd0;
    end else begin
      beat_e0 <= beat_take;
      qop_e0  <= qop_slot_q;
      end_e0  <= end_slot_q;
      if (beat_take) begin
        queue_e0     <= s_enq_tdata[JF_SHP_ENQ_QUEUE_LSB+:AW];
        beat_data_e0 <= s_enq_tdata;
      end else if (end_slot_q) begin
        queue_e0 <= flush_end_queue;
      end else if (qop_slot_q) begin
        queue_e0     <= regs_qop_queue;
        qop_write_e0 <= regs_qop_write;
        qop_field_e0 <= regs_qop_field;
        qop_data_e0  <= regs_qop_data;
      end
    end
  end

  // A pop sits in E0 while the list holds its EXTRACT result, in the slot
  // that pieo_pop_warn kept free two cycles earlier
  wire                         pop_e0 = pieo_ext_valid && pieo_ext_found;
  wire [               IW-1:0] pop_index_e0 = pieo_ext_entry[JF_SHP_ENT_INDEX_LSB+:IW];

  // ==========================================================================
  // Pipeline and store
  // ==========================================================================

  wire [     JF_SHP_PAY_W-1:0] pay_rd_data;
  wire [    JF_SHP_NEXT_W-1:0] next_rd_data;
  wire                         pay_wr_en;
  wire [               IW-1:0] pay_wr_index;
  wire [     JF_SHP_PAY_W-1:0] pay_wr_data;
  wire                         next_wr_en;
  wire [               IW-1:0] next_wr_index;
  wire [    JF_SHP_NEXT_W-1:0] next_wr_data;
  wire                         prev_wr_en;
  wire [               IW-1:0] prev_wr_index;
  wire [               IW-1:0] prev_wr_data;
  wire                         alloc_avail;
  wire [               IW-1:0] alloc_index;
  wire                         alloc_take;
  wire                         pop_free_valid;
  wire [               IW-1:0] pop_free_index;
  wire                         rsp_wr_en;
  wire [JF_SHP_RSP_FIFO_W-1:0] rsp_wr_data;

  jf_shp_qm_pipe u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_e0         (beat_e0),
      .qop_e0          (qop_e0),
      .end_e0          (end_e0),
      .pop_e0          (pop_e0),
      .queue_e0        (queue_e0),
      .beat_data_e0    (beat_data_e0),
      .qop_write_e0    (qop_write_e0),
      .qop_field_e0    (qop_field_e0),
      .qop_data_e0     (qop_data_e0),
      .pieo_ext_entry  (pieo_ext_entry),
      .pieo_ext_time   (pieo_ext_time),
      .regs_queue_count(regs_queue_count),
      .flush_slot_valid(flush_slot_valid),
      .flush_slot_queue(flush_slot_queue),
      .flush_free_slots(flush_free_slots),
      .pay_rd_data     (pay_rd_data),
      .next_rd_data    (next_rd_data),
      .pay_wr_en       (pay_wr_en),
      .pay_wr_index    (pay_wr_index),
      .pay_wr_data     (pay_wr_data),
      .next_wr_en      (next_wr_en),
      .next_wr_index   (next_wr_index),
      .next_wr_data    (next_wr_data),
      .prev_wr_en      (prev_wr_en),
      .prev_wr_index   (prev_wr_index),
      .prev_wr_data    (prev_wr_data),
      .alloc_avail     (alloc_avail),
      .alloc_index     (alloc_index),
      .alloc_take      (alloc_take),
      .pop_free_valid  (pop_free_valid),
      .pop_free_index  (pop_free_index),
      .rsp_wr_en       (rsp_wr_en),
      .rsp_wr_data     (rsp_wr_data),
      .qm_pace_valid   (qm_pace_valid),
      .qm_pace_kind    (qm_pace_kind),
      .qm_pace_queue   (qm_pace_queue),
      .qm_pace_gen     (qm_pace_gen),
      .qm_pace_rank    (qm_pace_rank),
      .qm_pace_index   (qm_pace_index),
      .qm_pace_length  (qm_pace_length),
      .qm_pace_time    (qm_pace_time),
      .qm_pace_reinsert(qm_pace_reinsert),
      .qm_deq_valid    (qm_deq_valid),
      .qm_deq_data     (qm_deq_data),
      .qm_deq_time     (qm_deq_time),
      .qm_pop_done     (qm_pop_done),
      .qm_pop_stale    (qm_pop_stale),
      .qm_pop_reinsert (qm_pop_reinsert),
      .qm_dis_valid    (qm_dis_valid),
      .qm_dis_queue    (qm_dis_queue),
      .qm_dis_gen      (qm_dis_gen),
      .qm_dis_head     (qm_dis_head),
      .qm_dis_tail     (qm_dis_tail),
      .qm_dis_count    (qm_dis_count),
      .qm_qop_done     (qm_qop_done),
      .qm_qop_status   (qm_qop_status),
      .qm_qop_rdata    (qm_qop_rdata),
      .qm_rsp_event    (qm_rsp_event),
      .qm_rsp_status   (qm_rsp_status),
      .qm_rsp_queue    (qm_rsp_queue),
      .qm_sent_valid   (qm_sent_valid),
      .qm_sent_queue   (qm_sent_queue),
      .qm_stale_valid  (qm_stale_valid),
      .init_done       (init_done)
  );

  // The walker's returns land only in cycles whose E2 slot was granted to
  // it, so they never meet the push of a pop
  wire          push_valid = pop_free_valid || flush_free_valid;
  wire [IW-1:0] push_index = pop_free_valid ? pop_free_index : flush_free_index;

  wire          walk_next_rd = flush_walk_valid && !flush_walk_back;
  wire          walk_prev_rd = flush_walk_valid && flush_walk_back;
  wire [IW-1:0] prev_rd_data;

  jf_shp_qm_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .pay_wr_en    (pay_wr_en),
      .pay_wr_index (pay_wr_index),
      .pay_wr_data  (pay_wr_data),
      .pay_rd_en    (pop_e0),
      .pay_rd_index (pop_index_e0),
      .pay_rd_data  (pay_rd_data),
      .next_wr_en   (next_wr_en),
      .next_wr_index(next_wr_index),
      .next_wr_data (next_wr_data),
      .next_rd_en   (pop_e0 || walk_next_rd),
      .next_rd_index(pop_e0 ? pop_index_e0 : flush_walk_index),
      .next_rd_data (next_rd_data),
      .prev_wr_en   (prev_wr_en),
      .prev_wr_index(prev_wr_index),
      .prev_wr_data (prev_wr_data),
      .prev_rd_en   (walk_prev_rd),
      .prev_rd_index(flush_walk_index),
      .prev_rd_data (prev_rd_data),
      .push_valid   (push_valid),
      .push_index   (push_index),
      .alloc_take   (alloc_take),
      .alloc_avail  (alloc_avail),
      .alloc_index  (alloc_index),
      .free_count   (qm_free_count)
  );

  assign qm_walk_grant = !pop_e0;
  assign qm_walk_next  = next_rd_data[JF_SHP_NEXT_INDEX_LSB+:IW];
  assign qm_walk_prev  = prev_rd_data;
  assign qm_init_done  = init_done;

  // ==========================================================================
  // Response FIFO
  // ==========================================================================

  wire                         rsp_empty;
  wire                         rsp_full_unused;
  wire [ JF_SHP_RSP_FIFO_AW:0] rsp_level_unused;
  wire [JF_SHP_RSP_FIFO_W-1:0] rsp_rd_data;

  jf_fifo #(
      .DEPTH(JF_SHP_RSP_FIFO_DEPTH),
      .AW   (JF_SHP_RSP_FIFO_AW),
      .WIDTH(JF_SHP_RSP_FIFO_W)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (rsp_wr_en),
      .wr_data(rsp_wr_data),
      .rd_en  (m_rsp_tready),
      .rd_data(rsp_rd_data),
      .empty  (rsp_empty),
      .full   (rsp_full_unused),
      .count  (rsp_level_unused)
  );

  assign m_rsp_tvalid = !rsp_empty;
  assign m_rsp_tdata  = {{(JF_SHP_RSP_DATA_W - JF_SHP_RSP_FIFO_W) {1'b0}}, rsp_rd_data};

endmodule
