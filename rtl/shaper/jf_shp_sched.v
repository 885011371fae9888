// ============================================================================
// jf_shp_sched.v : flow scheduler, INSERT queues and op arbitration
// ============================================================================

module jf_shp_sched (
    clk,
    rst_n,
    regs_pause,
    pace_ins_valid,
    pace_ins_kind,
    pace_ins_entry,
    qm_pop_done,
    qm_pop_stale,
    qm_pop_reinsert,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_gen,
    deq_credit,
    pieo_op_ready,
    pieo_any_elig,
    pieo_ext_valid,
    pieo_ext_found,
    flush_slot_valid,
    flush_slot_queue,
    flush_slot_gen,
    sched_op_valid,
    sched_op_kind,
    sched_op_entry,
    sched_ha_room,
    sched_stale_valid,
    sched_init_done
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW     = JF_SHP_QUEUE_AW;
  localparam integer GW     = JF_SHP_GEN_W;
  localparam integer EW     = JF_SHP_ENT_W;
  localparam integer SLOTS  = JF_SHP_FLUSH_SLOTS;

  input  wire                     clk;
  input  wire                     rst_n;
  input  wire                     regs_pause;
  input  wire                     pace_ins_valid;
  input  wire                     pace_ins_kind;
  input  wire [EW-1:0]            pace_ins_entry;
  input  wire                     qm_pop_done;
  input  wire                     qm_pop_stale;
  input  wire                     qm_pop_reinsert;
  input  wire                     qm_dis_valid;
  input  wire [AW-1:0]            qm_dis_queue;
  input  wire [GW-1:0]            qm_dis_gen;
  input  wire                     deq_credit;
  input  wire                     pieo_op_ready;
  input  wire                     pieo_any_elig;
  input  wire                     pieo_ext_valid;
  input  wire                     pieo_ext_found;
  input  wire [SLOTS-1:0]         flush_slot_valid;
  input  wire [SLOTS*AW-1:0]      flush_slot_queue;
  input  wire [SLOTS*GW-1:0]      flush_slot_gen;
  output wire                     sched_op_valid;
  output wire [JF_SHP_OP_W-1:0]   sched_op_kind;
  output wire [EW-1:0]            sched_op_entry;
  output wire                     sched_ha_room;
  output wire                     sched_stale_valid;
  output wire                     sched_init_done;
  // verilog_format: on

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // verilog_format: off
  localparam integer HA_LEVEL_W    = JF_SHP_HA_FIFO_AW + 2;
  localparam integer OUT_CREDIT_W  = JF_SHP_DEQ_FIFO_AW + 1;
  localparam integer RI_CREDIT_W   = JF_SHP_RI_FIFO_AW + 1;
  localparam integer SCRUB_W       = JF_SHP_SCRUB_PERIOD_W;
  localparam integer HISTORY       = 4;
  localparam integer RECENT_W      = 3;
  localparam integer LAST_INT      = JF_SHP_QUEUES - 1;
  localparam integer ROOM_INT      = JF_SHP_HA_FIFO_DEPTH - JF_SHP_HA_FIFO_FREE;
  localparam integer SCRUB_INT     = JF_SHP_SCRUB_PERIOD - 1;
  localparam integer RECENT_INT    = 4;
  localparam integer SCRUB_GRACE   = (JF_SHP_SCRUB_PERIOD < 64) ? JF_SHP_SCRUB_PERIOD / 2 : 32;
  localparam integer QUIET_INT     = 16;
  // verilog_format: on

  localparam [AW-1:0] LAST_QUEUE = LAST_INT[AW-1:0];
  localparam [HA_LEVEL_W-1:0] ROOM_LEVEL = ROOM_INT[HA_LEVEL_W-1:0];
  localparam [SCRUB_W-1:0] SCRUB_LAST = SCRUB_INT[SCRUB_W-1:0];
  localparam [RECENT_W-1:0] RECENT_CYCLES = RECENT_INT[RECENT_W-1:0];
  localparam [5:0] SCRUB_LATE_COUNT = SCRUB_GRACE[5:0];
  localparam [4:0] QUIET_CYCLES = QUIET_INT[4:0];
  localparam [OUT_CREDIT_W-1:0] OUT_CREDITS = JF_SHP_DEQ_FIFO_DEPTH[OUT_CREDIT_W-1:0];
  localparam [RI_CREDIT_W-1:0] RI_CREDITS = JF_SHP_RI_FIFO_DEPTH[RI_CREDIT_W-1:0];

  // ==========================================================================
  // Entry fields and stale checks
  // ==========================================================================

  // Queue and generation sit side by side at the bottom of an entry
  localparam integer KW = AW + GW;

  // Queue and generation held by a flush slot in use
  function flush_hit;
    input [KW-1:0] key;
    input [SLOTS-1:0] slot_valid;
    input [SLOTS*AW-1:0] slot_queue;
    input [SLOTS*GW-1:0] slot_gen;
    integer slot;
    begin
      flush_hit = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot_valid[slot] && {slot_gen[slot*GW+:GW], slot_queue[slot*AW+:AW]} == key) begin
          flush_hit = 1'b1;
        end
      end
    end
  endfunction

  // Disable of the same queue and generation
  function disable_hit;
    input [KW-1:0] key;
    input event_valid;
    input [KW-1:0] event_key;
    begin
      disable_hit = event_valid && (event_key == key);
    end
  endfunction

  wire [KW-1:0] dis_key = {qm_dis_gen, qm_dis_queue};
  wire [KW-1:0] incoming_key = pace_ins_entry[JF_SHP_ENT_QUEUE_LSB+:KW];

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  reg           init_done_q;
  reg  [AW-1:0] init_queue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_queue_q <= {AW{1'b0}};
    end else if (!init_done_q) begin
      init_queue_q <= init_queue_q + 1'b1;
      init_done_q  <= (init_queue_q == LAST_QUEUE);
    end
  end

  assign sched_init_done = init_done_q;

  // ==========================================================================
  // Generation copy
  // ==========================================================================

  wire          gen_rd_en;
  wire [AW-1:0] gen_rd_queue;
  wire [GW-1:0] gen_rd_data;

  wire          gen_wr_en = !init_done_q || qm_dis_valid;
  wire [AW-1:0] gen_wr_queue = init_done_q ? qm_dis_queue : init_queue_q;
  wire [GW-1:0] gen_wr_data = init_done_q ? qm_dis_gen + 1'b1 : {GW{1'b0}};

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_QUEUES),
      .WIDTH (GW),
      .ADDR_W(AW)
  ) u_gen_copy (
      .clk    (clk),
      .wr_en  (gen_wr_en),
      .wr_addr(gen_wr_queue),
      .wr_data(gen_wr_data),
      .rd_en  (gen_rd_en),
      .rd_addr(gen_rd_queue),
      .rd_data(gen_rd_data)
  );

  // ==========================================================================
  // Disable history
  // ==========================================================================

  // An INSERT that falls straight through to the op bus has had no copy
  // read. Its generation was sampled at the queue manager commit five cycles
  // earlier, so the disables of the last four cycles are kept here.
  reg [HISTORY-1:0]    dis_valid_q;
  reg [HISTORY*KW-1:0] dis_key_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dis_valid_q <= {HISTORY{1'b0}};
      dis_key_q   <= {(HISTORY * KW) {1'b0}};
    end else begin
      dis_valid_q <= {dis_valid_q[HISTORY-2:0], qm_dis_valid};
      dis_key_q   <= {dis_key_q[(HISTORY-1)*KW-1:0], dis_key};
    end
  end

  wire [HISTORY-1:0] history_hit;

  genvar step;
  generate
    for (step = 0; step < HISTORY; step = step + 1) begin : g_history
      assign history_hit[step] = dis_valid_q[step] && (dis_key_q[step*KW+:KW] == incoming_key);
    end
  endgenerate

  wire incoming_now_hit = disable_hit(incoming_key, qm_dis_valid, dis_key);
  wire incoming_flush_hit = flush_hit(
      incoming_key, flush_slot_valid, flush_slot_queue, flush_slot_gen
  );
  wire incoming_stale = (|history_hit) || incoming_now_hit || incoming_flush_hit;

  // ==========================================================================
  // Head-arrival queue
  // ==========================================================================

  wire ha_take;
  wire ha_grant;
  wire [EW-1:0] ha_fifo_head;
  wire ha_fifo_empty;
  wire ha_fifo_full_unused;
  wire [JF_SHP_HA_FIFO_AW:0] ha_fifo_level;

  reg ha_head_valid_q;
  reg [EW-1:0] ha_head_entry_q;
  reg ha_head_fresh_q;
  reg ha_head_stale_q;

  wire ha_in_valid = pace_ins_valid && (pace_ins_kind == JF_SHP_INS_HEAD);
  wire ha_bypass = ha_in_valid && ha_fifo_empty && !ha_head_valid_q;
  wire ha_cand_valid = ha_head_valid_q || ha_bypass;
  wire [EW-1:0] ha_cand_entry = ha_head_valid_q ? ha_head_entry_q : pace_ins_entry;

  wire [KW-1:0] ha_head_key = ha_head_entry_q[JF_SHP_ENT_QUEUE_LSB+:KW];
  wire [GW-1:0] ha_head_gen = ha_head_key[KW-1:AW];

  wire ha_head_now_hit = disable_hit(ha_head_key, qm_dis_valid, dis_key);
  wire ha_head_flush_hit = flush_hit(
      ha_head_key, flush_slot_valid, flush_slot_queue, flush_slot_gen
  );
  wire ha_head_copy_miss = ha_head_fresh_q && (gen_rd_data != ha_head_gen);
  wire ha_head_stale = ha_head_stale_q || ha_head_copy_miss || ha_head_now_hit || ha_head_flush_hit;
  wire ha_cand_stale = ha_head_valid_q ? ha_head_stale : incoming_stale;

  // Head refill, from the FIFO or from the incoming entry when it is empty
  wire ha_in_left = ha_in_valid && !(ha_bypass && ha_take);
  wire ha_head_free = !ha_head_valid_q || ha_take;
  wire ha_want = ha_head_free && (!ha_fifo_empty || ha_in_left);
  wire ha_load = ha_want && ha_grant;
  wire ha_fifo_read = ha_load && !ha_fifo_empty;
  wire ha_fifo_write = ha_in_left && !(ha_load && ha_fifo_empty);

  wire [EW-1:0] ha_source_entry = ha_fifo_empty ? pace_ins_entry : ha_fifo_head;
  wire [KW-1:0] ha_source_key = ha_source_entry[JF_SHP_ENT_QUEUE_LSB+:KW];
  wire ha_source_hit = disable_hit(ha_source_key, qm_dis_valid, dis_key);

  jf_fifo #(
      .DEPTH(JF_SHP_HA_FIFO_DEPTH),
      .AW   (JF_SHP_HA_FIFO_AW),
      .WIDTH(EW)
  ) u_ha_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ha_fifo_write),
      .wr_data(pace_ins_entry),
      .rd_en  (ha_fifo_read),
      .rd_data(ha_fifo_head),
      .empty  (ha_fifo_empty),
      .full   (ha_fifo_full_unused),
      .count  (ha_fifo_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ha_head_valid_q <= 1'b0;
      ha_head_entry_q <= {EW{1'b0}};
      ha_head_fresh_q <= 1'b0;
      ha_head_stale_q <= 1'b0;
    end else if (ha_load) begin
      ha_head_valid_q <= 1'b1;
      ha_head_entry_q <= ha_source_entry;
      ha_head_fresh_q <= 1'b1;
      ha_head_stale_q <= ha_source_hit;
    end else if (ha_take) begin
      ha_head_valid_q <= 1'b0;
      ha_head_fresh_q <= 1'b0;
      ha_head_stale_q <= 1'b0;
    end else begin
      ha_head_fresh_q <= 1'b0;
      ha_head_stale_q <= ha_head_valid_q && ha_head_stale;
    end
  end

  // ==========================================================================
  // Reinsert queue
  // ==========================================================================

  wire ri_take;
  wire ri_grant;
  wire [EW-1:0] ri_fifo_head;
  wire ri_fifo_empty;
  wire ri_fifo_full_unused;
  wire [JF_SHP_RI_FIFO_AW:0] ri_fifo_level_unused;

  reg ri_head_valid_q;
  reg [EW-1:0] ri_head_entry_q;
  reg ri_head_fresh_q;
  reg ri_head_stale_q;

  wire ri_in_valid = pace_ins_valid && (pace_ins_kind == JF_SHP_INS_REINSERT);
  wire ri_bypass = ri_in_valid && ri_fifo_empty && !ri_head_valid_q;
  wire ri_cand_valid = ri_head_valid_q || ri_bypass;
  wire [EW-1:0] ri_cand_entry = ri_head_valid_q ? ri_head_entry_q : pace_ins_entry;

  wire [KW-1:0] ri_head_key = ri_head_entry_q[JF_SHP_ENT_QUEUE_LSB+:KW];
  wire [GW-1:0] ri_head_gen = ri_head_key[KW-1:AW];

  wire ri_head_now_hit = disable_hit(ri_head_key, qm_dis_valid, dis_key);
  wire ri_head_flush_hit = flush_hit(
      ri_head_key, flush_slot_valid, flush_slot_queue, flush_slot_gen
  );
  wire ri_head_copy_miss = ri_head_fresh_q && (gen_rd_data != ri_head_gen);
  wire ri_head_stale = ri_head_stale_q || ri_head_copy_miss || ri_head_now_hit || ri_head_flush_hit;
  wire ri_cand_stale = ri_head_valid_q ? ri_head_stale : incoming_stale;

  wire ri_in_left = ri_in_valid && !(ri_bypass && ri_take);
  wire ri_head_free = !ri_head_valid_q || ri_take;
  wire ri_want = ri_head_free && (!ri_fifo_empty || ri_in_left);
  wire ri_load = ri_want && ri_grant;
  wire ri_fifo_read = ri_load && !ri_fifo_empty;
  wire ri_fifo_write = ri_in_left && !(ri_load && ri_fifo_empty);

  wire [EW-1:0] ri_source_entry = ri_fifo_empty ? pace_ins_entry : ri_fifo_head;
  wire [KW-1:0] ri_source_key = ri_source_entry[JF_SHP_ENT_QUEUE_LSB+:KW];
  wire ri_source_hit = disable_hit(ri_source_key, qm_dis_valid, dis_key);

  jf_fifo #(
      .DEPTH(JF_SHP_RI_FIFO_DEPTH),
      .AW   (JF_SHP_RI_FIFO_AW),
      .WIDTH(EW)
  ) u_ri_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ri_fifo_write),
      .wr_data(pace_ins_entry),
      .rd_en  (ri_fifo_read),
      .rd_data(ri_fifo_head),
      .empty  (ri_fifo_empty),
      .full   (ri_fifo_full_unused),
      .count  (ri_fifo_level_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ri_head_valid_q <= 1'b0;
      ri_head_entry_q <= {EW{1'b0}};
      ri_head_fresh_q <= 1'b0;
      ri_head_stale_q <= 1'b0;
    end else if (ri_load) begin
      ri_head_valid_q <= 1'b1;
      ri_head_entry_q <= ri_source_entry;
      ri_head_fresh_q <= 1'b1;
      ri_head_stale_q <= ri_source_hit;
    end else if (ri_take) begin
      ri_head_valid_q <= 1'b0;
      ri_head_fresh_q <= 1'b0;
      ri_head_stale_q <= 1'b0;
    end else begin
      ri_head_fresh_q <= 1'b0;
      ri_head_stale_q <= ri_head_valid_q && ri_head_stale;
    end
  end

  // ==========================================================================
  // Copy read for the head refills
  // ==========================================================================

  // One read port serves both heads. The reinsert head wins a clash, and the
  // head-arrival head refills one cycle later.
  assign ri_grant     = 1'b1;
  assign ha_grant     = !ri_want;
  assign gen_rd_en    = ri_load || ha_load;
  assign gen_rd_queue = ri_want ? ri_source_key[AW-1:0] : ha_source_key[AW-1:0];

  // ==========================================================================
  // Op arbitration
  // ==========================================================================

  reg op_valid_q;
  reg [JF_SHP_OP_W-1:0] op_kind_q;
  reg [EW-1:0] op_entry_q;
  reg [1:0] gap_turns_q;
  reg [1:0] single_gaps_q;
  reg gap_scrub_q;
  reg last_reinsert_q;
  reg [OUT_CREDIT_W-1:0] out_credit_q;
  reg [RI_CREDIT_W-1:0] ri_credit_q;
  reg [SCRUB_W-1:0] scrub_count_q;
  reg [RECENT_W-1:0] recent_count_q;
  reg scrub_owed_q;
  reg [5:0] scrub_late_count_q;
  reg [4:0] quiet_count_q;

  wire op_taken = op_valid_q && pieo_op_ready;
  wire op_free = init_done_q && (!op_valid_q || pieo_op_ready);
  wire insert_taken = op_taken && (op_kind_q == JF_SHP_OP_INSERT);
  wire scrub_taken = op_taken && (op_kind_q == JF_SHP_OP_SCRUB);
  wire extract_taken = op_taken && (op_kind_q == JF_SHP_OP_EXTRACT);

  wire scrub_held = op_valid_q && (op_kind_q == JF_SHP_OP_SCRUB);
  wire scrub_due = scrub_owed_q && !scrub_held;

  wire insert_waits = ha_cand_valid || ri_cand_valid;
  wire insert_recent = insert_taken || (recent_count_q != {RECENT_W{1'b0}});
  wire extract_ready = !regs_pause && (out_credit_q != {OUT_CREDIT_W{1'b0}}) &&
      (pieo_any_elig || insert_recent);
  wire ri_credit_ok = (ri_credit_q != {RI_CREDIT_W{1'b0}});
  wire extract_waits = extract_ready && ri_credit_ok;

  // Gap budget. The turns between two EXTRACTs form a gap. While the
  // reinsert credit is spent an EXTRACT must wait for a reinsert, so a head
  // arrival or a SCRUB makes its gap two turns long. A gap of two is allowed
  // only after three gaps of one, which keeps 28 EXTRACTs within 252 cycles.
  wire gap_open = (gap_turns_q == 2'd0);
  wire gap_full = (gap_turns_q == 2'd2);
  wire double_ok = (single_gaps_q == 2'd3);
  wire credit_short = extract_ready && !ri_credit_ok;
  wire second_ok = !credit_short || (gap_open && double_ok);
  wire insert_after_scrub = gap_scrub_q && double_ok && !credit_short;

  // A due SCRUB fills the slot behind an EXTRACT that followed an INSERT,
  // ahead of a second EXTRACT, or a quiet list. Taken elsewhere before
  // SCRUB_GRACE cycles it would push the INSERT of a lone queue's loop, or of
  // an idle block's head arrival, back by 4 cycles. While the credit is spent
  // no slot is ever free, so it takes the next budgeted gap at once instead,
  // ahead of a head arrival.
  wire scrub_late = scrub_due && (scrub_late_count_q == SCRUB_LATE_COUNT);
  wire list_quiet = (quiet_count_q == QUIET_CYCLES);

  wire scrub_late_go = scrub_late && (!extract_ready || (gap_open && (ri_credit_ok || double_ok)));
  wire scrub_budget = scrub_due && credit_short && gap_open && double_ok;
  wire scrub_fill = scrub_due && !insert_waits && second_ok &&
      ((extract_taken && insert_recent) || (list_quiet && !extract_waits));
  wire pick_scrub = scrub_late_go || scrub_budget || scrub_fill;

  // INSERTs and EXTRACTs alternate, and so do head arrivals and reinserts,
  // except that a reinsert is forced where a head arrival would open a gap
  // of two that the budget does not allow
  wire insert_turn = gap_open || insert_after_scrub;
  wire pick_insert = !pick_scrub && insert_waits && (insert_turn || !extract_waits);
  wire pick_extract = !pick_scrub && extract_waits && (!insert_turn || !insert_waits);
  wire pick_reinsert = ri_cand_valid && (!ha_cand_valid || !last_reinsert_q || !second_ok);

  wire insert_stale = pick_reinsert ? ri_cand_stale : ha_cand_stale;
  wire [EW-1:0] insert_entry = pick_reinsert ? ri_cand_entry : ha_cand_entry;

  assign ri_take = op_free && pick_insert && pick_reinsert;
  assign ha_take = op_free && pick_insert && !pick_reinsert;

  wire load_scrub = op_free && pick_scrub;
  wire load_insert = op_free && pick_insert && !insert_stale;
  wire load_extract = op_free && pick_extract;
  wire drop_insert = op_free && pick_insert && insert_stale;

  // ==========================================================================
  // Op bus
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_kind_q  <= JF_SHP_OP_NONE;
      op_entry_q <= {EW{1'b0}};
    end else if (op_free) begin
      op_valid_q <= load_scrub || load_insert || load_extract;
      if (load_scrub) begin
        op_kind_q <= JF_SHP_OP_SCRUB;
      end else if (load_insert) begin
        op_kind_q <= JF_SHP_OP_INSERT;
      end else if (load_extract) begin
        op_kind_q <= JF_SHP_OP_EXTRACT;
      end else begin
        op_kind_q <= JF_SHP_OP_NONE;
      end
      if (load_insert) begin
        op_entry_q <= insert_entry;
      end
    end
  end

  assign sched_op_valid = op_valid_q;
  assign sched_op_kind  = op_kind_q;
  assign sched_op_entry = op_entry_q;

  // Turn order and gap budget. A dropped INSERT counts as a turn.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_turns_q     <= 2'd0;
      single_gaps_q   <= 2'd0;
      gap_scrub_q     <= 1'b0;
      last_reinsert_q <= 1'b0;
    end else begin
      if (op_free) begin
        gap_scrub_q <= load_scrub && gap_open;
      end
      // A gap of two that no waiting EXTRACT paid for leaves the count alone
      if (load_extract) begin
        gap_turns_q <= 2'd0;
        if (gap_full) begin
          if (double_ok) begin
            single_gaps_q <= 2'd0;
          end
        end else if (!double_ok) begin
          single_gaps_q <= single_gaps_q + 2'd1;
        end
      end else if ((load_scrub || (op_free && pick_insert)) && !gap_full) begin
        gap_turns_q <= gap_turns_q + 2'd1;
      end
      if (op_free && pick_insert) begin
        last_reinsert_q <= pick_reinsert;
      end
    end
  end

  // ==========================================================================
  // SCRUB timer and INSERT window
  // ==========================================================================

  // The timer runs on a fixed grid and owes one SCRUB per period, so a pass
  // over the rows takes exactly ROWS periods however late each SCRUB went
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count_q <= {SCRUB_W{1'b0}};
      scrub_owed_q  <= 1'b0;
    end else if (init_done_q) begin
      scrub_count_q <= scrub_count_q + 1'b1;
      if (scrub_count_q == SCRUB_LAST) begin
        scrub_owed_q <= 1'b1;
      end else if (scrub_taken) begin
        scrub_owed_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_late_count_q <= 6'd0;
      quiet_count_q      <= 5'd0;
    end else begin
      if (!scrub_due) begin
        scrub_late_count_q <= 6'd0;
      end else if (!scrub_late) begin
        scrub_late_count_q <= scrub_late_count_q + 6'd1;
      end
      if (op_taken) begin
        quiet_count_q <= 5'd0;
      end else if (!list_quiet) begin
        quiet_count_q <= quiet_count_q + 5'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_count_q <= {RECENT_W{1'b0}};
    end else if (insert_taken) begin
      recent_count_q <= RECENT_CYCLES;
    end else if (recent_count_q != {RECENT_W{1'b0}}) begin
      recent_count_q <= recent_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================

  wire empty_result = pieo_ext_valid && !pieo_ext_found;
  wire stale_pop = qm_pop_done && qm_pop_stale;
  wire last_pop = qm_pop_done && (qm_pop_stale || !qm_pop_reinsert);

  wire [OUT_CREDIT_W-1:0] out_credit_next = out_credit_q +
      {{(OUT_CREDIT_W - 1) {1'b0}}, deq_credit} +
      {{(OUT_CREDIT_W - 1) {1'b0}}, empty_result} +
      {{(OUT_CREDIT_W - 1) {1'b0}}, stale_pop} -
      {{(OUT_CREDIT_W - 1) {1'b0}}, load_extract};

  wire [RI_CREDIT_W-1:0] ri_credit_next = ri_credit_q +
      {{(RI_CREDIT_W - 1) {1'b0}}, empty_result} +
      {{(RI_CREDIT_W - 1) {1'b0}}, last_pop} +
      {{(RI_CREDIT_W - 1) {1'b0}}, ri_take} -
      {{(RI_CREDIT_W - 1) {1'b0}}, load_extract};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q <= OUT_CREDITS;
      ri_credit_q  <= RI_CREDITS;
    end else begin
      out_credit_q <= out_credit_next;
      ri_credit_q  <= ri_credit_next;
    end
  end

  // ==========================================================================
  // Head-arrival room and stale drops
  // ==========================================================================

  reg ha_room_q;
  reg stale_valid_q;

  wire ha_head_valid_next = ha_load || (ha_head_valid_q && !ha_take);
  wire [HA_LEVEL_W-1:0] ha_level_next = {1'b0, ha_fifo_level} +
      {{(HA_LEVEL_W - 1) {1'b0}}, ha_fifo_write} -
      {{(HA_LEVEL_W - 1) {1'b0}}, ha_fifo_read} +
      {{(HA_LEVEL_W - 1) {1'b0}}, ha_head_valid_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ha_room_q     <= 1'b0;
      stale_valid_q <= 1'b0;
    end else begin
      ha_room_q     <= init_done_q && (ha_level_next <= ROOM_LEVEL);
      stale_valid_q <= drop_insert;
    end
  end

  assign sched_ha_room     = ha_room_q;
  assign sched_stale_valid = stale_valid_q;

endmodule
