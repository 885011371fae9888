// ============================================================================
// jf_shp_sched_chk.sv : INSERT queues, op bus, credits and SCRUB timing
// ============================================================================

module jf_shp_sched_chk (
    clk,
    rst_n,
    init_done_q,
    regs_pause,
    pace_ins_valid,
    pace_ins_kind,
    pieo_op_ready,
    sched_op_valid,
    sched_op_kind,
    sched_op_entry,
    sched_ha_room,
    ha_fifo_write,
    ha_fifo_read,
    ha_fifo_empty,
    ha_fifo_level,
    ha_head_valid_q,
    ri_fifo_write,
    ri_fifo_read,
    ri_fifo_empty,
    ri_fifo_level_unused,
    ri_head_valid_q,
    out_credit_q,
    ri_credit_q,
    load_extract,
    load_insert,
    load_scrub,
    drop_insert,
    op_free,
    extract_ready,
    ha_cand_valid,
    ri_cand_valid,
    ha_take,
    ri_take
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer HA_AW      = JF_SHP_HA_FIFO_AW;
  localparam integer RI_AW      = JF_SHP_RI_FIFO_AW;
  localparam integer COUNT_W    = 32;
  localparam integer BUS_WAIT   = JF_SHP_OP_INTERVAL;
  localparam integer SCRUB_LATE = 32 + 3 * JF_SHP_OP_INTERVAL;
  localparam integer ROOM_LEVEL = JF_SHP_HA_FIFO_DEPTH - JF_SHP_HA_FIFO_FREE;

  // Decision rates of the interface specification, section 6.4
  localparam integer GAP_MAX     = 3 * JF_SHP_OP_INTERVAL;
  localparam integer WINDOW      = 256;
  localparam integer WINDOW_MIN  = 28;

  // A head arrival's budgeted gap comes every 4 gaps of 9 turns, and a SCRUB
  // due in a spent credit takes one. The small build's SCRUB period lets two
  // SCRUBs take consecutive budgeted gaps.
  localparam integer STEALS      = (JF_SHP_SCRUB_PERIOD < 128) ? 2 : 1;
  localparam integer HA_RI_TURNS = 4 * (1 + STEALS);
  localparam integer HA_WAIT     = 9 * JF_SHP_OP_INTERVAL * (1 + STEALS);

  // Cycles from the pacing engine's output to the turn of an INSERT, for the
  // visibility bounds of section 6.2 (the op is in S0 at most 4 cycles after
  // its turn and visible 4 cycles later)
  localparam integer HA_TURN_MAX = (JF_SHP_SCRUB_PERIOD < 128) ? 2520 : 1260;
  localparam integer RI_TURN_MAX = 144 - 10 - 8;

  input logic                            clk;
  input logic                            rst_n;
  input logic                            init_done_q;
  input logic                            regs_pause;
  input logic                            pace_ins_valid;
  input logic                            pace_ins_kind;
  input logic                            pieo_op_ready;
  input logic                            sched_op_valid;
  input logic [JF_SHP_OP_W-1:0]          sched_op_kind;
  input logic [JF_SHP_ENT_W-1:0]         sched_op_entry;
  input logic                            sched_ha_room;
  input logic                            ha_fifo_write;
  input logic                            ha_fifo_read;
  input logic                            ha_fifo_empty;
  input logic [HA_AW:0]                  ha_fifo_level;
  input logic                            ha_head_valid_q;
  input logic                            ri_fifo_write;
  input logic                            ri_fifo_read;
  input logic                            ri_fifo_empty;
  input logic [RI_AW:0]                  ri_fifo_level_unused;
  input logic                            ri_head_valid_q;
  input logic [JF_SHP_DEQ_FIFO_AW:0]     out_credit_q;
  input logic [JF_SHP_RI_FIFO_AW:0]      ri_credit_q;
  input logic                            load_extract;
  input logic                            load_insert;
  input logic                            load_scrub;
  input logic                            drop_insert;
  input logic                            op_free;
  input logic                            extract_ready;
  input logic                            ha_cand_valid;
  input logic                            ri_cand_valid;
  input logic                            ha_take;
  input logic                            ri_take;
  // verilog_format: on

  wire op_taken = sched_op_valid && pieo_op_ready;
  wire insert_taken = op_taken && sched_op_kind == JF_SHP_OP_INSERT;
  wire scrub_taken = op_taken && sched_op_kind == JF_SHP_OP_SCRUB;
  wire extract_taken = op_taken && sched_op_kind == JF_SHP_OP_EXTRACT;

  // ==========================================================================
  // INSERT queues
  // ==========================================================================

  a_ha_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ha_fifo_write && ha_fifo_level == (HA_AW + 1)'(JF_SHP_HA_FIFO_DEPTH) |-> ha_fifo_read);

  a_ha_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ha_fifo_read |-> !ha_fifo_empty);

  a_ri_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ri_fifo_write && ri_fifo_level_unused == (RI_AW + 1)'(JF_SHP_RI_FIFO_DEPTH) |-> ri_fifo_read);

  a_ri_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ri_fifo_read |-> !ri_fifo_empty);

  a_ha_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ha_room |-> 32'(ha_fifo_level) + 32'(ha_head_valid_q) <= ROOM_LEVEL);

  // Every INSERT request that entered is on the bus, dropped, or still held
  logic [COUNT_W-1:0] ins_in;
  logic [COUNT_W-1:0] ins_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_in  <= '0;
      ins_out <= '0;
    end else begin
      ins_in  <= ins_in + COUNT_W'(pace_ins_valid);
      ins_out <= ins_out + COUNT_W'(insert_taken) + COUNT_W'(drop_insert);
    end
  end

  wire [COUNT_W-1:0] ins_held = COUNT_W'(ha_fifo_level) + COUNT_W'(ri_fifo_level_unused) +
      COUNT_W'(ha_head_valid_q) + COUNT_W'(ri_head_valid_q) +
      COUNT_W'(sched_op_valid && sched_op_kind == JF_SHP_OP_INSERT);

  a_insert_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) ins_in - ins_out == ins_held);

  // ==========================================================================
  // Op bus
  // ==========================================================================

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_op_valid && !pieo_op_ready |=>
      sched_op_valid && $stable(
      sched_op_kind
  ) && $stable(
      sched_op_entry
  ));

  a_op_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_op_valid |-> sched_op_kind != JF_SHP_OP_NONE);

  a_no_op_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !sched_op_valid);

  a_extract_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n) load_extract |-> !regs_pause);

  // ==========================================================================
  // Credits
  // ==========================================================================

  a_out_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_credit_q) <= JF_SHP_DEQ_FIFO_DEPTH);

  a_ri_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ri_credit_q) <= JF_SHP_RI_FIFO_DEPTH);

  a_extract_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_extract |-> out_credit_q != '0 && ri_credit_q != '0);

  // Every reinsert credit is home once no EXTRACT has been issued for longer
  // than a pop and its reinsert take, and no reinsert is held or arriving.
  // An empty or stale result returns its credit without a reinsert.
  localparam integer CREDIT_SETTLE = 64;

  logic [7:0] since_load_extract;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_load_extract <= '0;
    end else if (load_extract) begin
      since_load_extract <= '0;
    end else if (since_load_extract != '1) begin
      since_load_extract <= since_load_extract + 8'd1;
    end
  end

  wire ri_arriving = pace_ins_valid && pace_ins_kind == JF_SHP_INS_REINSERT;

  a_ri_credit_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(since_load_extract) >= CREDIT_SETTLE && ri_fifo_empty && !ri_head_valid_q && !ri_arriving
      |-> 32'(ri_credit_q) == JF_SHP_RI_FIFO_DEPTH);

  // ==========================================================================
  // Decision gaps and windows
  // ==========================================================================

  // Turns since the last EXTRACT, a dropped INSERT counting as one
  logic [1:0] turns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turns <= '0;
    end else if (load_extract) begin
      turns <= '0;
    end else if ((load_insert || load_scrub || drop_insert) && turns != 2'd3) begin
      turns <= turns + 2'd1;
    end
  end

  a_no_third_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_free && extract_ready && ri_credit_q != '0 && turns >= 2'd2 |-> load_extract);

  a_scrub_opens_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_scrub && extract_ready |-> turns == 2'd0);

  a_reinsert_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_free && extract_ready && ri_credit_q == '0 && turns != 2'd0 && ri_cand_valid |-> ri_take);

  // Cycles between EXTRACTs taken by the list while one was ready throughout
  logic [7:0] since_extract;
  logic       ready_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_extract <= '0;
      ready_run     <= 1'b0;
    end else if (extract_taken) begin
      since_extract <= 8'd1;
      ready_run     <= extract_ready;
    end else begin
      if (since_extract != '1) begin
        since_extract <= since_extract + 8'd1;
      end
      ready_run <= ready_run && extract_ready;
    end
  end

  a_extract_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_run && extract_ready |-> 32'(since_extract) <= GAP_MAX);

  // EXTRACTs taken in the last WINDOW cycles, counted only in windows in
  // which an EXTRACT was ready in every cycle
  logic [WINDOW-1:0] taken_history;
  logic [WINDOW-1:0] idle_history;
  logic [       8:0] window_taken;
  logic [       8:0] window_idle;
  logic [       8:0] window_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_history <= '0;
      idle_history  <= '0;
      window_taken  <= '0;
      window_idle   <= '0;
      window_cycles <= '0;
    end else begin
      taken_history <= {taken_history[WINDOW-2:0], extract_taken};
      idle_history  <= {idle_history[WINDOW-2:0], !extract_ready};
      window_taken  <= window_taken + 9'(extract_taken) - 9'(taken_history[WINDOW-1]);
      window_idle   <= window_idle + 9'(!extract_ready) - 9'(idle_history[WINDOW-1]);
      if (32'(window_cycles) < WINDOW) begin
        window_cycles <= window_cycles + 9'd1;
      end
    end
  end

  a_extract_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(window_cycles) == WINDOW && window_idle == '0 |-> 32'(window_taken) >= WINDOW_MIN);

  // ==========================================================================
  // Head-arrival share
  // ==========================================================================

  // Reinsert turns and cycles since a waiting head arrival last had a turn
  logic [4:0] ha_passed;
  logic [7:0] ha_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ha_passed <= '0;
      ha_wait   <= '0;
    end else if (!ha_cand_valid || ha_take) begin
      ha_passed <= '0;
      ha_wait   <= '0;
    end else begin
      if (ri_take && ha_passed != '1) begin
        ha_passed <= ha_passed + 5'd1;
      end
      if (ha_wait != '1) begin
        ha_wait <= ha_wait + 8'd1;
      end
    end
  end

  // Every INSERT request leaves its FIFO in order, so the oldest arrival
  // time of each kind is that of the candidate
  longint unsigned now;
  longint unsigned ha_arrival[$];
  longint unsigned ri_arrival[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      ha_arrival.delete();
      ri_arrival.delete();
    end else begin
      now <= now + 1;
      if (pace_ins_valid && pace_ins_kind == JF_SHP_INS_HEAD) ha_arrival.push_back(now);
      if (pace_ins_valid && pace_ins_kind == JF_SHP_INS_REINSERT) ri_arrival.push_back(now);
      if (ha_take && ha_arrival.size() != 0) void'(ha_arrival.pop_front());
      if (ri_take && ri_arrival.size() != 0) void'(ri_arrival.pop_front());
    end
  end

  a_ha_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ha_arrival.size() == 0 || now - ha_arrival[0] <= HA_TURN_MAX);

  a_ri_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ri_arrival.size() == 0 || now - ri_arrival[0] <= RI_TURN_MAX);

  a_ha_share :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ha_passed) <= HA_RI_TURNS);

  a_ha_wait :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ha_wait) <= HA_WAIT);

  // ==========================================================================
  // SCRUB period
  // ==========================================================================

  logic [15:0] since_scrub;
  logic [ 3:0] bus_wait;
  logic        bus_stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_scrub <= '0;
      bus_wait    <= '0;
      bus_stalled <= 1'b0;
    end else begin
      if (!init_done_q) begin
        since_scrub <= '0;
      end else if (scrub_taken) begin
        since_scrub <= 16'd1;
      end else if (since_scrub != '1) begin
        since_scrub <= since_scrub + 16'd1;
      end
      if (!sched_op_valid || op_taken) begin
        bus_wait <= '0;
      end else if (bus_wait != '1) begin
        bus_wait <= bus_wait + 4'd1;
      end
      if (scrub_taken) begin
        bus_stalled <= 1'b0;
      end else if (32'(bus_wait) >= BUS_WAIT) begin
        bus_stalled <= 1'b1;
      end
    end
  end

  // The timer keeps a fixed grid, so a SCRUB that went late is followed by
  // one that can come early by as much
  a_scrub_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_taken |-> 32'(since_scrub) + SCRUB_LATE >= JF_SHP_SCRUB_PERIOD);

  // Late only if the list left an op waiting on the bus
  a_scrub_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(since_scrub) <= JF_SHP_SCRUB_PERIOD + SCRUB_LATE || bus_stalled);

  // Grid of section 6.4, kept here from the end of initialization. A SCRUB
  // owed at a grid point is taken within SCRUB_LATE cycles of it, whatever
  // the mix of ops, unless the list left an op waiting on the bus.
  logic [15:0] grid_count;
  logic        grid_owed;
  logic [15:0] owed_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_count <= '0;
      grid_owed  <= 1'b0;
      owed_age   <= '0;
    end else if (init_done_q) begin
      grid_count <= (32'(grid_count) == JF_SHP_SCRUB_PERIOD - 1) ? '0 : grid_count + 16'd1;
      if (32'(grid_count) == JF_SHP_SCRUB_PERIOD - 1) begin
        grid_owed <= 1'b1;
        owed_age  <= '0;
      end else if (scrub_taken) begin
        grid_owed <= 1'b0;
      end else if (grid_owed && owed_age != '1) begin
        owed_age <= owed_age + 16'd1;
      end
    end
  end

  a_scrub_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_owed |-> 32'(owed_age) <= SCRUB_LATE || bus_stalled);

endmodule

bind jf_shp_sched jf_shp_sched_chk u_sched_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done_q         (init_done_q),
    .regs_pause          (regs_pause),
    .pace_ins_valid      (pace_ins_valid),
    .pace_ins_kind       (pace_ins_kind),
    .pieo_op_ready       (pieo_op_ready),
    .sched_op_valid      (sched_op_valid),
    .sched_op_kind       (sched_op_kind),
    .sched_op_entry      (sched_op_entry),
    .sched_ha_room       (sched_ha_room),
    .ha_fifo_write       (ha_fifo_write),
    .ha_fifo_read        (ha_fifo_read),
    .ha_fifo_empty       (ha_fifo_empty),
    .ha_fifo_level       (ha_fifo_level),
    .ha_head_valid_q     (ha_head_valid_q),
    .ri_fifo_write       (ri_fifo_write),
    .ri_fifo_read        (ri_fifo_read),
    .ri_fifo_empty       (ri_fifo_empty),
    .ri_fifo_level_unused(ri_fifo_level_unused),
    .ri_head_valid_q     (ri_head_valid_q),
    .out_credit_q        (out_credit_q),
    .ri_credit_q         (ri_credit_q),
    .load_extract        (load_extract),
    .load_insert         (load_insert),
    .load_scrub          (load_scrub),
    .drop_insert         (drop_insert),
    .op_free             (op_free),
    .extract_ready       (extract_ready),
    .ha_cand_valid       (ha_cand_valid),
    .ri_cand_valid       (ri_cand_valid),
    .ha_take             (ha_take),
    .ri_take             (ri_take)
);
