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
  localparam KIND_32X46  = 0;
  localparam KIND_64X64  = 1;
  localparam KIND_128X64 = 2;
  localparam KIND_COUNT  = 3;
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

  // Smallest total macro area wins, ties go to the deeper macro
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
        cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
        if (kind == 0 || cost <= best_cost) begin
          best_kind = kind;
          best_cost = cost;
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
      localparam KIND         = best_kind(DEPTH, WIDTH);
      localparam MACRO_DEPTH  = kind_depth(KIND);
      localparam MACRO_WIDTH  = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam BANKS        = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam SLICES       = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANK_W       = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
      // verilog_format: on

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [      BANK_W-1:0] wr_bank;
      wire [      BANK_W-1:0] rd_bank;
      wire [ BANKS*WIDTH-1:0] bank_rd_data;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_addr_split
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_bank       = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank       = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_addr_exact
        assign macro_wr_addr = wr_addr;
        assign macro_rd_addr = rd_addr;
        assign wr_bank       = 1'b0;
        assign rd_bank       = 1'b0;
      end else begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank       = 1'b0;
        assign rd_bank       = 1'b0;
      end

      // Read mux, an OR of the banks gated by a one-hot select
      genvar bit_index;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_column
        wire [BANKS-1:0] column;

        genvar column_bank;
        for (column_bank = 0; column_bank < BANKS; column_bank = column_bank + 1) begin : g_gather
          assign column[column_bank] = bank_rd_data[column_bank*WIDTH+bit_index];
        end

        assign rd_data[bit_index] = |column;
      end

      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;

        wire             bank_wr_en = wr_en && (wr_bank == BANK_ID);
        wire             bank_rd_en = rd_en && (rd_bank == BANK_ID);
        wire [WIDTH-1:0] bank_word;
        reg              bank_selected_q;

        // Follows the bank read last, so the output holds with the macros
        always @(posedge clk) begin
          if (rd_en) begin
            bank_selected_q <= (rd_bank == BANK_ID);
          end
        end

        assign bank_rd_data[bank*WIDTH+:WIDTH] = bank_word & {WIDTH{bank_selected_q}};

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam LSB = slice * MACRO_WIDTH;
          localparam MSB = (LSB + MACRO_WIDTH > WIDTH) ? WIDTH - 1 : LSB + MACRO_WIDTH - 1;
          localparam USED_W = MSB - LSB + 1;

          wire [MACRO_WIDTH-1:0] macro_wr_data;
          wire [MACRO_WIDTH-1:0] macro_rd_data;
          wire [MACRO_WIDTH-1:0] macro_wr_mask = {MACRO_WIDTH{1'b1}};

          // Slice padding
          if (USED_W < MACRO_WIDTH) begin : g_data_pad
            wire [MACRO_WIDTH-USED_W-1:0] pad_unused = macro_rd_data[MACRO_WIDTH-1:USED_W];
            assign macro_wr_data = {{(MACRO_WIDTH - USED_W) {1'b0}}, wr_data[MSB:LSB]};
          end else begin : g_data_full
            assign macro_wr_data = wr_data[MSB:LSB];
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
