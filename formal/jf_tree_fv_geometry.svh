// ============================================================================
// jf_tree_fv_geometry.svh : tree node layout for the formal harnesses
// ============================================================================

// Included after jf_params.vh and jf_defs.vh inside a module body. Nodes are
// numbered in heap order, level by level, and the buses that carry them hold
// the levels in the same order.

// verilog_format: off
localparam int FV_W          = JF_TREE_WAYS;
localparam int FV_TW         = JF_TREE_TAG_W;
localparam int FV_EW         = JF_ENTRY_W;
localparam int FV_LEVELS     = JF_TREE_LEVELS;
localparam int FV_FF         = JF_TREE_FF_LEVELS;
localparam int FV_RAM_LEVELS = JF_TREE_LEVELS - JF_TREE_FF_LEVELS;
// verilog_format: on

function automatic int fv_nodes_at(int lvl);
  return 1 << (lvl * FV_TW);
endfunction

function automatic int fv_first_node(int lvl);
  int first = 0;
  for (int l = 0; l < lvl; l++) first += fv_nodes_at(l);
  return first;
endfunction

function automatic int fv_count_width(int lvl);
  int span = 1;
  int total = 0;
  int width;
  for (int l = lvl + 1; l < FV_LEVELS; l++) begin
    span  = span * FV_W;
    total = total + span;
  end
  width = $clog2(total + 1);
  return (width < 1) ? 1 : width;
endfunction

// Node word: entries, valid bits, then tags and counters above the leaves
function automatic int fv_node_width(int lvl);
  if (lvl == FV_LEVELS - 1) return FV_W * FV_EW + FV_W;
  return FV_W * FV_EW + FV_W + FV_W * FV_TW + FV_W * fv_count_width(lvl);
endfunction

// Offsets of a level in the flip-flop bus, the RAM node bus, the write-data
// bus, the write-address bus and the head-copy bus
function automatic int fv_ff_offset(int lvl);
  int offset = 0;
  for (int l = 0; l < lvl; l++) offset += fv_nodes_at(l) * fv_node_width(l);
  return offset;
endfunction

function automatic int fv_ram_offset(int lvl);
  int offset = 0;
  for (int l = FV_FF; l < lvl; l++) offset += fv_nodes_at(l) * fv_node_width(l);
  return offset;
endfunction

function automatic int fv_word_offset(int lvl);
  int offset = 0;
  for (int l = FV_FF; l < lvl; l++) offset += fv_node_width(l);
  return offset;
endfunction

function automatic int fv_addr_offset(int lvl);
  int offset = 0;
  for (int l = FV_FF; l < lvl; l++) offset += l * FV_TW;
  return offset;
endfunction

function automatic int fv_head_offset(int lvl);
  int offset = 0;
  for (int l = FV_FF + 1; l < lvl; l++) offset += fv_nodes_at(l) * FV_EW;
  return offset;
endfunction

// The root total is kept wider than any counter sum, so that a wrong
// counter cannot wrap into agreement. A tree with a single RAM level has no
// head arrays and gets a one-bit dummy head bus.
// verilog_format: off
localparam int FV_NODES       = fv_first_node(FV_LEVELS);
localparam int FV_FF_NODES    = fv_first_node(FV_FF);
localparam int FV_HELD        = FV_NODES * FV_W;
localparam int FV_TOTAL_W     = 8;
localparam int FV_FF_BITS     = fv_ff_offset(FV_FF);
localparam int FV_RAM_BITS    = fv_ram_offset(FV_LEVELS);
localparam int FV_WORD_BITS   = fv_word_offset(FV_LEVELS);
localparam int FV_ADDR_BITS   = fv_addr_offset(FV_LEVELS);
localparam int FV_HEAD_BITS   = (fv_head_offset(FV_LEVELS) == 0) ? 1 : fv_head_offset(FV_LEVELS);
localparam int FV_MIRROR_BITS = fv_nodes_at(FV_FF) * FV_EW;
// verilog_format: on
