// ============================================================================
// jf_rank_tb.sv : rank engine and clamp harness for the C++ testbench
// ============================================================================

module jf_rank_tb (
    clk,
    rst_n,
    regs_policy,
    regs_wfq_shift,
    qm_valid_e0,
    qm_queue_e0,
    qm_len_e0,
    qm_hrank_e0,
    qm_time_e0,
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
    enter_wkey,
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_empty,
    push_head_valid,
    push_head_wkey,
    enter_key,
    enter_raw_key,
    enter_clamp,
    enter_wkey_clamped,
    rank_base_w,
    rank_high_w,
    rank_sp_rb,
    rank_sp_rh,
    rank_base_q,
    rank_high_q,
    rank_sp_rb_q,
    rank_sp_rh_q,
    rank_sp_empty_q,
    rank_init_done,
    probe_policy,
    probe_wkey,
    probe_tree_empty,
    probe_base_q,
    probe_high_q,
    probe_sp_rb_q,
    probe_sp_rh_q,
    probe_sp_empty_q,
    probe_enter_valid,
    probe_enter_fresh,
    probe_enter_wkey,
    probe_key,
    probe_raw_key,
    probe_clamp,
    probe_wkey_clamped
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  logic                        clk;
  input  logic                        rst_n;
  input  logic [     JF_POLICY_W-1:0] regs_policy;
  input  logic [                 3:0] regs_wfq_shift;

  // Enqueue pipeline
  input  logic                        qm_valid_e0;
  input  logic [     JF_QUEUE_AW-1:0] qm_queue_e0;
  input  logic [        JF_LEN_W-1:0] qm_len_e0;
  input  logic [      JF_HRANK_W-1:0] qm_hrank_e0;
  input  logic [       JF_TIME_W-1:0] qm_time_e0;
  input  logic [      JF_CLASS_W-1:0] qm_class_e2;
  input  logic [       JF_COST_W-1:0] qm_cost_e2;
  input  logic [     JF_BUDGET_W-1:0] qm_budget_e2;
  input  logic                        qm_valid_e4;
  input  logic                        qm_commit_e4;
  input  logic                        qm_head_pre_e4;
  output logic [       JF_WKEY_W-1:0] rank_wkey_e4;

  // Tree operations, with the entering rank clamped as in the tracker, and
  // the head register of the push FIFO
  input  logic                        tree_op_valid;
  input  logic                        tree_op_ready;
  input  logic [         JF_OP_W-1:0] tree_op_kind;
  input  logic [       JF_WKEY_W-1:0] enter_wkey;
  input  logic [      JF_ENTRY_W-1:0] tree_pop_entry;
  input  logic                        tree_first_valid;
  input  logic [      JF_ENTRY_W-1:0] tree_first_entry;
  input  logic                        tree_first_young;
  input  logic                        tree_empty;
  input  logic                        push_head_valid;
  input  logic [       JF_WKEY_W-1:0] push_head_wkey;
  output logic [        JF_KEY_W-1:0] enter_key;
  output logic [        JF_KEY_W-1:0] enter_raw_key;
  output logic [      JF_CLAMP_W-1:0] enter_clamp;
  output logic [       JF_WKEY_W-1:0] enter_wkey_clamped;

  // Window in force and window registers
  output logic [       JF_WKEY_W-1:0] rank_base_w;
  output logic [       JF_WKEY_W-1:0] rank_high_w;
  output logic [  8*JF_WROUND_W-1:0]  rank_sp_rb;
  output logic [  8*JF_WROUND_W-1:0]  rank_sp_rh;
  output logic [       JF_WKEY_W-1:0] rank_base_q;
  output logic [       JF_WKEY_W-1:0] rank_high_q;
  output logic [  8*JF_WROUND_W-1:0]  rank_sp_rb_q;
  output logic [  8*JF_WROUND_W-1:0]  rank_sp_rh_q;
  output logic [                 7:0] rank_sp_empty_q;
  output logic                        rank_init_done;

  // Clamp probe with free inputs
  input  logic [     JF_POLICY_W-1:0] probe_policy;
  input  logic [       JF_WKEY_W-1:0] probe_wkey;
  input  logic                        probe_tree_empty;
  input  logic [       JF_WKEY_W-1:0] probe_base_q;
  input  logic [       JF_WKEY_W-1:0] probe_high_q;
  input  logic [  8*JF_WROUND_W-1:0]  probe_sp_rb_q;
  input  logic [  8*JF_WROUND_W-1:0]  probe_sp_rh_q;
  input  logic [                 7:0] probe_sp_empty_q;
  input  logic                        probe_enter_valid;
  input  logic                        probe_enter_fresh;
  input  logic [       JF_WKEY_W-1:0] probe_enter_wkey;
  output logic [        JF_KEY_W-1:0] probe_key;
  output logic [        JF_KEY_W-1:0] probe_raw_key;
  output logic [      JF_CLAMP_W-1:0] probe_clamp;
  output logic [       JF_WKEY_W-1:0] probe_wkey_clamped;

  // ==========================================================================
  // Rank engine and the clamp it feeds
  // ==========================================================================

  // Entry register of the tracker
  logic                        enter_valid_q;
  logic                        enter_fresh_q;
  logic [       JF_WKEY_W-1:0] enter_wkey_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_valid_q <= 1'b0;
      enter_fresh_q <= 1'b1;
      enter_wkey_q  <= '0;
    end else begin
      enter_valid_q <= tree_op_valid && tree_op_ready &&
          (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);
      enter_fresh_q <= tree_empty;
      enter_wkey_q  <= enter_wkey_clamped;
    end
  end

  jf_rank_clamp u_enter_clamp (
      .policy       (regs_policy),
      .wkey         (enter_wkey),
      .tree_empty   (tree_empty),
      .base_q       (rank_base_q),
      .high_q       (rank_high_q),
      .sp_rb_q      (rank_sp_rb_q),
      .sp_rh_q      (rank_sp_rh_q),
      .sp_empty_q   (rank_sp_empty_q),
      .enter_valid_q(enter_valid_q),
      .enter_fresh_q(enter_fresh_q),
      .enter_wkey_q (enter_wkey_q),
      .key          (enter_key),
      .raw_key      (enter_raw_key),
      .clamp        (enter_clamp),
      .wkey_clamped (enter_wkey_clamped)
  );

  jf_rank u_rank (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_policy        (regs_policy),
      .regs_wfq_shift     (regs_wfq_shift),
      .qm_valid_e0        (qm_valid_e0),
      .qm_queue_e0        (qm_queue_e0),
      .qm_len_e0          (qm_len_e0),
      .qm_hrank_e0        (qm_hrank_e0),
      .qm_tick_e0         (qm_time_e0[JF_TICK_LSB+:JF_WKEY_W]),
      .qm_class_e2        (qm_class_e2),
      .qm_cost_e2         (qm_cost_e2),
      .qm_budget_e2       (qm_budget_e2),
      .qm_valid_e4        (qm_valid_e4),
      .qm_commit_e4       (qm_commit_e4),
      .qm_head_pre_e4     (qm_head_pre_e4),
      .rank_wkey_e4       (rank_wkey_e4),
      .tree_op_valid      (tree_op_valid),
      .tree_op_ready      (tree_op_ready),
      .tree_op_kind       (tree_op_kind),
      .tree_pop_entry     (tree_pop_entry),
      .tree_first_valid   (tree_first_valid),
      .tree_first_entry   (tree_first_entry),
      .tree_first_young   (tree_first_young),
      .tree_empty         (tree_empty),
      .aft_enter_wkey     (enter_wkey_q),
      .aft_push_head_valid(push_head_valid),
      .aft_push_head_wkey (push_head_wkey),
      .rank_base_w        (rank_base_w),
      .rank_high_w        (rank_high_w),
      .rank_sp_rb         (rank_sp_rb),
      .rank_sp_rh         (rank_sp_rh),
      .rank_base_q        (rank_base_q),
      .rank_high_q        (rank_high_q),
      .rank_sp_rb_q       (rank_sp_rb_q),
      .rank_sp_rh_q       (rank_sp_rh_q),
      .rank_sp_empty_q    (rank_sp_empty_q),
      .rank_init_done     (rank_init_done)
  );

  // ==========================================================================
  // Clamp probe
  // ==========================================================================

  jf_rank_clamp u_probe_clamp (
      .policy       (probe_policy),
      .wkey         (probe_wkey),
      .tree_empty   (probe_tree_empty),
      .base_q       (probe_base_q),
      .high_q       (probe_high_q),
      .sp_rb_q      (probe_sp_rb_q),
      .sp_rh_q      (probe_sp_rh_q),
      .sp_empty_q   (probe_sp_empty_q),
      .enter_valid_q(probe_enter_valid),
      .enter_fresh_q(probe_enter_fresh),
      .enter_wkey_q (probe_enter_wkey),
      .key          (probe_key),
      .raw_key      (probe_raw_key),
      .clamp        (probe_clamp),
      .wkey_clamped (probe_wkey_clamped)
  );

endmodule
