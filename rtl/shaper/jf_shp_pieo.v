// ============================================================================
// jf_shp_pieo.v : PIEO list of the shaper
// ============================================================================

module jf_shp_pieo (
    clk,
    rst_n,
    time_ns,
    sched_op_valid,
    sched_op_kind,
    sched_op_entry,
    flush_slot_valid,
    flush_slot_queue,
    flush_slot_gen,
    pieo_op_ready,
    pieo_any_elig,
    pieo_pop_warn,
    pieo_ext_valid,
    pieo_ext_found,
    pieo_ext_entry,
    pieo_ext_time,
    pieo_ev_valid,
    pieo_ev_seen,
    pieo_ev_pass_start,
    pieo_ev_pass_end,
    pieo_ev_removed,
    pieo_count
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // verilog_format: off
  localparam integer N      = JF_SHP_ROWS;
  localparam integer E      = JF_SHP_ROW_ENTRIES;
  localparam integer EW     = JF_SHP_ENT_W;
  localparam integer XW     = JF_SHP_ROW_W;
  localparam integer RW     = JF_SHP_ROW_AW;
  localparam integer CW     = JF_SHP_ROW_COUNT_W;
  localparam integer PW     = JF_SHP_POS_W;
  localparam integer TW     = JF_SHP_ETIME_W;
  localparam integer KW     = JF_SHP_RANK_W;
  localparam integer QW     = JF_SHP_QUEUE_AW;
  localparam integer GW     = JF_SHP_GEN_W;
  localparam integer SL     = JF_SHP_FLUSH_SLOTS;
  localparam integer LW     = JF_SHP_QCOUNT_W;
  localparam integer OW     = JF_SHP_OP_W;
  localparam integer RANK   = JF_SHP_ENT_RANK_LSB;
  localparam integer ELIG   = JF_SHP_ENT_ELIG_LSB;
  localparam integer LAG    = JF_SHP_LAG_BIT;
  localparam integer WAIT_W = 2;
  localparam integer LAST_INDEX = N - 1;
  localparam integer WAIT_COUNT = JF_SHP_OP_INTERVAL - 2;
  // verilog_format: on

  localparam [RW-1:0] LAST_ROW = LAST_INDEX[RW-1:0];
  localparam [WAIT_W-1:0] OP_WAIT = WAIT_COUNT[WAIT_W-1:0];
  localparam [TW-1:0] LAG_SPAN = 1 << LAG;
  localparam [E-1:0] LAST_ENTRY = 1 << (E - 1);
  localparam [N-1:0] FIRST_POS = 1;

  // verilog_format: off
  input  wire              clk;
  input  wire              rst_n;
  input  wire [TW-1:0]     time_ns;
  input  wire              sched_op_valid;
  input  wire [OW-1:0]     sched_op_kind;
  input  wire [EW-1:0]     sched_op_entry;
  input  wire [SL-1:0]     flush_slot_valid;
  input  wire [SL*QW-1:0]  flush_slot_queue;
  input  wire [SL*GW-1:0]  flush_slot_gen;
  output wire              pieo_op_ready;
  output wire              pieo_any_elig;
  output wire              pieo_pop_warn;
  output wire              pieo_ext_valid;
  output wire              pieo_ext_found;
  output wire [EW-1:0]     pieo_ext_entry;
  output wire [TW-1:0]     pieo_ext_time;
  output wire              pieo_ev_valid;
  output wire [SL-1:0]     pieo_ev_seen;
  output wire              pieo_ev_pass_start;
  output wire              pieo_ev_pass_end;
  output wire              pieo_ev_removed;
  output wire [LW-1:0]     pieo_count;
  // verilog_format: on

  // Bit i set when a bit below i is set, in log depth
  function [E-1:0] below_e;
    input [E-1:0] bits;
    integer step;
    begin
      below_e = bits << 1;
      for (step = 1; step < E; step = step * 2) begin
        below_e = below_e | (below_e << step);
      end
    end
  endfunction

  // ==========================================================================
  // Op intake
  // ==========================================================================

  reg               op_ready_q;
  reg  [WAIT_W-1:0] op_wait_q;
  reg  [    TW-1:0] time_q;
  reg  [    RW-1:0] scrub_row_q;
  reg               scrub_again_q;
  reg               valid_s1;
  reg               valid_s2;
  reg               valid_s3;
  reg               valid_s4;
  reg               valid_s5;
  reg               valid_s6;
  reg  [    OW-1:0] kind_s1;
  reg  [    TW-1:0] time_s1;
  reg  [    RW-1:0] scrub_row_s1;
  reg               pass_start_s1;
  reg  [    EW-1:0] entry_x_s1;

  wire              op_take = sched_op_valid && op_ready_q;
  wire              op_scrub = sched_op_kind == JF_SHP_OP_SCRUB;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready_q    <= 1'b0;
      op_wait_q     <= {WAIT_W{1'b0}};
      time_q        <= {TW{1'b0}};
      valid_s1      <= 1'b0;
      valid_s2      <= 1'b0;
      valid_s3      <= 1'b0;
      valid_s4      <= 1'b0;
      valid_s5      <= 1'b0;
      valid_s6      <= 1'b0;
      kind_s1       <= JF_SHP_OP_NONE;
      time_s1       <= {TW{1'b0}};
      scrub_row_s1  <= {RW{1'b0}};
      pass_start_s1 <= 1'b0;
    end else begin
      op_ready_q <= !op_take && (op_wait_q == {WAIT_W{1'b0}});
      if (op_take) begin
        op_wait_q <= OP_WAIT;
      end else if (op_wait_q != {WAIT_W{1'b0}}) begin
        op_wait_q <= op_wait_q - 1'b1;
      end
      time_q   <= time_ns;
      valid_s1 <= op_take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      if (op_take) begin
        kind_s1       <= sched_op_kind;
        time_s1       <= time_q;
        scrub_row_s1  <= scrub_row_q;
        pass_start_s1 <= op_scrub && (scrub_row_q == {RW{1'b0}}) && !scrub_again_q;
      end
    end
  end

  always @(posedge clk) begin
    if (op_take) begin
      entry_x_s1 <= sched_op_entry;
    end
  end

  assign pieo_op_ready = op_ready_q;

  // ==========================================================================
  // Pointer array and S0 select
  // ==========================================================================

  wire [ N-1:0] tgt_s1;
  wire          found_s1;
  wire          empty_s1;
  wire          has_next_s1;
  wire          has_prev_s1;
  wire [RW-1:0] row_tgt_s1;
  wire [RW-1:0] row_next_s1;
  wire [RW-1:0] row_prev_s1;
  wire [CW-1:0] count_tgt_s1;
  wire [CW-1:0] count_next_s1;
  wire [CW-1:0] count_prev_s1;
  wire [TW-1:0] peek_time;
  wire [ N-1:0] upd_a_sel;
  wire [ N-1:0] upd_b_sel;
  wire [ N-1:0] upd_ins;
  wire [ N-1:0] upd_del;
  wire [ N-1:0] land_a_sel;
  wire [ N-1:0] land_b_sel;
  wire [ N-1:0] peek_sel;
  wire [RW-1:0] row_a_new;
  wire [CW-1:0] count_a_new;
  wire [KW-1:0] rank_a_new;
  wire          left_a_new;
  wire [RW-1:0] row_b_new;
  wire [CW-1:0] count_b_new;
  wire [KW-1:0] rank_b_new;
  wire          left_b_new;
  wire [TW-1:0] min_a_s6;
  reg  [TW-1:0] min_b_s5;

  jf_shp_pieo_ptr u_ptr (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_t       (time_q),
      .op_take      (op_take),
      .op_kind      (sched_op_kind),
      .op_rank      (sched_op_entry[RANK+:KW]),
      .scrub_row    (scrub_row_q),
      .upd_a_sel    (upd_a_sel),
      .upd_a_row    (row_a_new),
      .upd_a_count  (count_a_new),
      .upd_a_rank   (rank_a_new),
      .upd_a_left   (left_a_new),
      .upd_b_sel    (upd_b_sel),
      .upd_b_row    (row_b_new),
      .upd_b_count  (count_b_new),
      .upd_b_rank   (rank_b_new),
      .upd_b_left   (left_b_new),
      .upd_ins      (upd_ins),
      .upd_del      (upd_del),
      .land_a_sel   (land_a_sel),
      .land_a_time  (min_a_s6),
      .land_b_sel   (land_b_sel),
      .land_b_time  (min_b_s5),
      .peek_sel     (peek_sel),
      .peek_time    (peek_time),
      .tgt_s1       (tgt_s1),
      .found_s1     (found_s1),
      .empty_s1     (empty_s1),
      .has_next_s1  (has_next_s1),
      .has_prev_s1  (has_prev_s1),
      .row_tgt_s1   (row_tgt_s1),
      .row_next_s1  (row_next_s1),
      .row_prev_s1  (row_prev_s1),
      .count_tgt_s1 (count_tgt_s1),
      .count_next_s1(count_next_s1),
      .count_prev_s1(count_prev_s1),
      .any_elig     (pieo_any_elig)
  );

  // ==========================================================================
  // S1 and S2: row reads and row A compares
  // ==========================================================================

  wire            is_insert_s1 = kind_s1 == JF_SHP_OP_INSERT;
  wire            is_extract_s1 = kind_s1 == JF_SHP_OP_EXTRACT;
  wire            is_scrub_s1 = kind_s1 == JF_SHP_OP_SCRUB;
  wire [  TW-1:0] clamp_s1 = time_s1 - LAG_SPAN;

  reg  [   N-1:0] pool_q;

  wire            ins_empty_s2;
  wire            ins_plain_s2;
  wire            ins_pass_s2;
  wire            ins_new_s2;
  wire            remove_op_s2;
  wire            merge_next_ok_s2;
  wire            merge_prev_ok_s2;
  wire            use_next_s2;
  wire            read_b_s2;
  wire [  RW-1:0] row_b_s2;
  wire [  CW-1:0] count_b_s2;
  wire [   N-1:0] pool_pick_s2;
  wire [  RW-1:0] pool_row_s2;
  wire [   E-1:0] a_valid_s2;
  wire [   E-1:0] b_valid_s2;
  wire            x_elig_s2;
  wire [  SL-1:0] x_match_s2;
  wire [  EW-1:0] entry_x_s2;
  wire [  XW-1:0] row_a_s3;
  wire [   E-1:0] elig_a_s3;
  wire [E*SL-1:0] match_a_s3;
  wire [   E-1:0] keep_a_s3;
  wire [  XW-1:0] ram_rd_data;

  jf_shp_pieo_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_s1        (valid_s1),
      .valid_s2        (valid_s2),
      .kind_s1         (kind_s1),
      .found_s1        (found_s1),
      .empty_s1        (empty_s1),
      .has_next_s1     (has_next_s1),
      .has_prev_s1     (has_prev_s1),
      .row_next_s1     (row_next_s1),
      .row_prev_s1     (row_prev_s1),
      .count_tgt_s1    (count_tgt_s1),
      .count_next_s1   (count_next_s1),
      .count_prev_s1   (count_prev_s1),
      .entry_x_s1      (entry_x_s1),
      .time_s1         (time_s1),
      .clamp_s1        (clamp_s1),
      .pool            (pool_q),
      .flush_slot_valid(flush_slot_valid),
      .flush_slot_queue(flush_slot_queue),
      .flush_slot_gen  (flush_slot_gen),
      .ram_rd_data     (ram_rd_data),
      .ins_empty_s2    (ins_empty_s2),
      .ins_plain_s2    (ins_plain_s2),
      .ins_pass_s2     (ins_pass_s2),
      .ins_new_s2      (ins_new_s2),
      .remove_op_s2    (remove_op_s2),
      .merge_next_ok_s2(merge_next_ok_s2),
      .merge_prev_ok_s2(merge_prev_ok_s2),
      .use_next_s2     (use_next_s2),
      .read_b_s2       (read_b_s2),
      .row_b_s2        (row_b_s2),
      .count_b_s2      (count_b_s2),
      .pool_pick_s2    (pool_pick_s2),
      .pool_row_s2     (pool_row_s2),
      .a_valid_s2      (a_valid_s2),
      .b_valid_s2      (b_valid_s2),
      .x_elig_s2       (x_elig_s2),
      .x_match_s2      (x_match_s2),
      .entry_x_s2      (entry_x_s2),
      .row_a_s3        (row_a_s3),
      .elig_a_s3       (elig_a_s3),
      .match_a_s3      (match_a_s3),
      .keep_a_s3       (keep_a_s3)
  );

  reg pop_warn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_warn_q <= 1'b0;
    end else begin
      pop_warn_q <= valid_s1 && is_extract_s1 && found_s1;
    end
  end

  assign pieo_pop_warn = pop_warn_q;

  // ==========================================================================
  // S3: positions, summaries and pointer-array update
  // ==========================================================================

  // Row B stays on the RAM output until the next op reads in its S1
  wire [XW-1:0] row_b_s3 = ram_rd_data;
  wire [E-1:0] elig_b_s3;
  wire [E-1:0] lag_b_s3;
  wire [E*SL-1:0] match_b_s3;

  jf_shp_pieo_scan u_scan_b (
      .time_t    (time_s1),
      .row_data  (row_b_s3),
      .row_valid (b_valid_s2),
      .slot_valid(flush_slot_valid),
      .slot_queue(flush_slot_queue),
      .slot_gen  (flush_slot_gen),
      .elig      (elig_b_s3),
      .lag       (lag_b_s3),
      .match     (match_b_s3)
  );

  genvar i;
  genvar s;

  // Removal position: first eligible entry, or first flushed entry
  wire [E-1:0] first_elig = elig_a_s3 & ~below_e(elig_a_s3);
  wire [E-1:0] match_any;
  wire [E-1:0] first_flush = match_any & ~below_e(match_any);
  wire [E-1:0] remove_at = !remove_op_s2 ? {E{1'b0}} : is_extract_s1 ? first_elig : first_flush;
  wire removed = |remove_at;

  wire drop = removed && (count_tgt_s1 == {{(CW - 1) {1'b0}}, 1'b1});
  wire merge_next = removed && !drop && merge_next_ok_s2;
  wire merge_prev = removed && !drop && merge_prev_ok_s2;
  wire merge = merge_next || merge_prev;
  wire ins_full = ins_pass_s2 || ins_new_s2;
  wire pass_x = ins_full && keep_a_s3[E-1];
  wire x_stays = is_insert_s1 && !pass_x;

  // A flushed last entry of a full target is dropped instead of passed on,
  // so a flushed entry never moves into a row that the pass has visited
  wire stale_last = ins_full && !pass_x && match_any[E-1];
  wire ins_pass = ins_pass_s2 && !stale_last;
  wire ins_new = ins_new_s2 && !stale_last;

  wire write_a = (is_insert_s1 || remove_op_s2) && !drop;
  wire write_b = ins_pass || ins_new;
  wire any_b = |elig_b_s3;
  wire [E-1:0] lost = removed ? remove_at : (ins_full && !pass_x) ? LAST_ENTRY : {E{1'b0}};

  // Flush slots seen in the rows written
  wire [SL-1:0] seen_kept;
  wire [SL-1:0] seen_last;
  wire [SL-1:0] seen_b;

  generate
    for (i = 0; i < E; i = i + 1) begin : g_match_any
      assign match_any[i] = |match_a_s3[i*SL+:SL];
    end
    for (s = 0; s < SL; s = s + 1) begin : g_seen
      wire [E-1:0] column_a;
      wire [E-1:0] column_b;
      for (i = 0; i < E; i = i + 1) begin : g_column
        assign column_a[i] = match_a_s3[i*SL+s];
        assign column_b[i] = match_b_s3[i*SL+s];
      end
      assign seen_kept[s] = |(column_a & ~lost);
      assign seen_last[s] = column_a[E-1];
      assign seen_b[s]    = |column_b;
    end
  endgenerate


  // Summary of the main row
  wire [EW-1:0] passed = pass_x ? entry_x_s2 : row_a_s3[XW-EW+:EW];
  wire [KW-1:0] passed_rank = passed[RANK+:KW];
  wire [TW-1:0] passed_time = passed[ELIG+:TW];
  wire passed_elig = pass_x ? x_elig_s2 : elig_a_s3[E-1];
  wire [KW-1:0] first_rank_a = row_a_s3[RANK+:KW];
  wire [KW-1:0] second_rank_a = row_a_s3[EW+RANK+:KW];
  wire [KW-1:0] first_rank_b = row_b_s3[RANK+:KW];

  reg [CW-1:0] count_a_sum;
  always @* begin
    if (ins_plain_s2 || ins_empty_s2) begin
      count_a_sum = count_tgt_s1 + 1'b1;
    end else if (merge) begin
      count_a_sum = count_tgt_s1 - 1'b1 + count_b_s2;
    end else if (removed) begin
      count_a_sum = count_tgt_s1 - 1'b1;
    end else begin
      count_a_sum = count_tgt_s1;
    end
  end

  // A merged sublist keeps the higher of its two rows, so that merges move
  // flushed entries only towards rows that the pass has still to visit
  wire b_row_higher = row_b_s2 > row_tgt_s1;
  wire [RW-1:0] row_freed = (merge && !b_row_higher) ? row_b_s2 : row_tgt_s1;

  assign row_a_new = (merge && b_row_higher) ? row_b_s2 : ins_empty_s2 ? pool_row_s2 : row_tgt_s1;
  assign count_a_new = count_a_sum;
  assign rank_a_new = is_insert_s1 ? (keep_a_s3[0] ? first_rank_a : entry_x_s2[RANK+:KW]) :
      merge_prev ? first_rank_b : remove_at[0] ? second_rank_a : first_rank_a;
  assign left_a_new = (|(elig_a_s3 & ~lost)) || (x_stays && x_elig_s2) || (merge && any_b);

  // Summary of the pass-on row
  assign row_b_new = ins_new ? pool_row_s2 : row_b_s2;
  assign count_b_new = ins_pass ? count_b_s2 + 1'b1 : {{(CW - 1) {1'b0}}, 1'b1};
  assign rank_b_new = passed_rank;
  assign left_b_new = passed_elig || (ins_pass && any_b);

  // A SCRUB that leaves a flushed entry in its row keeps the SCRUB
  // pointer, so the next SCRUB takes the same row again
  wire more_flush = |(match_any & ~first_flush);
  wire scrub_again = is_scrub_s1 && (merge ? (row_a_new == scrub_row_s1) && (more_flush || (|seen_b)) :
      more_flush);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_row_q   <= {RW{1'b0}};
      scrub_again_q <= 1'b0;
    end else if (valid_s3 && is_scrub_s1) begin
      scrub_row_q   <= scrub_again ? scrub_row_q : scrub_row_q + 1'b1;
      scrub_again_q <= scrub_again;
    end
  end

  // Flushed entries are reported only in rows that the pass has already
  // visited. A flushed entry in any other row is met later in the pass.
  wire visited_a = (row_a_new < scrub_row_s1) ||
      (is_scrub_s1 && !scrub_again && (row_a_new == scrub_row_s1));
  wire visited_b = row_b_new < scrub_row_s1;
  wire [SL-1:0] seen_to_a = seen_kept | ({SL{x_stays}} & x_match_s2) | ({SL{merge}} & seen_b);
  wire [SL-1:0] seen_to_b = (pass_x ? x_match_s2 : seen_last) | ({SL{ins_pass}} & seen_b);
  wire [SL-1:0] seen = ({SL{write_a && visited_a}} & seen_to_a) |
      ({SL{write_b && visited_b}} & seen_to_b);

  // Positions, after the shift of a new or dropped sublist
  wire [N-1:0] next_sel = tgt_s1 << 1;
  wire [N-1:0] prev_sel = tgt_s1 >> 1;

  assign upd_a_sel = !(valid_s3 && write_a) ? {N{1'b0}} : merge_prev ? prev_sel : tgt_s1;
  assign upd_b_sel = !(valid_s3 && write_b) ? {N{1'b0}} : next_sel;
  assign upd_ins = !valid_s3 ? {N{1'b0}} : ins_new ? next_sel :
      ins_empty_s2 ? FIRST_POS : {N{1'b0}};
  assign upd_del = !valid_s3 ? {N{1'b0}} : merge_next ? next_sel :
      (merge_prev || drop) ? tgt_s1 : {N{1'b0}};
  assign peek_sel = use_next_s2 ? next_sel : prev_sel;

  // Smallest time of row B, clamped like its entries
  wire [TW-1:0] peek_past = time_s1 - peek_time;
  wire peek_lag = !peek_past[TW-1] && (|peek_past[TW-2:LAG]);
  wire [TW-1:0] peek_clamped = peek_lag ? clamp_s1 : peek_time;

  // Pool and list count
  reg [LW-1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q  <= {N{1'b1}};
      count_q <= {LW{1'b0}};
    end else if (valid_s3) begin
      if (ins_new || ins_empty_s2) begin
        pool_q <= pool_q & ~pool_pick_s2;
      end else if (merge || drop) begin
        pool_q <= pool_q | (FIRST_POS << row_freed);
      end
      if (is_insert_s1 && !stale_last) begin
        count_q <= count_q + 1'b1;
      end else if (removed) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign pieo_count = count_q;

  // ==========================================================================
  // S3: controls of the write data and the time tree
  // ==========================================================================

  wire [E-1:0] keep_below_removal = ~(remove_at | below_e(remove_at));
  wire [E-1:0] new_at = ~keep_a_s3 & {keep_a_s3[E-2:0], 1'b1};
  wire [E-1:0] new_slot = ~a_valid_s2 & {a_valid_s2[E-2:0], 1'b1};
  wire [PW-1:0] shift = merge_next ? count_tgt_s1[PW-1:0] - 1'b1 : count_b_s2[PW-1:0];
  wire [E-1:0] shift_at = {{(E - 1) {1'b0}}, 1'b1} << shift;
  wire [E-1:0] first_part = merge ? ~(shift_at | below_e(shift_at)) : {E{1'b1}};

  // The substituted leaf stands for the new entry, or for the whole merged
  // neighbour by its clamped smallest time
  wire [E-1:0] sub_at = (ins_plain_s2 || ins_empty_s2) ? new_slot :
      (ins_full && !pass_x) ? LAST_ENTRY : merge ? remove_at : {E{1'b0}};
  wire [TW-1:0] sub_time = merge ? peek_clamped : entry_x_s2[ELIG+:TW];
  wire [E-1:0] leaf_valid = (a_valid_s2 & ~remove_at) | sub_at;
  wire [E*TW-1:0] leaf_time;

  generate
    for (i = 0; i < E; i = i + 1) begin : g_leaf
      assign leaf_time[i*TW+:TW] = sub_at[i] ? sub_time : row_a_s3[i*EW+ELIG+:TW];
    end
  endgenerate

  reg [E-1:0] a_keep_s4;
  reg [E-1:0] a_up_s4;
  reg [E-1:0] a_down_s4;
  reg [E-1:0] a_new_s4;
  reg b_first_s4;
  reg [E-1:0] first_part_s4;
  reg [PW-1:0] shift_s4;
  reg [E-1:0] lag_b_s4;
  reg write_a_s4;
  reg [RW-1:0] row_a_s4;
  reg [N-1:0] land_a_s4;
  reg [N-1:0] land_b_s4;
  reg ins_pass_s4;
  reg [TW-1:0] passed_time_s4;
  reg [TW-1:0] peek_time_s4;
  reg [E*TW-1:0] leaf_time_s4;
  reg [E-1:0] leaf_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_keep_s4     <= {E{1'b0}};
      a_up_s4       <= {E{1'b0}};
      a_down_s4     <= {E{1'b0}};
      a_new_s4      <= {E{1'b0}};
      b_first_s4    <= 1'b0;
      first_part_s4 <= {E{1'b0}};
      shift_s4      <= {PW{1'b0}};
      lag_b_s4      <= {E{1'b0}};
      write_a_s4    <= 1'b0;
      row_a_s4      <= {RW{1'b0}};
      land_a_s4     <= {N{1'b0}};
      land_b_s4     <= {N{1'b0}};
      ins_pass_s4   <= 1'b0;
    end else if (valid_s3) begin
      if (is_insert_s1) begin
        a_keep_s4 <= keep_a_s3;
        a_up_s4   <= {E{1'b0}};
        a_down_s4 <= ~keep_a_s3 & ~new_at;
        a_new_s4  <= new_at;
      end else if (removed) begin
        a_keep_s4 <= keep_below_removal;
        a_up_s4   <= ~keep_below_removal;
        a_down_s4 <= {E{1'b0}};
        a_new_s4  <= {E{1'b0}};
      end else begin
        a_keep_s4 <= {E{1'b1}};
        a_up_s4   <= {E{1'b0}};
        a_down_s4 <= {E{1'b0}};
        a_new_s4  <= {E{1'b0}};
      end
      b_first_s4    <= merge_prev;
      first_part_s4 <= first_part;
      shift_s4      <= shift;
      lag_b_s4      <= lag_b_s3;
      write_a_s4    <= write_a;
      row_a_s4      <= row_a_new;
      land_a_s4     <= upd_a_sel;
      land_b_s4     <= upd_b_sel;
      ins_pass_s4   <= ins_pass;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      passed_time_s4 <= passed_time;
      peek_time_s4   <= peek_clamped;
      leaf_time_s4   <= leaf_time;
      leaf_valid_s4  <= leaf_valid;
    end
  end

  // ==========================================================================
  // S3 and S4: write data
  // ==========================================================================

  // Row that receives the passed-on entry, in front of row B's entries
  wire [XW-1:0] row_pass;

  assign row_pass[EW-1:0] = passed;

  generate
    for (i = 1; i < E; i = i + 1) begin : g_row_pass
      wire [EW-1:0] entry = row_b_s3[(i-1)*EW+:EW];
      assign row_pass[i*EW+:EW] = {
        entry[EW-1:ELIG+TW], lag_b_s3[i-1] ? clamp_s1 : entry[ELIG+:TW], entry[ELIG-1:0]
      };
    end
  endgenerate

  // Row after the insert, the removal or the merge
  wire [XW-1:0] row_main;

  jf_shp_pieo_build u_build (
      .row_a     (row_a_s3),
      .entry_x   (entry_x_s2),
      .row_b     (row_b_s3),
      .lag_b     (lag_b_s4),
      .clamp_time(clamp_s1),
      .a_keep    (a_keep_s4),
      .a_up      (a_up_s4),
      .a_down    (a_down_s4),
      .a_new     (a_new_s4),
      .b_first   (b_first_s4),
      .first_part(first_part_s4),
      .shift     (shift_s4),
      .row_main  (row_main)
  );

  // Smallest time of the row that receives the passed-on entry
  wire [TW-1:0] peek_ahead = passed_time_s4 - peek_time_s4;
  wire [TW-1:0] min_b_s4 = (ins_pass_s4 && !peek_ahead[TW-1]) ? peek_time_s4 : passed_time_s4;

  always @(posedge clk) begin
    if (valid_s4) begin
      min_b_s5 <= min_b_s4;
    end
  end

  // ==========================================================================
  // Sublist RAM
  // ==========================================================================

  // Row A is read in S1 and row B in S2. An op writes its pass-on row in S3
  // and its main row in S4, so both land before the next op reads in its
  // S1 and no read needs a bypass.
  wire          ram_rd_en = valid_s1 || (valid_s2 && read_b_s2);
  wire [RW-1:0] ram_rd_row = valid_s2 ? row_b_s2 : row_tgt_s1;
  wire          ram_wr_en = (valid_s3 && write_b) || (valid_s4 && write_a_s4);
  wire [RW-1:0] ram_wr_row = valid_s4 ? row_a_s4 : row_b_new;
  wire [XW-1:0] ram_wr_data = valid_s4 ? row_main : row_pass;

  jf_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (XW),
      .ADDR_W(RW)
  ) u_rows (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_row),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_row),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // S4 to S6: smallest eligibility time
  // ==========================================================================

  jf_shp_pieo_emin u_emin (
      .clk       (clk),
      .leaf_time (leaf_time_s4),
      .leaf_valid(leaf_valid_s4),
      .min_time  (min_a_s6)
  );

  assign land_a_sel = valid_s6 ? land_a_s4 : {N{1'b0}};
  assign land_b_sel = valid_s6 ? land_b_s4 : {N{1'b0}};

  // ==========================================================================
  // Results and events, in S4
  // ==========================================================================

  wire [EW-1:0] taken_entry;

  jf_or_mux #(
      .WIDTH(EW),
      .WAYS (E)
  ) u_taken_mux (
      .in_data (row_a_s3),
      .select  (first_elig),
      .out_data(taken_entry)
  );

  reg          ext_valid_q;
  reg          ext_found_q;
  reg [EW-1:0] ext_entry_q;
  reg [TW-1:0] ext_time_q;
  reg          ev_valid_q;
  reg [SL-1:0] ev_seen_q;
  reg          ev_pass_start_q;
  reg          ev_pass_end_q;
  reg          ev_removed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_q     <= 1'b0;
      ext_found_q     <= 1'b0;
      ext_entry_q     <= {EW{1'b0}};
      ext_time_q      <= {TW{1'b0}};
      ev_valid_q      <= 1'b0;
      ev_seen_q       <= {SL{1'b0}};
      ev_pass_start_q <= 1'b0;
      ev_pass_end_q   <= 1'b0;
      ev_removed_q    <= 1'b0;
    end else begin
      ext_valid_q     <= valid_s3 && is_extract_s1;
      ext_found_q     <= valid_s3 && is_extract_s1 && removed;
      ev_valid_q      <= valid_s3;
      ev_seen_q       <= valid_s3 ? seen : {SL{1'b0}};
      ev_pass_start_q <= valid_s3 && pass_start_s1;
      ev_pass_end_q   <= valid_s3 && is_scrub_s1 && (scrub_row_s1 == LAST_ROW) && !scrub_again;
      ev_removed_q    <= valid_s3 && ((is_scrub_s1 && removed) || stale_last);
      if (valid_s3 && is_extract_s1) begin
        ext_entry_q <= taken_entry;
        ext_time_q  <= time_s1;
      end
    end
  end

  assign pieo_ext_valid     = ext_valid_q;
  assign pieo_ext_found     = ext_found_q;
  assign pieo_ext_entry     = ext_entry_q;
  assign pieo_ext_time      = ext_time_q;
  assign pieo_ev_valid      = ev_valid_q;
  assign pieo_ev_seen       = ev_seen_q;
  assign pieo_ev_pass_start = ev_pass_start_q;
  assign pieo_ev_pass_end   = ev_pass_end_q;
  assign pieo_ev_removed    = ev_removed_q;

endmodule
