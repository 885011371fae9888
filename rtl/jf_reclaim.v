// ============================================================================
// jf_reclaim.v : flush records, walker and walker free list
// ============================================================================

module jf_reclaim (
    clk,
    rst_n,
    qm_flush_valid,
    qm_flush_queue,
    qm_flush_count,
    qm_flush_tail,
    aft_push_wr_count,
    aft_push_rd_count,
    rcl_head_rd_valid,
    rcl_head_rd_queue,
    aft_head_rd_index,
    rcl_walk_rd_valid,
    rcl_walk_rd_index,
    qm_walk_next_index,
    rcl_back_rd_valid,
    rcl_back_rd_index,
    qm_walk_prev_index,
    rcl_alloc_valid,
    rcl_alloc_index,
    qm_rcl_alloc_ready,
    rcl_qop_valid,
    rcl_qop_queue,
    rcl_qop_count,
    qm_rcl_qop_ready,
    rcl_free_count,
    rcl_idle,
    rcl_init_done,
    rcl_dbg_held
);

`include "jf_params.vh"
`include "jf_defs.vh"

  input  wire                            clk;
  input  wire                            rst_n;
  input  wire                            qm_flush_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_flush_queue;
  input  wire [JF_COUNT_W-1:0]           qm_flush_count;
  input  wire [JF_INDEX_W-1:0]           qm_flush_tail;
  input  wire [7:0]                      aft_push_wr_count;
  input  wire [7:0]                      aft_push_rd_count;
  output wire                            rcl_head_rd_valid;
  output wire [JF_QUEUE_AW-1:0]          rcl_head_rd_queue;
  input  wire [JF_INDEX_W-1:0]           aft_head_rd_index;
  output wire                            rcl_walk_rd_valid;
  output wire [JF_INDEX_W-1:0]           rcl_walk_rd_index;
  input  wire [JF_INDEX_W-1:0]           qm_walk_next_index;
  output wire                            rcl_back_rd_valid;
  output wire [JF_INDEX_W-1:0]           rcl_back_rd_index;
  input  wire [JF_INDEX_W-1:0]           qm_walk_prev_index;
  output wire                            rcl_alloc_valid;
  output wire [JF_INDEX_W-1:0]           rcl_alloc_index;
  input  wire                            qm_rcl_alloc_ready;
  output wire                            rcl_qop_valid;
  output wire [JF_QUEUE_AW-1:0]          rcl_qop_queue;
  output wire [JF_COUNT_W-1:0]           rcl_qop_count;
  input  wire                            qm_rcl_qop_ready;
  output wire [JF_DCOUNT_W-1:0]          rcl_free_count;
  output wire                            rcl_idle;
  output wire                            rcl_init_done;
  output wire [JF_DCOUNT_W-1:0]          rcl_dbg_held;


  // verilog_format: off
  localparam integer RECORD_W   = JF_INDEX_W + JF_COUNT_W + JF_QUEUE_AW;
  localparam integer RECHECK_W  = JF_COUNT_W + JF_QUEUE_AW;
  localparam integer QUEUE_LSB  = 0;
  localparam integer COUNT_LSB  = JF_QUEUE_AW;
  localparam integer TAIL_LSB   = JF_QUEUE_AW + JF_COUNT_W;
  localparam integer SLOT_W     = JF_PUSH_FIFO_AW;
  localparam integer SLOTS      = JF_PUSH_FIFO_DEPTH;
  localparam integer RECHECKS   = 4;
  localparam integer RECHECK_AW = 2;

  localparam [JF_COUNT_W-1:0] ONE = {{(JF_COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [JF_COUNT_W-1:0] TWO = {{(JF_COUNT_W - 2) {1'b0}}, 2'b10};
  localparam [RECHECK_AW:0]   RECHECK_LAST = {1'b0, {RECHECK_AW{1'b1}}};
  // verilog_format: on

  // ==========================================================================
  // Flush records
  // ==========================================================================

  reg                   flush1_valid;
  reg [JF_QUEUE_AW-1:0] flush1_queue;
  reg [ JF_COUNT_W-1:0] flush1_count;
  reg [ JF_INDEX_W-1:0] flush1_tail;
  reg                   flush2_valid;
  reg [JF_QUEUE_AW-1:0] flush2_queue;
  reg [ JF_COUNT_W-1:0] flush2_count;
  reg [ JF_INDEX_W-1:0] flush2_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush1_valid <= 1'b0;
      flush2_valid <= 1'b0;
    end else begin
      flush1_valid <= qm_flush_valid;
      flush2_valid <= flush1_valid;
    end
  end

  always @(posedge clk) begin
    flush1_queue <= qm_flush_queue;
    flush1_count <= qm_flush_count;
    flush1_tail  <= qm_flush_tail;
    flush2_queue <= flush1_queue;
    flush2_count <= flush1_count;
    flush2_tail  <= flush1_tail;
  end

  wire                 record_valid;
  wire [ RECORD_W-1:0] record_data;
  wire [JF_QUEUE_AW:0] record_count;
  wire                 walk_start;

  // One record per queue at most: a queue is not flushed again before its
  // recheck has committed
  jf_reclaim_fifo #(
      .DEPTH (JF_QUEUES),
      .ADDR_W(JF_QUEUE_AW),
      .WIDTH (RECORD_W)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (flush2_valid),
      .wr_data  ({flush2_tail, flush2_count, flush2_queue}),
      .rd_en    (walk_start),
      .out_valid(record_valid),
      .out_data (record_data),
      .count    (record_count)
  );

  wire [JF_QUEUE_AW-1:0] record_queue = record_data[QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_COUNT_W-1:0] record_size = record_data[COUNT_LSB+:JF_COUNT_W];
  wire [JF_INDEX_W-1:0] record_tail = record_data[TAIL_LSB+:JF_INDEX_W];

  // ==========================================================================
  // Head arrivals still in the push FIFO
  // ==========================================================================

  // A record is walked only after every push written before its stamp has
  // issued, so the head table holds the queue's head. The stamp is taken two
  // cycles after the disable commits to cover a head arrival pushed in the
  // commit cycle or the next. Waiting records are counted per stamp slot,
  // because an 8-bit stamp kept with the record could wrap before the walker
  // reaches it.
  reg [7:0] push_rd_seen;
  reg [JF_QUEUE_AW:0] slot_records[0:SLOTS-1];
  reg [JF_QUEUE_AW:0] passed_records;
  reg passed_any;

  wire push_issued = (aft_push_rd_count != push_rd_seen);
  wire [SLOT_W-1:0] issued_slot = aft_push_rd_count[SLOT_W-1:0];
  wire [JF_QUEUE_AW:0]   issued_records = push_issued ? slot_records[issued_slot] :
                                                        {(JF_QUEUE_AW + 1) {1'b0}};
  wire stamp_clear = (aft_push_wr_count == aft_push_rd_count);
  wire record_waits = flush2_valid && !stamp_clear;
  wire [SLOT_W-1:0] stamp_slot = aft_push_wr_count[SLOT_W-1:0];
  wire [JF_QUEUE_AW:0] passed_next = passed_records + issued_records +
      {{JF_QUEUE_AW{1'b0}}, flush2_valid && stamp_clear} - {{JF_QUEUE_AW{1'b0}}, walk_start};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_rd_seen   <= 8'd0;
      passed_records <= {(JF_QUEUE_AW + 1) {1'b0}};
      passed_any     <= 1'b0;
    end else begin
      push_rd_seen   <= aft_push_rd_count;
      passed_records <= passed_next;
      passed_any     <= (passed_next != {(JF_QUEUE_AW + 1) {1'b0}});
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire slot_issued = push_issued && (issued_slot == slot);
      wire slot_stamped = record_waits && (stamp_slot == slot);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_records[slot] <= {(JF_QUEUE_AW + 1) {1'b0}};
        end else if (slot_issued || slot_stamped) begin
          slot_records[slot] <= (slot_issued ? {(JF_QUEUE_AW + 1) {1'b0}} : slot_records[slot]) +
              {{JF_QUEUE_AW{1'b0}}, slot_stamped};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Walker
  // ==========================================================================

  reg [JF_COUNT_W-1:0] walk_left;
  reg [JF_QUEUE_AW-1:0] walk_queue;
  reg [JF_COUNT_W-1:0] walk_count;
  reg walking;
  reg walk_last;
  reg from_head;
  reg from_tail;
  reg forward_turn;
  reg [JF_INDEX_W-1:0] forward_index;
  reg [JF_INDEX_W-1:0] backward_index;

  wire recheck_push = walking && walk_last;
  wire [RECHECK_AW:0] recheck_level;
  wire recheck_empty;
  wire recheck_full;
  wire [RECHECK_W-1:0] recheck_data;

  // A record starts only when its recheck will find room even if none is taken
  // meanwhile, so a walk never stops in the middle of a list.
  wire recheck_room = !recheck_full && !(recheck_level == RECHECK_LAST && recheck_push);

  assign walk_start = (!walking || walk_last) && record_valid && passed_any && recheck_room;

  // The list is followed from both ends, through the next indices from the
  // head and the previous indices from the tail. Each chain reloads its own
  // index register from its read, two cycles a step, so the two take turns
  // and together return one entry per cycle.
  wire walk_more = walking && !walk_last;
  wire [JF_INDEX_W-1:0] walk_index = from_head    ? aft_head_rd_index :
                                     from_tail    ? backward_index    :
                                     forward_turn ? qm_walk_next_index : qm_walk_prev_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_left    <= {JF_COUNT_W{1'b0}};
      walking      <= 1'b0;
      walk_last    <= 1'b0;
      from_head    <= 1'b0;
      from_tail    <= 1'b0;
      forward_turn <= 1'b0;
    end else if (walk_start) begin
      walk_left    <= record_size;
      walking      <= 1'b1;
      walk_last    <= (record_size == ONE);
      from_head    <= 1'b1;
      from_tail    <= 1'b0;
      forward_turn <= 1'b1;
    end else if (walking) begin
      walk_left    <= walk_left - ONE;
      walking      <= (walk_left != ONE);
      walk_last    <= (walk_left == TWO);
      from_head    <= 1'b0;
      from_tail    <= from_head;
      forward_turn <= !forward_turn;
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_queue     <= record_queue;
      walk_count     <= record_size;
      backward_index <= record_tail;
    end else if (walking && !forward_turn && !from_tail) begin
      backward_index <= qm_walk_prev_index;
    end
    if (walking && forward_turn) begin
      forward_index <= walk_index;
    end
  end

  assign rcl_head_rd_valid = walk_start;
  assign rcl_head_rd_queue = record_queue;
  assign rcl_walk_rd_valid = walk_more && !forward_turn;
  assign rcl_walk_rd_index = forward_index;
  assign rcl_back_rd_valid = walk_more && forward_turn && !from_head;
  assign rcl_back_rd_index = backward_index;

  // ==========================================================================
  // Rechecks
  // ==========================================================================

  jf_fifo #(
      .DEPTH(RECHECKS),
      .AW   (RECHECK_AW),
      .WIDTH(RECHECK_W)
  ) u_rechecks (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (recheck_push),
      .wr_data({walk_count, walk_queue}),
      .rd_en  (qm_rcl_qop_ready),
      .rd_data(recheck_data),
      .empty  (recheck_empty),
      .full   (recheck_full),
      .count  (recheck_level)
  );

  assign rcl_qop_valid = !recheck_empty;
  assign rcl_qop_queue = recheck_data[0+:JF_QUEUE_AW];
  assign rcl_qop_count = recheck_data[JF_QUEUE_AW+:JF_COUNT_W];

  // ==========================================================================
  // Walker free list
  // ==========================================================================

  wire alloc_take = rcl_alloc_valid && qm_rcl_alloc_ready;

  // The returned index comes straight from the head table or a walker array,
  // so the list registers it before its own RAM.
  jf_reclaim_fifo #(
      .DEPTH      (JF_DESCS),
      .ADDR_W     (JF_INDEX_W),
      .WIDTH      (JF_INDEX_W),
      .WRITE_STAGE(1)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (walking),
      .wr_data  (walk_index),
      .rd_en    (qm_rcl_alloc_ready),
      .out_valid(rcl_alloc_valid),
      .out_data (rcl_alloc_index),
      .count    (rcl_free_count)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  reg [JF_DCOUNT_W-1:0] held;
  reg                   init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= {JF_DCOUNT_W{1'b0}};
      init_done <= 1'b0;
    end else begin
      held <= held + (qm_flush_valid ? qm_flush_count[JF_DCOUNT_W-1:0] : {JF_DCOUNT_W{1'b0}}) -
          {{(JF_DCOUNT_W - 1) {1'b0}}, alloc_take};
      init_done <= 1'b1;
    end
  end

  assign rcl_dbg_held = held;
  assign rcl_init_done = init_done;
  assign rcl_idle = !flush1_valid && !flush2_valid &&
      (record_count == {(JF_QUEUE_AW + 1) {1'b0}}) && !walking &&
      recheck_empty;

endmodule
