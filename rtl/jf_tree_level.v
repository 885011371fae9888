// ============================================================================
// jf_tree_level.v : one RAM level of the PIFO tree
// ============================================================================

module jf_tree_level #(
    parameter LEVEL  = 3,
    parameter CNT_W  = 7,
    parameter PCNT_W = 9,
    parameter HEADS  = 1
) (
    clk,
    rst_n,
    sp_mode,
    iss_kind,
    iss_node,
    iss_pcnt,
    iss_entry,
    iss_par,
    iss_clamp,
    iss_read,
    nxt_kind,
    nxt_node,
    nxt_pcnt,
    nxt_entry,
    nxt_par,
    nxt_clamp,
    hrq_en,
    hrq_row,
    child_heads,
    hrd_en,
    hrd_row,
    hrd_heads,
    head_wr,
    head_node,
    head_entry,
    ahead_refill,
    ahead_refill_lt,
    ahead_x_lt_refill,
    la_kind,
    la_node,
    la_head_tag,
    la_par,
    la_valid,
    la_refill_valid,
    la_node_entry,
    la_entry,
    la_clamp,
    la_row_head
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // ==========================================================================
  // Geometry and node word
  // ==========================================================================

  // verilog_format: off
  localparam integer W        = JF_TREE_WAYS;
  localparam integer TW       = JF_TREE_TAG_W;
  localparam integer EW       = JF_ENTRY_W;
  localparam integer KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam         LEAF     = (LEVEL == JF_TREE_LEVELS - 1);
  localparam integer NODES    = 1 << (LEVEL * TW);
  localparam integer AW       = LEVEL * TW;
  localparam integer CAW      = AW + TW;
  localparam integer ROW_W    = AW - TW;
  localparam integer VLD_OFF  = W * EW;
  localparam integer TAG_OFF  = VLD_OFF + W;
  localparam integer CNT_OFF  = TAG_OFF + (LEAF ? 0 : W * TW);
  localparam integer NODE_W   = CNT_OFF + (LEAF ? 0 : W * CNT_W);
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
  input  wire                  clk;
  input  wire                  rst_n;
  input  wire                  sp_mode;
  input  wire [   JF_OP_W-1:0] iss_kind;
  input  wire [        AW-1:0] iss_node;
  input  wire [    PCNT_W-1:0] iss_pcnt;
  input  wire [        EW-1:0] iss_entry;
  input  wire                  iss_par;
  input  wire [JF_CLAMP_W-1:0] iss_clamp;
  input  wire                  iss_read;
  output reg  [   JF_OP_W-1:0] nxt_kind;
  output wire [       CAW-1:0] nxt_node;
  output reg  [     CNT_W-1:0] nxt_pcnt;
  output reg  [        EW-1:0] nxt_entry;
  output reg                   nxt_par;
  output wire [JF_CLAMP_W-1:0] nxt_clamp;
  output wire                  hrq_en;
  output wire [        AW-1:0] hrq_row;
  input  wire [      W*EW-1:0] child_heads;
  input  wire                  hrd_en;
  input  wire [     ROW_W-1:0] hrd_row;
  output wire [      W*EW-1:0] hrd_heads;
  output wire                  head_wr;
  output wire [        AW-1:0] head_node;
  output wire [        EW-1:0] head_entry;
  input  wire [        EW-1:0] ahead_refill;
  input  wire [         W-1:0] ahead_refill_lt;
  input  wire                  ahead_x_lt_refill;
  output wire [   JF_OP_W-1:0] la_kind;
  output wire [        AW-1:0] la_node;
  output wire [        TW-1:0] la_head_tag;
  output wire                  la_par;
  output wire [         W-1:0] la_valid;
  output wire                  la_refill_valid;
  output wire [      W*EW-1:0] la_node_entry;
  output wire [        EW-1:0] la_entry;
  output wire [JF_CLAMP_W-1:0] la_clamp;
  output wire [        EW-1:0] la_row_head;
  // verilog_format: on

  // ==========================================================================
  // Read stage
  // ==========================================================================

  reg  [   JF_OP_W-1:0] st_kind;
  reg  [        AW-1:0] st_node;
  reg  [    PCNT_W-1:0] st_pcnt;
  reg  [        EW-1:0] st_entry;
  reg                   st_par;
  reg  [JF_CLAMP_W-1:0] st_clamp;
  reg                   byp_new_q;
  reg                   byp_old_q;

  reg                   wr_valid;
  reg  [        AW-1:0] wr_node;
  reg  [    NODE_W-1:0] wr_data;
  reg  [    NODE_W-1:0] wr2_data;

  wire                  st_active;
  wire [    NODE_W-1:0] ram_node;
  wire [    NODE_W-1:0] node_word;
  reg  [    NODE_W-1:0] node_new;

  assign st_active = (st_kind != JF_OP_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_kind   <= JF_OP_NONE;
      byp_new_q <= 1'b0;
      byp_old_q <= 1'b0;
    end else begin
      st_kind   <= iss_kind;
      byp_new_q <= st_active && (st_node == iss_node);
      byp_old_q <= wr_valid && (wr_node == iss_node);
    end
  end

  always @(posedge clk) begin
    st_node  <= iss_node;
    st_pcnt  <= iss_pcnt;
    st_entry <= iss_entry;
    st_par   <= iss_par;
    st_clamp <= iss_clamp;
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
      .rd_en  (iss_read),
      .rd_addr(iss_node),
      .rd_data(ram_node)
  );

  // The write computed last cycle is not in the array yet, and the one
  // before it was written during the read, so both are forwarded.
  assign node_word = byp_new_q ? wr_data : (byp_old_q ? wr2_data : ram_node);

  assign hrq_en    = !LEAF && iss_read;
  assign hrq_row   = iss_node;

  // ==========================================================================
  // Node fields
  // ==========================================================================

  // A node under a zero parent counter is empty whatever the array holds
  wire               node_empty;
  wire [   W*EW-1:0] ent;
  wire [      W-1:0] vld;
  wire [   W*TW-1:0] tag;
  wire [W*CNT_W-1:0] cnt;

  assign node_empty = (st_pcnt == {PCNT_W{1'b0}});
  assign ent        = node_word[W*EW-1:0];
  assign vld        = node_word[VLD_OFF+:W] & {W{!node_empty}};

  generate
    if (LEAF) begin : g_leaf_fields
      assign tag = TAG_IDENTITY;
      assign cnt = {(W * CNT_W) {1'b0}};
    end else begin : g_inner_fields
      assign tag = node_empty ? TAG_IDENTITY : node_word[TAG_OFF+:W*TW];
      assign cnt = node_empty ? {(W * CNT_W) {1'b0}} : node_word[CNT_OFF+:W*CNT_W];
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

  assign head_tag     = tag[TW-1:0];
  // The child's head comes from the array, or from the level below when
  // that level is changing it in this same cycle.
  assign refill       = ahead_refill;
  assign refill_valid = !LEAF && (cnt[head_tag*CNT_W+:CNT_W] != {CNT_W{1'b0}});

  genvar i;
  generate
    for (i = 0; i < W; i = i + 1) begin : g_cmp
      jf_tree_cmp u_x_cmp (
          .sp_mode(sp_mode),
          .a_key  (st_entry[KEY_LSB+:JF_KEY_W]),
          .a_clamp(st_clamp),
          .b_key  (ent[i*EW+KEY_LSB+:JF_KEY_W]),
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
      .count    (cnt),
      .win      (light_win),
      .win_index(light_child)
  );

  // ==========================================================================
  // Update
  // ==========================================================================

  reg     [      W-1:0] rm;
  reg     [     EW-1:0] ins_entry;
  reg                   ins_valid;
  reg                   ins_front;
  reg     [      W-1:0] ins_after;
  reg     [      W-1:0] cnt_inc;
  reg     [      W-1:0] cnt_dec;
  reg     [     TW-1:0] branch;
  reg     [      W-1:0] light_slot;
  reg     [     EW-1:0] light_entry;
  reg                   light_x_lt;
  reg                   carry_parent;
  reg     [      W-1:0] first_free;
  wire                  full;
  wire    [   W*EW-1:0] ent_new;
  wire    [      W-1:0] vld_new;
  wire    [   W*TW-1:0] tag_new;
  wire                  ins_first_unused;
  reg     [W*CNT_W-1:0] cnt_new;

  integer               s;

  assign full = &vld;

  always @* begin
    // Slot heading the lightest subtree, and the first free slot
    light_slot  = {W{1'b0}};
    light_entry = {EW{1'b0}};
    for (s = 0; s < W; s = s + 1) begin
      light_slot[s] = (tag[s*TW+:TW] == light_child);
      if (light_slot[s]) begin
        light_entry = light_entry | ent[s*EW+:EW];
      end
      first_free[s] = !vld[s] && ((s == 0) || vld[(s+W-1)%W]);
    end
    light_x_lt   = |(x_lt & light_slot);
    carry_parent = st_par || light_x_lt;

    rm           = {W{1'b0}};
    ins_entry    = st_entry;
    ins_valid    = 1'b1;
    ins_front    = 1'b0;
    ins_after    = ~x_lt;
    cnt_inc      = {W{1'b0}};
    cnt_dec      = {W{1'b0}};
    branch       = head_tag;
    nxt_kind     = JF_OP_NONE;
    nxt_entry    = st_entry;
    nxt_par      = 1'b0;

    case (st_kind)
      JF_OP_PUSH: begin
        branch    = light_child;
        ins_front = st_par;
        if (!full) begin
          rm = first_free;
        end else begin
          rm        = carry_parent ? light_slot : {W{1'b0}};
          cnt_inc   = light_win;
          nxt_kind  = LEAF ? JF_OP_NONE : JF_OP_PUSH;
          nxt_entry = carry_parent ? light_entry : st_entry;
          nxt_par   = carry_parent;
        end
      end
      JF_OP_POP: begin
        rm        = FIRST_SLOT;
        ins_entry = refill;
        ins_valid = refill_valid;
        ins_after = ~refill_lt;
        if (refill_valid) begin
          cnt_dec  = FIRST_SLOT << head_tag;
          nxt_kind = JF_OP_POP;
        end
      end
      JF_OP_REPLACE: begin
        rm = FIRST_SLOT;
        if (refill_valid && !x_lt_refill) begin
          ins_entry = refill;
          ins_after = ~refill_lt;
          nxt_kind  = JF_OP_REPLACE;
        end
      end
      default: begin
      end
    endcase

    nxt_pcnt = cnt[branch*CNT_W+:CNT_W];
    for (s = 0; s < W; s = s + 1) begin
      cnt_new[s*CNT_W+:CNT_W] = cnt[s*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, cnt_inc[s]}
          - {{(CNT_W - 1) {1'b0}}, cnt_dec[s]};
    end
  end

  assign nxt_node  = {st_node, branch};
  assign nxt_clamp = st_clamp;

  jf_tree_node #(
      .WAYS   (W),
      .ENTRY_W(EW),
      .TAG_W  (TW)
  ) u_node (
      .in_entry     (ent),
      .in_valid     (vld),
      .in_tag       (tag),
      .remove       (rm),
      .ins_entry    (ins_entry),
      .ins_valid    (ins_valid),
      .ins_front    (ins_front),
      .ins_after    (ins_after),
      .out_entry    (ent_new),
      .out_valid    (vld_new),
      .out_tag      (tag_new),
      .out_ins_first(ins_first_unused)
  );

  generate
    if (LEAF) begin : g_leaf_word
      wire [W*TW+W*CNT_W-1:0] leaf_unused = {tag_new, cnt_new};
      always @* begin
        node_new = {vld_new, ent_new};
      end
    end else begin : g_inner_word
      always @* begin
        node_new = {cnt_new, tag_new, vld_new, ent_new};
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
      wr_valid <= st_active;
    end
  end

  always @(posedge clk) begin
    wr_node  <= st_node;
    wr_data  <= node_new;
    wr2_data <= wr_data;
  end

  assign head_wr    = st_active;
  assign head_node  = st_node;
  assign head_entry = ent_new[EW-1:0];

  // ==========================================================================
  // Head array
  // ==========================================================================

  genvar col;
  generate
    if (HEADS) begin : g_heads
      reg [W-1:0] hbyp_new_q;
      reg [W-1:0] hbyp_old_q;

      for (col = 0; col < W; col = col + 1) begin : g_col
        localparam [TW-1:0] COL = col;

        wire [EW-1:0] ram_head;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hbyp_new_q[col] <= 1'b0;
            hbyp_old_q[col] <= 1'b0;
          end else begin
            hbyp_new_q[col] <= st_active && (st_node == {hrd_row, COL});
            hbyp_old_q[col] <= wr_valid && (wr_node == {hrd_row, COL});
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
            .rd_en  (hrd_en),
            .rd_addr(hrd_row),
            .rd_data(ram_head)
        );

        assign hrd_heads[col*EW+:EW] = hbyp_new_q[col] ? wr_data[EW-1:0] :
            (hbyp_old_q[col] ? wr2_data[EW-1:0] : ram_head);
      end
    end else begin : g_no_heads
      wire [ROW_W:0] hrd_unused = {hrd_en, hrd_row};
      assign hrd_heads = {(W * EW) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Lookahead taps
  // ==========================================================================

  assign la_kind         = st_kind;
  assign la_node         = st_node;
  assign la_head_tag     = head_tag;
  assign la_par          = st_par;
  assign la_valid        = vld;
  assign la_refill_valid = refill_valid;
  assign la_node_entry   = ent;
  assign la_entry        = st_entry;
  assign la_clamp        = st_clamp;

  generate
    if (LEAF) begin : g_leaf_row
      wire [W*EW-1:0] child_unused = child_heads;
      assign la_row_head = {EW{1'b0}};
    end else begin : g_inner_row
      assign la_row_head = child_heads[head_tag*EW+:EW];
    end
  endgenerate

endmodule
