// ============================================================================
// jf_ram_1r1w.v : one-read one-write synchronous RAM wrapper
// ============================================================================

module jf_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data
);

`ifdef JF_ASAP7_MACROS
  // ==========================================================================
  // Macro selection
  // ==========================================================================

  // verilog_format: off
  localparam KIND_32X46   = 0;
  localparam KIND_64X64   = 1;
  localparam KIND_128X64  = 2;
  localparam KIND_COUNT   = 3;
  localparam MAX_LANE_LOG = 2;
  localparam NO_FIT       = 1 << 30;
  // verilog_format: on

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_depth = 32;
        KIND_64X64: kind_depth = 64;
        default:    kind_depth = 128;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_width = 46;
        default:    kind_width = 64;
      endcase
    end
  endfunction

  // Liberty cell areas in units of 0.01 um2
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_area = 8241;
        KIND_64X64: kind_area = 22932;
        default:    kind_area = 27519;
      endcase
    end
  endfunction

  // Total macro area of one tiling, NO_FIT where the lanes overflow a row
  function integer tile_cost;
    input integer depth;
    input integer width;
    input integer kind;
    input integer lanes;
    integer rows;
    begin
      rows = (depth + lanes - 1) / lanes;
      if (lanes > 1 && lanes * width > kind_width(kind)) begin
        tile_cost = NO_FIT;
      end else begin
        tile_cost = ((rows + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
      end
    end
  endfunction

  // Smallest total macro area wins, as kind plus KIND_COUNT times the log of
  // the lanes. Among equal costs fewer lanes win, then the deeper macro, so
  // an array is packed only where that saves area.
  function integer best_choice;
    input integer depth;
    input integer width;
    integer lane_log;
    integer kind;
    integer cost;
    integer best_cost;
    reg     tie;
    begin
      best_choice = 0;
      best_cost   = NO_FIT;
      for (lane_log = 0; lane_log < MAX_LANE_LOG + 1; lane_log = lane_log + 1) begin
        for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
          cost = tile_cost(depth, width, kind, 1 << lane_log);
          tie  = (cost == best_cost) && (cost != NO_FIT) && (best_choice / KIND_COUNT == lane_log);
          if (cost < best_cost || tie) begin
            best_choice = lane_log * KIND_COUNT + kind;
            best_cost   = cost;
          end
        end
      end
    end
  endfunction

  localparam MAX_FLOP_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > MAX_FLOP_BITS) ? 1 : 0;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_array

      // ======================================================================
      // Behavioral array
      // ======================================================================

      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

    end
  endgenerate

`ifdef JF_ASAP7_MACROS
  generate
    if (USE_MACROS != 0) begin : g_macro

      // ======================================================================
      // Macro tiling
      // ======================================================================

      // verilog_format: off
      localparam CHOICE       = best_choice(DEPTH, WIDTH);
      localparam KIND         = CHOICE % KIND_COUNT;
      localparam LANE_ADDR_W  = CHOICE / KIND_COUNT;
      localparam LANES        = 1 << LANE_ADDR_W;
      localparam ROW_W        = LANES * WIDTH;
      localparam ROWS         = (DEPTH + LANES - 1) / LANES;
      localparam ROW_ADDR_W   = ADDR_W - LANE_ADDR_W;
      localparam MACRO_DEPTH  = kind_depth(KIND);
      localparam MACRO_WIDTH  = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam BANKS        = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam SLICES       = (ROW_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANK_W       = (ROW_ADDR_W > MACRO_ADDR_W) ? ROW_ADDR_W - MACRO_ADDR_W : 1;
      // verilog_format: on

      wire [  ROW_ADDR_W-1:0] wr_row;
      wire [  ROW_ADDR_W-1:0] rd_row;
      wire [       ROW_W-1:0] row_wr_data = {LANES{wr_data}};
      wire [       ROW_W-1:0] row_wr_mask;
      wire [       ROW_W-1:0] row_rd_data;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [      BANK_W-1:0] wr_bank;
      wire [      BANK_W-1:0] rd_bank;
      wire [ BANKS*ROW_W-1:0] bank_words;
      wire [       BANKS-1:0] bank_selected;

      // Lane split
      if (LANES > 1) begin : g_lanes
        wire [LANE_ADDR_W-1:0] wr_lane = wr_addr[LANE_ADDR_W-1:0];
        wire [LANE_ADDR_W-1:0] rd_lane = rd_addr[LANE_ADDR_W-1:0];
        wire [      LANES-1:0] lane_selected;

        assign wr_row = wr_addr[ADDR_W-1:LANE_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:LANE_ADDR_W];

        genvar lane;
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          localparam [LANE_ADDR_W-1:0] LANE_ID = lane;

          reg lane_selected_q;

          // Follows the row read, like the bank select
          always @(posedge clk) begin
            if (rd_en) begin
              lane_selected_q <= (rd_lane == LANE_ID);
            end
          end

          assign row_wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_ID}};
          assign lane_selected[lane] = lane_selected_q;
        end

        // Lane mux
        jf_or_mux #(
            .WIDTH(WIDTH),
            .WAYS (LANES)
        ) u_lane_mux (
            .in_data (row_rd_data),
            .select  (lane_selected),
            .out_data(rd_data)
        );
      end else begin : g_one_lane
        assign wr_row      = wr_addr;
        assign rd_row      = rd_addr;
        assign row_wr_mask = {ROW_W{1'b1}};
        assign rd_data     = row_rd_data;
      end

      // Row address split
      if (ROW_ADDR_W > MACRO_ADDR_W) begin : g_addr_split
        assign macro_wr_addr = wr_row[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_row[MACRO_ADDR_W-1:0];
        assign wr_bank       = wr_row[ROW_ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank       = rd_row[ROW_ADDR_W-1:MACRO_ADDR_W];
      end else if (ROW_ADDR_W == MACRO_ADDR_W) begin : g_addr_exact
        assign macro_wr_addr = wr_row;
        assign macro_rd_addr = rd_row;
        assign wr_bank       = 1'b0;
        assign rd_bank       = 1'b0;
      end else begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_ADDR_W - ROW_ADDR_W) {1'b0}}, wr_row};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ROW_ADDR_W) {1'b0}}, rd_row};
        assign wr_bank       = 1'b0;
        assign rd_bank       = 1'b0;
      end

      // Bank mux
      jf_or_mux #(
          .WIDTH(ROW_W),
          .WAYS (BANKS)
      ) u_bank_mux (
          .in_data (bank_words),
          .select  (bank_selected),
          .out_data(row_rd_data)
      );

      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;

        wire             bank_wr_en = wr_en && (wr_bank == BANK_ID);
        wire             bank_rd_en = rd_en && (rd_bank == BANK_ID);
        wire [ROW_W-1:0] bank_word;
        reg              bank_selected_q;

        // Follows the bank read last, so the output holds with the macros
        always @(posedge clk) begin
          if (rd_en) begin
            bank_selected_q <= (rd_bank == BANK_ID);
          end
        end

        assign bank_words[bank*ROW_W+:ROW_W] = bank_word;
        assign bank_selected[bank]           = bank_selected_q;

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam LSB = slice * MACRO_WIDTH;
          localparam MSB = (LSB + MACRO_WIDTH > ROW_W) ? ROW_W - 1 : LSB + MACRO_WIDTH - 1;
          localparam USED_W = MSB - LSB + 1;

          wire [MACRO_WIDTH-1:0] macro_wr_data;
          wire [MACRO_WIDTH-1:0] macro_wr_mask;
          wire [MACRO_WIDTH-1:0] macro_rd_data;

          // Slice padding, never written
          if (USED_W < MACRO_WIDTH) begin : g_data_pad
            wire [MACRO_WIDTH-USED_W-1:0] pad_unused = macro_rd_data[MACRO_WIDTH-1:USED_W];
            assign macro_wr_data = {{(MACRO_WIDTH - USED_W) {1'b0}}, row_wr_data[MSB:LSB]};
            assign macro_wr_mask = {{(MACRO_WIDTH - USED_W) {1'b0}}, row_wr_mask[MSB:LSB]};
          end else begin : g_data_full
            assign macro_wr_data = row_wr_data[MSB:LSB];
            assign macro_wr_mask = row_wr_mask[MSB:LSB];
          end

          assign bank_word[MSB:LSB] = macro_rd_data[USED_W-1:0];

          // Macro instance
          if (KIND == KIND_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data),
                .wmask_in (macro_wr_mask)
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data),
                .wmask_in (macro_wr_mask)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data),
                .wmask_in (macro_wr_mask)
            );
          end
        end
      end

    end
  endgenerate
`endif

endmodule
