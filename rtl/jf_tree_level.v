// ============================================================================
// jf_tree_level.v : one RAM level of the PIFO tree
// ============================================================================

module jf_tree_level #(
    parameter LEVEL = 3,
    parameter CNT_W = 7,
    parameter PARENT_CNT_W = 9,
    parameter HEADS = 1
) (
    clk,
    rst_n,
    sp_mode,
    issue_kind,
    issue_node,
    issue_count,
    issue_entry,
    issue_parent,
    issue_clamp,
    issue_read,
    next_kind,
    next_node,
    next_count,
    next_entry,
    next_parent,
    next_clamp,
    child_rd_en,
    child_rd_row,
    child_heads,
    head_rd_en,
    head_rd_row,
    head_rd_data,
    head_wr,
    head_node,
    head_entry,
    ahead_refill,
    ahead_refill_lt,
    ahead_x_lt_refill,
    ahead_kind,
    ahead_node,
    ahead_head_tag,
    ahead_parent,
    ahead_valid,
    ahead_refill_valid,
    ahead_node_entry,
    ahead_entry,
    ahead_clamp,
    ahead_row_head
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Geometry and node word
  // ==========================================================================

  // verilog_format: off
  localparam integer W       = JF_TREE_WAYS;
  localparam integer TW      = JF_TREE_TAG_W;
  localparam integer EW      = JF_ENTRY_W;
  localparam integer KEY_LSB = JF_ENTRY_KEY_LSB;
  localparam        LEAF    = (LEVEL == JF_TREE_LEVELS - 1);
  localparam integer NODES   = 1 << (LEVEL * TW);
  localparam integer AW      = LEVEL * TW;
  localparam integer CAW     = AW + TW;
  localparam integer ROW_W   = AW - TW;
  localparam integer VLD_OFF = W * EW;
  localparam integer TAG_OFF = VLD_OFF + W;
  localparam integer CNT_OFF = TAG_OFF + (LEAF ? 0 : W * TW);
  localparam integer NODE_W  = CNT_OFF + (LEAF ? 0 : W * CNT_W);
  // verilog_format: on

  localparam [W-1:0] FIRST_SLOT = {{(W - 1) {1'b0}}, 1'b1};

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

  // verilog_format: off
  input  wire                        clk;
  input  wire                        rst_n;
  input  wire                        sp_mode;
  input  wire [         JF_OP_W-1:0] issue_kind;
  input  wire [              AW-1:0] issue_node;
  input  wire [    PARENT_CNT_W-1:0] issue_count;
  input  wire [              EW-1:0] issue_entry;
  input  wire                        issue_parent;
  input  wire [      JF_CLAMP_W-1:0] issue_clamp;
  input  wire                        issue_read;
  output reg  [         JF_OP_W-1:0] next_kind;
  output wire [             CAW-1:0] next_node;
  output reg  [           CNT_W-1:0] next_count;
  output reg  [              EW-1:0] next_entry;
  output reg                         next_parent;
  output wire [      JF_CLAMP_W-1:0] next_clamp;
  output wire                        child_rd_en;
  output wire [              AW-1:0] child_rd_row;
  input  wire [            W*EW-1:0] child_heads;
  input  wire                        head_rd_en;
  input  wire [           ROW_W-1:0] head_rd_row;
  output wire [            W*EW-1:0] head_rd_data;
  output wire                        head_wr;
  output wire [              AW-1:0] head_node;
  output wire [              EW-1:0] head_entry;
  input  wire [              EW-1:0] ahead_refill;
  input  wire [               W-1:0] ahead_refill_lt;
  input  wire                        ahead_x_lt_refill;
  output wire [         JF_OP_W-1:0] ahead_kind;
  output wire [              AW-1:0] ahead_node;
  output wire [              TW-1:0] ahead_head_tag;
  output wire                        ahead_parent;
  output wire [               W-1:0] ahead_valid;
  output wire                        ahead_refill_valid;
  output wire [            W*EW-1:0] ahead_node_entry;
  output wire [              EW-1:0] ahead_entry;
  output wire [      JF_CLAMP_W-1:0] ahead_clamp;
  output wire [              EW-1:0] ahead_row_head;
  // verilog_format: on

  // ==========================================================================
  // Read stage
  // ==========================================================================

  reg  [     JF_OP_W-1:0] stage_kind;
  reg  [          AW-1:0] stage_node;
  reg  [PARENT_CNT_W-1:0] stage_count;
  reg  [          EW-1:0] stage_entry;
  reg                     stage_parent;
  reg  [  JF_CLAMP_W-1:0] stage_clamp;
  reg                     bypass_new_q;
  reg                     bypass_old_q;

  reg                     wr_valid;
  reg  [          AW-1:0] wr_node;
  reg  [      NODE_W-1:0] wr_data;
  reg  [      NODE_W-1:0] old_wr_data;

  wire                    stage_active;
  wire [      NODE_W-1:0] ram_node;
  wire [      NODE_W-1:0] node_word;
  reg  [      NODE_W-1:0] new_node;

  assign stage_active = (stage_kind != JF_OP_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_kind   <= JF_OP_NONE;
      bypass_new_q <= 1'b0;
      bypass_old_q <= 1'b0;
    end else begin
      stage_kind   <= issue_kind;
      bypass_new_q <= stage_active && (stage_node == issue_node);
      bypass_old_q <= wr_valid && (wr_node == issue_node);
    end
  end

  always @(posedge clk) begin
    stage_node   <= issue_node;
    stage_count  <= issue_count;
    stage_entry  <= issue_entry;
    stage_parent <= issue_parent;
    stage_clamp  <= issue_clamp;
  end

  jf_ram_1r1w #(
      .DEPTH (NODES),
      .WIDTH (NODE_W),
      .ADDR_W(AW)
  ) u_nodes (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_node),
      .wr_data(wr_data),
      .rd_en  (issue_read),
      .rd_addr(issue_node),
      .rd_data(ram_node)
  );

  // The write computed last cycle is not in the array yet, and the one
  // before it was written during the read, so both are forwarded.
  assign node_word = bypass_new_q ? wr_data : (bypass_old_q ? old_wr_data : ram_node);

  assign child_rd_en = !LEAF && issue_read;
  assign child_rd_row = issue_node;

  // ==========================================================================
  // Node fields
  // ==========================================================================

  // A node under a zero parent counter is empty whatever the array holds
  wire               node_empty;
  wire [   W*EW-1:0] slot_entry;
  wire [      W-1:0] slot_valid;
  wire [   W*TW-1:0] slot_tag;
  wire [W*CNT_W-1:0] child_count;

  assign node_empty = (stage_count == {PARENT_CNT_W{1'b0}});
  assign slot_entry = node_word[W*EW-1:0];
  assign slot_valid = node_word[VLD_OFF+:W] & {W{!node_empty}};

  generate
    if (LEAF) begin : g_leaf_fields
      assign slot_tag    = TAG_IDENTITY;
      assign child_count = {(W * CNT_W) {1'b0}};
    end else begin : g_inner_fields
      assign slot_tag    = node_empty ? TAG_IDENTITY : node_word[TAG_OFF+:W*TW];
      assign child_count = node_empty ? {(W * CNT_W) {1'b0}} : node_word[CNT_OFF+:W*CNT_W];
    end
  endgenerate

  // ==========================================================================
  // Compares
  // ==========================================================================

  wire [TW-1:0] head_tag;
  wire [EW-1:0] refill;
  wire          refill_valid;
  wire [ W-1:0] x_lt;
  wire [ W-1:0] refill_lt;
  wire          x_lt_refill;
  wire [ W-1:0] light_win;
  wire [TW-1:0] light_child;

  // The child's head comes from the array, or from the level below when
  // that level is changing it in this same cycle.
  assign head_tag     = slot_tag[TW-1:0];
  assign refill       = ahead_refill;
  assign refill_valid = !LEAF && (child_count[head_tag*CNT_W+:CNT_W] != {CNT_W{1'b0}});

  // Policy copy of this level, kept through synthesis
  wire sp_mode_q;

  jf_tree_mode_copy u_mode (
      .clk      (clk),
      .rst_n    (rst_n),
      .sp_mode  (sp_mode),
      .sp_mode_q(sp_mode_q)
  );

  genvar i;
  generate
    for (i = 0; i < W; i = i + 1) begin : g_cmp
      jf_tree_cmp u_x_cmp (
          .sp_mode(sp_mode_q),
          .a_key  (stage_entry[KEY_LSB+:JF_KEY_W]),
          .a_clamp(stage_clamp),
          .b_key  (slot_entry[i*EW+KEY_LSB+:JF_KEY_W]),
          .a_lt_b (x_lt[i])
      );
    end
  endgenerate

  // Refill compares come from the forwarding logic, which has them ready
  // for every head the refill may turn out to be.
  assign refill_lt   = ahead_refill_lt;
  assign x_lt_refill = ahead_x_lt_refill;

  jf_tree_argmin #(
      .WAYS (W),
      .TAG_W(TW),
      .CNT_W(CNT_W)
  ) u_argmin (
      .count    (child_count),
      .win      (light_win),
      .win_index(light_child)
  );

  // ==========================================================================
  // Update
  // ==========================================================================

  reg     [      W-1:0] remove_slot;
  reg     [     EW-1:0] insert_entry;
  reg                   insert_valid;
  reg                   insert_front;
  reg     [      W-1:0] insert_after;
  reg     [      W-1:0] count_inc;
  reg     [      W-1:0] count_dec;
  reg     [     TW-1:0] branch;
  reg     [      W-1:0] light_slot;
  reg     [     EW-1:0] light_entry;
  reg                   light_x_lt;
  reg                   carry_parent;
  reg     [      W-1:0] first_free;
  wire                  full;
  wire    [   W*EW-1:0] new_entry;
  wire    [      W-1:0] new_valid;
  wire    [   W*TW-1:0] new_tag;
  wire                  insert_first_unused;
  reg     [W*CNT_W-1:0] new_count;

  integer               s;

  assign full = &slot_valid;

  always @* begin
    // Slot heading the lightest subtree, and the first free slot
    light_slot  = {W{1'b0}};
    light_entry = {EW{1'b0}};
    for (s = 0; s < W; s = s + 1) begin
      light_slot[s] = (slot_tag[s*TW+:TW] == light_child);
      if (light_slot[s]) begin
        light_entry = light_entry | slot_entry[s*EW+:EW];
      end
      first_free[s] = !slot_valid[s] && ((s == 0) || slot_valid[(s+W-1)%W]);
    end
    light_x_lt   = |(x_lt & light_slot);
    carry_parent = stage_parent || light_x_lt;

    remove_slot  = {W{1'b0}};
    insert_entry = stage_entry;
    insert_valid = 1'b1;
    insert_front = 1'b0;
    insert_after = ~x_lt;
    count_inc    = {W{1'b0}};
    count_dec    = {W{1'b0}};
    branch       = head_tag;
    next_kind    = JF_OP_NONE;
    next_entry   = stage_entry;
    next_parent  = 1'b0;

    case (stage_kind)
      JF_OP_PUSH: begin
        branch    = light_child;
        insert_front = stage_parent;
        if (!full) begin
          remove_slot = first_free;
        end else begin
          remove_slot = carry_parent ? light_slot : {W{1'b0}};
          count_inc   = light_win;
          next_kind   = LEAF ? JF_OP_NONE : JF_OP_PUSH;
          next_entry  = carry_parent ? light_entry : stage_entry;
          next_parent = carry_parent;
        end
      end
      JF_OP_POP: begin
        remove_slot  = FIRST_SLOT;
        insert_entry = refill;
        insert_valid = refill_valid;
        insert_after = ~refill_lt;
        if (refill_valid) begin
          count_dec = FIRST_SLOT << head_tag;
          next_kind = JF_OP_POP;
        end
      end
      JF_OP_REPLACE: begin
        remove_slot = FIRST_SLOT;
        if (refill_valid && !x_lt_refill) begin
          insert_entry = refill;
          insert_after = ~refill_lt;
          next_kind = JF_OP_REPLACE;
        end
      end
      default: begin
      end
    endcase

    next_count = child_count[branch*CNT_W+:CNT_W];
    for (s = 0; s < W; s = s + 1) begin
      new_count[s*CNT_W+:CNT_W] = child_count[s*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, count_inc[s]}
          - {{(CNT_W - 1) {1'b0}}, count_dec[s]};
    end
  end

  assign next_node  = {stage_node, branch};
  assign next_clamp = stage_clamp;

  jf_tree_node #(
      .WAYS   (W),
      .ENTRY_W(EW),
      .TAG_W  (TW)
  ) u_node (
      .in_entry        (slot_entry),
      .in_valid        (slot_valid),
      .in_tag          (slot_tag),
      .remove          (remove_slot),
      .insert_entry    (insert_entry),
      .insert_valid    (insert_valid),
      .insert_front    (insert_front),
      .insert_after    (insert_after),
      .out_entry       (new_entry),
      .out_valid       (new_valid),
      .out_tag         (new_tag),
      .out_insert_first(insert_first_unused)
  );

  generate
    if (LEAF) begin : g_leaf_word
      wire [W*TW+W*CNT_W-1:0] leaf_unused = {new_tag, new_count};
      always @* begin
        new_node = {new_valid, new_entry};
      end
    end else begin : g_inner_word
      always @* begin
        new_node = {new_count, new_tag, new_valid, new_entry};
      end
    end
  endgenerate

  // ==========================================================================
  // Write stage
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= stage_active;
    end
  end

  always @(posedge clk) begin
    wr_node <= stage_node;
    wr_data <= new_node;
    old_wr_data <= wr_data;
  end

  assign head_wr    = stage_active;
  assign head_node  = stage_node;
  assign head_entry = new_entry[EW-1:0];

  // ==========================================================================
  // Head array
  // ==========================================================================

  genvar col;
  generate
    if (HEADS) begin : g_heads
      reg [W-1:0] head_bypass_new_q;
      reg [W-1:0] head_bypass_old_q;

      for (col = 0; col < W; col = col + 1) begin : g_col
        localparam [TW-1:0] COL = col;

        wire [EW-1:0] ram_head;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            head_bypass_new_q[col] <= 1'b0;
            head_bypass_old_q[col] <= 1'b0;
          end else begin
            head_bypass_new_q[col] <= stage_active && (stage_node == {head_rd_row, COL});
            head_bypass_old_q[col] <= wr_valid && (wr_node == {head_rd_row, COL});
          end
        end

        jf_ram_1r1w #(
            .DEPTH (NODES / W),
            .WIDTH (EW),
            .ADDR_W(ROW_W)
        ) u_heads (
            .clk    (clk),
            .wr_en  (wr_valid && (wr_node[TW-1:0] == COL)),
            .wr_addr(wr_node[AW-1:TW]),
            .wr_data(wr_data[EW-1:0]),
            .rd_en  (head_rd_en),
            .rd_addr(head_rd_row),
            .rd_data(ram_head)
        );

        assign head_rd_data[col*EW+:EW] = head_bypass_new_q[col] ? wr_data[EW-1:0] :
            (head_bypass_old_q[col] ? old_wr_data[EW-1:0] : ram_head);
      end
    end else begin : g_no_heads
      wire [ROW_W:0] head_rd_unused = {head_rd_en, head_rd_row};
      assign head_rd_data = {(W * EW) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Lookahead taps
  // ==========================================================================

  assign ahead_kind         = stage_kind;
  assign ahead_node         = stage_node;
  assign ahead_head_tag     = head_tag;
  assign ahead_parent       = stage_parent;
  assign ahead_valid        = slot_valid;
  assign ahead_refill_valid = refill_valid;
  assign ahead_node_entry   = slot_entry;
  assign ahead_entry        = stage_entry;
  assign ahead_clamp        = stage_clamp;

  generate
    if (LEAF) begin : g_leaf_row
      wire [W*EW-1:0] child_unused = child_heads;
      assign ahead_row_head = {EW{1'b0}};
    end else begin : g_inner_row
      assign ahead_row_head = child_heads[head_tag*EW+:EW];
    end
  endgenerate

endmodule
