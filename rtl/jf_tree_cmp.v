// ============================================================================
// jf_tree_cmp.v : rank key comparator, modular or SP order
// ============================================================================

module jf_tree_cmp (
    sp_mode,
    a_key,
    a_clamp,
    b_key,
    a_lt_b
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  input  wire                  sp_mode;
  input  wire [  JF_KEY_W-1:0] a_key;
  input  wire [JF_CLAMP_W-1:0] a_clamp;
  input  wire [  JF_KEY_W-1:0] b_key;
  output wire                  a_lt_b;
  // verilog_format: on

  wire [  JF_KEY_W-1:0] key_diff;
  wire [JF_ROUND_W-1:0] round_diff;
  wire [JF_CLASS_W-1:0] a_class;
  wire [JF_CLASS_W-1:0] b_class;
  wire                  other_class;
  wire                  raw_lt;
  reg                   same_class_lt;

  assign key_diff = a_key - b_key;
  assign round_diff = a_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W] - b_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];
  assign a_class = a_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  assign b_class = b_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  assign other_class = sp_mode && (a_class != b_class);
  assign raw_lt = sp_mode ? round_diff[JF_ROUND_W-1] : key_diff[JF_KEY_W-1];

  // A clamped key sorts ahead of or behind every live key of its class
  always @* begin
    case (a_clamp)
      JF_CLAMP_LOW:  same_class_lt = 1'b1;
      JF_CLAMP_HIGH: same_class_lt = 1'b0;
      default:       same_class_lt = raw_lt;
    endcase
  end

  assign a_lt_b = other_class ? (a_class < b_class) : same_class_lt;

endmodule
