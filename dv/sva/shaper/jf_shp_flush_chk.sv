// ============================================================================
// jf_shp_flush_chk.sv : shaper flush table and walker assertions
// ============================================================================

module jf_shp_flush_chk (
    clk,
    rst_n,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_count,
    qm_end_ready,
    qm_walk_grant,
    flush_slot_valid,
    flush_slot_queue,
    flush_free_slots,
    flush_end_valid,
    flush_end_queue,
    flush_walk_valid,
    flush_free_valid,
    slot_walked,
    slot_clean,
    end_slot,
    walk_slot,
    walk_busy,
    walk_last,
    start_valid,
    start_count,
    front_wait,
    back_wait,
    issue
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW     = JF_SHP_QUEUE_AW;
  localparam integer CW     = JF_SHP_DCOUNT_W;
  localparam integer SLOTS  = JF_SHP_FLUSH_SLOTS;
  localparam integer SW     = JF_SHP_FLUSH_SLOT_W;
  localparam integer FREE_W = SW + 1;
  localparam integer SUM_W  = CW + 4;

  // A slot whose flush is over waits only for the recheck slots of the slots
  // ahead of it, each granted within a few cycles
  localparam integer END_WAIT = SLOTS * 8;

  input logic                clk;
  input logic                rst_n;
  input logic                qm_dis_valid;
  input logic [AW-1:0]       qm_dis_queue;
  input logic [CW-1:0]       qm_dis_count;
  input logic                qm_end_ready;
  input logic                qm_walk_grant;
  input logic [SLOTS-1:0]    flush_slot_valid;
  input logic [SLOTS*AW-1:0] flush_slot_queue;
  input logic [FREE_W-1:0]   flush_free_slots;
  input logic                flush_end_valid;
  input logic [AW-1:0]       flush_end_queue;
  input logic                flush_walk_valid;
  input logic                flush_free_valid;
  input logic [SLOTS-1:0]    slot_walked;
  input logic [SLOTS-1:0]    slot_clean;
  input logic [SW-1:0]       end_slot;
  input logic [SW-1:0]       walk_slot;
  input logic                walk_busy;
  input logic                walk_last;
  input logic                start_valid;
  input logic [CW-1:0]       start_count;
  input logic                front_wait;
  input logic                back_wait;
  input logic                issue;
  // verilog_format: on

  wire end_take = flush_end_valid && qm_end_ready;

  // ==========================================================================
  // Slot lifecycle
  // ==========================================================================

  a_fill_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) qm_dis_valid |-> flush_free_slots != '0);

  a_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flush_free_slots) == SLOTS - $countones(
      flush_slot_valid
  ));

  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_end_valid && !qm_end_ready |=> flush_end_valid && $stable(
      flush_end_queue
  ));

  a_end_slot_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_end_valid |-> flush_slot_valid[end_slot] && slot_walked[end_slot] && slot_clean[end_slot] &&
      flush_slot_queue[end_slot*AW+:AW] == flush_end_queue);

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_take |=> !flush_end_valid);

  a_walk_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_busy |-> flush_slot_valid[walk_slot] && !slot_walked[walk_slot]);

  a_no_disable_while_flushing :
  assert property (@(posedge clk) disable iff (!rst_n)
    qm_dis_valid |-> !(|(flush_slot_valid & slot_match(
      qm_dis_queue
  ))));

  for (genvar g = 0; g < SLOTS; g++) begin : g_slot
    a_freed_by_end :
    assert property (@(posedge clk) disable iff (!rst_n) flush_slot_valid[g] && !$past(
        flush_slot_valid[g]
    ) |-> $past(
        qm_dis_valid
    ));

    // A flush over frees its slot without waiting for the list
    logic [7:0] end_wait;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_wait <= '0;
      end else if (!(flush_slot_valid[g] && slot_walked[g] && slot_clean[g])) begin
        end_wait <= '0;
      end else if (end_wait != '1) begin
        end_wait <= end_wait + 8'd1;
      end
    end

    a_end_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(end_wait) <= END_WAIT);

    // A queue disabled empty has nothing in the list, so its flush ends with
    // its walk
    a_empty_flush_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      qm_dis_valid && qm_dis_count == '0 && !flush_slot_valid[g] && (flush_slot_valid & ((1 << g) - 1)) == ((1 << g) - 1)
      |=> flush_slot_valid[g] && slot_walked[g] && slot_clean[g]);

    a_free_after_end :
    assert property (@(posedge clk) disable iff (!rst_n) !flush_slot_valid[g] && $past(
        flush_slot_valid[g]
    ) |-> $past(
        end_take && end_slot == g
    ));
  end

  function automatic logic [SLOTS-1:0] slot_match(input logic [AW-1:0] queue);
    for (int s = 0; s < SLOTS; s++) begin
      slot_match[s] = (flush_slot_queue[s*AW+:AW] == queue);
    end
  endfunction

  // ==========================================================================
  // Walker
  // ==========================================================================

  a_walk_granted :
  assert property (@(posedge clk) disable iff (!rst_n) flush_walk_valid |-> qm_walk_grant);

  a_issue_granted :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> qm_walk_grant);

  a_one_chain_load :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !front_wait && !back_wait);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> !walk_busy && start_count != '0);

  // Returns of the current walk, counted at issue, and the count it started
  // with. A walk of up to two entries makes no read.
  logic [CW-1:0] walk_count;
  logic [CW-1:0] walk_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count  <= '0;
      walk_issued <= '0;
    end else if (start_valid) begin
      walk_count  <= start_count;
      walk_issued <= '0;
    end else if (issue) begin
      walk_issued <= walk_issued + 1'b1;
    end
  end

  a_walk_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_last |-> walk_issued + 1'b1 == walk_count);

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> walk_issued < walk_count);

  a_short_walk_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_busy && walk_count <= 2 |-> !flush_walk_valid);

  // Descriptors discarded by disables and not yet returned
  logic [SUM_W-1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + (qm_dis_valid ? SUM_W'(qm_dis_count) : '0) - SUM_W'(flush_free_valid);
    end
  end

  a_owed_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_free_valid |-> owed != '0 || qm_dis_valid);

  a_owed_settles :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_busy && !qm_dis_valid && !$past(
      issue
  ) && !$past(
      issue, 2
  ) && (flush_slot_valid & ~slot_walked) == '0 |-> owed == '0);

endmodule

bind jf_shp_flush jf_shp_flush_chk u_flush_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .qm_dis_valid    (qm_dis_valid),
    .qm_dis_queue    (qm_dis_queue),
    .qm_dis_count    (qm_dis_count),
    .qm_end_ready    (qm_end_ready),
    .qm_walk_grant   (qm_walk_grant),
    .flush_slot_valid(flush_slot_valid),
    .flush_slot_queue(flush_slot_queue),
    .flush_free_slots(flush_free_slots),
    .flush_end_valid (flush_end_valid),
    .flush_end_queue (flush_end_queue),
    .flush_walk_valid(flush_walk_valid),
    .flush_free_valid(flush_free_valid),
    .slot_walked     (slot_walked),
    .slot_clean      (slot_clean),
    .end_slot        (end_slot),
    .walk_slot       (walk_slot),
    .walk_busy       (walk_busy),
    .walk_last       (walk_last),
    .start_valid     (start_valid),
    .start_count     (start_count),
    .front_wait      (u_walk.front_wait),
    .back_wait       (u_walk.back_wait),
    .issue           (u_walk.issue)
);
