// ============================================================================
// jf_regs_count_table.v : per-queue 32-bit counter table
// ============================================================================

module jf_regs_count_table #(
    parameter integer AMOUNT_W = 16
) (
    clk,
    rst_n,
    event_valid,
    event_queue,
    event_amount,
    read_valid,
    read_queue,
    read_data,
    sweep_done
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  // Two queues share one table word, even queue in the low half
  localparam integer COUNT_W = 32;
  localparam integer WORD_W  = 2 * COUNT_W;
  localparam integer WORDS   = JF_QUEUES / 2;
  localparam integer WORD_AW = JF_QUEUE_AW - 1;

  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   event_valid;
  input  wire [JF_QUEUE_AW-1:0] event_queue;
  input  wire [   AMOUNT_W-1:0] event_amount;
  input  wire                   read_valid;
  input  wire [JF_QUEUE_AW-1:0] read_queue;
  output wire [    COUNT_W-1:0] read_data;
  output wire                   sweep_done;
// verilog_format: on

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  reg               sweep_active_q;
  reg [WORD_AW-1:0] sweep_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_word_q   <= {WORD_AW{1'b0}};
    end else if (sweep_active_q) begin
      sweep_word_q <= sweep_word_q + 1'b1;
      if (sweep_word_q == WORDS[WORD_AW-1:0] - 1'b1) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign sweep_done = !sweep_active_q;

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================

  reg                    valid_c0;
  reg  [JF_QUEUE_AW-1:0] queue_c0;
  reg  [   AMOUNT_W-1:0] amount_c0;

  reg                    valid_c1;
  reg  [JF_QUEUE_AW-1:0] queue_c1;
  reg  [   AMOUNT_W-1:0] amount_c1;
  reg                    hit_c2_c1;
  reg                    hit_c3_c1;

  reg                    valid_c2;
  reg  [    WORD_AW-1:0] word_c2;
  reg  [     WORD_W-1:0] data_c2;

  reg  [     WORD_W-1:0] data_c3;

  wire [    WORD_AW-1:0] word_c0 = queue_c0[JF_QUEUE_AW-1:1];
  wire [    WORD_AW-1:0] word_c1 = queue_c1[JF_QUEUE_AW-1:1];
  wire [     WORD_W-1:0] table_rd_data;

  // C0: event register, table read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c0  <= 1'b0;
      queue_c0  <= {JF_QUEUE_AW{1'b0}};
      amount_c0 <= {AMOUNT_W{1'b0}};
    end else begin
      valid_c0  <= event_valid && !sweep_active_q;
      queue_c0  <= event_queue;
      amount_c0 <= event_amount;
    end
  end

  // C1: the two events ahead are not yet in the RAM word read in C0, so their
  // words are forwarded. The matches are found one cycle early to keep the
  // compare off the RAM output path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1  <= 1'b0;
      queue_c1  <= {JF_QUEUE_AW{1'b0}};
      amount_c1 <= {AMOUNT_W{1'b0}};
      hit_c2_c1 <= 1'b0;
      hit_c3_c1 <= 1'b0;
    end else begin
      valid_c1  <= valid_c0;
      queue_c1  <= queue_c0;
      amount_c1 <= amount_c0;
      hit_c2_c1 <= valid_c1 && (word_c1 == word_c0);
      hit_c3_c1 <= valid_c2 && (word_c2 == word_c0);
    end
  end

  wire [WORD_W-1:0] base_c1 = hit_c2_c1 ? data_c2 : (hit_c3_c1 ? data_c3 : table_rd_data);
  wire odd_c1 = queue_c1[0];
  wire [COUNT_W-1:0] old_c1 = odd_c1 ? base_c1[WORD_W-1:COUNT_W] : base_c1[COUNT_W-1:0];
  wire [COUNT_W-1:0] sum_c1 = old_c1 + {{(COUNT_W - AMOUNT_W) {1'b0}}, amount_c1};
  wire [ WORD_W-1:0] next_c1 = odd_c1 ? {sum_c1, base_c1[COUNT_W-1:0]} :
      {base_c1[WORD_W-1:COUNT_W], sum_c1};

  // C2: table and copy write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
      word_c2  <= {WORD_AW{1'b0}};
      data_c2  <= {WORD_W{1'b0}};
    end else begin
      valid_c2 <= valid_c1;
      word_c2  <= word_c1;
      data_c2  <= next_c1;
    end
  end

  // C3: word written in the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_c3 <= {WORD_W{1'b0}};
    end else begin
      data_c3 <= data_c2;
    end
  end

  // ==========================================================================
  // Table and read copy
  // ==========================================================================

  wire               write_en = sweep_active_q || valid_c2;
  wire [WORD_AW-1:0] write_word = sweep_active_q ? sweep_word_q : word_c2;
  wire [ WORD_W-1:0] write_data = sweep_active_q ? {WORD_W{1'b0}} : data_c2;

  wire [ WORD_W-1:0] copy_rd_data;
  reg                read_odd_q;

  jf_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (WORD_W),
      .ADDR_W(WORD_AW)
  ) u_table (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(write_word),
      .wr_data(write_data),
      .rd_en  (valid_c0),
      .rd_addr(word_c0),
      .rd_data(table_rd_data)
  );

  jf_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (WORD_W),
      .ADDR_W(WORD_AW)
  ) u_copy (
      .clk    (clk),
      .wr_en  (write_en),
      .wr_addr(write_word),
      .wr_data(write_data),
      .rd_en  (read_valid),
      .rd_addr(read_queue[JF_QUEUE_AW-1:1]),
      .rd_data(copy_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_odd_q <= 1'b0;
    end else if (read_valid) begin
      read_odd_q <= read_queue[0];
    end
  end

  assign read_data = read_odd_q ? copy_rd_data[WORD_W-1:COUNT_W] : copy_rd_data[COUNT_W-1:0];

endmodule
