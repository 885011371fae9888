// ============================================================================
// jf_reclaim_fifo_chk.sv : read-ahead RAM FIFO assertions
// ============================================================================

module jf_reclaim_fifo_chk #(
    parameter int DEPTH       = 64,
    parameter int ADDR_W      = 6,
    parameter int WIDTH       = 8,
    parameter int WRITE_STAGE = 0
) (
    clk,
    rst_n,
    wr_en,
    wr_data,
    rd_en,
    out_valid,
    out_data,
    count,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_rd_en,
    ram_rd_addr
);

  localparam int BUFFER_DEPTH = 3;

  input logic              clk;
  input logic              rst_n;
  input logic              wr_en;
  input logic [ WIDTH-1:0] wr_data;
  input logic              rd_en;
  input logic              out_valid;
  input logic [ WIDTH-1:0] out_data;
  input logic [  ADDR_W:0] count;
  input logic              ram_wr_en;
  input logic [ADDR_W-1:0] ram_wr_addr;
  input logic [ WIDTH-1:0] ram_wr_data;
  input logic              ram_rd_en;
  input logic [ADDR_W-1:0] ram_rd_addr;

  // ==========================================================================
  // Reference split of the entries
  // ==========================================================================

  // Entries are held by a write stage, the RAM, one read in flight or the
  // buffer, and every RAM control is expected from this state alone. A RAM
  // enable that followed the consumer's rd_en of the same cycle would differ.
  logic              stage_valid;
  logic [ WIDTH-1:0] stage_data;
  int                ram_entries;
  logic              read_in_flight;
  int                buffered;
  int                entries;
  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] read_address;

  logic              in_valid;
  logic [ WIDTH-1:0] in_data;
  logic              room;
  logic              expect_read;
  logic              expect_fall;
  logic              expect_write;
  logic              pop;

  assign in_valid     = (WRITE_STAGE != 0) ? stage_valid : wr_en;
  assign in_data      = (WRITE_STAGE != 0) ? stage_data : wr_data;
  assign room         = buffered + int'(read_in_flight) < BUFFER_DEPTH;
  assign expect_read  = ram_entries != 0 && room;
  assign expect_fall  = in_valid && ram_entries == 0 && room;
  assign expect_write = in_valid && !expect_fall;
  assign pop          = rd_en && out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid    <= 1'b0;
      ram_entries    <= 0;
      read_in_flight <= 1'b0;
      buffered       <= 0;
      entries        <= 0;
      write_address  <= '0;
      read_address   <= '0;
    end else begin
      stage_valid    <= wr_en;
      ram_entries    <= ram_entries + int'(expect_write) - int'(expect_read);
      read_in_flight <= expect_read;
      buffered       <= buffered - int'(pop) + int'(read_in_flight) + int'(expect_fall);
      entries        <= entries + int'(wr_en) - int'(pop);
      write_address  <= write_address + ADDR_W'(expect_write);
      read_address   <= read_address + ADDR_W'(expect_read);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) stage_data <= wr_data;
  end

  // ==========================================================================
  // RAM controls from registers
  // ==========================================================================

  a_ram_read_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en == expect_read);

  a_ram_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_rd_en || ram_rd_addr == read_address);

  a_ram_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en == expect_write);

  a_ram_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_wr_en || (ram_wr_addr == write_address && ram_wr_data == in_data));

  // ==========================================================================
  // Overflow, underflow and count
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      entries + int'(wr_en) - int'(pop) <= DEPTH && ram_entries <= DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pop || (entries != 0 && buffered != 0));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered + int'(read_in_flight) <= BUFFER_DEPTH);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (buffered != 0));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == entries);

  a_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      entries == int'(WRITE_STAGE != 0 && stage_valid) + ram_entries + int'(read_in_flight) +
      buffered);

  // ==========================================================================
  // Order and rate
  // ==========================================================================

  logic [ WIDTH-1:0] written[DEPTH];
  logic [ADDR_W-1:0] written_tail;
  logic [ADDR_W-1:0] written_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_tail <= '0;
      written_head <= '0;
    end else begin
      if (wr_en) begin
        written[written_tail] <= wr_data;
        written_tail <= written_tail + 1'b1;
      end
      if (pop) written_head <= written_head + 1'b1;
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || out_data == written[written_head]);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !rd_en |=> out_valid && $stable(out_data));

  // One pop per cycle is sustained while two or more entries are held
  a_pop_rate :
  assert property (@(posedge clk) disable iff (!rst_n) pop && count >= 2 |=> out_valid);

  c_fall_through :
  cover property (@(posedge clk) disable iff (!rst_n) expect_fall);

  c_landing_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) read_in_flight && expect_fall);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffered == BUFFER_DEPTH);

endmodule

bind jf_reclaim_fifo jf_reclaim_fifo_chk #(
    .DEPTH      (DEPTH),
    .ADDR_W     (ADDR_W),
    .WIDTH      (WIDTH),
    .WRITE_STAGE(WRITE_STAGE)
) u_reclaim_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_en      (wr_en),
    .wr_data    (wr_data),
    .rd_en      (rd_en),
    .out_valid  (out_valid),
    .out_data   (out_data),
    .count      (count),
    .ram_wr_en  (u_ram.wr_en),
    .ram_wr_addr(u_ram.wr_addr),
    .ram_wr_data(u_ram.wr_data),
    .ram_rd_en  (u_ram.rd_en),
    .ram_rd_addr(u_ram.rd_addr)
);
