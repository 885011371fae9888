// ============================================================================
// jf_tree_fv_taps.svh : tree state buses for the shape checks
// ============================================================================

// Included in a harness body after jf_tree_fv_geometry.svh, with JF_FV_TREE
// naming the tree instance.

wire [    FV_FF_BITS-1:0] tree_ff_bus;
wire [   FV_RAM_BITS-1:0] tree_ram_bus;
wire [  FV_HEAD_BITS-1:0] tree_head_bus;
wire [ FV_RAM_LEVELS-1:0] tree_wr_valid;
wire [  FV_ADDR_BITS-1:0] tree_wr_node;
wire [  FV_WORD_BITS-1:0] tree_wr_data;
wire [ FV_RAM_LEVELS-1:0] tree_level_idle;
wire [FV_MIRROR_BITS-1:0] tree_mirror = `JF_FV_TREE.mirror;

for (genvar k = 0; k < FV_FF; k++) begin : g_ff_tap
  assign tree_ff_bus[fv_ff_offset(k)+:fv_nodes_at(k)*fv_node_width(k)] = `JF_FV_TREE.u_ff.g_ff[k].nodes;
end

for (genvar r = 0; r < FV_RAM_LEVELS; r++) begin : g_ram_tap
  localparam int L = FV_FF + r;
  localparam int NW = fv_node_width(L);

  assign tree_wr_valid[r] = `JF_FV_TREE.g_ram[r].u_level.wr_valid;
  assign tree_level_idle[r] = `JF_FV_TREE.g_ram[r].u_level.stage_kind == JF_OP_NONE;
  assign tree_wr_node[fv_addr_offset(L)+:L*FV_TW] = `JF_FV_TREE.g_ram[r].u_level.wr_node;
  assign tree_wr_data[fv_word_offset(L)+:NW] = `JF_FV_TREE.g_ram[r].u_level.wr_data;

  for (genvar n = 0; n < fv_nodes_at(L); n++) begin : g_node
    assign tree_ram_bus[fv_ram_offset(L)+n*NW+:NW] =
        `JF_FV_TREE.g_ram[r].u_level.u_nodes.g_array.mem[n];
    if (r > 0) begin : g_head
      assign tree_head_bus[fv_head_offset(L)+n*FV_EW+:FV_EW] =
          `JF_FV_TREE.g_ram[r].u_level.g_heads.g_col[n%FV_W].u_heads.g_array.mem[n/FV_W];
    end
  end
end

if (fv_head_offset(FV_LEVELS) == 0) begin : g_no_heads
  assign tree_head_bus = '0;
end
