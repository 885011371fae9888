// ============================================================================
// jf_rank_clamp.v : key window clamp for entering entries
// ============================================================================

module jf_rank_clamp (
    policy,
    wkey,
    tree_empty,
    base_q,
    high_q,
    sp_rb_q,
    sp_rh_q,
    sp_empty_q,
    enter_valid_q,
    enter_fresh_q,
    enter_wkey_q,
    key,
    raw_key,
    clamp,
    wkey_clamped
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  input  wire [JF_POLICY_W-1:0]          policy;
  input  wire [JF_WKEY_W-1:0]            wkey;
  input  wire                            tree_empty;

  // Window registers of the rank engine
  input  wire [JF_WKEY_W-1:0]            base_q;
  input  wire [JF_WKEY_W-1:0]            high_q;
  input  wire [8*JF_WROUND_W-1:0]        sp_rb_q;
  input  wire [8*JF_WROUND_W-1:0]        sp_rh_q;
  input  wire [7:0]                      sp_empty_q;

  // Entry of the previous cycle, not yet in the window registers
  input  wire                            enter_valid_q;
  input  wire                            enter_fresh_q;
  input  wire [JF_WKEY_W-1:0]            enter_wkey_q;

  output wire [JF_KEY_W-1:0]             key;
  output wire [JF_KEY_W-1:0]             raw_key;
  output wire [JF_CLAMP_W-1:0]           clamp;
  output wire [JF_WKEY_W-1:0]            wkey_clamped;
  // verilog_format: on

  // The window in force is the rank engine's registers widened by the entry
  // of the previous cycle. Which of the two bounds each limit is picked from
  // registers alone, while the key arrives late, so every test runs against
  // both candidates as the sign of one sum with the span folded into a
  // constant, and the pick only selects sign bits and limits. A key below
  // the window and more than 2^31 - span above its base also passes the test
  // above, and the test below takes precedence.

  // verilog_format: off
  localparam [JF_WKEY_W-1:0]   SPAN        = JF_WINDOW_SPAN;
  localparam [JF_WKEY_W-1:0]   BELOW_ADD   = SPAN + 1'b1;
  localparam [JF_WKEY_W-1:0]   ABOVE_ADD   = ~SPAN + 1'b1;

  localparam [JF_WROUND_W-1:0] SP_SPAN      = JF_SP_WINDOW_SPAN[JF_WROUND_W-1:0];
  localparam [JF_WROUND_W-1:0] SP_BELOW_ADD = SP_SPAN + 1'b1;
  localparam [JF_WROUND_W-1:0] SP_ABOVE_ADD = ~SP_SPAN + 1'b1;
  localparam integer           CLASS_COUNT  = 1 << JF_CLASS_W;
  // verilog_format: on

  wire sp_mode = (policy == JF_POL_SP);

  // ==========================================================================
  // Global window
  // ==========================================================================

  // Picks, from registers. An entry into an empty tree replaces both bounds.
  wire global_entry = enter_valid_q && !sp_mode;
  wire [JF_KEY_W-1:0] entry_from_base = enter_wkey_q[JF_KEY_W-1:0] - base_q[JF_KEY_W-1:0];
  wire [JF_KEY_W-1:0] entry_from_high = enter_wkey_q[JF_KEY_W-1:0] - high_q[JF_KEY_W-1:0];
  wire entry_raises = !entry_from_high[JF_KEY_W-1] && (entry_from_high != {JF_KEY_W{1'b0}});
  wire base_from_entry = global_entry && (enter_fresh_q || entry_from_base[JF_KEY_W-1]);
  wire high_from_entry = global_entry && (enter_fresh_q || entry_raises);

  // wkey - (high - span) and wkey - (base + span + 1)
  wire [JF_WKEY_W-1:0] below_high_sum = wkey + ~high_q + BELOW_ADD;
  wire [JF_WKEY_W-1:0] below_entry_sum = wkey + ~enter_wkey_q + BELOW_ADD;
  wire [JF_WKEY_W-1:0] above_base_sum = wkey + ~base_q + ABOVE_ADD;
  wire [JF_WKEY_W-1:0] above_entry_sum = wkey + ~enter_wkey_q + ABOVE_ADD;

  wire global_below = !tree_empty &&
       (high_from_entry ? below_entry_sum[JF_WKEY_W-1] : below_high_sum[JF_WKEY_W-1]);
  wire global_above = !tree_empty && !global_below &&
       !(base_from_entry ? above_entry_sum[JF_WKEY_W-1] : above_base_sum[JF_WKEY_W-1]);

  wire [JF_WKEY_W-1:0] window_low = high_from_entry ? enter_wkey_q - SPAN : high_q - SPAN;
  wire [JF_WKEY_W-1:0] window_high = base_from_entry ? enter_wkey_q + SPAN : base_q + SPAN;
  wire [JF_WKEY_W-1:0] global_wkey = global_below ? window_low : global_above ? window_high : wkey;

  // ==========================================================================
  // SP class window
  // ==========================================================================

  wire [JF_CLASS_W-1:0] sp_class = wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  wire [JF_WROUND_W-1:0] sp_round = wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];

  // Entry of the previous cycle against its own class's registers
  wire sp_entry = enter_valid_q && sp_mode;
  wire [JF_CLASS_W-1:0] entry_class = enter_wkey_q[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  wire [JF_WROUND_W-1:0] entry_round = enter_wkey_q[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];
  wire [JF_ROUND_W-1:0] entry_class_base = sp_rb_q[entry_class*JF_WROUND_W+:JF_ROUND_W];
  wire [JF_ROUND_W-1:0] entry_class_high = sp_rh_q[entry_class*JF_WROUND_W+:JF_ROUND_W];
  wire [JF_ROUND_W-1:0] entry_from_round_base = entry_round[JF_ROUND_W-1:0] - entry_class_base;
  wire [JF_ROUND_W-1:0] entry_from_round_high = entry_round[JF_ROUND_W-1:0] - entry_class_high;
  wire entry_lowers = entry_from_round_base[JF_ROUND_W-1];
  wire entry_round_raises = !entry_from_round_high[JF_ROUND_W-1] &&
       (entry_from_round_high != {JF_ROUND_W{1'b0}});

  // round - (entry - span) and round - (entry + span + 1)
  wire [JF_WROUND_W-1:0] round_below_entry = sp_round + ~entry_round + SP_BELOW_ADD;
  wire [JF_WROUND_W-1:0] round_above_entry = sp_round + ~entry_round + SP_ABOVE_ADD;

  // The class of a next descriptor arrives with the RAM read, late in the
  // cycle. Every class therefore tests the round and forms its limits ahead
  // of the class select.
  wire [CLASS_COUNT-1:0] class_empty;
  wire [CLASS_COUNT-1:0] round_below;
  wire [CLASS_COUNT-1:0] round_under_ceiling;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_floor;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_ceiling;

  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASS_COUNT; class_index = class_index + 1) begin : g_class
      localparam integer LSB = class_index * JF_WROUND_W;

      wire [JF_WROUND_W-1:0] class_base = sp_rb_q[LSB+:JF_WROUND_W];
      wire [JF_WROUND_W-1:0] class_high = sp_rh_q[LSB+:JF_WROUND_W];

      wire entry_here = sp_entry && (entry_class == class_index);
      wire fresh_here = entry_here && sp_empty_q[class_index];
      wire base_pick_entry = fresh_here || (entry_here && entry_lowers);
      wire high_pick_entry = fresh_here || (entry_here && entry_round_raises);

      // round - (high - span) and round - (base + span + 1)
      wire [JF_WROUND_W-1:0] round_below_high = sp_round + ~class_high + SP_BELOW_ADD;
      wire [JF_WROUND_W-1:0] round_above_base = sp_round + ~class_base + SP_ABOVE_ADD;

      assign class_empty[class_index] = sp_empty_q[class_index] && !entry_here;
      assign round_below[class_index] = high_pick_entry ?
          round_below_entry[JF_WROUND_W-1] : round_below_high[JF_WROUND_W-1];
      assign round_under_ceiling[class_index] = base_pick_entry ?
          round_above_entry[JF_WROUND_W-1] : round_above_base[JF_WROUND_W-1];

      // Limits
      assign round_floor[LSB+:JF_WROUND_W] = high_pick_entry ? entry_round - SP_SPAN :
          class_high - SP_SPAN;
      assign round_ceiling[LSB+:JF_WROUND_W] = base_pick_entry ? entry_round + SP_SPAN :
          class_base + SP_SPAN;
    end
  endgenerate

  // Outcome of the rank's class
  wire class_below = !class_empty[sp_class] && round_below[sp_class];
  wire class_above = !class_empty[sp_class] && !class_below && !round_under_ceiling[sp_class];

  wire [JF_WROUND_W-1:0] round_low = round_floor[sp_class*JF_WROUND_W+:JF_WROUND_W];
  wire [JF_WROUND_W-1:0] round_high = round_ceiling[sp_class*JF_WROUND_W+:JF_WROUND_W];
  wire [JF_WROUND_W-1:0] class_round = class_below ? round_low :
                                       class_above ? round_high : sp_round;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  wire below = sp_mode ? class_below : global_below;
  wire above = sp_mode ? class_above : global_above;

  assign clamp = below ? JF_CLAMP_LOW : above ? JF_CLAMP_HIGH : JF_CLAMP_NONE;

  assign wkey_clamped = sp_mode ? {sp_class, class_round} : global_wkey;

  assign key = sp_mode ? {sp_class, class_round[JF_ROUND_W-1:0]} : global_wkey[JF_KEY_W-1:0];

  assign raw_key = sp_mode ? {sp_class, sp_round[JF_ROUND_W-1:0]} : wkey[JF_KEY_W-1:0];

endmodule
