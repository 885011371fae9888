// ============================================================================
// jf_shp_pieo_emin.v : smallest eligibility time of a written row
// ============================================================================

module jf_shp_pieo_emin (
    clk,
    leaf_time,
    leaf_valid,
    min_time
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer E     = JF_SHP_ROW_ENTRIES;
  localparam integer TW    = JF_SHP_ETIME_W;
  localparam integer WAYS  = 4;
  localparam integer PAD   = WAYS * WAYS * WAYS;  // leaves of three levels
  localparam integer MID   = WAYS * WAYS;

  input  wire          clk;
  input  wire [E*TW-1:0] leaf_time;
  input  wire [E-1:0]  leaf_valid;
  output wire [TW-1:0] min_time;
  // verilog_format: on

  // ==========================================================================
  // Four-way pick
  // ==========================================================================

  // All six pairs are compared side by side, so each level costs one
  // modular compare and a one-hot select. Ties go to the lower way.
  function [TW:0] pick;
    input [WAYS*TW-1:0] times;
    input [WAYS-1:0] valids;
    reg [TW-1:0] diff;
    reg [WAYS*WAYS-1:0] first;  // first[a*WAYS+b]: way a not after way b
    reg [WAYS-1:0] win;
    integer a;
    integer b;
    begin
      first = {(WAYS * WAYS) {1'b0}};
      for (a = 0; a < WAYS; a = a + 1) begin
        for (b = a + 1; b < WAYS; b = b + 1) begin
          diff = times[b*TW+:TW] - times[a*TW+:TW];
          first[a*WAYS+b] = !diff[TW-1];
          first[b*WAYS+a] = diff[TW-1];
        end
      end
      win = valids;
      for (a = 0; a < WAYS; a = a + 1) begin
        for (b = 0; b < WAYS; b = b + 1) begin
          if (a != b && valids[b] && !first[a*WAYS+b]) begin
            win[a] = 1'b0;
          end
        end
      end
      pick = {|valids, {TW{1'b0}}};
      for (a = 0; a < WAYS; a = a + 1) begin
        pick[TW-1:0] = pick[TW-1:0] | ({TW{win[a]}} & times[a*TW+:TW]);
      end
    end
  endfunction

  // ==========================================================================
  // Leaves
  // ==========================================================================

  wire [PAD*TW-1:0] pad_time;
  wire [   PAD-1:0] pad_valid;

  generate
    if (E < PAD) begin : g_pad
      assign pad_time  = {{((PAD - E) * TW) {1'b0}}, leaf_time};
      assign pad_valid = {{(PAD - E) {1'b0}}, leaf_valid};
    end else begin : g_full
      assign pad_time  = leaf_time;
      assign pad_valid = leaf_valid;
    end
  endgenerate

  // ==========================================================================
  // Levels in S4, S5 and S6
  // ==========================================================================

  reg [MID*TW-1:0] mid_time_s5;
  reg [   MID-1:0] mid_valid_s5;
  reg [WAYS*TW-1:0] top_time_s6;
  reg [  WAYS-1:0] top_valid_s6;

  wire [MID*(TW+1)-1:0] mid_pick;
  wire [WAYS*(TW+1)-1:0] top_pick;

  genvar n;
  generate
    for (n = 0; n < MID; n = n + 1) begin : g_mid
      assign mid_pick[n*(TW+1)+:TW+1] = pick(pad_time[n*WAYS*TW+:WAYS*TW], pad_valid[n*WAYS+:WAYS]);
    end
    for (n = 0; n < WAYS; n = n + 1) begin : g_top
      assign top_pick[n*(TW+1)+:TW+1] = pick(
          mid_time_s5[n*WAYS*TW+:WAYS*TW], mid_valid_s5[n*WAYS+:WAYS]
      );
    end
  endgenerate

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < MID; k = k + 1) begin
      mid_time_s5[k*TW+:TW] <= mid_pick[k*(TW+1)+:TW];
      mid_valid_s5[k]       <= mid_pick[k*(TW+1)+TW];
    end
    for (k = 0; k < WAYS; k = k + 1) begin
      top_time_s6[k*TW+:TW] <= top_pick[k*(TW+1)+:TW];
      top_valid_s6[k]       <= top_pick[k*(TW+1)+TW];
    end
  end

  wire [TW:0] root_pick = pick(top_time_s6, top_valid_s6);
  wire        root_valid_unused = root_pick[TW];

  assign min_time = root_pick[TW-1:0];

endmodule
