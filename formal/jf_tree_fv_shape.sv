// ============================================================================
// jf_tree_fv_shape.sv : PIFO tree structure checks, small build
// ============================================================================

module jf_tree_fv_shape #(
    parameter bit SP_MODE = 1'b0
) (
    root,
    mid0,
    mid1,
    wr_valid,
    wr_node,
    wr_data,
    ram0,
    ram1,
    ram2,
    ram3,
    mirror0,
    mirror1,
    mirror2,
    mirror3,
    ff_sorted,
    ff_tags,
    ff_counts,
    ff_heap,
    ram_sorted,
    ram_counts,
    ram_heap,
    ram_mirror,
    root_total,
    held_valid,
    held_entry
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam int EW       = JF_ENTRY_W;
  localparam int KEY_LSB  = JF_ENTRY_KEY_LSB;
  localparam int VLD_OFF  = 2 * EW;
  localparam int TAG_OFF  = VLD_OFF + 2;
  localparam int CNT_OFF  = TAG_OFF + 2;
  localparam int ROOT_CW  = 3;
  localparam int MID_CW   = 2;
  localparam int LEAF_W   = VLD_OFF + 2;
  localparam int LEAVES   = 4;
  localparam int HELD     = 14;
  // verilog_format: on

  input logic [CNT_OFF+2*ROOT_CW-1:0] root;
  input logic [CNT_OFF+2*MID_CW-1:0] mid0;
  input logic [CNT_OFF+2*MID_CW-1:0] mid1;
  input logic wr_valid;
  input logic [1:0] wr_node;
  input logic [LEAF_W-1:0] wr_data;
  input logic [LEAF_W-1:0] ram0;
  input logic [LEAF_W-1:0] ram1;
  input logic [LEAF_W-1:0] ram2;
  input logic [LEAF_W-1:0] ram3;
  input logic [EW-1:0] mirror0;
  input logic [EW-1:0] mirror1;
  input logic [EW-1:0] mirror2;
  input logic [EW-1:0] mirror3;
  output logic ff_sorted;
  output logic ff_tags;
  output logic ff_counts;
  output logic ff_heap;
  output logic ram_sorted;
  output logic ram_counts;
  output logic ram_heap;
  output logic ram_mirror;
  output logic [4:0] root_total;
  output logic [HELD-1:0] held_valid;
  output logic [EW-1:0] held_entry[HELD];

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

  wire [CNT_OFF+2*MID_CW-1:0] mid[2];
  assign mid[0] = mid0;
  assign mid[1] = mid1;

  // A write still in flight is taken over the array contents
  wire [LEAF_W-1:0] ram[LEAVES];
  wire [EW-1:0] mirror[LEAVES];
  assign ram[0]    = (wr_valid && wr_node == 2'd0) ? wr_data : ram0;
  assign ram[1]    = (wr_valid && wr_node == 2'd1) ? wr_data : ram1;
  assign ram[2]    = (wr_valid && wr_node == 2'd2) ? wr_data : ram2;
  assign ram[3]    = (wr_valid && wr_node == 2'd3) ? wr_data : ram3;
  assign mirror[0] = mirror0;
  assign mirror[1] = mirror1;
  assign mirror[2] = mirror2;
  assign mirror[3] = mirror3;

  // Entries, valid bits, tags and counters of all seven nodes. Counters are
  // indexed by child node, not by slot.
  logic [EW-1:0] node_entry [7][2];
  logic [   1:0] node_valid [7];
  logic [   1:0] node_tag   [3];
  logic [   2:0] node_count [3][2];

  always_comb begin
    node_entry[0][0] = root[0+:EW];
    node_entry[0][1] = root[EW+:EW];
    node_valid[0]    = root[VLD_OFF+:2];
    node_tag[0]      = root[TAG_OFF+:2];
    node_count[0][0] = root[CNT_OFF+:ROOT_CW];
    node_count[0][1] = root[CNT_OFF+ROOT_CW+:ROOT_CW];
    for (int m = 0; m < 2; m++) begin
      node_entry[1+m][0] = mid[m][0+:EW];
      node_entry[1+m][1] = mid[m][EW+:EW];
      node_valid[1+m]    = mid[m][VLD_OFF+:2];
      node_tag[1+m]      = mid[m][TAG_OFF+:2];
      node_count[1+m][0] = 3'(mid[m][CNT_OFF+:MID_CW]);
      node_count[1+m][1] = 3'(mid[m][CNT_OFF+MID_CW+:MID_CW]);
    end

    // A leaf is empty when its parent counter is zero, whatever it holds
    for (int n = 0; n < LEAVES; n++) begin
      node_entry[3+n][0] = ram[n][0+:EW];
      node_entry[3+n][1] = ram[n][EW+:EW];
      node_valid[3+n]    = ram[n][VLD_OFF+:2];
      if (node_count[1+n/2][n%2] == 0) node_valid[3+n] = 2'b00;
    end
  end

  function automatic logic [2:0] ones(input logic [1:0] bits);
    return 3'(bits[0]) + 3'(bits[1]);
  endfunction

  // Sorted nodes, distinct tags and empty slots heading empty subtrees

  always_comb begin
    ff_sorted = 1'b1;
    ff_tags   = 1'b1;
    ff_counts = 1'b1;
    ff_heap   = 1'b1;
    for (int n = 0; n < 3; n++) begin
      if (node_valid[n][1] && !node_valid[n][0]) ff_sorted = 1'b0;
      if (&node_valid[n] && key_lt(key_of(node_entry[n][1]), key_of(node_entry[n][0])))
        ff_sorted = 1'b0;
      if (node_tag[n][0] == node_tag[n][1]) ff_tags = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (!node_valid[n][s] && node_count[n][node_tag[n][s]] != 0) ff_counts = 1'b0;
      end
    end

    // Counters are kept per child node. Root counters are checked against
    // the middle nodes, which are flip-flops too.
    for (int c = 0; c < 2; c++) begin
      if (node_count[0][c] != ones(node_valid[1+c]) + node_count[1+c][0] + node_count[1+c][1])
        ff_counts = 1'b0;
    end
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        if (node_valid[0][s] && node_valid[1+node_tag[0][s]][c] && key_lt(
                key_of(node_entry[1+node_tag[0][s]][c]), key_of(node_entry[0][s])
            ))
          ff_heap = 1'b0;
      end
    end

    ram_sorted = 1'b1;
    ram_counts = 1'b1;
    ram_heap   = 1'b1;
    ram_mirror = 1'b1;
    for (int n = 0; n < LEAVES; n++) begin
      if (node_valid[3+n][1] && !node_valid[3+n][0]) ram_sorted = 1'b0;
      if (&node_valid[3+n] && key_lt(key_of(node_entry[3+n][1]), key_of(node_entry[3+n][0])))
        ram_sorted = 1'b0;
      if (node_valid[3+n][0] && mirror[n] != node_entry[3+n][0]) ram_mirror = 1'b0;
    end
    for (int m = 0; m < 2; m++) begin
      for (int s = 0; s < 2; s++) begin
        if (node_count[1+m][s] != ones(node_valid[3+2*m+s])) ram_counts = 1'b0;
        for (int c = 0; c < 2; c++) begin
          if (node_valid[1+m][s] && node_valid[3+2*m+node_tag[1+m][s]][c] && key_lt(
                  key_of(node_entry[3+2*m+node_tag[1+m][s]][c]), key_of(node_entry[1+m][s])
              ))
            ram_heap = 1'b0;
        end
      end
    end

    root_total = 5'(ones(node_valid[0])) + 5'(node_count[0][0]) + 5'(node_count[0][1]);

    // Held entries in one list
    for (int n = 0; n < 7; n++) begin
      for (int s = 0; s < 2; s++) begin
        held_valid[2*n+s] = node_valid[n][s];
        held_entry[2*n+s] = node_entry[n][s];
      end
    end
  end

endmodule
