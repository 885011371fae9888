// ============================================================================
// jf_aft.v : active-flow tracker, pop decision and op issue
// ============================================================================

module jf_aft (
    clk,
    rst_n,
    regs_policy,
    qm_push_valid,
    qm_push_queue,
    qm_push_gen,
    qm_push_index,
    qm_push_wkey,
    qm_push_mark,
    aft_push_afull,
    aft_push_wr_count,
    aft_push_rd_count,
    aft_push_head_valid,
    aft_push_head_wkey,
    aft_la_valid,
    aft_la_index,
    qm_la_payload,
    qm_la_next,
    qm_cmt_valid,
    qm_cmt_queue,
    qm_cmt_enq,
    qm_cmt_link_valid,
    qm_cmt_link_index,
    qm_cmt_link_next,
    qm_disable_e4,
    qm_disable_queue_e4,
    qm_rep_valid,
    qm_rep_queue,
    aft_rep_data,
    aft_dec_valid,
    aft_dec_queue,
    aft_dec_stale,
    aft_dec_last,
    aft_dec_deq,
    aft_free_valid,
    aft_free_index,
    rcl_head_rd_valid,
    rcl_head_rd_queue,
    aft_head_rd_index,
    tree_op_valid,
    tree_op_ready,
    tree_op_kind,
    tree_op_entry,
    tree_op_clamp,
    tree_op_push_key,
    tree_op_push_clamp,
    tree_op_refill,
    tree_op_refill_key,
    tree_op_refill_clamp,
    tree_first_valid,
    tree_first_entry,
    tree_first_young,
    tree_second_valid,
    tree_second_entry,
    tree_empty,
    rank_base_q,
    rank_high_q,
    rank_sp_rb_q,
    rank_sp_rh_q,
    rank_sp_empty_q,
    aft_enter_wkey,
    deq_grant,
    aft_pop_valid,
    aft_pop_queue,
    aft_pop_index,
    aft_pop_key,
    aft_pop_payload,
    aft_stale_valid,
    aft_clamp_valid,
    aft_idle,
    aft_init_done,
    aft_dbg_inflight
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  input  wire                            clk;
  input  wire                            rst_n;
  input  wire [JF_POLICY_W-1:0]          regs_policy;

  // Push FIFO
  input  wire                            qm_push_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_push_queue;
  input  wire [JF_GEN_W-1:0]             qm_push_gen;
  input  wire [JF_INDEX_W-1:0]           qm_push_index;
  input  wire [JF_WKEY_W-1:0]            qm_push_wkey;
  input  wire [JF_BACKLOG_W-1:0]         qm_push_mark;
  output wire                            aft_push_afull;
  output wire [7:0]                      aft_push_wr_count;
  output wire [7:0]                      aft_push_rd_count;
  output wire                            aft_push_head_valid;
  output wire [JF_WKEY_W-1:0]            aft_push_head_wkey;

  // Look-ahead reads
  output wire                            aft_la_valid;
  output wire [JF_INDEX_W-1:0]           aft_la_index;
  input  wire [JF_PAY_W-1:0]             qm_la_payload;
  input  wire [JF_NEXT_W-1:0]            qm_la_next;

  // Commit bus
  input  wire                            qm_cmt_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_cmt_queue;
  input  wire [JF_ENQREP_W-1:0]          qm_cmt_enq;
  input  wire                            qm_cmt_link_valid;
  input  wire [JF_INDEX_W-1:0]           qm_cmt_link_index;
  input  wire [JF_NEXT_W-1:0]            qm_cmt_link_next;
  input  wire                            qm_disable_e4;
  input  wire [JF_QUEUE_AW-1:0]          qm_disable_queue_e4;

  // Dequeue replica and decision bus
  input  wire                            qm_rep_valid;
  input  wire [JF_QUEUE_AW-1:0]          qm_rep_queue;
  output wire [JF_DEQREP_W-1:0]          aft_rep_data;
  output wire                            aft_dec_valid;
  output wire [JF_QUEUE_AW-1:0]          aft_dec_queue;
  output wire                            aft_dec_stale;
  output wire                            aft_dec_last;
  output wire [JF_DEQREP_W-1:0]          aft_dec_deq;
  output wire                            aft_free_valid;
  output wire [JF_INDEX_W-1:0]           aft_free_index;

  // Head table
  input  wire                            rcl_head_rd_valid;
  input  wire [JF_QUEUE_AW-1:0]          rcl_head_rd_queue;
  output wire [JF_INDEX_W-1:0]           aft_head_rd_index;

  // Tree
  output wire                            tree_op_valid;
  input  wire                            tree_op_ready;
  output wire [JF_OP_W-1:0]              tree_op_kind;
  output wire [JF_ENTRY_W-1:0]           tree_op_entry;
  output wire [JF_CLAMP_W-1:0]           tree_op_clamp;
  output wire [JF_KEY_W-1:0]             tree_op_push_key;
  output wire [JF_CLAMP_W-1:0]           tree_op_push_clamp;
  output wire                            tree_op_refill;
  output wire [JF_KEY_W-1:0]             tree_op_refill_key;
  output wire [JF_CLAMP_W-1:0]           tree_op_refill_clamp;
  input  wire                            tree_first_valid;
  input  wire [JF_ENTRY_W-1:0]           tree_first_entry;
  input  wire                            tree_first_young;
  input  wire                            tree_second_valid;
  input  wire [JF_ENTRY_W-1:0]           tree_second_entry;
  input  wire                            tree_empty;

  // Window
  input  wire [JF_WKEY_W-1:0]            rank_base_q;
  input  wire [JF_WKEY_W-1:0]            rank_high_q;
  input  wire [8*JF_WROUND_W-1:0]        rank_sp_rb_q;
  input  wire [8*JF_WROUND_W-1:0]        rank_sp_rh_q;
  input  wire [7:0]                      rank_sp_empty_q;
  output wire [JF_WKEY_W-1:0]            aft_enter_wkey;

  // Dequeue handoff
  input  wire                            deq_grant;
  output wire                            aft_pop_valid;
  output wire [JF_QUEUE_AW-1:0]          aft_pop_queue;
  output wire [JF_INDEX_W-1:0]           aft_pop_index;
  output wire [JF_KEY_W-1:0]             aft_pop_key;
  output wire [JF_PAY_W-1:0]             aft_pop_payload;

  // Events and status
  output wire                            aft_stale_valid;
  output wire                            aft_clamp_valid;
  output wire                            aft_idle;
  output wire                            aft_init_done;
  output wire [JF_DCOUNT_W-1:0]          aft_dbg_inflight;
  // verilog_format: on

  // ==========================================================================
  // Widths and fields
  // ==========================================================================

  // verilog_format: off
  localparam integer PUSH_INDEX_LSB = 0;
  localparam integer PUSH_GEN_LSB   = JF_INDEX_W;
  localparam integer PUSH_QUEUE_LSB = JF_INDEX_W + JF_GEN_W;
  localparam integer PUSH_WKEY_LSB  = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW;
  localparam integer PUSH_MARK_LSB  = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW + JF_WKEY_W;
  localparam integer PUSH_W         = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW + JF_WKEY_W + JF_BACKLOG_W;
  localparam integer SRPT_W         = 15;
  localparam integer PUSH_AFULL_AT  = JF_PUSH_FIFO_DEPTH - JF_PUSH_FIFO_FREE;
  // verilog_format: on

  localparam [JF_PUSH_FIFO_AW:0] PUSH_AFULL_LEVEL = PUSH_AFULL_AT[JF_PUSH_FIFO_AW:0];
  localparam integer LAST_QUEUE_NUM = JF_QUEUES - 1;
  localparam [JF_QUEUE_AW-1:0] LAST_QUEUE = LAST_QUEUE_NUM[JF_QUEUE_AW-1:0];
  localparam [JF_COUNT_W-1:0] ONE_COUNT = 1;

  // ==========================================================================
  // Push FIFO
  // ==========================================================================

  // verilog_format: off
  wire                     push_read;
  reg                      push_head_valid_q;
  reg  [       PUSH_W-1:0] push_head_q;
  wire [       PUSH_W-1:0] push_body_head;
  wire                     push_body_empty;
  wire                     push_body_full_unused;
  wire [JF_PUSH_FIFO_AW:0] push_body_level;
  reg                      push_afull_q;
  reg  [              7:0] push_wr_count_q;
  reg  [              7:0] push_rd_count_q;
  // verilog_format: on

  wire [PUSH_W-1:0] push_wr_data = {
    qm_push_mark, qm_push_wkey, qm_push_queue, qm_push_gen, qm_push_index
  };

  // The oldest waiting push sits in a register, so the clamp and the op
  // start from a flip-flop. A head arrival that finds the register free and
  // nothing queued behind it goes straight in and waits from the same cycle
  // as through the FIFO.
  wire push_head_load = !push_head_valid_q || push_read;
  wire push_body_read = push_head_load && !push_body_empty;
  wire push_body_write = qm_push_valid && !(push_head_load && push_body_empty);

  jf_fifo #(
      .DEPTH(JF_PUSH_FIFO_DEPTH),
      .AW   (JF_PUSH_FIFO_AW),
      .WIDTH(PUSH_W)
  ) u_push_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_body_write),
      .wr_data(push_wr_data),
      .rd_en  (push_body_read),
      .rd_data(push_body_head),
      .empty  (push_body_empty),
      .full   (push_body_full_unused),
      .count  (push_body_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_head_valid_q <= 1'b0;
      push_head_q       <= {PUSH_W{1'b0}};
    end else if (push_head_load) begin
      push_head_valid_q <= !push_body_empty || qm_push_valid;
      push_head_q       <= push_body_empty ? push_wr_data : push_body_head;
    end
  end

  wire push_wait = push_head_valid_q;
  wire [JF_INDEX_W-1:0] push_index = push_head_q[PUSH_INDEX_LSB+:JF_INDEX_W];
  wire [JF_GEN_W-1:0] push_gen = push_head_q[PUSH_GEN_LSB+:JF_GEN_W];
  wire [JF_QUEUE_AW-1:0] push_queue = push_head_q[PUSH_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_WKEY_W-1:0] push_wkey = push_head_q[PUSH_WKEY_LSB+:JF_WKEY_W];
  wire [JF_BACKLOG_W-1:0] push_mark = push_head_q[PUSH_MARK_LSB+:JF_BACKLOG_W];

  // Waiting pushes, the head register included
  wire [JF_PUSH_FIFO_AW:0] push_level = push_body_level +
      {{JF_PUSH_FIFO_AW{1'b0}}, push_head_valid_q};
  wire [JF_PUSH_FIFO_AW:0] push_level_next =
      push_level + {{JF_PUSH_FIFO_AW{1'b0}}, qm_push_valid} - {{JF_PUSH_FIFO_AW{1'b0}}, push_read};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_afull_q    <= 1'b0;
      push_wr_count_q <= 8'd0;
      push_rd_count_q <= 8'd0;
    end else begin
      push_afull_q    <= (push_level_next > PUSH_AFULL_LEVEL);
      push_wr_count_q <= push_wr_count_q + {7'd0, qm_push_valid};
      push_rd_count_q <= push_rd_count_q + {7'd0, push_read};
    end
  end

  assign aft_push_afull    = push_afull_q;
  assign aft_push_wr_count = push_wr_count_q;
  assign aft_push_rd_count = push_rd_count_q;

  // Waiting head arrival for the rank engine, straight from the head register
  assign aft_push_head_valid = push_head_valid_q;
  assign aft_push_head_wkey  = push_wkey;

  // ==========================================================================
  // Issue and look-ahead
  // ==========================================================================

  reg                    cand_valid_dc;
  reg  [ JF_ENTRY_W-1:0] cand_entry_dc;
  reg                    turn_pop_q;

  // Nothing here may wait for look-ahead data, because the next candidate
  // select and the look-ahead RAM addresses hang off the issue decision.
  wire                   pop_offer = cand_valid_dc && deq_grant && (!push_wait || turn_pop_q);
  wire                   pop_issue = pop_offer && tree_op_ready;
  wire                   push_issue = !pop_offer && push_wait && tree_op_ready;

  // Next candidate
  wire                   take_second = pop_issue && !tree_first_young;
  wire                   cand_valid_la = take_second ? tree_second_valid : tree_first_valid;
  wire [ JF_ENTRY_W-1:0] cand_entry_la = take_second ? tree_second_entry : tree_first_entry;
  wire [JF_QUEUE_AW-1:0] cand_queue_la = cand_entry_la[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_dc <= 1'b0;
      cand_entry_dc <= {JF_ENTRY_W{1'b0}};
    end else begin
      cand_valid_dc <= cand_valid_la;
      cand_entry_dc <= cand_entry_la;
    end
  end

  assign aft_la_valid = cand_valid_la;
  assign aft_la_index = cand_entry_la[JF_ENTRY_INDEX_LSB+:JF_INDEX_W];

  // ==========================================================================
  // Forwarding registers
  // ==========================================================================

  // The commit bus is registered here and written into the enqueue replica a
  // cycle later, so a look-ahead read can miss the commits of the two cycles
  // before its data returns. Both are kept for forwarding.
  reg                    cmt_valid_dc;
  reg  [JF_QUEUE_AW-1:0] cmt_queue_dc;
  reg  [JF_ENQREP_W-1:0] cmt_enq_dc;
  reg                    cmt_prev_valid_dc;
  reg  [JF_QUEUE_AW-1:0] cmt_prev_queue_dc;
  reg  [JF_ENQREP_W-1:0] cmt_prev_enq_dc;
  reg                    link_valid_dc;
  reg  [ JF_INDEX_W-1:0] link_index_dc;
  reg  [  JF_NEXT_W-1:0] link_next_dc;
  reg                    prior_valid_dc;
  reg  [JF_QUEUE_AW-1:0] prior_queue_dc;
  reg  [JF_DEQREP_W-1:0] prior_deq_dc;
  wire [JF_DEQREP_W-1:0] deq_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid_dc      <= 1'b0;
      cmt_queue_dc      <= {JF_QUEUE_AW{1'b0}};
      cmt_enq_dc        <= {JF_ENQREP_W{1'b0}};
      cmt_prev_valid_dc <= 1'b0;
      cmt_prev_queue_dc <= {JF_QUEUE_AW{1'b0}};
      cmt_prev_enq_dc   <= {JF_ENQREP_W{1'b0}};
      link_valid_dc     <= 1'b0;
      link_index_dc     <= {JF_INDEX_W{1'b0}};
      link_next_dc      <= {JF_NEXT_W{1'b0}};
      prior_valid_dc    <= 1'b0;
      prior_queue_dc    <= {JF_QUEUE_AW{1'b0}};
      prior_deq_dc      <= {JF_DEQREP_W{1'b0}};
    end else begin
      cmt_valid_dc      <= qm_cmt_valid;
      cmt_queue_dc      <= qm_cmt_queue;
      cmt_enq_dc        <= qm_cmt_enq;
      cmt_prev_valid_dc <= cmt_valid_dc;
      cmt_prev_queue_dc <= cmt_queue_dc;
      cmt_prev_enq_dc   <= cmt_enq_dc;
      link_valid_dc     <= qm_cmt_link_valid;
      link_index_dc     <= qm_cmt_link_index;
      link_next_dc      <= qm_cmt_link_next;
      prior_valid_dc    <= pop_issue;
      prior_queue_dc    <= cand_entry_dc[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
      prior_deq_dc      <= deq_new;
    end
  end

  // ==========================================================================
  // Pop decision
  // ==========================================================================

  wire [JF_ENQREP_W-1:0] enq_replica_rd;
  wire [JF_DEQREP_W-1:0] deq_state_rd;
  wire [JF_BACKLOG_W-1:0] head_mark_rd;

  wire [JF_KEY_W-1:0] cand_key = cand_entry_dc[JF_ENTRY_KEY_LSB+:JF_KEY_W];
  wire [JF_QUEUE_AW-1:0] cand_queue = cand_entry_dc[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW];
  wire [JF_GEN_W-1:0] cand_gen = cand_entry_dc[JF_ENTRY_GEN_LSB+:JF_GEN_W];
  wire [JF_INDEX_W-1:0] cand_index = cand_entry_dc[JF_ENTRY_INDEX_LSB+:JF_INDEX_W];

  // Look-ahead data with the recent writes forwarded, the newest first
  wire cmt_hit = cmt_valid_dc && (cmt_queue_dc == cand_queue);
  wire cmt_prev_hit = cmt_prev_valid_dc && (cmt_prev_queue_dc == cand_queue);
  wire link_hit = link_valid_dc && (link_index_dc == cand_index);
  wire prior_hit = prior_valid_dc && (prior_queue_dc == cand_queue);
  wire disable_hit = qm_disable_e4 && (qm_disable_queue_e4 == cand_queue);

  wire [JF_ENQREP_W-1:0] enq_dc = cmt_hit ? cmt_enq_dc : cmt_prev_hit ? cmt_prev_enq_dc : enq_replica_rd;
  wire [JF_DEQREP_W-1:0] deq_dc = prior_hit ? prior_deq_dc : deq_state_rd;
  wire [JF_NEXT_W-1:0] next_dc = link_hit ? link_next_dc : qm_la_next;

  wire [JF_COUNT_W-1:0] enq_count = enq_dc[JF_ENQREP_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] enq_units = enq_dc[JF_ENQREP_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_GEN_W-1:0] enq_gen = enq_dc[JF_ENQREP_GEN_LSB+:JF_GEN_W];
  wire [JF_COUNT_W-1:0] deq_count = deq_dc[JF_DEQREP_COUNT_LSB+:JF_COUNT_W];
  wire [JF_BACKLOG_W-1:0] deq_units = deq_dc[JF_DEQREP_UNITS_LSB+:JF_BACKLOG_W];
  wire [JF_STALE_W-1:0] deq_dropped = deq_dc[JF_DEQREP_DROP_LSB+:JF_STALE_W];
  wire [JF_INDEX_W-1:0] next_index = next_dc[JF_NEXT_INDEX_LSB+:JF_INDEX_W];
  wire [JF_WKEY_W-1:0] next_wkey = next_dc[JF_NEXT_RANK_LSB+:JF_WKEY_W];
  wire [JF_UNITS_W-1:0] next_units = next_dc[JF_NEXT_UNITS_LSB+:JF_UNITS_W];
  wire [JF_LEN_W-1:0] head_len = qm_la_payload[JF_PAY_LEN_LSB+:JF_LEN_W];

  wire [JF_UNITS_W-1:0] head_units =
      {1'b0, head_len[JF_LEN_W-1:6]} + {{(JF_UNITS_W - 1) {1'b0}}, |head_len[5:0]};

  // enq_count - deq_count is one exactly when enq_count + ~deq_count is zero.
  // A sum is zero when every bit of a ^ b equals the carry that the lower
  // bits would pass on had their sum been zero, a | b one place down, so no
  // carry chain follows the reads.
  wire [JF_COUNT_W-1:0] last_a = enq_count;
  wire [JF_COUNT_W-1:0] last_b = ~deq_count;
  wire [JF_COUNT_W-1:0] last_carry = {last_a[JF_COUNT_W-2:0] | last_b[JF_COUNT_W-2:0], 1'b0};

  wire stale = (cand_gen != enq_gen) || disable_hit;
  wire last = ((last_a ^ last_b) == last_carry);
  wire refill_from_push = stale || last;

  // New dequeue state
  wire [JF_COUNT_W-1:0] count_new = stale ? deq_count : deq_count + ONE_COUNT;
  wire [JF_BACKLOG_W-1:0] units_new =
      stale ? deq_units : deq_units + {{(JF_BACKLOG_W - JF_UNITS_W) {1'b0}}, head_units};

  // Stale dropped keeps one bit per generation, toggled by each stale drop
  wire [JF_STALE_W-1:0] drop_bit = {{(JF_STALE_W - 1) {1'b0}}, 1'b1} << cand_gen;
  wire [JF_STALE_W-1:0] dropped_new = stale ? deq_dropped ^ drop_bit : deq_dropped;

  assign deq_new = {dropped_new, units_new, count_new};

  // SRPT backlog after this pop. Every descriptor ahead of the head has left
  // the queue, so the backlog is the enqueue units less the head's mark.
  wire [JF_BACKLOG_W-1:0] backlog = enq_units - head_mark_rd;
  wire backlog_over = |backlog[JF_BACKLOG_W-1:SRPT_W];
  wire [SRPT_W-1:0] backlog_sat = backlog_over ? JF_SRPT_MAX[SRPT_W-1:0] : backlog[SRPT_W-1:0];
  wire srpt_mode = (regs_policy == JF_POL_SRPT);

  // Mark of the replacement
  wire [JF_BACKLOG_W-1:0] refill_mark =
      head_mark_rd + {{(JF_BACKLOG_W - JF_UNITS_W) {1'b0}}, next_units};

  // ==========================================================================
  // Entering keys
  // ==========================================================================

  wire [JF_KEY_W-1:0] push_key;
  wire [JF_CLAMP_W-1:0] push_clamp;
  wire [JF_WKEY_W-1:0] push_wkey_clamped;
  wire [JF_KEY_W-1:0] next_key;
  wire [JF_CLAMP_W-1:0] next_clamp;
  wire [JF_WKEY_W-1:0] next_wkey_clamped;
  wire [JF_KEY_W-1:0] unused_push_raw_key;
  wire [JF_KEY_W-1:0] unused_next_raw_key;
  // verilog_format: off
  reg                 enter_valid_q;
  reg                 enter_fresh_q;
  reg [JF_WKEY_W-1:0] enter_wkey_q;
  // verilog_format: on

  // Waiting push, from flip-flops only
  jf_rank_clamp u_push_clamp (
      .policy       (regs_policy),
      .wkey         (push_wkey),
      .tree_empty   (tree_empty),
      .base_q       (rank_base_q),
      .high_q       (rank_high_q),
      .sp_rb_q      (rank_sp_rb_q),
      .sp_rh_q      (rank_sp_rh_q),
      .sp_empty_q   (rank_sp_empty_q),
      .enter_valid_q(enter_valid_q),
      .enter_fresh_q(enter_fresh_q),
      .enter_wkey_q (enter_wkey_q),
      .key          (push_key),
      .raw_key      (unused_push_raw_key),
      .clamp        (push_clamp),
      .wkey_clamped (push_wkey_clamped)
  );

  // Next descriptor, straight from the next-word read
  jf_rank_clamp u_next_clamp (
      .policy       (regs_policy),
      .wkey         (next_wkey),
      .tree_empty   (tree_empty),
      .base_q       (rank_base_q),
      .high_q       (rank_high_q),
      .sp_rb_q      (rank_sp_rb_q),
      .sp_rh_q      (rank_sp_rh_q),
      .sp_empty_q   (rank_sp_empty_q),
      .enter_valid_q(enter_valid_q),
      .enter_fresh_q(enter_fresh_q),
      .enter_wkey_q (enter_wkey_q),
      .key          (next_key),
      .raw_key      (unused_next_raw_key),
      .clamp        (next_clamp),
      .wkey_clamped (next_wkey_clamped)
  );

  // Raw keys for the tree's compares, taken from the wide ranks here and not
  // from the clamp modules, whose outputs share logic with the clamp
  wire sp_mode = (regs_policy == JF_POL_SP);

  wire [JF_KEY_W-1:0] push_raw_key = sp_mode ?
      {push_wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W], push_wkey[JF_SPWIDE_ROUND_LSB+:JF_ROUND_W]} :
      push_wkey[JF_KEY_W-1:0];
  wire [JF_KEY_W-1:0] next_raw_key = sp_mode ?
      {next_wkey[JF_SPWIDE_CLASS_LSB+:JF_CLASS_W], next_wkey[JF_SPWIDE_ROUND_LSB+:JF_ROUND_W]} :
      next_wkey[JF_KEY_W-1:0];

  // An SRPT replacement skips the clamp, so that the backlog subtraction and
  // not the clamp compare sits between the look-ahead reads and the tree.
  // Every SRPT key lies in 0 to 32,767 and the tree is empty at a policy
  // change, so the window stays in that range and could not change the key.
  wire [JF_KEY_W-1:0] srpt_key = {{(JF_KEY_W - SRPT_W) {1'b0}}, backlog_sat};
  wire [JF_WKEY_W-1:0] srpt_wkey = {{(JF_WKEY_W - SRPT_W) {1'b0}}, backlog_sat};

  // The tree compares the unsaturated low bits of the backlog, and a HIGH
  // order in place of the saturation. The saturated key 32,767 sorts behind
  // every SRPT key, as HIGH does, and the saturation test, which waits for
  // the top bits of the sum, then meets the compares after the select.
  wire [JF_KEY_W-1:0] srpt_raw_key = {{(JF_KEY_W - SRPT_W) {1'b0}}, backlog[SRPT_W-1:0]};
  wire [JF_CLAMP_W-1:0] srpt_order = backlog_over ? JF_CLAMP_HIGH : JF_CLAMP_NONE;

  wire [JF_KEY_W-1:0] refill_key = srpt_mode ? srpt_key : next_key;
  wire [JF_KEY_W-1:0] refill_raw_key = srpt_mode ? srpt_raw_key : next_raw_key;
  wire [JF_CLAMP_W-1:0] refill_clamp = srpt_mode ? JF_CLAMP_NONE : next_clamp;
  wire [JF_CLAMP_W-1:0] refill_order = srpt_mode ? srpt_order : next_clamp;
  wire [JF_WKEY_W-1:0] refill_wkey = srpt_mode ? srpt_wkey : next_wkey_clamped;

  // ==========================================================================
  // Operation
  // ==========================================================================

  wire insert_push = !pop_offer || refill_from_push;
  wire enter_issue = push_issue || (pop_issue && (!refill_from_push || push_wait));

  assign push_read = push_issue || (pop_issue && refill_from_push && push_wait);

  reg [JF_OP_W-1:0] op_kind;
  always @(*) begin
    if (pop_offer) begin
      op_kind = (refill_from_push && !push_wait) ? JF_OP_POP : JF_OP_REPLACE;
    end else if (push_wait) begin
      op_kind = JF_OP_PUSH;
    end else begin
      op_kind = JF_OP_NONE;
    end
  end

  wire [JF_ENTRY_W-1:0] push_entry = {push_key, push_queue, push_gen, push_index};
  wire [JF_ENTRY_W-1:0] refill_entry = {refill_key, cand_queue, cand_gen, next_index};
  wire [JF_ENTRY_W-1:0] op_entry = insert_push ? push_entry : refill_entry;
  wire [JF_CLAMP_W-1:0] op_clamp = insert_push ? push_clamp : refill_clamp;

  // The tree compares both keys and picks the results late, because
  // insert_push waits for the look-ahead reads.
  assign tree_op_valid        = pop_offer || push_wait;
  assign tree_op_kind         = op_kind;
  assign tree_op_entry        = op_entry;
  assign tree_op_clamp        = op_clamp;
  assign tree_op_push_key     = push_raw_key;
  assign tree_op_push_clamp   = push_clamp;
  assign tree_op_refill       = !insert_push;
  assign tree_op_refill_key   = refill_raw_key;
  assign tree_op_refill_clamp = refill_order;
  assign aft_clamp_valid      = enter_issue && (op_clamp != JF_CLAMP_NONE);

  // Entering rank for the window, a cycle after its op. The rank engine
  // takes it from here, and both clamps count it into the window in force.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_valid_q <= 1'b0;
      enter_fresh_q <= 1'b1;
      enter_wkey_q  <= {JF_WKEY_W{1'b0}};
    end else begin
      enter_valid_q <= enter_issue;
      enter_fresh_q <= tree_empty;
      enter_wkey_q  <= insert_push ? push_wkey_clamped : refill_wkey;
    end
  end

  assign aft_enter_wkey = enter_wkey_q;

  // Turn between a waiting push and the pop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_pop_q <= 1'b1;
    end else if (push_read) begin
      turn_pop_q <= 1'b1;
    end else if (pop_issue) begin
      turn_pop_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Decision outputs
  // ==========================================================================

  reg                  free_valid_q;
  reg [JF_INDEX_W-1:0] free_index_q;

  assign aft_dec_valid   = pop_issue;
  assign aft_dec_queue   = cand_queue;
  assign aft_dec_stale   = stale;
  assign aft_dec_last    = !stale && last;
  assign aft_dec_deq     = deq_new;

  assign aft_pop_valid   = pop_issue && !stale;
  assign aft_pop_queue   = cand_queue;
  assign aft_pop_index   = cand_index;
  assign aft_pop_key     = cand_key;
  assign aft_pop_payload = qm_la_payload;
  assign aft_stale_valid = pop_issue && stale;

  // Free one cycle after the pop, once the payload has left for jf_deq
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_index_q <= {JF_INDEX_W{1'b0}};
    end else begin
      free_valid_q <= pop_issue && !stale;
      free_index_q <= cand_index;
    end
  end

  assign aft_free_valid   = free_valid_q;
  assign aft_free_index   = free_index_q;
  assign aft_dbg_inflight = {{(JF_DCOUNT_W - 1) {1'b0}}, free_valid_q};
  assign aft_idle         = !push_head_valid_q && !free_valid_q;

  // ==========================================================================
  // Per-queue tables
  // ==========================================================================

  reg                   sweep_done_q;
  reg [JF_QUEUE_AW-1:0] sweep_queue_q;

  // Initialization sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done_q  <= 1'b0;
      sweep_queue_q <= {JF_QUEUE_AW{1'b0}};
    end else if (!sweep_done_q) begin
      sweep_done_q  <= (sweep_queue_q == LAST_QUEUE);
      sweep_queue_q <= sweep_queue_q + 1'b1;
    end
  end

  assign aft_init_done = sweep_done_q;

  wire                   deq_wr_en = !sweep_done_q || pop_issue;
  wire [JF_QUEUE_AW-1:0] deq_wr_queue = sweep_done_q ? cand_queue : sweep_queue_q;
  wire [JF_DEQREP_W-1:0] deq_wr_data = sweep_done_q ? deq_new : {JF_DEQREP_W{1'b0}};

  wire                   enq_wr_en = !sweep_done_q || cmt_valid_dc;
  wire [JF_QUEUE_AW-1:0] enq_wr_queue = sweep_done_q ? cmt_queue_dc : sweep_queue_q;
  wire [JF_ENQREP_W-1:0] enq_wr_data = sweep_done_q ? cmt_enq_dc : {JF_ENQREP_W{1'b0}};

  // Enqueue replica, written from the registered commit bus
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_ENQREP_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_enq_replica (
      .clk    (clk),
      .wr_en  (enq_wr_en),
      .wr_addr(enq_wr_queue),
      .wr_data(enq_wr_data),
      .rd_en  (cand_valid_la),
      .rd_addr(cand_queue_la),
      .rd_data(enq_replica_rd)
  );

  // Dequeue state, read by the look-ahead
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_DEQREP_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_deq_state (
      .clk    (clk),
      .wr_en  (deq_wr_en),
      .wr_addr(deq_wr_queue),
      .wr_data(deq_wr_data),
      .rd_en  (cand_valid_la),
      .rd_addr(cand_queue_la),
      .rd_data(deq_state_rd)
  );

  // Dequeue replica, read by the enqueue pipeline
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_DEQREP_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_deq_replica (
      .clk    (clk),
      .wr_en  (deq_wr_en),
      .wr_addr(deq_wr_queue),
      .wr_data(deq_wr_data),
      .rd_en  (qm_rep_valid),
      .rd_addr(qm_rep_queue),
      .rd_data(aft_rep_data)
  );

  // Head table, written by every entry that enters the tree
  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_INDEX_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_head_table (
      .clk    (clk),
      .wr_en  (enter_issue),
      .wr_addr(op_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW]),
      .wr_data(op_entry[JF_ENTRY_INDEX_LSB+:JF_INDEX_W]),
      .rd_en  (rcl_head_rd_valid),
      .rd_addr(rcl_head_rd_queue),
      .rd_data(aft_head_rd_index)
  );

  // Head mark, the enqueue units just after the live head's commit. It is
  // written in the op cycle and read without forwarding. The entry written
  // in the cycle of a read is young when that read's data is used, so no
  // live pop can take it, and a stale pop does not use the mark.
  wire [JF_BACKLOG_W-1:0] mark_wr_data = insert_push ? push_mark : refill_mark;

  jf_ram_1r1w #(
      .DEPTH (JF_QUEUES),
      .WIDTH (JF_BACKLOG_W),
      .ADDR_W(JF_QUEUE_AW)
  ) u_head_mark (
      .clk    (clk),
      .wr_en  (enter_issue),
      .wr_addr(op_entry[JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW]),
      .wr_data(mark_wr_data),
      .rd_en  (cand_valid_la),
      .rd_addr(cand_queue_la),
      .rd_data(head_mark_rd)
  );

endmodule
