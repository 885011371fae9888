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
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_second_valid,
    tree_second_entry,
    tree_count,
    tree_empty,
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
  input logic tree_first_valid;
  input logic [EW-1:0] tree_first_entry;
  input logic tree_first_young;
  input logic tree_second_valid;
  input logic [EW-1:0] tree_second_entry;
  input logic [15:0] tree_count;
  input logic tree_empty;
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
  // First and second entries
  // ==========================================================================

  // The first entry is the root head. The second is root entry 1 or the head
  // below root entry 0, whichever is smaller, and no smaller than either.
  logic second_next;
  always_comb begin
    second_next = (root_valid[1] && tree_second_entry == root_entry[1]) ||
        (below_valid[0] && tree_second_entry == below_entry[0]);
    if (root_valid[1] && key_lt(
            root_entry[1][KEY_LSB+:16], tree_second_entry[KEY_LSB+:16], tree_sp_mode
        ))
      second_next = 1'b0;
    if (below_valid[0] && key_lt(
            below_entry[0][KEY_LSB+:16], tree_second_entry[KEY_LSB+:16], tree_sp_mode
        ))
      second_next = 1'b0;
  end

  first_valid_right :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tree_first_valid == (tree_count != 16'd0) && tree_empty == (tree_count == 16'd0) &&
                   tree_second_valid == (tree_count > 16'd1));

  first_is_root_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tree_first_valid |-> root_valid[0] && tree_first_entry == root_entry[0]);

  second_is_next_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) tree_second_valid |-> second_next);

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

  // ==========================================================================
  // Every node of a small tree
  // ==========================================================================

  // Where the tree has few nodes (the small builds), every node is checked in
  // every cycle by the rules of the formal proof: sorted slots with a valid
  // prefix, distinct tags, free slots over empty subtrees, counters equal to
  // the occupancy below, heap order against the parent slot, the head mirror
  // and head arrays equal to slot 0, and as many entries held as the tree
  // counts. Which entries are held is left to the reference models, because
  // the block may hold a stale entry and a live one with the same index. A
  // write still in flight is taken over the array contents, and a RAM node
  // under a zero parent counter reads as empty. A RAM node is checked while no
  // wave is computed at its level or a RAM level above it, and the whole tree
  // while every RAM level is idle.
  function automatic int nodes_at(int lvl);
    return 1 << (lvl * TW);
  endfunction

  function automatic int first_node(int lvl);
    int first = 0;
    for (int l = 0; l < lvl; l++) first += nodes_at(l);
    return first;
  endfunction

  // verilog_format: off
  localparam int FF         = JF_TREE_FF_LEVELS;
  localparam int LEVELS     = JF_TREE_LEVELS;
  localparam int ALL_NODES  = first_node(LEVELS);
  localparam int ALL_CW     = count_width(0);
  localparam int SMALL_TREE = (JF_TREE_ENTRIES <= 64) ? 1 : 0;
  // verilog_format: on

  if (SMALL_TREE != 0) begin : g_small_tree
    wire [ALL_NODES*W*EW-1:0] node_entry;
    wire [   ALL_NODES*W-1:0] node_valid;
    wire [ALL_NODES*W*TW-1:0] node_tag;
    wire [ALL_NODES*W*ALL_CW-1:0] node_count;
    wire [     ALL_NODES-1:0] node_checked;
    wire [  ALL_NODES*EW-1:0] node_copy;
    wire [LEVELS-FF-1:0] level_idle;

    for (genvar r = 0; r < LEVELS - FF; r++) begin : g_idle
      assign level_idle[r] = jf_tree.g_ram[r].u_level.stage_kind == JF_OP_NONE;
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      localparam int LCW = count_width(l);
      localparam int LEAF = (l == LEVELS - 1) ? 1 : 0;
      localparam int NODE_W = W * EW + W + ((LEAF != 0) ? 0 : W * TW + W * LCW);

      for (genvar i = 0; i < nodes_at(l); i++) begin : g_node
        localparam int G = first_node(l) + i;
        localparam int P = (l == 0) ? 0 : first_node(l - 1) + i / W;
        localparam int C = i % W;

        wire [NODE_W-1:0] word;
        wire empty;

        if (l < FF) begin : g_flops
          assign word            = jf_tree.u_ff.g_ff[l].nodes[i*NODE_W+:NODE_W];
          assign empty           = 1'b0;
          assign node_checked[G] = 1'b1;
        end else begin : g_ram
          wire pending = jf_tree.g_ram[l-FF].u_level.wr_valid &&
              (int'(jf_tree.g_ram[l-FF].u_level.wr_node) == i);
          assign word = pending ? jf_tree.g_ram[l-FF].u_level.wr_data :
              jf_tree.g_ram[l-FF].u_level.u_nodes.g_array.mem[i];
          assign empty = node_count[(P*W+C)*ALL_CW+:ALL_CW] == '0;
          assign node_checked[G] = &level_idle[l-FF:0];
          if (l == FF) begin : g_mirror
            assign node_copy[G*EW+:EW] = jf_tree.mirror[i*EW+:EW];
          end else begin : g_heads
            assign node_copy[G*EW+:EW] = pending ? word[EW-1:0] :
                jf_tree.g_ram[l-FF].u_level.g_heads.g_col[i%W].u_heads.g_array.mem[i/W];
          end
        end
        if (l < FF) begin : g_no_copy
          assign node_copy[G*EW+:EW] = '0;
        end

        for (genvar s = 0; s < W; s++) begin : g_slot
          assign node_entry[(G*W+s)*EW+:EW] = word[s*EW+:EW];
          assign node_valid[G*W+s] = word[W*EW+s] && !empty;
          if (LEAF != 0) begin : g_leaf
            assign node_tag[(G*W+s)*TW+:TW] = TW'(s);
            assign node_count[(G*W+s)*ALL_CW+:ALL_CW] = '0;
          end else begin : g_inner
            assign node_tag[(G*W+s)*TW+:TW] = empty ? TW'(s) : word[W*EW+W+s*TW+:TW];
            assign node_count[(G*W+s)*ALL_CW+:ALL_CW] = empty ? '0 :
                ALL_CW'(word[W*EW+W+W*TW+s*LCW+:LCW]);
          end
        end
      end
    end

    logic [ALL_NODES-1:0] node_sorted;
    logic [ALL_NODES-1:0] node_tags;
    logic [ALL_NODES-1:0] node_counts;
    logic [ALL_NODES-1:0] node_heap;
    logic [ALL_NODES-1:0] node_copies;
    logic [ALL_CW+1:0] below;
    logic [15:0] held_total;

    always_comb begin
      for (int l = 0; l < LEVELS; l++) begin
        for (int i = 0; i < nodes_at(l); i++) begin
          int g;
          int p;
          int c;
          g              = first_node(l) + i;
          p              = (l == 0) ? 0 : first_node(l - 1) + i / W;
          c              = i % W;
          node_sorted[g] = 1'b1;
          node_tags[g]   = 1'b1;
          node_counts[g] = 1'b1;
          node_heap[g]   = 1'b1;
          node_copies[g] = 1'b1;

          for (int s = 1; s < W; s++) begin
            if (node_valid[g*W+s] && (!node_valid[g*W+s-1] || key_lt(
                    node_entry[(g*W+s)*EW+KEY_LSB+:16], node_entry[(g*W+s-1)*EW+KEY_LSB+:16], tree_sp_mode
                )))
              node_sorted[g] = 1'b0;
          end

          for (int s = 0; s < W; s++) begin
            for (int t = s + 1; t < W; t++) begin
              if (node_tag[(g*W+s)*TW+:TW] == node_tag[(g*W+t)*TW+:TW]) node_tags[g] = 1'b0;
            end
            if (!node_valid[g*W+s] && node_count[(g*W+int'(node_tag[(g*W+s)*TW+:TW]))*ALL_CW+:ALL_CW] != '0)
              node_counts[g] = 1'b0;
          end

          if (l > 0) begin
            below = '0;
            for (int s = 0; s < W; s++) begin
              below = below + (ALL_CW + 2)'(node_valid[g*W+s]) + (ALL_CW + 2)'(node_count[(g*W+s)*ALL_CW+:ALL_CW]);
            end
            if (below != (ALL_CW + 2)'(node_count[(p*W+c)*ALL_CW+:ALL_CW])) node_counts[g] = 1'b0;
            for (int s = 0; s < W; s++) begin
              if (node_valid[p*W+s] && int'(node_tag[(p*W+s)*TW+:TW]) == c) begin
                for (int t = 0; t < W; t++) begin
                  if (node_valid[g*W+t] && key_lt(
                          node_entry[(g*W+t)*EW+KEY_LSB+:16], node_entry[(p*W+s)*EW+KEY_LSB+:16], tree_sp_mode
                      ))
                    node_heap[g] = 1'b0;
                end
              end
            end
          end

          if (l >= FF && node_valid[g*W] && node_copy[g*EW+:EW] != node_entry[g*W*EW+:EW]) node_copies[g] = 1'b0;

          if (!node_checked[g]) begin
            node_sorted[g] = 1'b1;
            node_tags[g]   = 1'b1;
            node_counts[g] = 1'b1;
            node_heap[g]   = 1'b1;
            node_copies[g] = 1'b1;
          end
        end
      end

      held_total = '0;
      for (int n = 0; n < ALL_NODES * W; n++) held_total = held_total + 16'(node_valid[n]);
    end

    all_nodes_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) &node_sorted);

    all_tags_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) &node_tags);

    all_counters_match :
    assert property (@(posedge clk) disable iff (!rst_n) &node_counts);

    all_heap_order :
    assert property (@(posedge clk) disable iff (!rst_n) &node_heap);

    head_copies_match :
    assert property (@(posedge clk) disable iff (!rst_n) &node_copies);

    entries_counted :
    assert property (@(posedge clk) disable iff (!rst_n) &level_idle |-> held_total == tree_count);
  end

endmodule

bind jf_tree jf_tree_inv_chk u_tree_inv_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tree_sp_mode     (tree_sp_mode),
    .tree_op_valid    (tree_op_valid),
    .tree_op_ready    (tree_op_ready),
    .tree_op_kind     (tree_op_kind),
    .tree_op_entry    (tree_op_entry),
    .tree_pop_entry   (tree_pop_entry),
    .tree_first_valid (tree_first_valid),
    .tree_first_entry (tree_first_entry),
    .tree_first_young (tree_first_young),
    .tree_second_valid(tree_second_valid),
    .tree_second_entry(tree_second_entry),
    .tree_count       (tree_count),
    .tree_empty       (tree_empty),
    .root_nodes       (u_ff.g_ff[0].nodes),
    .child_nodes      (u_ff.g_ff[1].nodes)
);
