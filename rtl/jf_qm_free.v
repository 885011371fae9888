// ============================================================================
// jf_qm_free.v : free lists and store index allocation
// ============================================================================

module jf_qm_free (
    clk,
    rst_n,
    aft_free_valid,
    aft_free_index,
    rcl_alloc_valid,
    rcl_alloc_index,
    qm_rcl_alloc_ready,
    alloc_take,
    alloc_avail,
    alloc_index,
    free_count
);

  `include "jf_params.vh"
  `include "jf_defs.vh"

  // verilog_format: off
  localparam integer IW          = JF_INDEX_W;
  localparam integer PF_DEPTH    = 4;
  localparam integer PF_CW       = 3;
  localparam integer HOLD_DEPTH  = 2;
  localparam integer HOLD_AW     = 1;
  localparam [JF_DCOUNT_W-1:0] DESCS = JF_DESCS[JF_DCOUNT_W-1:0];
  localparam [PF_CW-1:0] PF_LIMIT = 3'd4;
  // verilog_format: on

  // verilog_format: off
  input  wire                   clk;
  input  wire                   rst_n;

  // Indices returned by pops and by the walker
  input  wire                   aft_free_valid;
  input  wire [IW-1:0]          aft_free_index;
  input  wire                   rcl_alloc_valid;
  input  wire [IW-1:0]          rcl_alloc_index;
  output wire                   qm_rcl_alloc_ready;

  // Allocation at the commit
  input  wire                   alloc_take;
  output wire                   alloc_avail;
  output wire [IW-1:0]          alloc_index;
  output wire [JF_DCOUNT_W-1:0] free_count;
  // verilog_format: on

  // ==========================================================================
  // Sources
  // ==========================================================================

  reg                    free_q_valid;
  reg  [         IW-1:0] free_q_index;

  reg  [         IW-1:0] list_wr_ptr;
  reg  [         IW-1:0] list_rd_ptr;
  reg  [JF_DCOUNT_W-1:0] list_count;
  reg                    list_rd_pending;
  wire [         IW-1:0] list_rd_data;

  reg  [         IW-1:0] pf_index                             [0:PF_DEPTH-1];
  reg  [      PF_CW-1:0] pf_count;

  wire                   hold_empty;
  wire                   hold_full;
  wire [         IW-1:0] hold_index;

  reg  [JF_DCOUNT_W-1:0] never_used;
  reg  [JF_DCOUNT_W-1:0] free_total;

  // Pop-filled list first, then the walker's indices, then never-used ones
  wire                   use_pf = (pf_count != {PF_CW{1'b0}});
  wire                   use_hold = !use_pf && !hold_empty;
  wire                   use_new = !use_pf && hold_empty;
  wire                   new_avail = !never_used[IW];

  assign alloc_avail = use_pf || !hold_empty || new_avail;
  assign alloc_index = use_pf ? pf_index[0] : use_hold ? hold_index : never_used[IW-1:0];

  wire take_pf = alloc_take && use_pf;
  wire take_hold = alloc_take && use_hold;
  wire take_new = alloc_take && use_new;

  // ==========================================================================
  // Pop-filled list
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q_valid <= 1'b0;
      free_q_index <= {IW{1'b0}};
    end else begin
      free_q_valid <= aft_free_valid;
      free_q_index <= aft_free_index;
    end
  end

  // A freed index skips the RAM whenever the prefetch has room, so it can be
  // allocated two cycles after the free. The RAM read lands one cycle later,
  // and its room is reserved when it is issued.
  wire [PF_CW-1:0] pf_filled = pf_count + {{(PF_CW - 1) {1'b0}}, list_rd_pending};
  wire bypass = free_q_valid && (pf_filled < PF_LIMIT);
  wire list_wr = free_q_valid && !bypass;
  wire list_rd = (list_count != {JF_DCOUNT_W{1'b0}}) &&
      (pf_filled + {{(PF_CW - 1) {1'b0}}, bypass} < PF_LIMIT);

  jf_ram_1r1w #(
      .DEPTH (JF_DESCS),
      .WIDTH (IW),
      .ADDR_W(IW)
  ) u_list (
      .clk    (clk),
      .wr_en  (list_wr),
      .wr_addr(list_wr_ptr),
      .wr_data(free_q_index),
      .rd_en  (list_rd),
      .rd_addr(list_rd_ptr),
      .rd_data(list_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr     <= {IW{1'b0}};
      list_rd_ptr     <= {IW{1'b0}};
      list_count      <= {JF_DCOUNT_W{1'b0}};
      list_rd_pending <= 1'b0;
    end else begin
      if (list_wr) begin
        list_wr_ptr <= list_wr_ptr + 1'b1;
      end
      if (list_rd) begin
        list_rd_ptr <= list_rd_ptr + 1'b1;
      end
      if (list_wr != list_rd) begin
        list_count <= list_wr ? list_count + 1'b1 : list_count - 1'b1;
      end
      list_rd_pending <= list_rd;
    end
  end

  // Prefetch, head at entry 0
  reg     [PF_CW-1:0] pf_keep;
  reg     [PF_CW-1:0] pf_fill_at;
  reg     [   IW-1:0] pf_next    [0:PF_DEPTH-1];
  integer             slot;
  integer             slot_reg;

  always @* begin
    pf_keep    = pf_count - {{(PF_CW - 1) {1'b0}}, take_pf};
    pf_fill_at = pf_keep + {{(PF_CW - 1) {1'b0}}, list_rd_pending};
    for (slot = 0; slot < PF_DEPTH; slot = slot + 1) begin
      if (take_pf && (slot < PF_DEPTH - 1)) begin
        pf_next[slot] = pf_index[slot+1];
      end else begin
        pf_next[slot] = pf_index[slot];
      end
      if (list_rd_pending && (pf_keep == slot[PF_CW-1:0])) begin
        pf_next[slot] = list_rd_data;
      end
      if (bypass && (pf_fill_at == slot[PF_CW-1:0])) begin
        pf_next[slot] = free_q_index;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_count <= {PF_CW{1'b0}};
      for (slot_reg = 0; slot_reg < PF_DEPTH; slot_reg = slot_reg + 1) begin
        pf_index[slot_reg] <= {IW{1'b0}};
      end
    end else begin
      pf_count <= pf_fill_at + {{(PF_CW - 1) {1'b0}}, bypass};
      for (slot_reg = 0; slot_reg < PF_DEPTH; slot_reg = slot_reg + 1) begin
        pf_index[slot_reg] <= pf_next[slot_reg];
      end
    end
  end

  // ==========================================================================
  // Walker indices
  // ==========================================================================

  wire hold_wr = rcl_alloc_valid && !hold_full;

  jf_fifo #(
      .DEPTH(HOLD_DEPTH),
      .AW   (HOLD_AW),
      .WIDTH(IW)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (hold_wr),
      .wr_data(rcl_alloc_index),
      .rd_en  (take_hold),
      .rd_data(hold_index),
      .empty  (hold_empty),
      .full   (hold_full),
      .count  ()
  );

  assign qm_rcl_alloc_ready = !hold_full;

  // ==========================================================================
  // Never-used indices and the free total
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_used <= {JF_DCOUNT_W{1'b0}};
    end else if (take_new) begin
      never_used <= never_used + 1'b1;
    end
  end

  wire [1:0] free_in = {1'b0, aft_free_valid} + {1'b0, hold_wr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total <= DESCS;
    end else begin
      free_total <= free_total + {{(JF_DCOUNT_W - 2) {1'b0}}, free_in} -
          {{(JF_DCOUNT_W - 1) {1'b0}}, alloc_take};
    end
  end

  assign free_count = free_total;

endmodule
