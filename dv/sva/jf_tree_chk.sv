// ============================================================================
// jf_tree_chk.sv : PIFO tree invariants, hazards and op rules
// ============================================================================

module jf_tree_chk (
    clk,
    rst_n,
    tree_sp_mode,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_op_clamp,
    tree_pop_entry,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_second_valid,
    tree_second_entry,
    tree_count,
    tree_empty
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam int W       = JF_TREE_WAYS;
  localparam int TW      = JF_TREE_TAG_W;
  localparam int EW      = JF_ENTRY_W;
  localparam int FF      = JF_TREE_FF_LEVELS;
  localparam int LEVELS  = JF_TREE_LEVELS;
  localparam int KEY_LSB = JF_ENTRY_KEY_LSB;
  // verilog_format: on

  // verilog_format: off
  input logic                  clk;
  input logic                  rst_n;
  input logic                  tree_sp_mode;
  input logic                  tree_op_valid;
  input logic                  tree_op_ready;
  input logic [   JF_OP_W-1:0] tree_op_kind;
  input logic [JF_ENTRY_W-1:0] tree_op_entry;
  input logic [JF_CLAMP_W-1:0] tree_op_clamp;
  input logic [JF_ENTRY_W-1:0] tree_pop_entry;
  input logic                  tree_first_valid;
  input logic [JF_ENTRY_W-1:0] tree_first_entry;
  input logic                  tree_first_young;
  input logic                  tree_second_valid;
  input logic [JF_ENTRY_W-1:0] tree_second_entry;
  input logic [          15:0] tree_count;
  input logic                  tree_empty;
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int subtree_size(int lvl);
    int span = 1;
    int total = 0;
    for (int l = lvl + 1; l < LEVELS; l++) begin
      span  = span * W;
      total = total + span;
    end
    return total;
  endfunction

  function automatic int count_width(int lvl);
    int width = $clog2(subtree_size(lvl) + 1);
    return (width < 1) ? 1 : width;
  endfunction

  // Key order of the specification, without clamp outcomes
  function automatic logic key_lt(logic [JF_KEY_W-1:0] a, logic [JF_KEY_W-1:0] b, logic sp);
    logic [  JF_KEY_W-1:0] key_diff;
    logic [JF_ROUND_W-1:0] round_diff;
    key_diff   = a - b;
    round_diff = a[JF_ROUND_W-1:0] - b[JF_ROUND_W-1:0];
    if (sp && (a[15:13] != b[15:13])) return a[15:13] < b[15:13];
    if (sp) return round_diff[JF_ROUND_W-1];
    return key_diff[JF_KEY_W-1];
  endfunction

  logic started_q;
  logic op_fire;
  logic head_op;
  logic insert_op;

  assign op_fire   = tree_op_valid && tree_op_ready;
  assign head_op   = (tree_op_kind == JF_OP_POP) || (tree_op_kind == JF_OP_REPLACE);
  assign insert_op = (tree_op_kind == JF_OP_PUSH) || (tree_op_kind == JF_OP_REPLACE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  // ==========================================================================
  // Operation interface
  // ==========================================================================

  // Last cycle's op and outputs, for the rules that span two cycles
  logic [EW-1:0] candidate_q;
  logic          inserted_q;
  logic [EW-1:0] inserted_entry_q;
  logic          pushed_q;
  logic          popped_q;
  logic [  15:0] count_q;

  wire           took_first = op_fire && head_op && !tree_first_young;

  always_ff @(posedge clk) begin
    candidate_q      <= took_first ? tree_second_entry : tree_first_entry;
    inserted_q       <= op_fire && insert_op;
    inserted_entry_q <= tree_op_entry;
    pushed_q         <= op_fire && (tree_op_kind == JF_OP_PUSH);
    popped_q         <= op_fire && (tree_op_kind == JF_OP_POP);
    count_q          <= tree_count;
  end

  op_kind_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tree_op_valid |-> tree_op_kind != JF_OP_NONE);

  insert_clamp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tree_op_valid && insert_op |-> tree_op_clamp != 2'd3);

  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_fire && (tree_op_kind == JF_OP_PUSH) |-> tree_count < 16'(JF_TREE_ENTRIES));

  pop_has_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_fire && head_op |->
                   (tree_first_young ? tree_second_valid : tree_first_valid));

  pop_skips_young :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_fire && head_op && tree_first_young |-> tree_pop_entry != tree_first_entry);

  pop_takes_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   started_q && op_fire && head_op |-> tree_pop_entry == candidate_q);

  young_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   started_q |-> tree_first_young == (inserted_q && tree_first_valid &&
                                                      (tree_first_entry == inserted_entry_q)));

  // The tree takes an op in every cycle after the first one out of reset
  ready_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> tree_op_ready);

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   started_q |-> tree_count == count_q + 16'(pushed_q) - 16'(popped_q));

  empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) tree_empty == (tree_count == 16'd0));

  first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) tree_first_valid == !tree_empty);

  // ==========================================================================
  // Policy copies
  // ==========================================================================

  logic [       FF-1:0] ff_sp_mode;
  logic [LEVELS-FF-1:0] ram_sp_mode;
  logic [LEVELS-FF-1:0] ahead_sp_mode;

  for (genvar k = 0; k < FF; k++) begin : g_ff_mode
    assign ff_sp_mode[k] = jf_tree.u_ff.g_ff[k].u_mode.sp_mode_q;
  end

  for (genvar r = 0; r < LEVELS - FF; r++) begin : g_ram_mode
    assign ram_sp_mode[r]   = jf_tree.g_ram[r].u_level.u_mode.sp_mode_q;
    assign ahead_sp_mode[r] = jf_tree.u_ahead.g_mode[r].u_mode.sp_mode_q;
  end

  // Every level's copy of the policy register holds the root copy
  sp_mode_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ff_sp_mode == {FF{jf_tree.u_mode.sp_mode_q}}) &&
                   (ram_sp_mode == {(LEVELS - FF){jf_tree.u_mode.sp_mode_q}}) &&
                   (ahead_sp_mode == {(LEVELS - FF){jf_tree.u_mode.sp_mode_q}}));

  // ==========================================================================
  // Flip-flop levels
  // ==========================================================================

  localparam int FF_NODES_MAX = 1 << ((FF - 1) * TW);

  logic [EW-1:0] ff_entry[FF][FF_NODES_MAX][W];
  logic          ff_valid[FF][FF_NODES_MAX][W];
  logic [TW-1:0] ff_tag  [FF][FF_NODES_MAX][W];

  for (genvar k = 0; k < FF; k++) begin : g_ff
    // verilog_format: off
    localparam int NODES         = 1 << (k * TW);
    localparam int CW            = count_width(k);
    localparam int VLD_OFF       = W * EW;
    localparam int TAG_OFF       = VLD_OFF + W;
    localparam int CNT_OFF       = TAG_OFF + W * TW;
    localparam int NODE_W        = CNT_OFF + W * CW;
    localparam int PARENT_CW     = (k == 0) ? 1 : count_width(k - 1);
    localparam int PARENT_NODE_W = (k == 0) ? 1 : CNT_OFF + W * PARENT_CW;
    localparam int CHILD_CW      = (k + 1 < FF) ? count_width(k + 1) : 1;
    localparam int CHILD_NODE_W  = CNT_OFF + W * CHILD_CW;
    // verilog_format: on

    wire [NODES*NODE_W-1:0] nodes = jf_tree.u_ff.g_ff[k].nodes;

    for (genvar n = 0; n < NODES; n++) begin : g_node
      wire [NODE_W-1:0] node = nodes[n*NODE_W+:NODE_W];

      for (genvar i = 0; i < W; i++) begin : g_slot
        assign ff_entry[k][n][i] = node[i*EW+:EW];
        assign ff_valid[k][n][i] = node[VLD_OFF+i];
        assign ff_tag[k][n][i]   = node[TAG_OFF+i*TW+:TW];
      end

      logic shape_ok;
      logic order_ok;
      logic heap_ok;
      logic count_ok;
      int   occupancy;
      int   parent_count;

      always_comb begin
        logic [W-1:0] tag_seen;
        logic [TW-1:0] tag_i;
        logic [JF_KEY_W-1:0] child_key;
        int child;
        child_key = '0;
        child     = 0;
        shape_ok  = 1'b1;
        order_ok  = 1'b1;
        heap_ok   = 1'b1;
        occupancy = 0;
        tag_seen  = '0;
        for (int i = 0; i < W; i++) begin
          tag_i = node[TAG_OFF+i*TW+:TW];
          tag_seen[tag_i] = 1'b1;
          occupancy += int'(node[VLD_OFF+i]) + int'(node[CNT_OFF+i*CW+:CW]);
          if (i > 0 && node[VLD_OFF+i] && !node[VLD_OFF+i-1]) shape_ok = 1'b0;
          if (i > 0 && node[VLD_OFF+i] && key_lt(
                  node[i*EW+KEY_LSB+:JF_KEY_W], node[(i-1)*EW+KEY_LSB+:JF_KEY_W], tree_sp_mode
              ))
            order_ok = 1'b0;
          // A free slot heads an empty subtree
          if (!node[VLD_OFF+i] && (node[CNT_OFF+tag_i*CW+:CW] != '0)) shape_ok = 1'b0;
          if (node[VLD_OFF+i] && (node[CNT_OFF+tag_i*CW+:CW] != '0)) begin
            child = n * W + int'(tag_i);
            if (k + 1 < FF)
              child_key = jf_tree.u_ff.g_ff[(k+1<FF)?k+1:k].nodes[child*CHILD_NODE_W+KEY_LSB+:JF_KEY_W];
            else child_key = jf_tree.mirror[child*EW+KEY_LSB+:JF_KEY_W];
            // The first RAM level catches up one cycle after the op
            if ((k + 1 < FF) || !(g_ram[0].stage_active && (int'(g_ram[0].stage_node) == child)))
              if (key_lt(child_key, node[i*EW+KEY_LSB+:JF_KEY_W], tree_sp_mode)) heap_ok = 1'b0;
          end
        end
        if (tag_seen != '1) shape_ok = 1'b0;

        parent_count = int'(tree_count);
        if (k > 0)
          parent_count = int'(jf_tree.u_ff.g_ff[(k==0)?0:k-1].nodes[(n/W)*PARENT_NODE_W+CNT_OFF+(n%W)*PARENT_CW+:PARENT_CW]);
        count_ok = (occupancy == parent_count);
      end

      node_shape :
      assert property (@(posedge clk) disable iff (!rst_n) shape_ok);

      node_sorted :
      assert property (@(posedge clk) disable iff (!rst_n) order_ok);

      node_heap :
      assert property (@(posedge clk) disable iff (!rst_n) heap_ok);

      node_occupancy :
      assert property (@(posedge clk) disable iff (!rst_n) count_ok);
    end
  end

  // ==========================================================================
  // Key window on the flip-flop levels
  // ==========================================================================

  logic window_ok;

  always_comb begin
    logic [JF_KEY_W-1:0] class_min[8];
    logic [7:0] class_seen;
    logic [JF_KEY_W-1:0] key;
    logic [JF_KEY_W-1:0] span;
    logic [JF_ROUND_W-1:0] round_span;
    window_ok  = 1'b1;
    class_seen = '0;
    key        = '0;
    span       = '0;
    round_span = '0;
    for (int c = 0; c < 8; c++) class_min[c] = '0;
    // Smallest key of each class first, then every key against it
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < FF; k++) begin
        for (int n = 0; n < (1 << (k * TW)); n++) begin
          for (int i = 0; i < W; i++) begin
            logic valid;
            logic [2:0] cls;
            valid = ff_valid[k][n][i];
            key   = ff_entry[k][n][i][KEY_LSB+:JF_KEY_W];
            cls   = tree_sp_mode ? key[15:13] : 3'd0;
            if (valid && pass == 0) begin
              if (!class_seen[cls] || key_lt(key, class_min[cls], tree_sp_mode))
                class_min[cls] = key;
              class_seen[cls] = 1'b1;
            end
            if (valid && pass == 1) begin
              span       = key - class_min[cls];
              round_span = key[JF_ROUND_W-1:0] - class_min[cls][JF_ROUND_W-1:0];
              if (!tree_sp_mode && span > 16'(JF_WINDOW_SPAN)) window_ok = 1'b0;
              if (tree_sp_mode && round_span > JF_ROUND_W'(JF_SP_WINDOW_SPAN)) window_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  key_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok);

  // ==========================================================================
  // RAM levels
  // ==========================================================================

  for (genvar r = 0; r < LEVELS - FF; r++) begin : g_ram
    // verilog_format: off
    localparam int LEVEL    = FF + r;
    localparam bit LEAF     = (LEVEL == LEVELS - 1);
    localparam int NODES    = 1 << (LEVEL * TW);
    localparam int AW       = LEVEL * TW;
    localparam int CW       = count_width(LEVEL);
    localparam int PCW      = count_width(LEVEL - 1);
    localparam int VLD_OFF  = W * EW;
    localparam int TAG_OFF  = VLD_OFF + W;
    localparam int PARENT_W = TAG_OFF + W * TW;
    // verilog_format: on

    wire [JF_OP_W-1:0] stage_kind = jf_tree.g_ram[r].u_level.stage_kind;
    wire               stage_active = (stage_kind != JF_OP_NONE);
    wire [     AW-1:0] stage_node = jf_tree.g_ram[r].u_level.stage_node;
    wire [    PCW-1:0] stage_count = jf_tree.g_ram[r].u_level.stage_count;
    wire [     EW-1:0] node_head = jf_tree.g_ram[r].u_level.slot_entry[EW-1:0];
    wire [      W-1:0] slot_valid = jf_tree.g_ram[r].u_level.slot_valid;
    wire [   W*CW-1:0] child_count = jf_tree.g_ram[r].u_level.child_count;
    wire [   W*EW-1:0] new_entry = jf_tree.g_ram[r].u_level.new_entry;
    wire [      W-1:0] new_valid = jf_tree.g_ram[r].u_level.new_valid;
    wire [   W*TW-1:0] new_tag = jf_tree.g_ram[r].u_level.new_tag;
    wire [   W*CW-1:0] new_count = jf_tree.g_ram[r].u_level.new_count;

    // Heads as last computed, kept here to check the arrays and bypasses
    // verilog_format: off
    logic [EW-1:0] shadow_head [NODES];
    // verilog_format: on

    always_ff @(posedge clk) begin
      if (stage_active) shadow_head[stage_node] <= new_entry[EW-1:0];
    end

    logic [JF_KEY_W-1:0] parent_key;
    logic                parent_valid;

    // Parent slot of this node, from the level above as it stands
    if (r == 0) begin : g_parent_ff
      always_comb begin
        parent_key   = '0;
        parent_valid = 1'b0;
        for (int i = 0; i < W; i++) begin
          if (ff_tag[FF-1][int'(stage_node)>>TW][i] == stage_node[TW-1:0]) begin
            parent_key   = ff_entry[FF-1][int'(stage_node)>>TW][i][KEY_LSB+:JF_KEY_W];
            parent_valid = ff_valid[FF-1][int'(stage_node)>>TW][i];
          end
        end
      end
    end else begin : g_parent_ram
      wire [PARENT_W-1:0] parent_node = g_ram[r-1].g_inner.wr_low;

      always_comb begin
        parent_key   = '0;
        parent_valid = 1'b0;
        for (int i = 0; i < W; i++) begin
          if (parent_node[TAG_OFF+i*TW+:TW] == stage_node[TW-1:0]) begin
            parent_key   = parent_node[i*EW+KEY_LSB+:JF_KEY_W];
            parent_valid = parent_node[VLD_OFF+i];
          end
        end
      end
    end

    logic read_ok;
    logic shape_ok;
    logic order_ok;
    logic count_ok;
    logic parent_ok;
    logic head_read_ok;
    int   occupancy_old;
    int   occupancy_new;
    int   expect_new;

    always_comb begin
      logic [W-1:0] tag_seen;
      occupancy_old    = 0;
      occupancy_new    = 0;
      shape_ok   = 1'b1;
      order_ok   = 1'b1;
      tag_seen   = '0;
      for (int i = 0; i < W; i++) begin
        occupancy_old += int'(slot_valid[i]) + (LEAF ? 0 : int'(child_count[i*CW+:CW]));
        occupancy_new += int'(new_valid[i]) + (LEAF ? 0 : int'(new_count[i*CW+:CW]));
        tag_seen[new_tag[i*TW+:TW]] = 1'b1;
        if (i > 0 && new_valid[i] && !new_valid[i-1]) shape_ok = 1'b0;
        if (i > 0 && new_valid[i] && key_lt(
                new_entry[i*EW+KEY_LSB+:JF_KEY_W],
                new_entry[(i-1)*EW+KEY_LSB+:JF_KEY_W],
                tree_sp_mode
            ))
          order_ok = 1'b0;
      end
      if (!LEAF && tag_seen != '1) shape_ok = 1'b0;

      case (stage_kind)
        JF_OP_PUSH: expect_new = int'(stage_count) + 1;
        JF_OP_POP:  expect_new = int'(stage_count) - 1;
        default:    expect_new = int'(stage_count);
      endcase
      read_ok = (occupancy_old == int'(stage_count));
      count_ok = (occupancy_new == expect_new);

      parent_ok = !new_valid[0] ||
          (parent_valid && !key_lt(new_entry[KEY_LSB+:JF_KEY_W], parent_key, tree_sp_mode));

      // Node read against the head last computed for it
      head_read_ok = !slot_valid[0] || (node_head == shadow_head[stage_node]);
    end

    read_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) stage_active |-> read_ok);

    read_head :
    assert property (@(posedge clk) disable iff (!rst_n) stage_active |-> head_read_ok);

    written_shape :
    assert property (@(posedge clk) disable iff (!rst_n) stage_active |-> shape_ok && order_ok);

    written_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) stage_active |-> count_ok);

    written_heap :
    assert property (@(posedge clk) disable iff (!rst_n) stage_active |-> parent_ok);

    if (r > 0) begin : g_parent_write
      parent_in_write_stage :
      assert property (@(posedge clk) disable iff (!rst_n)
                       stage_active |-> jf_tree.g_ram[r-1].u_level.wr_valid &&
                       (jf_tree.g_ram[r-1].u_level.wr_node == stage_node[AW-1:TW]));
    end

    if (LEAF) begin : g_leaf
      leaf_has_room :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (stage_kind == JF_OP_PUSH) |-> !(&slot_valid));
    end else begin : g_inner
      wire  [    W*EW-1:0] child_heads = jf_tree.g_ram[r].u_level.child_heads;
      wire                 refill_valid = jf_tree.g_ram[r].u_level.refill_valid;
      wire  [      TW-1:0] head_tag = jf_tree.g_ram[r].u_level.head_tag;
      logic                heads_match;

      // Write stage, read by the level below as its parent node
      wire  [PARENT_W-1:0] wr_low = jf_tree.g_ram[r].u_level.wr_data[PARENT_W-1:0];

      always_comb begin
        heads_match = 1'b1;
        // A child that the level below changes in this cycle is checked
        // through the refill instead, since its copies are still old.
        for (int j = 0; j < W; j++) begin
          if ((child_count[j*CW+:CW] != '0) &&
              !(g_ram[r+1].stage_active && (g_ram[r+1].stage_node == {stage_node, TW'(j)})) &&
              (child_heads[j*EW+:EW] != g_ram[r+1].shadow_head[{stage_node, TW'(j)}]))
            heads_match = 1'b0;
        end
      end

      // Child heads come from the head array with its bypass
      child_heads_current :
      assert property (@(posedge clk) disable iff (!rst_n)
                       stage_active && (stage_kind != JF_OP_PUSH) |-> heads_match);

      wire [EW-1:0] refill = jf_tree.g_ram[r].u_level.refill;
      wire linked = g_ram[r+1].stage_active && (g_ram[r+1].stage_node == {stage_node, head_tag});

      // A refill is the child's head as the level below leaves it this cycle
      refill_current :
      assert property (@(posedge clk) disable iff (!rst_n)
                       stage_active && (stage_kind != JF_OP_PUSH) && refill_valid |->
                       refill == (linked ? g_ram[r+1].new_entry[EW-1:0] :
                                  g_ram[r+1].shadow_head[{stage_node, head_tag}]));
    end
  end

  // ==========================================================================
  // Mirror refill at the last flip-flop level
  // ==========================================================================

  localparam int FIRST_RAM_AW = FF * TW;

  wire          ff_refill_used = op_fire && head_op && jf_tree.u_ff.g_ff[FF-1].hole &&
      jf_tree.u_ff.g_ff[FF-1].refill_valid;
  wire [FIRST_RAM_AW-1:0] ff_refill_node = {
    jf_tree.u_ff.g_ff[FF-1].head_path, jf_tree.u_ff.g_ff[FF-1].head_child
  };

  wire ff_refill_linked = g_ram[0].stage_active && (g_ram[0].stage_node == ff_refill_node);

  // The forwarded head agrees with the first RAM level's own update
  ahead_first_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   g_ram[0].stage_active && g_ram[0].new_valid[0] |->
                   jf_tree.ahead_first == g_ram[0].new_entry[EW-1:0]);

  mirror_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ff_refill_used |->
                   jf_tree.u_ff.g_ff[FF-1].refill == (ff_refill_linked ? g_ram[0].new_entry[EW-1:0] :
                                                g_ram[0].shadow_head[ff_refill_node]));

  // ==========================================================================
  // Forwarding cover
  // ==========================================================================

  localparam int RAM_LEVELS = LEVELS - FF;

  // Chain depth of the head forwarding used in this cycle. Depth 1 is the
  // last flip-flop level refilling from the first RAM level while that level
  // computes the same node. Each further RAM level on the way adds one when
  // its POP or REPLACE refills from a child that the level below computes in
  // the same cycle. Depth RAM_LEVELS reaches the leaf level.
  wire  [RAM_LEVELS*JF_OP_W-1:0] chain_kind = jf_tree.ahead_kind;
  wire  [        RAM_LEVELS-1:0] chain_link = jf_tree.ahead_link_level;
  wire  [        RAM_LEVELS-1:0] chain_refill = jf_tree.ahead_refill_valid;

  int                            chain_depth;
  logic [           JF_OP_W-1:0] chain_bottom;

  always_comb begin
    logic open;
    chain_depth  = 0;
    chain_bottom = JF_OP_NONE;
    open         = ff_refill_used && jf_tree.ahead_link;
    if (open) begin
      chain_depth  = 1;
      chain_bottom = chain_kind[0+:JF_OP_W];
    end
    for (int r = 0; r + 1 < RAM_LEVELS; r++) begin
      open = open && (chain_kind[r*JF_OP_W+:JF_OP_W] == JF_OP_POP ||
                      chain_kind[r*JF_OP_W+:JF_OP_W] == JF_OP_REPLACE) &&
          chain_refill[r] && chain_link[r];
      if (open) begin
        chain_depth  = r + 2;
        chain_bottom = chain_kind[(r+1)*JF_OP_W+:JF_OP_W];
      end
    end
  end

  // Counts by depth, by the op at the flip-flop level (POP, REPLACE) and by
  // the op at the deepest level of the chain (PUSH, POP, REPLACE). The tree
  // testbench reads them through jf_tree_cover_count.
  longint chain_count [RAM_LEVELS+1][2] [3];
  longint bypass_count[  RAM_LEVELS][4];

  initial begin
    for (int d = 0; d <= RAM_LEVELS; d++) begin
      for (int t = 0; t < 2; t++) begin
        for (int b = 0; b < 3; b++) chain_count[d][t][b] = 0;
      end
    end
    for (int r = 0; r < RAM_LEVELS; r++) begin
      for (int k = 0; k < 4; k++) bypass_count[r][k] = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && chain_depth > 0 && chain_bottom != JF_OP_NONE) begin
      chain_count[chain_depth][tree_op_kind==JF_OP_REPLACE][int'(chain_bottom)-1] <=
          chain_count[chain_depth][tree_op_kind==JF_OP_REPLACE][int'(chain_bottom)-1] + 1;
    end
  end

  for (genvar d = 1; d <= RAM_LEVELS; d++) begin : g_chain_cover
    chain_pop_depth :
    cover property (@(posedge clk) disable iff (!rst_n)
                    chain_depth == d && tree_op_kind == JF_OP_POP);
    chain_replace_depth :
    cover property (@(posedge clk) disable iff (!rst_n)
                    chain_depth == d && tree_op_kind == JF_OP_REPLACE);
    chain_push_bottom :
    cover property (@(posedge clk) disable iff (!rst_n)
                    chain_depth == d && chain_bottom == JF_OP_PUSH);
  end

  // Bypass of the writes in flight, per RAM level: node word from the write
  // stage (0) or from the previous write (1), child head from the write
  // stage (2) or from the previous write (3).
  for (genvar r = 0; r < RAM_LEVELS; r++) begin : g_bypass_cover
    wire [3:0] hit;
    assign hit[0] = g_ram[r].stage_active && jf_tree.g_ram[r].u_level.bypass_new_q;
    assign hit[1] = g_ram[r].stage_active && !jf_tree.g_ram[r].u_level.bypass_new_q &&
        jf_tree.g_ram[r].u_level.bypass_old_q;
    if (r + 1 < RAM_LEVELS) begin : g_heads
      wire [W-1:0] head_new = jf_tree.g_ram[r+1].u_level.g_heads.head_bypass_new_q;
      wire [W-1:0] head_old = jf_tree.g_ram[r+1].u_level.g_heads.head_bypass_old_q;
      wire reads_heads = g_ram[r].stage_active && (chain_kind[r*JF_OP_W+:JF_OP_W] != JF_OP_PUSH);
      assign hit[2] = reads_heads && (|head_new);
      assign hit[3] = reads_heads && (|(head_old & ~head_new));
    end else begin : g_leaf
      assign hit[3:2] = 2'b00;
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < 4; k++) begin
        if (rst_n && hit[k]) bypass_count[r][k] <= bypass_count[r][k] + 1;
      end
    end

    node_bypass_write_stage :
    cover property (@(posedge clk) disable iff (!rst_n) hit[0]);
    node_bypass_previous_write :
    cover property (@(posedge clk) disable iff (!rst_n) hit[1]);
  end

  // Point 0 to 23: chain count, (depth - 1) * 6 + top * 3 + bottom, where top
  // is 0 for POP and 1 for REPLACE and bottom is 0 for PUSH, 1 for POP and 2
  // for REPLACE. Point 100 + 4 * level + kind: bypass count of a RAM level
  // (0 is the first). Any other point returns -1.
  export "DPI-C" function jf_tree_cover_count;

  function automatic longint jf_tree_cover_count(input int point);
    if (point >= 0 && point < RAM_LEVELS * 6) return chain_count[point/6+1][(point%6)/3][point%3];
    if (point >= 100 && point < 100 + 4 * RAM_LEVELS)
      return bypass_count[(point-100)/4][(point-100)%4];
    return -1;
  endfunction

endmodule

bind jf_tree jf_tree_chk u_tree_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tree_sp_mode     (tree_sp_mode),
    .tree_op_valid    (tree_op_valid),
    .tree_op_ready    (tree_op_ready),
    .tree_op_kind     (tree_op_kind),
    .tree_op_entry    (tree_op_entry),
    .tree_op_clamp    (tree_op_clamp),
    .tree_pop_entry   (tree_pop_entry),
    .tree_first_valid (tree_first_valid),
    .tree_first_entry (tree_first_entry),
    .tree_first_young (tree_first_young),
    .tree_second_valid(tree_second_valid),
    .tree_second_entry(tree_second_entry),
    .tree_count       (tree_count),
    .tree_empty       (tree_empty)
);
