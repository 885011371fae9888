// ============================================================================
// jf_shp_deq_chk.sv : shaper output FIFO and dequeue stream assertions
// ============================================================================

module jf_shp_deq_chk (
    clk,
    rst_n,
    qm_deq_valid,
    qm_deq_data,
    qm_deq_time,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata,
    m_deq_tuser,
    deq_credit,
    fifo_full,
    fifo_level,
    fifo_read
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  localparam integer BEAT_W = JF_SHP_DEQ_RANK_LSB + JF_SHP_RANK_W;
  localparam integer WORD_W = JF_SHP_DEQ_USER_W + JF_SHP_DEQ_DATA_W;
  localparam logic [JF_SHP_DEQ_FIFO_AW:0] LEVEL_MAX = (JF_SHP_DEQ_FIFO_AW + 1)'(JF_SHP_DEQ_FIFO_DEPTH);

  input logic                              clk;
  input logic                              rst_n;
  input logic                              qm_deq_valid;
  input logic [JF_SHP_DEQ_DATA_W-1:0]      qm_deq_data;
  input logic [JF_SHP_ETIME_W-1:0]         qm_deq_time;
  input logic                              m_deq_tvalid;
  input logic                              m_deq_tready;
  input logic [JF_SHP_DEQ_DATA_W-1:0]      m_deq_tdata;
  input logic [JF_SHP_DEQ_USER_W-1:0]      m_deq_tuser;
  input logic                              deq_credit;
  input logic                              fifo_full;
  input logic [JF_SHP_DEQ_FIFO_AW:0]       fifo_level;
  input logic                              fifo_read;
  // verilog_format: on

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Beat order model
  // ==========================================================================

  // Beats leave in the order they were written, with the reserved bits
  // cleared and the decision time alongside
  logic [WORD_W-1:0] expected       [$];
  logic [WORD_W-1:0] written;
  logic [WORD_W-1:0] expected_head;
  int                expected_count;

  assign written = {qm_deq_time, {(JF_SHP_DEQ_DATA_W - BEAT_W) {1'b0}}, qm_deq_data[BEAT_W-1:0]};

  always_comb begin
    expected_count = expected.size();
    expected_head  = (expected_count != 0) ? expected[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (fifo_read && expected_count != 0) begin
        void'(expected.pop_front());
      end
      if (qm_deq_valid) begin
        expected.push_back(written);
      end
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  // The scheduler reserves a slot for every EXTRACT in flight
  a_write_has_room :
  assert property (qm_deq_valid |-> !fifo_full);

  a_level_bound :
  assert property (fifo_level <= LEVEL_MAX);

  a_level_model :
  assert property (fifo_level == ($bits(fifo_level))'(expected_count));

  a_tvalid_level :
  assert property (m_deq_tvalid == (fifo_level != '0));

  a_order :
  assert property (m_deq_tvalid |-> {m_deq_tuser, m_deq_tdata} == expected_head);

  // ==========================================================================
  // Dequeue stream and credits
  // ==========================================================================

  a_tvalid_hold :
  assert property (m_deq_tvalid && !m_deq_tready |=> m_deq_tvalid && $stable(
      {m_deq_tdata, m_deq_tuser}
  ));

  a_reserved_zero :
  assert property (m_deq_tvalid |-> m_deq_tdata[JF_SHP_DEQ_DATA_W-1:BEAT_W] == '0);

  a_read_is_transfer :
  assert property (fifo_read == (m_deq_tvalid && m_deq_tready));

  a_credit_per_beat :
  assert property (fifo_read |=> deq_credit);

  a_credit_after_beat :
  assert property (deq_credit |-> $past(fifo_read));

endmodule

bind jf_shp_deq jf_shp_deq_chk u_deq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .qm_deq_valid(qm_deq_valid),
    .qm_deq_data (qm_deq_data),
    .qm_deq_time (qm_deq_time),
    .m_deq_tvalid(m_deq_tvalid),
    .m_deq_tready(m_deq_tready),
    .m_deq_tdata (m_deq_tdata),
    .m_deq_tuser (m_deq_tuser),
    .deq_credit  (deq_credit),
    .fifo_full   (fifo_full),
    .fifo_level  (fifo_level),
    .fifo_read   (fifo_read)
);
