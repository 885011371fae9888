// ============================================================================
// jf_shp_pieo_ptr.v : PIEO pointer array and op select
// ============================================================================

module jf_shp_pieo_ptr (
    clk,
    rst_n,
    time_t,
    op_take,
    op_kind,
    op_rank,
    scrub_row,
    upd_a_sel,
    upd_a_row,
    upd_a_count,
    upd_a_rank,
    upd_a_left,
    upd_b_sel,
    upd_b_row,
    upd_b_count,
    upd_b_rank,
    upd_b_left,
    upd_ins,
    upd_del,
    land_a_sel,
    land_a_time,
    land_b_sel,
    land_b_time,
    peek_sel,
    peek_time,
    tgt_s1,
    found_s1,
    empty_s1,
    has_next_s1,
    has_prev_s1,
    row_tgt_s1,
    row_next_s1,
    row_prev_s1,
    count_tgt_s1,
    count_next_s1,
    count_prev_s1,
    any_elig
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer N  = JF_SHP_ROWS;
  localparam integer RW = JF_SHP_ROW_AW;
  localparam integer CW = JF_SHP_ROW_COUNT_W;
  localparam integer KW = JF_SHP_RANK_W;
  localparam integer TW = JF_SHP_ETIME_W;
  localparam integer SW = JF_SHP_SLOT_COUNT_W;

  input  wire                   clk;
  input  wire                   rst_n;
  input  wire [TW-1:0]          time_t;
  input  wire                   op_take;
  input  wire [JF_SHP_OP_W-1:0] op_kind;
  input  wire [KW-1:0]          op_rank;
  input  wire [RW-1:0]          scrub_row;
  input  wire [N-1:0]           upd_a_sel;
  input  wire [RW-1:0]          upd_a_row;
  input  wire [CW-1:0]          upd_a_count;
  input  wire [KW-1:0]          upd_a_rank;
  input  wire                   upd_a_left;
  input  wire [N-1:0]           upd_b_sel;
  input  wire [RW-1:0]          upd_b_row;
  input  wire [CW-1:0]          upd_b_count;
  input  wire [KW-1:0]          upd_b_rank;
  input  wire                   upd_b_left;
  input  wire [N-1:0]           upd_ins;
  input  wire [N-1:0]           upd_del;
  input  wire [N-1:0]           land_a_sel;
  input  wire [TW-1:0]          land_a_time;
  input  wire [N-1:0]           land_b_sel;
  input  wire [TW-1:0]          land_b_time;
  input  wire [N-1:0]           peek_sel;
  output wire [TW-1:0]          peek_time;
  output reg  [N-1:0]           tgt_s1;
  output reg                    found_s1;
  output reg                    empty_s1;
  output reg                    has_next_s1;
  output reg                    has_prev_s1;
  output reg  [RW-1:0]          row_tgt_s1;
  output reg  [RW-1:0]          row_next_s1;
  output reg  [RW-1:0]          row_prev_s1;
  output reg  [CW-1:0]          count_tgt_s1;
  output reg  [CW-1:0]          count_next_s1;
  output reg  [CW-1:0]          count_prev_s1;
  output reg                    any_elig;
  // verilog_format: on

  // Bit i set when a bit below i is set, in log depth
  function [N-1:0] or_below;
    input [N-1:0] bits;
    integer step;
    begin
      or_below = bits << 1;
      for (step = 1; step < N; step = step * 2) begin
        or_below = or_below | (or_below << step);
      end
    end
  endfunction

  // ==========================================================================
  // Positions
  // ==========================================================================

  reg  [SW-1:0] pa_used_q;

  wire [N*RW-1:0] pa_row;
  wire [N*CW-1:0] pa_count;
  wire [N*KW-1:0] pa_rank;
  wire [N*TW-1:0] pa_elig;
  wire [   N-1:0] pa_pending;
  wire [   N-1:0] pa_left;

  // Position q sees q + 1 above it and q - 1 below it
  wire [N*RW-1:0] row_above = {{RW{1'b0}}, pa_row[N*RW-1:RW]};
  wire [N*CW-1:0] count_above = {{CW{1'b0}}, pa_count[N*CW-1:CW]};
  wire [N*KW-1:0] rank_above = {{KW{1'b0}}, pa_rank[N*KW-1:KW]};
  wire [N*TW-1:0] elig_above = {{TW{1'b0}}, pa_elig[N*TW-1:TW]};
  wire [   N-1:0] pending_above = {1'b0, pa_pending[N-1:1]};
  wire [   N-1:0] left_above = {1'b0, pa_left[N-1:1]};

  wire [N*RW-1:0] row_below = {pa_row[(N-1)*RW-1:0], {RW{1'b0}}};
  wire [N*CW-1:0] count_below = {pa_count[(N-1)*CW-1:0], {CW{1'b0}}};
  wire [N*KW-1:0] rank_below = {pa_rank[(N-1)*KW-1:0], {KW{1'b0}}};
  wire [N*TW-1:0] elig_below = {pa_elig[(N-1)*TW-1:0], {TW{1'b0}}};
  wire [   N-1:0] pending_below = {pa_pending[N-2:0], 1'b0};
  wire [   N-1:0] left_below = {pa_left[N-2:0], 1'b0};

  wire [N-1:0] del_from = upd_del | or_below(upd_del);
  wire [N-1:0] ins_above = or_below(upd_ins);

  genvar q;
  generate
    for (q = 0; q < N; q = q + 1) begin : g_pos
      reg [RW-1:0] row_q;
      reg [CW-1:0] count_q;
      reg [KW-1:0] rank_q;
      reg [TW-1:0] elig_q;
      reg          pending_q;
      reg          left_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q     <= {RW{1'b0}};
          count_q   <= {CW{1'b0}};
          rank_q    <= {KW{1'b0}};
          elig_q    <= {TW{1'b0}};
          pending_q <= 1'b0;
          left_q    <= 1'b0;
        end else begin
          // Summaries and shifts of S3
          if (upd_a_sel[q]) begin
            row_q     <= upd_a_row;
            count_q   <= upd_a_count;
            rank_q    <= upd_a_rank;
            pending_q <= 1'b1;
            left_q    <= upd_a_left;
          end else if (upd_b_sel[q]) begin
            row_q     <= upd_b_row;
            count_q   <= upd_b_count;
            rank_q    <= upd_b_rank;
            pending_q <= 1'b1;
            left_q    <= upd_b_left;
          end else if (del_from[q]) begin
            row_q     <= row_above[q*RW+:RW];
            count_q   <= count_above[q*CW+:CW];
            rank_q    <= rank_above[q*KW+:KW];
            elig_q    <= elig_above[q*TW+:TW];
            pending_q <= pending_above[q];
            left_q    <= left_above[q];
          end else if (ins_above[q]) begin
            row_q     <= row_below[q*RW+:RW];
            count_q   <= count_below[q*CW+:CW];
            rank_q    <= rank_below[q*KW+:KW];
            elig_q    <= elig_below[q*TW+:TW];
            pending_q <= pending_below[q];
            left_q    <= left_below[q];
          end

          // Smallest eligibility times of S6
          if (land_a_sel[q]) begin
            elig_q    <= land_a_time;
            pending_q <= 1'b0;
          end else if (land_b_sel[q]) begin
            elig_q    <= land_b_time;
            pending_q <= 1'b0;
          end
        end
      end

      assign pa_row[q*RW+:RW]   = row_q;
      assign pa_count[q*CW+:CW] = count_q;
      assign pa_rank[q*KW+:KW]  = rank_q;
      assign pa_elig[q*TW+:TW]  = elig_q;
      assign pa_pending[q]      = pending_q;
      assign pa_left[q]         = left_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_used_q <= {SW{1'b0}};
    end else if (|upd_ins) begin
      pa_used_q <= pa_used_q + 1'b1;
    end else if (|upd_del) begin
      pa_used_q <= pa_used_q - 1'b1;
    end
  end

  jf_or_mux #(
      .WIDTH(TW),
      .WAYS (N)
  ) u_peek_mux (
      .in_data (pa_elig),
      .select  (peek_sel),
      .out_data(peek_time)
  );

  // ==========================================================================
  // S0 select
  // ==========================================================================

  wire [N-1:0] in_use;
  wire [N-1:0] rank_at_most;
  wire [N-1:0] elig;
  wire [N-1:0] row_hit;

  generate
    for (q = 0; q < N; q = q + 1) begin : g_cmp
      localparam [SW-1:0] POS = q;

      // Time past the smallest eligibility time, modulo 2^32
      wire [TW-1:0] past = time_t - pa_elig[q*TW+:TW];

      assign in_use[q]       = pa_used_q > POS;
      assign rank_at_most[q] = in_use[q] && (pa_rank[q*KW+:KW] <= op_rank);
      assign elig[q]         = in_use[q] && (pa_pending[q] ? pa_left[q] : !past[TW-1]);
      assign row_hit[q]      = in_use[q] && (pa_row[q*RW+:RW] == scrub_row);
    end
  endgenerate

  // INSERT: last sublist whose smallest rank is at most the new rank, else
  // the first. EXTRACT: first eligible sublist. SCRUB: the row's sublist.
  wire [N-1:0] ins_tgt = !rank_at_most[0] ? {{(N - 1) {1'b0}}, 1'b1} :
      rank_at_most & ~(rank_at_most >> 1);
  wire [N-1:0] ext_tgt = elig & ~or_below(elig);

  reg [N-1:0] tgt;
  always @* begin
    case (op_kind)
      JF_SHP_OP_INSERT:  tgt = ins_tgt;
      JF_SHP_OP_EXTRACT: tgt = ext_tgt;
      JF_SHP_OP_SCRUB:   tgt = row_hit;
      default:           tgt = {N{1'b0}};
    endcase
  end

  wire [N-1:0] tgt_live = tgt & in_use;
  wire [N-1:0] next_live = (tgt << 1) & in_use;
  wire [N-1:0] prev_live = (tgt >> 1) & in_use;

  wire [N*(RW+CW)-1:0] pos_words;

  generate
    for (q = 0; q < N; q = q + 1) begin : g_word
      assign pos_words[q*(RW+CW)+:RW+CW] = {pa_row[q*RW+:RW], pa_count[q*CW+:CW]};
    end
  endgenerate

  wire [RW-1:0] row_tgt;
  wire [RW-1:0] row_next;
  wire [RW-1:0] row_prev;
  wire [CW-1:0] count_tgt;
  wire [CW-1:0] count_next;
  wire [CW-1:0] count_prev;

  jf_or_mux #(
      .WIDTH(RW + CW),
      .WAYS (N)
  ) u_tgt_mux (
      .in_data (pos_words),
      .select  (tgt_live),
      .out_data({row_tgt, count_tgt})
  );

  jf_or_mux #(
      .WIDTH(RW + CW),
      .WAYS (N)
  ) u_next_mux (
      .in_data (pos_words),
      .select  (next_live),
      .out_data({row_next, count_next})
  );

  jf_or_mux #(
      .WIDTH(RW + CW),
      .WAYS (N)
  ) u_prev_mux (
      .in_data (pos_words),
      .select  (prev_live),
      .out_data({row_prev, count_prev})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_s1        <= {N{1'b0}};
      found_s1      <= 1'b0;
      empty_s1      <= 1'b0;
      has_next_s1   <= 1'b0;
      has_prev_s1   <= 1'b0;
      row_tgt_s1    <= {RW{1'b0}};
      row_next_s1   <= {RW{1'b0}};
      row_prev_s1   <= {RW{1'b0}};
      count_tgt_s1  <= {CW{1'b0}};
      count_next_s1 <= {CW{1'b0}};
      count_prev_s1 <= {CW{1'b0}};
      any_elig      <= 1'b0;
    end else begin
      if (op_take) begin
        tgt_s1        <= tgt;
        found_s1      <= |tgt_live;
        empty_s1      <= !in_use[0];
        has_next_s1   <= |next_live;
        has_prev_s1   <= |prev_live;
        row_tgt_s1    <= row_tgt;
        row_next_s1   <= row_next;
        row_prev_s1   <= row_prev;
        count_tgt_s1  <= count_tgt;
        count_next_s1 <= count_next;
        count_prev_s1 <= count_prev;
      end
      any_elig <= |elig;
    end
  end

endmodule
