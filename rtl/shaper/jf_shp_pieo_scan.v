// ============================================================================
// jf_shp_pieo_scan.v : per-entry time and flush compares of one row
// ============================================================================

module jf_shp_pieo_scan (
    time_t,
    row_data,
    row_valid,
    slot_valid,
    slot_queue,
    slot_gen,
    elig,
    lag,
    match
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer E    = JF_SHP_ROW_ENTRIES;
  localparam integer EW   = JF_SHP_ENT_W;
  localparam integer TW   = JF_SHP_ETIME_W;
  localparam integer QW   = JF_SHP_QUEUE_AW;
  localparam integer GW   = JF_SHP_GEN_W;
  localparam integer SL   = JF_SHP_FLUSH_SLOTS;
  localparam integer XW   = JF_SHP_ROW_W;
  localparam integer ELIG = JF_SHP_ENT_ELIG_LSB;
  localparam integer GEN  = JF_SHP_ENT_GEN_LSB;
  localparam integer LAG  = JF_SHP_LAG_BIT;
  localparam integer KEPT = EW - TW - QW - GW;

  input  wire [TW-1:0]    time_t;
  input  wire [XW-1:0]    row_data;
  input  wire [E-1:0]     row_valid;
  input  wire [SL-1:0]    slot_valid;
  input  wire [SL*QW-1:0] slot_queue;
  input  wire [SL*GW-1:0] slot_gen;
  output wire [E-1:0]     elig;
  output wire [E-1:0]     lag;
  output wire [E*SL-1:0]  match;
  // verilog_format: on

  genvar i;
  genvar s;
  generate
    for (i = 0; i < E; i = i + 1) begin : g_entry
      wire [  EW-1:0] entry = row_data[i*EW+:EW];
      wire [  TW-1:0] entry_time = entry[ELIG+:TW];
      wire [  QW-1:0] entry_queue = entry[JF_SHP_ENT_QUEUE_LSB+:QW];
      wire [  GW-1:0] entry_gen = entry[GEN+:GW];
      wire [KEPT-1:0] fields_unused = {entry[EW-1:ELIG+TW], entry[ELIG-1:GEN+GW]};

      // Time past the entry, modulo 2^32
      wire [  TW-1:0] past = time_t - entry_time;

      assign elig[i] = row_valid[i] && !past[TW-1];
      assign lag[i]  = row_valid[i] && !past[TW-1] && (|past[TW-2:LAG]);

      for (s = 0; s < SL; s = s + 1) begin : g_slot
        assign match[i*SL+s] = row_valid[i] && slot_valid[s] &&
            (entry_queue == slot_queue[s*QW+:QW]) && (entry_gen == slot_gen[s*GW+:GW]);
      end
    end
  endgenerate

endmodule
