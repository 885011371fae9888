// ============================================================================
// jf_shp_qm_chk.sv : shaper queue manager stream, slot and store assertions
// ============================================================================

module jf_shp_qm_chk (
    clk,
    rst_n,
    s_enq_tready,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    regs_init_done,
    regs_qop_valid,
    regs_qop_write,
    regs_qop_field,
    regs_qop_queue,
    regs_qop_data,
    qm_qop_done,
    qm_qop_rdata,
    pieo_pop_warn,
    pieo_ext_valid,
    pieo_ext_found,
    flush_end_valid,
    flush_end_queue,
    qm_end_ready,
    flush_walk_valid,
    qm_walk_grant,
    flush_free_valid,
    qm_rsp_event,
    qm_rsp_status,
    qm_rsp_queue,
    qm_sent_valid,
    qm_sent_queue,
    qm_pace_valid,
    qm_pace_kind,
    qm_pace_queue,
    qm_pop_done,
    qm_pop_stale,
    qm_pop_reinsert,
    qm_deq_valid,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_count,
    qm_free_count,
    beat_take,
    beat_e0,
    qop_e0,
    end_e0,
    pop_e0,
    qop_slot_q,
    rsp_owed,
    rsp_wr_en,
    rsp_full,
    alloc_take,
    alloc_avail,
    alloc_index,
    pop_free_valid,
    push_valid,
    push_index,
    never_used,
    list_count,
    pf_count,
    list_rd_pending
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW     = JF_SHP_QUEUE_AW;
  localparam integer IW     = JF_SHP_INDEX_W;
  localparam integer CW     = JF_SHP_DCOUNT_W;
  localparam integer RSP_CW = JF_SHP_RSP_FIFO_AW + 1;
  localparam integer SUM_W  = CW + 2;

  localparam logic [SUM_W-1:0]  DESCS_SUM = SUM_W'(JF_SHP_DESCS);
  localparam logic [RSP_CW-1:0] RSP_DEPTH = RSP_CW'(JF_SHP_RSP_FIFO_DEPTH);

  input logic                         clk;
  input logic                         rst_n;
  input logic                         s_enq_tready;
  input logic                         m_rsp_tvalid;
  input logic                         m_rsp_tready;
  input logic [JF_SHP_RSP_DATA_W-1:0] m_rsp_tdata;
  input logic                         regs_init_done;
  input logic                         regs_qop_valid;
  input logic                         regs_qop_write;
  input logic [JF_SHP_QF_W-1:0]       regs_qop_field;
  input logic [AW-1:0]                regs_qop_queue;
  input logic [31:0]                  regs_qop_data;
  input logic                         qm_qop_done;
  input logic [31:0]                  qm_qop_rdata;
  input logic                         pieo_pop_warn;
  input logic                         pieo_ext_valid;
  input logic                         pieo_ext_found;
  input logic                         flush_end_valid;
  input logic [AW-1:0]                flush_end_queue;
  input logic                         qm_end_ready;
  input logic                         flush_walk_valid;
  input logic                         qm_walk_grant;
  input logic                         flush_free_valid;
  input logic                         qm_rsp_event;
  input logic [JF_SHP_STATUS_W-1:0]   qm_rsp_status;
  input logic [JF_SHP_QID_W-1:0]      qm_rsp_queue;
  input logic                         qm_sent_valid;
  input logic [AW-1:0]                qm_sent_queue;
  input logic                         qm_pace_valid;
  input logic                         qm_pace_kind;
  input logic [AW-1:0]                qm_pace_queue;
  input logic                         qm_pop_done;
  input logic                         qm_pop_stale;
  input logic                         qm_pop_reinsert;
  input logic                         qm_deq_valid;
  input logic                         qm_dis_valid;
  input logic [AW-1:0]                qm_dis_queue;
  input logic [CW-1:0]                qm_dis_count;
  input logic [CW-1:0]                qm_free_count;
  input logic                         beat_take;
  input logic                         beat_e0;
  input logic                         qop_e0;
  input logic                         end_e0;
  input logic                         pop_e0;
  input logic                         qop_slot_q;
  input logic [RSP_CW-1:0]            rsp_owed;
  input logic                         rsp_wr_en;
  input logic                         rsp_full;
  input logic                         alloc_take;
  input logic                         alloc_avail;
  input logic [IW-1:0]                alloc_index;
  input logic                         pop_free_valid;
  input logic                         push_valid;
  input logic [IW-1:0]                push_index;
  input logic [CW-1:0]                never_used;
  input logic [CW-1:0]                list_count;
  input logic [1:0]                   pf_count;
  input logic                         list_rd_pending;
  // verilog_format: on

  // ==========================================================================
  // Streams and slots
  // ==========================================================================

  a_closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !regs_init_done |-> !s_enq_tready && !m_rsp_tvalid);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_tvalid && !m_rsp_tready |=> m_rsp_tvalid && $stable(
      m_rsp_tdata
  ));

  a_rsp_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_tvalid |-> m_rsp_tdata[JF_SHP_RSP_DATA_W-1:JF_SHP_RSP_FIFO_W] == '0);

  a_rsp_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_wr_en |-> !rsp_full);

  a_rsp_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_owed <= RSP_DEPTH);

  a_rsp_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> ##3 rsp_wr_en);

  a_beat_per_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_wr_en |-> $past(beat_take, 3));

  // Only an EXTRACT that found an entry is warned, because only a pop needs
  // the slot
  a_pop_warned :
  assert property (@(posedge clk) disable iff (!rst_n) pieo_ext_valid && pieo_ext_found |-> $past(
      pieo_pop_warn, 2
  ));

  a_pop_slot_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pieo_pop_warn |=> !s_enq_tready);

  a_pop_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) pop_e0 |-> !(beat_e0 || qop_e0 || end_e0));

  a_e0_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({beat_e0, qop_e0, end_e0}));

  // ==========================================================================
  // Register operations and rechecks
  // ==========================================================================

  a_qop_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_qop_valid && !qm_qop_done |=> regs_qop_valid && $stable(
      {regs_qop_write, regs_qop_field, regs_qop_queue, regs_qop_data}
  ));

  a_qop_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qop_slot_q |-> regs_qop_valid);

  a_qop_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) qop_slot_q |-> ##4 qm_qop_done);

  a_qop_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) qm_qop_done |-> $past(qop_slot_q, 4));

  a_end_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_end_valid && !qm_end_ready |=> flush_end_valid && $stable(
      flush_end_queue
  ));

  a_end_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qm_end_ready |-> flush_end_valid);

  // ==========================================================================
  // Store, free list and walker port
  // ==========================================================================

  a_walk_granted :
  assert property (@(posedge clk) disable iff (!rst_n) flush_walk_valid |-> qm_walk_grant);

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_free_valid && flush_free_valid));

  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_avail);

  // Free total against the entries the free list actually holds
  wire [SUM_W-1:0] free_held = DESCS_SUM - SUM_W'(never_used) + SUM_W'(list_count) +
      SUM_W'(pf_count) + SUM_W'(list_rd_pending);

  a_free_structure :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'(qm_free_count) == free_held);

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'(qm_free_count) <= DESCS_SUM);

  // ==========================================================================
  // Queue counts from the commit events
  // ==========================================================================

  // Each queue's occupancy is rebuilt from responses, sends and disables,
  // and the descriptors a disable discards are owed by the walker until
  // returned. Free, queued and owed entries must add up to the store size.
  logic [CW-1:0] shadow_count[JF_SHP_QUEUES];
  logic [SUM_W-1:0] shadow_total;
  logic [SUM_W-1:0] walker_owed;

  wire accept_event = qm_rsp_event && (qm_rsp_status == JF_SHP_ST_ACCEPT);
  wire [AW-1:0] accept_queue = qm_rsp_queue[AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < JF_SHP_QUEUES; q++) begin
        shadow_count[q] <= '0;
      end
      shadow_total <= '0;
      walker_owed  <= '0;
    end else begin
      if (accept_event) begin
        shadow_count[accept_queue] <= shadow_count[accept_queue] + 1'b1;
      end
      if (qm_sent_valid) begin
        shadow_count[qm_sent_queue] <= shadow_count[qm_sent_queue] - 1'b1;
      end
      if (qm_dis_valid) begin
        shadow_count[qm_dis_queue] <= '0;
      end
      shadow_total <= shadow_total + SUM_W'(accept_event) - SUM_W'(qm_sent_valid) -
          (qm_dis_valid ? SUM_W'(qm_dis_count) : '0);
      walker_owed <= walker_owed + (qm_dis_valid ? SUM_W'(qm_dis_count) : '0) -
          SUM_W'(flush_free_valid);
    end
  end

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {qm_rsp_event, qm_pop_done, qm_dis_valid}
  ));

  a_send_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_sent_valid |-> shadow_count[qm_sent_queue] != '0);

  a_send_reinsert :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_sent_valid |-> qm_pop_reinsert == (shadow_count[qm_sent_queue] > 1));

  a_send_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_pop_done |-> (qm_sent_valid == !qm_pop_stale) && (qm_deq_valid == !qm_pop_stale));

  a_head_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_event |-> (qm_pace_valid && qm_pace_kind == JF_SHP_PACE_HEAD && qm_pace_queue ==
      accept_queue) == (shadow_count[accept_queue] == '0));

  a_dis_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_dis_valid |-> qm_dis_count == shadow_count[qm_dis_queue]);

  a_depth_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_qop_done && !regs_qop_write && regs_qop_field == JF_SHP_QF_DEPTH |->
      qm_qop_rdata == 32'(shadow_count[regs_qop_queue]));

  a_walker_owed :
  assert property (@(posedge clk) disable iff (!rst_n) walker_owed <= DESCS_SUM);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    SUM_W'(qm_free_count) + shadow_total + SUM_W'(accept_event) - SUM_W'(qm_sent_valid) +
      walker_owed == DESCS_SUM);

  // ==========================================================================
  // Index ownership, small build
  // ==========================================================================

