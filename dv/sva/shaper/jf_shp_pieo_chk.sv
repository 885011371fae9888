// ============================================================================
// jf_shp_pieo_chk.sv : PIEO list invariants and row checks
// ============================================================================

module jf_shp_pieo_chk (
    clk,
    rst_n,
    op_take,
    pieo_ext_valid,
    pieo_ext_found,
    pieo_ext_entry,
    pieo_ext_time,
    pieo_count,
    pa_used,
    pa_row,
    pa_count,
    pa_rank,
    pa_elig,
    pa_pending,
    pool,
    valid_s1,
    ins_new_s1,
    ins_empty_s1,
    time_s1,
    valid_s2,
    found_s1,
    tgt_s1,
    a_valid_s2,
    row_a_s2,
    valid_s3,
    read_b_s2,
    peek_sel,
    b_valid_s2,
    row_b_s3,
    remove_op_s2,
    is_extract_s1,
    removed,
    land_a_s4,
    land_b_s4,
    valid_s4,
    valid_s6,
    write_b,
    write_a_s4,
    row_b_new,
    count_b_new,
    rank_b_new,
    ram_wr_en,
    ram_wr_row,
    ram_wr_data,
    min_a_s6,
    min_b_s5
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam int N    = JF_SHP_ROWS;
  localparam int E    = JF_SHP_ROW_ENTRIES;
  localparam int EW   = JF_SHP_ENT_W;
  localparam int XW   = JF_SHP_ROW_W;
  localparam int RW   = JF_SHP_ROW_AW;
  localparam int CW   = JF_SHP_ROW_COUNT_W;
  localparam int TW   = JF_SHP_ETIME_W;
  localparam int KW   = JF_SHP_RANK_W;
  localparam int SW   = JF_SHP_SLOT_COUNT_W;
  localparam int LW   = JF_SHP_QCOUNT_W;
  localparam int RANK = JF_SHP_ENT_RANK_LSB;
  localparam int ELIG = JF_SHP_ENT_ELIG_LSB;

  input logic              clk;
  input logic              rst_n;
  input logic              op_take;
  input logic              pieo_ext_valid;
  input logic              pieo_ext_found;
  input logic [EW-1:0]     pieo_ext_entry;
  input logic [TW-1:0]     pieo_ext_time;
  input logic [LW-1:0]     pieo_count;
  input logic [SW-1:0]     pa_used;
  input logic [N*RW-1:0]   pa_row;
  input logic [N*CW-1:0]   pa_count;
  input logic [N*KW-1:0]   pa_rank;
  input logic [N*TW-1:0]   pa_elig;
  input logic [N-1:0]      pa_pending;
  input logic [N-1:0]      pool;
  input logic              valid_s1;
  input logic              ins_new_s1;
  input logic              ins_empty_s1;
  input logic [TW-1:0]     time_s1;
  input logic              valid_s2;
  input logic              found_s1;
  input logic [N-1:0]      tgt_s1;
  input logic [E-1:0]      a_valid_s2;
  input logic [XW-1:0]     row_a_s2;
  input logic              valid_s3;
  input logic              read_b_s2;
  input logic [N-1:0]      peek_sel;
  input logic [E-1:0]      b_valid_s2;
  input logic [XW-1:0]     row_b_s3;
  input logic              remove_op_s2;
  input logic              is_extract_s1;
  input logic              removed;
  input logic [N-1:0]      land_a_s4;
  input logic [N-1:0]      land_b_s4;
  input logic              valid_s4;
  input logic              valid_s6;
  input logic              write_b;
  input logic              write_a_s4;
  input logic [RW-1:0]     row_b_new;
  input logic [CW-1:0]     count_b_new;
  input logic [KW-1:0]     rank_b_new;
  input logic              ram_wr_en;
  input logic [RW-1:0]     ram_wr_row;
  input logic [XW-1:0]     ram_wr_data;
  input logic [TW-1:0]     min_a_s6;
  input logic [TW-1:0]     min_b_s5;
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic not_after(logic [TW-1:0] a, logic [TW-1:0] b);
    logic [TW-1:0] diff = b - a;
    return !diff[TW-1];
  endfunction

  function automatic logic [KW-1:0] rank_of(logic [XW-1:0] row, int i);
    return row[i*EW+RANK+:KW];
  endfunction

  function automatic logic [TW-1:0] time_of(logic [XW-1:0] row, int i);
    return row[i*EW+ELIG+:TW];
  endfunction

  function automatic logic sorted(logic [XW-1:0] row, int count);
    for (int i = 1; i < count; i++) begin
      if (rank_of(row, i - 1) > rank_of(row, i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [TW-1:0] earliest(logic [XW-1:0] row, int count);
    logic [TW-1:0] best = time_of(row, 0);
    for (int i = 1; i < count; i++) begin
      if (!not_after(best, time_of(row, i))) best = time_of(row, i);
    end
    return best;
  endfunction

  // No entry lags the writing op's time by more than 2^29 ns
  function automatic logic clamped(logic [XW-1:0] row, int count, logic [TW-1:0] now);
    logic [TW-1:0] past;
    for (int i = 0; i < count; i++) begin
      past = now - time_of(row, i);
      if (!past[TW-1] && past > (TW)'(1) << JF_SHP_LAG_BIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int count_of(logic [E-1:0] valid);
    int total = 0;
    for (int i = 0; i < E; i++) total += int'(valid[i]);
    return total;
  endfunction

  // Field of the one position selected, zero for none
  function automatic int pos_count(logic [N-1:0] sel);
    int value = 0;
    for (int q = 0; q < N; q++) if (sel[q]) value = int'(pa_count[q*CW+:CW]);
    return value;
  endfunction

  function automatic logic [KW-1:0] pos_rank(logic [N-1:0] sel);
    logic [KW-1:0] value = '0;
    for (int q = 0; q < N; q++) if (sel[q]) value = pa_rank[q*KW+:KW];
    return value;
  endfunction

  function automatic logic [TW-1:0] pos_elig(logic [N-1:0] sel);
    logic [TW-1:0] value = '0;
    for (int q = 0; q < N; q++) if (sel[q]) value = pa_elig[q*TW+:TW];
    return value;
  endfunction

  function automatic logic [RW-1:0] pos_row(logic [N-1:0] sel);
    logic [RW-1:0] value = '0;
    for (int q = 0; q < N; q++) if (sel[q]) value = pa_row[q*RW+:RW];
    return value;
  endfunction

  // ==========================================================================
  // Pointer array invariants
  // ==========================================================================

  logic         counts_ok;
  logic         ranks_ok;
  logic         pairs_ok;
  logic         rows_ok;
  logic [N-1:0] rows_used;
  int           entry_total;
  int           pool_total;
  int           rows_total;

  always_comb begin
    counts_ok   = 1'b1;
    ranks_ok    = 1'b1;
    pairs_ok    = 1'b1;
    rows_ok     = 1'b1;
    rows_used   = '0;
    entry_total = 0;
    pool_total  = 0;
    rows_total  = 0;
    for (int q = 0; q < N; q++) begin
      pool_total += int'(pool[q]);
      if (q < int'(pa_used)) begin
        entry_total += int'(pa_count[q*CW+:CW]);
        if (pa_count[q*CW+:CW] == '0 || int'(pa_count[q*CW+:CW]) > E) counts_ok = 1'b0;
        if (pool[pa_row[q*RW+:RW]]) rows_ok = 1'b0;
        rows_used[pa_row[q*RW+:RW]] = 1'b1;
      end
      if (q + 1 < int'(pa_used)) begin
        if (pa_rank[q*KW+:KW] > pa_rank[(q+1)*KW+:KW]) ranks_ok = 1'b0;
        if (int'(pa_count[q*CW+:CW]) + int'(pa_count[(q+1)*CW+:CW]) <= E) pairs_ok = 1'b0;
      end
    end
    for (int r = 0; r < N; r++) rows_total += int'(rows_used[r]);
  end

  position_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

  smallest_ranks_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_ok);

  adjacent_pairs_above_row :
  assert property (@(posedge clk) disable iff (!rst_n) pairs_ok);

  positions_match_pool :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pa_used) == N - pool_total);

  rows_distinct_and_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rows_ok && rows_total == int'(pa_used));

  list_count_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pieo_count) == entry_total);

  pool_has_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s1 && (ins_new_s1 || ins_empty_s1) |-> pool != '0);

  // ==========================================================================
  // Ops and results
  // ==========================================================================

  // Cycles since the last op, counted from reset
  logic [1:0] since_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_take_q <= 2'd3;
    else if (op_take) since_take_q <= 2'd0;
    else if (since_take_q != 2'd3) since_take_q <= since_take_q + 2'd1;
  end

  op_interval :
  assert property (@(posedge clk) disable iff (!rst_n) op_take |-> since_take_q == 2'd3);

  extract_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    pieo_ext_valid && pieo_ext_found |-> not_after(
      pieo_ext_entry[ELIG+:TW], pieo_ext_time
  ));

  eligible_sublist_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && remove_op_s2 && is_extract_s1 |-> removed);

  // ==========================================================================
  // Rows read
  // ==========================================================================

  // The rows read, after the bypass, agree with their summaries
  row_a_read_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && found_s1 |-> sorted(
      row_a_s2, count_of(a_valid_s2)
  ) && rank_of(
      row_a_s2, 0
  ) == pos_rank(
      tgt_s1
  ));

  row_a_read_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s2 && found_s1 && (pa_pending & tgt_s1) == '0 |->
      earliest(
      row_a_s2, count_of(a_valid_s2)
  ) == pos_elig(
      tgt_s1
  ));

  row_b_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && read_b_s2 |->
      (pa_pending & peek_sel) == '0 && sorted(
      row_b_s3, count_of(b_valid_s2)
  ) && rank_of(
      row_b_s3, 0
  ) == pos_rank(
      peek_sel
  ) && earliest(
      row_b_s3, count_of(b_valid_s2)
  ) == pos_elig(
      peek_sel
  ));

  // ==========================================================================
  // Rows written
  // ==========================================================================

  // The pass-on row is written in S3 with the summary that the pointer
  // array takes at the end of S3, the main row in S4 after it
  row_pass_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s3 && write_b |->
      ram_wr_en && ram_wr_row == row_b_new && count_b_new != '0 &&
      sorted(
      ram_wr_data, int'(count_b_new)
  ) && rank_of(
      ram_wr_data, 0
  ) == rank_b_new && clamped(
      ram_wr_data, int'(count_b_new), time_s1
  ));

  row_main_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s4 && write_a_s4 |->
      ram_wr_en && pos_count(
      land_a_s4
  ) > 0 && pos_row(
      land_a_s4
  ) == ram_wr_row && sorted(
      ram_wr_data, pos_count(land_a_s4)
  ) && rank_of(
      ram_wr_data, 0
  ) == pos_rank(
      land_a_s4
  ) && clamped(
      ram_wr_data, pos_count(land_a_s4), time_s1
  ));

  // Rows as written, for the smallest times that land in S6
  logic [XW-1:0] pass_row_q;
  logic [XW-1:0] main_row_q;
  int            pass_count_q;
  int            main_count_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && write_b) begin
      pass_row_q   <= ram_wr_data;
      pass_count_q <= int'(count_b_new);
    end
    if (valid_s4 && write_a_s4) begin
      main_row_q   <= ram_wr_data;
      main_count_q <= pos_count(land_a_s4);
    end
  end

  row_main_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s6 && land_a_s4 != '0 |-> min_a_s6 == earliest(
      main_row_q, main_count_q
  ));

  row_pass_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s6 && land_b_s4 != '0 |-> min_b_s5 == earliest(
      pass_row_q, pass_count_q
  ));

