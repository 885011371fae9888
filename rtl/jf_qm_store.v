// ============================================================================
// jf_qm_store.v : queue manager tables and descriptor store arrays
// ============================================================================

module jf_qm_store (
    clk,
    tbl_rd_en,
    tbl_rd_queue,
    cfg_rd_data,
    st_rd_data,
    cfg_wr_en,
    st_wr_en,
    tbl_wr_queue,
    cfg_wr_data,
    st_wr_data,
    pay_wr_en,
    pay_wr_index,
    pay_wr_data,
    link_wr_en,
    link_wr_index,
    link_wr_next,
    aft_la_valid,
    aft_la_index,
    qm_la_payload,
    qm_la_next,
    rcl_walk_rd_valid,
    rcl_walk_rd_index,
    qm_walk_next_index,
    rcl_back_rd_valid,
    rcl_back_rd_index,
    qm_walk_prev_index
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer AW    = JF_QUEUE_AW;
  localparam integer IW    = JF_INDEX_W;
  // verilog_format: on

  // verilog_format: off
  input  wire                   clk;

  // Enqueue pipeline tables
  input  wire                   tbl_rd_en;
  input  wire [AW-1:0]          tbl_rd_queue;
  output wire [JF_QCFG_W-1:0]   cfg_rd_data;
  output wire [JF_ENQST_W-1:0]  st_rd_data;
  input  wire                   cfg_wr_en;
  input  wire                   st_wr_en;
  input  wire [AW-1:0]          tbl_wr_queue;
  input  wire [JF_QCFG_W-1:0]   cfg_wr_data;
  input  wire [JF_ENQST_W-1:0]  st_wr_data;

  // Commit writes
  input  wire                   pay_wr_en;
  input  wire [IW-1:0]          pay_wr_index;
  input  wire [JF_PAY_W-1:0]    pay_wr_data;
  input  wire                   link_wr_en;
  input  wire [IW-1:0]          link_wr_index;
  input  wire [JF_NEXT_W-1:0]   link_wr_next;

  // Look-ahead and walker reads
  input  wire                   aft_la_valid;
  input  wire [IW-1:0]          aft_la_index;
  output wire [JF_PAY_W-1:0]    qm_la_payload;
  output wire [JF_NEXT_W-1:0]   qm_la_next;
  input  wire                   rcl_walk_rd_valid;
  input  wire [IW-1:0]          rcl_walk_rd_index;
  output wire [IW-1:0]          qm_walk_next_index;
  input  wire                   rcl_back_rd_valid;
  input  wire [IW-1:0]          rcl_back_rd_index;
  output wire [IW-1:0]          qm_walk_prev_index;
  // verilog_format: on

  // ==========================================================================
  // Per-queue tables
  // ==========================================================================

  // Configuration
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_QCFG_W),
      .ADDR_W(AW)
  ) u_config (
      .clk    (clk),
      .wr_en  (cfg_wr_en),
      .wr_addr(tbl_wr_queue),
      .wr_data(cfg_wr_data),
      .rd_en  (tbl_rd_en),
      .rd_addr(tbl_rd_queue),
      .rd_data(cfg_rd_data)
  );

  // Enqueue state
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_ENQST_W),
      .ADDR_W(AW)
  ) u_enq_state (
      .clk    (clk),
      .wr_en  (st_wr_en),
      .wr_addr(tbl_wr_queue),
      .wr_data(st_wr_data),
      .rd_en  (tbl_rd_en),
      .rd_addr(tbl_rd_queue),
      .rd_data(st_rd_data)
  );

  // ==========================================================================
  // Descriptor store
  // ==========================================================================

  // Payload
  jf_ram_1r1w #(
      .DEPTH (JF_DESCS),
      .WIDTH (JF_PAY_W),
      .ADDR_W(IW)
  ) u_payload (
      .clk    (clk),
      .wr_en  (pay_wr_en),
      .wr_addr(pay_wr_index),
      .wr_data(pay_wr_data),
      .rd_en  (aft_la_valid),
      .rd_addr(aft_la_index),
      .rd_data(qm_la_payload)
  );

  // Next words, pop copy
  jf_ram_1r1w #(
      .DEPTH (JF_DESCS),
      .WIDTH (JF_NEXT_W),
      .ADDR_W(IW)
  ) u_next_pop (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_index),
      .wr_data(link_wr_next),
      .rd_en  (aft_la_valid),
      .rd_addr(aft_la_index),
      .rd_data(qm_la_next)
  );

  // Next indices, walker copy
  jf_ram_1r1w #(
      .DEPTH (JF_DESCS),
      .WIDTH (IW),
      .ADDR_W(IW)
  ) u_next_walk (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_index),
      .wr_data(link_wr_next[JF_NEXT_INDEX_LSB+:IW]),
      .rd_en  (rcl_walk_rd_valid),
      .rd_addr(rcl_walk_rd_index),
      .rd_data(qm_walk_next_index)
  );

  // Previous indices, walker copy, written at the new entry by the same link
  jf_ram_1r1w #(
      .DEPTH (JF_DESCS),
      .WIDTH (IW),
      .ADDR_W(IW)
  ) u_prev_walk (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_next[JF_NEXT_INDEX_LSB+:IW]),
      .wr_data(link_wr_index),
      .rd_en  (rcl_back_rd_valid),
      .rd_addr(rcl_back_rd_index),
      .rd_data(qm_walk_prev_index)
  );

endmodule
