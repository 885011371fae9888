// ============================================================================
// jf_shp_regs_count.v : per-queue 32-bit counter table
// ============================================================================

module jf_shp_regs_count #(
    parameter integer AMOUNT_W = 1
) (
    clk,
    rst_n,
    event_valid,
    event_queue,
    event_amount,
    read_request,
    read_queue,
    read_done,
    read_data,
    sweep_done
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            event_valid;
  input  wire [JF_SHP_QUEUE_AW-1:0]      event_queue;
  input  wire [AMOUNT_W-1:0]             event_amount;
  input  wire                            read_request;
  input  wire [JF_SHP_QUEUE_AW-1:0]      read_queue;
  output wire                            read_done;
  output wire [JF_SHP_COUNTER_W-1:0]     read_data;
  output wire                            sweep_done;

  localparam integer COUNT_W = JF_SHP_COUNTER_W;
  localparam integer QAW     = JF_SHP_QUEUE_AW;
  localparam integer LAST      = JF_SHP_QUEUES - 1;
  localparam [QAW-1:0] LAST_QUEUE = LAST[QAW-1:0];
  // verilog_format: on

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Sweep
  reg                 sweep_active_q;
  reg                 sweep_done_q;
  reg  [     QAW-1:0] sweep_queue_q;

  // C0: event or read, table read
  reg                 event_c0;
  reg                 read_c0;
  reg  [     QAW-1:0] queue_c0;
  reg  [AMOUNT_W-1:0] amount_c0;
  reg                 read_busy_q;
  wire                read_take;

  // C1: forwarding and sum
  reg                 event_c1;
  reg                 read_c1;
  reg  [     QAW-1:0] queue_c1;
  reg  [AMOUNT_W-1:0] amount_c1;
  reg                 hit_c2_c1;
  reg                 hit_c3_c1;
  wire [ COUNT_W-1:0] table_rd_data;
  wire [ COUNT_W-1:0] base_c1;
  wire [ COUNT_W-1:0] sum_c1;

  // C2: table write, read result
  reg                 write_c2;
  reg  [     QAW-1:0] queue_c2;
  reg  [ COUNT_W-1:0] data_c2;
  reg                 read_done_q;
  reg  [ COUNT_W-1:0] read_data_q;

  // C3: word written in the cycle before
  reg  [ COUNT_W-1:0] data_c3;

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  // The sweep writes through the C2 registers, so the table's write address
  // always comes straight from a flip-flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_done_q   <= 1'b0;
      sweep_queue_q  <= {QAW{1'b0}};
    end else begin
      sweep_done_q <= !sweep_active_q;
      if (sweep_active_q) begin
        sweep_queue_q <= sweep_queue_q + 1'b1;
        if (sweep_queue_q == LAST_QUEUE) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_done = sweep_done_q;

  // ==========================================================================
  // C0: event register
  // ==========================================================================

  // A read takes a cycle in which no event enters, and is then carried down
  // the pipeline like an event that adds nothing, so it sees every event
  // ahead of it through the same forwarding
  assign read_take  = read_request && !read_busy_q && !event_valid && sweep_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_c0    <= 1'b0;
      read_c0     <= 1'b0;
      queue_c0    <= {QAW{1'b0}};
      amount_c0   <= {AMOUNT_W{1'b0}};
      read_busy_q <= 1'b0;
    end else begin
      event_c0  <= event_valid && sweep_done_q;
      read_c0   <= read_take;
      queue_c0  <= event_valid ? event_queue : read_queue;
      amount_c0 <= event_amount;
      if (read_take) begin
        read_busy_q <= 1'b1;
      end else if (read_done_q) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // C1: forwarding and sum
  // ==========================================================================

  // The two writes ahead are not yet in the word read in C0. Their matches
  // are found one cycle early to keep the compare off the RAM output.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_c1  <= 1'b0;
      read_c1   <= 1'b0;
      queue_c1  <= {QAW{1'b0}};
      amount_c1 <= {AMOUNT_W{1'b0}};
      hit_c2_c1 <= 1'b0;
      hit_c3_c1 <= 1'b0;
    end else begin
      event_c1  <= event_c0;
      read_c1   <= read_c0;
      queue_c1  <= queue_c0;
      amount_c1 <= amount_c0;
      hit_c2_c1 <= event_c1 && (queue_c1 == queue_c0);
      hit_c3_c1 <= write_c2 && (queue_c2 == queue_c0);
    end
  end

  assign base_c1 = hit_c2_c1 ? data_c2 : (hit_c3_c1 ? data_c3 : table_rd_data);
  assign sum_c1  = base_c1 + {{(COUNT_W - AMOUNT_W) {1'b0}}, amount_c1};

  // ==========================================================================
  // C2: table write and read result
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_c2    <= 1'b0;
      queue_c2    <= {QAW{1'b0}};
      data_c2     <= {COUNT_W{1'b0}};
      data_c3     <= {COUNT_W{1'b0}};
      read_done_q <= 1'b0;
      read_data_q <= {COUNT_W{1'b0}};
    end else begin
      write_c2    <= sweep_active_q || event_c1;
      queue_c2    <= sweep_active_q ? sweep_queue_q : queue_c1;
      data_c2     <= sweep_active_q ? {COUNT_W{1'b0}} : sum_c1;
      data_c3     <= data_c2;
      read_done_q <= read_c1;
      if (read_c1) begin
        read_data_q <= base_c1;
      end
    end
  end

  assign read_done = read_done_q;
  assign read_data = read_data_q;

  // ==========================================================================
  // Counter table
  // ==========================================================================

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_QUEUES),
      .WIDTH (COUNT_W),
      .ADDR_W(QAW)
  ) u_table (
      .clk    (clk),
      .wr_en  (write_c2),
      .wr_addr(queue_c2),
      .wr_data(data_c2),
      .rd_en  (event_c0 || read_c0),
      .rd_addr(queue_c0),
      .rd_data(table_rd_data)
  );

endmodule