endmodule

bind jf_shp_pieo jf_shp_pieo_chk u_pieo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_take       (op_take),
    .pieo_ext_valid(pieo_ext_valid),
    .pieo_ext_found(pieo_ext_found),
    .pieo_ext_entry(pieo_ext_entry),
    .pieo_ext_time (pieo_ext_time),
    .pieo_count    (pieo_count),
    .pa_used       (u_ptr.pa_used_q),
    .pa_row        (u_ptr.pa_row),
    .pa_count      (u_ptr.pa_count),
    .pa_rank       (u_ptr.pa_rank),
    .pa_elig       (u_ptr.pa_elig),
    .pa_pending    (u_ptr.pa_pending),
    .pool          (pool_q),
    .valid_s1      (valid_s1),
    .ins_new_s1    (u_read.ins_new_s1),
    .ins_empty_s1  (u_read.ins_empty_s1),
    .time_s1       (time_s1),
    .valid_s2      (valid_s2),
    .found_s1      (found_s1),
    .tgt_s1        (tgt_s1),
    .a_valid_s2    (a_valid_s2),
    .row_a_s2      (u_read.row_a_s2),
    .valid_s3      (valid_s3),
    .read_b_s2     (read_b_s2),
    .peek_sel      (peek_sel),
    .b_valid_s2    (b_valid_s2),
    .row_b_s3      (row_b_s3),
    .remove_op_s2  (remove_op_s2),
    .is_extract_s1 (is_extract_s1),
    .removed       (removed),
    .land_a_s4     (land_a_s4),
    .land_b_s4     (land_b_s4),
    .valid_s4      (valid_s4),
    .valid_s6      (valid_s6),
    .write_b       (write_b),
    .write_a_s4    (write_a_s4),
    .row_b_new     (row_b_new),
    .count_b_new   (count_b_new),
    .rank_b_new    (rank_b_new),
    .ram_wr_en     (ram_wr_en),
    .ram_wr_row    (ram_wr_row),
    .ram_wr_data   (ram_wr_data),
    .min_a_s6      (min_a_s6),
    .min_b_s5      (min_b_s5)
);
