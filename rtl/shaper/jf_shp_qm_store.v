// ============================================================================
// jf_shp_qm_store.v : descriptor store words and free list
// ============================================================================

module jf_shp_qm_store (
    clk,
    rst_n,
    pay_wr_en,
    pay_wr_index,
    pay_wr_data,
    pay_rd_en,
    pay_rd_index,
    pay_rd_data,
    next_wr_en,
    next_wr_index,
    next_wr_data,
    next_rd_en,
    next_rd_index,
    next_rd_data,
    prev_wr_en,
    prev_wr_index,
    prev_wr_data,
    prev_rd_en,
    prev_rd_index,
    prev_rd_data,
    push_valid,
    push_index,
    alloc_take,
    alloc_avail,
    alloc_index,
    free_count
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer IW       = JF_SHP_INDEX_W;
  localparam integer CW       = JF_SHP_DCOUNT_W;
  localparam integer PF_CW    = 2;

  localparam [CW-1:0]    DESCS    = JF_SHP_DESCS[CW-1:0];
  localparam integer PF_DEPTH = 3;

  localparam [PF_CW-1:0] PF_ROOM  = 2'd2;
  // verilog_format: on

  // verilog_format: off
  input  wire                     clk;
  input  wire                     rst_n;

  // Payload words
  input  wire                     pay_wr_en;
  input  wire [IW-1:0]            pay_wr_index;
  input  wire [JF_SHP_PAY_W-1:0]  pay_wr_data;
  input  wire                     pay_rd_en;
  input  wire [IW-1:0]            pay_rd_index;
  output wire [JF_SHP_PAY_W-1:0]  pay_rd_data;

  // Next words
  input  wire                     next_wr_en;
  input  wire [IW-1:0]            next_wr_index;
  input  wire [JF_SHP_NEXT_W-1:0] next_wr_data;
  input  wire                     next_rd_en;
  input  wire [IW-1:0]            next_rd_index;
  output wire [JF_SHP_NEXT_W-1:0] next_rd_data;

  // Previous words
  input  wire                     prev_wr_en;
  input  wire [IW-1:0]            prev_wr_index;
  input  wire [IW-1:0]            prev_wr_data;
  input  wire                     prev_rd_en;
  input  wire [IW-1:0]            prev_rd_index;
  output wire [IW-1:0]            prev_rd_data;

  // Free list
  input  wire                     push_valid;
  input  wire [IW-1:0]            push_index;
  input  wire                     alloc_take;
  output wire                     alloc_avail;
  output wire [IW-1:0]            alloc_index;
  output wire [CW-1:0]            free_count;
  // verilog_format: on

  // ==========================================================================
  // Store words
  // ==========================================================================

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_DESCS),
      .WIDTH (JF_SHP_PAY_W),
      .ADDR_W(IW)
  ) u_pay (
      .clk    (clk),
      .wr_en  (pay_wr_en),
      .wr_addr(pay_wr_index),
      .wr_data(pay_wr_data),
      .rd_en  (pay_rd_en),
      .rd_addr(pay_rd_index),
      .rd_data(pay_rd_data)
  );

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_DESCS),
      .WIDTH (JF_SHP_NEXT_W),
      .ADDR_W(IW)
  ) u_next (
      .clk    (clk),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_index),
      .wr_data(next_wr_data),
      .rd_en  (next_rd_en),
      .rd_addr(next_rd_index),
      .rd_data(next_rd_data)
  );

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_DESCS),
      .WIDTH (IW),
      .ADDR_W(IW)
  ) u_prev (
      .clk    (clk),
      .wr_en  (prev_wr_en),
      .wr_addr(prev_wr_index),
      .wr_data(prev_wr_data),
      .rd_en  (prev_rd_en),
      .rd_addr(prev_rd_index),
      .rd_data(prev_rd_data)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================

  reg  [   CW-1:0] never_used;
  reg  [   IW-1:0] list_wr_ptr;
  reg  [   IW-1:0] list_rd_ptr;
  reg  [   CW-1:0] list_count;
  reg              list_rd_pending;
  wire [   IW-1:0] list_rd_data;
  reg  [   IW-1:0] pf_index                   [0:PF_DEPTH-1];
  reg  [PF_CW-1:0] pf_count;
  reg  [   CW-1:0] free_total;

  // The store size is a power of two, so the top bit marks every index used
  wire             used_once = never_used[IW];

  assign alloc_avail = !used_once || (pf_count != {PF_CW{1'b0}});
  assign alloc_index = used_once ? pf_index[0] : never_used[IW-1:0];

  wire take_new = alloc_take && !used_once;
  wire take_pf = alloc_take && used_once;

  // The read is issued without looking at this cycle's allocation, which
  // keeps the commit status off the RAM enable. A third prefetch entry covers
  // the read that this leaves in flight.
  wire [PF_CW-1:0] pf_keep = pf_count - {{(PF_CW - 1) {1'b0}}, take_pf};
  wire [PF_CW-1:0] pf_fill = pf_keep + {{(PF_CW - 1) {1'b0}}, list_rd_pending};
  wire list_rd = (list_count != {CW{1'b0}}) &&
      (pf_count + {{(PF_CW - 1) {1'b0}}, list_rd_pending} <= PF_ROOM);

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_DESCS),
      .WIDTH (IW),
      .ADDR_W(IW)
  ) u_list (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(list_wr_ptr),
      .wr_data(push_index),
      .rd_en  (list_rd),
      .rd_addr(list_rd_ptr),
      .rd_data(list_rd_data)
  );

  // List pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr     <= {IW{1'b0}};
      list_rd_ptr     <= {IW{1'b0}};
      list_count      <= {CW{1'b0}};
      list_rd_pending <= 1'b0;
    end else begin
      if (push_valid) begin
        list_wr_ptr <= list_wr_ptr + 1'b1;
      end
      if (list_rd) begin
        list_rd_ptr <= list_rd_ptr + 1'b1;
      end
      list_count <= list_count + {{(CW - 1) {1'b0}}, push_valid} - {{(CW - 1) {1'b0}}, list_rd};
      list_rd_pending <= list_rd;
    end
  end

  // Prefetch, head at entry 0
  reg     [IW-1:0] pf_next   [0:PF_DEPTH-1];
  integer          entry;
  integer          entry_reg;

  always @* begin
    for (entry = 0; entry < PF_DEPTH; entry = entry + 1) begin
      if (take_pf && (entry < PF_DEPTH - 1)) begin
        pf_next[entry] = pf_index[entry+1];
      end else begin
        pf_next[entry] = pf_index[entry];
      end
      if (list_rd_pending && (pf_keep == entry[PF_CW-1:0])) begin
        pf_next[entry] = list_rd_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_count <= {PF_CW{1'b0}};
      for (entry_reg = 0; entry_reg < PF_DEPTH; entry_reg = entry_reg + 1) begin
        pf_index[entry_reg] <= {IW{1'b0}};
      end
    end else begin
      pf_count <= pf_fill;
      for (entry_reg = 0; entry_reg < PF_DEPTH; entry_reg = entry_reg + 1) begin
        pf_index[entry_reg] <= pf_next[entry_reg];
      end
    end
  end

  // Never-used indices and free total
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_used <= {CW{1'b0}};
      free_total <= DESCS;
    end else begin
      if (take_new) begin
        never_used <= never_used + 1'b1;
      end
      free_total <= free_total + {{(CW - 1) {1'b0}}, push_valid} - {{(CW - 1) {1'b0}}, alloc_take};
    end
  end

  assign free_count = free_total;

endmodule
