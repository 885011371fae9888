// ============================================================================
// jf_or_mux.v : one-hot select mux as an AND-OR
// ============================================================================

module jf_or_mux #(
    parameter integer WIDTH = 32,
    parameter integer WAYS  = 2
) (
    input  wire [WAYS*WIDTH-1:0] in_data,
    input  wire [      WAYS-1:0] select,
    output wire [     WIDTH-1:0] out_data
);

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_column
      wire [WAYS-1:0] column;

      genvar way;
      for (way = 0; way < WAYS; way = way + 1) begin : g_gather
        assign column[way] = in_data[way*WIDTH+bit_index];
      end

      assign out_data[bit_index] = |(column & select);
    end
  endgenerate

endmodule
