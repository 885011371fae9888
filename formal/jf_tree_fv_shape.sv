// ============================================================================
// jf_tree_fv_shape.sv : PIFO tree structure checks, small builds
// ============================================================================

module jf_tree_fv_shape #(
    parameter bit SP_MODE = 1'b0
) (
    ff_nodes,
    ram_nodes,
    ram_heads,
    wr_valid,
    wr_node,
    wr_data,
    level_idle,
    mirror,
    ff_sorted,
    ff_tags,
    ff_counts,
    ff_heap,
    ram_sorted,
    ram_tags,
    ram_counts,
    ram_heap,
    ram_mirror,
    ram_head_copy,
    root_total,
    held_valid,
    held_entry
);

  `include "jf_params.vh"
  `include "jf_defs.vh"
  `include "jf_tree_fv_geometry.svh"

  // verilog_format: off
  localparam int W       = FV_W;
  localparam int TW      = FV_TW;
  localparam int EW      = FV_EW;
  localparam int KEY_LSB = JF_ENTRY_KEY_LSB;
  localparam int CW      = fv_count_width(0);
  localparam int N       = FV_NODES;
  // verilog_format: on

  input logic [FV_FF_BITS-1:0] ff_nodes;
  input logic [FV_RAM_BITS-1:0] ram_nodes;
  input logic [FV_HEAD_BITS-1:0] ram_heads;
  input logic [FV_RAM_LEVELS-1:0] wr_valid;
  input logic [FV_ADDR_BITS-1:0] wr_node;
  input logic [FV_WORD_BITS-1:0] wr_data;
  input logic [FV_RAM_LEVELS-1:0] level_idle;
  input logic [FV_MIRROR_BITS-1:0] mirror;
  output logic ff_sorted;
  output logic ff_tags;
  output logic ff_counts;
  output logic ff_heap;
  output logic ram_sorted;
  output logic ram_tags;
  output logic ram_counts;
  output logic ram_heap;
  output logic ram_mirror;
  output logic ram_head_copy;
  output logic [FV_TOTAL_W-1:0] root_total;
  output logic [FV_HELD-1:0] held_valid;
  output logic [EW-1:0] held_entry[FV_HELD];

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

  // ==========================================================================
  // Node fields
  // ==========================================================================

  // Entries, valid bits, tags and counters of every node in heap order.
  // Counters are indexed by child node, not by slot. A write still in flight
  // is taken over the array contents, and a RAM node under a zero parent
  // counter reads as empty, with identity tags and zero counters.
  wire [N*W*EW-1:0] node_entry;
  wire [   N*W-1:0] node_valid;
  wire [N*W*TW-1:0] node_tag;
  wire [N*W*CW-1:0] node_count;
  wire [     N-1:0] node_checked;
  wire [  N*EW-1:0] node_copy;

  for (genvar l = 0; l < FV_LEVELS; l++) begin : g_level
    localparam int NW = fv_node_width(l);
    localparam int LCW = fv_count_width(l);
    localparam int LEAF = (l == FV_LEVELS - 1);

    for (genvar i = 0; i < fv_nodes_at(l); i++) begin : g_node
      localparam int G = fv_first_node(l) + i;
      localparam int P = (l == 0) ? 0 : fv_first_node(l - 1) + i / W;
      localparam int C = i % W;

      wire [NW-1:0] word;
      wire          empty;

      if (l < FV_FF) begin : g_ff
        assign word  = ff_nodes[fv_ff_offset(l)+i*NW+:NW];
        assign empty = 1'b0;
        assign node_checked[G] = 1'b1;
      end else begin : g_ram
        wire pending = wr_valid[l-FV_FF] && (wr_node[fv_addr_offset(l)+:l*TW] == (l * TW)'(i));
        assign word = pending ? wr_data[fv_word_offset(l)+:NW] : ram_nodes[fv_ram_offset(l)+i*NW+:NW];
        assign empty = node_count[(P*W+C)*CW+:CW] == '0;
        assign node_checked[G] = &level_idle[l-FV_FF:0];
      end

      for (genvar s = 0; s < W; s++) begin : g_slot
        assign node_entry[(G*W+s)*EW+:EW] = word[s*EW+:EW];
        assign node_valid[G*W+s] = word[W*EW+s] && !empty;
        if (LEAF) begin : g_leaf
          assign node_tag[(G*W+s)*TW+:TW] = TW'(s);
          assign node_count[(G*W+s)*CW+:CW] = '0;
        end else begin : g_inner
          assign node_tag[(G*W+s)*TW+:TW] = empty ? TW'(s) : word[W*EW+W+s*TW+:TW];
          assign node_count[(G*W+s)*CW+:CW] = empty ? '0 : CW'(word[W*EW+W+W*TW+s*LCW+:LCW]);
        end
      end

      // Head copy kept for the level above: the mirror of the first RAM
      // level, the head arrays below it
      if (l == FV_FF) begin : g_mirror
        assign node_copy[G*EW+:EW] = mirror[i*EW+:EW];
      end else if (l > FV_FF) begin : g_heads
        wire pending = wr_valid[l-FV_FF] && (wr_node[fv_addr_offset(l)+:l*TW] == (l * TW)'(i));
        assign node_copy[G*EW+:EW] = pending ? wr_data[fv_word_offset(l)+:EW] :
            ram_heads[fv_head_offset(l)+i*EW+:EW];
      end else begin : g_no_copy
        assign node_copy[G*EW+:EW] = '0;
      end
    end
  end

  function automatic logic [EW-1:0] entry_of(input int node, input int slot);
    return node_entry[(node*W+slot)*EW+:EW];
  endfunction

  function automatic logic [CW-1:0] count_of(input int node, input int child);
    return node_count[(node*W+child)*CW+:CW];
  endfunction

  function automatic logic [TW-1:0] tag_of(input int node, input int slot);
    return node_tag[(node*W+slot)*TW+:TW];
  endfunction

  // ==========================================================================
  // Checks per node
  // ==========================================================================

  // Sorted slots with a valid prefix, distinct tags, free slots heading
  // empty subtrees, counters equal to the occupancy of the child node and
  // below, heap order against the parent slot and the head copy. A RAM node
  // is checked while no wave is computed at its level or at a RAM level
  // above it, because until the level above has written a node, the node
  // may still hold what the array held before it was used.
  logic [N-1:0] sorted_ok;
  logic [N-1:0] tags_ok;
  logic [N-1:0] counts_ok;
  logic [N-1:0] heap_ok;
  logic [N-1:0] copy_ok;
  logic [CW+1:0] below;

  always_comb begin
    for (int l = 0; l < FV_LEVELS; l++) begin
      for (int i = 0; i < fv_nodes_at(l); i++) begin
        int g;
        int p;
        int c;
        g            = fv_first_node(l) + i;
        p            = (l == 0) ? 0 : fv_first_node(l - 1) + i / W;
        c            = i % W;
        sorted_ok[g] = 1'b1;
        tags_ok[g]   = 1'b1;
        counts_ok[g] = 1'b1;
        heap_ok[g]   = 1'b1;
        copy_ok[g]   = 1'b1;

        for (int s = 1; s < W; s++) begin
          if (node_valid[g*W+s] && !node_valid[g*W+s-1]) sorted_ok[g] = 1'b0;
          if (node_valid[g*W+s] && node_valid[g*W+s-1] &&
              key_lt(key_of(entry_of(g, s)), key_of(entry_of(g, s - 1))))
            sorted_ok[g] = 1'b0;
        end

        for (int s = 0; s < W; s++) begin
          for (int t = s + 1; t < W; t++) if (tag_of(g, s) == tag_of(g, t)) tags_ok[g] = 1'b0;
          if (!node_valid[g*W+s] && count_of(g, tag_of(g, s)) != '0) counts_ok[g] = 1'b0;
        end

        if (l > 0) begin
          below = '0;
          for (int s = 0; s < W; s++) below += (CW + 2)'(node_valid[g*W+s]) + (CW + 2)'(count_of(g, s));
          if (below != (CW + 2)'(count_of(p, c))) counts_ok[g] = 1'b0;
          for (int s = 0; s < W; s++) begin
            if (node_valid[p*W+s] && tag_of(p, s) == TW'(c)) begin
              for (int t = 0; t < W; t++) begin
                if (node_valid[g*W+t] && key_lt(key_of(entry_of(g, t)), key_of(entry_of(p, s))))
                  heap_ok[g] = 1'b0;
              end
            end
          end
        end

        if (l >= FV_FF && node_valid[g*W] && node_copy[g*EW+:EW] != entry_of(g, 0)) copy_ok[g] = 1'b0;

        if (!node_checked[g]) begin
          sorted_ok[g] = 1'b1;
          tags_ok[g]   = 1'b1;
          counts_ok[g] = 1'b1;
          heap_ok[g]   = 1'b1;
          copy_ok[g]   = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  always_comb begin
    ff_sorted     = &sorted_ok[FV_FF_NODES-1:0];
    ff_tags       = &tags_ok[FV_FF_NODES-1:0];
    ff_counts     = &counts_ok[FV_FF_NODES-1:0];
    ff_heap       = &heap_ok[FV_FF_NODES-1:0];
    ram_sorted    = &sorted_ok[N-1:FV_FF_NODES];
    ram_tags      = &tags_ok[N-1:FV_FF_NODES];
    ram_counts    = &counts_ok[N-1:FV_FF_NODES];
    ram_heap      = &heap_ok[N-1:FV_FF_NODES];
    ram_mirror    = &copy_ok[fv_first_node(FV_FF+1)-1:FV_FF_NODES];
    ram_head_copy = 1'b1;
    for (int g = fv_first_node(FV_FF + 1); g < N; g++) ram_head_copy &= copy_ok[g];

    root_total    = '0;
    for (int s = 0; s < W; s++)
      root_total += FV_TOTAL_W'(node_valid[s]) + FV_TOTAL_W'(count_of(0, s));

    for (int n = 0; n < FV_HELD; n++) begin
      held_valid[n] = node_valid[n];
      held_entry[n] = node_entry[n*EW+:EW];
    end
  end

endmodule
