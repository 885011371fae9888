// ============================================================================
// jf_ram_tb.sv : RAM wrapper testbench against reference arrays
// ============================================================================

module jf_ram_tb;

  // verilog_format: off
  localparam int CHECKERS       = 24;
  localparam int CYCLES         = 40000;
  localparam int MIN_CHECKS     = 5000;
  localparam int MIN_ROW_EVENTS = 200;
  // verilog_format: on

  logic clk = 1'b0;
  logic run = 1'b0;
  int   checks        [CHECKERS];
  int   errors        [CHECKERS];
  int   collisions    [CHECKERS];
  int   row_collisions[CHECKERS];
  int   back_to_back  [CHECKERS];
  int   held_writes   [CHECKERS];
  bit   packed_shape  [CHECKERS];

  always #5 clk = ~clk;

  // ==========================================================================
  // Shapes
  // ==========================================================================

  // Each shape lands on a different tiling: flops, every macro kind, depths
  // that are not a multiple of the macro, several slices, and an address
  // narrower than the macro address. Shapes 4 and 17 to 23 are packed in the
  // macro build, 2 or 4 entries to a row, on both register file widths. The
  // lanes and the macro count are what the macro build must choose, worked
  // out from the Liberty areas of the macros.
  `define JF_RAM_CHECK(IDX, DEPTH_V, WIDTH_V, ADDR_V, SP_V, LANES_V, MACROS_V) \
    jf_ram_check #( \
        .DEPTH      (DEPTH_V), \
        .WIDTH      (WIDTH_V), \
        .ADDR_W     (ADDR_V), \
        .SINGLE_PORT(SP_V), \
        .LANES      (LANES_V), \
        .MACROS     (MACROS_V), \
        .SEED       (1000 + IDX) \
    ) u_check_``IDX ( \
        .clk           (clk), \
        .run           (run), \
        .checks        (checks[IDX]), \
        .errors        (errors[IDX]), \
        .collisions    (collisions[IDX]), \
        .row_collisions(row_collisions[IDX]), \
        .back_to_back  (back_to_back[IDX]), \
        .held_writes   (held_writes[IDX]) \
    ); \
    assign packed_shape[IDX] = (LANES_V > 1);

  `JF_RAM_CHECK(0, 64, 32, 6, 1'b0, 1, 0)
  `JF_RAM_CHECK(1, 96, 46, 7, 1'b0, 1, 3)
  `JF_RAM_CHECK(2, 64, 128, 6, 1'b0, 1, 2)
  `JF_RAM_CHECK(3, 200, 70, 8, 1'b0, 1, 4)
  `JF_RAM_CHECK(4, 16384, 16, 14, 1'b0, 4, 32)
  `JF_RAM_CHECK(5, 16, 300, 4, 1'b0, 1, 7)
  `JF_RAM_CHECK(6, 16, 40, 4, 1'b1, 1, 0)
  `JF_RAM_CHECK(7, 200, 21, 8, 1'b1, 1, 4)
  `JF_RAM_CHECK(8, 192, 25, 8, 1'b1, 1, 3)
  `JF_RAM_CHECK(9, 192, 28, 8, 1'b1, 1, 3)
  `JF_RAM_CHECK(10, 128, 64, 7, 1'b1, 1, 1)
  `JF_RAM_CHECK(11, 256, 32, 8, 1'b1, 1, 1)
  `JF_RAM_CHECK(12, 256, 34, 8, 1'b1, 1, 1)
  `JF_RAM_CHECK(13, 256, 256, 8, 1'b1, 1, 1)
  `JF_RAM_CHECK(14, 2048, 39, 11, 1'b1, 1, 1)
  `JF_RAM_CHECK(15, 4096, 30, 12, 1'b1, 1, 16)
  `JF_RAM_CHECK(16, 300, 100, 9, 1'b1, 1, 20)
  `JF_RAM_CHECK(17, 32768, 15, 15, 1'b0, 4, 64)
  `JF_RAM_CHECK(18, 16384, 30, 14, 1'b0, 2, 64)
  `JF_RAM_CHECK(19, 1001, 16, 10, 1'b0, 4, 2)
  `JF_RAM_CHECK(20, 300, 20, 9, 1'b0, 2, 5)
  `JF_RAM_CHECK(21, 512, 10, 9, 1'b0, 4, 1)
  `JF_RAM_CHECK(22, 200, 32, 8, 1'b0, 2, 1)
  `JF_RAM_CHECK(23, 600, 23, 10, 1'b0, 2, 10)

  `undef JF_RAM_CHECK

  // ==========================================================================
  // Verdict
  // ==========================================================================

  initial begin
    int total_errors;
    int total_collisions;
    bit failed;

    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (2) @(posedge clk);

    total_errors     = 0;
    total_collisions = 0;
    failed           = 1'b0;
    for (int i = 0; i < CHECKERS; i++) begin
      $display("checker %0d: %0d checks, %0d errors, %0d same-address collisions", i, checks[i],
               errors[i], collisions[i]);
      $display("checker %0d: %0d row collisions, %0d row write pairs, %0d writes under a held read",
               i, row_collisions[i], back_to_back[i], held_writes[i]);
      total_errors += errors[i];
      total_collisions += collisions[i];
      if (checks[i] < MIN_CHECKS) begin
        $display("checker %0d made too few checks", i);
        failed = 1'b1;
      end
      if (packed_shape[i] && (row_collisions[i] < MIN_ROW_EVENTS ||
          back_to_back[i] < MIN_ROW_EVENTS || held_writes[i] < MIN_ROW_EVENTS)) begin
        $display("checker %0d met too few row events", i);
        failed = 1'b1;
      end
    end
    if (total_collisions == 0) begin
      $display("no read met a write to the same address");
      failed = 1'b1;
    end
    if (total_errors != 0) failed = 1'b1;

    if (failed) $display("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