`ifdef JF_SHP_CFG_SMALL
  logic [JF_SHP_DESCS-1:0] allocated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
    end else begin
      if (push_valid) begin
        allocated[push_index] <= 1'b0;
      end
      if (alloc_take) begin
        allocated[alloc_index] <= 1'b1;
      end
    end
  end

  a_alloc_free_index :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !allocated[alloc_index]);

  a_push_owned_index :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> allocated[push_index]);

  a_alloc_not_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && push_valid |-> alloc_index != push_index);
`endif

endmodule

bind jf_shp_qm jf_shp_qm_chk u_qm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_enq_tready    (s_enq_tready),
    .m_rsp_tvalid    (m_rsp_tvalid),
    .m_rsp_tready    (m_rsp_tready),
    .m_rsp_tdata     (m_rsp_tdata),
    .regs_init_done  (regs_init_done),
    .regs_qop_valid  (regs_qop_valid),
    .regs_qop_write  (regs_qop_write),
    .regs_qop_field  (regs_qop_field),
    .regs_qop_queue  (regs_qop_queue),
    .regs_qop_data   (regs_qop_data),
    .qm_qop_done     (qm_qop_done),
    .qm_qop_rdata    (qm_qop_rdata),
    .pieo_pop_warn   (pieo_pop_warn),
    .pieo_ext_valid  (pieo_ext_valid),
    .pieo_ext_found  (pieo_ext_found),
    .flush_end_valid (flush_end_valid),
    .flush_end_queue (flush_end_queue),
    .qm_end_ready    (qm_end_ready),
    .flush_walk_valid(flush_walk_valid),
    .qm_walk_grant   (qm_walk_grant),
    .flush_free_valid(flush_free_valid),
    .qm_rsp_event    (qm_rsp_event),
    .qm_rsp_status   (qm_rsp_status),
    .qm_rsp_queue    (qm_rsp_queue),
    .qm_sent_valid   (qm_sent_valid),
    .qm_sent_queue   (qm_sent_queue),
    .qm_pace_valid   (qm_pace_valid),
    .qm_pace_kind    (qm_pace_kind),
    .qm_pace_queue   (qm_pace_queue),
    .qm_pop_done     (qm_pop_done),
    .qm_pop_stale    (qm_pop_stale),
    .qm_pop_reinsert (qm_pop_reinsert),
    .qm_deq_valid    (qm_deq_valid),
    .qm_dis_valid    (qm_dis_valid),
    .qm_dis_queue    (qm_dis_queue),
    .qm_dis_count    (qm_dis_count),
    .qm_free_count   (qm_free_count),
    .beat_take       (beat_take),
    .beat_e0         (beat_e0),
    .qop_e0          (qop_e0),
    .end_e0          (end_e0),
    .pop_e0          (pop_e0),
    .qop_slot_q      (qop_slot_q),
    .rsp_owed        (rsp_owed),
    .rsp_wr_en       (rsp_wr_en),
    .rsp_full        (rsp_full_unused),
    .alloc_take      (alloc_take),
    .alloc_avail     (alloc_avail),
    .alloc_index     (alloc_index),
    .pop_free_valid  (pop_free_valid),
    .push_valid      (push_valid),
    .push_index      (push_index),
    .never_used      (u_store.never_used),
    .list_count      (u_store.list_count),
    .pf_count        (u_store.pf_count),
    .list_rd_pending (u_store.list_rd_pending)
);
