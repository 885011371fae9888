// ============================================================================
// jf_pifo_fv.sv : formal harness of the whole block, small build
// ============================================================================

module jf_pifo_fv #(
    parameter int PRELOAD = 0
) (
    input logic        clk,
    input logic        free_enq_valid,
    input logic [63:0] free_enq_data,
    input logic        free_rsp_ready,
    input logic        free_deq_ready,
    input logic        free_credit_valid,
    input logic [ 7:0] credit_count
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  localparam int EW = JF_ENTRY_W;

  // Property groups. A job that defines one group macro checks that group
  // alone, and a job that defines none checks every group but the two queue
  // groups.
`ifndef JF_FV_QUEUES
`ifndef JF_FV_GENERATIONS
`ifndef JF_FV_ACCOUNTING
`ifndef JF_FV_NODES
`ifndef JF_FV_HEAP
`ifndef JF_FV_WINDOW
`define JF_FV_ACCOUNTING
`define JF_FV_NODES
`define JF_FV_HEAP
`define JF_FV_WINDOW
`endif
`endif
`endif
`endif
`endif
`endif

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The enqueue stream holds a beat until it is taken. Beats name one of the
  // eight queues or a bad queue, with short lengths, handle zero and any
  // host rank. With PRELOAD above zero the first beats are fixed and every
  // stream is ready until they are taken, so the free traffic that follows
  // meets queues that are already backlogged.
  logic        init = 1'b1;
  logic        enq_ready;
  logic        held_beat;
  logic [63:0] held_data;
  logic [ 3:0] beats;
  logic [63:0] free_beat;

  wire [63:0] preload_beat = {
    4'd0, 16'(beats * 4'd5), 16'd0, 6'd0, 8'(64 + 64 * (beats % 3)), 10'd0, 1'b0, beats[2:0]
  };

  // Reset, fixed beats, held beats and fixed fields are driven, not only
  // assumed. Each driven value is the one that the assumptions below force,
  // so the traces are the same, but the unrolled model folds to constants
  // where it carried constraints, and the bounded jobs run several times
  // faster.
  always_comb begin
    free_beat = free_enq_data;
    free_beat[JF_ENQ_QUEUE_LSB+4+:10] = '0;
    free_beat[JF_ENQ_LEN_LSB+8+:6] = '0;
    free_beat[JF_ENQ_HANDLE_LSB+:JF_HANDLE_W] = '0;
    free_beat[JF_ENQ_RSVD_LSB+:JF_ENQ_RSVD_W] = '0;
  end

  wire        rst_n = !init;
  wire        preloading = beats < 4'(PRELOAD);
  wire        enq_valid = preloading || held_beat || free_enq_valid;
  wire [63:0] enq_data = preloading ? preload_beat : held_beat ? held_data : free_beat;
  wire        rsp_ready = preloading || free_rsp_ready;
  wire        deq_ready = preloading || free_deq_ready;
  wire        credit_valid = !preloading && free_credit_valid;

  always @(posedge clk) begin
    init      <= 1'b0;
    held_beat <= enq_valid && !enq_ready;
    held_data <= enq_data;
  end

  always @(posedge clk) begin
    if (!rst_n) beats <= '0;
    else if (enq_valid && enq_ready && beats < 4'(PRELOAD)) beats <= beats + 4'd1;
  end

  always @(*) begin
    if (preloading) begin
      assume (enq_valid && enq_data == preload_beat);
      assume (rsp_ready && deq_ready && !credit_valid);
    end
    if (held_beat) assume (enq_valid && enq_data == held_data);
    assume (enq_data[JF_ENQ_QUEUE_LSB+4+:10] == 10'd0);
    assume (enq_data[JF_ENQ_LEN_LSB+8+:6] == 6'd0);
    assume (enq_data[JF_ENQ_HANDLE_LSB+:JF_HANDLE_W] == 16'd0);
    assume (enq_data[JF_ENQ_RSVD_LSB+:JF_ENQ_RSVD_W] == 4'd0);
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic        rsp_valid;
  logic [39:0] rsp_data;
  logic        deq_valid;
  logic [63:0] deq_data;
  logic        awready;
  logic        wready;
  logic        bvalid;
  logic [ 1:0] bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  // Registers keep their reset values: host rank, every queue enabled.
  jf_pifo_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_enq_tvalid    (enq_valid),
      .s_enq_tready    (enq_ready),
      .s_enq_tdata     (enq_data),
      .m_rsp_tvalid    (rsp_valid),
      .m_rsp_tready    (rsp_ready),
      .m_rsp_tdata     (rsp_data),
      .m_deq_tvalid    (deq_valid),
      .m_deq_tready    (deq_ready),
      .m_deq_tdata     (deq_data),
      .mac_credit_valid(credit_valid),
      .mac_credit_count(credit_count),
      .time_ns         (48'd0),
      .s_axil_awvalid  (1'b0),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (12'd0),
      .s_axil_awprot   (3'd0),
      .s_axil_wvalid   (1'b0),
      .s_axil_wready   (wready),
      .s_axil_wdata    (32'd0),
      .s_axil_wstrb    (4'd0),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (1'b1),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (1'b0),
      .s_axil_arready  (arready),
      .s_axil_araddr   (12'd0),
      .s_axil_arprot   (3'd0),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (1'b1),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp)
  );

  // ==========================================================================
  // Entry accounting
  // ==========================================================================

  wire [JF_DCOUNT_W+1:0] accounted = (JF_DCOUNT_W + 2)'(u_dut.qm_free_count) +
      (JF_DCOUNT_W + 2)'(u_dut.qm_dbg_queued) + (JF_DCOUNT_W + 2)'(u_dut.aft_dbg_inflight) +
      (JF_DCOUNT_W + 2)'(u_dut.rcl_dbg_held);

`ifdef JF_FV_ACCOUNTING
  entries_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) accounted == (JF_DCOUNT_W + 2)'(JF_DESCS));
  walker_list_held :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.rcl_free_count <= u_dut.rcl_dbg_held);
`endif

  // ==========================================================================
  // Tree
  // ==========================================================================

  `include "jf_tree_fv_geometry.svh"
  `define JF_FV_TREE u_dut.u_tree
  `include "jf_tree_fv_taps.svh"
  `undef JF_FV_TREE

  logic                  ff_sorted;
  logic                  ff_tags;
  logic                  ff_counts;
  logic                  ff_heap;
  logic                  ram_sorted;
  logic                  ram_tags;
  logic                  ram_counts;
  logic                  ram_heap;
  logic                  ram_mirror;
  logic                  ram_head_copy;
  logic [FV_TOTAL_W-1:0] root_total;
  logic [   FV_HELD-1:0] held_valid;
  logic [        EW-1:0] held_entry    [FV_HELD];

  jf_tree_fv_shape #(
      .SP_MODE(1'b0)
  ) u_shape (
      .ff_nodes     (tree_ff_bus),
      .ram_nodes    (tree_ram_bus),
      .ram_heads    (tree_head_bus),
      .wr_valid     (tree_wr_valid),
      .wr_node      (tree_wr_node),
      .wr_data      (tree_wr_data),
      .level_idle   (tree_level_idle),
      .mirror       (tree_mirror),
      .ff_sorted    (ff_sorted),
      .ff_tags      (ff_tags),
      .ff_counts    (ff_counts),
      .ff_heap      (ff_heap),
      .ram_sorted   (ram_sorted),
      .ram_tags     (ram_tags),
      .ram_counts   (ram_counts),
      .ram_heap     (ram_heap),
      .ram_mirror   (ram_mirror),
      .ram_head_copy(ram_head_copy),
      .root_total   (root_total),
      .held_valid   (held_valid),
      .held_entry   (held_entry)
  );

  wire         ram_idle = &tree_level_idle;

  // One entry per queue and generation, every key within half the window
  // above the base
  wire  [15:0] base = u_dut.rank_base_w[15:0];
  logic        queue_gen_unique;
  logic        keys_in_window;

  always_comb begin
    queue_gen_unique = 1'b1;
    keys_in_window   = 1'b1;
    for (int n = 0; n < FV_HELD; n++) begin
      if (held_valid[n]) begin
        if (16'(held_entry[n][JF_ENTRY_KEY_LSB+:16] - base) > 16'd32767) keys_in_window = 1'b0;
        for (int o = n + 1; o < FV_HELD; o++) begin
          if (held_valid[o] && held_entry[o][JF_ENTRY_GEN_LSB+:JF_QUEUE_AW+JF_GEN_W] ==
              held_entry[n][JF_ENTRY_GEN_LSB+:JF_QUEUE_AW+JF_GEN_W])
            queue_gen_unique = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // One live entry per backlogged queue
  // ==========================================================================

  // No register is written here, so every queue stays enabled, no entry goes
  // stale, and a queue holds descriptors when its enqueue count (commit bus)
  // differs from its dequeue count (decision bus). Its one entry is then in
  // the tree, in the push FIFO, or on its way into the FIFO in E5.
  localparam int PUSH_Q_LSB = JF_INDEX_W + JF_GEN_W;

  logic [15:0] enq_count[JF_QUEUES];
  logic [15:0] deq_count[JF_QUEUES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < JF_QUEUES; q++) begin
        enq_count[q] <= '0;
        deq_count[q] <= '0;
      end
    end else begin
      if (u_dut.qm_cmt_valid)
        enq_count[u_dut.qm_cmt_queue] <= u_dut.qm_cmt_enq[JF_ENQREP_COUNT_LSB+:16];
      if (u_dut.aft_dec_valid)
        deq_count[u_dut.aft_dec_queue] <= u_dut.aft_dec_deq[JF_DEQREP_COUNT_LSB+:16];
    end
  end

  wire [JF_PUSH_FIFO_AW-1:0] fifo_read = u_dut.u_aft.u_push_fifo.rd_ptr;
  wire [JF_PUSH_FIFO_AW:0] fifo_level = u_dut.u_aft.u_push_fifo.level;

  logic one_entry_each;
  logic [2:0] entries_of;
  logic [JF_PUSH_FIFO_AW-1:0] slot;

  always_comb begin
    one_entry_each = 1'b1;
    for (int q = 0; q < JF_QUEUES; q++) begin
      entries_of = 3'(u_dut.qm_push_valid && u_dut.qm_push_queue == JF_QUEUE_AW'(q));
      if (u_dut.u_aft.push_head_valid_q &&
          u_dut.u_aft.push_head_q[PUSH_Q_LSB+:JF_QUEUE_AW] == JF_QUEUE_AW'(q))
        entries_of += 3'd1;
      for (int n = 0; n < FV_HELD; n++) begin
        if (held_valid[n] && held_entry[n][JF_ENTRY_QUEUE_LSB+:JF_QUEUE_AW] == JF_QUEUE_AW'(q))
          entries_of += 3'd1;
      end
      for (int k = 0; k < JF_PUSH_FIFO_DEPTH; k++) begin
        slot = fifo_read + JF_PUSH_FIFO_AW'(k);
        if ((JF_PUSH_FIFO_AW + 1)'(k) < fifo_level &&
            u_dut.u_aft.u_push_fifo.mem[slot][PUSH_Q_LSB+:JF_QUEUE_AW] == JF_QUEUE_AW'(q))
          entries_of += 3'd1;
      end
      if (entries_of != ((enq_count[q] != deq_count[q]) ? 3'd1 : 3'd0)) one_entry_each = 1'b0;
    end
  end

`ifdef JF_FV_QUEUES
  one_live_entry_per_backlogged_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_idle || one_entry_each);
`endif

`ifdef JF_FV_GENERATIONS
  one_entry_per_queue_generation :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_idle || queue_gen_unique);
`endif

`ifdef JF_FV_NODES
  tree_nodes_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) ff_sorted && (!ram_idle || ram_sorted));
  tree_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) ff_tags);
  tree_head_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_idle || ram_mirror);
`endif

`ifdef JF_FV_HEAP
  tree_heap_order :
  assert property (@(posedge clk) disable iff (!rst_n) ff_heap && (!ram_idle || ram_heap));
`endif

`ifdef JF_FV_ACCOUNTING
  tree_counters_match :
  assert property (@(posedge clk) disable iff (!rst_n) ff_counts && (!ram_idle || ram_counts));
  tree_count_matches_root :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.u_tree.count_q == 16'(root_total));
`endif

`ifdef JF_FV_WINDOW
  keys_within_half_window :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_idle || keys_in_window);
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  wire tree_fire = u_dut.u_tree.tree_op_valid && u_dut.u_tree.tree_op_ready;

  reach_push :
  cover property (@(posedge clk) disable iff (!rst_n) tree_fire && u_dut.u_tree.tree_op_kind == JF_OP_PUSH);
  reach_replace :
  cover property (@(posedge clk) disable iff (!rst_n) tree_fire && u_dut.u_tree.tree_op_kind == JF_OP_REPLACE);
  reach_three_entries :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_tree.count_q == 16'd3);
  reach_dequeue :
  cover property (@(posedge clk) disable iff (!rst_n) deq_valid && deq_ready);

endmodule
