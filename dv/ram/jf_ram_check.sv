// ============================================================================
// jf_ram_check.sv : random check of one RAM wrapper instance
// ============================================================================

module jf_ram_check #(
    parameter int          DEPTH       = 64,
    parameter int          WIDTH       = 32,
    parameter int          ADDR_W      = 6,
    parameter bit          SINGLE_PORT = 1'b0,
    parameter int unsigned SEED        = 1
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors,
    output int   collisions
);

  localparam int WORDS32 = (WIDTH + 31) / 32;
  localparam int HOT_SPAN = 4;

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

  initial begin
    rng_state = {32'h9e3779b9, SEED};
    hot_base  = '0;
    wr_en     = 1'b0;
    rd_en     = 1'b0;
    wr_addr   = '0;
    rd_addr   = '0;
    wr_data   = '0;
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
  // Reference array
  // ==========================================================================

  logic [WIDTH-1:0] ref_mem        [DEPTH];
  bit               ref_written    [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;

  initial begin
    for (int i = 0; i < DEPTH; i++) ref_written[i] = 1'b0;
    expected_known = 1'b0;
    expected       = '0;
    checks         = 0;
    errors         = 0;
    collisions     = 0;
  end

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

    if (rd_en) begin
      expected_known = ref_written[rd_addr];
      expected       = ref_mem[rd_addr];
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
    if (wr_en) begin
      ref_mem[wr_addr]     = wr_data;
      ref_written[wr_addr] = 1'b1;
    end
  end

endmodule
