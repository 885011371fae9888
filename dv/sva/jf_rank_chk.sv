// ============================================================================
// jf_rank_chk.sv : rank engine window and pipeline assertions
// ============================================================================

module jf_rank_chk (
    clk,
    rst_n,
    regs_policy,
    qm_valid_e0,
    qm_hrank_e0,
    qm_valid_e4,
    qm_commit_e4,
    qm_head_pre_e4,
    valid_e4,
    rank_wkey_e4,
    window_empty,
    aft_push_head_valid,
    aft_push_head_wkey,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_pop_entry,
    tree_first_valid,
    tree_empty,
    aft_enter_wkey,
    rank_base_w,
    rank_high_w,
    rank_sp_rb,
    rank_sp_rh,
    rank_sp_empty_q,
    rank_init_done
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input logic                     clk;
  input logic                     rst_n;
  input logic [  JF_POLICY_W-1:0] regs_policy;
  input logic                     qm_valid_e0;
  input logic [   JF_HRANK_W-1:0] qm_hrank_e0;
  input logic                     qm_valid_e4;
  input logic                     qm_commit_e4;
  input logic                     qm_head_pre_e4;
  input logic                     valid_e4;
  input logic [    JF_WKEY_W-1:0] rank_wkey_e4;
  input logic                     window_empty;
  input logic                     aft_push_head_valid;
  input logic [    JF_WKEY_W-1:0] aft_push_head_wkey;
  input logic                     tree_op_valid;
  input logic                     tree_op_ready;
  input logic [      JF_OP_W-1:0] tree_op_kind;
  input logic [   JF_ENTRY_W-1:0] tree_pop_entry;
  input logic                     tree_first_valid;
  input logic                     tree_empty;
  input logic [    JF_WKEY_W-1:0] aft_enter_wkey;
  input logic [    JF_WKEY_W-1:0] rank_base_w;
  input logic [    JF_WKEY_W-1:0] rank_high_w;
  input logic [8*JF_WROUND_W-1:0] rank_sp_rb;
  input logic [8*JF_WROUND_W-1:0] rank_sp_rh;
  input logic [              7:0] rank_sp_empty_q;
  input logic                     rank_init_done;

  localparam logic [JF_WKEY_W-1:0] SPAN = JF_WINDOW_SPAN;
  localparam logic [JF_WROUND_W-1:0] SP_SPAN = JF_SP_WINDOW_SPAN[JF_WROUND_W-1:0];

  // ==========================================================================
  // Observed operation
  // ==========================================================================

  logic                   sp_mode;
  logic                   enter;
  logic                   take;
  logic [ JF_CLASS_W-1:0] enter_class;
  logic [JF_WROUND_W-1:0] enter_round;
  logic [ JF_CLASS_W-1:0] pop_class;
  logic [            7:0] class_empty;

  // The window lags the op by a cycle, and aft_enter_wkey carries the
  // clamped rank of the previous cycle's entry
  logic                   enter_past;
  logic                   sp_mode_past;
  logic                   tree_empty_past;
  logic [  JF_WKEY_W-1:0] base_past;
  logic [  JF_WKEY_W-1:0] high_past;
  logic [8*JF_WROUND_W-1:0] sp_rb_past;
  logic [8*JF_WROUND_W-1:0] sp_rh_past;
  logic [            7:0] class_empty_past;

  assign sp_mode     = (regs_policy == JF_POL_SP);
  assign enter       = tree_op_valid && tree_op_ready &&
                       (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);
  assign take        = tree_op_valid && tree_op_ready &&
                       (tree_op_kind == JF_OP_POP || tree_op_kind == JF_OP_REPLACE);
  assign enter_class = aft_enter_wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W];
  assign enter_round = aft_enter_wkey[JF_SPWIDE_ROUND_LSB+:JF_WROUND_W];
  assign pop_class   = tree_pop_entry[JF_ENTRY_KEY_LSB+JF_SPKEY_CLASS_LSB+:JF_CLASS_W];

  // Class emptiness in force: no entry counted and none entered last cycle
  always_comb begin
    for (int k = 0; k < 8; k++)
      class_empty[k] = rank_sp_empty_q[k] &&
          !(enter_past && sp_mode_past && enter_class == JF_CLASS_W'(k));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_past       <= 1'b0;
      sp_mode_past     <= 1'b0;
      tree_empty_past  <= 1'b1;
      base_past        <= '0;
      high_past        <= '0;
      sp_rb_past       <= '0;
      sp_rh_past       <= '0;
      class_empty_past <= '1;
    end else begin
      enter_past       <= enter;
      sp_mode_past     <= sp_mode;
      tree_empty_past  <= tree_empty;
      base_past        <= rank_base_w;
      high_past        <= rank_high_w;
      sp_rb_past       <= rank_sp_rb;
      sp_rh_past       <= rank_sp_rh;
      class_empty_past <= class_empty;
    end
  end

  wire [JF_WKEY_W-1:0] window_low = high_past - SPAN;
  wire [JF_WROUND_W-1:0] class_low = sp_rh_past[enter_class*JF_WROUND_W+:JF_WROUND_W] - SP_SPAN;
  wire [JF_WROUND_W-1:0] class_high = sp_rb_past[enter_class*JF_WROUND_W+:JF_WROUND_W] + SP_SPAN;

  // ==========================================================================
  // Window spans
  // ==========================================================================

  a_global_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_mode || tree_empty || (rank_high_w - rank_base_w <= SPAN));

  genvar k;
  generate
    for (k = 0; k < 8; k++) begin : g_class
      a_class_span :
      assert property (@(posedge clk) disable iff (!rst_n)
          !sp_mode || class_empty[k] ||
          (rank_sp_rh[k*JF_WROUND_W+:JF_WROUND_W] - rank_sp_rb[k*JF_WROUND_W+:JF_WROUND_W] <=
           SP_SPAN));
    end
  endgenerate

  // ==========================================================================
  // Entering keys
  // ==========================================================================

  // The clamped rank lies between high - span and base + span of the window
  // in force when it entered
  a_enter_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enter_past || sp_mode_past || tree_empty_past ||
      (aft_enter_wkey - window_low <= base_past + SPAN - window_low));

  a_enter_in_class_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enter_past || !sp_mode_past || class_empty_past[enter_class] ||
      (enter_round - class_low <= class_high - class_low));

  // ==========================================================================
  // Class counts and tree state
  // ==========================================================================

  a_class_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !take || !sp_mode || !class_empty[pop_class]);

  // The count registers describe the tree of the previous cycle
  a_class_counts_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sp_mode || !sp_mode_past || (tree_empty_past == (rank_sp_empty_q == 8'hFF)));

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tree_first_valid == !tree_empty);

  a_no_take_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !take || !tree_empty);

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  a_e4_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) valid_e4 == qm_valid_e4);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rank_init_done) || rank_init_done);

  // ==========================================================================
  // Host rank reference
  // ==========================================================================

  // While the global window is empty in force, the reference is the oldest
  // head arrival not yet in the tree: the push FIFO head, else the one
  // committed in the cycle before, else the one committing now. The host
  // rank is carried from E0, so nothing inside the engine is trusted.
  logic                  host_mode;
  logic                  commit_e4;
  logic                  arrival_e4;
  logic                  global_empty;
  logic                  arrival_valid;
  logic [ JF_WKEY_W-1:0] arrival_wkey;
  logic [ JF_WKEY_W-1:0] host_reference;
  logic [           3:0] host_valid;
  logic [JF_HRANK_W-1:0] host_hrank     [0:3];
  logic                  host_check;
  logic [ JF_WKEY_W-1:0] host_reference_e4;

  assign host_mode    = (regs_policy == JF_POL_HOST);
  assign commit_e4    = qm_valid_e4 && qm_commit_e4;
  assign arrival_e4   = commit_e4 && qm_head_pre_e4;
  assign global_empty = tree_empty_past && !(enter_past && !sp_mode_past);

  always_comb begin
    if (!global_empty) host_reference = rank_base_w;
    else if (aft_push_head_valid) host_reference = aft_push_head_wkey;
    else if (arrival_valid) host_reference = arrival_wkey;
    else if (arrival_e4) host_reference = rank_wkey_e4;
    else host_reference = rank_base_w;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid     <= 1'b0;
      arrival_wkey      <= '0;
      host_valid        <= '0;
      host_check        <= 1'b0;
      host_reference_e4 <= '0;
      for (int s = 0; s < 4; s++) host_hrank[s] <= '0;
    end else begin
      arrival_valid     <= arrival_e4;
      arrival_wkey      <= rank_wkey_e4;
      host_valid        <= {host_valid[2:0], qm_valid_e0};
      host_hrank[0]     <= qm_hrank_e0;
      for (int s = 1; s < 4; s++) host_hrank[s] <= host_hrank[s-1];
      host_check        <= host_valid[2] && host_mode;
      host_reference_e4 <= host_reference;
    end
  end

  a_window_empty :
  assert property (@(posedge clk) disable iff (!rst_n) window_empty == global_empty);

  // The host rank keeps its low half and lies within 2^15 of its reference,
  // which fixes the upper half
  a_host_unwrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !host_check || !host_mode ||
      ((rank_wkey_e4[JF_KEY_W-1:0] == host_hrank[3]) &&
       (rank_wkey_e4 - host_reference_e4 + 32'h8000 < 32'h10000)));

