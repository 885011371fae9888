// ============================================================================
// jf_tree_ff.v : flip-flop levels of the PIFO tree
// ============================================================================

module jf_tree_ff (
    clk,
    rst_n,
    sp_mode,
    op_fire,
    is_push,
    is_pop,
    is_replace,
    is_head_op,
    root_second,
    child_mode,
    tree_op_kind,
    tree_op_entry,
    tree_op_push_key,
    tree_op_push_clamp,
    tree_op_refill,
    tree_op_refill_key,
    tree_op_refill_clamp,
    mirror,
    ahead_first,
    ahead_first_lt,
    ahead_x_lt_first,
    ahead_link,
    young_before,
    root_first_valid,
    root_first,
    root_second_entry,
    root_second_valid,
    child_head,
    child_head_valid,
    root_insert_first,
    root_moved,
    root_full,
    root_light_first,
    last_head_node,
    last_head_key,
    issue_kind,
    issue_node,
    issue_count,
    issue_entry,
    issue_parent
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // verilog_format: off
  localparam integer W               = JF_TREE_WAYS;
  localparam integer TW              = JF_TREE_TAG_W;
  localparam integer LEVELS          = JF_TREE_LEVELS;
  localparam integer FF              = JF_TREE_FF_LEVELS;
  localparam integer EW              = JF_ENTRY_W;
  localparam integer KEY_LSB         = JF_ENTRY_KEY_LSB;
  localparam integer FIRST_RAM_AW    = FF * TW;
  localparam integer FIRST_RAM_NODES = 1 << FIRST_RAM_AW;
  // verilog_format: on

  localparam [W-1:0] FIRST_SLOT = {{(W - 1) {1'b0}}, 1'b1};

  // Entries held below one slot of a node at level lvl
  function integer subtree_size;
    input integer lvl;
    integer l;
    integer span;
    begin
      subtree_size = 0;
      span         = 1;
      for (l = lvl + 1; l < LEVELS; l = l + 1) begin
        span         = span * W;
        subtree_size = subtree_size + span;
      end
    end
  endfunction

  function integer count_width;
    input integer lvl;
    begin
      count_width = $clog2(subtree_size(lvl) + 1);
      if (count_width < 1) begin
        count_width = 1;
      end
    end
  endfunction

  function [W*TW-1:0] tag_identity;
    input integer ways;
    integer slot;
    begin
      tag_identity = {(W * TW) {1'b0}};
      for (slot = 0; slot < ways; slot = slot + 1) begin
        tag_identity[slot*TW+:TW] = slot[TW-1:0];
      end
    end
  endfunction

  localparam [W*TW-1:0] TAG_IDENTITY = tag_identity(W);
  localparam integer LAST_CW = count_width(FF - 1);

  // verilog_format: off
  input  wire                          clk;
  input  wire                          rst_n;
  input  wire                          sp_mode;
  input  wire                          op_fire;
  input  wire                          is_push;
  input  wire                          is_pop;
  input  wire                          is_replace;
  input  wire                          is_head_op;
  input  wire                          root_second;
  input  wire                          child_mode;
  input  wire [JF_OP_W-1:0]            tree_op_kind;
  input  wire [EW-1:0]                 tree_op_entry;
  input  wire [JF_KEY_W-1:0]           tree_op_push_key;
  input  wire [JF_CLAMP_W-1:0]         tree_op_push_clamp;
  input  wire                          tree_op_refill;
  input  wire [JF_KEY_W-1:0]           tree_op_refill_key;
  input  wire [JF_CLAMP_W-1:0]         tree_op_refill_clamp;
  input  wire [FIRST_RAM_NODES*EW-1:0] mirror;
  input  wire [EW-1:0]                 ahead_first;
  input  wire [W-1:0]                  ahead_first_lt;
  input  wire                          ahead_x_lt_first;
  input  wire                          ahead_link;
  output wire                          young_before;
  output wire                          root_first_valid;
  output wire [EW-1:0]                 root_first;
  output wire [EW-1:0]                 root_second_entry;
  output wire                          root_second_valid;
  output wire [EW-1:0]                 child_head;
  output wire                          child_head_valid;
  output wire                          root_insert_first;
  output wire                          root_moved;
  output wire                          root_full;
  output wire                          root_light_first;
  output wire [FIRST_RAM_AW-1:0]       last_head_node;
  output wire [W*JF_KEY_W-1:0]         last_head_key;
  output reg  [JF_OP_W-1:0]            issue_kind;
  output wire [FIRST_RAM_AW-1:0]       issue_node;
  output wire [LAST_CW-1:0]            issue_count;
  output wire [EW-1:0]                 issue_entry;
  output wire                          issue_parent;
  // verilog_format: on

  // A replacement smaller than the skipped young head takes its place, and
  // the young entry moves down into the node being refilled.
  assign young_before = is_replace && child_mode && g_ff[0].head_x_lt[0];

  // ==========================================================================
  // Flip-flop levels
  // ==========================================================================

  genvar k;
  genvar n;
  genvar i;
  generate
    for (k = 0; k < FF; k = k + 1) begin : g_ff
      // verilog_format: off
      localparam integer NODES   = 1 << (k * TW);
      localparam integer AW      = (k == 0) ? 1 : k * TW;
      localparam integer CW      = count_width(k);
      localparam integer VLD_OFF = W * EW;
      localparam integer TAG_OFF = VLD_OFF + W;
      localparam integer CNT_OFF = TAG_OFF + W * TW;
      localparam integer NODE_W  = CNT_OFF + W * CW;
      // verilog_format: on

      localparam [NODE_W-1:0] NODE_RESET = {
        {(W * CW) {1'b0}}, TAG_IDENTITY, {(W * (EW + 1)) {1'b0}}
      };

      wire [NODES*NODE_W-1:0] nodes;
      wire [    NODES*TW-1:0] lights;
      wire [    NODES*TW-1:0] slot0_tags;

      // ------------------------------------------------------------------------
      // Paths
      // ------------------------------------------------------------------------

      // Both paths are selected from registers, so the op kind only picks
      // between finished results late in the cycle.
      wire [          AW-1:0] head_path;
      wire [          AW-1:0] push_path;
      wire [          AW-1:0] path_node;
      wire [          TW-1:0] head_child;
      wire [          TW-1:0] push_child;
      wire [      NODE_W-1:0] head_path_node;
      wire [      NODE_W-1:0] push_path_node;
      wire [        W*EW-1:0] head_entries;
      wire [           W-1:0] head_valid;
      wire [        W*TW-1:0] head_slot_tag;
      wire [        W*CW-1:0] head_count;
      wire [        W*EW-1:0] push_entries;
      wire [           W-1:0] push_valid;
      wire [        W*TW-1:0] push_slot_tag;
      wire [        W*CW-1:0] push_count;

      if (k == 0) begin : g_root_path
        assign head_path      = 1'b0;
        assign push_path      = 1'b0;
        assign path_node      = 1'b0;
        assign head_path_node = nodes;
        assign push_path_node = nodes;
        assign head_child     = root_second ? head_slot_tag[TW+:TW] : head_slot_tag[TW-1:0];
        assign push_child     = lights;
        wire [2+TW-1:0] root_unused = {head_path, push_path, slot0_tags};
      end else begin : g_inner_path
        if (k == 1) begin : g_second
          assign head_path = g_ff[0].head_child;
          assign push_path = g_ff[0].push_child;
        end else begin : g_deeper
          assign head_path = {g_ff[k-1].head_path, g_ff[k-1].head_child};
          assign push_path = {g_ff[k-1].push_path, g_ff[k-1].push_child};
        end
        assign path_node      = is_push ? push_path : head_path;
        assign head_path_node = nodes[head_path*NODE_W+:NODE_W];
        assign push_path_node = nodes[push_path*NODE_W+:NODE_W];
        assign head_child     = slot0_tags[head_path*TW+:TW];
        assign push_child     = lights[push_path*TW+:TW];
      end

      assign head_entries  = head_path_node[W*EW-1:0];
      assign head_valid    = head_path_node[VLD_OFF+:W];
      assign head_slot_tag = head_path_node[TAG_OFF+:W*TW];
      assign head_count    = head_path_node[CNT_OFF+:W*CW];
      assign push_entries  = push_path_node[W*EW-1:0];
      assign push_valid    = push_path_node[VLD_OFF+:W];
      assign push_slot_tag = push_path_node[TAG_OFF+:W*TW];
      assign push_count    = push_path_node[CNT_OFF+:W*CW];

      // Keys of the last flip-flop level, for the forwarded-head compares
      if (k == FF - 1) begin : g_last_keys
        wire [W*JF_KEY_W-1:0] head_key;

        for (i = 0; i < W; i = i + 1) begin : g_key
          assign head_key[i*JF_KEY_W+:JF_KEY_W] = head_entries[i*EW+KEY_LSB+:JF_KEY_W];
        end
      end

      // ------------------------------------------------------------------------
      // Compares
      // ------------------------------------------------------------------------

      // Policy copy of this level, kept through synthesis
      wire sp_mode_q;

      jf_tree_mode_copy u_mode (
          .clk      (clk),
          .rst_n    (rst_n),
          .sp_mode  (sp_mode),
          .sp_mode_q(sp_mode_q)
      );

      wire [EW-1:0] refill;
      wire          refill_valid;
      wire [ W-1:0] head_x_lt;
      wire [ W-1:0] push_x_lt;
      wire [ W-1:0] refill_lt;
      wire          x_lt_refill;
      wire [EW-1:0] below_head;
      wire [ W-1:0] below_lt;

      assign refill_valid = (head_count[head_child*CW+:CW] != {CW{1'b0}});

      if (k < FF - 1) begin : g_refill_ff
        assign below_head  = g_ff[k+1].head_entries[EW-1:0];
        assign refill      = below_head;
        assign refill_lt   = below_lt;
        assign x_lt_refill = g_ff[k+1].head_x_lt[0];
      end else begin : g_refill_mirror
        wire x_lt_mirror;

        // The mirror is stale for a node that the first RAM level is
        // changing now, and the forwarded head with its compares replaces it.
        wire push_lt_mirror;
        wire refill_lt_mirror;

        assign below_head  = mirror[{head_path, head_child}*EW+:EW];
        assign refill      = ahead_link ? ahead_first : below_head;
        assign refill_lt   = ahead_link ? ahead_first_lt : below_lt;
        assign x_lt_mirror = tree_op_refill ? refill_lt_mirror : push_lt_mirror;
        assign x_lt_refill = ahead_link ? ahead_x_lt_first : x_lt_mirror;

        jf_tree_cmp u_push_mirror_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_push_key),
            .a_clamp(tree_op_push_clamp),
            .b_key  (below_head[KEY_LSB+:JF_KEY_W]),
            .a_lt_b (push_lt_mirror)
        );

        jf_tree_cmp u_refill_mirror_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_refill_key),
            .a_clamp(tree_op_refill_clamp),
            .b_key  (below_head[KEY_LSB+:JF_KEY_W]),
            .a_lt_b (refill_lt_mirror)
        );
      end

      // A POP or REPLACE inserts the waiting push or the refill, known only
      // late in the cycle, so both are compared along the head path.
      wire [W-1:0] head_push_lt;
      wire [W-1:0] head_refill_lt;

      assign head_x_lt = tree_op_refill ? head_refill_lt : head_push_lt;

      for (i = 0; i < W; i = i + 1) begin : g_cmp
        jf_tree_cmp u_head_push_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_push_key),
            .a_clamp(tree_op_push_clamp),
            .b_key  (head_entries[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (head_push_lt[i])
        );

        jf_tree_cmp u_head_refill_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_refill_key),
            .a_clamp(tree_op_refill_clamp),
            .b_key  (head_entries[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (head_refill_lt[i])
        );

        jf_tree_cmp u_push_x_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_push_key),
            .a_clamp(tree_op_push_clamp),
            .b_key  (push_entries[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (push_x_lt[i])
        );

        jf_tree_cmp u_below_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (below_head[KEY_LSB+:JF_KEY_W]),
            .a_clamp(JF_CLAMP_NONE),
            .b_key  (head_entries[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (below_lt[i])
        );
      end

      // ------------------------------------------------------------------------
      // Push
      // ------------------------------------------------------------------------

      wire             full;
      wire             push_here;
      wire             parent_in;
      wire    [EW-1:0] push_entry;
      reg     [ W-1:0] light_slot;
      reg     [EW-1:0] light_entry;
      reg     [ W-1:0] first_free;
      wire             light_x_lt;
      wire             carry_parent;

      integer          s;

      always @* begin
        light_entry = {EW{1'b0}};
        for (s = 0; s < W; s = s + 1) begin
          light_slot[s] = (push_slot_tag[s*TW+:TW] == push_child);
          if (light_slot[s]) begin
            light_entry = light_entry | push_entries[s*EW+:EW];
          end
          first_free[s] = !push_valid[s] && ((s == 0) || push_valid[(s+W-1)%W]);
        end
      end

      assign full         = &push_valid;
      assign light_x_lt   = |(push_x_lt & light_slot);
      assign carry_parent = parent_in || light_x_lt;

      if (k == 0) begin : g_root_push
        assign push_here  = 1'b1;
        assign parent_in  = 1'b0;
        assign push_entry = tree_op_entry;
      end else begin : g_inner_push
        assign push_here  = g_ff[k-1].push_here && g_ff[k-1].full;
        assign parent_in  = g_ff[k-1].carry_parent;
        assign push_entry = parent_in ? g_ff[k-1].light_entry : tree_op_entry;
      end

      // ------------------------------------------------------------------------
      // Pop and replace
      // ------------------------------------------------------------------------

      wire         hole;
      wire         down;
      wire         moved;
      wire         pop_hole;
      wire         pop_moved;
      wire [W-1:0] hole_slot;

      assign down = refill_valid && (is_pop || !x_lt_refill);
      assign moved = hole && !young_before && down;

      // Pop holes follow the counters alone, which keeps compares off the
      // counter update
      assign pop_moved = pop_hole && refill_valid;

      if (k == 0) begin : g_root_head
        assign hole      = is_head_op && (!child_mode || young_before);
        assign pop_hole  = !child_mode;
        assign hole_slot = root_second ? (FIRST_SLOT << 1) : FIRST_SLOT;
      end else begin : g_inner_head
        if (k == 1) begin : g_second
          assign hole     = is_head_op && (g_ff[0].moved || child_mode);
          assign pop_hole = g_ff[0].pop_moved || child_mode;
        end else begin : g_deeper
          assign hole     = g_ff[k-1].moved;
          assign pop_hole = g_ff[k-1].pop_moved;
        end
        assign hole_slot = FIRST_SLOT;
      end

      // ------------------------------------------------------------------------
      // Update
      // ------------------------------------------------------------------------

      reg  [     W-1:0] remove_slot;
      reg  [    EW-1:0] insert_entry;
      reg               insert_valid;
      reg               insert_front;
      reg  [     W-1:0] insert_after;
      reg  [     W-1:0] count_inc;
      reg  [     W-1:0] count_dec;
      reg  [  W*CW-1:0] new_count;
      wire [  W*EW-1:0] update_entry;
      wire [     W-1:0] update_valid;
      wire [  W*TW-1:0] update_tag;
      wire [  W*CW-1:0] update_count;
      wire [  W*EW-1:0] base_entry;
      wire [     W-1:0] base_valid;
      wire [  W*TW-1:0] base_tag;
      wire              base_first;
      wire [     W-1:0] fill_remove;
      wire [  W*EW-1:0] fill_entry;
      wire [     W-1:0] fill_valid;
      wire [  W*TW-1:0] fill_tag;
      wire              fill_first;
      wire              take_refill;
      wire [  W*EW-1:0] new_entry;
      wire [     W-1:0] new_valid;
      wire [  W*TW-1:0] new_tag;
      wire              insert_first;
      wire [     W-1:0] light_win_unused;
      wire [    TW-1:0] light_new;
      wire [NODE_W-1:0] node_new;

      assign update_entry = is_push ? push_entries : head_entries;
      assign update_valid = is_push ? push_valid : head_valid;
      assign update_tag   = is_push ? push_slot_tag : head_slot_tag;
      assign update_count = is_push ? push_count : head_count;

      always @* begin
        remove_slot  = {W{1'b0}};
        insert_entry = tree_op_entry;
        insert_valid = 1'b1;
        insert_front = 1'b0;
        insert_after = ~head_x_lt;
        count_inc    = {W{1'b0}};
        count_dec    = {W{1'b0}};

        if (is_push) begin
          insert_entry = push_entry;
          insert_front = parent_in;
          insert_after = ~push_x_lt;
          if (push_here) begin
            if (!full) begin
              remove_slot = first_free;
            end else begin
              remove_slot = carry_parent ? light_slot : {W{1'b0}};
              count_inc   = FIRST_SLOT << push_child;
            end
          end
        end else begin
          remove_slot = hole ? hole_slot : {W{1'b0}};
          if (young_before) begin
            insert_front = 1'b1;
            if (k == 1) begin
              insert_entry = g_ff[0].head_entries[EW-1:0];
            end
          end else if (is_pop) begin
            insert_valid = 1'b0;
          end
          if (is_pop && refill_valid && (pop_hole || ((k == 0) && child_mode))) begin
            count_dec = FIRST_SLOT << head_child;
          end
        end

        for (s = 0; s < W; s = s + 1) begin
          new_count[s*CW+:CW] = update_count[s*CW+:CW] + {{(CW - 1) {1'b0}}, count_inc[s]}
              - {{(CW - 1) {1'b0}}, count_dec[s]};
        end
      end

      jf_tree_node #(
          .WAYS   (W),
          .ENTRY_W(EW),
          .TAG_W  (TW)
      ) u_node (
          .in_entry        (update_entry),
          .in_valid        (update_valid),
          .in_tag          (update_tag),
          .remove          (remove_slot),
          .insert_entry    (insert_entry),
          .insert_valid    (insert_valid),
          .insert_front    (insert_front),
          .insert_after    (insert_after),
          .out_entry       (base_entry),
          .out_valid       (base_valid),
          .out_tag         (base_tag),
          .out_insert_first(base_first)
      );

      // The node is also updated as if it takes the refill, and the refill
      // decision picks the result, because at the last level that decision
      // comes from the forwarded-head select after every other input.
      assign fill_remove = hole ? hole_slot : {W{1'b0}};
      assign take_refill = !is_push && !young_before && down;

      jf_tree_node #(
          .WAYS   (W),
          .ENTRY_W(EW),
          .TAG_W  (TW)
      ) u_fill_node (
          .in_entry        (head_entries),
          .in_valid        (head_valid),
          .in_tag          (head_slot_tag),
          .remove          (fill_remove),
          .insert_entry    (refill),
          .insert_valid    (1'b1),
          .insert_front    (1'b0),
          .insert_after    (~refill_lt),
          .out_entry       (fill_entry),
          .out_valid       (fill_valid),
          .out_tag         (fill_tag),
          .out_insert_first(fill_first)
      );

      assign new_entry    = take_refill ? fill_entry : base_entry;
      assign new_valid    = take_refill ? fill_valid : base_valid;
      assign new_tag      = take_refill ? fill_tag : base_tag;
      assign insert_first = take_refill ? fill_first : base_first;

      jf_tree_argmin #(
          .WAYS (W),
          .TAG_W(TW),
          .CNT_W(CW)
      ) u_argmin (
          .count    (new_count),
          .win      (light_win_unused),
          .win_index(light_new)
      );

      assign node_new = {new_count, new_tag, new_valid, new_entry};

      if (k != 0) begin : g_inner_first
        wire inner_unused = insert_first;
      end
      if (k == FF - 1) begin : g_last_pop
        wire last_unused = pop_moved;
      end

      // ------------------------------------------------------------------------
      // Node registers
      // ------------------------------------------------------------------------

      for (n = 0; n < NODES; n = n + 1) begin : g_node
        localparam [AW-1:0] NODE_ID = n;

        reg [NODE_W-1:0] node_q;
        reg [    TW-1:0] light_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            node_q  <= NODE_RESET;
            light_q <= {TW{1'b0}};
          end else if (op_fire && (path_node == NODE_ID)) begin
            node_q  <= node_new;
            light_q <= light_new;
          end
        end

        assign nodes[n*NODE_W+:NODE_W] = node_q;
        assign lights[n*TW+:TW]        = light_q;
        assign slot0_tags[n*TW+:TW]    = node_q[TAG_OFF+:TW];
      end

      // Head below root entry 0, for the second entry
      if (k == 1) begin : g_first_child
        wire [EW-1:0] head = nodes[g_ff[0].head_slot_tag[TW-1:0]*NODE_W+:EW];
      end
      if (k == 0) begin : g_first_child_count
        wire nonempty = (head_count[head_slot_tag[TW-1:0]*CW+:CW] != {CW{1'b0}});
      end
    end
  endgenerate

  // ==========================================================================
  // Root heads
  // ==========================================================================

  assign root_first        = g_ff[0].head_entries[EW-1:0];
  assign root_second_entry = g_ff[0].head_entries[EW+:EW];
  assign root_second_valid = g_ff[0].head_valid[1];
  assign child_head        = g_ff[1].g_first_child.head;
  assign child_head_valid  = g_ff[0].g_first_child_count.nonempty;
  assign root_first_valid  = g_ff[0].head_valid[0];
  assign root_insert_first = g_ff[0].insert_first;
  assign root_moved        = g_ff[0].moved;
  assign root_full         = g_ff[0].full;
  assign root_light_first  = g_ff[0].light_slot[0];
  assign last_head_node    = {g_ff[FF-1].head_path, g_ff[FF-1].head_child};
  assign last_head_key     = g_ff[FF-1].g_last_keys.head_key;

  // ==========================================================================
  // Issue to the first RAM level
  // ==========================================================================

  always @* begin
    issue_kind = JF_OP_NONE;
    if (op_fire) begin
      if (is_push) begin
        if (g_ff[FF-1].push_here && g_ff[FF-1].full) begin
          issue_kind = JF_OP_PUSH;
        end
      end else if (g_ff[FF-1].moved) begin
        issue_kind = tree_op_kind;
      end
    end
  end

  assign issue_node = is_push ? {g_ff[FF-1].push_path, g_ff[FF-1].push_child} :
      {g_ff[FF-1].head_path, g_ff[FF-1].head_child};
  assign issue_count = is_push ? g_ff[FF-1].push_count[g_ff[FF-1].push_child*LAST_CW+:LAST_CW] :
      g_ff[FF-1].head_count[g_ff[FF-1].head_child*LAST_CW+:LAST_CW];
  assign issue_parent = is_push && g_ff[FF-1].carry_parent;
  assign issue_entry = issue_parent ? g_ff[FF-1].light_entry : tree_op_entry;

endmodule
