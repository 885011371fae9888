// ============================================================================
// jf_deq_chk.sv : credit, grant and dequeue stream assertions
// ============================================================================

module jf_deq_chk (
    clk,
    rst_n,
    regs_init_done,
    aft_pop_valid,
    deq_grant,
    deq_balance,
    deq_idle,
    pop_valid_q,
    fifo_level,
    fifo_read,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam signed [JF_BALANCE_W-1:0] BALANCE_FLOOR = -768;
  localparam logic [JF_DEQ_FIFO_AW:0]  FIFO_FULL     = (JF_DEQ_FIFO_AW + 1)'(JF_DEQ_FIFO_DEPTH);

  input logic                              clk;
  input logic                              rst_n;
  input logic                              regs_init_done;
  input logic                              aft_pop_valid;
  input logic                              deq_grant;
  input logic [JF_BALANCE_W-1:0]           deq_balance;
  input logic                              deq_idle;
  input logic                              pop_valid_q;
  input logic [JF_DEQ_FIFO_AW:0]           fifo_level;
  input logic                              fifo_read;
  input logic                              m_deq_tvalid;
  input logic                              m_deq_tready;
  input logic [JF_DEQ_DATA_W-1:0]          m_deq_tdata;
  // verilog_format: on

  wire signed [JF_BALANCE_W-1:0] balance = deq_balance;

  // ==========================================================================
  // Credits and grant
  // ==========================================================================

  a_balance_floor :
  assert property (@(posedge clk) disable iff (!rst_n) balance >= BALANCE_FLOOR);

  a_grant_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) deq_grant |-> balance > 0);

  a_pop_granted :
  assert property (@(posedge clk) disable iff (!rst_n) aft_pop_valid |-> deq_grant);

  a_no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_init_done |=> !deq_grant);

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid_q && (fifo_level == FIFO_FULL) |-> fifo_read);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_idle == ((fifo_level == '0) && !pop_valid_q));

  // ==========================================================================
  // Dequeue stream
  // ==========================================================================

  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_deq_tvalid && !m_deq_tready |=> m_deq_tvalid && $stable(
      m_deq_tdata
  ));

  a_tvalid_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_init_done |-> !m_deq_tvalid);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_deq_tvalid |-> m_deq_tdata[JF_DEQ_DATA_W-1:JF_DEQ_KEY_LSB+JF_KEY_W] == '0);

endmodule

bind jf_deq jf_deq_chk u_deq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_init_done(regs_init_done),
    .aft_pop_valid (aft_pop_valid),
    .deq_grant     (deq_grant),
    .deq_balance   (deq_balance),
    .deq_idle      (deq_idle),
    .pop_valid_q   (pop_valid_q),
    .fifo_level    (fifo_level),
    .fifo_read     (fifo_read),
    .m_deq_tvalid  (m_deq_tvalid),
    .m_deq_tready  (m_deq_tready),
    .m_deq_tdata   (m_deq_tdata)
);