endmodule

bind jf_rank jf_rank_chk u_rank_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_policy        (regs_policy),
    .qm_valid_e0        (qm_valid_e0),
    .qm_hrank_e0        (qm_hrank_e0),
    .qm_valid_e4        (qm_valid_e4),
    .qm_commit_e4       (qm_commit_e4),
    .qm_head_pre_e4     (qm_head_pre_e4),
    .valid_e4           (valid_e4),
    .rank_wkey_e4       (rank_wkey_e4),
    .window_empty       (window_empty),
    .aft_push_head_valid(aft_push_head_valid),
    .aft_push_head_wkey (aft_push_head_wkey),
    .tree_op_valid      (tree_op_valid),
    .tree_op_ready      (tree_op_ready),
    .tree_op_kind       (tree_op_kind),
    .tree_pop_entry     (tree_pop_entry),
    .tree_first_valid   (tree_first_valid),
    .tree_empty         (tree_empty),
    .aft_enter_wkey     (aft_enter_wkey),
    .rank_base_w        (rank_base_w),
    .rank_high_w        (rank_high_w),
    .rank_sp_rb         (rank_sp_rb),
    .rank_sp_rh         (rank_sp_rh),
    .rank_sp_empty_q    (rank_sp_empty_q),
    .rank_init_done     (rank_init_done)
);
