// ============================================================================
// jf_qm_mon.sv : per-queue commit monitor feeding the reference model
// ============================================================================

module jf_qm_mon (
    clk,
    rst_n,
    qm_qop_commit,
    qm_qop_commit_queue,
    qm_qop_commit_field,
    qm_qop_commit_write,
    qm_qop_commit_wdata,
    qm_qop_commit_status
);
  `include "jf_params.vh"
  `include "jf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic qm_qop_commit;
  input logic [JF_QUEUE_AW-1:0] qm_qop_commit_queue;
  input logic [JF_QOP_FIELD_W-1:0] qm_qop_commit_field;
  input logic qm_qop_commit_write;
  input logic [31:0] qm_qop_commit_wdata;
  input logic [JF_QOP_ST_W-1:0] qm_qop_commit_status;

  import "DPI-C" function void jf_mon_qop_commit(
    input int queue_id,
    input int field,
    input int write,
    input int wdata,
    input int status
  );

  always @(posedge clk) begin
    if (rst_n && qm_qop_commit) begin
      jf_mon_qop_commit(int'(qm_qop_commit_queue), int'(qm_qop_commit_field),
                        int'(qm_qop_commit_write), int'(qm_qop_commit_wdata),
                        int'(qm_qop_commit_status));
    end
  end

  // ==========================================================================
  // Commit codes
  // ==========================================================================

  status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qm_qop_commit |-> qm_qop_commit_status != 2'd3);

  field_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qm_qop_commit |-> qm_qop_commit_field <= JF_QF_DEPTH ||
                                     qm_qop_commit_field == JF_QF_RECHECK);

endmodule

bind jf_qm jf_qm_mon u_qm_mon (
    .clk                 (clk),
    .rst_n               (rst_n),
    .qm_qop_commit       (qm_qop_commit),
    .qm_qop_commit_queue (qm_qop_commit_queue),
    .qm_qop_commit_field (qm_qop_commit_field),
    .qm_qop_commit_write (qm_qop_commit_write),
    .qm_qop_commit_wdata (qm_qop_commit_wdata),
    .qm_qop_commit_status(qm_qop_commit_status)
);
