// ============================================================================
// jf_reclaim_fifo.v : RAM FIFO with a three-entry read-ahead buffer
// ============================================================================

module jf_reclaim_fifo #(
    parameter integer DEPTH       = 64,
    parameter integer ADDR_W      = 6,
    parameter integer WIDTH       = 8,
    parameter integer WRITE_STAGE = 0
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

  // verilog_format: off
  localparam integer    BUFFER_DEPTH = 3;
  localparam [ADDR_W:0] LEVEL_ZERO   = {(ADDR_W + 1) {1'b0}};
  // verilog_format: on

  // ==========================================================================
  // Write stage
  // ==========================================================================

  wire             in_valid;
  wire [WIDTH-1:0] in_data;

  // A producer whose write data comes from another unit's RAM sets WRITE_STAGE,
  // so that data is registered here before it reaches this RAM. The entry is
  // counted from the cycle after wr_en either way.
  generate
    if (WRITE_STAGE != 0) begin : g_write_stage
      reg             stage_valid;
      reg [WIDTH-1:0] stage_data;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid <= 1'b0;
        end else begin
          stage_valid <= wr_en;
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          stage_data <= wr_data;
        end
      end

      assign in_valid = stage_valid;
      assign in_data  = stage_data;
    end else begin : g_write_direct
      assign in_valid = wr_en;
      assign in_data  = wr_data;
    end
  endgenerate

  // ==========================================================================
  // RAM controls
  // ==========================================================================

  // DEPTH must be a power of two, so the pointers wrap on their own
  reg  [      ADDR_W-1:0] wr_ptr;
  reg  [      ADDR_W-1:0] rd_ptr;
  reg  [        ADDR_W:0] ram_level;
  reg                     ram_any;
  reg                     rd_pending;
  reg  [BUFFER_DEPTH-1:0] held;
  reg  [        ADDR_W:0] level;
  wire [       WIDTH-1:0] ram_rd_data;
  wire                    buffer_room;
  wire                    ram_rd;
  wire                    fall_through;
  wire                    ram_wr;
  wire [        ADDR_W:0] ram_level_next;

  // The RAM sees only this unit's registers. The consumer's pop is left out of
  // the room test to keep it off the RAM enables, and three entries still
  // cover the one-cycle read latency at one pop per cycle.
  assign buffer_room = !held[BUFFER_DEPTH-1] && !(held[BUFFER_DEPTH-2] && rd_pending);
  assign ram_rd = ram_any && buffer_room;
  assign fall_through = in_valid && !ram_any && buffer_room;
  assign ram_wr = in_valid && !fall_through;
  assign ram_level_next = ram_level + {{ADDR_W{1'b0}}, ram_wr} - {{ADDR_W{1'b0}}, ram_rd};

  jf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= {ADDR_W{1'b0}};
      rd_ptr     <= {ADDR_W{1'b0}};
      ram_level  <= LEVEL_ZERO;
      ram_any    <= 1'b0;
      rd_pending <= 1'b0;
    end else begin
      wr_ptr     <= wr_ptr + {{(ADDR_W - 1) {1'b0}}, ram_wr};
      rd_ptr     <= rd_ptr + {{(ADDR_W - 1) {1'b0}}, ram_rd};
      ram_level  <= ram_level_next;
      ram_any    <= (ram_level_next != LEVEL_ZERO);
      rd_pending <= ram_rd;
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  reg     [BUFFER_DEPTH*WIDTH-1:0] buffer_data;
  wire                             take;
  wire    [      BUFFER_DEPTH-1:0] kept;
  wire    [      BUFFER_DEPTH-1:0] landed;
  wire    [      BUFFER_DEPTH-1:0] ram_slot;
  wire    [      BUFFER_DEPTH-1:0] in_slot;
  wire    [BUFFER_DEPTH*WIDTH-1:0] shifted;
  integer                          slot;

  // Entry 0 is the head. The RAM word lands behind the entries kept after the
  // pop, and a fall-through write behind that word.
  assign take = rd_en && held[0];
  assign kept = take ? {1'b0, held[BUFFER_DEPTH-1:1]} : held;
  assign landed = rd_pending ? {kept[BUFFER_DEPTH-2:0], 1'b1} : kept;
  assign ram_slot = rd_pending ? ~kept & {kept[BUFFER_DEPTH-2:0], 1'b1} : {BUFFER_DEPTH{1'b0}};
  assign in_slot = fall_through ? ~landed & {landed[BUFFER_DEPTH-2:0], 1'b1} : {BUFFER_DEPTH{1'b0}};
  assign shifted = {{WIDTH{1'b0}}, buffer_data[BUFFER_DEPTH*WIDTH-1:WIDTH]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {BUFFER_DEPTH{1'b0}};
    end else begin
      held <= landed | in_slot;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < BUFFER_DEPTH; slot = slot + 1) begin
      if (ram_slot[slot]) begin
        buffer_data[slot*WIDTH+:WIDTH] <= ram_rd_data;
      end else if (in_slot[slot]) begin
        buffer_data[slot*WIDTH+:WIDTH] <= in_data;
      end else if (take) begin
        buffer_data[slot*WIDTH+:WIDTH] <= shifted[slot*WIDTH+:WIDTH];
      end
    end
  end

  // ==========================================================================
  // Count
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= LEVEL_ZERO;
    end else begin
      level <= level + {{ADDR_W{1'b0}}, wr_en} - {{ADDR_W{1'b0}}, take};
    end
  end

  assign out_valid = held[0];
  assign out_data  = buffer_data[WIDTH-1:0];
  assign count     = level;

endmodule
