// ============================================================================
// jf_tree_ahead.v : same-cycle head forwarding across RAM levels
// ============================================================================

module jf_tree_ahead #(
    parameter LEVELS = 4
) (
    clk,
    rst_n,
    sp_mode,
    kind,
    par,
    node_valid,
    refill_valid,
    link,
    node_entry,
    entry,
    clamp,
    row_head,
    ff_slot_key,
    ff_push_key,
    ff_refill_key,
    refill,
    refill_lt,
    entry_lt_refill,
    first_head,
    first_lt,
    ff_push_lt_first,
    ff_push_same_first,
    ff_refill_lt_first,
    ff_refill_same_first
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer W          = JF_TREE_WAYS;
  localparam integer EW         = JF_ENTRY_W;
  localparam integer KEY_LSB    = JF_ENTRY_KEY_LSB;
  localparam integer CANDIDATES = 4 * LEVELS;
  localparam integer HEAD       = 0;
  localparam integer NEXT       = 1;
  localparam integer ENTRY      = 2;
  localparam integer ROW        = 3;
  // verilog_format: on

  // verilog_format: off
  input  wire                         clk;
  input  wire                         rst_n;
  input  wire                         sp_mode;
  input  wire [   LEVELS*JF_OP_W-1:0] kind;
  input  wire [           LEVELS-1:0] par;
  input  wire [         LEVELS*W-1:0] node_valid;
  input  wire [           LEVELS-1:0] refill_valid;
  input  wire [           LEVELS-1:0] link;
  input  wire [      LEVELS*W*EW-1:0] node_entry;
  input  wire [        LEVELS*EW-1:0] entry;
  input  wire [LEVELS*JF_CLAMP_W-1:0] clamp;
  input  wire [        LEVELS*EW-1:0] row_head;
  input  wire [       W*JF_KEY_W-1:0] ff_slot_key;
  input  wire [         JF_KEY_W-1:0] ff_push_key;
  input  wire [         JF_KEY_W-1:0] ff_refill_key;
  output reg  [        LEVELS*EW-1:0] refill;
  output reg  [         LEVELS*W-1:0] refill_lt;
  output reg  [           LEVELS-1:0] entry_lt_refill;
  output reg  [               EW-1:0] first_head;
  output reg  [                W-1:0] first_lt;
  output reg                          ff_push_lt_first;
  output reg                          ff_push_same_first;
  output reg                          ff_refill_lt_first;
  output reg                          ff_refill_same_first;
  // verilog_format: on

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // Every head a level can take this cycle is one of four values at its own
  // level or below: entry 0, entry 1, the op's entry, or the head read from
  // the array.
  wire [CANDIDATES*EW-1:0] candidate;

  genvar l;
  genvar c;
  genvar s;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_cand
      assign candidate[(4*l+HEAD)*EW+:EW]  = node_entry[(l*W+0)*EW+:EW];
      assign candidate[(4*l+NEXT)*EW+:EW]  = node_entry[(l*W+1)*EW+:EW];
      assign candidate[(4*l+ENTRY)*EW+:EW] = entry[l*EW+:EW];
      assign candidate[(4*l+ROW)*EW+:EW]   = row_head[l*EW+:EW];

      // Slots past entry 1 take part in compares only
      for (s = 2; s < W; s = s + 1) begin : g_key_only
        wire [KEY_LSB-1:0] slot_unused = node_entry[(l*W+s)*EW+:KEY_LSB];
      end
    end
  endgenerate

  // ==========================================================================
  // Policy copies
  // ==========================================================================

  // One register per level drives the compares of that level's entries and
  // candidates, kept through synthesis
  wire [LEVELS-1:0] level_sp_mode;

  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_mode
      jf_tree_mode_copy u_mode (
          .clk      (clk),
          .rst_n    (rst_n),
          .sp_mode  (sp_mode),
          .sp_mode_q(level_sp_mode[l])
      );
    end
  endgenerate

  // ==========================================================================
  // Compares
  // ==========================================================================

  // Each level compares every candidate it may be refilled from against its
  // own entries and op entry, so the refill choice only selects results.
  wire [LEVELS*CANDIDATES*W-1:0] candidate_lt_slot;
  wire [  LEVELS*CANDIDATES-1:0] entry_lt_candidate;
  wire [             LEVELS-1:0] entry_lt_head;
  wire [             LEVELS-1:0] entry_lt_next;
  wire [       CANDIDATES*W-1:0] candidate_lt_ff;
  wire [         CANDIDATES-1:0] ff_push_lt_candidate;
  wire [         CANDIDATES-1:0] ff_refill_lt_candidate;
  wire [         CANDIDATES-1:0] ff_push_same_candidate;
  wire [         CANDIDATES-1:0] ff_refill_same_candidate;

  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_cmp
      jf_tree_cmp u_entry_head (
          .sp_mode(level_sp_mode[l]),
          .a_key  (entry[l*EW+KEY_LSB+:JF_KEY_W]),
          .a_clamp(clamp[l*JF_CLAMP_W+:JF_CLAMP_W]),
          .b_key  (candidate[(4*l+HEAD)*EW+KEY_LSB+:JF_KEY_W]),
          .a_lt_b (entry_lt_head[l])
      );

      jf_tree_cmp u_entry_next (
          .sp_mode(level_sp_mode[l]),
          .a_key  (entry[l*EW+KEY_LSB+:JF_KEY_W]),
          .a_clamp(clamp[l*JF_CLAMP_W+:JF_CLAMP_W]),
          .b_key  (candidate[(4*l+NEXT)*EW+KEY_LSB+:JF_KEY_W]),
          .a_lt_b (entry_lt_next[l])
      );

      for (c = 0; c < CANDIDATES; c = c + 1) begin : g_deeper
        if ((c == 4 * l + ROW) || (c >= 4 * (l + 1))) begin : g_pair
          jf_tree_cmp u_entry_candidate (
              .sp_mode(level_sp_mode[l]),
              .a_key  (entry[l*EW+KEY_LSB+:JF_KEY_W]),
              .a_clamp(clamp[l*JF_CLAMP_W+:JF_CLAMP_W]),
              .b_key  (candidate[c*EW+KEY_LSB+:JF_KEY_W]),
              .a_lt_b (entry_lt_candidate[l*CANDIDATES+c])
          );

          // Slot 0 is the one being refilled and needs no order
          assign candidate_lt_slot[(l*CANDIDATES+c)*W] = 1'b0;
          for (s = 1; s < W; s = s + 1) begin : g_slot
            jf_tree_cmp u_candidate_slot (
                .sp_mode(level_sp_mode[l]),
                .a_key  (candidate[c*EW+KEY_LSB+:JF_KEY_W]),
                .a_clamp(JF_CLAMP_NONE),
                .b_key  (node_entry[(l*W+s)*EW+KEY_LSB+:JF_KEY_W]),
                .a_lt_b (candidate_lt_slot[(l*CANDIDATES+c)*W+s])
            );
          end
        end else begin : g_none
          assign candidate_lt_slot[(l*CANDIDATES+c)*W+:W] = {W{1'b0}};
          assign entry_lt_candidate[l*CANDIDATES+c]       = 1'b0;
        end
      end
    end

    // The last flip-flop level takes the first RAM level's new head. Both
    // keys the operation may insert are compared unclamped, and the tree
    // applies the clamp outcome after the select, because the outcome of a
    // refill key is known late.
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_ff_cmp
      wire [JF_CLASS_W-1:0] candidate_class = candidate[c*EW+KEY_LSB+JF_SPKEY_CLASS_LSB+:JF_CLASS_W];

      assign ff_push_same_candidate[c] = !level_sp_mode[c/4] ||
          (ff_push_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W] == candidate_class);
      assign ff_refill_same_candidate[c] = !level_sp_mode[c/4] ||
          (ff_refill_key[JF_SPKEY_CLASS_LSB+:JF_CLASS_W] == candidate_class);

      jf_tree_cmp u_ff_push_candidate (
          .sp_mode(level_sp_mode[c/4]),
          .a_key  (ff_push_key),
          .a_clamp(JF_CLAMP_NONE),
          .b_key  (candidate[c*EW+KEY_LSB+:JF_KEY_W]),
          .a_lt_b (ff_push_lt_candidate[c])
      );

      jf_tree_cmp u_ff_refill_candidate (
          .sp_mode(level_sp_mode[c/4]),
          .a_key  (ff_refill_key),
          .a_clamp(JF_CLAMP_NONE),
          .b_key  (candidate[c*EW+KEY_LSB+:JF_KEY_W]),
          .a_lt_b (ff_refill_lt_candidate[c])
      );

      for (s = 0; s < W; s = s + 1) begin : g_slot
        jf_tree_cmp u_candidate_ff (
            .sp_mode(level_sp_mode[c/4]),
            .a_key  (candidate[c*EW+KEY_LSB+:JF_KEY_W]),
            .a_clamp(JF_CLAMP_NONE),
            .b_key  (ff_slot_key[s*JF_KEY_W+:JF_KEY_W]),
            .a_lt_b (candidate_lt_ff[c*W+s])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // Selection, deepest level first
  // ==========================================================================

  reg     [LEVELS*CANDIDATES-1:0] refill_select;
  reg     [       CANDIDATES-1:0] head_select;
  reg     [       CANDIDATES-1:0] insert_select;
  reg                             refill_lt_next;
  reg                             insert_lt_next;
  reg                             down;

  integer                         lv;
  integer                         cd;

  always @* begin
    head_select     = {CANDIDATES{1'b0}};
    refill_select   = {(LEVELS * CANDIDATES) {1'b0}};
    refill_lt       = {(LEVELS * W) {1'b0}};
    entry_lt_refill = {LEVELS{1'b0}};

    for (lv = LEVELS - 1; lv >= 0; lv = lv - 1) begin
      down           = 1'b0;
      insert_select  = {CANDIDATES{1'b0}};
      insert_lt_next = 1'b0;

      // Refill: the head the level below computes now, or the array's copy
      if (link[lv]) begin
        refill_select[lv*CANDIDATES+:CANDIDATES] = head_select;
      end else begin
        refill_select[lv*CANDIDATES+:CANDIDATES] = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + ROW);
      end

      for (cd = 0; cd < CANDIDATES; cd = cd + 1) begin
        if (refill_select[lv*CANDIDATES+cd]) begin
          refill_lt[lv*W+:W]  = refill_lt[lv*W+:W] | candidate_lt_slot[(lv*CANDIDATES+cd)*W+:W];
          entry_lt_refill[lv] = entry_lt_refill[lv] | entry_lt_candidate[lv*CANDIDATES+cd];
        end
      end
      refill_lt_next = refill_lt[lv*W+1];

      // New head of this level's node, as its own update will find it
      case (kind[lv*JF_OP_W+:JF_OP_W])
        JF_OP_PUSH: begin
          if (par[lv] || !node_valid[lv*W] || entry_lt_head[lv]) begin
            head_select = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + ENTRY);
          end else begin
            head_select = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + HEAD);
          end
        end
        JF_OP_POP: begin
          if (refill_valid[lv] && (refill_lt_next || !node_valid[lv*W+1])) begin
            head_select = refill_select[lv*CANDIDATES+:CANDIDATES];
          end else begin
            head_select = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + NEXT);
          end
        end
        JF_OP_REPLACE: begin
          down = refill_valid[lv] && !entry_lt_refill[lv];
          if (down) begin
            insert_select  = refill_select[lv*CANDIDATES+:CANDIDATES];
            insert_lt_next = refill_lt_next;
          end else begin
            insert_select  = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + ENTRY);
            insert_lt_next = entry_lt_next[lv];
          end
          if (insert_lt_next || !node_valid[lv*W+1]) begin
            head_select = insert_select;
          end else begin
            head_select = {{(CANDIDATES - 1) {1'b0}}, 1'b1} << (4 * lv + NEXT);
          end
        end
        default: begin
          head_select = {CANDIDATES{1'b0}};
        end
      endcase
    end

    // One-hot selects into values and compare results
    refill               = {(LEVELS * EW) {1'b0}};
    first_head           = {EW{1'b0}};
    first_lt             = {W{1'b0}};
    ff_push_lt_first     = 1'b0;
    ff_push_same_first   = 1'b0;
    ff_refill_lt_first   = 1'b0;
    ff_refill_same_first = 1'b0;
    for (cd = 0; cd < CANDIDATES; cd = cd + 1) begin
      for (lv = 0; lv < LEVELS; lv = lv + 1) begin
        if (refill_select[lv*CANDIDATES+cd]) begin
          refill[lv*EW+:EW] = refill[lv*EW+:EW] | candidate[cd*EW+:EW];
        end
      end
      if (head_select[cd]) begin
        first_head           = first_head | candidate[cd*EW+:EW];
        first_lt             = first_lt | candidate_lt_ff[cd*W+:W];
        ff_push_lt_first     = ff_push_lt_first | ff_push_lt_candidate[cd];
        ff_push_same_first   = ff_push_same_first | ff_push_same_candidate[cd];
        ff_refill_lt_first   = ff_refill_lt_first | ff_refill_lt_candidate[cd];
        ff_refill_same_first = ff_refill_same_first | ff_refill_same_candidate[cd];
      end
    end
  end

endmodule
