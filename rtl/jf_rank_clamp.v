// ============================================================================
// jf_rank_clamp.v : key window clamp for entering entries
// ============================================================================

module jf_rank_clamp (
    policy,
    wkey,
    tree_empty,
    sp_empty,
    base_new_w,
    base_old_w,
    base_pick_old,
    high_new_w,
    high_old_w,
    high_pick_old,
    sp_rb_new,
    sp_rb_old,
    sp_rb_pick_old,
    sp_rh_new,
    sp_rh_old,
    sp_rh_pick_old,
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
  input  wire [7:0]                      sp_empty;
  input  wire [JF_WKEY_W-1:0]            base_new_w;
  input  wire [JF_WKEY_W-1:0]            base_old_w;
  input  wire                            base_pick_old;
  input  wire [JF_WKEY_W-1:0]            high_new_w;
  input  wire [JF_WKEY_W-1:0]            high_old_w;
  input  wire                            high_pick_old;
  input  wire [8*JF_WROUND_W-1:0]        sp_rb_new;
  input  wire [8*JF_WROUND_W-1:0]        sp_rb_old;
  input  wire [7:0]                      sp_rb_pick_old;
  input  wire [8*JF_WROUND_W-1:0]        sp_rh_new;
  input  wire [8*JF_WROUND_W-1:0]        sp_rh_old;
  input  wire [7:0]                      sp_rh_pick_old;
  output wire [JF_KEY_W-1:0]             key;
  output wire [JF_KEY_W-1:0]             raw_key;
  output wire [JF_CLAMP_W-1:0]           clamp;
  output wire [JF_WKEY_W-1:0]            wkey_clamped;
  // verilog_format: on

  // The window registers keep each value as a pair and a pick between them,
  // which needs a compare of its own. Each test below runs on both registers
  // of a pair, as the sign of one sum with the span folded into a constant,
  // and the pick only selects the sign bit, so it never waits for the picked
  // value. A key that is below the window and more than 2^31 - span above
  // its base also passes the test above, and the test below takes precedence.
  // The window limits are formed from both registers of a pair too and
  // picked last. The class bits of the clamped rank feed the SP class counts
  // in the rank engine, and a carry chain behind the pick compare missed the
  // clock there.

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

  // wkey - (high - span) and wkey - (base + span + 1)
  wire [JF_WKEY_W-1:0] below_new_sum = wkey + ~high_new_w + BELOW_ADD;
  wire [JF_WKEY_W-1:0] below_old_sum = wkey + ~high_old_w + BELOW_ADD;
  wire [JF_WKEY_W-1:0] above_new_sum = wkey + ~base_new_w + ABOVE_ADD;
  wire [JF_WKEY_W-1:0] above_old_sum = wkey + ~base_old_w + ABOVE_ADD;

  wire global_below = !tree_empty &&
       (high_pick_old ? below_old_sum[JF_WKEY_W-1] : below_new_sum[JF_WKEY_W-1]);
  wire global_above = !tree_empty && !global_below &&
       !(base_pick_old ? above_old_sum[JF_WKEY_W-1] : above_new_sum[JF_WKEY_W-1]);

  wire [JF_WKEY_W-1:0] floor_new = high_new_w - SPAN;
  wire [JF_WKEY_W-1:0] floor_old = high_old_w - SPAN;
  wire [JF_WKEY_W-1:0] ceiling_new = base_new_w + SPAN;
  wire [JF_WKEY_W-1:0] ceiling_old = base_old_w + SPAN;
  wire [JF_WKEY_W-1:0] window_low = high_pick_old ? floor_old : floor_new;
  wire [JF_WKEY_W-1:0] window_high = base_pick_old ? ceiling_old : ceiling_new;
  wire [JF_WKEY_W-1:0] global_wkey = global_below ? window_low : global_above ? window_high : wkey;

  // ==========================================================================
  // SP class window
  // ==========================================================================

  wire [JF_CLASS_W-1:0] sp_class = wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  wire [JF_WROUND_W-1:0] sp_round = wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];

  // The class of a next descriptor arrives with the RAM read, late in the
  // cycle, and a pick arrives late from the rank engine's own compare. Every
  // class therefore tests the round against both registers of its pairs and
  // forms its limits ahead of either. A pick selects only its class's outcome
  // bits, and the class selects the limits and the pick for them, so that no
  // pick drives the fan-out of a limit ahead of the clamp outcome.
  wire [CLASS_COUNT-1:0] round_below;
  wire [CLASS_COUNT-1:0] round_under_ceiling;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_floor_new;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_floor_old;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_ceiling_new;
  wire [CLASS_COUNT*JF_WROUND_W-1:0] round_ceiling_old;

  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASS_COUNT; class_index = class_index + 1) begin : g_class
      localparam integer LSB = class_index * JF_WROUND_W;

      wire [JF_WROUND_W-1:0] class_base_new = sp_rb_new[LSB+:JF_WROUND_W];
      wire [JF_WROUND_W-1:0] class_base_old = sp_rb_old[LSB+:JF_WROUND_W];
      wire [JF_WROUND_W-1:0] class_high_new = sp_rh_new[LSB+:JF_WROUND_W];
      wire [JF_WROUND_W-1:0] class_high_old = sp_rh_old[LSB+:JF_WROUND_W];

      // round - (high - span) and round - (base + span + 1)
      wire [JF_WROUND_W-1:0] round_below_new = sp_round + ~class_high_new + SP_BELOW_ADD;
      wire [JF_WROUND_W-1:0] round_below_old = sp_round + ~class_high_old + SP_BELOW_ADD;
      wire [JF_WROUND_W-1:0] round_above_new = sp_round + ~class_base_new + SP_ABOVE_ADD;
      wire [JF_WROUND_W-1:0] round_above_old = sp_round + ~class_base_old + SP_ABOVE_ADD;

      assign round_below[class_index] = sp_rh_pick_old[class_index] ?
          round_below_old[JF_WROUND_W-1] : round_below_new[JF_WROUND_W-1];
      assign round_under_ceiling[class_index] = sp_rb_pick_old[class_index] ?
          round_above_old[JF_WROUND_W-1] : round_above_new[JF_WROUND_W-1];

      // Limits
      assign round_floor_new[LSB+:JF_WROUND_W] = class_high_new - SP_SPAN;
      assign round_floor_old[LSB+:JF_WROUND_W] = class_high_old - SP_SPAN;
      assign round_ceiling_new[LSB+:JF_WROUND_W] = class_base_new + SP_SPAN;
      assign round_ceiling_old[LSB+:JF_WROUND_W] = class_base_old + SP_SPAN;
    end
  endgenerate

  // Outcome of the rank's class
  wire class_empty = sp_empty[sp_class];
  wire class_below = !class_empty && round_below[sp_class];
  wire class_above = !class_empty && !class_below && !round_under_ceiling[sp_class];

  wire class_base_pick_old = sp_rb_pick_old[sp_class];
  wire class_high_pick_old = sp_rh_pick_old[sp_class];
  wire [JF_WROUND_W-1:0] round_low = class_high_pick_old ?
      round_floor_old[sp_class*JF_WROUND_W+:JF_WROUND_W] :
      round_floor_new[sp_class*JF_WROUND_W+:JF_WROUND_W];
  wire [JF_WROUND_W-1:0] round_high = class_base_pick_old ?
      round_ceiling_old[sp_class*JF_WROUND_W+:JF_WROUND_W] :
      round_ceiling_new[sp_class*JF_WROUND_W+:JF_WROUND_W];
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
