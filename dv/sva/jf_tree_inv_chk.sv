// ============================================================================
// jf_tree_inv_chk.sv : tree invariants shared with the formal proof
// ============================================================================

module jf_tree_inv_chk (
    clk,
    rst_n,
    tree_sp_mode,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_pop_entry,
    tree_first_young,
    tree_count,
    root_nodes,
    child_nodes
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Geometry of the two top levels
  // ==========================================================================

  function automatic int subtree_size(int lvl);
    int span = 1;
    int total = 0;
    for (int l = lvl + 1; l < JF_TREE_LEVELS; l++) begin
      span  = span * JF_TREE_WAYS;
      total = total + span;
    end
    return total;
  endfunction

  function automatic int count_width(int lvl);
    int width = $clog2(subtree_size(lvl) + 1);
    return (width < 1) ? 1 : width;
  endfunction

  // verilog_format: off
  localparam int W        = JF_TREE_WAYS;
  localparam int TW       = JF_TREE_TAG_W;
  localparam int EW       = JF_ENTRY_W;
  localparam int KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam int VLD_OFF  = W * EW;
  localparam int TAG_OFF  = VLD_OFF + W;
  localparam int CNT_OFF  = TAG_OFF + W * TW;
  localparam int ROOT_CW  = count_width(0);
  localparam int CHILD_CW = count_width(1);
  localparam int ROOT_W   = CNT_OFF + W * ROOT_CW;
  localparam int CHILD_W  = CNT_OFF + W * CHILD_CW;
  localparam int QG_W     = JF_QUEUE_AW + JF_GEN_W;
  // verilog_format: on

  input logic clk;
  input logic rst_n;
  input logic tree_sp_mode;
  input logic tree_op_valid;
  input logic tree_op_ready;
  input logic [JF_OP_W-1:0] tree_op_kind;
  input logic [EW-1:0] tree_op_entry;
  input logic [EW-1:0] tree_pop_entry;
  input logic tree_first_young;
  input logic [15:0] tree_count;
  input logic [ROOT_W-1:0] root_nodes;
  input logic [W*CHILD_W-1:0] child_nodes;

  function automatic logic key_lt(logic [15:0] a, logic [15:0] b, logic sp);
    logic [15:0] diff;
    logic [12:0] round_diff;
    diff       = a - b;
    round_diff = a[12:0] - b[12:0];
    if (sp && a[15:13] != b[15:13]) return a[15:13] < b[15:13];
    if (sp) return round_diff[12];
    return diff[15];
  endfunction

  // ==========================================================================
  // Root and the node below its head
  // ==========================================================================

  logic [      EW-1:0] root_entry  [W];
  logic [       W-1:0] root_valid;
  logic [      TW-1:0] root_tag    [W];
  logic [ ROOT_CW-1:0] root_count  [W];
  logic [      EW-1:0] below_entry [W];
  logic [       W-1:0] below_valid;
  logic [      EW-1:0] level1_entry[W] [W];
  logic [       W-1:0] level1_valid[W];
  logic [CHILD_CW-1:0] level1_count[W] [W];
  logic [        15:0] root_total;

  always_comb begin
    root_valid = root_nodes[VLD_OFF+:W];
    root_total = '0;
    for (int s = 0; s < W; s++) begin
      root_entry[s] = root_nodes[s*EW+:EW];
      root_tag[s]   = root_nodes[TAG_OFF+s*TW+:TW];
      root_count[s] = root_nodes[CNT_OFF+s*ROOT_CW+:ROOT_CW];
      root_total    = root_total + 16'(root_valid[s]) + 16'(root_count[s]);
    end
    for (int n = 0; n < W; n++) begin
      level1_valid[n] = child_nodes[n*CHILD_W+VLD_OFF+:W];
      for (int s = 0; s < W; s++) begin
        level1_entry[n][s] = child_nodes[n*CHILD_W+s*EW+:EW];
        level1_count[n][s] = child_nodes[n*CHILD_W+CNT_OFF+s*CHILD_CW+:CHILD_CW];
      end
    end

    // Entries of the node that heads the subtree of root entry 0; counters
    // are kept per child node
    below_valid = level1_valid[root_tag[0]];
    if (root_count[root_tag[0]] == '0) below_valid = '0;
    for (int s = 0; s < W; s++) below_entry[s] = level1_entry[root_tag[0]][s];
  end

  // ==========================================================================
  // Pops
  // ==========================================================================

  wire           fire = tree_op_valid && tree_op_ready;
  wire           takes = fire && (tree_op_kind == JF_OP_POP || tree_op_kind == JF_OP_REPLACE);
  wire           puts = fire && (tree_op_kind == JF_OP_PUSH || tree_op_kind == JF_OP_REPLACE);

  logic          put_q;
  logic [EW-1:0] put_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) put_q <= 1'b0;
    else put_q <= puts;
  end

  always_ff @(posedge clk) put_entry_q <= tree_op_entry;

  // Every visible entry sits under a visible root entry or under a young
  // root head, so a pop that is not above any of those takes the minimum.
  logic pop_minimum;
  always_comb begin
    pop_minimum = 1'b1;
    for (int s = 0; s < W; s++) begin
      if (root_valid[s] && !(s == 0 && tree_first_young) && key_lt(
              root_entry[s][KEY_LSB+:16], tree_pop_entry[KEY_LSB+:16], tree_sp_mode
          ))
        pop_minimum = 1'b0;
      if (tree_first_young && below_valid[s] && key_lt(
              below_entry[s][KEY_LSB+:16], tree_pop_entry[KEY_LSB+:16], tree_sp_mode
          ))
        pop_minimum = 1'b0;
    end
  end

  pop_takes_visible_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) takes |-> pop_minimum);

  pop_not_young :
  assert property (@(posedge clk) disable iff (!rst_n) takes && put_q |-> tree_pop_entry != put_entry_q);

  count_matches_root :
  assert property (@(posedge clk) disable iff (!rst_n) tree_count == root_total);

  // ==========================================================================
  // Sorted nodes, counters and heap order of the two top levels
  // ==========================================================================

  // Counters are kept per child node. A level-1 node under a zero counter is
  // empty whatever it holds.
  logic sorted_ok;
  logic counters_ok;
  logic heap_ok;
  logic [15:0] below_total;

  always_comb begin
    sorted_ok   = 1'b1;
    counters_ok = 1'b1;
    heap_ok     = 1'b1;
    for (int s = 1; s < W; s++) begin
      if (root_valid[s] && !root_valid[s-1]) sorted_ok = 1'b0;
      if (root_valid[s] && key_lt(
              root_entry[s][KEY_LSB+:16], root_entry[s-1][KEY_LSB+:16], tree_sp_mode
          ))
        sorted_ok = 1'b0;
    end
    for (int n = 0; n < W; n++) begin
      below_total = '0;
      for (int s = 0; s < W; s++) begin
        below_total = below_total + 16'(level1_valid[n][s]) + 16'(level1_count[n][s]);
        if (root_count[n] != '0 && s > 0 && level1_valid[n][s] && (!level1_valid[n][s-1] || key_lt(
                level1_entry[n][s][KEY_LSB+:16], level1_entry[n][s-1][KEY_LSB+:16], tree_sp_mode
            )))
          sorted_ok = 1'b0;
      end
      if (root_count[n] != '0 && 16'(root_count[n]) != below_total) counters_ok = 1'b0;
    end
    for (int s = 0; s < W; s++) begin
      if (!root_valid[s] && root_count[root_tag[s]] != '0) counters_ok = 1'b0;
      for (int c = 0; c < W; c++) begin
        if (root_valid[s] && root_count[root_tag[s]] != '0 && level1_valid[root_tag[s]][c] &&
            key_lt(
                level1_entry[root_tag[s]][c][KEY_LSB+:16], root_entry[s][KEY_LSB+:16], tree_sp_mode
            ))
          heap_ok = 1'b0;
      end
    end
  end

  top_nodes_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted_ok);

  root_counters_match :
  assert property (@(posedge clk) disable iff (!rst_n) counters_ok);

  top_heap_order :
  assert property (@(posedge clk) disable iff (!rst_n) heap_ok);

  // ==========================================================================
  // Key span of the two top levels
  // ==========================================================================

  // Outside SP every key lies within 2^15 - 1 above the root head, which is
  // the smallest key. Under SP the rounds of one class span at most 2^12 - 1.
  logic span_ok;
  logic [EW-1:0] top_entry[W*(W+1)];
  logic [W*(W+1)-1:0] top_valid;

  always_comb begin
    for (int s = 0; s < W; s++) begin
      top_entry[s] = root_entry[s];
      top_valid[s] = root_valid[s];
    end
    for (int n = 0; n < W; n++) begin
      for (int s = 0; s < W; s++) begin
        top_entry[W+n*W+s] = level1_entry[n][s];
        top_valid[W+n*W+s] = level1_valid[n][s] && root_count[n] != '0;
      end
    end
    span_ok = 1'b1;
    for (int i = 0; i < W * (W + 1); i++) begin
      if (top_valid[i] && !tree_sp_mode &&
          16'(top_entry[i][KEY_LSB+:16] - root_entry[0][KEY_LSB+:16]) > 16'd32767)
        span_ok = 1'b0;
      for (int j = 0; j < W * (W + 1); j++) begin
        if (top_valid[i] && top_valid[j] && tree_sp_mode &&
            top_entry[i][KEY_LSB+13+:3] == top_entry[j][KEY_LSB+13+:3] &&
            13'(top_entry[i][KEY_LSB+:13] - top_entry[j][KEY_LSB+:13]) > 13'd4095 &&
            13'(top_entry[j][KEY_LSB+:13] - top_entry[i][KEY_LSB+:13]) > 13'd4095)
          span_ok = 1'b0;
      end
    end
  end

  keys_within_half_window :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid[0] |-> span_ok);

endmodule

bind jf_tree jf_tree_inv_chk u_tree_inv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tree_sp_mode    (tree_sp_mode),
    .tree_op_valid   (tree_op_valid),
    .tree_op_ready   (tree_op_ready),
    .tree_op_kind    (tree_op_kind),
    .tree_op_entry   (tree_op_entry),
    .tree_pop_entry  (tree_pop_entry),
    .tree_first_young(tree_first_young),
    .tree_count      (tree_count),
    .root_nodes      (u_ff.g_ff[0].nodes),
    .child_nodes     (u_ff.g_ff[1].nodes)
);
