// ============================================================================
// jf_shp_deq.v : shaper output FIFO and dequeue stream
// ============================================================================

module jf_shp_deq (
    clk,
    rst_n,
    qm_deq_valid,
    qm_deq_data,
    qm_deq_time,
    m_deq_tvalid,
    m_deq_tready,
    m_deq_tdata,
    m_deq_tuser,
    deq_credit
);

  // verilog_format: off
`include "jf_shp_params.vh"
`include "jf_shp_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            qm_deq_valid;
  input  wire [JF_SHP_DEQ_DATA_W-1:0]    qm_deq_data;
  input  wire [JF_SHP_ETIME_W-1:0]       qm_deq_time;
  output wire                            m_deq_tvalid;
  input  wire                            m_deq_tready;
  output wire [JF_SHP_DEQ_DATA_W-1:0]    m_deq_tdata;
  output wire [JF_SHP_DEQ_USER_W-1:0]    m_deq_tuser;
  output wire                            deq_credit;

  // ==========================================================================
  // Widths
  // ==========================================================================

  // The reserved bits of the beat are not stored
  localparam integer BEAT_W     = JF_SHP_DEQ_RANK_LSB + JF_SHP_RANK_W;
  localparam integer RESERVED_W = JF_SHP_DEQ_DATA_W - BEAT_W;
  localparam integer FIFO_W     = JF_SHP_DEQ_USER_W + BEAT_W;
  // verilog_format: on

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  wire [          FIFO_W-1:0] fifo_head;
  wire                        fifo_empty;
  wire                        fifo_full;
  wire [JF_SHP_DEQ_FIFO_AW:0] fifo_level;
  wire                        fifo_read;

  // Every EXTRACT in flight holds an output credit, so a write never meets a
  // full FIFO. The level and full flag are watched by the bound checker only.
  wire                        unused_fifo = &{1'b0, fifo_full, fifo_level};
  wire [      RESERVED_W-1:0] unused_reserved = qm_deq_data[JF_SHP_DEQ_DATA_W-1:BEAT_W];

  jf_fifo #(
      .DEPTH(JF_SHP_DEQ_FIFO_DEPTH),
      .AW   (JF_SHP_DEQ_FIFO_AW),
      .WIDTH(FIFO_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (qm_deq_valid),
      .wr_data({qm_deq_time, qm_deq_data[BEAT_W-1:0]}),
      .rd_en  (m_deq_tready),
      .rd_data(fifo_head),
      .empty  (fifo_empty),
      .full   (fifo_full),
      .count  (fifo_level)
  );

  assign m_deq_tvalid = !fifo_empty;
  assign m_deq_tdata  = {{RESERVED_W{1'b0}}, fifo_head[BEAT_W-1:0]};
  assign m_deq_tuser  = fifo_head[FIFO_W-1:BEAT_W];
  assign fifo_read    = m_deq_tvalid && m_deq_tready;

  // ==========================================================================
  // Credit return
  // ==========================================================================

  reg credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= fifo_read;
    end
  end

  assign deq_credit = credit_q;

endmodule
