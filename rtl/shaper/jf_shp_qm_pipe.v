// ============================================================================
// jf_shp_qm_pipe.v : shaper enqueue pipeline E1 and E2, queue tables
// ============================================================================

module jf_shp_qm_pipe (
    clk,
    rst_n,
    beat_e0,
    qop_e0,
    end_e0,
    pop_e0,
    queue_e0,
    beat_data_e0,
    qop_write_e0,
    qop_field_e0,
    qop_data_e0,
    pieo_ext_entry,
    pieo_ext_time,
    regs_queue_count,
    flush_slot_valid,
    flush_slot_queue,
    flush_free_slots,
    pay_rd_data,
    next_rd_data,
    pay_wr_en,
    pay_wr_index,
    pay_wr_data,
    next_wr_en,
    next_wr_index,
    next_wr_data,
    prev_wr_en,
    prev_wr_index,
    prev_wr_data,
    alloc_avail,
    alloc_index,
    alloc_take,
    pop_free_valid,
    pop_free_index,
    rsp_wr_en,
    rsp_wr_data,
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
    qm_qop_done,
    qm_qop_status,
    qm_qop_rdata,
    qm_rsp_event,
    qm_rsp_status,
    qm_rsp_queue,
    qm_sent_valid,
    qm_sent_queue,
    qm_stale_valid,
    init_done
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW       = JF_SHP_QUEUE_AW;
  localparam integer IW       = JF_SHP_INDEX_W;
  localparam integer CW       = JF_SHP_DCOUNT_W;
  localparam integer QST_W    = JF_SHP_QST_W;
  localparam integer QCFG_W   = JF_SHP_QCFG_W;
  localparam integer QCOUNT_W = 13;
  localparam integer SLOTS    = JF_SHP_FLUSH_SLOTS;
  localparam integer FREE_W   = JF_SHP_FLUSH_SLOT_W + 1;

  localparam [AW-1:0]     LAST_QUEUE  = {AW{1'b1}};
  localparam [CW-1:0]     ONE         = {{(CW - 1) {1'b0}}, 1'b1};
  localparam [QCFG_W-1:0] CFG_RESET   = {JF_SHP_DESCS[JF_SHP_CAP_W-1:0], 1'b0, 1'b0};
  localparam [FREE_W-1:0] FREE_NONE   = {FREE_W{1'b0}};
  localparam [FREE_W-1:0] FREE_ONE    = {{(FREE_W - 1) {1'b0}}, 1'b1};
  localparam [JF_SHP_QID_W:0] QUEUES_FIELD = JF_SHP_QUEUES[JF_SHP_QID_W:0];
  // verilog_format: on

  // verilog_format: off
  input  wire                            clk;
  input  wire                            rst_n;

  // Slot in E0
  input  wire                            beat_e0;
  input  wire                            qop_e0;
  input  wire                            end_e0;
  input  wire                            pop_e0;
  input  wire [AW-1:0]                   queue_e0;
  input  wire [JF_SHP_ENQ_DATA_W-1:0]    beat_data_e0;
  input  wire                            qop_write_e0;
  input  wire [JF_SHP_QF_W-1:0]          qop_field_e0;
  input  wire [31:0]                     qop_data_e0;
  input  wire [JF_SHP_ENT_W-1:0]         pieo_ext_entry;
  input  wire [JF_SHP_ETIME_W-1:0]       pieo_ext_time;

  // Global configuration and flush table
  input  wire [QCOUNT_W-1:0]             regs_queue_count;
  input  wire [SLOTS-1:0]                flush_slot_valid;
  input  wire [SLOTS*AW-1:0]             flush_slot_queue;
  input  wire [FREE_W-1:0]               flush_free_slots;

  // Store
  input  wire [JF_SHP_PAY_W-1:0]         pay_rd_data;
  input  wire [JF_SHP_NEXT_W-1:0]        next_rd_data;
  output wire                            pay_wr_en;
  output wire [IW-1:0]                   pay_wr_index;
  output wire [JF_SHP_PAY_W-1:0]         pay_wr_data;
  output wire                            next_wr_en;
  output wire [IW-1:0]                   next_wr_index;
  output wire [JF_SHP_NEXT_W-1:0]        next_wr_data;
  output wire                            prev_wr_en;
  output wire [IW-1:0]                   prev_wr_index;
  output wire [IW-1:0]                   prev_wr_data;
  input  wire                            alloc_avail;
  input  wire [IW-1:0]                   alloc_index;
  output wire                            alloc_take;
  output wire                            pop_free_valid;
  output wire [IW-1:0]                   pop_free_index;

  // Response FIFO
  output wire                            rsp_wr_en;
  output wire [JF_SHP_RSP_FIFO_W-1:0]    rsp_wr_data;

  // Pacing engine
  output reg                             qm_pace_valid;
  output reg                             qm_pace_kind;
  output reg  [AW-1:0]                   qm_pace_queue;
  output reg  [JF_SHP_GEN_W-1:0]         qm_pace_gen;
  output reg  [JF_SHP_RANK_W-1:0]        qm_pace_rank;
  output reg  [IW-1:0]                   qm_pace_index;
  output reg  [JF_SHP_LEN_W-1:0]         qm_pace_length;
  output reg  [JF_SHP_ETIME_W-1:0]       qm_pace_time;
  output reg                             qm_pace_reinsert;

  // Dequeue handoff and scheduler
  output reg                             qm_deq_valid;
  output reg  [JF_SHP_DEQ_DATA_W-1:0]    qm_deq_data;
  output reg  [JF_SHP_ETIME_W-1:0]       qm_deq_time;
  output reg                             qm_pop_done;
  output reg                             qm_pop_stale;
  output reg                             qm_pop_reinsert;

  // Flush unit
  output reg                             qm_dis_valid;
  output reg  [AW-1:0]                   qm_dis_queue;
  output reg  [JF_SHP_GEN_W-1:0]         qm_dis_gen;
  output reg  [IW-1:0]                   qm_dis_head;
  output reg  [IW-1:0]                   qm_dis_tail;
  output reg  [CW-1:0]                   qm_dis_count;

  // Register unit
  output reg                             qm_qop_done;
  output reg  [JF_SHP_QOP_ST_W-1:0]      qm_qop_status;
  output reg  [31:0]                     qm_qop_rdata;
  output reg                             qm_rsp_event;
  output reg  [JF_SHP_STATUS_W-1:0]      qm_rsp_status;
  output reg  [JF_SHP_QID_W-1:0]         qm_rsp_queue;
  output reg                             qm_sent_valid;
  output reg  [AW-1:0]                   qm_sent_queue;
  output reg                             qm_stale_valid;
  output wire                            init_done;
  // verilog_format: on

  // ==========================================================================
  // E0 : queue table reads
  // ==========================================================================

  wire [            AW-1:0] ent_queue_e0 = pieo_ext_entry[JF_SHP_ENT_QUEUE_LSB+:AW];
  wire [  JF_SHP_GEN_W-1:0] ent_gen_e0 = pieo_ext_entry[JF_SHP_ENT_GEN_LSB+:JF_SHP_GEN_W];
  wire [ JF_SHP_RANK_W-1:0] ent_rank_e0 = pieo_ext_entry[JF_SHP_ENT_RANK_LSB+:JF_SHP_RANK_W];
  wire [            IW-1:0] ent_index_e0 = pieo_ext_entry[JF_SHP_ENT_INDEX_LSB+:IW];
  wire [JF_SHP_ETIME_W-1:0] ent_elig_unused = pieo_ext_entry[JF_SHP_ENT_ELIG_LSB+:JF_SHP_ETIME_W];

  wire                      slot_e0 = beat_e0 || qop_e0 || end_e0 || pop_e0;
  wire [            AW-1:0] tbl_rd_queue = pop_e0 ? ent_queue_e0 : queue_e0;
  wire [         QST_W-1:0] st_rd_data;
  wire [        QCFG_W-1:0] cfg_rd_data;

  wire                      tbl_wr_init;
  wire                      st_wr_en;
  wire                      cfg_wr_en;
  wire [            AW-1:0] tbl_wr_queue;
  wire [         QST_W-1:0] st_wr_data;
  wire [        QCFG_W-1:0] cfg_wr_data;

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_QUEUES),
      .WIDTH (QST_W),
      .ADDR_W(AW)
  ) u_state (
      .clk    (clk),
      .wr_en  (st_wr_en),
      .wr_addr(tbl_wr_queue),
      .wr_data(st_wr_data),
      .rd_en  (slot_e0),
      .rd_addr(tbl_rd_queue),
      .rd_data(st_rd_data)
  );

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_QUEUES),
      .WIDTH (QCFG_W),
      .ADDR_W(AW)
  ) u_config (
      .clk    (clk),
      .wr_en  (cfg_wr_en),
      .wr_addr(tbl_wr_queue),
      .wr_data(cfg_wr_data),
      .rd_en  (slot_e0),
      .rd_addr(tbl_rd_queue),
      .rd_data(cfg_rd_data)
  );

  // ==========================================================================
  // E1 : read data, forwarding, checks
  // ==========================================================================

  reg                       beat_e1;
  reg                       qop_e1;
  reg                       end_e1;
  reg                       pop_e1;
  reg [             AW-1:0] queue_e1;
  reg [   JF_SHP_QID_W-1:0] qfield_e1;
  reg                       rsvd_e1;
  reg [   JF_SHP_LEN_W-1:0] len_e1;
  reg [JF_SHP_HANDLE_W-1:0] handle_e1;
  reg [  JF_SHP_RANK_W-1:0] rank_e1;
  reg [   JF_SHP_GEN_W-1:0] ent_gen_e1;
  reg [             IW-1:0] ent_index_e1;
  reg [ JF_SHP_ETIME_W-1:0] time_e1;
  reg                       qop_write_e1;
  reg [    JF_SHP_QF_W-1:0] qop_field_e1;
  reg [               31:0] qop_data_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_e1      <= 1'b0;
      qop_e1       <= 1'b0;
      end_e1       <= 1'b0;
      pop_e1       <= 1'b0;
      queue_e1     <= {AW{1'b0}};
      qfield_e1    <= {JF_SHP_QID_W{1'b0}};
      rsvd_e1      <= 1'b0;
      len_e1       <= {JF_SHP_LEN_W{1'b0}};
      handle_e1    <= {JF_SHP_HANDLE_W{1'b0}};
      rank_e1      <= {JF_SHP_RANK_W{1'b0}};
      ent_gen_e1   <= {JF_SHP_GEN_W{1'b0}};
      ent_index_e1 <= {IW{1'b0}};
      time_e1      <= {JF_SHP_ETIME_W{1'b0}};
      qop_write_e1 <= 1'b0;
      qop_field_e1 <= {JF_SHP_QF_W{1'b0}};
      qop_data_e1  <= 32'd0;
    end else begin
      beat_e1      <= beat_e0;
      qop_e1       <= qop_e0;
      end_e1       <= end_e0;
      pop_e1       <= pop_e0;
      queue_e1     <= tbl_rd_queue;
      qfield_e1    <= beat_data_e0[JF_SHP_ENQ_QUEUE_LSB+:JF_SHP_QID_W];
      rsvd_e1      <= |beat_data_e0[JF_SHP_ENQ_RSVD_LSB+:JF_SHP_ENQ_RSVD_W];
      len_e1       <= beat_data_e0[JF_SHP_ENQ_LEN_LSB+:JF_SHP_LEN_W];
      handle_e1    <= beat_data_e0[JF_SHP_ENQ_HANDLE_LSB+:JF_SHP_HANDLE_W];
      rank_e1      <= pop_e0 ? ent_rank_e0 : beat_data_e0[JF_SHP_ENQ_RANK_LSB+:JF_SHP_RANK_W];
      ent_gen_e1   <= ent_gen_e0;
      ent_index_e1 <= ent_index_e0;
      time_e1      <= pieo_ext_time;
      qop_write_e1 <= qop_write_e0;
      qop_field_e1 <= qop_field_e0;
      qop_data_e1  <= qop_data_e0;
    end
  end

  // E2 writes of this cycle and of the cycle before, both missed by the read
  wire st_wr_e2;
  wire cfg_wr_e2;
  reg [AW-1:0] queue_e2;
  wire [QST_W-1:0] st_new_e2;
  wire [QCFG_W-1:0] cfg_new_e2;
  reg st_wr_q;
  reg cfg_wr_q;
  reg [AW-1:0] wr_queue_q;
  reg [QST_W-1:0] st_new_q;
  reg [QCFG_W-1:0] cfg_new_q;
  reg next_wr_q;
  reg [IW-1:0] next_wr_index_q;
  reg [JF_SHP_NEXT_W-1:0] next_wr_data_q;

  wire st_now_e1 = st_wr_e2 && (queue_e2 == queue_e1);
  wire st_old_e1 = st_wr_q && (wr_queue_q == queue_e1);
  wire cfg_now_e1 = cfg_wr_e2 && (queue_e2 == queue_e1);
  wire cfg_old_e1 = cfg_wr_q && (wr_queue_q == queue_e1);
  wire next_now_e1 = next_wr_en && (next_wr_index == ent_index_e1);
  wire next_old_e1 = next_wr_q && (next_wr_index_q == ent_index_e1);

  wire [QST_W-1:0] st_e1 = st_now_e1 ? st_new_e2 : st_old_e1 ? st_new_q : st_rd_data;
  wire [QCFG_W-1:0] cfg_e1 = cfg_now_e1 ? cfg_new_e2 : cfg_old_e1 ? cfg_new_q : cfg_rd_data;
  wire [JF_SHP_NEXT_W-1:0] next_e1 = next_now_e1 ? next_wr_data :
      next_old_e1 ? next_wr_data_q : next_rd_data;

  // Flush table, with the disable committing now and the one on qm_dis
  wire dis_commit_e2;
  reg table_hit_e1;
  integer slot;

  always @* begin
    table_hit_e1 = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (flush_slot_valid[slot] && (flush_slot_queue[slot*AW+:AW] == queue_e1)) begin
        table_hit_e1 = 1'b1;
      end
    end
  end

  // The flush slot frees as its recheck enters E0, so a recheck of the same
  // queue one slot behind still counts as flushing until it commits
  wire flushing_e1 = table_hit_e1 || (dis_commit_e2 && (queue_e2 == queue_e1)) ||
      (qm_dis_valid && (qm_dis_queue == queue_e1)) || (end_e0 && (queue_e0 == queue_e1));

  // Queue field range, which in the small build also covers the unused high bits
  wire bad_e1 = rsvd_e1 || ({1'b0, qfield_e1} >= {2'b00, regs_queue_count}) ||
      ({1'b0, qfield_e1} >= QUEUES_FIELD);

  // ==========================================================================
  // E2 : commit
  // ==========================================================================

  reg beat_e2;
  reg qop_e2;
  reg end_e2;
  reg pop_e2;
  reg [JF_SHP_QID_W-1:0] qfield_e2;
  reg bad_e2;
  reg flushing_e2;
  reg [JF_SHP_LEN_W-1:0] len_e2;
  reg [JF_SHP_HANDLE_W-1:0] handle_e2;
  reg [JF_SHP_RANK_W-1:0] rank_e2;
  reg [JF_SHP_GEN_W-1:0] ent_gen_e2;
  reg [IW-1:0] ent_index_e2;
  reg [JF_SHP_ETIME_W-1:0] time_e2;
  reg qop_write_e2;
  reg [JF_SHP_QF_W-1:0] qop_field_e2;
  reg [31:0] qop_data_e2;
  reg [QST_W-1:0] st_e2;
  reg [QCFG_W-1:0] cfg_e2;
  reg [JF_SHP_NEXT_W-1:0] next_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_e2      <= 1'b0;
      qop_e2       <= 1'b0;
      end_e2       <= 1'b0;
      pop_e2       <= 1'b0;
      queue_e2     <= {AW{1'b0}};
      qfield_e2    <= {JF_SHP_QID_W{1'b0}};
      bad_e2       <= 1'b0;
      flushing_e2  <= 1'b0;
      len_e2       <= {JF_SHP_LEN_W{1'b0}};
      handle_e2    <= {JF_SHP_HANDLE_W{1'b0}};
      rank_e2      <= {JF_SHP_RANK_W{1'b0}};
      ent_gen_e2   <= {JF_SHP_GEN_W{1'b0}};
      ent_index_e2 <= {IW{1'b0}};
      time_e2      <= {JF_SHP_ETIME_W{1'b0}};
      qop_write_e2 <= 1'b0;
      qop_field_e2 <= {JF_SHP_QF_W{1'b0}};
      qop_data_e2  <= 32'd0;
      st_e2        <= {QST_W{1'b0}};
      cfg_e2       <= {QCFG_W{1'b0}};
      next_e2      <= {JF_SHP_NEXT_W{1'b0}};
    end else begin
      beat_e2      <= beat_e1;
      qop_e2       <= qop_e1;
      end_e2       <= end_e1;
      pop_e2       <= pop_e1;
      queue_e2     <= queue_e1;
      qfield_e2    <= qfield_e1;
      bad_e2       <= bad_e1;
      flushing_e2  <= flushing_e1;
      len_e2       <= pop_e1 ? pay_rd_data[JF_SHP_PAY_LEN_LSB+:JF_SHP_LEN_W] : len_e1;
      handle_e2    <= pop_e1 ? pay_rd_data[JF_SHP_PAY_HANDLE_LSB+:JF_SHP_HANDLE_W] : handle_e1;
      rank_e2      <= rank_e1;
      ent_gen_e2   <= ent_gen_e1;
      ent_index_e2 <= ent_index_e1;
      time_e2      <= time_e1;
      qop_write_e2 <= qop_write_e1;
      qop_field_e2 <= qop_field_e1;
      qop_data_e2  <= qop_data_e1;
      st_e2        <= st_e1;
      cfg_e2       <= cfg_e1;
      next_e2      <= next_e1;
    end
  end

  // Queue state and configuration fields
  wire [IW-1:0] head_e2 = st_e2[JF_SHP_QST_HEAD_LSB+:IW];
  wire [IW-1:0] tail_e2 = st_e2[JF_SHP_QST_TAIL_LSB+:IW];
  wire [CW-1:0] count_e2 = st_e2[JF_SHP_QST_COUNT_LSB+:CW];
  wire [JF_SHP_GEN_W-1:0] gen_e2 = st_e2[JF_SHP_QST_GEN_LSB+:JF_SHP_GEN_W];
  wire enabled_e2 = cfg_e2[JF_SHP_QCFG_EN];
  wire pending_e2 = cfg_e2[JF_SHP_QCFG_PEND];
  wire [JF_SHP_CAP_W-1:0] cap_e2 = cfg_e2[JF_SHP_QCFG_CAP_LSB+:JF_SHP_CAP_W];
  wire [IW-1:0] next_index_e2 = next_e2[JF_SHP_NEXT_INDEX_LSB+:IW];
  wire [JF_SHP_RANK_W-1:0] next_rank_e2 = next_e2[JF_SHP_NEXT_RANK_LSB+:JF_SHP_RANK_W];
  wire empty_e2 = (count_e2 == {CW{1'b0}});
  wire [CW-1:0] count_dec_e2 = count_e2 - ONE;

  // Beat status, in the order of the interface
  reg [JF_SHP_STATUS_W-1:0] status_e2;

  always @* begin
    if (bad_e2) begin
      status_e2 = JF_SHP_ST_BAD_QUEUE;
    end else if (!enabled_e2 || flushing_e2) begin
      status_e2 = JF_SHP_ST_DISABLED;
    end else if ({{(JF_SHP_CAP_W + 1 - CW) {1'b0}}, count_e2} >= {1'b0, cap_e2}) begin
      status_e2 = JF_SHP_ST_QUEUE_FULL;
    end else if (!alloc_avail) begin
      status_e2 = JF_SHP_ST_STORE_FULL;
    end else begin
      status_e2 = JF_SHP_ST_ACCEPT;
    end
  end

  wire accept_e2 = beat_e2 && (status_e2 == JF_SHP_ST_ACCEPT);
  wire link_e2 = accept_e2 && !empty_e2;
  wire head_arrival_e2 = accept_e2 && empty_e2;

  // Pop
  wire pop_live_e2 = pop_e2 && (ent_gen_e2 == gen_e2);
  wire pop_stale_e2 = pop_e2 && (ent_gen_e2 != gen_e2);
  wire pop_reinsert_e2 = pop_live_e2 && (count_dec_e2 != {CW{1'b0}});

  // Register operations. The table is full for a disable when the one on
  // qm_dis takes the last free slot at the end of this cycle.
  wire ctrl_write_e2 = qop_e2 && qop_write_e2 && (qop_field_e2 == JF_SHP_QF_CTRL);
  wire cap_write_e2 = qop_e2 && qop_write_e2 && (qop_field_e2 == JF_SHP_QF_CAP);
  wire want_enable_e2 = qop_data_e2[JF_SHP_QCTRL_ENABLE];
  wire table_full_e2 = (flush_free_slots == FREE_NONE) ||
      ((flush_free_slots == FREE_ONE) && qm_dis_valid);
  wire disable_e2 = ctrl_write_e2 && !want_enable_e2 && enabled_e2;
  wire held_e2 = disable_e2 && table_full_e2;
  wire cancel_e2 = ctrl_write_e2 && !want_enable_e2 && !enabled_e2 && pending_e2;
  wire enable_e2 = ctrl_write_e2 && want_enable_e2 && !enabled_e2 && !flushing_e2;
  wire park_e2 = ctrl_write_e2 && want_enable_e2 && !enabled_e2 && flushing_e2;
  wire recheck_e2 = end_e2 && pending_e2;

  assign dis_commit_e2 = disable_e2 && !held_e2;

  // New queue state
  reg [QST_W-1:0] st_next_e2;

  always @* begin
    st_next_e2 = st_e2;
    if (accept_e2) begin
      st_next_e2[JF_SHP_QST_COUNT_LSB+:CW] = count_e2 + ONE;
      st_next_e2[JF_SHP_QST_TAIL_LSB+:IW]  = alloc_index;
      if (empty_e2) begin
        st_next_e2[JF_SHP_QST_HEAD_LSB+:IW] = alloc_index;
      end
    end
    if (pop_live_e2) begin
      st_next_e2[JF_SHP_QST_COUNT_LSB+:CW] = count_dec_e2;
      st_next_e2[JF_SHP_QST_HEAD_LSB+:IW]  = next_index_e2;
    end
    if (dis_commit_e2) begin
      st_next_e2[JF_SHP_QST_COUNT_LSB+:CW] = {CW{1'b0}};
      st_next_e2[JF_SHP_QST_GEN_LSB+:JF_SHP_GEN_W] = gen_e2 + 1'b1;
    end
  end

  // New configuration
  reg [QCFG_W-1:0] cfg_next_e2;

  always @* begin
    cfg_next_e2 = cfg_e2;
    if (dis_commit_e2 || cancel_e2) begin
      cfg_next_e2[JF_SHP_QCFG_EN]   = 1'b0;
      cfg_next_e2[JF_SHP_QCFG_PEND] = 1'b0;
    end
    if (enable_e2 || recheck_e2) begin
      cfg_next_e2[JF_SHP_QCFG_EN]   = 1'b1;
      cfg_next_e2[JF_SHP_QCFG_PEND] = 1'b0;
    end
    if (park_e2) begin
      cfg_next_e2[JF_SHP_QCFG_PEND] = 1'b1;
    end
    if (cap_write_e2) begin
      cfg_next_e2[JF_SHP_QCFG_CAP_LSB+:JF_SHP_CAP_W] = qop_data_e2[JF_SHP_CAP_W-1:0];
    end
  end

  assign st_wr_e2 = accept_e2 || pop_live_e2 || dis_commit_e2;
  assign cfg_wr_e2  = dis_commit_e2 || cancel_e2 || enable_e2 || recheck_e2 || park_e2 ||
      cap_write_e2;
  assign st_new_e2 = st_next_e2;
  assign cfg_new_e2 = cfg_next_e2;

  // Store writes and allocation
  assign alloc_take = accept_e2;
  assign pay_wr_en = accept_e2;
  assign pay_wr_index = alloc_index;
  assign pay_wr_data = {len_e2, handle_e2};
  assign next_wr_en = link_e2;
  assign next_wr_index = tail_e2;
  assign next_wr_data = {rank_e2, alloc_index};
  assign prev_wr_en = link_e2;
  assign prev_wr_index = alloc_index;
  assign prev_wr_data = tail_e2;
  assign pop_free_valid = pop_live_e2;
  assign pop_free_index = ent_index_e2;

  // Response FIFO
  assign rsp_wr_en = beat_e2;
  assign rsp_wr_data = {status_e2, qfield_e2, handle_e2};

  // Copies of this cycle's writes for the next E1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wr_q         <= 1'b0;
      cfg_wr_q        <= 1'b0;
      wr_queue_q      <= {AW{1'b0}};
      st_new_q        <= {QST_W{1'b0}};
      cfg_new_q       <= {QCFG_W{1'b0}};
      next_wr_q       <= 1'b0;
      next_wr_index_q <= {IW{1'b0}};
      next_wr_data_q  <= {JF_SHP_NEXT_W{1'b0}};
    end else begin
      st_wr_q         <= st_wr_e2;
      cfg_wr_q        <= cfg_wr_e2;
      wr_queue_q      <= queue_e2;
      st_new_q        <= st_new_e2;
      cfg_new_q       <= cfg_new_e2;
      next_wr_q       <= next_wr_en;
      next_wr_index_q <= next_wr_index;
      next_wr_data_q  <= next_wr_data;
    end
  end

  // ==========================================================================
  // Commit outputs
  // ==========================================================================

  reg [31:0] qop_rdata_e2;

  always @* begin
    case (qop_field_e2)
      JF_SHP_QF_CTRL: begin
        qop_rdata_e2 = 32'd0;
        qop_rdata_e2[JF_SHP_QCTRL_ENABLE] = enabled_e2;
        qop_rdata_e2[JF_SHP_QCTRL_PENDING] = pending_e2;
        qop_rdata_e2[JF_SHP_QCTRL_FLUSHING] = flushing_e2;
      end
      JF_SHP_QF_CAP:   qop_rdata_e2 = {{(32 - JF_SHP_CAP_W) {1'b0}}, cap_e2};
      JF_SHP_QF_DEPTH: qop_rdata_e2 = {{(32 - CW) {1'b0}}, count_e2};
      default:         qop_rdata_e2 = 32'd0;
    endcase
    if (qop_write_e2) begin
      qop_rdata_e2 = 32'd0;
    end
  end

  wire [JF_SHP_QOP_ST_W-1:0] qop_status_e2 = held_e2 ? JF_SHP_QOP_HELD :
      park_e2 ? JF_SHP_QOP_PEND : JF_SHP_QOP_OK;

  wire [JF_SHP_DEQ_DATA_W-1:0] deq_data_e2 = {
    {(JF_SHP_DEQ_DATA_W - JF_SHP_DEQ_RANK_LSB - JF_SHP_RANK_W) {1'b0}},
    rank_e2,
    handle_e2,
    len_e2,
    {(JF_SHP_QID_W - AW) {1'b0}},
    queue_e2
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_pace_valid    <= 1'b0;
      qm_pace_kind     <= JF_SHP_PACE_HEAD;
      qm_pace_queue    <= {AW{1'b0}};
      qm_pace_gen      <= {JF_SHP_GEN_W{1'b0}};
      qm_pace_rank     <= {JF_SHP_RANK_W{1'b0}};
      qm_pace_index    <= {IW{1'b0}};
      qm_pace_length   <= {JF_SHP_LEN_W{1'b0}};
      qm_pace_time     <= {JF_SHP_ETIME_W{1'b0}};
      qm_pace_reinsert <= 1'b0;
      qm_deq_valid     <= 1'b0;
      qm_deq_data      <= {JF_SHP_DEQ_DATA_W{1'b0}};
      qm_deq_time      <= {JF_SHP_ETIME_W{1'b0}};
      qm_pop_done      <= 1'b0;
      qm_pop_stale     <= 1'b0;
      qm_pop_reinsert  <= 1'b0;
      qm_dis_valid     <= 1'b0;
      qm_dis_queue     <= {AW{1'b0}};
      qm_dis_gen       <= {JF_SHP_GEN_W{1'b0}};
      qm_dis_head      <= {IW{1'b0}};
      qm_dis_tail      <= {IW{1'b0}};
      qm_dis_count     <= {CW{1'b0}};
      qm_qop_done      <= 1'b0;
      qm_qop_status    <= JF_SHP_QOP_OK;
      qm_qop_rdata     <= 32'd0;
      qm_rsp_event     <= 1'b0;
      qm_rsp_status    <= JF_SHP_ST_ACCEPT;
      qm_rsp_queue     <= {JF_SHP_QID_W{1'b0}};
      qm_sent_valid    <= 1'b0;
      qm_sent_queue    <= {AW{1'b0}};
      qm_stale_valid   <= 1'b0;
    end else begin
      // Pacing engine
      qm_pace_valid    <= head_arrival_e2 || pop_live_e2;
      qm_pace_kind     <= pop_e2 ? JF_SHP_PACE_SEND : JF_SHP_PACE_HEAD;
      qm_pace_queue    <= queue_e2;
      qm_pace_gen      <= gen_e2;
      qm_pace_rank     <= pop_e2 ? next_rank_e2 : rank_e2;
      qm_pace_index    <= pop_e2 ? next_index_e2 : alloc_index;
      qm_pace_length   <= len_e2;
      qm_pace_time     <= time_e2;
      qm_pace_reinsert <= pop_reinsert_e2;

      // Dequeue handoff and scheduler credits
      qm_deq_valid     <= pop_live_e2;
      qm_deq_data      <= deq_data_e2;
      qm_deq_time      <= time_e2;
      qm_pop_done      <= pop_e2;
      qm_pop_stale     <= pop_stale_e2;
      qm_pop_reinsert  <= pop_reinsert_e2;

      // Flush unit
      qm_dis_valid     <= dis_commit_e2;
      qm_dis_queue     <= queue_e2;
      qm_dis_gen       <= gen_e2;
      qm_dis_head      <= head_e2;
      qm_dis_tail      <= tail_e2;
      qm_dis_count     <= count_e2;

      // Register unit
      qm_qop_done      <= qop_e2;
      qm_qop_status    <= qop_status_e2;
      qm_qop_rdata     <= qop_rdata_e2;
      qm_rsp_event     <= beat_e2;
      qm_rsp_status    <= status_e2;
      qm_rsp_queue     <= qfield_e2;
      qm_sent_valid    <= pop_live_e2;
      qm_sent_queue    <= queue_e2;
      qm_stale_valid   <= pop_stale_e2;
    end
  end

  // ==========================================================================
  // Initialization sweep and table writes
  // ==========================================================================

  reg          init_busy;
  reg [AW-1:0] init_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_queue <= {AW{1'b0}};
    end else if (init_busy) begin
      init_busy  <= (init_queue != LAST_QUEUE);
      init_queue <= init_queue + 1'b1;
    end
  end

  assign init_done    = !init_busy;
  assign tbl_wr_init  = init_busy;
  assign st_wr_en     = tbl_wr_init || st_wr_e2;
  assign cfg_wr_en    = tbl_wr_init || cfg_wr_e2;
  assign tbl_wr_queue = tbl_wr_init ? init_queue : queue_e2;
  assign st_wr_data   = tbl_wr_init ? {QST_W{1'b0}} : st_new_e2;
  assign cfg_wr_data  = tbl_wr_init ? CFG_RESET : cfg_new_e2;

endmodule
