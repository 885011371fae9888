// ============================================================================
// jf_rank.v : rank engine, policy state and key windows
// ============================================================================

module jf_rank (
    clk,
    rst_n,
    regs_policy,
    regs_wfq_shift,
    qm_valid_e0,
    qm_queue_e0,
    qm_len_e0,
    qm_hrank_e0,
    qm_tick_e0,
    qm_class_e2,
    qm_cost_e2,
    qm_budget_e2,
    qm_valid_e4,
    qm_commit_e4,
    qm_head_pre_e4,
    rank_wkey_e4,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_empty,
    aft_enter_wkey,
    aft_push_head_valid,
    aft_push_head_wkey,
    rank_base_w,
    rank_high_w,
    rank_sp_rb,
    rank_sp_rh,
    rank_base_q,
    rank_high_q,
    rank_sp_rb_q,
    rank_sp_rh_q,
    rank_sp_empty_q,
    rank_init_done
);

  // verilog_format: off
`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire [JF_POLICY_W-1:0]          regs_policy;
  input  wire [3:0]                      regs_wfq_shift;

  // Enqueue pipeline
  input  wire                            qm_valid_e0;
  input  wire [JF_QUEUE_AW-1:0]          qm_queue_e0;
  input  wire [JF_LEN_W-1:0]             qm_len_e0;
  input  wire [JF_HRANK_W-1:0]           qm_hrank_e0;
  input  wire [JF_WKEY_W-1:0]            qm_tick_e0;
  input  wire [JF_CLASS_W-1:0]           qm_class_e2;
  input  wire [JF_COST_W-1:0]            qm_cost_e2;
  input  wire [JF_BUDGET_W-1:0]          qm_budget_e2;
  input  wire                            qm_valid_e4;
  input  wire                            qm_commit_e4;
  input  wire                            qm_head_pre_e4;
  output wire [JF_WKEY_W-1:0]            rank_wkey_e4;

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

  // Oldest head arrival waiting in the push FIFO
  input  wire                            aft_push_head_valid;
  input  wire [JF_WKEY_W-1:0]            aft_push_head_wkey;

  // Window in force
  output wire [JF_WKEY_W-1:0]            rank_base_w;
  output wire [JF_WKEY_W-1:0]            rank_high_w;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rb;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rh;

  // Window registers
  output wire [JF_WKEY_W-1:0]            rank_base_q;
  output wire [JF_WKEY_W-1:0]            rank_high_q;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rb_q;
  output wire [8*JF_WROUND_W-1:0]        rank_sp_rh_q;
  output wire [7:0]                      rank_sp_empty_q;
  output wire                            rank_init_done;
// verilog_format: on

  // verilog_format: off
  localparam integer STATE_W    = JF_WKEY_W + JF_WROUND_W;
  localparam integer FINISH_LSB = 0;
  localparam integer ROUND_LSB  = JF_WKEY_W;
  localparam integer PRODUCT_W  = JF_LEN_W + JF_COST_W;
  localparam integer UPPER_W    = JF_WKEY_W - JF_KEY_W;
  localparam integer TICK_LSB   = 6;

  localparam [JF_QUEUE_AW-1:0] LAST_QUEUE = {JF_QUEUE_AW{1'b1}};
  // verilog_format: on

  wire                  sp_mode = (regs_policy == JF_POL_SP);
  wire                  wfq_mode = (regs_policy == JF_POL_WFQ);
  wire                  host_mode = (regs_policy == JF_POL_HOST);

  // ==========================================================================
  // Observed operation
  // ==========================================================================

  // Every tree and op input is registered before the window logic, which
  // then follows the tree one cycle late. aft_enter_wkey is already a
  // register of the tracker and lines up with these.
  reg                   tree_op_valid_q;
  reg                   tree_op_ready_q;
  reg  [   JF_OP_W-1:0] tree_op_kind_q;
  reg  [JF_ENTRY_W-1:0] tree_pop_entry_q;
  reg  [JF_ENTRY_W-1:0] tree_first_entry_q;
  reg                   tree_first_young_q;
  reg                   tree_empty_q;
  reg                   sp_mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_op_valid_q    <= 1'b0;
      tree_op_ready_q    <= 1'b0;
      tree_op_kind_q     <= JF_OP_NONE;
      tree_pop_entry_q   <= {JF_ENTRY_W{1'b0}};
      tree_first_entry_q <= {JF_ENTRY_W{1'b0}};
      tree_first_young_q <= 1'b0;
      tree_empty_q       <= 1'b1;
      sp_mode_q          <= 1'b0;
    end else begin
      tree_op_valid_q    <= tree_op_valid;
      tree_op_ready_q    <= tree_op_ready;
      tree_op_kind_q     <= tree_op_kind;
      tree_pop_entry_q   <= tree_pop_entry;
      tree_first_entry_q <= tree_first_entry;
      tree_first_young_q <= tree_first_young;
      tree_empty_q       <= tree_empty;
      sp_mode_q          <= sp_mode;
    end
  end

  // ==========================================================================
  // Key windows
  // ==========================================================================

  wire window_empty;

  jf_rank_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .sp_mode         (sp_mode_q),
      .tree_op_valid   (tree_op_valid_q),
      .tree_op_ready   (tree_op_ready_q),
      .tree_op_kind    (tree_op_kind_q),
      .tree_pop_entry  (tree_pop_entry_q),
      .tree_first_valid(tree_first_valid),
      .tree_first_entry(tree_first_entry_q),
      .tree_first_young(tree_first_young_q),
      .tree_empty      (tree_empty_q),
      .enter_wkey      (aft_enter_wkey),
      .base_w          (rank_base_w),
      .high_w          (rank_high_w),
      .empty_w         (window_empty),
      .sp_rb           (rank_sp_rb),
      .sp_rh           (rank_sp_rh),
      .base_q          (rank_base_q),
      .high_q          (rank_high_q),
      .sp_rb_q         (rank_sp_rb_q),
      .sp_rh_q         (rank_sp_rh_q),
      .sp_empty_q      (rank_sp_empty_q)
  );

  // ==========================================================================
  // Policy state and initialization sweep
  // ==========================================================================

  reg [JF_QUEUE_AW-1:0] init_queue;
  reg                   init_done;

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

  wire                   write_e4;
  reg                    arrival_valid_e5;
  reg  [  JF_WKEY_W-1:0] arrival_wkey_e5;
  reg  [JF_QUEUE_AW-1:0] queue_e4;
  reg  [  JF_WKEY_W-1:0] head_rank_e4;
  reg  [  JF_WKEY_W-1:0] back_rank_e4;
  wire [    STATE_W-1:0] state_new_e4;
  wire [    STATE_W-1:0] state_rd_data;

  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (STATE_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (write_e4 || !init_done),
      .wr_addr(init_done ? queue_e4 : init_queue),
      .wr_data(init_done ? state_new_e4 : {STATE_W{1'b0}}),
      .rd_en  (qm_valid_e0),
      .rd_addr(qm_queue_e0),
      .rd_data(state_rd_data)
  );

  // ==========================================================================
  // E1 : policy state read, bypass of the write made during E0
  // ==========================================================================

  reg                   valid_e1;
  reg [JF_QUEUE_AW-1:0] queue_e1;
  reg [   JF_LEN_W-1:0] len_e1;
  reg [ JF_HRANK_W-1:0] hrank_e1;
  reg [  JF_WKEY_W-1:0] tick_e1;
  reg                   bypass_e1;
  reg [    STATE_W-1:0] bypass_state_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1  <= 1'b0;
      bypass_e1 <= 1'b0;
    end else begin
      valid_e1  <= qm_valid_e0;
      bypass_e1 <= write_e4 && (queue_e4 == qm_queue_e0);
    end
  end

  always @(posedge clk) begin
    queue_e1        <= qm_queue_e0;
    len_e1          <= qm_len_e0;
    hrank_e1        <= qm_hrank_e0;
    tick_e1         <= qm_tick_e0;
    bypass_state_e1 <= state_new_e4;
  end

  wire [    STATE_W-1:0] state_e1 = bypass_e1 ? bypass_state_e1 : state_rd_data;

  // ==========================================================================
  // E2 : WFQ product, EDF deadline, SRPT units
  // ==========================================================================

  reg                    valid_e2;
  reg  [JF_QUEUE_AW-1:0] queue_e2;
  reg  [   JF_LEN_W-1:0] len_e2;
  reg  [ JF_HRANK_W-1:0] hrank_e2;
  reg  [  JF_WKEY_W-1:0] tick_e2;
  reg  [    STATE_W-1:0] state_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
    end else begin
      valid_e2 <= valid_e1;
    end
  end

  always @(posedge clk) begin
    queue_e2 <= queue_e1;
    len_e2   <= len_e1;
    hrank_e2 <= hrank_e1;
    tick_e2  <= tick_e1;
    state_e2 <= (write_e4 && (queue_e4 == queue_e1)) ? state_new_e4 : state_e1;
  end

  wire [PRODUCT_W-1:0] product_e2 = len_e2 * qm_cost_e2;
  wire [PRODUCT_W-1:0] offset_e2 = product_e2 >> regs_wfq_shift;
  wire [JF_WKEY_W-1:0] deadline_e2 = tick_e2 + {{(JF_WKEY_W - JF_BUDGET_W) {1'b0}}, qm_budget_e2};
  wire [JF_UNITS_W-1:0] units_e2 = {1'b0, len_e2[JF_LEN_W-1:TICK_LSB]} +
       {{(JF_UNITS_W - 1) {1'b0}}, |len_e2[TICK_LSB-1:0]};

  // ==========================================================================
  // E3 : both candidates, late pick of the E4 write of the same queue
  // ==========================================================================

  reg valid_e3;
  reg [JF_QUEUE_AW-1:0] queue_e3;
  reg [JF_HRANK_W-1:0] hrank_e3;
  reg [JF_CLASS_W-1:0] class_e3;
  reg [PRODUCT_W-1:0] offset_e3;
  reg [JF_WKEY_W-1:0] deadline_e3;
  reg [JF_UNITS_W-1:0] units_e3;
  reg [STATE_W-1:0] state_e3;
  reg same_e3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e3 <= 1'b0;
      same_e3  <= 1'b0;
    end else begin
      valid_e3 <= valid_e2;
      same_e3  <= valid_e2 && valid_e3 && (queue_e2 == queue_e3);
    end
  end

  always @(posedge clk) begin
    queue_e3    <= queue_e2;
    hrank_e3    <= hrank_e2;
    class_e3    <= qm_class_e2;
    offset_e3   <= offset_e2;
    deadline_e3 <= deadline_e2;
    units_e3    <= units_e2;
    state_e3    <= (write_e4 && (queue_e4 == queue_e2)) ? state_new_e4 : state_e2;
  end

  // Host rank unwrapped against a wide reference
  function [JF_WKEY_W-1:0] unwrap_host;
    input [JF_HRANK_W-1:0] rank;
    input [JF_WKEY_W-1:0] reference;
    reg [JF_KEY_W-1:0] delta;
    reg carry;
    reg [UPPER_W-1:0] upper;
    begin
      delta = rank - reference[JF_KEY_W-1:0];
      carry = rank < reference[JF_KEY_W-1:0];
      upper = reference[JF_WKEY_W-1:JF_KEY_W];
      if (delta[JF_KEY_W-1] != carry) begin
        upper = carry ? upper + 1'b1 : upper - 1'b1;
      end
      unwrap_host = {upper, rank};
    end
  endfunction

  // Host rank unwrapped against the base
  wire [JF_KEY_W-1:0] host_delta = hrank_e3 - rank_base_w[JF_KEY_W-1:0];
  wire host_carry = hrank_e3 < rank_base_w[JF_KEY_W-1:0];
  wire [UPPER_W-1:0] base_upper = rank_base_w[JF_WKEY_W-1:JF_KEY_W];
  wire [    UPPER_W-1:0] host_upper = (host_delta[JF_KEY_W-1] == host_carry) ? base_upper :
                                      host_carry ? base_upper + 1'b1 : base_upper - 1'b1;
  wire [JF_WKEY_W-1:0] host_from_base = {host_upper, hrank_e3};

  // Host rank unwrapped against the head arrivals not yet in the tree
  wire [JF_WKEY_W-1:0] host_from_push = unwrap_host(hrank_e3, aft_push_head_wkey);
  wire [JF_WKEY_W-1:0] host_from_arrival = unwrap_host(hrank_e3, arrival_wkey_e5);
  wire [JF_WKEY_W-1:0] host_from_head = unwrap_host(hrank_e3, head_rank_e4);

  // While the window is empty in force, the oldest head arrival that has not
  // entered the tree is the one that will open the window, so the host rank
  // is unwrapped in its frame. Oldest first, it waits in the push FIFO, was
  // committed in the cycle before (E5), or commits in E4 now. The E4 outcome
  // arrives late, so it only picks between finished sums.
  wire host_waiting = aft_push_head_valid || arrival_valid_e5;
  wire host_forward = window_empty && !host_waiting && write_e4 && qm_head_pre_e4;
  wire [JF_WKEY_W-1:0] host_from_waiting = aft_push_head_valid ? host_from_push : host_from_arrival;
  wire [JF_WKEY_W-1:0] host_from_held =
      (window_empty && host_waiting) ? host_from_waiting : host_from_base;
  wire [JF_WKEY_W-1:0] host_rank = host_forward ? host_from_head : host_from_held;

  wire [JF_WROUND_W-1:0] class_base = rank_sp_rb[class_e3*JF_WROUND_W+:JF_WROUND_W];
  wire [JF_WKEY_W-1:0] wfq_start = rank_base_w + {{(JF_WKEY_W - PRODUCT_W) {1'b0}}, offset_e3};
  wire [JF_WROUND_W-1:0] sp_round = class_base + 1'b1;

  reg [JF_WKEY_W-1:0] head_rank;

  always @(*) begin
    case (regs_policy)
      JF_POL_SP:  head_rank = {class_e3, sp_round};
      JF_POL_WFQ: head_rank = wfq_start;
      JF_POL_EDF: head_rank = deadline_e3;
      default:    head_rank = {{(JF_WKEY_W - JF_UNITS_W) {1'b0}}, units_e3};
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

  wire [STATE_W-1:0] state_head_e4;
  wire [STATE_W-1:0] state_back_e4;

  // One candidate per policy state the beat may see: its own, or the E4 beat
  // of the same queue committing as a head arrival or behind others. The
  // E4 outcome is known late in the cycle, so all three are computed.
  wire [JF_WKEY_W-1:0] back_own = backlog_rank(
      regs_policy, state_e3, rank_base_w, wfq_start, offset_e3, class_e3, class_base, head_rank
  );
  wire [JF_WKEY_W-1:0] back_after_head = backlog_rank(
      regs_policy, state_head_e4, rank_base_w, wfq_start, offset_e3, class_e3, class_base, head_rank
  );
  wire [JF_WKEY_W-1:0] back_after_back = backlog_rank(
      regs_policy, state_back_e4, rank_base_w, wfq_start, offset_e3, class_e3, class_base, head_rank
  );

  wire follow_e3 = same_e3 && write_e4;
  wire [JF_WKEY_W-1:0] back_rank = !follow_e3 ? back_own :
      qm_head_pre_e4 ? back_after_head : back_after_back;

  // ==========================================================================
  // E4 : pick by head_pre, policy state write
  // ==========================================================================

  reg valid_e4;
  reg [STATE_W-1:0] state_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e4 <= 1'b0;
    end else begin
      valid_e4 <= valid_e3;
    end
  end

  // The host rank waits for the E4 outcome, so it is picked at these
  // registers, after the policy muxes
  always @(posedge clk) begin
    queue_e4     <= queue_e3;
    head_rank_e4 <= host_mode ? host_rank : head_rank;
    back_rank_e4 <= host_mode ? host_rank : back_rank;
    state_e4     <= follow_e3 ? state_new_e4 : state_e3;
  end

  assign rank_wkey_e4 = qm_head_pre_e4 ? head_rank_e4 : back_rank_e4;

  wire [  JF_WKEY_W-1:0] finish_e4 = state_e4[FINISH_LSB+:JF_WKEY_W];
  wire [JF_WROUND_W-1:0] round_e4 = state_e4[ROUND_LSB+:JF_WROUND_W];

  assign state_head_e4 = {
    sp_mode ? head_rank_e4[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W] : round_e4,
    wfq_mode ? head_rank_e4 : finish_e4
  };
  assign state_back_e4 = {
    sp_mode ? back_rank_e4[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W] : round_e4,
    wfq_mode ? back_rank_e4 : finish_e4
  };
  assign state_new_e4 = qm_head_pre_e4 ? state_head_e4 : state_back_e4;

  assign write_e4 = valid_e4 && qm_valid_e4 && qm_commit_e4;

  // ==========================================================================
  // E5 : head arrival on its way to the push FIFO
  // ==========================================================================

  // Only beats with head_pre are taken. A beat that becomes a head arrival in
  // E5 met a pop in its commit cycle, so the window is not empty in force
  // again before that beat waits in the push FIFO.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_e5 <= 1'b0;
    end else begin
      arrival_valid_e5 <= write_e4 && qm_head_pre_e4;
    end
  end

  always @(posedge clk) begin
    arrival_wkey_e5 <= head_rank_e4;
  end

endmodule
