// ============================================================================
// jf_cov_dump.sv : coverage data writer bound to the simulated top
// ============================================================================

module jf_cov_dump (
    input wire clk,
    input wire rst_n
);

  import "DPI-C" function int jf_cov_register();
  import "DPI-C" function int jf_cov_period();
  import "DPI-C" context function void jf_cov_zero();
  import "DPI-C" context function void jf_cov_write(input int index);

  integer index;
  integer period;
  integer count;
  reg     armed;

  initial begin
    index  = jf_cov_register();
    period = jf_cov_period();
    count  = 0;
    armed  = 1'b1;
  end

  // Counts start at the first reset
  // Registers start from random values, so the logic runs on them before the
  // first reset and would count code that no reset state reaches.
  always @(negedge rst_n) begin
    if (armed) begin
      armed = 1'b0;
      jf_cov_zero();
    end
  end

  always @(posedge clk) begin
    if (armed && !rst_n) begin
      armed = 1'b0;
      jf_cov_zero();
    end
  end

  // Periodic write
  // A testbench that never calls final() on its model would leave no data,
  // so it runs with JF_COVERAGE_PERIOD set and the last write stands.
  always @(posedge clk) begin
    if (period > 0) begin
      count = count + 1;
      if (count >= period) begin
        count = 0;
        jf_cov_write(index);
      end
    end
  end

  final jf_cov_write(index);

endmodule

`ifdef JF_COVERAGE_RESET
bind `JF_COVERAGE_TOP jf_cov_dump u_cov_dump (
    .clk  (clk),
    .rst_n(`JF_COVERAGE_RESET)
);
`else
bind `JF_COVERAGE_TOP jf_cov_dump u_cov_dump (
    .clk  (clk),
    .rst_n(1'b0)
);
`endif
