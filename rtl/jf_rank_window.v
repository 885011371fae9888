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
    sp_rb,
    sp_rh,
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
    sp_rh_pick_old
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            sp_mode;
  input  wire                            tree_op_valid;
  input  wire                            tree_op_ready;
  input  wire [JF_OP_W-1:0]              tree_op_kind;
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

  // Register pairs behind each window value and the pick between them, for
  // clamp tests that must not wait for the picked value
  output wire [JF_WKEY_W-1:0]            base_new_w;
  output wire [JF_WKEY_W-1:0]            base_old_w;
  output wire                            base_pick_old;
  output wire [JF_WKEY_W-1:0]            high_new_w;
  output wire [JF_WKEY_W-1:0]            high_old_w;
  output wire                            high_pick_old;
  output wire [8*JF_WROUND_W-1:0]        sp_rb_new;
  output wire [8*JF_WROUND_W-1:0]        sp_rb_old;
  output wire [7:0]                      sp_rb_pick_old;
  output wire [8*JF_WROUND_W-1:0]        sp_rh_new;
  output wire [8*JF_WROUND_W-1:0]        sp_rh_old;
  output wire [7:0]                      sp_rh_pick_old;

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

  // The clamped rank of an entering entry arrives late, so it is registered
  // as it is, beside the value it must be compared with, and the min or max
  // is taken at the start of the next cycle. Every live key and every clamped
  // entering key lie within 2^15 of each other here, so the low 16 bits decide
  // the 32-bit compares exactly.
  reg [JF_WKEY_W-1:0] base_new;
  reg [JF_WKEY_W-1:0] base_old;
  reg base_pick;
  reg [JF_WKEY_W-1:0] high_new;
  reg [JF_WKEY_W-1:0] high_old;
  reg high_pick;

  wire [JF_KEY_W-1:0] base_gap = base_new[JF_KEY_W-1:0] - base_old[JF_KEY_W-1:0];
  wire [JF_KEY_W-1:0] high_gap = high_new[JF_KEY_W-1:0] - high_old[JF_KEY_W-1:0];
  wire high_raised = !high_gap[JF_KEY_W-1] && (high_gap != {JF_KEY_W{1'b0}});

  assign base_w = (base_pick && !base_gap[JF_KEY_W-1]) ? base_old : base_new;
  assign high_w = (high_pick && !high_raised) ? high_old : high_new;

  assign base_new_w = base_new;
  assign base_old_w = base_old;
  assign base_pick_old  = base_pick && !base_gap[JF_KEY_W-1];
  assign high_new_w = high_new;
  assign high_old_w = high_old;
  assign high_pick_old  = high_pick && !high_raised;

  // Root unwrap against the base
  wire [JF_KEY_W-1:0] root_delta = root_key - base_w[JF_KEY_W-1:0];
  wire root_carry = root_key < base_w[JF_KEY_W-1:0];
  wire [UPPER_W-1:0] base_upper = base_w[JF_WKEY_W-1:JF_KEY_W];
  wire [  UPPER_W-1:0] root_upper = (root_delta[JF_KEY_W-1] == root_carry) ? base_upper :
                                    root_carry ? base_upper + 1'b1 : base_upper - 1'b1;
  wire [JF_WKEY_W-1:0] root_wkey = {root_upper, root_key};

  wire global_enter = !sp_mode && enter;
  wire global_pick = global_enter && !tree_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_new  <= {JF_WKEY_W{1'b0}};
      base_old  <= {JF_WKEY_W{1'b0}};
      base_pick <= 1'b0;
      high_new  <= {JF_WKEY_W{1'b0}};
      high_old  <= {JF_WKEY_W{1'b0}};
      high_pick <= 1'b0;
    end else begin
      base_pick <= global_pick;
      high_pick <= global_pick;
      base_old  <= root_wkey;
      high_old  <= high_w;
      high_new  <= global_enter ? enter_wkey : high_w;
      if (global_enter) begin
        base_new <= enter_wkey;
      end else if (!sp_mode && !tree_empty) begin
        base_new <= root_wkey;
      end else begin
        base_new <= base_w;
      end
    end
  end

  // ==========================================================================
  // SP class windows
  // ==========================================================================

  reg [JF_WROUND_W-1:0] round_base_new[0:7];
  reg [JF_WROUND_W-1:0] round_base_old[0:7];
  reg [7:0] round_base_pick;
  reg [JF_WROUND_W-1:0] round_high_new[0:7];
  reg [JF_WROUND_W-1:0] round_high_old[0:7];
  reg [7:0] round_high_pick;
  reg [COUNT_W-1:0] live_count[0:7];
  wire [JF_WROUND_W-1:0] round_base[0:7];
  wire [JF_WROUND_W-1:0] round_high[0:7];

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
  wire [JF_WROUND_W-1:0] pop_base = round_base[pop_class];
  wire [JF_ROUND_W-1:0] taken_delta = taken_round - pop_base[JF_ROUND_W-1:0];
  wire taken_carry = taken_round < pop_base[JF_ROUND_W-1:0];
  wire [ROUND_UPPER_W-1:0] pop_upper = pop_base[JF_WROUND_W-1:JF_ROUND_W];
  wire [ROUND_UPPER_W-1:0] taken_upper = (taken_delta[JF_ROUND_W-1] == taken_carry) ? pop_upper :
                                         taken_carry ? pop_upper + 1'b1 : pop_upper - 1'b1;
  wire [JF_WROUND_W-1:0] taken_wround = {taken_upper, taken_round};

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_class
      wire enter_here = sp_mode && enter && (enter_class == k);
      wire take_here = sp_mode && take && (pop_class == k);
      wire class_empty = (live_count[k] == {COUNT_W{1'b0}});
      wire class_pick = enter_here && !class_empty;

      // The entering class is known late, so the count only selects between
      // results computed from the register
      wire [COUNT_W-1:0] count_up = live_count[k] + 1'b1;
      wire [COUNT_W-1:0] count_down = live_count[k] - 1'b1;
      wire [COUNT_W-1:0] count_next = (enter_here == take_here) ? live_count[k] :
                                      enter_here ? count_up : count_down;

      wire [JF_ROUND_W-1:0] round_base_gap = round_base_new[k][JF_ROUND_W-1:0] -
          round_base_old[k][JF_ROUND_W-1:0];
      wire [JF_ROUND_W-1:0] round_high_gap = round_high_new[k][JF_ROUND_W-1:0] -
          round_high_old[k][JF_ROUND_W-1:0];
      wire round_raised = !round_high_gap[JF_ROUND_W-1] && (round_high_gap != {JF_ROUND_W{1'b0}});

      assign round_base[k] = (round_base_pick[k] && !round_base_gap[JF_ROUND_W-1]) ?
          round_base_old[k] : round_base_new[k];
      assign round_high[k] = (round_high_pick[k] && !round_raised) ?
          round_high_old[k] : round_high_new[k];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_base_new[k]  <= {JF_WROUND_W{1'b0}};
          round_base_old[k]  <= {JF_WROUND_W{1'b0}};
          round_base_pick[k] <= 1'b0;
          round_high_new[k]  <= {JF_WROUND_W{1'b0}};
          round_high_old[k]  <= {JF_WROUND_W{1'b0}};
          round_high_pick[k] <= 1'b0;
          live_count[k]      <= {COUNT_W{1'b0}};
        end else begin
          live_count[k] <= count_next;

          // A pop of the class sets the base, and an entry of a REPLACE of the
          // same class competes with the popped round rather than the old base
          round_base_pick[k] <= class_pick;
          round_high_pick[k] <= class_pick;
          round_base_old[k] <= take_here ? taken_wround : round_base[k];
          round_high_old[k] <= round_high[k];
          round_high_new[k] <= enter_here ? enter_wround : round_high[k];
          if (enter_here) begin
            round_base_new[k] <= enter_wround;
          end else if (take_here) begin
            round_base_new[k] <= taken_wround;
          end else begin
            round_base_new[k] <= round_base[k];
          end
        end
      end

      assign sp_rb[k*JF_WROUND_W+:JF_WROUND_W] = round_base[k];
      assign sp_rh[k*JF_WROUND_W+:JF_WROUND_W] = round_high[k];
      assign sp_empty[k] = class_empty;

      assign sp_rb_new[k*JF_WROUND_W+:JF_WROUND_W] = round_base_new[k];
      assign sp_rb_old[k*JF_WROUND_W+:JF_WROUND_W] = round_base_old[k];
      assign sp_rb_pick_old[k] = round_base_pick[k] && !round_base_gap[JF_ROUND_W-1];
      assign sp_rh_new[k*JF_WROUND_W+:JF_WROUND_W] = round_high_new[k];
      assign sp_rh_old[k*JF_WROUND_W+:JF_WROUND_W] = round_high_old[k];
      assign sp_rh_pick_old[k] = round_high_pick[k] && !round_raised;
    end
  endgenerate

endmodule
