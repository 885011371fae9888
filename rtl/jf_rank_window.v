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
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_empty,
    enter_wkey,
    base_w,
    high_w,
    empty_w,
    sp_rb,
    sp_rh,
    base_q,
    high_q,
    sp_rb_q,
    sp_rh_q,
    sp_empty_q
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // The tree inputs and the mode are the registered observations of the
  // previous cycle, and enter_wkey is the clamped rank of that cycle's entry
  input wire clk;
  input wire rst_n;
  input wire sp_mode;
  input wire tree_op_valid;
  input wire tree_op_ready;
  input wire [JF_OP_W-1:0] tree_op_kind;
  input wire [JF_ENTRY_W-1:0] tree_pop_entry;
  input wire tree_first_valid;
  input wire [JF_ENTRY_W-1:0] tree_first_entry;
  input wire tree_first_young;
  input wire tree_empty;
  input wire [JF_WKEY_W-1:0] enter_wkey;

  // Window in force
  output wire [JF_WKEY_W-1:0] base_w;
  output wire [JF_WKEY_W-1:0] high_w;
  output wire empty_w;
  output wire [8*JF_WROUND_W-1:0] sp_rb;
  output wire [8*JF_WROUND_W-1:0] sp_rh;

  // Window registers
  output wire [JF_WKEY_W-1:0] base_q;
  output wire [JF_WKEY_W-1:0] high_q;
  output wire [8*JF_WROUND_W-1:0] sp_rb_q;
  output wire [8*JF_WROUND_W-1:0] sp_rh_q;
  output wire [7:0] sp_empty_q;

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

  // Every live key and every clamped entering key lie within 2^15 of the
  // base, so the low 16 bits decide the 32-bit compares exactly.
  reg [JF_WKEY_W-1:0] base_r;
  reg [JF_WKEY_W-1:0] high_r;

  wire global_enter = !sp_mode && enter;
  wire global_fresh = global_enter && tree_empty;

  wire [JF_KEY_W-1:0] enter_from_base = enter_wkey[JF_KEY_W-1:0] - base_r[JF_KEY_W-1:0];
  wire [JF_KEY_W-1:0] enter_from_high = enter_wkey[JF_KEY_W-1:0] - high_r[JF_KEY_W-1:0];
  wire enter_raises = !enter_from_high[JF_KEY_W-1] && (enter_from_high != {JF_KEY_W{1'b0}});

  assign base_w = !global_enter ? base_r :
                  (global_fresh || enter_from_base[JF_KEY_W-1]) ? enter_wkey : base_r;
  assign high_w = !global_enter ? high_r : (global_fresh || enter_raises) ? enter_wkey : high_r;
  assign empty_w = tree_empty && !global_enter;

  // Root unwrap against the base
  wire [JF_KEY_W-1:0] root_delta = root_key - base_r[JF_KEY_W-1:0];
  wire root_carry = root_key < base_r[JF_KEY_W-1:0];
  wire [UPPER_W-1:0] base_upper = base_r[JF_WKEY_W-1:JF_KEY_W];
  wire [  UPPER_W-1:0] root_upper = (root_delta[JF_KEY_W-1] == root_carry) ? base_upper :
                                    root_carry ? base_upper + 1'b1 : base_upper - 1'b1;
  wire [JF_WKEY_W-1:0] root_wkey = {root_upper, root_key};

  wire [JF_KEY_W-1:0] enter_from_root = enter_wkey[JF_KEY_W-1:0] - root_key;
  wire [JF_WKEY_W-1:0] base_next = (!global_enter) ? root_wkey :
                                   enter_from_root[JF_KEY_W-1] ? enter_wkey : root_wkey;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_r <= {JF_WKEY_W{1'b0}};
      high_r <= {JF_WKEY_W{1'b0}};
    end else begin
      high_r <= high_w;
      if (global_fresh) begin
        base_r <= enter_wkey;
      end else if (!sp_mode && !tree_empty) begin
        base_r <= base_next;
      end
    end
  end

  assign base_q = base_r;
  assign high_q = high_r;

  // ==========================================================================
  // SP class windows
  // ==========================================================================

  reg [JF_WROUND_W-1:0] round_base_r[0:7];
  reg [JF_WROUND_W-1:0] round_high_r[0:7];
  reg [COUNT_W-1:0] live_count[0:7];
  reg [7:0] class_empty_r;
  wire [JF_WROUND_W-1:0] round_base[0:7];

  wire [JF_CLASS_W-1:0] enter_class = enter_wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  wire [JF_WROUND_W-1:0] enter_wround = enter_wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];
  wire [JF_CLASS_W-1:0] pop_class = pop_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  wire [JF_ROUND_W-1:0] pop_round = pop_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];
  wire [JF_CLASS_W-1:0] root_class = root_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W];
  wire [JF_ROUND_W-1:0] root_round = root_key[JF_SPKEY_ROUND_LSB+:JF_ROUND_W];

  // Live rounds of one class lie within 2^12 of each other, so 13-bit
  // differences order them exactly.
  wire [JF_ROUND_W-1:0] young_from_pop = root_round - pop_round;

  // Young head skipped by the pop
  wire young_skip = tree_first_young && (tree_pop_entry != tree_first_entry) &&
       (root_class == pop_class) && young_from_pop[JF_ROUND_W-1];
  wire [JF_ROUND_W-1:0] taken_round = young_skip ? root_round : pop_round;

  // Taken round unwrap against the class round base
  wire [JF_WROUND_W-1:0] pop_base = round_base_r[pop_class];
  wire [JF_ROUND_W-1:0] taken_delta = taken_round - pop_base[JF_ROUND_W-1:0];
  wire taken_carry = taken_round < pop_base[JF_ROUND_W-1:0];
  wire [ROUND_UPPER_W-1:0] pop_upper = pop_base[JF_WROUND_W-1:JF_ROUND_W];
  wire [ROUND_UPPER_W-1:0] taken_upper = (taken_delta[JF_ROUND_W-1] == taken_carry) ? pop_upper :
                                         taken_carry ? pop_upper + 1'b1 : pop_upper - 1'b1;
  wire [JF_WROUND_W-1:0] taken_wround = {taken_upper, taken_round};

  // A REPLACE that enters its own class keeps the lower of the two rounds
  wire [JF_ROUND_W-1:0] enter_from_taken = enter_wround[JF_ROUND_W-1:0] - taken_round;
  wire [JF_WROUND_W-1:0] taken_or_enter = enter_from_taken[JF_ROUND_W-1] ? enter_wround :
      taken_wround;

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_class
      wire enter_here = sp_mode && enter && (enter_class == k);
      wire take_here = sp_mode && take && (pop_class == k);
      wire class_fresh = enter_here && class_empty_r[k];

      wire [COUNT_W-1:0] count_up = live_count[k] + 1'b1;
      wire [COUNT_W-1:0] count_down = live_count[k] - 1'b1;
      wire [COUNT_W-1:0] count_next = (enter_here == take_here) ? live_count[k] :
                                      enter_here ? count_up : count_down;

      wire [JF_ROUND_W-1:0] enter_from_round_base = enter_wround[JF_ROUND_W-1:0] -
          round_base_r[k][JF_ROUND_W-1:0];
      wire [JF_ROUND_W-1:0] enter_from_round_high = enter_wround[JF_ROUND_W-1:0] -
          round_high_r[k][JF_ROUND_W-1:0];
      wire round_raised = !enter_from_round_high[JF_ROUND_W-1] &&
           (enter_from_round_high != {JF_ROUND_W{1'b0}});

      wire [JF_WROUND_W-1:0] round_high = (class_fresh || (enter_here && round_raised)) ?
          enter_wround : round_high_r[k];

      assign round_base[k] = (class_fresh || (enter_here && enter_from_round_base[JF_ROUND_W-1])) ?
          enter_wround : round_base_r[k];

      // A pop of the class sets the base to the taken round
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_base_r[k]  <= {JF_WROUND_W{1'b0}};
          round_high_r[k]  <= {JF_WROUND_W{1'b0}};
          live_count[k]    <= {COUNT_W{1'b0}};
          class_empty_r[k] <= 1'b1;
        end else begin
          live_count[k]    <= count_next;
          class_empty_r[k] <= (count_next == {COUNT_W{1'b0}});
          round_high_r[k]  <= round_high;
          if (take_here) begin
            round_base_r[k] <= enter_here ? taken_or_enter : taken_wround;
          end else begin
            round_base_r[k] <= round_base[k];
          end
        end
      end

      assign sp_rb[k*JF_WROUND_W+:JF_WROUND_W]   = round_base[k];
      assign sp_rh[k*JF_WROUND_W+:JF_WROUND_W]   = round_high;

      assign sp_rb_q[k*JF_WROUND_W+:JF_WROUND_W] = round_base_r[k];
      assign sp_rh_q[k*JF_WROUND_W+:JF_WROUND_W] = round_high_r[k];
    end
  endgenerate

  assign sp_empty_q = class_empty_r;

endmodule
