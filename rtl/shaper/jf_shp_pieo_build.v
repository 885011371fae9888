// ============================================================================
// jf_shp_pieo_build.v : write data of the rows an op changes
// ============================================================================

module jf_shp_pieo_build (
    row_a,
    entry_x,
    row_b,
    lag_b,
    clamp_time,
    a_keep,
    a_up,
    a_down,
    a_new,
    b_first,
    first_part,
    shift,
    row_main
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer E    = JF_SHP_ROW_ENTRIES;
  localparam integer EW   = JF_SHP_ENT_W;
  localparam integer TW   = JF_SHP_ETIME_W;
  localparam integer PW   = JF_SHP_POS_W;
  localparam integer XW   = JF_SHP_ROW_W;
  localparam integer ELIG = JF_SHP_ENT_ELIG_LSB;

  input  wire [XW-1:0] row_a;       // clamped
  input  wire [EW-1:0] entry_x;     // clamped
  input  wire [XW-1:0] row_b;       // as read
  input  wire [E-1:0]  lag_b;
  input  wire [TW-1:0] clamp_time;
  input  wire [E-1:0]  a_keep;
  input  wire [E-1:0]  a_up;        // entry i takes entry i + 1
  input  wire [E-1:0]  a_down;      // entry i takes entry i - 1
  input  wire [E-1:0]  a_new;       // entry i takes the new entry
  input  wire          b_first;
  input  wire [E-1:0]  first_part;
  input  wire [PW-1:0] shift;
  output wire [XW-1:0] row_main;
  // verilog_format: on

  // ==========================================================================
  // Row A after the insert or the removal
  // ==========================================================================

  wire [XW-1:0] a_above = {{EW{1'b0}}, row_a[XW-1:EW]};
  wire [XW-1:0] a_below = {row_a[XW-EW-1:0], {EW{1'b0}}};
  wire [XW-1:0] a_mod;

  // ==========================================================================
  // Row B with the time clamp
  // ==========================================================================

  wire [XW-1:0] b_clamped;

  genvar i;
  generate
    for (i = 0; i < E; i = i + 1) begin : g_entry
      localparam integer LSB = i * EW;

      assign a_mod[LSB+:EW] = ({EW{a_keep[i]}} & row_a[LSB+:EW]) |
          ({EW{a_up[i]}} & a_above[LSB+:EW]) | ({EW{a_down[i]}} & a_below[LSB+:EW]) |
          ({EW{a_new[i]}} & entry_x);

      assign b_clamped[LSB+:EW] = {
        row_b[LSB+ELIG+TW+:EW-ELIG-TW],
        lag_b[i] ? clamp_time : row_b[LSB+ELIG+:TW],
        row_b[LSB+:ELIG]
      };
    end
  endgenerate

  // ==========================================================================
  // Merge
  // ==========================================================================

  // The earlier sublist keeps its entries in place and the later one is
  // moved up behind them, one shifter stage per bit of the shift.
  wire [XW-1:0] first_row = b_first ? b_clamped : a_mod;
  wire [XW-1:0] second_row = b_first ? a_mod : b_clamped;
  wire [(PW+1)*XW-1:0] stage;

  assign stage[XW-1:0] = second_row;

  genvar j;
  generate
    for (j = 0; j < PW; j = j + 1) begin : g_shift
      localparam integer STEP = (1 << j) * EW;
      wire [XW-1:0] level = stage[j*XW+:XW];
      assign stage[(j+1)*XW+:XW] = shift[j] ? {level[XW-STEP-1:0], {STEP{1'b0}}} : level;
    end

    for (i = 0; i < E; i = i + 1) begin : g_main
      assign row_main[i*EW+:EW] = first_part[i] ? first_row[i*EW+:EW] : stage[PW*XW+i*EW+:EW];
    end
  endgenerate

endmodule
