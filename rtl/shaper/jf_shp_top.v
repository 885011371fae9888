// ============================================================================
// jf_shp_top.v : Jarafuel-PIEO shaper top level, instances and wiring
// ============================================================================

module jf_shp_top (
    clk,
    rst_n,
    s_enq_tvalid,
    s_enq_tready,
    s_enq_tdata,
    m_rsp_tvalid,
    m_rsp_tready,
    m_rsp_tdata,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata,
    m_deq_tuser,
    time_ns,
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
    s_axil_rresp
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            s_enq_tvalid;
  output wire                            s_enq_tready;
  input  wire [JF_SHP_ENQ_DATA_W-1:0]    s_enq_tdata;
  output wire                            m_rsp_tvalid;
  input  wire                            m_rsp_tready;
  output wire [JF_SHP_RSP_DATA_W-1:0]    m_rsp_tdata;
  output wire                            m_deq_tvalid;
  input  wire                            m_deq_tready;
  output wire [JF_SHP_DEQ_DATA_W-1:0]    m_deq_tdata;
  output wire [JF_SHP_DEQ_USER_W-1:0]    m_deq_tuser;
  input  wire [JF_SHP_TIME_W-1:0]        time_ns;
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

  localparam integer SLOTS     = JF_SHP_FLUSH_SLOTS;
  localparam integer QAW       = JF_SHP_QUEUE_AW;
  localparam integer IW        = JF_SHP_INDEX_W;
  localparam integer EW        = JF_SHP_ENT_W;
  localparam integer TW        = JF_SHP_ETIME_W;
  localparam integer QCOUNT_13 = 13;
  // verilog_format: on

  // ==========================================================================
  // Wiring
  // ==========================================================================

  // Queue manager
  wire                          qm_pace_valid;
  wire                          qm_pace_kind;
  wire [               QAW-1:0] qm_pace_queue;
  wire [      JF_SHP_GEN_W-1:0] qm_pace_gen;
  wire [     JF_SHP_RANK_W-1:0] qm_pace_rank;
  wire [                IW-1:0] qm_pace_index;
  wire [      JF_SHP_LEN_W-1:0] qm_pace_length;
  wire [                TW-1:0] qm_pace_time;
  wire                          qm_pace_reinsert;
  wire                          qm_deq_valid;
  wire [ JF_SHP_DEQ_DATA_W-1:0] qm_deq_data;
  wire [                TW-1:0] qm_deq_time;
  wire                          qm_pop_done;
  wire                          qm_pop_stale;
  wire                          qm_pop_reinsert;
  wire                          qm_dis_valid;
  wire [               QAW-1:0] qm_dis_queue;
  wire [      JF_SHP_GEN_W-1:0] qm_dis_gen;
  wire [                IW-1:0] qm_dis_head;
  wire [                IW-1:0] qm_dis_tail;
  wire [   JF_SHP_DCOUNT_W-1:0] qm_dis_count;
  wire                          qm_end_ready;
  wire                          qm_walk_grant;
  wire [                IW-1:0] qm_walk_next;
  wire [                IW-1:0] qm_walk_prev;
  wire                          qm_qop_done;
  wire [   JF_SHP_QOP_ST_W-1:0] qm_qop_status;
  wire [                  31:0] qm_qop_rdata;
  wire                          qm_rsp_event;
  wire [   JF_SHP_STATUS_W-1:0] qm_rsp_status;
  wire [      JF_SHP_QID_W-1:0] qm_rsp_queue;
  wire                          qm_sent_valid;
  wire [               QAW-1:0] qm_sent_queue;
  wire                          qm_stale_valid;
  wire [   JF_SHP_DCOUNT_W-1:0] qm_free_count;
  wire                          qm_init_done;

  // Pacing engine
  wire                          pace_ins_valid;
  wire                          pace_ins_kind;
  wire [                EW-1:0] pace_ins_entry;
  wire                          pace_pcfg_done;
  wire [                  31:0] pace_pcfg_rdata;
  wire                          pace_init_done;

  // Scheduler
  wire                          sched_op_valid;
  wire [       JF_SHP_OP_W-1:0] sched_op_kind;
  wire [                EW-1:0] sched_op_entry;
  wire                          sched_ha_room;
  wire                          sched_stale_valid;
  wire                          sched_init_done;

  // PIEO list
  wire                          pieo_op_ready;
  wire                          pieo_any_elig;
  wire                          pieo_pop_warn;
  wire                          pieo_ext_valid;
  wire                          pieo_ext_found;
  wire [                EW-1:0] pieo_ext_entry;
  wire [                TW-1:0] pieo_ext_time;
  wire                          pieo_ev_valid;
  wire [             SLOTS-1:0] pieo_ev_seen;
  wire                          pieo_ev_pass_start;
  wire                          pieo_ev_pass_end;
  wire                          pieo_ev_removed;
  wire [   JF_SHP_QCOUNT_W-1:0] pieo_count;

  // Dequeue handoff
  wire                          deq_credit;

  // Flush
  wire [             SLOTS-1:0] flush_slot_valid;
  wire [         SLOTS*QAW-1:0] flush_slot_queue;
  wire [SLOTS*JF_SHP_GEN_W-1:0] flush_slot_gen;
  wire [ JF_SHP_FLUSH_SLOT_W:0] flush_free_slots;
  wire                          flush_end_valid;
  wire [               QAW-1:0] flush_end_queue;
  wire                          flush_walk_valid;
  wire                          flush_walk_back;
  wire [                IW-1:0] flush_walk_index;
  wire                          flush_free_valid;
  wire [                IW-1:0] flush_free_index;

  // Registers
  wire                          regs_init_done;
  wire                          regs_qop_valid;
  wire                          regs_qop_write;
  wire [       JF_SHP_QF_W-1:0] regs_qop_field;
  wire [               QAW-1:0] regs_qop_queue;
  wire [                  31:0] regs_qop_data;
  wire                          regs_pcfg_valid;
  wire                          regs_pcfg_write;
  wire                          regs_pcfg_field;
  wire [               QAW-1:0] regs_pcfg_queue;
  wire [      JF_SHP_GAP_W-1:0] regs_pcfg_data;
  wire                          regs_pause;
  wire [         QCOUNT_13-1:0] regs_queue_count;

  // Only bits 31:0 of the time are used
  wire [                TW-1:0] time_low = time_ns[TW-1:0];
  wire [  JF_SHP_TIME_W-TW-1:0] unused_time_high = time_ns[JF_SHP_TIME_W-1:TW];

  // ==========================================================================
  // Queue manager
  // ==========================================================================

  jf_shp_qm u_qm (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_enq_tvalid    (s_enq_tvalid),
      .s_enq_tready    (s_enq_tready),
      .s_enq_tdata     (s_enq_tdata),
      .m_rsp_tvalid    (m_rsp_tvalid),
      .m_rsp_tready    (m_rsp_tready),
      .m_rsp_tdata     (m_rsp_tdata),
      .regs_init_done  (regs_init_done),
      .regs_queue_count(regs_queue_count),
      .regs_qop_valid  (regs_qop_valid),
      .regs_qop_write  (regs_qop_write),
      .regs_qop_field  (regs_qop_field),
      .regs_qop_queue  (regs_qop_queue),
      .regs_qop_data   (regs_qop_data),
      .sched_ha_room   (sched_ha_room),
      .pieo_pop_warn   (pieo_pop_warn),
      .pieo_ext_valid  (pieo_ext_valid),
      .pieo_ext_found  (pieo_ext_found),
      .pieo_ext_entry  (pieo_ext_entry),
      .pieo_ext_time   (pieo_ext_time),
      .flush_slot_valid(flush_slot_valid),
      .flush_slot_queue(flush_slot_queue),
      .flush_free_slots(flush_free_slots),
      .flush_end_valid (flush_end_valid),
      .flush_end_queue (flush_end_queue),
      .flush_walk_valid(flush_walk_valid),
      .flush_walk_back (flush_walk_back),
      .flush_walk_index(flush_walk_index),
      .flush_free_valid(flush_free_valid),
      .flush_free_index(flush_free_index),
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
      .qm_end_ready    (qm_end_ready),
      .qm_walk_grant   (qm_walk_grant),
      .qm_walk_next    (qm_walk_next),
      .qm_walk_prev    (qm_walk_prev),
      .qm_qop_done     (qm_qop_done),
      .qm_qop_status   (qm_qop_status),
      .qm_qop_rdata    (qm_qop_rdata),
      .qm_rsp_event    (qm_rsp_event),
      .qm_rsp_status   (qm_rsp_status),
      .qm_rsp_queue    (qm_rsp_queue),
      .qm_sent_valid   (qm_sent_valid),
      .qm_sent_queue   (qm_sent_queue),
      .qm_stale_valid  (qm_stale_valid),
      .qm_free_count   (qm_free_count),
      .qm_init_done    (qm_init_done)
  );

  // ==========================================================================
  // Pacing engine
  // ==========================================================================

  jf_shp_pace u_pace (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_ns         (time_low),
      .qm_pace_valid   (qm_pace_valid),
      .qm_pace_kind    (qm_pace_kind),
      .qm_pace_queue   (qm_pace_queue),
      .qm_pace_gen     (qm_pace_gen),
      .qm_pace_rank    (qm_pace_rank),
      .qm_pace_index   (qm_pace_index),
      .qm_pace_length  (qm_pace_length),
      .qm_pace_time    (qm_pace_time),
      .qm_pace_reinsert(qm_pace_reinsert),
      .regs_pcfg_valid (regs_pcfg_valid),
      .regs_pcfg_write (regs_pcfg_write),
      .regs_pcfg_field (regs_pcfg_field),
      .regs_pcfg_queue (regs_pcfg_queue),
      .regs_pcfg_data  (regs_pcfg_data),
      .pace_ins_valid  (pace_ins_valid),
      .pace_ins_kind   (pace_ins_kind),
      .pace_ins_entry  (pace_ins_entry),
      .pace_pcfg_done  (pace_pcfg_done),
      .pace_pcfg_rdata (pace_pcfg_rdata),
      .pace_init_done  (pace_init_done)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  jf_shp_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_pause       (regs_pause),
      .pace_ins_valid   (pace_ins_valid),
      .pace_ins_kind    (pace_ins_kind),
      .pace_ins_entry   (pace_ins_entry),
      .qm_pop_done      (qm_pop_done),
      .qm_pop_stale     (qm_pop_stale),
      .qm_pop_reinsert  (qm_pop_reinsert),
      .qm_dis_valid     (qm_dis_valid),
      .qm_dis_queue     (qm_dis_queue),
      .qm_dis_gen       (qm_dis_gen),
      .deq_credit       (deq_credit),
      .pieo_op_ready    (pieo_op_ready),
      .pieo_any_elig    (pieo_any_elig),
      .pieo_ext_valid   (pieo_ext_valid),
      .pieo_ext_found   (pieo_ext_found),
      .flush_slot_valid (flush_slot_valid),
      .flush_slot_queue (flush_slot_queue),
      .flush_slot_gen   (flush_slot_gen),
      .sched_op_valid   (sched_op_valid),
      .sched_op_kind    (sched_op_kind),
      .sched_op_entry   (sched_op_entry),
      .sched_ha_room    (sched_ha_room),
      .sched_stale_valid(sched_stale_valid),
      .sched_init_done  (sched_init_done)
  );

  // ==========================================================================
  // PIEO list
  // ==========================================================================

  jf_shp_pieo u_pieo (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_low),
      .sched_op_valid    (sched_op_valid),
      .sched_op_kind     (sched_op_kind),
      .sched_op_entry    (sched_op_entry),
      .flush_slot_valid  (flush_slot_valid),
      .flush_slot_queue  (flush_slot_queue),
      .flush_slot_gen    (flush_slot_gen),
      .pieo_op_ready     (pieo_op_ready),
      .pieo_any_elig     (pieo_any_elig),
      .pieo_pop_warn     (pieo_pop_warn),
      .pieo_ext_valid    (pieo_ext_valid),
      .pieo_ext_found    (pieo_ext_found),
      .pieo_ext_entry    (pieo_ext_entry),
      .pieo_ext_time     (pieo_ext_time),
      .pieo_ev_valid     (pieo_ev_valid),
      .pieo_ev_seen      (pieo_ev_seen),
      .pieo_ev_pass_start(pieo_ev_pass_start),
      .pieo_ev_pass_end  (pieo_ev_pass_end),
      .pieo_ev_removed   (pieo_ev_removed),
      .pieo_count        (pieo_count)
  );

  // ==========================================================================
  // Dequeue handoff
  // ==========================================================================

  jf_shp_deq u_deq (
      .clk         (clk),
      .rst_n       (rst_n),
      .qm_deq_valid(qm_deq_valid),
      .qm_deq_data (qm_deq_data),
      .qm_deq_time (qm_deq_time),
      .m_deq_tvalid(m_deq_tvalid),
      .m_deq_tready(m_deq_tready),
      .m_deq_tdata (m_deq_tdata),
      .m_deq_tuser (m_deq_tuser),
      .deq_credit  (deq_credit)
  );

  // ==========================================================================
  // Flush and reclaim
  // ==========================================================================

  jf_shp_flush u_flush (
      .clk               (clk),
      .rst_n             (rst_n),
      .qm_dis_valid      (qm_dis_valid),
      .qm_dis_queue      (qm_dis_queue),
      .qm_dis_gen        (qm_dis_gen),
      .qm_dis_head       (qm_dis_head),
      .qm_dis_tail       (qm_dis_tail),
      .qm_dis_count      (qm_dis_count),
      .qm_end_ready      (qm_end_ready),
      .qm_walk_grant     (qm_walk_grant),
      .qm_walk_next      (qm_walk_next),
      .qm_walk_prev      (qm_walk_prev),
      .pieo_ev_valid     (pieo_ev_valid),
      .pieo_ev_seen      (pieo_ev_seen),
      .pieo_ev_pass_start(pieo_ev_pass_start),
      .pieo_ev_pass_end  (pieo_ev_pass_end),
      .flush_slot_valid  (flush_slot_valid),
      .flush_slot_queue  (flush_slot_queue),
      .flush_slot_gen    (flush_slot_gen),
      .flush_free_slots  (flush_free_slots),
      .flush_end_valid   (flush_end_valid),
      .flush_end_queue   (flush_end_queue),
      .flush_walk_valid  (flush_walk_valid),
      .flush_walk_back   (flush_walk_back),
      .flush_walk_index  (flush_walk_index),
      .flush_free_valid  (flush_free_valid),
      .flush_free_index  (flush_free_index)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  jf_shp_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .regs_init_done   (regs_init_done),
      .regs_pause       (regs_pause),
      .regs_queue_count (regs_queue_count),
      .regs_qop_valid   (regs_qop_valid),
      .regs_qop_write   (regs_qop_write),
      .regs_qop_field   (regs_qop_field),
      .regs_qop_queue   (regs_qop_queue),
      .regs_qop_data    (regs_qop_data),
      .qm_qop_done      (qm_qop_done),
      .qm_qop_status    (qm_qop_status),
      .qm_qop_rdata     (qm_qop_rdata),
      .regs_pcfg_valid  (regs_pcfg_valid),
      .regs_pcfg_write  (regs_pcfg_write),
      .regs_pcfg_field  (regs_pcfg_field),
      .regs_pcfg_queue  (regs_pcfg_queue),
      .regs_pcfg_data   (regs_pcfg_data),
      .pace_pcfg_done   (pace_pcfg_done),
      .pace_pcfg_rdata  (pace_pcfg_rdata),
      .qm_init_done     (qm_init_done),
      .pace_init_done   (pace_init_done),
      .sched_init_done  (sched_init_done),
      .qm_rsp_event     (qm_rsp_event),
      .qm_rsp_status    (qm_rsp_status),
      .qm_rsp_queue     (qm_rsp_queue),
      .qm_sent_valid    (qm_sent_valid),
      .qm_sent_queue    (qm_sent_queue),
      .qm_stale_valid   (qm_stale_valid),
      .qm_dis_valid     (qm_dis_valid),
      .qm_dis_queue     (qm_dis_queue),
      .qm_dis_count     (qm_dis_count),
      .qm_free_count    (qm_free_count),
      .sched_stale_valid(sched_stale_valid),
      .pieo_ev_valid    (pieo_ev_valid),
      .pieo_ev_removed  (pieo_ev_removed),
      .pieo_count       (pieo_count),
      .flush_slot_valid (flush_slot_valid),
      .flush_free_valid (flush_free_valid)
  );

endmodule
