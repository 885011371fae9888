// ============================================================================
// jf_tree.v : pipelined 4-way PIFO tree
// ============================================================================

module jf_tree (
    clk,
    rst_n,
    tree_sp_mode,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_op_clamp,
    tree_op_push_key,
    tree_op_push_clamp,
    tree_op_refill,
    tree_op_refill_key,
    tree_op_refill_clamp,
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
  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            tree_sp_mode;
  input  wire                            tree_op_valid;
  output wire                            tree_op_ready;
  input  wire [JF_OP_W-1:0]              tree_op_kind;
  input  wire [JF_ENTRY_W-1:0]           tree_op_entry;
  input  wire [JF_CLAMP_W-1:0]           tree_op_clamp;
  input  wire [JF_KEY_W-1:0]             tree_op_push_key;
  input  wire [JF_CLAMP_W-1:0]           tree_op_push_clamp;
  input  wire                            tree_op_refill;
  input  wire [JF_KEY_W-1:0]             tree_op_refill_key;
  input  wire [JF_CLAMP_W-1:0]           tree_op_refill_clamp;
  output wire [JF_ENTRY_W-1:0]           tree_pop_entry;
  output wire                            tree_first_valid;
  output wire [JF_ENTRY_W-1:0]           tree_first_entry;
  output wire                            tree_first_young;
  output wire                            tree_second_valid;
  output wire [JF_ENTRY_W-1:0]           tree_second_entry;
  output wire [15:0]                     tree_count;
  output wire                            tree_empty;
  // verilog_format: on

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

  // ==========================================================================
  // Operation
  // ==========================================================================

  reg         ready_q;
  reg         young_q;
  reg         second_child_q;
  reg  [15:0] count_q;
  reg         empty_q;

  wire        op_fire;
  wire        is_push;
  wire        is_pop;
  wire        is_replace;
  wire        is_head_op;
  wire        root_second;
  wire        child_mode;
  wire        young_before;
  wire        young_next;
  wire        second_child_next;
  wire        second_child_cmp;

  assign op_fire     = tree_op_valid && ready_q;
  assign is_push     = (tree_op_kind == JF_OP_PUSH);
  assign is_pop      = (tree_op_kind == JF_OP_POP);
  assign is_replace  = (tree_op_kind == JF_OP_REPLACE);
  assign is_head_op  = is_pop || is_replace;

  // With a young root head, a pop takes root entry 1 or the head below the
  // young entry, whichever the insert left as the second entry.
  assign root_second = young_q && !second_child_q;
  assign child_mode  = young_q && second_child_q;

  // ==========================================================================
  // Flip-flop levels
  // ==========================================================================

  wire [FIRST_RAM_NODES*EW-1:0] mirror;
  wire [                EW-1:0] ahead_first;
  wire [                 W-1:0] ahead_first_lt;
  wire                          ahead_push_lt_first;
  wire                          ahead_push_same_first;
  wire                          ahead_refill_lt_first;
  wire                          ahead_refill_same_first;
  wire                          ahead_push_x_lt_first;
  wire                          ahead_refill_x_lt_first;
  wire                          ahead_x_lt_first;
  wire                          ahead_link;

  // verilog_format: off
  localparam integer LAST_CW = count_width(FF - 1);
  // verilog_format: on

  wire [     JF_OP_W-1:0] issue_kind;
  wire [FIRST_RAM_AW-1:0] issue_node;
  wire [     LAST_CW-1:0] issue_count;
  wire [          EW-1:0] issue_entry;
  wire                    issue_parent;

  wire [          EW-1:0] root_first;
  wire [          EW-1:0] root_second_entry;
  wire                    root_second_valid;
  wire [          EW-1:0] child_head;
  wire                    child_head_valid;
  wire                    root_first_valid;
  wire                    root_insert_first;
  wire                    root_moved;
  wire                    root_full;
  wire                    root_light_first;
  wire [FIRST_RAM_AW-1:0] last_head_node;
  wire [  W*JF_KEY_W-1:0] last_head_key;

  genvar n;

  jf_tree_ff u_ff (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sp_mode             (tree_sp_mode),
      .op_fire             (op_fire),
      .is_push             (is_push),
      .is_pop              (is_pop),
      .is_replace          (is_replace),
      .is_head_op          (is_head_op),
      .root_second         (root_second),
      .child_mode          (child_mode),
      .tree_op_kind        (tree_op_kind),
      .tree_op_entry       (tree_op_entry),
      .tree_op_push_key    (tree_op_push_key),
      .tree_op_push_clamp  (tree_op_push_clamp),
      .tree_op_refill      (tree_op_refill),
      .tree_op_refill_key  (tree_op_refill_key),
      .tree_op_refill_clamp(tree_op_refill_clamp),
      .mirror              (mirror),
      .ahead_first         (ahead_first),
      .ahead_first_lt      (ahead_first_lt),
      .ahead_x_lt_first    (ahead_x_lt_first),
      .ahead_link          (ahead_link),
      .young_before        (young_before),
      .root_first_valid    (root_first_valid),
      .root_first          (root_first),
      .root_second_entry   (root_second_entry),
      .root_second_valid   (root_second_valid),
      .child_head          (child_head),
      .child_head_valid    (child_head_valid),
      .root_insert_first   (root_insert_first),
      .root_moved          (root_moved),
      .root_full           (root_full),
      .root_light_first    (root_light_first),
      .last_head_node      (last_head_node),
      .last_head_key       (last_head_key),
      .issue_kind          (issue_kind),
      .issue_node          (issue_node),
      .issue_count         (issue_count),
      .issue_entry         (issue_entry),
      .issue_parent        (issue_parent)
  );

  // ==========================================================================
  // RAM levels
  // ==========================================================================

  localparam integer RAM_LEVELS = LEVELS - FF;

  wire [   RAM_LEVELS*JF_OP_W-1:0] ahead_kind;
  wire [           RAM_LEVELS-1:0] ahead_parent;
  wire [         RAM_LEVELS*W-1:0] ahead_valid;
  wire [           RAM_LEVELS-1:0] ahead_refill_valid;
  wire [           RAM_LEVELS-1:0] ahead_link_level;
  wire [      RAM_LEVELS*W*EW-1:0] ahead_node_entry;
  wire [        RAM_LEVELS*EW-1:0] ahead_entry;
  wire [RAM_LEVELS*JF_CLAMP_W-1:0] ahead_clamp;
  wire [        RAM_LEVELS*EW-1:0] ahead_row_head;
  wire [        RAM_LEVELS*EW-1:0] ahead_refill;
  wire [         RAM_LEVELS*W-1:0] ahead_refill_lt;
  wire [           RAM_LEVELS-1:0] ahead_x_lt_refill;

  genvar r;
  generate
    for (r = 0; r < RAM_LEVELS; r = r + 1) begin : g_ram
      // verilog_format: off
      localparam integer LEVEL = FF + r;
      localparam integer AW    = LEVEL * TW;
      localparam integer CW    = count_width(LEVEL);
      localparam integer PCW   = count_width(LEVEL - 1);
      // verilog_format: on

      wire [   JF_OP_W-1:0] next_kind;
      wire [     AW+TW-1:0] next_node;
      wire [        CW-1:0] next_count;
      wire [        EW-1:0] next_entry;
      wire                  next_parent;
      wire [JF_CLAMP_W-1:0] next_clamp;
      wire                  child_rd_en;
      wire [        AW-1:0] child_rd_row;
      wire [      W*EW-1:0] child_heads;
      wire                  head_rd_en;
      wire [     AW-TW-1:0] head_rd_row;
      wire [      W*EW-1:0] head_rd_data;
      wire                  head_wr;
      wire [        AW-1:0] head_node;
      wire [        EW-1:0] head_entry;
      wire [   JF_OP_W-1:0] stage_kind;
      wire [        AW-1:0] stage_node;
      wire [        TW-1:0] head_slot_tag;

      wire [   JF_OP_W-1:0] upper_kind;
      wire [        AW-1:0] upper_node;
      wire [       PCW-1:0] upper_count;
      wire [        EW-1:0] upper_entry;
      wire                  upper_parent;
      wire [JF_CLAMP_W-1:0] upper_clamp;
      wire                  upper_read;

      if (r == 0) begin : g_from_ff
        assign upper_kind   = issue_kind;
        assign upper_node   = issue_node;
        assign upper_count  = issue_count;
        assign upper_entry  = issue_entry;
        assign upper_parent = issue_parent;
        assign upper_clamp  = tree_op_clamp;
        assign upper_read   = op_fire;
        assign head_rd_en   = 1'b0;
        assign head_rd_row  = {(AW - TW) {1'b0}};
      end else begin : g_from_ram
        assign upper_kind   = g_ram[r-1].next_kind;
        assign upper_node   = g_ram[r-1].next_node;
        assign upper_count  = g_ram[r-1].next_count;
        assign upper_entry  = g_ram[r-1].next_entry;
        assign upper_parent = g_ram[r-1].next_parent;
        assign upper_clamp  = g_ram[r-1].next_clamp;
        assign upper_read   = (g_ram[r-1].stage_kind != JF_OP_NONE);
        assign head_rd_en   = g_ram[r-1].child_rd_en;
        assign head_rd_row  = g_ram[r-1].child_rd_row;
      end

      // The level below works on this level's refill child in this cycle
      if (LEVEL < LEVELS - 1) begin : g_child
        assign child_heads = g_ram[r+1].head_rd_data;
        assign ahead_link_level[r]  = (g_ram[r+1].stage_kind != JF_OP_NONE) &&
            (g_ram[r+1].stage_node == {stage_node, head_slot_tag});
      end else begin : g_leaf
        assign child_heads         = {(W * EW) {1'b0}};
        assign ahead_link_level[r] = 1'b0;
        wire [AW+2*TW+CW+EW+JF_OP_W+JF_CLAMP_W+AW+1:0] leaf_unused = {
          next_kind,
          next_node,
          next_count,
          next_entry,
          next_parent,
          next_clamp,
          child_rd_en,
          child_rd_row,
          head_slot_tag
        };
      end

      if (r != 0) begin : g_no_mirror
        wire [AW+EW:0] head_unused = {head_wr, head_node, head_entry};
      end else begin : g_mirror_level
        wire [W*EW-1:0] heads_unused = head_rd_data;
      end

      jf_tree_level #(
          .LEVEL(LEVEL),
          .CNT_W(CW),
          .PARENT_CNT_W(PCW),
          .HEADS(r != 0)
      ) u_level (
          .clk               (clk),
          .rst_n             (rst_n),
          .sp_mode           (tree_sp_mode),
          .issue_kind        (upper_kind),
          .issue_node        (upper_node),
          .issue_count       (upper_count),
          .issue_entry       (upper_entry),
          .issue_parent      (upper_parent),
          .issue_clamp       (upper_clamp),
          .issue_read        (upper_read),
          .next_kind         (next_kind),
          .next_node         (next_node),
          .next_count        (next_count),
          .next_entry        (next_entry),
          .next_parent       (next_parent),
          .next_clamp        (next_clamp),
          .child_rd_en       (child_rd_en),
          .child_rd_row      (child_rd_row),
          .child_heads       (child_heads),
          .head_rd_en        (head_rd_en),
          .head_rd_row       (head_rd_row),
          .head_rd_data      (head_rd_data),
          .head_wr           (head_wr),
          .head_node         (head_node),
          .head_entry        (head_entry),
          .ahead_refill      (ahead_refill[r*EW+:EW]),
          .ahead_refill_lt   (ahead_refill_lt[r*W+:W]),
          .ahead_x_lt_refill (ahead_x_lt_refill[r]),
          .ahead_kind        (stage_kind),
          .ahead_node        (stage_node),
          .ahead_head_tag    (head_slot_tag),
          .ahead_parent      (ahead_parent[r]),
          .ahead_valid       (ahead_valid[r*W+:W]),
          .ahead_refill_valid(ahead_refill_valid[r]),
          .ahead_node_entry  (ahead_node_entry[r*W*EW+:W*EW]),
          .ahead_entry       (ahead_entry[r*EW+:EW]),
          .ahead_clamp       (ahead_clamp[r*JF_CLAMP_W+:JF_CLAMP_W]),
          .ahead_row_head    (ahead_row_head[r*EW+:EW])
      );

      assign ahead_kind[r*JF_OP_W+:JF_OP_W] = stage_kind;
    end
  endgenerate

  jf_tree_ahead #(
      .LEVELS(RAM_LEVELS)
  ) u_ahead (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sp_mode             (tree_sp_mode),
      .kind                (ahead_kind),
      .par                 (ahead_parent),
      .node_valid          (ahead_valid),
      .refill_valid        (ahead_refill_valid),
      .link                (ahead_link_level),
      .node_entry          (ahead_node_entry),
      .entry               (ahead_entry),
      .clamp               (ahead_clamp),
      .row_head            (ahead_row_head),
      .ff_slot_key         (last_head_key),
      .ff_push_key         (tree_op_push_key),
      .ff_refill_key       (tree_op_refill_key),
      .refill              (ahead_refill),
      .refill_lt           (ahead_refill_lt),
      .entry_lt_refill     (ahead_x_lt_refill),
      .first_head          (ahead_first),
      .first_lt            (ahead_first_lt),
      .ff_push_lt_first    (ahead_push_lt_first),
      .ff_push_same_first  (ahead_push_same_first),
      .ff_refill_lt_first  (ahead_refill_lt_first),
      .ff_refill_same_first(ahead_refill_same_first)
  );

  // Clamp outcome applied after the forwarded-head select, as in jf_tree_cmp
  assign ahead_push_x_lt_first = ahead_push_same_first ?
      ((tree_op_push_clamp == JF_CLAMP_LOW) ||
       ((tree_op_push_clamp != JF_CLAMP_HIGH) && ahead_push_lt_first)) : ahead_push_lt_first;
  assign ahead_refill_x_lt_first = ahead_refill_same_first ?
      ((tree_op_refill_clamp == JF_CLAMP_LOW) ||
       ((tree_op_refill_clamp != JF_CLAMP_HIGH) && ahead_refill_lt_first)) : ahead_refill_lt_first;
  assign ahead_x_lt_first = tree_op_refill ? ahead_refill_x_lt_first : ahead_push_x_lt_first;

  // The first RAM level may be changing the head that the last flip-flop
  // level refills from, in which case its new head is taken instead.
  assign ahead_link = (g_ram[0].stage_kind != JF_OP_NONE) &&
      (g_ram[0].stage_node == last_head_node);

  // ==========================================================================
  // Head mirror of the first RAM level
  // ==========================================================================

  generate
    for (n = 0; n < FIRST_RAM_NODES; n = n + 1) begin : g_mirror
      localparam [FIRST_RAM_AW-1:0] NODE_ID = n;

      reg [EW-1:0] head_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q <= {EW{1'b0}};
        end else if (g_ram[0].head_wr && (g_ram[0].head_node == NODE_ID)) begin
          head_q <= g_ram[0].head_entry;
        end
      end

      assign mirror[n*EW+:EW] = head_q;
    end
  endgenerate

  // ==========================================================================
  // Root outputs
  // ==========================================================================

  wire sp_mode_q;
  wire child_lt_second;

  // Policy copy of the root outputs. Every level and every forwarding level
  // has its own copy too, so that no one flip-flop drives the comparators of
  // the whole tree.
  jf_tree_mode_copy u_mode (
      .clk      (clk),
      .rst_n    (rst_n),
      .sp_mode  (tree_sp_mode),
      .sp_mode_q(sp_mode_q)
  );

  jf_tree_cmp u_second_cmp (
      .sp_mode(sp_mode_q),
      .a_key  (child_head[KEY_LSB+:JF_KEY_W]),
      .a_clamp(JF_CLAMP_NONE),
      .b_key  (root_second_entry[KEY_LSB+:JF_KEY_W]),
      .a_lt_b (child_lt_second)
  );

  // Ties between root entry 1 and the child head go to root entry 1, as in
  // the root re-sort after a pop
  assign second_child_cmp = child_head_valid && (!root_second_valid || child_lt_second);

  assign tree_first_valid = root_first_valid;
  assign tree_first_entry = root_first;
  assign tree_first_young = young_q;
  assign tree_second_valid = (young_q ? second_child_q : second_child_cmp) ? child_head_valid :
      root_second_valid;
  assign tree_second_entry = (young_q ? second_child_q : second_child_cmp) ? child_head :
      root_second_entry;
  assign tree_pop_entry = young_q ? tree_second_entry : root_first;
  assign tree_count = count_q;
  assign tree_empty = empty_q;
  assign tree_op_ready = ready_q;

  // ==========================================================================
  // Young entry and count
  // ==========================================================================

  // The inserted entry lands at root position 0
  assign young_next = op_fire && root_insert_first &&
      (is_push || (is_replace && (young_before || !root_moved)));

  assign second_child_next = is_push ? (root_full && root_light_first) :
      (child_mode || (!root_second && second_child_cmp));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      young_q        <= 1'b0;
      second_child_q <= 1'b0;
      count_q        <= 16'd0;
      empty_q        <= 1'b1;
    end else begin
      ready_q        <= 1'b1;
      young_q        <= young_next;
      second_child_q <= second_child_next;
      if (op_fire && is_push) begin
        count_q <= count_q + 16'd1;
        empty_q <= 1'b0;
      end else if (op_fire && is_pop) begin
        count_q <= count_q - 16'd1;
        empty_q <= (count_q == 16'd1);
      end
    end
  end

endmodule
