// ============================================================================
// jf_ram_1rw.v : single-port synchronous RAM wrapper
// ============================================================================

module jf_ram_1rw #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               en,
    input               wr_en,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wr_data,
    output [ WIDTH-1:0] rd_data
);

`ifdef JF_ASAP7_MACROS
  // ==========================================================================
  // Macro selection
  // ==========================================================================

  // verilog_format: off
  localparam KIND_64X21   = 0;
  localparam KIND_64X25   = 1;
  localparam KIND_64X28   = 2;
  localparam KIND_128X64  = 3;
  localparam KIND_256X32  = 4;
  localparam KIND_256X34  = 5;
  localparam KIND_256X256 = 6;
  localparam KIND_2048X39 = 7;
  localparam KIND_COUNT   = 8;
  // verilog_format: on

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_64X21: kind_depth = 64;
        KIND_64X25: kind_depth = 64;
        KIND_64X28: kind_depth = 64;
        KIND_128X64: kind_depth = 128;
        KIND_256X32: kind_depth = 256;
        KIND_256X34: kind_depth = 256;
        KIND_256X256: kind_depth = 256;
        default: kind_depth = 2048;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_64X21: kind_width = 21;
        KIND_64X25: kind_width = 25;
        KIND_64X28: kind_width = 28;
        KIND_128X64: kind_width = 64;
        KIND_256X32: kind_width = 32;
        KIND_256X34: kind_width = 34;
        KIND_256X256: kind_width = 256;
        default: kind_width = 39;
      endcase
    end
  endfunction

  // Liberty cell areas in units of 0.01 um2
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_64X21: kind_area = 5644;
        KIND_64X25: kind_area = 6719;
        KIND_64X28: kind_area = 7525;
        KIND_128X64: kind_area = 34399;
        KIND_256X32: kind_area = 34399;
        KIND_256X34: kind_area = 36548;
        KIND_256X256: kind_area = 275188;
        default: kind_area = 335386;
      endcase
    end
  endfunction

  // Smallest total macro area wins, ties go to the later kind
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
        if (en && wr_en) begin
          mem[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_data_q <= mem[addr];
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

      wire                    rd_en = en && !wr_en;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [      BANK_W-1:0] bank_sel;
      wire [ BANKS*WIDTH-1:0] bank_words;
      wire [       BANKS-1:0] bank_selected;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_addr_split
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign bank_sel   = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_addr_exact
        assign macro_addr = addr;
        assign bank_sel   = 1'b0;
      end else begin : g_addr_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign bank_sel   = 1'b0;
      end

      // Read mux
      jf_or_mux #(
          .WIDTH(WIDTH),
          .WAYS (BANKS)
      ) u_read_mux (
          .in_data (bank_words),
          .select  (bank_selected),
          .out_data(rd_data)
      );

      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;

        wire             bank_en = en && (bank_sel == BANK_ID);
        wire [WIDTH-1:0] bank_word;
        reg              bank_selected_q;

        // Follows the bank read last, so the output holds with the macros
        always @(posedge clk) begin
          if (rd_en) begin
            bank_selected_q <= (bank_sel == BANK_ID);
          end
        end

        assign bank_words[bank*WIDTH+:WIDTH] = bank_word;
        assign bank_selected[bank]           = bank_selected_q;

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam LSB = slice * MACRO_WIDTH;
          localparam MSB = (LSB + MACRO_WIDTH > WIDTH) ? WIDTH - 1 : LSB + MACRO_WIDTH - 1;
          localparam USED_W = MSB - LSB + 1;

          wire [MACRO_WIDTH-1:0] macro_wr_data;
          wire [MACRO_WIDTH-1:0] macro_rd_data;

          // Slice padding
          if (USED_W < MACRO_WIDTH) begin : g_data_pad
            wire [MACRO_WIDTH-USED_W-1:0] pad_unused = macro_rd_data[MACRO_WIDTH-1:USED_W];
            assign macro_wr_data = {{(MACRO_WIDTH - USED_W) {1'b0}}, wr_data[MSB:LSB]};
          end else begin : g_data_full
            assign macro_wr_data = wr_data[MSB:LSB];
          end

          assign bank_word[MSB:LSB] = macro_rd_data[USED_W-1:0];

          // Macro instance
          if (KIND == KIND_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_64X28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk),
                .ce_in (bank_en),
                .we_in (wr_en),
                .addr_in(macro_addr),
                .wd_in (macro_wr_data),
                .rd_out(macro_rd_data)
            );
          end
        end
      end

    end
  endgenerate
`endif

endmodule
