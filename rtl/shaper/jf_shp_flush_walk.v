// ============================================================================
// jf_shp_flush_walk.v : two-ended walker of a flushed list
// ============================================================================

module jf_shp_flush_walk (
    clk,
    rst_n,
    start_valid,
    start_head,
    start_tail,
    start_count,
    qm_walk_grant,
    qm_walk_next,
    qm_walk_prev,
    flush_walk_valid,
    flush_walk_back,
    flush_walk_index,
    flush_free_valid,
    flush_free_index,
    walk_busy,
    walk_last
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer IW = JF_SHP_INDEX_W;
  localparam integer CW = JF_SHP_DCOUNT_W;

  localparam [CW-1:0] ONE = {{(CW - 1) {1'b0}}, 1'b1};
  localparam [CW-1:0] TWO = {{(CW - 2) {1'b0}}, 2'b10};
  // verilog_format: on

  // verilog_format: off
  input  wire          clk;
  input  wire          rst_n;

  // Walk request from the flush table
  input  wire          start_valid;
  input  wire [IW-1:0] start_head;
  input  wire [IW-1:0] start_tail;
  input  wire [CW-1:0] start_count;

  // Store reads through the queue manager
  input  wire          qm_walk_grant;
  input  wire [IW-1:0] qm_walk_next;
  input  wire [IW-1:0] qm_walk_prev;
  output wire          flush_walk_valid;
  output wire          flush_walk_back;
  output wire [IW-1:0] flush_walk_index;

  // Returns to the free list
  output reg           flush_free_valid;
  output reg  [IW-1:0] flush_free_index;

  // Status
  output wire          walk_busy;
  output wire          walk_last;
  // verilog_format: on

  // ==========================================================================
  // Chains
  // ==========================================================================

  // Each chain holds the next index to return from its end of the list. An
  // index is returned in the cycle it is issued, with a read of its link
  // while more than two remain. The chains alternate, so each has the two
  // cycles its registered address and data need.
  reg           active;
  reg  [CW-1:0] remain;
  reg  [IW-1:0] front_index;
  reg           front_valid;
  reg           front_wait;
  reg  [IW-1:0] back_index;
  reg           back_valid;
  reg           back_wait;
  reg           pick_back;
  reg           last_back;

  wire          pick_valid = pick_back ? back_valid : front_valid;
  wire          issue = active && qm_walk_grant && pick_valid;
  wire          issue_read = issue && (remain > TWO);
  wire          issue_front = issue && !pick_back;
  wire          issue_back = issue && pick_back;
  wire [IW-1:0] issue_index = pick_back ? back_index : front_index;

  assign flush_walk_valid = issue_read;
  assign flush_walk_back  = pick_back;
  assign flush_walk_index = issue_index;
  assign walk_busy        = active;
  assign walk_last        = issue && (remain == ONE);

  // Next chain state
  wire front_valid_next = front_wait || (front_valid && !issue_front);
  wire back_valid_next = back_wait || (back_valid && !issue_back);
  wire last_back_next = issue ? pick_back : last_back;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      remain      <= {CW{1'b0}};
      front_index <= {IW{1'b0}};
      front_valid <= 1'b0;
      front_wait  <= 1'b0;
      back_index  <= {IW{1'b0}};
      back_valid  <= 1'b0;
      back_wait   <= 1'b0;
      pick_back   <= 1'b0;
      last_back   <= 1'b0;
    end else if (start_valid) begin
      active      <= 1'b1;
      remain      <= start_count;
      front_index <= start_head;
      front_valid <= 1'b1;
      front_wait  <= 1'b0;
      back_index  <= start_tail;
      back_valid  <= (start_count != ONE);
      back_wait   <= 1'b0;
      pick_back   <= 1'b0;
      last_back   <= 1'b1;
    end else begin
      if (walk_last) begin
        active <= 1'b0;
      end
      if (issue) begin
        remain <= remain - ONE;
      end
      if (front_wait) begin
        front_index <= qm_walk_next;
      end
      if (back_wait) begin
        back_index <= qm_walk_prev;
      end
      front_valid <= front_valid_next;
      front_wait  <= issue_front && issue_read;
      back_valid  <= back_valid_next;
      back_wait   <= issue_back && issue_read;
      pick_back   <= back_valid_next && (!front_valid_next || !last_back_next);
      last_back   <= last_back_next;
    end
  end

  // ==========================================================================
  // Returns
  // ==========================================================================

  // A return lands two cycles after its issue, in the E2 slot of the queue
  // manager that the grant kept free of pops
  reg          return_valid;
  reg [IW-1:0] return_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid     <= 1'b0;
      return_index     <= {IW{1'b0}};
      flush_free_valid <= 1'b0;
      flush_free_index <= {IW{1'b0}};
    end else begin
      return_valid     <= issue;
      return_index     <= issue_index;
      flush_free_valid <= return_valid;
      flush_free_index <= return_index;
    end
  end

endmodule
