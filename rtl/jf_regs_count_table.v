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
    read_data_valid,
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
  output wire                   read_data_valid;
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

  reg                    valid_c2;
  reg  [JF_QUEUE_AW-1:0] queue_c2;
  reg  [   AMOUNT_W-1:0] amount_c2;
  reg  [     WORD_W-1:0] table_data_c2;
  reg                    hit_c3_c2;
  reg                    hit_c4_c2;
  reg                    hit_c5_c2;

  reg                    write_valid_c3;
  reg  [    WORD_AW-1:0] write_word_c3;
  reg  [     WORD_W-1:0] write_data_c3;

  reg                    valid_c4;
  reg  [    WORD_AW-1:0] word_c4;
  reg  [     WORD_W-1:0] data_c4;

  reg  [     WORD_W-1:0] data_c5;

  wire [    WORD_AW-1:0] word_c0 = queue_c0[JF_QUEUE_AW-1:1];
  wire [    WORD_AW-1:0] word_c1 = queue_c1[JF_QUEUE_AW-1:1];
  wire [    WORD_AW-1:0] word_c2 = queue_c2[JF_QUEUE_AW-1:1];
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

  // C1: table word out of the banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1  <= 1'b0;
      queue_c1  <= {JF_QUEUE_AW{1'b0}};
      amount_c1 <= {AMOUNT_W{1'b0}};
    end else begin
      valid_c1  <= valid_c0;
      queue_c1  <= queue_c0;
      amount_c1 <= amount_c0;
    end
  end

  // C2: the table word is registered straight from the banks. The three
  // events ahead, in C2 to C4 here, write too late for the read in C0, so
  // their word matches are registered now and their data forwarded in C2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2      <= 1'b0;
      queue_c2      <= {JF_QUEUE_AW{1'b0}};
      amount_c2     <= {AMOUNT_W{1'b0}};
      table_data_c2 <= {WORD_W{1'b0}};
      hit_c3_c2     <= 1'b0;
      hit_c4_c2     <= 1'b0;
      hit_c5_c2     <= 1'b0;
    end else begin
      valid_c2      <= valid_c1;
      queue_c2      <= queue_c1;
      amount_c2     <= amount_c1;
      table_data_c2 <= table_rd_data;
      hit_c3_c2     <= valid_c2 && (word_c2 == word_c1);
      hit_c4_c2     <= write_valid_c3 && (write_word_c3 == word_c1);
      hit_c5_c2     <= valid_c4 && (word_c4 == word_c1);
    end
  end

  // Forwarding, youngest write first
  wire [WORD_W-1:0] base_c2 = hit_c3_c2 ? write_data_c3 :
      hit_c4_c2 ? data_c4 : (hit_c5_c2 ? data_c5 : table_data_c2);
  wire odd_c2 = queue_c2[0];
  wire [COUNT_W-1:0] old_c2 = odd_c2 ? base_c2[WORD_W-1:COUNT_W] : base_c2[COUNT_W-1:0];
  wire [COUNT_W-1:0] sum_c2 = old_c2 + {{(COUNT_W - AMOUNT_W) {1'b0}}, amount_c2};
  wire [ WORD_W-1:0] next_c2 = odd_c2 ? {sum_c2, base_c2[COUNT_W-1:0]} :
      {base_c2[WORD_W-1:COUNT_W], sum_c2};

  // C3: write port of the table and the copy, sweep included
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_c3 <= 1'b0;
      write_word_c3  <= {WORD_AW{1'b0}};
      write_data_c3  <= {WORD_W{1'b0}};
    end else if (sweep_active_q) begin
      write_valid_c3 <= 1'b1;
      write_word_c3  <= sweep_word_q;
      write_data_c3  <= {WORD_W{1'b0}};
    end else begin
      write_valid_c3 <= valid_c2;
      write_word_c3  <= word_c2;
      write_data_c3  <= next_c2;
    end
  end

  // C4 and C5: words written in the two previous cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c4 <= 1'b0;
      word_c4  <= {WORD_AW{1'b0}};
      data_c4  <= {WORD_W{1'b0}};
      data_c5  <= {WORD_W{1'b0}};
    end else begin
      valid_c4 <= write_valid_c3;
      word_c4  <= write_word_c3;
      data_c4  <= write_data_c3;
      data_c5  <= data_c4;
    end
  end

  // ==========================================================================
  // Copy read address
  // ==========================================================================

  reg               read_valid_r0;
  reg [WORD_AW-1:0] read_word_r0;
  reg               read_odd_r0;
  reg               read_valid_r1;
  reg               read_odd_r1;
  reg               read_valid_r2;
  reg               read_odd_r2;
  reg [ WORD_W-1:0] read_word_data_r2;

  // R0: registered address into the banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r0 <= 1'b0;
      read_word_r0  <= {WORD_AW{1'b0}};
      read_odd_r0   <= 1'b0;
    end else begin
      read_valid_r0 <= read_valid;
      if (read_valid) begin
        read_word_r0 <= read_queue[JF_QUEUE_AW-1:1];
        read_odd_r0  <= read_queue[0];
      end
    end
  end

  // ==========================================================================
  // Table and read copy
  // ==========================================================================

  wire [WORD_W-1:0] copy_rd_data;

  jf_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (WORD_W),
      .ADDR_W(WORD_AW)
  ) u_table (
      .clk    (clk),
      .wr_en  (write_valid_c3),
      .wr_addr(write_word_c3),
      .wr_data(write_data_c3),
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
      .wr_en  (write_valid_c3),
      .wr_addr(write_word_c3),
      .wr_data(write_data_c3),
      .rd_en  (read_valid_r0),
      .rd_addr(read_word_r0),
      .rd_data(copy_rd_data)
  );

  // ==========================================================================
  // Copy read data
  // ==========================================================================

  // R1: copy word out of the banks, R2: registered word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r1     <= 1'b0;
      read_odd_r1       <= 1'b0;
      read_valid_r2     <= 1'b0;
      read_odd_r2       <= 1'b0;
      read_word_data_r2 <= {WORD_W{1'b0}};
    end else begin
      read_valid_r1 <= read_valid_r0;
      read_odd_r1   <= read_odd_r0;
      read_valid_r2 <= read_valid_r1;
      read_odd_r2   <= read_odd_r1;
      if (read_valid_r1) begin
        read_word_data_r2 <= copy_rd_data;
      end
    end
  end

  assign read_data_valid = read_valid_r2;
  assign read_data = read_odd_r2 ? read_word_data_r2[WORD_W-1:COUNT_W] :
      read_word_data_r2[COUNT_W-1:0];

endmodule
