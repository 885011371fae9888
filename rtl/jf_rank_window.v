// ============================================================================
// jf_rank_window.v : global and SP class key window registers
// ============================================================================

module jf_rank_window (
    clk,
    rst_n,
    sp_mode,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    enter_key,
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_empty,
    enter_wkey,
    base_w,
    high_w,
    sp_rb,
    sp_rh,
    sp_empty
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            sp_mode;
  input  wire                            tree_op_valid;
  input  wire                            tree_op_ready;
  input  wire [JF_OP_W-1:0]              tree_op_kind;
  input  wire [JF_KEY_W-1:0]             enter_key;
  input  wire [JF_ENTRY_W-1:0]           tree_pop_entry;
  input  wire                            tree_first_valid;
  input  wire [JF_ENTRY_W-1:0]           tree_first_entry;
  input  wire                            tree_first_young;
  input  wire                            tree_empty;
  input  wire [JF_WKEY_W-1:0]            enter_wkey;
  output wire [JF_WKEY_W-1:0]            base_w;
  output wire [JF_WKEY_W-1:0]            high_w;
  output wire [8*JF_WROUND_W-1:0]        sp_rb;
  output wire [8*JF_WROUND_W-1:0]        sp_rh;
  output wire [7:0]                      sp_empty;

  // verilog_format: off
  localparam integer COUNT_W       = $clog2(JF_TREE_ENTRIES + 1);
  localparam integer UPPER_W       = JF_WKEY_W - JF_KEY_W;
  localparam integer ROUND_UPPER_W = JF_WROUND_W - JF_ROUND_W;
  // verilog_format: on

  // The root is empty exactly when the tree is, and only tree_empty is used
  wire unused_first_valid = tree_first_valid;

  // ==========================================================================
  // Observed operation
  // ==========================================================================

  wire op_fire = tree_op_valid && tree_op_ready;
  wire enter = op_fire && (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);
  wire take = op_fire && (tree_op_kind == JF_OP_POP || tree_op_kind == JF_OP_REPLACE);

  wire [JF_KEY_W-1:0] root_key = tree_first_entry[JF_ENTRY_KEY_LSB+:JF_KEY_W];
  wire [JF_KEY_W-1:0] pop_key = tree_pop_entry[JF_ENTRY_KEY_LSB+:JF_KEY_W];

  // ==========================================================================
  // Global window
  // ==========================================================================

  reg [JF_WKEY_W-1:0] base_q;
  reg [JF_WKEY_W-1:0] high_q;

  // Root unwrap against the base
  wire [JF_KEY_W-1:0] root_delta = root_key - base_q[JF_KEY_W-1:0];
  wire root_carry = root_key < base_q[JF_KEY_W-1:0];
  wire [UPPER_W-1:0] base_upper = base_q[JF_WKEY_W-1:JF_KEY_W];
  wire [  UPPER_W-1:0] root_upper = (root_delta[JF_KEY_W-1] == root_carry) ? base_upper :
                                    root_carry ? base_upper + 1'b1 : base_upper - 1'b1;
  wire [JF_WKEY_W-1:0] root_wkey = {root_upper, root_key};

  // Every live key and every clamped entering key lie within 2^15 of each
  // other here, so the low 16 bits decide the 32-bit compares exactly.
  wire [JF_KEY_W-1:0] enter_from_root = enter_key - root_key;
  wire [JF_KEY_W-1:0] enter_from_high = enter_key - high_q[JF_KEY_W-1:0];
  wire enter_below_root = enter_from_root[JF_KEY_W-1];
  wire enter_above_high = !enter_from_high[JF_KEY_W-1] && (enter_from_high != {JF_KEY_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= {JF_WKEY_W{1'b0}};
      high_q <= {JF_WKEY_W{1'b0}};
    end else if (!sp_mode) begin
      if (enter && tree_empty) begin
        base_q <= enter_wkey;
        high_q <= enter_wkey;
      end else if (enter) begin
        base_q <= enter_below_root ? enter_wkey : root_wkey;
        if (enter_above_high) begin
          high_q <= enter_wkey;
        end
      end else if (!tree_empty) begin
        base_q <= root_wkey;
      end
    end
  end

  assign base_w = base_q;
  assign high_w = high_q;

  // ==========================================================================
  // SP class windows
  // ==========================================================================

  reg [JF_WROUND_W-1:0] round_base[0:7];
  reg [JF_WROUND_W-1:0] round_high[0:7];
  reg [COUNT_W-1:0] live_count[0:7];

  wire [JF_CLASS_W-1:0] enter_class = enter_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  wire [JF_ROUND_W-1:0] enter_round = enter_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];
  wire [JF_WROUND_W-1:0] enter_wround = enter_wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];
  wire [JF_CLASS_W-1:0] pop_class = pop_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  wire [JF_ROUND_W-1:0] pop_round = pop_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];
  wire [JF_CLASS_W-1:0] root_class = root_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  wire [JF_ROUND_W-1:0] root_round = root_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];

  // Live rounds of one class lie within 2^12 of each other, so 13-bit
  // differences order them exactly.
  wire [JF_ROUND_W-1:0] young_from_pop = root_round - pop_round;
  wire [JF_ROUND_W-1:0] enter_from_taken;

  // Young head skipped by the pop
  wire young_skip = tree_first_young && (tree_pop_entry != tree_first_entry) &&
       (root_class == pop_class) && young_from_pop[JF_ROUND_W-1];
  wire [JF_ROUND_W-1:0] taken_round = young_skip ? root_round : pop_round;

  // Taken round unwrap against the class round base
  wire [JF_WROUND_W-1:0] pop_base = round_base[pop_class];
  wire [JF_ROUND_W-1:0] taken_delta = taken_round - pop_base[JF_ROUND_W-1:0];
  wire taken_carry = taken_round < pop_base[JF_ROUND_W-1:0];
  wire [ROUND_UPPER_W-1:0] pop_upper = pop_base[JF_WROUND_W-1:JF_ROUND_W];
  wire [  ROUND_UPPER_W-1:0] taken_upper = (taken_delta[JF_ROUND_W-1] == taken_carry) ? pop_upper :
                                           taken_carry ? pop_upper + 1'b1 : pop_upper - 1'b1;
  wire [JF_WROUND_W-1:0] taken_wround = {taken_upper, taken_round};

  assign enter_from_taken = enter_round - taken_round;
  wire enter_below_taken = enter_from_taken[JF_ROUND_W-1];

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_class
      wire enter_here = enter && (enter_class == k);
      wire take_here = take && (pop_class == k);
      wire class_empty = (live_count[k] == {COUNT_W{1'b0}});
      wire [JF_ROUND_W-1:0] round_from_base = enter_round - round_base[k][JF_ROUND_W-1:0];
      wire [JF_ROUND_W-1:0] round_from_high = enter_round - round_high[k][JF_ROUND_W-1:0];
      wire round_below_base = round_from_base[JF_ROUND_W-1];
      wire round_above_high = !round_from_high[JF_ROUND_W-1] &&
           (round_from_high != {JF_ROUND_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_base[k] <= {JF_WROUND_W{1'b0}};
          round_high[k] <= {JF_WROUND_W{1'b0}};
          live_count[k] <= {COUNT_W{1'b0}};
        end else if (sp_mode) begin
          live_count[k] <= live_count[k] + {{(COUNT_W - 1) {1'b0}}, enter_here} -
              {{(COUNT_W - 1) {1'b0}}, take_here};

          if (enter_here && class_empty) begin
            round_base[k] <= enter_wround;
            round_high[k] <= enter_wround;
          end else if (enter_here) begin
            if (round_above_high) begin
              round_high[k] <= enter_wround;
            end
            if (take_here) begin
              round_base[k] <= enter_below_taken ? enter_wround : taken_wround;
            end else if (round_below_base) begin
              round_base[k] <= enter_wround;
            end
          end else if (take_here) begin
            round_base[k] <= taken_wround;
          end
        end
      end

      assign sp_rb[k*JF_WROUND_W+:JF_WROUND_W] = round_base[k];
      assign sp_rh[k*JF_WROUND_W+:JF_WROUND_W] = round_high[k];
      assign sp_empty[k] = class_empty;
    end
  endgenerate

endmodule
