// ============================================================================
// jf_reclaim_fifo.v : RAM FIFO with a registered two-entry head
// ============================================================================

module jf_reclaim_fifo #(
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    parameter integer WIDTH  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    output wire [ ADDR_W:0] count
);

  // DEPTH must be a power of two, so the pointers wrap on their own
  reg  [ADDR_W-1:0] wr_ptr;
  reg  [ADDR_W-1:0] rd_ptr;
  reg  [  ADDR_W:0] ram_level;
  reg               fetch_valid;
  reg               head_valid;
  reg               next_valid;
  reg  [ WIDTH-1:0] head_data;
  reg  [ WIDTH-1:0] next_data;
  wire [ WIDTH-1:0] ram_rd_data;

  wire              take = rd_en && head_valid;
  wire              keep_head = head_valid && !take;

  // Fetch only when the head registers will have room for the data next cycle
  wire [       1:0] held = {1'b0, head_valid} + {1'b0, next_valid} + {1'b0, fetch_valid};
  wire              room = (held < 2'd2) || (held == 2'd2 && take);
  wire              fetch = (ram_level != {(ADDR_W + 1) {1'b0}}) && room;

  // ==========================================================================
  // Storage
  // ==========================================================================

  jf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr),
      .wr_data(wr_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= {ADDR_W{1'b0}};
      rd_ptr    <= {ADDR_W{1'b0}};
      ram_level <= {(ADDR_W + 1) {1'b0}};
    end else begin
      wr_ptr    <= wr_ptr + {{(ADDR_W - 1) {1'b0}}, wr_en};
      rd_ptr    <= rd_ptr + {{(ADDR_W - 1) {1'b0}}, fetch};
      ram_level <= ram_level + {{ADDR_W{1'b0}}, wr_en} - {{ADDR_W{1'b0}}, fetch};
    end
  end

  // ==========================================================================
  // Head registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      head_valid  <= 1'b0;
      next_valid  <= 1'b0;
    end else begin
      fetch_valid <= fetch;
      if (keep_head) begin
        next_valid <= next_valid || fetch_valid;
      end else if (next_valid) begin
        head_valid <= 1'b1;
        next_valid <= fetch_valid;
      end else begin
        head_valid <= fetch_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (keep_head) begin
      if (!next_valid) begin
        next_data <= ram_rd_data;
      end
    end else if (next_valid) begin
      head_data <= next_data;
      next_data <= ram_rd_data;
    end else begin
      head_data <= ram_rd_data;
    end
  end

  assign out_valid = head_valid;
  assign out_data = head_data;
  assign count = ram_level + {{ADDR_W{1'b0}}, fetch_valid} + {{ADDR_W{1'b0}}, head_valid} +
      {{ADDR_W{1'b0}}, next_valid};

endmodule
