// ============================================================================
// jf_shp_pace_chk.sv : pacing pipeline order and handshake assertions
// ============================================================================

module jf_shp_pace_chk (
    clk,
    rst_n,
    pace_init_done,
    qm_pace_valid,
    qm_pace_kind,
    qm_pace_queue,
    qm_pace_reinsert,
    regs_pcfg_valid,
    cfg_take_p0,
    valid_p0,
    valid_p1,
    valid_p2,
    valid_p3,
    kind_p3,
    wr_en_p3,
    pace_ins_valid,
    pace_ins_kind,
    pace_ins_entry,
    pace_pcfg_done
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer      AW       = JF_SHP_QUEUE_AW;
  localparam integer      LATENCY  = 4;
  localparam logic [1:0]  REQ_HEAD = 2'd0;

  input logic                     clk;
  input logic                     rst_n;
  input logic                     pace_init_done;
  input logic                     qm_pace_valid;
  input logic                     qm_pace_kind;
  input logic [AW-1:0]            qm_pace_queue;
  input logic                     qm_pace_reinsert;
  input logic                     regs_pcfg_valid;
  input logic                     cfg_take_p0;
  input logic                     valid_p0;
  input logic                     valid_p1;
  input logic                     valid_p2;
  input logic                     valid_p3;
  input logic [1:0]               kind_p3;
  input logic                     wr_en_p3;
  input logic                     pace_ins_valid;
  input logic                     pace_ins_kind;
  input logic [JF_SHP_ENT_W-1:0]  pace_ins_entry;
  input logic                     pace_pcfg_done;
  // verilog_format: on

  // ==========================================================================
  // Expected outputs
  // ==========================================================================

  // Every head arrival and every send with a reinsert leaves P3 as one
  // INSERT, exactly four cycles after it entered P0
  logic [LATENCY-1:0] exp_ins_valid;
  logic [LATENCY-1:0] exp_ins_kind;
  logic [LATENCY*AW-1:0] exp_ins_queue;
  logic [LATENCY-1:0] exp_cfg_done;

  wire ins_request = qm_pace_valid && (qm_pace_kind == JF_SHP_PACE_HEAD || qm_pace_reinsert);
  wire ins_kind = (qm_pace_kind == JF_SHP_PACE_HEAD) ? JF_SHP_INS_HEAD : JF_SHP_INS_REINSERT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_ins_valid <= '0;
      exp_ins_kind  <= '0;
      exp_ins_queue <= '0;
      exp_cfg_done  <= '0;
    end else begin
      exp_ins_valid <= {exp_ins_valid[LATENCY-2:0], ins_request};
      exp_ins_kind  <= {exp_ins_kind[LATENCY-2:0], ins_kind};
      exp_ins_queue <= {exp_ins_queue[(LATENCY-1)*AW-1:0], qm_pace_queue};
      exp_cfg_done  <= {exp_cfg_done[LATENCY-2:0], cfg_take_p0};
    end
  end

  wire [AW-1:0] out_queue = pace_ins_entry[JF_SHP_ENT_QUEUE_LSB+:AW];
  wire [AW-1:0] exp_queue = exp_ins_queue[(LATENCY-1)*AW+:AW];

  // ==========================================================================
  // Requests
  // ==========================================================================

  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !pace_init_done |-> !qm_pace_valid);

  a_cfg_yields_to_qm :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_take_p0 |-> !qm_pace_valid);

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_take_p0 |-> regs_pcfg_valid);

  a_p0_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pace_init_done |-> valid_p0);

  // ==========================================================================
  // Pipeline order
  // ==========================================================================

  a_p1_follows_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p1 == $past(valid_p0));

  a_p2_follows_p1 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p2 == $past(valid_p1));

  a_p3_follows_p2 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p3 == $past(valid_p2));

  a_head_never_writes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_p3 |-> kind_p3 != REQ_HEAD);

  a_ins_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pace_ins_valid == exp_ins_valid[LATENCY-1]);

  a_ins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pace_ins_valid |-> out_queue == exp_queue && pace_ins_kind == exp_ins_kind[LATENCY-1]);

  a_cfg_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pace_pcfg_done == exp_cfg_done[LATENCY-1]);

  a_cfg_done_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) pace_pcfg_done |-> regs_pcfg_valid);

endmodule

bind jf_shp_pace jf_shp_pace_chk u_pace_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pace_init_done  (pace_init_done),
    .qm_pace_valid   (qm_pace_valid),
    .qm_pace_kind    (qm_pace_kind),
    .qm_pace_queue   (qm_pace_queue),
    .qm_pace_reinsert(qm_pace_reinsert),
    .regs_pcfg_valid (regs_pcfg_valid),
    .cfg_take_p0     (cfg_take_p0),
    .valid_p0        (valid_p0),
    .valid_p1        (valid_p1),
    .valid_p2        (valid_p2),
    .valid_p3        (valid_p3),
    .kind_p3         (kind_p3),
    .wr_en_p3        (wr_en_p3),
    .pace_ins_valid  (pace_ins_valid),
    .pace_ins_kind   (pace_ins_kind),
    .pace_ins_entry  (pace_ins_entry),
    .pace_pcfg_done  (pace_pcfg_done)
);
