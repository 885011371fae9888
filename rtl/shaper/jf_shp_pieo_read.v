// ============================================================================
// jf_shp_pieo_read.v : PIEO row reads and row A compares
// ============================================================================

module jf_shp_pieo_read (
    clk,
    rst_n,
    valid_s1,
    valid_s2,
    kind_s1,
    found_s1,
    empty_s1,
    has_next_s1,
    has_prev_s1,
    row_next_s1,
    row_prev_s1,
    count_tgt_s1,
    count_next_s1,
    count_prev_s1,
    entry_x_s1,
    time_s1,
    clamp_s1,
    pool,
    flush_slot_valid,
    flush_slot_queue,
    flush_slot_gen,
    ram_rd_data,
    ins_empty_s2,
    ins_plain_s2,
    ins_pass_s2,
    ins_new_s2,
    remove_op_s2,
    merge_next_ok_s2,
    merge_prev_ok_s2,
    use_next_s2,
    read_b_s2,
    row_b_s2,
    count_b_s2,
    pool_pick_s2,
    pool_row_s2,
    a_valid_s2,
    b_valid_s2,
    x_elig_s2,
    x_match_s2,
    entry_x_s2,
    row_a_s3,
    elig_a_s3,
    match_a_s3,
    keep_a_s3
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer N    = JF_SHP_ROWS;
  localparam integer E    = JF_SHP_ROW_ENTRIES;
  localparam integer EW   = JF_SHP_ENT_W;
  localparam integer XW   = JF_SHP_ROW_W;
  localparam integer RW   = JF_SHP_ROW_AW;
  localparam integer CW   = JF_SHP_ROW_COUNT_W;
  localparam integer TW   = JF_SHP_ETIME_W;
  localparam integer KW   = JF_SHP_RANK_W;
  localparam integer QW   = JF_SHP_QUEUE_AW;
  localparam integer GW   = JF_SHP_GEN_W;
  localparam integer SL   = JF_SHP_FLUSH_SLOTS;
  localparam integer OW   = JF_SHP_OP_W;
  localparam integer RANK = JF_SHP_ENT_RANK_LSB;
  localparam integer ELIG = JF_SHP_ENT_ELIG_LSB;
  localparam integer GEN  = JF_SHP_ENT_GEN_LSB;
  localparam integer LAG  = JF_SHP_LAG_BIT;
  localparam integer PAIR_LIMIT = E + 1;
  // verilog_format: on

  localparam [CW-1:0] FULL = E[CW-1:0];
  localparam [CW:0] PAIR_MAX = PAIR_LIMIT[CW:0];

  // verilog_format: off
  input  wire              clk;
  input  wire              rst_n;
  input  wire              valid_s1;
  input  wire              valid_s2;
  input  wire [OW-1:0]     kind_s1;
  input  wire              found_s1;
  input  wire              empty_s1;
  input  wire              has_next_s1;
  input  wire              has_prev_s1;
  input  wire [RW-1:0]     row_next_s1;
  input  wire [RW-1:0]     row_prev_s1;
  input  wire [CW-1:0]     count_tgt_s1;
  input  wire [CW-1:0]     count_next_s1;
  input  wire [CW-1:0]     count_prev_s1;
  input  wire [EW-1:0]     entry_x_s1;
  input  wire [TW-1:0]     time_s1;
  input  wire [TW-1:0]     clamp_s1;
  input  wire [N-1:0]      pool;
  input  wire [SL-1:0]     flush_slot_valid;
  input  wire [SL*QW-1:0]  flush_slot_queue;
  input  wire [SL*GW-1:0]  flush_slot_gen;
  input  wire [XW-1:0]     ram_rd_data;
  output reg               ins_empty_s2;
  output reg               ins_plain_s2;
  output reg               ins_pass_s2;
  output reg               ins_new_s2;
  output reg               remove_op_s2;
  output reg               merge_next_ok_s2;
  output reg               merge_prev_ok_s2;
  output reg               use_next_s2;
  output reg               read_b_s2;
  output reg  [RW-1:0]     row_b_s2;
  output reg  [CW-1:0]     count_b_s2;
  output reg  [N-1:0]      pool_pick_s2;
  output reg  [RW-1:0]     pool_row_s2;
  output reg  [E-1:0]      a_valid_s2;
  output reg  [E-1:0]      b_valid_s2;
  output reg               x_elig_s2;
  output reg  [SL-1:0]     x_match_s2;
  output reg  [EW-1:0]     entry_x_s2;
  output reg  [XW-1:0]     row_a_s3;
  output reg  [E-1:0]      elig_a_s3;
  output reg  [E*SL-1:0]   match_a_s3;
  output reg  [E-1:0]      keep_a_s3;
  // verilog_format: on

  // Bit i set when a bit below i is set, in log depth
  function [N-1:0] below_n;
    input [N-1:0] bits;
    integer step;
    begin
      below_n = bits << 1;
      for (step = 1; step < N; step = step * 2) begin
        below_n = below_n | (below_n << step);
      end
    end
  endfunction

  function [RW-1:0] encode_n;
    input [N-1:0] onehot;
    integer pos;
    begin
      encode_n = {RW{1'b0}};
      for (pos = 0; pos < N; pos = pos + 1) begin
        encode_n = encode_n | ({RW{onehot[pos]}} & pos[RW-1:0]);
      end
    end
  endfunction

  // Entry with its eligibility time replaced
  function [EW-1:0] with_time;
    input [EW-1:0] entry;
    input [TW-1:0] value;
    begin
      with_time = entry;
      with_time[ELIG+:TW] = value;
    end
  endfunction

  // ==========================================================================
  // S1: neighbour, pool row, new entry
  // ==========================================================================

  wire is_insert_s1 = kind_s1 == JF_SHP_OP_INSERT;
  wire is_removal_s1 = (kind_s1 == JF_SHP_OP_EXTRACT) || (kind_s1 == JF_SHP_OP_SCRUB);
  wire remove_op_s1 = is_removal_s1 && found_s1;
  wire full_s1 = count_tgt_s1 == FULL;
  wire room_next_s1 = has_next_s1 && (count_next_s1 != FULL);
  wire [CW:0] pair_next_s1 = {1'b0, count_tgt_s1} + {1'b0, count_next_s1};
  wire [CW:0] pair_prev_s1 = {1'b0, count_prev_s1} + {1'b0, count_tgt_s1};

  // Before a removal every pair holds more than a row, so only a pair of
  // exactly one row plus one can merge. The next sublist is tried first.
  wire merge_next_ok_s1 = remove_op_s1 && has_next_s1 && (pair_next_s1 <= PAIR_MAX);
  wire merge_prev_ok_s1 = remove_op_s1 && !merge_next_ok_s1 && has_prev_s1 &&
      (pair_prev_s1 <= PAIR_MAX);

  wire ins_empty_s1 = is_insert_s1 && empty_s1;
  wire ins_plain_s1 = is_insert_s1 && !empty_s1 && !full_s1;
  wire ins_pass_s1 = is_insert_s1 && !empty_s1 && full_s1 && room_next_s1;
  wire ins_new_s1 = is_insert_s1 && !empty_s1 && full_s1 && !room_next_s1;
  wire use_next_s1 = ins_pass_s1 || merge_next_ok_s1;
  wire read_b_s1 = use_next_s1 || merge_prev_ok_s1;
  wire [CW-1:0] count_b_s1 = use_next_s1 ? count_next_s1 : count_prev_s1;

  wire [N-1:0] pool_pick = pool & ~below_n(pool);

  // New entry's compares
  wire [TW-1:0] x_time = entry_x_s1[ELIG+:TW];
  wire [TW-1:0] x_past = time_s1 - x_time;
  wire x_elig_s1 = !x_past[TW-1];
  wire x_lag_s1 = x_elig_s1 && (|x_past[TW-2:LAG]);
  wire [SL-1:0] x_match_s1;

  genvar i;
  genvar s;
  generate
    for (s = 0; s < SL; s = s + 1) begin : g_x_match
      assign x_match_s1[s] = flush_slot_valid[s] &&
          (entry_x_s1[JF_SHP_ENT_QUEUE_LSB+:QW] == flush_slot_queue[s*QW+:QW]) &&
          (entry_x_s1[GEN+:GW] == flush_slot_gen[s*GW+:GW]);
    end
  endgenerate

  wire [E-1:0] a_valid_s1;
  wire [E-1:0] b_valid_s1;

  generate
    for (i = 0; i < E; i = i + 1) begin : g_valid
      localparam [CW-1:0] POS = i;
      assign a_valid_s1[i] = count_tgt_s1 > POS;
      assign b_valid_s1[i] = count_b_s1 > POS;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_empty_s2     <= 1'b0;
      ins_plain_s2     <= 1'b0;
      ins_pass_s2      <= 1'b0;
      ins_new_s2       <= 1'b0;
      remove_op_s2     <= 1'b0;
      merge_next_ok_s2 <= 1'b0;
      merge_prev_ok_s2 <= 1'b0;
      use_next_s2      <= 1'b0;
      read_b_s2        <= 1'b0;
      row_b_s2         <= {RW{1'b0}};
      count_b_s2       <= {CW{1'b0}};
      pool_pick_s2     <= {N{1'b0}};
      pool_row_s2      <= {RW{1'b0}};
      a_valid_s2       <= {E{1'b0}};
      b_valid_s2       <= {E{1'b0}};
      x_elig_s2        <= 1'b0;
      x_match_s2       <= {SL{1'b0}};
    end else if (valid_s1) begin
      ins_empty_s2     <= ins_empty_s1;
      ins_plain_s2     <= ins_plain_s1;
      ins_pass_s2      <= ins_pass_s1;
      ins_new_s2       <= ins_new_s1;
      remove_op_s2     <= remove_op_s1;
      merge_next_ok_s2 <= merge_next_ok_s1;
      merge_prev_ok_s2 <= merge_prev_ok_s1;
      use_next_s2      <= use_next_s1;
      read_b_s2        <= read_b_s1;
      row_b_s2         <= use_next_s1 ? row_next_s1 : row_prev_s1;
      count_b_s2       <= count_b_s1;
      pool_pick_s2     <= pool_pick;
      pool_row_s2      <= encode_n(pool_pick);
      a_valid_s2       <= a_valid_s1;
      b_valid_s2       <= b_valid_s1;
      x_elig_s2        <= x_elig_s1;
      x_match_s2       <= x_match_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      entry_x_s2 <= with_time(entry_x_s1, x_lag_s1 ? clamp_s1 : x_time);
    end
  end

  // ==========================================================================
  // S2: row A compares
  // ==========================================================================

  wire [XW-1:0] row_a_s2 = ram_rd_data;
  wire [E-1:0] elig_a_s2;
  wire [E-1:0] lag_a_s2;
  wire [E*SL-1:0] match_a_s2;
  wire [E-1:0] keep_a_s2;
  wire [XW-1:0] row_a_clamped_s2;

  jf_shp_pieo_scan u_scan_a (
      .time_t    (time_s1),
      .row_data  (row_a_s2),
      .row_valid (a_valid_s2),
      .slot_valid(flush_slot_valid),
      .slot_queue(flush_slot_queue),
      .slot_gen  (flush_slot_gen),
      .elig      (elig_a_s2),
      .lag       (lag_a_s2),
      .match     (match_a_s2)
  );

  generate
    for (i = 0; i < E; i = i + 1) begin : g_row_a
      wire [EW-1:0] entry = row_a_s2[i*EW+:EW];
      assign keep_a_s2[i] = a_valid_s2[i] && (entry[RANK+:KW] <= entry_x_s1[RANK+:KW]);
      assign row_a_clamped_s2[i*EW+:EW] = with_time(
          entry, lag_a_s2[i] ? clamp_s1 : entry[ELIG+:TW]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_a_s3  <= {E{1'b0}};
      match_a_s3 <= {(E * SL) {1'b0}};
      keep_a_s3  <= {E{1'b0}};
    end else if (valid_s2) begin
      elig_a_s3  <= elig_a_s2;
      match_a_s3 <= match_a_s2;
      keep_a_s3  <= keep_a_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      row_a_s3 <= row_a_clamped_s2;
    end
  end

endmodule
