// ============================================================================
// jf_ram_check.sv : random check of one RAM wrapper instance
// ============================================================================

module jf_ram_check #(
    parameter int          DEPTH       = 64,
    parameter int          WIDTH       = 32,
    parameter int          ADDR_W      = 6,
    parameter bit          SINGLE_PORT = 1'b0,
    parameter int          LANES       = 1,
    parameter int          MACROS      = 0,
    parameter int unsigned SEED        = 1
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors,
    output int   collisions,
    output int   row_collisions,
    output int   back_to_back,
    output int   held_writes
);

  // verilog_format: off
  localparam int WORDS32       = (WIDTH + 31) / 32;
  localparam int HOT_SPAN      = 4;
  localparam int STREAM_CYCLES = 24;
  // verilog_format: on

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  logic [63:0] rng_state;

  function automatic logic [31:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic logic [ADDR_W-1:0] pick_address(input logic [ADDR_W-1:0] hot_base);
    logic [31:0] draw;
    draw = next_random();
    if (draw[0]) return ADDR_W'((32'(hot_base) + (32'(draw[15:8]) % HOT_SPAN)) % DEPTH);
    return ADDR_W'(draw[31:8] % DEPTH);
  endfunction

  function automatic logic [WIDTH-1:0] pick_data();
    logic [WORDS32*32-1:0] word;
    for (int i = 0; i < WORDS32; i++) word[i*32+:32] = next_random();
    return word[WIDTH-1:0];
  endfunction

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic [ADDR_W-1:0] hot_base;
  int                stream_left;

  initial begin
    rng_state   = {32'h9e3779b9, SEED};
    hot_base    = '0;
    stream_left = 0;
    wr_en       = 1'b0;
    rd_en       = 1'b0;
    wr_addr     = '0;
    rd_addr     = '0;
    wr_data     = '0;
  end

  always @(negedge clk) begin
    logic [31:0] draw;
    draw = next_random();
    if (draw[7:0] == 8'd0) hot_base = ADDR_W'(next_random() % DEPTH);
    wr_en   = run && draw[8];
    rd_en   = run && draw[9];
    wr_addr = pick_address(hot_base);
    rd_addr = pick_address(hot_base);
    wr_data = pick_data();

    // Writes to consecutive addresses, so the lanes of a row are written
    // back to back while reads follow a few addresses behind
    if (draw[7:0] == 8'd1 && !SINGLE_PORT) stream_left = STREAM_CYCLES;
    if (stream_left != 0) begin
      wr_en       = run;
      wr_addr     = hot_base;
      rd_addr     = ADDR_W'((32'(hot_base) + DEPTH - 32'(draw[11:10])) % DEPTH);
      hot_base    = ADDR_W'((32'(hot_base) + 1) % DEPTH);
      stream_left = stream_left - 1;
    end

    if (SINGLE_PORT) begin
      rd_addr = wr_addr;
      rd_en   = run && draw[9] && !wr_en;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  if (SINGLE_PORT) begin : g_1rw
    jf_ram_1rw #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_ram (
        .clk    (clk),
        .en     (wr_en || rd_en),
        .wr_en  (wr_en),
        .addr   (wr_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_1r1w
    jf_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  // ==========================================================================
  // Tiling
  // ==========================================================================

  // The macro build must tile each shape as its table entry expects.
  // USE_MACROS is 0 for a flip-flop array, so it stands for a count of 0.
`ifdef JF_ASAP7_MACROS
  int built_lanes;
  int built_macros;

  if (SINGLE_PORT && MACROS == 0) begin : g_tiling_1rw_flops
    assign built_lanes  = 1;
    assign built_macros = g_1rw.u_ram.USE_MACROS;
  end else if (SINGLE_PORT) begin : g_tiling_1rw
    assign built_lanes  = 1;
    assign built_macros = g_1rw.u_ram.g_macro.BANKS * g_1rw.u_ram.g_macro.SLICES;
  end else if (MACROS == 0) begin : g_tiling_1r1w_flops
    assign built_lanes  = 1;
    assign built_macros = g_1r1w.u_ram.USE_MACROS;
  end else begin : g_tiling_1r1w
    assign built_lanes  = g_1r1w.u_ram.g_macro.LANES;
    assign built_macros = g_1r1w.u_ram.g_macro.BANKS * g_1r1w.u_ram.g_macro.SLICES;
  end

  initial begin
    #1;
    if (built_lanes != LANES || built_macros != MACROS) begin
      errors++;
      $display("%m: tiled as %0d lanes on %0d macros, expected %0d lanes on %0d macros",
               built_lanes, built_macros, LANES, MACROS);
    end
  end
`endif

  // ==========================================================================
  // Reference array
  // ==========================================================================

  logic [ WIDTH-1:0] ref_mem        [DEPTH];
  bit                ref_written    [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  logic [ADDR_W-1:0] last_rd_addr;
  logic [ADDR_W-1:0] last_wr_addr;
  bit                last_wr_en;

  initial begin
    for (int i = 0; i < DEPTH; i++) ref_written[i] = 1'b0;
    expected_known = 1'b0;
    expected       = '0;
    last_rd_addr   = '0;
    last_wr_addr   = '0;
    last_wr_en     = 1'b0;
    checks         = 0;
    errors         = 0;
    collisions     = 0;
    row_collisions = 0;
    back_to_back   = 0;
    held_writes    = 0;
  end

  // Entries of one row share a macro word when the shape is packed
  function automatic bit same_row(input logic [ADDR_W-1:0] first, input logic [ADDR_W-1:0] second);
    return (32'(first) / LANES) == (32'(second) / LANES);
  endfunction

  // Output is compared every cycle, so a read that changes it and an idle
  // cycle that fails to hold it are both caught
  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("%m: mismatch at %0t, read %h, expected %h", $time, rd_data, expected);
        end
      end
    end

    // Row events
    if (rd_en && wr_en && wr_addr == rd_addr) collisions++;
    if (rd_en && wr_en && wr_addr != rd_addr && same_row(wr_addr, rd_addr)) row_collisions++;
    if (wr_en && last_wr_en && wr_addr != last_wr_addr && same_row(wr_addr, last_wr_addr)) begin
      back_to_back++;
    end
    if (!rd_en && wr_en && expected_known && same_row(wr_addr, last_rd_addr)) held_writes++;

    if (rd_en) begin
      expected_known = ref_written[rd_addr];
      expected       = ref_mem[rd_addr];
      last_rd_addr   = rd_addr;
    end
    if (wr_en) begin
      ref_mem[wr_addr]     = wr_data;
      ref_written[wr_addr] = 1'b1;
    end
    last_wr_en   = wr_en;
    last_wr_addr = wr_addr;
  end

endmodule
