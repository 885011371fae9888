// ============================================================================
// jf_rank_clamp.v : key window clamp for entering entries
// ============================================================================

module jf_rank_clamp (
    policy,
    wkey,
    tree_empty,
    base_w,
    high_w,
    sp_rb,
    sp_rh,
    sp_empty,
    key,
    raw_key,
    clamp,
    wkey_clamped
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire [JF_POLICY_W-1:0]          policy;
  input  wire [JF_WKEY_W-1:0]            wkey;
  input  wire                            tree_empty;
  input  wire [JF_WKEY_W-1:0]            base_w;
  input  wire [JF_WKEY_W-1:0]            high_w;
  input  wire [8*JF_WROUND_W-1:0]        sp_rb;
  input  wire [8*JF_WROUND_W-1:0]        sp_rh;
  input  wire [7:0]                      sp_empty;
  output wire [JF_KEY_W-1:0]             key;
  output wire [JF_KEY_W-1:0]             raw_key;
  output wire [JF_CLAMP_W-1:0]           clamp;
  output wire [JF_WKEY_W-1:0]            wkey_clamped;

  // A key is below the window when wkey - (high - span) is negative and above
  // it when wkey - (base + span) is positive, both taken as signed values.
  // Both are tested as constant ranges of wkey - high and wkey - base, so one
  // subtract sits on the wkey path and the bound adds run beside it.

  // verilog_format: off
  localparam [JF_WKEY_W-1:0]   HALF       = {1'b1, {(JF_WKEY_W - 1){1'b0}}};
  localparam [JF_WKEY_W-1:0]   SPAN       = JF_WINDOW_SPAN;
  localparam [JF_WKEY_W-1:0]   BELOW_MIN  = HALF - SPAN;
  localparam [JF_WKEY_W-1:0]   BELOW_MAX  = {JF_WKEY_W{1'b1}} - SPAN;
  localparam [JF_WKEY_W-1:0]   ABOVE_MIN  = SPAN + 1'b1;
  localparam [JF_WKEY_W-1:0]   ABOVE_MAX  = HALF + SPAN - 1'b1;

  localparam [JF_WROUND_W-1:0] SP_HALF      = {1'b1, {(JF_WROUND_W - 1){1'b0}}};
  localparam [JF_WROUND_W-1:0] SP_SPAN      = JF_SP_WINDOW_SPAN[JF_WROUND_W-1:0];
  localparam [JF_WROUND_W-1:0] SP_BELOW_MIN = SP_HALF - SP_SPAN;
  localparam [JF_WROUND_W-1:0] SP_BELOW_MAX = {JF_WROUND_W{1'b1}} - SP_SPAN;
  localparam [JF_WROUND_W-1:0] SP_ABOVE_MIN = SP_SPAN + 1'b1;
  localparam [JF_WROUND_W-1:0] SP_ABOVE_MAX = SP_HALF + SP_SPAN - 1'b1;
  // verilog_format: on

  wire sp_mode = (policy == JF_POL_SP);

  // ==========================================================================
  // Global window
  // ==========================================================================

  wire [JF_WKEY_W-1:0] window_low = high_w - SPAN;
  wire [JF_WKEY_W-1:0] window_high = base_w + SPAN;
  wire [JF_WKEY_W-1:0] from_high = wkey - high_w;
  wire [JF_WKEY_W-1:0] from_base = wkey - base_w;

  wire global_below = !tree_empty && (from_high >= BELOW_MIN) && (from_high <= BELOW_MAX);
  wire global_above = !tree_empty && !global_below &&
       (from_base >= ABOVE_MIN) && (from_base <= ABOVE_MAX);

  wire [JF_WKEY_W-1:0] global_wkey = global_below ? window_low : global_above ? window_high : wkey;

  // ==========================================================================
  // SP class window
  // ==========================================================================

  wire [JF_CLASS_W-1:0] sp_class = wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  wire [JF_WROUND_W-1:0] sp_round = wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];
  wire [JF_WROUND_W-1:0] class_base = sp_rb[sp_class*JF_WROUND_W+:JF_WROUND_W];
  wire [JF_WROUND_W-1:0] class_high = sp_rh[sp_class*JF_WROUND_W+:JF_WROUND_W];
  wire class_empty = sp_empty[sp_class];

  wire [JF_WROUND_W-1:0] round_low = class_high - SP_SPAN;
  wire [JF_WROUND_W-1:0] round_high = class_base + SP_SPAN;
  wire [JF_WROUND_W-1:0] round_from_high = sp_round - class_high;
  wire [JF_WROUND_W-1:0] round_from_base = sp_round - class_base;

  wire class_below = !class_empty &&
       (round_from_high >= SP_BELOW_MIN) && (round_from_high <= SP_BELOW_MAX);
  wire class_above = !class_empty && !class_below &&
       (round_from_base >= SP_ABOVE_MIN) && (round_from_base <= SP_ABOVE_MAX);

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
