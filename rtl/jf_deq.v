// ============================================================================
// jf_deq.v : dequeue handoff, credits and output FIFO
// ============================================================================

module jf_deq (
    clk,
    rst_n,
    regs_init_done,
    regs_credit_limit,
    regs_credit_load,
    mac_credit_valid,
    mac_credit_count,
    aft_pop_valid,
    aft_pop_queue,
    aft_pop_key,
    aft_pop_payload,
    deq_grant,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata,
    deq_balance,
    deq_idle
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            regs_init_done;
  input  wire [JF_BALANCE_W-1:0]         regs_credit_limit;
  input  wire                            regs_credit_load;
  input  wire                            mac_credit_valid;
  input  wire [JF_CREDIT_W-1:0]          mac_credit_count;
  input  wire                            aft_pop_valid;
  input  wire [JF_QUEUE_AW-1:0]          aft_pop_queue;
  input  wire [JF_KEY_W-1:0]             aft_pop_key;
  input  wire [JF_PAY_W-1:0]             aft_pop_payload;
  output wire                            deq_grant;
  output wire                            m_deq_tvalid;
  input  wire                            m_deq_tready;
  output wire [JF_DEQ_DATA_W-1:0]        m_deq_tdata;
  output wire [JF_BALANCE_W-1:0]         deq_balance;
  output wire                            deq_idle;
  // verilog_format: on

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam integer FIFO_W     = JF_QID_W + JF_LEN_W + JF_HANDLE_W + JF_KEY_W;
  localparam integer RESERVED_W = JF_DEQ_DATA_W - FIFO_W;
  localparam integer SUM_W      = JF_BALANCE_W + 1;
  localparam integer ROOM_LAST  = JF_DEQ_FIFO_DEPTH - 1;
  // verilog_format: on

  localparam [JF_DEQ_FIFO_AW:0] ROOM_LEVEL = ROOM_LAST[JF_DEQ_FIFO_AW:0];

  // ==========================================================================
  // Port opening
  // ==========================================================================

  reg ports_open_q;

  // The block's ports open one cycle after regs_init_done, and credit returns
  // count from that cycle on like every other transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= regs_init_done;
    end
  end

  // ==========================================================================
  // Pop register
  // ==========================================================================

  reg pop_valid_q;
  reg [JF_QID_W-1:0] pop_queue_q;
  reg [JF_LEN_W-1:0] pop_len_q;
  reg [JF_HANDLE_W-1:0] pop_handle_q;
  reg [JF_KEY_W-1:0] pop_key_q;
  reg [JF_UNITS_W-1:0] pop_units_q;

  wire [JF_LEN_W-1:0] pop_len = aft_pop_payload[JF_PAY_LEN_LSB+:JF_LEN_W];
  wire [JF_UNITS_W-1:0] pop_units =
      {1'b0, pop_len[JF_LEN_W-1:6]} + {{(JF_UNITS_W - 1) {1'b0}}, |pop_len[5:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q  <= 1'b0;
      pop_queue_q  <= {JF_QID_W{1'b0}};
      pop_len_q    <= {JF_LEN_W{1'b0}};
      pop_handle_q <= {JF_HANDLE_W{1'b0}};
      pop_key_q    <= {JF_KEY_W{1'b0}};
      pop_units_q  <= {JF_UNITS_W{1'b0}};
    end else begin
      pop_valid_q  <= aft_pop_valid;
      pop_queue_q  <= {{(JF_QID_W - JF_QUEUE_AW) {1'b0}}, aft_pop_queue};
      pop_len_q    <= pop_len;
      pop_handle_q <= aft_pop_payload[JF_PAY_HANDLE_LSB+:JF_HANDLE_W];
      pop_key_q    <= aft_pop_key;
      pop_units_q  <= aft_pop_valid ? pop_units : {JF_UNITS_W{1'b0}};
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  wire [      FIFO_W-1:0] fifo_head;
  wire                    fifo_empty;
  wire                    fifo_full_unused;
  wire [JF_DEQ_FIFO_AW:0] fifo_level;

  jf_fifo #(
      .DEPTH(JF_DEQ_FIFO_DEPTH),
      .AW   (JF_DEQ_FIFO_AW),
      .WIDTH(FIFO_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (pop_valid_q),
      .wr_data({pop_key_q, pop_handle_q, pop_len_q, pop_queue_q}),
      .rd_en  (m_deq_tready && ports_open_q),
      .rd_data(fifo_head),
      .empty  (fifo_empty),
      .full   (fifo_full_unused),
      .count  (fifo_level)
  );

  assign m_deq_tvalid = !fifo_empty && ports_open_q;
  assign m_deq_tdata  = {{RESERVED_W{1'b0}}, fifo_head};

  wire fifo_read = m_deq_tvalid && m_deq_tready;
  wire [JF_DEQ_FIFO_AW:0] fifo_level_next =
      fifo_level + {{JF_DEQ_FIFO_AW{1'b0}}, pop_valid_q} - {{JF_DEQ_FIFO_AW{1'b0}}, fifo_read};

  // ==========================================================================
  // Credit balance
  // ==========================================================================

  reg [JF_BALANCE_W-1:0] balance_q;

  wire credit_add = mac_credit_valid && ports_open_q;

  wire signed [SUM_W-1:0] balance_ext = {balance_q[JF_BALANCE_W-1], balance_q};
  wire signed [SUM_W-1:0] limit_ext = {regs_credit_limit[JF_BALANCE_W-1], regs_credit_limit};
  wire signed [SUM_W-1:0] credit_ext = {{(SUM_W - JF_CREDIT_W) {1'b0}}, mac_credit_count};
  wire signed [SUM_W-1:0] debit_ext = {{(SUM_W - JF_UNITS_W) {1'b0}}, pop_units_q};

  // The cap compare and the candidate balances are formed side by side, so
  // one adder stands between the inputs and the next balance.
  wire signed [SUM_W-1:0] over_limit = balance_ext + credit_ext - limit_ext;
  wire signed [SUM_W-1:0] capped_next = limit_ext - debit_ext;
  wire signed [SUM_W-1:0] credited_next = balance_ext + credit_ext - debit_ext;
  wire signed [SUM_W-1:0] uncredited_next = balance_ext - debit_ext;

  reg signed [SUM_W-1:0] balance_next;
  always @(*) begin
    if (regs_credit_load) begin
      balance_next = limit_ext;
    end else if (!credit_add) begin
      balance_next = uncredited_next;
    end else if (over_limit > 0) begin
      balance_next = capped_next;
    end else begin
      balance_next = credited_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= JF_DEF_CREDIT_LIMIT;
    end else begin
      balance_q <= balance_next[JF_BALANCE_W-1:0];
    end
  end

  assign deq_balance = balance_q;

  // ==========================================================================
  // Grant
  // ==========================================================================

  reg grant_q;

  // The grant registered here covers the next cycle. A pop decided then is
  // written two cycles later, behind the pop deciding now, so room is kept
  // for both.
  wire room_next = (fifo_level_next + {{JF_DEQ_FIFO_AW{1'b0}}, aft_pop_valid}) <= ROOM_LEVEL;

  // The pop deciding now is charged against the grant before its debit
  // lands, so at most one descriptor is ever granted beyond the credits.
  // Each candidate balance is summed again with the pop's units, entered as
  // the inverted len[13:6] and a carry-in, so a single carry-save sum and
  // one adder stand between the inputs and the grant.
  wire signed [SUM_W-1:0] minus_len = ~{{(SUM_W - JF_LEN_W + 6) {1'b0}}, pop_len[JF_LEN_W-1:6]};
  wire signed [SUM_W-1:0] len_carry = {{(SUM_W - 1) {1'b0}}, ~|pop_len[5:0]};

  wire signed [SUM_W-1:0] capped_after = limit_ext - debit_ext + minus_len + len_carry;
  wire signed [SUM_W-1:0] credited_after =
      balance_ext + credit_ext - debit_ext + minus_len + len_carry;
  wire signed [SUM_W-1:0] uncredited_after = balance_ext - debit_ext + minus_len + len_carry;

  reg signed [SUM_W-1:0] balance_after;
  always @(*) begin
    if (regs_credit_load) begin
      balance_after = limit_ext + minus_len + len_carry;
    end else if (!credit_add) begin
      balance_after = uncredited_after;
    end else if (over_limit > 0) begin
      balance_after = capped_after;
    end else begin
      balance_after = credited_after;
    end
  end

  wire credit_left = aft_pop_valid ? (balance_after > 0) : (balance_next > 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= ports_open_q && credit_left && room_next;
    end
  end

  assign deq_grant = grant_q;
  assign deq_idle  = fifo_empty && !pop_valid_q;

endmodule
