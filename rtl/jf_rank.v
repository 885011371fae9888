// ============================================================================
// jf_rank.v : rank engine, policy state and key windows
// ============================================================================

module jf_rank (
    clk,
    rst_n,
    regs_policy,
    regs_wfq_shift,
    qm_e0_valid,
    qm_e0_queue,
    qm_e0_len,
    qm_e0_hrank,
    qm_e0_tick,
    qm_e2_class,
    qm_e2_cost,
    qm_e2_budget,
    qm_e4_valid,
    qm_e4_commit,
    qm_e4_head_pre,
    rank_e4_wkey,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_empty,
    aft_enter_wkey,
    rank_base_w,
    rank_high_w,
    rank_sp_rb,
    rank_sp_rh,
    rank_sp_empty,
    rank_base_new,
    rank_base_old,
    rank_base_pick_old,
    rank_high_new,
    rank_high_old,
    rank_high_pick_old,
    rank_sp_rb_new,
    rank_sp_rb_old,
    rank_sp_rb_pick_old,
    rank_sp_rh_new,
    rank_sp_rh_old,
    rank_sp_rh_pick_old,
    rank_init_done
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire [JF_POLICY_W-1:0]          regs_policy;
  input  wire [3:0]                      regs_wfq_shift;

  // Enqueue pipeline
  input  wire                            qm_e0_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_e0_queue;
  input  wire [JF_LEN_W-1:0]             qm_e0_len;
  input  wire [JF_HRANK_W-1:0]           qm_e0_hrank;
  input  wire [JF_WKEY_W-1:0]            qm_e0_tick;
  input  wire [JF_CLASS_W-1:0]           qm_e2_class;
  input  wire [JF_COST_W-1:0]            qm_e2_cost;
  input  wire [JF_BUDGET_W-1:0]          qm_e2_budget;
  input  wire                            qm_e4_valid;
  input  wire                            qm_e4_commit;
  input  wire                            qm_e4_head_pre;
  output wire [JF_WKEY_W-1:0]            rank_e4_wkey;

  // Tree operations, observed
  input  wire                            tree_op_valid;
  input  wire                            tree_op_ready;
  input  wire [JF_OP_W-1:0]              tree_op_kind;
  input  wire [JF_ENTRY_W-1:0]           tree_pop_entry;
  input  wire                            tree_first_valid;
  input  wire [JF_ENTRY_W-1:0]           tree_first_entry;
  input  wire                            tree_first_young;
  input  wire                            tree_empty;
  input  wire [JF_WKEY_W-1:0]            aft_enter_wkey;

  // Window registers
  output wire [JF_WKEY_W-1:0]            rank_base_w;
  output wire [JF_WKEY_W-1:0]            rank_high_w;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rb;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rh;
  output wire [7:0]                      rank_sp_empty;
  output wire [JF_WKEY_W-1:0]         rank_base_new;
  output wire [JF_WKEY_W-1:0]         rank_base_old;
  output wire                         rank_base_pick_old;
  output wire [JF_WKEY_W-1:0]         rank_high_new;
  output wire [JF_WKEY_W-1:0]         rank_high_old;
  output wire                         rank_high_pick_old;
  output wire [8*JF_WROUND_W-1:0]     rank_sp_rb_new;
  output wire [8*JF_WROUND_W-1:0]     rank_sp_rb_old;
  output wire [7:0]                   rank_sp_rb_pick_old;
  output wire [8*JF_WROUND_W-1:0]     rank_sp_rh_new;
  output wire [8*JF_WROUND_W-1:0]     rank_sp_rh_old;
  output wire [7:0]                   rank_sp_rh_pick_old;
  output wire                            rank_init_done;

  // verilog_format: off
  localparam integer STATE_W    = JF_WKEY_W + JF_WROUND_W;
  localparam integer FINISH_LSB = 0;
  localparam integer ROUND_LSB  = JF_WKEY_W;
  localparam integer PRODUCT_W  = JF_LEN_W + JF_COST_W;
  localparam integer UPPER_W    = JF_WKEY_W - JF_KEY_W;
  localparam integer TICK_LSB   = 6;

  localparam [JF_QUEUE_AW-1:0] LAST_QUEUE = {JF_QUEUE_AW{1'b1}};
  // verilog_format: on

  wire sp_mode = (regs_policy == JF_POL_SP);
  wire wfq_mode = (regs_policy == JF_POL_WFQ);

  // ==========================================================================
  // Key windows
  // ==========================================================================

  jf_rank_window u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .sp_mode          (sp_mode),
      .tree_op_valid    (tree_op_valid),
      .tree_op_ready    (tree_op_ready),
      .tree_op_kind     (tree_op_kind),
      .tree_pop_entry   (tree_pop_entry),
      .tree_first_valid (tree_first_valid),
      .tree_first_entry (tree_first_entry),
      .tree_first_young (tree_first_young),
      .tree_empty       (tree_empty),
      .enter_wkey       (aft_enter_wkey),
      .base_w           (rank_base_w),
      .high_w           (rank_high_w),
      .sp_rb            (rank_sp_rb),
      .sp_rh            (rank_sp_rh),
      .sp_empty         (rank_sp_empty),
      .base_new_w       (rank_base_new),
      .base_old_w       (rank_base_old),
      .base_pick_old    (rank_base_pick_old),
      .high_new_w       (rank_high_new),
      .high_old_w       (rank_high_old),
      .high_pick_old    (rank_high_pick_old),
      .sp_rb_new        (rank_sp_rb_new),
      .sp_rb_old        (rank_sp_rb_old),
      .sp_rb_pick_old   (rank_sp_rb_pick_old),
      .sp_rh_new        (rank_sp_rh_new),
      .sp_rh_old        (rank_sp_rh_old),
      .sp_rh_pick_old   (rank_sp_rh_pick_old)
  );

  // ==========================================================================
  // Policy state and initialization sweep
  // ==========================================================================

  reg  [JF_QUEUE_AW-1:0] init_queue;
  reg                    init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_queue <= {JF_QUEUE_AW{1'b0}};
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_queue <= init_queue + 1'b1;
      if (init_queue == LAST_QUEUE) begin
        init_done <= 1'b1;
      end
    end
  end

  assign rank_init_done = init_done;

  wire                   e4_write;
  reg  [JF_QUEUE_AW-1:0] e4_queue;
  wire [    STATE_W-1:0] e4_state_new;
  wire [    STATE_W-1:0] state_rd_data;

  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (STATE_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (e4_write || !init_done),
      .wr_addr(init_done ? e4_queue : init_queue),
      .wr_data(init_done ? e4_state_new : {STATE_W{1'b0}}),
      .rd_en  (qm_e0_valid),
      .rd_addr(qm_e0_queue),
      .rd_data(state_rd_data)
  );

  // ==========================================================================
  // E1 : policy state read, bypass of the write made during E0
  // ==========================================================================

  reg                    e1_valid;
  reg  [JF_QUEUE_AW-1:0] e1_queue;
  reg  [   JF_LEN_W-1:0] e1_len;
  reg  [ JF_HRANK_W-1:0] e1_hrank;
  reg  [  JF_WKEY_W-1:0] e1_tick;
  reg                    e1_bypass;
  reg  [    STATE_W-1:0] e1_bypass_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid  <= 1'b0;
      e1_bypass <= 1'b0;
    end else begin
      e1_valid  <= qm_e0_valid;
      e1_bypass <= e4_write && (e4_queue == qm_e0_queue);
    end
  end

  always @(posedge clk) begin
    e1_queue        <= qm_e0_queue;
    e1_len          <= qm_e0_len;
    e1_hrank        <= qm_e0_hrank;
    e1_tick         <= qm_e0_tick;
    e1_bypass_state <= e4_state_new;
  end

  wire [STATE_W-1:0] e1_state = e1_bypass ? e1_bypass_state : state_rd_data;

  // ==========================================================================
  // E2 : WFQ product, EDF deadline, SRPT units
  // ==========================================================================

  reg                    e2_valid;
  reg  [JF_QUEUE_AW-1:0] e2_queue;
  reg  [   JF_LEN_W-1:0] e2_len;
  reg  [ JF_HRANK_W-1:0] e2_hrank;
  reg  [  JF_WKEY_W-1:0] e2_tick;
  reg  [    STATE_W-1:0] e2_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
    end else begin
      e2_valid <= e1_valid;
    end
  end

  always @(posedge clk) begin
    e2_queue <= e1_queue;
    e2_len   <= e1_len;
    e2_hrank <= e1_hrank;
    e2_tick  <= e1_tick;
    e2_state <= (e4_write && (e4_queue == e1_queue)) ? e4_state_new : e1_state;
  end

  wire [PRODUCT_W-1:0] e2_product = e2_len * qm_e2_cost;
  wire [PRODUCT_W-1:0] e2_offset = e2_product >> regs_wfq_shift;
  wire [JF_WKEY_W-1:0] e2_deadline = e2_tick + {{(JF_WKEY_W - JF_BUDGET_W) {1'b0}}, qm_e2_budget};
  wire [JF_UNITS_W-1:0] e2_units = {1'b0, e2_len[JF_LEN_W-1:TICK_LSB]} +
       {{(JF_UNITS_W - 1) {1'b0}}, |e2_len[TICK_LSB-1:0]};

  // ==========================================================================
  // E3 : both candidates, late pick of the E4 write of the same queue
  // ==========================================================================

  reg                    e3_valid;
  reg  [JF_QUEUE_AW-1:0] e3_queue;
  reg  [ JF_HRANK_W-1:0] e3_hrank;
  reg  [ JF_CLASS_W-1:0] e3_class;
  reg  [  PRODUCT_W-1:0] e3_offset;
  reg  [  JF_WKEY_W-1:0] e3_deadline;
  reg  [ JF_UNITS_W-1:0] e3_units;
  reg  [    STATE_W-1:0] e3_state;
  reg                    e3_same;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid <= 1'b0;
      e3_same  <= 1'b0;
    end else begin
      e3_valid <= e2_valid;
      e3_same  <= e2_valid && e3_valid && (e2_queue == e3_queue);
    end
  end

  always @(posedge clk) begin
    e3_queue    <= e2_queue;
    e3_hrank    <= e2_hrank;
    e3_class    <= qm_e2_class;
    e3_offset   <= e2_offset;
    e3_deadline <= e2_deadline;
    e3_units    <= e2_units;
    e3_state    <= (e4_write && (e4_queue == e2_queue)) ? e4_state_new : e2_state;
  end

  // Host rank unwrapped against the base
  wire [   JF_KEY_W-1:0] host_delta = e3_hrank - rank_base_w[JF_KEY_W-1:0];
  wire                   host_carry = e3_hrank < rank_base_w[JF_KEY_W-1:0];
  wire [    UPPER_W-1:0] base_upper = rank_base_w[JF_WKEY_W-1:JF_KEY_W];
  wire [    UPPER_W-1:0] host_upper = (host_delta[JF_KEY_W-1] == host_carry) ? base_upper :
                                      host_carry ? base_upper + 1'b1 : base_upper - 1'b1;
  wire [  JF_WKEY_W-1:0] host_rank = {host_upper, e3_hrank};

  wire [JF_WROUND_W-1:0] class_base = rank_sp_rb[e3_class*JF_WROUND_W+:JF_WROUND_W];
  wire [  JF_WKEY_W-1:0] wfq_start = rank_base_w + {{(JF_WKEY_W - PRODUCT_W) {1'b0}}, e3_offset};
  wire [JF_WROUND_W-1:0] sp_round = class_base + 1'b1;

  reg  [  JF_WKEY_W-1:0] head_rank;

  always @(*) begin
    case (regs_policy)
      JF_POL_SP:   head_rank = {e3_class, sp_round};
      JF_POL_WFQ:  head_rank = wfq_start;
      JF_POL_EDF:  head_rank = e3_deadline;
      JF_POL_SRPT: head_rank = {{(JF_WKEY_W - JF_UNITS_W) {1'b0}}, e3_units};
      default:     head_rank = host_rank;
    endcase
  end

  // Rank of a beat behind others of its queue, given the queue's policy state
  function [JF_WKEY_W-1:0] backlog_rank;
    input [JF_POLICY_W-1:0] policy;
    input [STATE_W-1:0] state;
    input [JF_WKEY_W-1:0] base;
    input [JF_WKEY_W-1:0] start_rank;
    input [PRODUCT_W-1:0] offset;
    input [JF_CLASS_W-1:0] sp_class;
    input [JF_WROUND_W-1:0] round_base;
    input [JF_WKEY_W-1:0] other_rank;
    reg [JF_WKEY_W-1:0] finish;
    reg [JF_WKEY_W-1:0] finish_gap;
    reg [JF_WROUND_W-1:0] round;
    reg [JF_WROUND_W-1:0] round_gap;
    reg finish_ahead;
    reg round_ahead;
    begin
      finish       = state[FINISH_LSB+:JF_WKEY_W];
      round        = state[ROUND_LSB+:JF_WROUND_W];
      finish_gap   = finish - base;
      round_gap    = round - round_base;
      finish_ahead = !finish_gap[JF_WKEY_W-1] && (finish_gap != {JF_WKEY_W{1'b0}});
      round_ahead  = !round_gap[JF_WROUND_W-1] && (round_gap != {JF_WROUND_W{1'b0}});
      case (policy)
        JF_POL_SP: backlog_rank = {sp_class, round_ahead ? round + 1'b1 : round_base + 1'b1};
        JF_POL_WFQ:
        backlog_rank = finish_ahead ?
            finish + {{(JF_WKEY_W - PRODUCT_W) {1'b0}}, offset} : start_rank;
        default: backlog_rank = other_rank;
      endcase
    end
  endfunction

  wire [STATE_W-1:0] e4_state_head;
  wire [STATE_W-1:0] e4_state_back;

  // One candidate per policy state the beat may see: its own, or the E4 beat
  // of the same queue committing as a head arrival or behind others. The
  // E4 outcome is known late in the cycle, so all three are computed.
  wire [JF_WKEY_W-1:0] back_own = backlog_rank(
      regs_policy, e3_state, rank_base_w, wfq_start, e3_offset, e3_class, class_base, head_rank
  );
  wire [JF_WKEY_W-1:0] back_after_head = backlog_rank(
      regs_policy, e4_state_head, rank_base_w, wfq_start, e3_offset, e3_class, class_base, head_rank
  );
  wire [JF_WKEY_W-1:0] back_after_back = backlog_rank(
      regs_policy, e4_state_back, rank_base_w, wfq_start, e3_offset, e3_class, class_base, head_rank
  );

  wire e3_follow = e3_same && e4_write;

  // ==========================================================================
  // E4 : pick by head_pre, policy state write
  // ==========================================================================

  reg e4_valid;
  reg [JF_WKEY_W-1:0] e4_head_rank;
  reg [JF_WKEY_W-1:0] e4_back_rank;
  reg [STATE_W-1:0] e4_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e4_valid <= 1'b0;
    end else begin
      e4_valid <= e3_valid;
    end
  end

  always @(posedge clk) begin
    e4_queue     <= e3_queue;
    e4_head_rank <= head_rank;
    e4_back_rank <= !e3_follow ? back_own : qm_e4_head_pre ? back_after_head : back_after_back;
    e4_state     <= e3_follow ? e4_state_new : e3_state;
  end

  assign rank_e4_wkey = qm_e4_head_pre ? e4_head_rank : e4_back_rank;

  wire [  JF_WKEY_W-1:0] e4_finish = e4_state[FINISH_LSB+:JF_WKEY_W];
  wire [JF_WROUND_W-1:0] e4_round = e4_state[ROUND_LSB+:JF_WROUND_W];

  assign e4_state_head = {
    sp_mode ? e4_head_rank[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W] : e4_round,
    wfq_mode ? e4_head_rank : e4_finish
  };
  assign e4_state_back = {
    sp_mode ? e4_back_rank[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W] : e4_round,
    wfq_mode ? e4_back_rank : e4_finish
  };
  assign e4_state_new = qm_e4_head_pre ? e4_state_head : e4_state_back;

  assign e4_write = e4_valid && qm_e4_valid && qm_e4_commit;

endmodule
