// ============================================================================
// jf_reclaim_tb.sv : flush and reclaim walker testbench
// ============================================================================

module jf_reclaim_tb;

`include "jf_params.vh"
`include "jf_defs.vh"

  localparam int PUSH_FIFO_DEPTH = 16;
  localparam int MAX_LIST = (JF_DESCS > 4096) ? 600 : JF_DESCS;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;

  logic                   qm_flush_valid;
  logic [JF_QUEUE_AW-1:0] qm_flush_queue;
  logic [ JF_COUNT_W-1:0] qm_flush_count;
  logic [ JF_INDEX_W-1:0] qm_flush_tail;
  logic [            7:0] aft_push_wr_count;
  logic [            7:0] aft_push_rd_count;
  logic                   rcl_head_rd_valid;
  logic [JF_QUEUE_AW-1:0] rcl_head_rd_queue;
  logic [ JF_INDEX_W-1:0] aft_head_rd_index;
  logic                   rcl_walk_rd_valid;
  logic [ JF_INDEX_W-1:0] rcl_walk_rd_index;
  logic [ JF_INDEX_W-1:0] qm_walk_next_index;
  logic                   rcl_back_rd_valid;
  logic [ JF_INDEX_W-1:0] rcl_back_rd_index;
  logic [ JF_INDEX_W-1:0] qm_walk_prev_index;
  logic                   rcl_alloc_valid;
  logic [ JF_INDEX_W-1:0] rcl_alloc_index;
  logic                   qm_rcl_alloc_ready;
  logic                   rcl_qop_valid;
  logic [JF_QUEUE_AW-1:0] rcl_qop_queue;
  logic [ JF_COUNT_W-1:0] rcl_qop_count;
  logic                   qm_rcl_qop_ready;
  logic [JF_DCOUNT_W-1:0] rcl_free_count;
  logic                   rcl_idle;
  logic                   rcl_init_done;
  logic [JF_DCOUNT_W-1:0] rcl_dbg_held;

  jf_reclaim u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .qm_flush_valid    (qm_flush_valid),
      .qm_flush_queue    (qm_flush_queue),
      .qm_flush_count    (qm_flush_count),
      .qm_flush_tail     (qm_flush_tail),
      .aft_push_wr_count (aft_push_wr_count),
      .aft_push_rd_count (aft_push_rd_count),
      .rcl_head_rd_valid (rcl_head_rd_valid),
      .rcl_head_rd_queue (rcl_head_rd_queue),
      .aft_head_rd_index (aft_head_rd_index),
      .rcl_walk_rd_valid (rcl_walk_rd_valid),
      .rcl_walk_rd_index (rcl_walk_rd_index),
      .qm_walk_next_index(qm_walk_next_index),
      .rcl_back_rd_valid (rcl_back_rd_valid),
      .rcl_back_rd_index (rcl_back_rd_index),
      .qm_walk_prev_index(qm_walk_prev_index),
      .rcl_alloc_valid   (rcl_alloc_valid),
      .rcl_alloc_index   (rcl_alloc_index),
      .qm_rcl_alloc_ready(qm_rcl_alloc_ready),
      .rcl_qop_valid     (rcl_qop_valid),
      .rcl_qop_queue     (rcl_qop_queue),
      .rcl_qop_count     (rcl_qop_count),
      .qm_rcl_qop_ready  (qm_rcl_qop_ready),
      .rcl_free_count    (rcl_free_count),
      .rcl_idle          (rcl_idle),
      .rcl_init_done     (rcl_init_done),
      .rcl_dbg_held      (rcl_dbg_held)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Store, head table and push counters seen by the walker
  // ==========================================================================

  logic [JF_INDEX_W-1:0] next_word [JF_DESCS];
  logic [JF_INDEX_W-1:0] prev_word [JF_DESCS];
  logic [JF_INDEX_W-1:0] head_table[JF_QUEUES];
  bit                    head_ready[JF_QUEUES];

  // Head arrivals in flight: a queue's head becomes current when its push issues
  typedef struct {
    int unsigned queue;
    int unsigned index;
    bit          real_head;
  } push_t;
  push_t push_fifo[$];
  push_t push_later[$];
  int    push_later_delay[$];

  // Flushed lists in record order
  typedef struct {
    int unsigned queue;
    int unsigned count;
    longint      born;
    int unsigned list[$];
  } record_t;
  record_t records[$];
  record_t walk_expect[$];

  int unsigned pool[$];
  bit queue_busy[JF_QUEUES];
  bit handed[JF_DESCS];

  int unsigned seed = 1;
  int errors = 0;
  longint flushed_total = 0;
  longint allocated_total = 0;
  longint outstanding = 0;
  longint returns_total = 0;
  longint walk_cycles = 0;
  longint busy_cycles = 0;
  longint records_done = 0;
  longint cycle = 0;

  // Walk check state: step k of a walk of n entries returns list[(k - 1) / 2]
  // for odd k and list[n - k / 2] for even k
  int unsigned walk_step = 0;
  bit walk_active = 0;
  record_t walk_cur;
  int unsigned return_order[$];

  // Lengths drawn ahead of the random ones, and the starts that follow an
  // even walk of 4 or more in the cycle of its last return, where the tail of
  // the new record and the last backward read meet on one register
  int unsigned forced_lengths[$];
  int unsigned ended_count = 0;
  longint even_handoffs = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endfunction

  task automatic clear_model();
    pool.delete();
    for (int i = 0; i < JF_DESCS; i++) begin
      pool.push_back(i);
      handed[i] = 0;
    end
    for (int q = 0; q < JF_QUEUES; q++) begin
      queue_busy[q] = 0;
      head_ready[q] = 1;
    end
    push_fifo.delete();
    push_later.delete();
    push_later_delay.delete();
    records.delete();
    walk_expect.delete();
    flushed_total = 0;
    allocated_total = 0;
    outstanding = 0;
    returns_total = 0;
    return_order.delete();
    walk_active = 0;
    walk_step = 0;
    aft_push_wr_count = 8'd0;
    aft_push_rd_count = 8'd0;
  endtask

  // Read ports, one cycle, data held between reads
  always @(posedge clk) begin
    if (rcl_walk_rd_valid) qm_walk_next_index <= next_word[rcl_walk_rd_index];
    if (rcl_back_rd_valid) qm_walk_prev_index <= prev_word[rcl_back_rd_index];
    if (rcl_head_rd_valid) aft_head_rd_index <= head_table[rcl_head_rd_queue];
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned flush_rate = 10;
  int unsigned alloc_rate = 70;
  int unsigned qop_rate = 60;
  int unsigned push_rate = 50;
  int unsigned max_list = 40;

  function automatic int unsigned pick_length();
    int unsigned r = $urandom_range(99);
    int unsigned n;
    if (forced_lengths.size() > 0) n = forced_lengths.pop_front();
    else if (r < 30) n = 1;
    else if (r < 50) n = $urandom_range(4, 2);
    else if (r < 90) n = $urandom_range(max_list, 1);
    else n = $urandom_range(MAX_LIST, 1);
    if (n > pool.size()) n = pool.size();
    return n;
  endfunction

  // Drive inputs for the next cycle, after the model saw this one
  task automatic drive();
    int unsigned q;
    int unsigned n;
    record_t rec;

    qm_flush_valid = 1'b0;
    qm_flush_queue = JF_QUEUE_AW'($urandom);
    qm_flush_count = JF_COUNT_W'($urandom);
    qm_flush_tail = JF_INDEX_W'($urandom);
    if ($urandom_range(99) < flush_rate && pool.size() > 0) begin
      q = $urandom_range(JF_QUEUES - 1);
      if (!queue_busy[q]) begin
        n = pick_length();
        rec.queue = q;
        rec.count = n;
        rec.born = cycle;
        rec.list.delete();
        for (int i = 0; i < n; i++) begin
          int unsigned slot = $urandom_range(pool.size() - 1);
          int unsigned index = pool[slot];
          pool.delete(slot);
          rec.list.push_back(index);
          handed[index] = 1;
        end
        for (int i = 0; i + 1 < n; i++) next_word[rec.list[i]] = JF_INDEX_W'(rec.list[i+1]);
        next_word[rec.list[n-1]] = JF_INDEX_W'($urandom);
        for (int i = 1; i < n; i++) prev_word[rec.list[i]] = JF_INDEX_W'(rec.list[i-1]);
        prev_word[rec.list[0]] = JF_INDEX_W'($urandom);

        // The head is current at once, or arrives by a push in flight that is
        // counted within two cycles of the flush
        if ($urandom_range(99) < 50 || push_fifo.size() + push_later.size() >= PUSH_FIFO_DEPTH - 1) begin
          head_table[q] = JF_INDEX_W'(rec.list[0]);
          head_ready[q] = 1;
        end else begin
          head_table[q] = JF_INDEX_W'($urandom);
          head_ready[q] = 0;
          push_later.push_back('{queue: q, index: rec.list[0], real_head: 1});
          push_later_delay.push_back($urandom_range(1, 0));
        end

        queue_busy[q] = 1;
        records.push_back(rec);
        walk_expect.push_back(rec);
        qm_flush_valid = 1'b1;
        qm_flush_queue = JF_QUEUE_AW'(q);
        qm_flush_count = JF_COUNT_W'(n);
        qm_flush_tail = JF_INDEX_W'(rec.list[n-1]);
      end
    end

    qm_rcl_alloc_ready = ($urandom_range(99) < alloc_rate);
    qm_rcl_qop_ready = ($urandom_range(99) < qop_rate);
  endtask

  // Push FIFO of the tracker: delayed writes, background traffic, issue
  task automatic advance_pushes();
    for (int i = push_later.size() - 1; i >= 0; i--) begin
      if (push_later_delay[i] == 0) begin
        push_fifo.push_back(push_later[i]);
        aft_push_wr_count++;
        push_later.delete(i);
        push_later_delay.delete(i);
      end else begin
        push_later_delay[i]--;
      end
    end
    // No other traffic while draining, so a record waiting on one push too many hangs
    if (flush_rate != 0 && push_fifo.size() + push_later.size() < PUSH_FIFO_DEPTH - 4 &&
        $urandom_range(99) < 15) begin
      push_fifo.push_back('{queue: 0, index: 0, real_head: 0});
      aft_push_wr_count++;
    end
    if (push_fifo.size() > 0 && $urandom_range(99) < push_rate) begin
      push_t p = push_fifo.pop_front();
      if (p.real_head) begin
        head_table[p.queue] = JF_INDEX_W'(p.index);
        head_ready[p.queue] = 1;
      end
      aft_push_rd_count++;
    end
  endtask

  // ==========================================================================
  // Checks, sampled before each rising edge
  // ==========================================================================

  task automatic check_cycle();
    // A walk is due when a list is open, or a record flushed long enough ago
    // for its stamp and the record FIFO to have settled is waiting
    if (walk_active || (walk_expect.size() > 0 && cycle - walk_expect[0].born >= 8)) busy_cycles++;
    cycle++;

    // Status against the model of this cycle
    if (rcl_dbg_held !== JF_DCOUNT_W'(flushed_total - allocated_total)) begin
      fail($sformatf("rcl_dbg_held %0d, expected %0d", rcl_dbg_held, flushed_total - allocated_total));
    end
    if (rcl_idle !== (outstanding == 0)) begin
      fail($sformatf("rcl_idle %0d with %0d records outstanding", rcl_idle, outstanding));
    end
    if (rcl_free_count > rcl_dbg_held) fail("free count above held count");

    // An entry returned in cycle c is on the free list from c + 1
    if (rcl_free_count !== JF_DCOUNT_W'(returns_total - allocated_total)) begin
      fail($sformatf("rcl_free_count %0d, expected %0d", rcl_free_count,
                     returns_total - allocated_total));
    end

    // Walk: one return per cycle in the n cycles after the head read, and each
    // chain read only where a later return needs it
    ended_count = 0;
    if (walk_active) begin
      int unsigned k = walk_step + 1;
      int unsigned n = walk_cur.count;
      bit want_forward = (k % 2 == 0) && (k + 1 <= n);
      bit want_backward = (k % 2 == 1) && (k >= 3) && (k + 1 <= n);
      walk_step = k;
      return_order.push_back((k % 2 == 1) ? walk_cur.list[(k-1)/2] : walk_cur.list[n-k/2]);
      returns_total++;
      walk_cycles++;
      if (rcl_walk_rd_valid !== want_forward) begin
        fail($sformatf("walk read %0d at step %0d of %0d", rcl_walk_rd_valid, k, n));
      end else if (want_forward && rcl_walk_rd_index !== JF_INDEX_W'(walk_cur.list[k/2-1])) begin
        fail($sformatf("walk read %0d, expected %0d", rcl_walk_rd_index, walk_cur.list[k/2-1]));
      end
      if (rcl_back_rd_valid !== want_backward) begin
        fail($sformatf("back read %0d at step %0d of %0d", rcl_back_rd_valid, k, n));
      end else if (want_backward && rcl_back_rd_index !== JF_INDEX_W'(walk_cur.list[n-(k-1)/2])) begin
        fail($sformatf("back read %0d, expected %0d", rcl_back_rd_index, walk_cur.list[n-(k-1)/2]));
      end
      if (k == n) begin
        walk_active = 0;
        ended_count = n;
      end
    end else if (rcl_walk_rd_valid || rcl_back_rd_valid) begin
      fail("walker read outside a list");
    end

    // Head read: in the cycle of the last return at the earliest, only once
    // the head arrival has issued, and only in record order
    if (rcl_head_rd_valid) begin
      if (walk_active) fail("head read while a list is being walked");
      if (walk_expect.size() == 0) begin
        fail("head read with no record");
      end else begin
        walk_cur = walk_expect.pop_front();
        if (rcl_head_rd_queue !== JF_QUEUE_AW'(walk_cur.queue)) begin
          fail($sformatf("head read of queue %0d, expected %0d", rcl_head_rd_queue, walk_cur.queue));
        end
        if (!head_ready[walk_cur.queue]) fail("head read before the head arrival issued");
        if (ended_count >= 4 && ended_count % 2 == 0 && walk_cur.count >= 2) even_handoffs++;
        walk_active = 1;
        walk_step = 0;
      end
    end

    // Allocation
    if (rcl_alloc_valid && qm_rcl_alloc_ready) begin
      if (!handed[rcl_alloc_index]) begin
        fail($sformatf("allocated index %0d that was not flushed", rcl_alloc_index));
      end
      if (return_order.size() == 0) begin
        fail("allocation with nothing returned");
      end else if (32'(rcl_alloc_index) != return_order.pop_front()) begin
        fail($sformatf("allocated index %0d out of return order", rcl_alloc_index));
      end
      handed[rcl_alloc_index] = 0;
      pool.push_back(32'(rcl_alloc_index));
      allocated_total++;
    end

    // Recheck in record order, once the whole list has been walked
    if (rcl_qop_valid && qm_rcl_qop_ready) begin
      if (records.size() == 0) begin
        fail("recheck with no record");
      end else begin
        record_t r = records.pop_front();
        if (rcl_qop_queue !== JF_QUEUE_AW'(r.queue) || rcl_qop_count !== JF_COUNT_W'(r.count)) begin
          fail($sformatf("recheck %0d/%0d, expected %0d/%0d", rcl_qop_queue, rcl_qop_count,
                         r.queue, r.count));
        end
        foreach (walk_expect[i]) begin
          if (walk_expect[i].queue == r.queue) fail("recheck before the walk started");
        end
        if (walk_active && walk_cur.queue == r.queue) fail("recheck before the walk ended");
        queue_busy[r.queue] = 0;
        outstanding--;
        records_done++;
      end
    end
    if (qm_flush_valid) begin
      flushed_total += 64'(qm_flush_count);
      outstanding++;
    end
  endtask

  task automatic run_cycles(int n, bit vary = 0);
    for (int c = 0; c < n && errors == 0; c++) begin
      // Spells of slow push issue keep head arrivals waiting in the push FIFO
      if (vary && c % 400 == 0) begin
        case ($urandom_range(3))
          0: push_rate = 2;
          1: push_rate = 10;
          2: push_rate = 50;
          default: push_rate = 100;
        endcase
      end
      @(negedge clk);
      drive();
      #1;
      check_cycle();
      @(posedge clk);
      #1;
      advance_pushes();
    end
  endtask

  task automatic drain();
    flush_rate = 0;
    alloc_rate = 100;
    qop_rate = 100;
    push_rate = 100;
    run_cycles(3 * JF_DESCS + 2000);
    if (!rcl_idle) fail("not idle after drain");
    if (rcl_free_count != 0) fail("free list not empty after drain");
    if (rcl_dbg_held != 0) fail("held count not zero after drain");
    if (pool.size() != JF_DESCS) fail($sformatf("%0d entries lost", JF_DESCS - pool.size()));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    qm_flush_valid = 1'b0;
    qm_rcl_alloc_ready = 1'b0;
    qm_rcl_qop_ready = 1'b0;
    repeat (3) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
    #1;
    if (rcl_alloc_valid || rcl_qop_valid || rcl_head_rd_valid || rcl_walk_rd_valid ||
        rcl_back_rd_valid) begin
      fail("outputs valid right after reset");
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    longint burst_reads;
    longint burst_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clear_model();
    qm_flush_valid = 1'b0;
    qm_rcl_alloc_ready = 1'b0;
    qm_rcl_qop_ready = 1'b0;
    do_reset();
    @(negedge clk);
    if (!rcl_init_done) fail("rcl_init_done low after reset");

    // Random traffic with backpressure on both outputs
    run_cycles(20000, 1);

    // Reset under traffic, then a flush in the first cycle after it
    do_reset();
    flush_rate = 100;
    run_cycles(1);
    flush_rate = 10;
    run_cycles(20000, 1);

    // Deep lists and slow rechecks
    max_list = MAX_LIST;
    qop_rate = 10;
    run_cycles(20000, 1);
    drain();

    // Walk rate: many records at once, outputs always ready
    flush_rate = 100;
    alloc_rate = 100;
    qop_rate = 100;
    push_rate = 100;
    max_list = 8;
    run_cycles(300);
    walk_cycles = 0;
    busy_cycles = 0;
    run_cycles(3000);
    burst_reads = walk_cycles;
    burst_cycles = busy_cycles;
    drain();

    // Back-to-back records in length pairs (4, 2), (4, 3), (6, 2), (4, 4) and
    // (6, 3), each started in the cycle of the last return before it
    flush_rate = 100;
    max_list = 8;
    for (int i = 0; i < 40; i++) begin
      forced_lengths.push_back(4);
      forced_lengths.push_back(2);
      forced_lengths.push_back(4);
      forced_lengths.push_back(3);
      forced_lengths.push_back(6);
      forced_lengths.push_back(2);
      forced_lengths.push_back(4);
      forced_lengths.push_back(4);
      forced_lengths.push_back(6);
      forced_lengths.push_back(3);
    end
    run_cycles(3000);
    forced_lengths.delete();
    drain();
    $display("seed %0d, %0d starts right after an even walk of 4 or more", seed, even_handoffs);
    if (even_handoffs < 20) fail("fewer than 20 starts right after an even walk of 4 or more");

    $display("seed %0d, %0d records walked, returns in %0d of %0d cycles with a walk due",
             seed, records_done, burst_reads, burst_cycles);
    if (burst_cycles == 0 || burst_reads * 100 < burst_cycles * 95) begin
      fail("walker below 0.95 returns per cycle on back-to-back records");
    end
    if (records_done < 100) fail("fewer than 100 records walked");
    if (errors == 0) $display("PASS jf_reclaim seed %0d", seed);
    else $display("FAIL jf_reclaim %0d errors", errors);
    $finish;
  end

endmodule
