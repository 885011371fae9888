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
    tree_op_raw_key,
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
  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            tree_sp_mode;
  input  wire                            tree_op_valid;
  output wire                            tree_op_ready;
  input  wire [JF_OP_W-1:0]              tree_op_kind;
  input  wire [JF_ENTRY_W-1:0]           tree_op_entry;
  input  wire [JF_KEY_W-1:0]             tree_op_raw_key;
  input  wire [JF_CLAMP_W-1:0]           tree_op_clamp;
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
  localparam integer W        = JF_TREE_WAYS;
  localparam integer TW       = JF_TREE_TAG_W;
  localparam integer LEVELS   = JF_TREE_LEVELS;
  localparam integer FF       = JF_TREE_FF_LEVELS;
  localparam integer EW       = JF_ENTRY_W;
  localparam integer KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam integer X_AW     = FF * TW;
  localparam integer X_NODES  = 1 << X_AW;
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

  // ==========================================================================
  // Operation
  // ==========================================================================

  reg         ready_q;
  reg         sp_mode_q;
  reg         young_q;
  reg         second_child_q;
  reg  [15:0] count_q;
  reg         empty_q;
  reg  [31:0] tree_dbg_bubbles;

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

  assign op_fire      = tree_op_valid && ready_q;
  assign is_push      = (tree_op_kind == JF_OP_PUSH);
  assign is_pop       = (tree_op_kind == JF_OP_POP);
  assign is_replace   = (tree_op_kind == JF_OP_REPLACE);
  assign is_head_op   = is_pop || is_replace;

  // With a young root head, a pop takes root entry 1 or the head below the
  // young entry, whichever the insert left as the second entry.
  assign root_second  = young_q && !second_child_q;
  assign child_mode   = young_q && second_child_q;

  // A replacement smaller than the skipped young head takes its place, and
  // the young entry moves down into the node being refilled.
  assign young_before = is_replace && child_mode && g_ff[0].head_x_lt[0];

  // ==========================================================================
  // Flip-flop levels
  // ==========================================================================

  wire [X_NODES*EW-1:0] mirror;
  wire [        EW-1:0] ahead_first;
  wire [         W-1:0] ahead_first_lt;
  wire                  ahead_x_lt_first;
  wire                  ahead_link;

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
      wire [    NODES*TW-1:0] head_tags;

      // ------------------------------------------------------------------------
      // Paths
      // ------------------------------------------------------------------------

      // Both paths are selected from registers, so the op kind only picks
      // between finished results late in the cycle.
      wire [          AW-1:0] hp_idx;
      wire [          AW-1:0] pp_idx;
      wire [          AW-1:0] path_idx;
      wire [          TW-1:0] hp_next;
      wire [          TW-1:0] pp_next;
      wire [      NODE_W-1:0] head_node;
      wire [      NODE_W-1:0] push_node;
      wire [        W*EW-1:0] head_ent;
      wire [           W-1:0] head_vld;
      wire [        W*TW-1:0] head_tag;
      wire [        W*CW-1:0] head_cnt;
      wire [        W*EW-1:0] push_ent;
      wire [           W-1:0] push_vld;
      wire [        W*TW-1:0] push_tag;
      wire [        W*CW-1:0] push_cnt;

      if (k == 0) begin : g_root_path
        assign hp_idx    = 1'b0;
        assign pp_idx    = 1'b0;
        assign path_idx  = 1'b0;
        assign head_node = nodes;
        assign push_node = nodes;
        assign hp_next   = root_second ? head_tag[TW+:TW] : head_tag[TW-1:0];
        assign pp_next   = lights;
        wire [2+TW-1:0] root_unused = {hp_idx, pp_idx, head_tags};
      end else begin : g_inner_path
        if (k == 1) begin : g_second
          assign hp_idx = g_ff[0].hp_next;
          assign pp_idx = g_ff[0].pp_next;
        end else begin : g_deeper
          assign hp_idx = {g_ff[k-1].hp_idx, g_ff[k-1].hp_next};
          assign pp_idx = {g_ff[k-1].pp_idx, g_ff[k-1].pp_next};
        end
        assign path_idx  = is_push ? pp_idx : hp_idx;
        assign head_node = nodes[hp_idx*NODE_W+:NODE_W];
        assign push_node = nodes[pp_idx*NODE_W+:NODE_W];
        assign hp_next   = head_tags[hp_idx*TW+:TW];
        assign pp_next   = lights[pp_idx*TW+:TW];
      end

      assign head_ent = head_node[W*EW-1:0];
      assign head_vld = head_node[VLD_OFF+:W];
      assign head_tag = head_node[TAG_OFF+:W*TW];
      assign head_cnt = head_node[CNT_OFF+:W*CW];
      assign push_ent = push_node[W*EW-1:0];
      assign push_vld = push_node[VLD_OFF+:W];
      assign push_tag = push_node[TAG_OFF+:W*TW];
      assign push_cnt = push_node[CNT_OFF+:W*CW];

      // Keys of the last flip-flop level, for the forwarded-head compares
      if (k == FF - 1) begin : g_last_keys
        wire [W*JF_KEY_W-1:0] head_key;

        for (i = 0; i < W; i = i + 1) begin : g_key
          assign head_key[i*JF_KEY_W+:JF_KEY_W] = head_ent[i*EW+KEY_LSB+:JF_KEY_W];
        end
      end

      // ------------------------------------------------------------------------
      // Compares
      // ------------------------------------------------------------------------

      wire [EW-1:0] refill;
      wire          refill_valid;
      wire [ W-1:0] head_x_lt;
      wire [ W-1:0] push_x_lt;
      wire [ W-1:0] refill_lt;
      wire          x_lt_refill;
      wire [EW-1:0] below_head;
      wire [ W-1:0] below_lt;

      assign refill_valid = (head_cnt[hp_next*CW+:CW] != {CW{1'b0}});

      if (k < FF - 1) begin : g_refill_ff
        assign below_head  = g_ff[k+1].head_ent[EW-1:0];
        assign refill      = below_head;
        assign refill_lt   = below_lt;
        assign x_lt_refill = g_ff[k+1].head_x_lt[0];
      end else begin : g_refill_mirror
        wire x_lt_mirror;

        // The mirror is stale for a node that the first RAM level is
        // changing now, and the forwarded head with its compares replaces it.
        assign below_head  = mirror[{hp_idx, hp_next}*EW+:EW];
        assign refill      = ahead_link ? ahead_first : below_head;
        assign refill_lt   = ahead_link ? ahead_first_lt : below_lt;
        assign x_lt_refill = ahead_link ? ahead_x_lt_first : x_lt_mirror;

        jf_tree_cmp u_x_mirror_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_raw_key),
            .a_clamp(tree_op_clamp),
            .b_key  (below_head[KEY_LSB+:JF_KEY_W]),
            .a_lt_b (x_lt_mirror)
        );
      end

      for (i = 0; i < W; i = i + 1) begin : g_cmp
        jf_tree_cmp u_head_x_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_raw_key),
            .a_clamp(tree_op_clamp),
            .b_key  (head_ent[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (head_x_lt[i])
        );

        jf_tree_cmp u_push_x_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (tree_op_raw_key),
            .a_clamp(tree_op_clamp),
            .b_key  (push_ent[i*EW+KEY_LSB+:JF_KEY_W]),
            .a_lt_b (push_x_lt[i])
        );

        jf_tree_cmp u_below_cmp (
            .sp_mode(sp_mode_q),
            .a_key  (below_head[KEY_LSB+:JF_KEY_W]),
            .a_clamp(JF_CLAMP_NONE),
            .b_key  (head_ent[i*EW+KEY_LSB+:JF_KEY_W]),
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
          light_slot[s] = (push_tag[s*TW+:TW] == pp_next);
          if (light_slot[s]) begin
            light_entry = light_entry | push_ent[s*EW+:EW];
          end
          first_free[s] = !push_vld[s] && ((s == 0) || push_vld[(s+W-1)%W]);
        end
      end

      assign full         = &push_vld;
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

      assign down      = refill_valid && (is_pop || !x_lt_refill);
      assign moved     = hole && !young_before && down;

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

      reg  [     W-1:0] rm;
      reg  [    EW-1:0] ins_entry;
      reg               ins_valid;
      reg               ins_front;
      reg  [     W-1:0] ins_after;
      reg  [     W-1:0] cnt_inc;
      reg  [     W-1:0] cnt_dec;
      reg  [  W*CW-1:0] cnt_new;
      wire [  W*EW-1:0] ent_in;
      wire [     W-1:0] vld_in;
      wire [  W*TW-1:0] tag_in;
      wire [  W*CW-1:0] cnt_in;
      wire [  W*EW-1:0] ent_new;
      wire [     W-1:0] vld_new;
      wire [  W*TW-1:0] tag_new;
      wire              ins_first;
      wire [     W-1:0] light_win_unused;
      wire [    TW-1:0] light_new;
      wire [NODE_W-1:0] node_new;

      assign ent_in = is_push ? push_ent : head_ent;
      assign vld_in = is_push ? push_vld : head_vld;
      assign tag_in = is_push ? push_tag : head_tag;
      assign cnt_in = is_push ? push_cnt : head_cnt;

      always @* begin
        rm        = {W{1'b0}};
        ins_entry = tree_op_entry;
        ins_valid = 1'b1;
        ins_front = 1'b0;
        ins_after = ~head_x_lt;
        cnt_inc   = {W{1'b0}};
        cnt_dec   = {W{1'b0}};

        if (is_push) begin
          ins_entry = push_entry;
          ins_front = parent_in;
          ins_after = ~push_x_lt;
          if (push_here) begin
            if (!full) begin
              rm = first_free;
            end else begin
              rm      = carry_parent ? light_slot : {W{1'b0}};
              cnt_inc = FIRST_SLOT << pp_next;
            end
          end
        end else begin
          rm = hole ? hole_slot : {W{1'b0}};
          if (young_before) begin
            ins_front = 1'b1;
            if (k == 1) begin
              ins_entry = g_ff[0].head_ent[EW-1:0];
            end
          end else if (down) begin
            ins_entry = refill;
            ins_after = ~refill_lt;
          end else if (is_pop) begin
            ins_valid = 1'b0;
          end
          if (is_pop && refill_valid && (pop_hole || ((k == 0) && child_mode))) begin
            cnt_dec = FIRST_SLOT << hp_next;
          end
        end

        for (s = 0; s < W; s = s + 1) begin
          cnt_new[s*CW+:CW] = cnt_in[s*CW+:CW] + {{(CW - 1) {1'b0}}, cnt_inc[s]}
              - {{(CW - 1) {1'b0}}, cnt_dec[s]};
        end
      end

      jf_tree_node #(
          .WAYS   (W),
          .ENTRY_W(EW),
          .TAG_W  (TW)
      ) u_node (
          .in_entry     (ent_in),
          .in_valid     (vld_in),
          .in_tag       (tag_in),
          .remove       (rm),
          .ins_entry    (ins_entry),
          .ins_valid    (ins_valid),
          .ins_front    (ins_front),
          .ins_after    (ins_after),
          .out_entry    (ent_new),
          .out_valid    (vld_new),
          .out_tag      (tag_new),
          .out_ins_first(ins_first)
      );

      jf_tree_argmin #(
          .WAYS (W),
          .TAG_W(TW),
          .CNT_W(CW)
      ) u_argmin (
          .count    (cnt_new),
          .win      (light_win_unused),
          .win_index(light_new)
      );

      assign node_new = {cnt_new, tag_new, vld_new, ent_new};

      if (k != 0) begin : g_inner_first
        wire inner_unused = ins_first;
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
          end else if (op_fire && (path_idx == NODE_ID)) begin
            node_q  <= node_new;
            light_q <= light_new;
          end
        end

        assign nodes[n*NODE_W+:NODE_W] = node_q;
        assign lights[n*TW+:TW]        = light_q;
        assign head_tags[n*TW+:TW]     = node_q[TAG_OFF+:TW];
      end

      // Head below root entry 0, for the second entry
      if (k == 1) begin : g_first_child
        wire [EW-1:0] head = nodes[g_ff[0].head_tag[TW-1:0]*NODE_W+:EW];
      end
      if (k == 0) begin : g_first_child_count
        wire nonempty = (head_cnt[head_tag[TW-1:0]*CW+:CW] != {CW{1'b0}});
      end
    end
  endgenerate

  // ==========================================================================
  // Issue to the first RAM level
  // ==========================================================================

  // verilog_format: off
  localparam integer LAST_CW = count_width(FF - 1);
  // verilog_format: on

  reg  [JF_OP_W-1:0] iss_kind;
  wire [   X_AW-1:0] iss_node;
  wire [LAST_CW-1:0] iss_pcnt;
  wire [     EW-1:0] iss_entry;
  wire               iss_par;

  always @* begin
    iss_kind = JF_OP_NONE;
    if (op_fire) begin
      if (is_push) begin
        if (g_ff[FF-1].push_here && g_ff[FF-1].full) begin
          iss_kind = JF_OP_PUSH;
        end
      end else if (g_ff[FF-1].moved) begin
        iss_kind = tree_op_kind;
      end
    end
  end

  assign iss_node = is_push ? {g_ff[FF-1].pp_idx, g_ff[FF-1].pp_next} :
      {g_ff[FF-1].hp_idx, g_ff[FF-1].hp_next};
  assign iss_pcnt = is_push ? g_ff[FF-1].push_cnt[g_ff[FF-1].pp_next*LAST_CW+:LAST_CW] :
      g_ff[FF-1].head_cnt[g_ff[FF-1].hp_next*LAST_CW+:LAST_CW];
  assign iss_par = is_push && g_ff[FF-1].carry_parent;
  assign iss_entry = iss_par ? g_ff[FF-1].light_entry : tree_op_entry;

  // ==========================================================================
  // RAM levels
  // ==========================================================================

  localparam integer RAM_LEVELS = LEVELS - FF;

  wire [   RAM_LEVELS*JF_OP_W-1:0] la_kind;
  wire [           RAM_LEVELS-1:0] la_par;
  wire [         RAM_LEVELS*W-1:0] la_valid;
  wire [           RAM_LEVELS-1:0] la_refill_valid;
  wire [           RAM_LEVELS-1:0] la_link;
  wire [      RAM_LEVELS*W*EW-1:0] la_node_entry;
  wire [        RAM_LEVELS*EW-1:0] la_entry;
  wire [RAM_LEVELS*JF_CLAMP_W-1:0] la_clamp;
  wire [        RAM_LEVELS*EW-1:0] la_row_head;
  wire [        RAM_LEVELS*EW-1:0] la_refill;
  wire [         RAM_LEVELS*W-1:0] la_refill_lt;
  wire [           RAM_LEVELS-1:0] la_x_lt_refill;

  genvar r;
  generate
    for (r = 0; r < RAM_LEVELS; r = r + 1) begin : g_ram
      // verilog_format: off
      localparam integer LEVEL  = FF + r;
      localparam integer AW     = LEVEL * TW;
      localparam integer CW     = count_width(LEVEL);
      localparam integer PCW    = count_width(LEVEL - 1);
      // verilog_format: on

      wire [   JF_OP_W-1:0] nxt_kind;
      wire [     AW+TW-1:0] nxt_node;
      wire [        CW-1:0] nxt_pcnt;
      wire [        EW-1:0] nxt_entry;
      wire                  nxt_par;
      wire [JF_CLAMP_W-1:0] nxt_clamp;
      wire                  hrq_en;
      wire [        AW-1:0] hrq_row;
      wire [      W*EW-1:0] child_heads;
      wire                  hrd_en;
      wire [     AW-TW-1:0] hrd_row;
      wire [      W*EW-1:0] hrd_heads;
      wire                  head_wr;
      wire [        AW-1:0] head_node;
      wire [        EW-1:0] head_entry;
      wire [   JF_OP_W-1:0] st_kind;
      wire [        AW-1:0] st_node;
      wire [        TW-1:0] head_tag;

      wire [   JF_OP_W-1:0] in_kind;
      wire [        AW-1:0] in_node;
      wire [       PCW-1:0] in_pcnt;
      wire [        EW-1:0] in_entry;
      wire                  in_par;
      wire [JF_CLAMP_W-1:0] in_clamp;
      wire                  in_read;

      if (r == 0) begin : g_from_ff
        assign in_kind  = iss_kind;
        assign in_node  = iss_node;
        assign in_pcnt  = iss_pcnt;
        assign in_entry = iss_entry;
        assign in_par   = iss_par;
        assign in_clamp = tree_op_clamp;
        assign in_read  = op_fire;
        assign hrd_en   = 1'b0;
        assign hrd_row  = {(AW - TW) {1'b0}};
      end else begin : g_from_ram
        assign in_kind  = g_ram[r-1].nxt_kind;
        assign in_node  = g_ram[r-1].nxt_node;
        assign in_pcnt  = g_ram[r-1].nxt_pcnt;
        assign in_entry = g_ram[r-1].nxt_entry;
        assign in_par   = g_ram[r-1].nxt_par;
        assign in_clamp = g_ram[r-1].nxt_clamp;
        assign in_read  = (g_ram[r-1].st_kind != JF_OP_NONE);
        assign hrd_en   = g_ram[r-1].hrq_en;
        assign hrd_row  = g_ram[r-1].hrq_row;
      end

      // The level below works on this level's refill child in this cycle
      if (LEVEL < LEVELS - 1) begin : g_child
        assign child_heads = g_ram[r+1].hrd_heads;
        assign la_link[r]  = (g_ram[r+1].st_kind != JF_OP_NONE) &&
            (g_ram[r+1].st_node == {st_node, head_tag});
      end else begin : g_leaf
        assign child_heads = {(W * EW) {1'b0}};
        assign la_link[r]  = 1'b0;
        wire [AW+2*TW+CW+EW+JF_OP_W+JF_CLAMP_W+AW+1:0] leaf_unused = {
          nxt_kind, nxt_node, nxt_pcnt, nxt_entry, nxt_par, nxt_clamp, hrq_en, hrq_row, head_tag
        };
      end

      if (r != 0) begin : g_no_mirror
        wire [AW+EW:0] head_unused = {head_wr, head_node, head_entry};
      end else begin : g_mirror_level
        wire [W*EW-1:0] heads_unused = hrd_heads;
      end

      jf_tree_level #(
          .LEVEL (LEVEL),
          .CNT_W (CW),
          .PCNT_W(PCW),
          .HEADS (r != 0)
      ) u_level (
          .clk              (clk),
          .rst_n            (rst_n),
          .sp_mode          (sp_mode_q),
          .iss_kind         (in_kind),
          .iss_node         (in_node),
          .iss_pcnt         (in_pcnt),
          .iss_entry        (in_entry),
          .iss_par          (in_par),
          .iss_clamp        (in_clamp),
          .iss_read         (in_read),
          .nxt_kind         (nxt_kind),
          .nxt_node         (nxt_node),
          .nxt_pcnt         (nxt_pcnt),
          .nxt_entry        (nxt_entry),
          .nxt_par          (nxt_par),
          .nxt_clamp        (nxt_clamp),
          .hrq_en           (hrq_en),
          .hrq_row          (hrq_row),
          .child_heads      (child_heads),
          .hrd_en           (hrd_en),
          .hrd_row          (hrd_row),
          .hrd_heads        (hrd_heads),
          .head_wr          (head_wr),
          .head_node        (head_node),
          .head_entry       (head_entry),
          .ahead_refill     (la_refill[r*EW+:EW]),
          .ahead_refill_lt  (la_refill_lt[r*W+:W]),
          .ahead_x_lt_refill(la_x_lt_refill[r]),
          .la_kind          (st_kind),
          .la_node          (st_node),
          .la_head_tag      (head_tag),
          .la_par           (la_par[r]),
          .la_valid         (la_valid[r*W+:W]),
          .la_refill_valid  (la_refill_valid[r]),
          .la_node_entry    (la_node_entry[r*W*EW+:W*EW]),
          .la_entry         (la_entry[r*EW+:EW]),
          .la_clamp         (la_clamp[r*JF_CLAMP_W+:JF_CLAMP_W]),
          .la_row_head      (la_row_head[r*EW+:EW])
      );

      assign la_kind[r*JF_OP_W+:JF_OP_W] = st_kind;
    end
  endgenerate

  jf_tree_ahead #(
      .LEVELS(RAM_LEVELS)
  ) u_ahead (
      .sp_mode        (sp_mode_q),
      .kind           (la_kind),
      .par            (la_par),
      .node_valid     (la_valid),
      .refill_valid   (la_refill_valid),
      .link           (la_link),
      .node_entry     (la_node_entry),
      .entry          (la_entry),
      .clamp          (la_clamp),
      .row_head       (la_row_head),
      .ff_slot_key    (g_ff[FF-1].g_last_keys.head_key),
      .ff_key         (tree_op_raw_key),
      .ff_clamp       (tree_op_clamp),
      .refill         (la_refill),
      .refill_lt      (la_refill_lt),
      .entry_lt_refill(la_x_lt_refill),
      .first_head     (ahead_first),
      .first_lt       (ahead_first_lt),
      .ff_lt_first    (ahead_x_lt_first)
  );

  // The first RAM level may be changing the head that the last flip-flop
  // level refills from, in which case its new head is taken instead.
  assign ahead_link = (g_ram[0].st_kind != JF_OP_NONE) &&
      (g_ram[0].st_node == {g_ff[FF-1].hp_idx, g_ff[FF-1].hp_next});

  // ==========================================================================
  // Head mirror of the first RAM level
  // ==========================================================================

  generate
    for (n = 0; n < X_NODES; n = n + 1) begin : g_mirror
      localparam [X_AW-1:0] NODE_ID = n;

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

  wire [EW-1:0] root_first;
  wire [EW-1:0] root_second_entry;
  wire          root_second_valid;
  wire [EW-1:0] child_head;
  wire          child_head_valid;
  wire          child_lt_second;

  assign root_first        = g_ff[0].head_ent[EW-1:0];
  assign root_second_entry = g_ff[0].head_ent[EW+:EW];
  assign root_second_valid = g_ff[0].head_vld[1];
  assign child_head        = g_ff[1].g_first_child.head;
  assign child_head_valid  = g_ff[0].g_first_child_count.nonempty;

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

  assign tree_first_valid = g_ff[0].head_vld[0];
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
  assign young_next = op_fire && g_ff[0].ins_first &&
      (is_push || (is_replace && (young_before || !g_ff[0].moved)));

  assign second_child_next = is_push ? (g_ff[0].full && g_ff[0].light_slot[0]) :
      (child_mode || (!root_second && second_child_cmp));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q          <= 1'b0;
      sp_mode_q        <= 1'b0;
      young_q          <= 1'b0;
      second_child_q   <= 1'b0;
      count_q          <= 16'd0;
      empty_q          <= 1'b1;
      tree_dbg_bubbles <= 32'd0;
    end else begin
      ready_q        <= 1'b1;
      sp_mode_q      <= tree_sp_mode;
      young_q        <= young_next;
      second_child_q <= second_child_next;
      if (op_fire && is_push) begin
        count_q <= count_q + 16'd1;
        empty_q <= 1'b0;
      end else if (op_fire && is_pop) begin
        count_q <= count_q - 16'd1;
        empty_q <= (count_q == 16'd1);
      end
      if (tree_op_valid && !ready_q) begin
        tree_dbg_bubbles <= tree_dbg_bubbles + 32'd1;
      end
    end
  end

endmodule
