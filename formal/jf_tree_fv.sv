// ============================================================================
// jf_tree_fv.sv : formal harness of the PIFO tree, small builds
// ============================================================================

module jf_tree_fv #(
    parameter bit SP_MODE = 1'b0,
    parameter int PRELOAD = 0,
    parameter bit LAST_LOW = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input logic [1:0] op_kind,
    input logic [25:0] op_entry,
    input logic [15:0] op_raw_key,
    input logic [1:0] op_clamp,
    input logic op_refill,
    input logic anchor_in
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  `include "jf_tree_fv_geometry.svh"

  // Property groups. A job that defines one group macro checks that group
  // alone, and a job that defines none checks them all. The node group
  // splits into its flip-flop and RAM halves.
`ifndef JF_FV_OUTPUTS
`ifndef JF_FV_ORDER
`ifndef JF_FV_NODES
`ifndef JF_FV_FF_NODES
`ifndef JF_FV_RAM_NODES
`define JF_FV_OUTPUTS
`define JF_FV_ORDER
`define JF_FV_NODES
`endif
`endif
`endif
`endif
`endif

`ifdef JF_FV_NODES
`define JF_FV_FF_NODES
`define JF_FV_RAM_NODES
`endif

  // verilog_format: off
  localparam int EW       = JF_ENTRY_W;
  localparam int KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam int INDICES  = 16;
  // verilog_format: on

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic          ready;
  logic [EW-1:0] pop_entry;
  logic          first_valid;
  logic [EW-1:0] first_entry;
  logic          first_young;
  logic          second_valid;
  logic [EW-1:0] second_entry;
  logic [  15:0] count;
  logic          empty;

  jf_tree u_tree (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tree_sp_mode        (SP_MODE),
      .tree_op_valid       (op_valid),
      .tree_op_ready       (ready),
      .tree_op_kind        (op_kind),
      .tree_op_entry       (op_entry),
      .tree_op_clamp       (op_clamp),
      // Both compare inputs carry the inserted key, so either pick is sound
      .tree_op_push_key    (op_raw_key),
      .tree_op_push_clamp  (op_clamp),
      .tree_op_refill      (op_refill),
      .tree_op_refill_key  (op_raw_key),
      .tree_op_refill_clamp(op_clamp),
      .tree_pop_entry      (pop_entry),
      .tree_first_valid    (first_valid),
      .tree_first_entry    (first_entry),
      .tree_first_young    (first_young),
      .tree_second_valid   (second_valid),
      .tree_second_entry   (second_entry),
      .tree_count          (count),
      .tree_empty          (empty)
  );

  // ==========================================================================
  // Key order
  // ==========================================================================

  function automatic logic key_lt(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    logic [12:0] round_diff;
    diff       = a - b;
    round_diff = a[12:0] - b[12:0];
    if (!SP_MODE) return diff[15];
    if (a[15:13] != b[15:13]) return a[15:13] < b[15:13];
    return round_diff[12];
  endfunction

  function automatic logic [15:0] key_of(input logic [EW-1:0] entry);
    return entry[KEY_LSB+:16];
  endfunction

  function automatic logic [JF_INDEX_W-1:0] index_of(input logic [EW-1:0] entry);
    return entry[JF_INDEX_W-1:0];
  endfunction

  // ==========================================================================
  // Ideal PIFO
  // ==========================================================================

  // Index 16 and up is never pushed, so a held entry with such an index is
  // not live.
  logic init = 1'b1;
  logic [INDICES-1:0] live;
  logic [15:0] stored_key[INDICES];
  logic young_valid;
  logic [JF_INDEX_W-1:0] young_index;
  logic [15:0] anchor;
  logic have_candidate;
  logic [EW-1:0] candidate;

  wire fire = op_valid && ready;
  wire takes = fire && (op_kind == JF_OP_POP || op_kind == JF_OP_REPLACE);
  wire puts = fire && (op_kind == JF_OP_PUSH || op_kind == JF_OP_REPLACE);
  wire [JF_INDEX_W-1:0] pop_index = index_of(pop_entry);
  wire [JF_INDEX_W-1:0] new_index = index_of(op_entry);
  wire [JF_QUEUE_AW-1:0] new_queue = op_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_GEN_W-1:0] new_gen = op_entry[JF_ENTRY_GEN_LSB+:JF_GEN_W];

  // Queue and generation fields follow from the index (see the stream rules)
  function automatic logic [EW-1:0] entry_at(input logic [3:0] index);
    logic [JF_INDEX_W-1:0] wide;
    wide = JF_INDEX_W'(index);
    return {stored_key[index], ~wide[JF_QUEUE_AW-1:0], wide[JF_GEN_W-1:0] ^ wide[3:2], wide};
  endfunction

  function automatic logic held(input logic [EW-1:0] entry);
    logic [JF_INDEX_W-1:0] index;
    index = index_of(entry);
    return index < JF_INDEX_W'(INDICES) && live[index[3:0]] && entry_at(index[3:0]) == entry;
  endfunction

  logic [4:0] live_count;
  logic       visible_any;
  always_comb begin
    live_count  = '0;
    visible_any = 1'b0;
    for (int i = 0; i < INDICES; i++) begin
      live_count += 5'(live[i]);
      if (live[i] && !(young_valid && young_index == JF_INDEX_W'(i))) visible_any = 1'b1;
    end
  end

  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      live           <= '0;
      young_valid    <= 1'b0;
      have_candidate <= 1'b0;
      anchor         <= anchor_in ? 16'hFFF8 : 16'h3FFC;
    end else begin
      if (takes) live[pop_index[3:0]] <= 1'b0;
      if (puts) begin
        live[new_index[3:0]] <= 1'b1;
        stored_key[new_index[3:0]] <= key_of(op_entry);
      end
      young_valid <= puts;
      young_index <= new_index;
      if (live_count == 0 && !fire) anchor <= anchor_in ? 16'hFFF8 : 16'h3FFC;

      // Tracker look-ahead: the entry that a pop in the next cycle takes
      have_candidate <= (takes && !first_young) ? second_valid : first_valid;
      candidate      <= (takes && !first_young) ? second_entry : first_entry;
    end
  end

  // ==========================================================================
  // Legal operation stream
  // ==========================================================================

  // Keys of live entries stay in one half window above the anchor, which
  // moves only while the tree is empty, so the anchor is below every live
  // key and a clamped key sits at a window edge. To keep the proof small,
  // the anchor is one of two values (one puts the 2^16 wrap inside the
  // window), keys lie within 7 of either edge, the index is below 16 and the
  // queue and generation fields are drawn from the index, so a mixed-up entry
  // still shows.
  wire [15:0] key_offset = key_of(op_entry) - anchor;
  wire [12:0] round_offset = op_entry[KEY_LSB+:13] - anchor[12:0];
  wire key_in_window = SP_MODE ? (round_offset <= 13'd4095) : (key_offset <= 16'd32767);
  wire        key_near_edge = SP_MODE ? (round_offset[11:3] == 9'h000 || round_offset[11:3] == 9'h1FF) :
                                        (key_offset[14:3] == 12'h000 || key_offset[14:3] == 12'hFFF);
  wire key_at_low = SP_MODE ? (round_offset == 13'd0) : (key_offset == 16'd0);
  wire key_at_high = SP_MODE ? (round_offset == 13'd4095) : (key_offset == 16'd32767);
  wire raw_matches = op_raw_key == key_of(op_entry);
  wire raw_class = !SP_MODE || (op_raw_key[15:13] == op_entry[KEY_LSB+13+:3]);

  always @(*) begin
    if (init) assume (!rst_n);
    if (op_valid) begin
      assume (op_kind != JF_OP_NONE);
      if (op_kind == JF_OP_PUSH) assume (live_count < 5'(JF_TREE_ENTRIES));
      if (op_kind != JF_OP_PUSH) assume (visible_any);
      if (op_kind != JF_OP_POP) begin
        assume (new_index < JF_INDEX_W'(INDICES));
        assume (!live[new_index[3:0]]);
        assume (new_queue == ~new_index[JF_QUEUE_AW-1:0]);
        assume (new_gen == (new_index[JF_GEN_W-1:0] ^ new_index[3:2]));
        assume (key_in_window);
        assume (key_near_edge);
        assume (op_clamp != 2'd3);
        assume (raw_class);
        if (op_clamp == JF_CLAMP_NONE) assume (raw_matches);
        if (op_clamp == JF_CLAMP_LOW) assume (key_at_low);
        if (op_clamp == JF_CLAMP_HIGH) assume (key_at_high);
      end
    end
  end

  // ==========================================================================
  // Preamble
  // ==========================================================================

  // With PRELOAD above zero the run starts with that many pushes of fixed
  // keys, so that the free operations that follow meet a tree that already
  // reaches the RAM level. Keys mix both window edges around the 2^16 wrap.
  // With LAST_LOW the last push carries the anchor key clamped LOW, a new
  // minimum that moves an entry down every level of its path.
  logic [4:0] preloaded;

  always @(posedge clk) begin
    if (!rst_n) preloaded <= '0;
    else if (fire && preloaded < 5'(PRELOAD)) preloaded <= preloaded + 5'd1;
  end

  function automatic logic [15:0] preload_key(input logic [4:0] step);
    logic [ 2:0] low;
    logic [12:0] round;
    low   = 3'(step * 5'd3);
    round = anchor[12:0] + (step[0] ? 13'd4088 : 13'd0) + 13'(low);
    if (SP_MODE) return {step[2:1] ^ step[4:3], round};
    return step[0] ? 16'(anchor + 16'd32760 + 16'(low)) : 16'(anchor + 16'(low));
  endfunction

  wire preload_low = LAST_LOW && preloaded == 5'(PRELOAD - 1);
  wire [15:0] preload_low_key = SP_MODE ? {3'd0, anchor[12:0]} : anchor;
  wire [JF_INDEX_W-1:0] preload_index = JF_INDEX_W'(preloaded);
  wire [EW-1:0] preload_entry = {
    preload_low ? preload_low_key : preload_key(preloaded),
    ~preload_index[JF_QUEUE_AW-1:0],
    preload_index[JF_GEN_W-1:0] ^ preload_index[3:2],
    preload_index
  };

  always @(*) begin
    if (rst_n && preloaded < 5'(PRELOAD)) begin
      assume (op_valid && op_kind == JF_OP_PUSH);
      assume (op_clamp == (preload_low ? JF_CLAMP_LOW : JF_CLAMP_NONE));
      assume (op_entry == preload_entry && op_raw_key == key_of(preload_entry));
    end
  end

  // ==========================================================================
  // Outputs against the ideal PIFO
  // ==========================================================================

  logic pop_live;
  logic pop_young;
  logic pop_is_min;
  logic first_live;
  logic first_is_min;
  logic young_right;
  logic second_live;
  logic second_is_next;

  always_comb begin
    pop_live       = held(pop_entry);
    pop_young      = young_valid && young_index == pop_index;
    first_live     = held(first_entry);
    second_live    = held(second_entry) && index_of(second_entry) != index_of(first_entry);
    young_right    = first_young == (young_valid && young_index == index_of(first_entry));
    pop_is_min     = 1'b1;
    first_is_min   = 1'b1;
    second_is_next = 1'b1;
    for (int i = 0; i < INDICES; i++) begin
      if (live[i] && !(young_valid && young_index == JF_INDEX_W'(i)) && key_lt(
              stored_key[i], key_of(pop_entry)
          ))
        pop_is_min = 1'b0;
      if (live[i] && key_lt(stored_key[i], key_of(first_entry))) first_is_min = 1'b0;
      if (live[i] && JF_INDEX_W'(i) != index_of(
              first_entry
          ) && key_lt(
              stored_key[i], key_of(second_entry)
          ))
        second_is_next = 1'b0;
    end
  end

`ifdef JF_FV_OUTPUTS
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == 16'(live_count) && empty == (live_count == 0));
  pop_takes_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !takes || pop_live);
  pop_not_young :
  assert property (@(posedge clk) disable iff (!rst_n) !takes || !pop_young);
  pop_matches_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !takes || init || (have_candidate && pop_entry == candidate));
  first_valid_right :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid == (live_count != 0) &&
                   second_valid == (live_count > 1));
`endif

`ifdef JF_FV_ORDER
  pop_takes_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) !takes || pop_is_min);
  first_is_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) !first_valid || (first_live && first_is_min && young_right));
  second_is_next_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) !second_valid || (second_live && second_is_next));
`endif

  // ==========================================================================
  // Tree internals
  // ==========================================================================

  `define JF_FV_TREE u_tree
  `include "jf_tree_fv_taps.svh"
  `undef JF_FV_TREE

  logic                  ff_sorted;
  logic                  ff_tags;
  logic                  ff_counts;
  logic                  ff_heap;
  logic                  ram_sorted;
  logic                  ram_tags;
  logic                  ram_counts;
  logic                  ram_heap;
  logic                  ram_mirror;
  logic                  ram_head_copy;
  logic [FV_TOTAL_W-1:0] root_total;
  logic [   FV_HELD-1:0] held_valid;
  logic [        EW-1:0] held_entry    [FV_HELD];

  jf_tree_fv_shape #(
      .SP_MODE(SP_MODE)
  ) u_shape (
      .ff_nodes     (tree_ff_bus),
      .ram_nodes    (tree_ram_bus),
      .ram_heads    (tree_head_bus),
      .wr_valid     (tree_wr_valid),
      .wr_node      (tree_wr_node),
      .wr_data      (tree_wr_data),
      .level_idle   (tree_level_idle),
      .mirror       (tree_mirror),
      .ff_sorted    (ff_sorted),
      .ff_tags      (ff_tags),
      .ff_counts    (ff_counts),
      .ff_heap      (ff_heap),
      .ram_sorted   (ram_sorted),
      .ram_tags     (ram_tags),
      .ram_counts   (ram_counts),
      .ram_heap     (ram_heap),
      .ram_mirror   (ram_mirror),
      .ram_head_copy(ram_head_copy),
      .root_total   (root_total),
      .held_valid   (held_valid),
      .held_entry   (held_entry)
  );

  // The held entries are compared with the ideal PIFO while every RAM level
  // is idle.
  wire        ram_idle = &tree_level_idle;

  // Every held entry is live in the ideal PIFO, once
  logic       held_live;
  logic       held_unique;
  logic [4:0] held_total;

  always_comb begin
    held_live   = 1'b1;
    held_unique = 1'b1;
    held_total  = '0;
    for (int n = 0; n < FV_HELD; n++) begin
      if (held_valid[n]) begin
        held_total += 5'd1;
        if (!held(held_entry[n])) held_live = 1'b0;
        for (int o = n + 1; o < FV_HELD; o++) begin
          if (held_valid[o] && index_of(held_entry[o]) == index_of(held_entry[n]))
            held_unique = 1'b0;
        end
      end
    end
  end

`ifdef JF_FV_FF_NODES
  ff_nodes_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) ff_sorted);
  ff_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) ff_tags);
  ff_counters_match :
  assert property (@(posedge clk) disable iff (!rst_n) ff_counts);
  ff_heap_order :
  assert property (@(posedge clk) disable iff (!rst_n) ff_heap);
  tree_count_matches_root :
  assert property (@(posedge clk) disable iff (!rst_n) count == 16'(root_total));
`endif

`ifdef JF_FV_RAM_NODES
  ram_nodes_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) ram_sorted);
  ram_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) ram_tags);
  ram_counters_match :
  assert property (@(posedge clk) disable iff (!rst_n) ram_counts);
  ram_heap_order :
  assert property (@(posedge clk) disable iff (!rst_n) ram_heap);
  ram_head_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) ram_mirror);
  ram_head_copy_match :
  assert property (@(posedge clk) disable iff (!rst_n) ram_head_copy);
  held_entries_live :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_idle || (held_live && held_unique &&
                                                                    held_total == live_count));
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  reach_middle_level :
  cover property (@(posedge clk) disable iff (!rst_n) takes && u_tree.u_ff.g_ff[1].moved);
  reach_young_skip :
  cover property (@(posedge clk) disable iff (!rst_n) takes && first_young);
  reach_clamped_replace :
  cover property (@(posedge clk) disable iff (!rst_n) takes && puts && op_clamp == JF_CLAMP_LOW);

  // Within the bound of seven cycles from reset the flop levels fill up to
  // five entries and the RAM level is not reached.
  if (FV_RAM_LEVELS == 1) begin : g_one_ram_level
    reach_five_entries :
    cover property (@(posedge clk) disable iff (!rst_n) count == 16'd5);
  end

  // Heads and nodes passed between the two RAM levels in the cycle in which
  // they are computed or written
  if (FV_RAM_LEVELS > 1) begin : g_two_ram_levels
    wire [JF_OP_W-1:0] upper_kind = u_tree.g_ram[0].stage_kind;
    wire upper_takes = upper_kind == JF_OP_POP || upper_kind == JF_OP_REPLACE;
    wire upper_refills = u_tree.g_ram[0].u_level.refill_valid;
    wire lower_link = u_tree.ahead_link_level[0];

    reach_ram_forward_pop :
    cover property (@(posedge clk) disable iff (!rst_n)
                    lower_link && upper_kind == JF_OP_POP && upper_refills);
    reach_ram_forward_replace :
    cover property (@(posedge clk) disable iff (!rst_n) lower_link && upper_kind == JF_OP_REPLACE &&
                    upper_refills && !u_tree.g_ram[0].u_level.x_lt_refill);
    reach_ram_forward_under_push :
    cover property (@(posedge clk) disable iff (!rst_n) lower_link && upper_takes &&
                    upper_refills && u_tree.g_ram[1].stage_kind == JF_OP_PUSH);
    reach_forward_chain :
    cover property (@(posedge clk) disable iff (!rst_n) takes && u_tree.u_ff.g_ff[1].moved &&
                    u_tree.ahead_link && lower_link);
    reach_head_bypass_new :
    cover property (@(posedge clk) disable iff (!rst_n) upper_takes && upper_refills &&
                    |u_tree.g_ram[1].u_level.g_heads.head_bypass_new_q);
    reach_head_bypass_old :
    cover property (@(posedge clk) disable iff (!rst_n) upper_takes && upper_refills &&
                    |u_tree.g_ram[1].u_level.g_heads.head_bypass_old_q);
    reach_node_bypass_new :
    cover property (@(posedge clk) disable iff (!rst_n)
                    u_tree.g_ram[1].stage_kind != JF_OP_NONE && u_tree.g_ram[1].u_level.bypass_new_q);
    reach_node_bypass_old :
    cover property (@(posedge clk) disable iff (!rst_n)
                    u_tree.g_ram[1].stage_kind != JF_OP_NONE && u_tree.g_ram[1].u_level.bypass_old_q);
  end

endmodule
