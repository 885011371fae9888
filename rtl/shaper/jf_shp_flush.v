// ============================================================================
// jf_shp_flush.v : shaper flush table, pass tracking and walker
// ============================================================================

module jf_shp_flush (
    clk,
    rst_n,
    qm_dis_valid,
    qm_dis_queue,
    qm_dis_gen,
    qm_dis_head,
    qm_dis_tail,
    qm_dis_count,
    pieo_ev_valid,
    pieo_ev_seen,
    pieo_ev_pass_start,
    pieo_ev_pass_end,
    qm_end_ready,
    qm_walk_grant,
    qm_walk_next,
    qm_walk_prev,
    flush_slot_valid,
    flush_slot_queue,
    flush_slot_gen,
    flush_free_slots,
    flush_end_valid,
    flush_end_queue,
    flush_walk_valid,
    flush_walk_back,
    flush_walk_index,
    flush_free_valid,
    flush_free_index
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  localparam integer AW     = JF_SHP_QUEUE_AW;
  localparam integer IW     = JF_SHP_INDEX_W;
  localparam integer CW     = JF_SHP_DCOUNT_W;
  localparam integer GW     = JF_SHP_GEN_W;
  localparam integer SLOTS  = JF_SHP_FLUSH_SLOTS;
  localparam integer SW     = JF_SHP_FLUSH_SLOT_W;
  localparam integer FREE_W = SW + 1;
  localparam integer AGE_W  = 4;

  localparam [AGE_W-1:0] AGE_ARMED = {AGE_W{1'b1}};
  // verilog_format: on

  // verilog_format: off
  input  wire                  clk;
  input  wire                  rst_n;

  // Disables from the queue manager
  input  wire                  qm_dis_valid;
  input  wire [AW-1:0]         qm_dis_queue;
  input  wire [GW-1:0]         qm_dis_gen;
  input  wire [IW-1:0]         qm_dis_head;
  input  wire [IW-1:0]         qm_dis_tail;
  input  wire [CW-1:0]         qm_dis_count;

  // Op events of the list
  input  wire                  pieo_ev_valid;
  input  wire [SLOTS-1:0]      pieo_ev_seen;
  input  wire                  pieo_ev_pass_start;
  input  wire                  pieo_ev_pass_end;

  // Queue manager
  input  wire                  qm_end_ready;
  input  wire                  qm_walk_grant;
  input  wire [IW-1:0]         qm_walk_next;
  input  wire [IW-1:0]         qm_walk_prev;

  // Flush table
  output wire [SLOTS-1:0]      flush_slot_valid;
  output wire [SLOTS*AW-1:0]   flush_slot_queue;
  output wire [SLOTS*GW-1:0]   flush_slot_gen;
  output reg  [FREE_W-1:0]     flush_free_slots;
  output reg                   flush_end_valid;
  output reg  [AW-1:0]         flush_end_queue;

  // Walker
  output wire                  flush_walk_valid;
  output wire                  flush_walk_back;
  output wire [IW-1:0]         flush_walk_index;
  output wire                  flush_free_valid;
  output wire [IW-1:0]         flush_free_index;
  // verilog_format: on

  // ==========================================================================
  // Slot choices
  // ==========================================================================

  reg [SLOTS-1:0] slot_valid;
  reg [SLOTS-1:0] slot_walked;
  reg [SLOTS-1:0] slot_in_pass;
  reg [SLOTS-1:0] slot_seen;
  reg [SLOTS-1:0] slot_clean;
  reg [AW-1:0] slot_queue[0:SLOTS-1];
  reg [GW-1:0] slot_gen[0:SLOTS-1];
  reg [IW-1:0] slot_head[0:SLOTS-1];
  reg [IW-1:0] slot_tail[0:SLOTS-1];
  reg [CW-1:0] slot_count[0:SLOTS-1];
  reg [AGE_W-1:0] slot_age[0:SLOTS-1];

  reg [SW-1:0] walk_slot;
  reg [SW-1:0] end_slot;
  wire walk_busy;
  wire walk_last;

  wire [SLOTS-1:0] walk_mask = walk_busy ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << walk_slot) :
      {SLOTS{1'b0}};
  wire [SLOTS-1:0] waiting = slot_valid & ~slot_walked & ~walk_mask;
  wire [SLOTS-1:0] done = slot_valid & slot_walked & slot_clean;

  // Lowest free, waiting and done slots
  reg free_any;
  reg [SW-1:0] free_slot;
  reg wait_any;
  reg [SW-1:0] wait_slot;
  reg done_any;
  reg [SW-1:0] done_slot;
  integer slot;

  always @* begin
    free_any  = 1'b0;
    free_slot = {SW{1'b0}};
    wait_any  = 1'b0;
    wait_slot = {SW{1'b0}};
    done_any  = 1'b0;
    done_slot = {SW{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!slot_valid[slot]) begin
        free_any  = 1'b1;
        free_slot = slot[SW-1:0];
      end
      if (waiting[slot]) begin
        wait_any  = 1'b1;
        wait_slot = slot[SW-1:0];
      end
      if (done[slot]) begin
        done_any  = 1'b1;
        done_slot = slot[SW-1:0];
      end
    end
  end

  wire fill = qm_dis_valid && free_any;
  wire end_take = flush_end_valid && qm_end_ready;

  // ==========================================================================
  // Walker start
  // ==========================================================================

  // An idle walker takes a waiting slot, or else the disable arriving now,
  // which saves the cycle of reading it back from the table
  wire start_waiting = !walk_busy && wait_any;
  wire start_direct = !walk_busy && !wait_any && fill && (qm_dis_count != {CW{1'b0}});
  wire start_valid = start_waiting || start_direct;
  wire [IW-1:0] start_head = start_waiting ? slot_head[wait_slot] : qm_dis_head;
  wire [IW-1:0] start_tail = start_waiting ? slot_tail[wait_slot] : qm_dis_tail;
  wire [CW-1:0] start_count = start_waiting ? slot_count[wait_slot] : qm_dis_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot <= {SW{1'b0}};
    end else if (start_valid) begin
      walk_slot <= start_waiting ? wait_slot : free_slot;
    end
  end

  jf_shp_flush_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_head      (start_head),
      .start_tail      (start_tail),
      .start_count     (start_count),
      .qm_walk_grant   (qm_walk_grant),
      .qm_walk_next    (qm_walk_next),
      .qm_walk_prev    (qm_walk_prev),
      .flush_walk_valid(flush_walk_valid),
      .flush_walk_back (flush_walk_back),
      .flush_walk_index(flush_walk_index),
      .flush_free_valid(flush_free_valid),
      .flush_free_index(flush_free_index),
      .walk_busy       (walk_busy),
      .walk_last       (walk_last)
  );

  // ==========================================================================
  // Slots and pass tracking
  // ==========================================================================

  // A pass counts for a slot only when its start event comes 15 cycles or
  // more after the fill. By then every INSERT of the old generation that the
  // scheduler did not drop has issued ahead of the pass's first SCRUB, and
  // every compare of that SCRUB has seen the slot. A queue disabled empty
  // owns no entry and has no INSERT on its way, so its slot is clean at once.
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid   <= {SLOTS{1'b0}};
      slot_walked  <= {SLOTS{1'b0}};
      slot_in_pass <= {SLOTS{1'b0}};
      slot_seen    <= {SLOTS{1'b0}};
      slot_clean   <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_queue[s] <= {AW{1'b0}};
        slot_gen[s]   <= {GW{1'b0}};
        slot_head[s]  <= {IW{1'b0}};
        slot_tail[s]  <= {IW{1'b0}};
        slot_count[s] <= {CW{1'b0}};
        slot_age[s]   <= {AGE_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (fill && (free_slot == s[SW-1:0])) begin
          slot_valid[s]   <= 1'b1;
          slot_walked[s]  <= (qm_dis_count == {CW{1'b0}});
          slot_in_pass[s] <= 1'b0;
          slot_seen[s]    <= 1'b0;
          slot_clean[s]   <= (qm_dis_count == {CW{1'b0}});
          slot_queue[s]   <= qm_dis_queue;
          slot_gen[s]     <= qm_dis_gen;
          slot_head[s]    <= qm_dis_head;
          slot_tail[s]    <= qm_dis_tail;
          slot_count[s]   <= qm_dis_count;
          slot_age[s]     <= {AGE_W{1'b0}};
        end else if (slot_valid[s]) begin
          if (slot_age[s] != AGE_ARMED) begin
            slot_age[s] <= slot_age[s] + 1'b1;
          end
          if (walk_last && (walk_slot == s[SW-1:0])) begin
            slot_walked[s] <= 1'b1;
          end
          if (pieo_ev_valid) begin
            if (pieo_ev_pass_end) begin
              slot_in_pass[s] <= 1'b0;
              slot_seen[s]    <= 1'b0;
              if (pieo_ev_pass_start ? (slot_age[s] == AGE_ARMED) && !pieo_ev_seen[s] :
                  slot_in_pass[s] && !slot_seen[s] && !pieo_ev_seen[s]) begin
                slot_clean[s] <= 1'b1;
              end
            end else if (pieo_ev_pass_start) begin
              slot_in_pass[s] <= (slot_age[s] == AGE_ARMED);
              slot_seen[s]    <= pieo_ev_seen[s];
            end else begin
              slot_seen[s] <= slot_seen[s] || pieo_ev_seen[s];
            end
          end
          if (end_take && (end_slot == s[SW-1:0])) begin
            slot_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Free slots after this cycle's fill and end
  reg [SLOTS-1:0] valid_next;
  reg [FREE_W-1:0] free_next;
  integer f;

  always @* begin
    valid_next = slot_valid;
    if (fill) begin
      valid_next[free_slot] = 1'b1;
    end
    if (end_take) begin
      valid_next[end_slot] = 1'b0;
    end
    free_next = {FREE_W{1'b0}};
    for (f = 0; f < SLOTS; f = f + 1) begin
      free_next = free_next + {{(FREE_W - 1) {1'b0}}, !valid_next[f]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_free_slots <= SLOTS[FREE_W-1:0];
    end else begin
      flush_free_slots <= free_next;
    end
  end

  // ==========================================================================
  // Flush end
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_end_valid <= 1'b0;
      flush_end_queue <= {AW{1'b0}};
      end_slot        <= {SW{1'b0}};
    end else if (end_take) begin
      flush_end_valid <= 1'b0;
    end else if (!flush_end_valid && done_any) begin
      flush_end_valid <= 1'b1;
      flush_end_queue <= slot_queue[done_slot];
      end_slot        <= done_slot;
    end
  end

  // ==========================================================================
  // Table export
  // ==========================================================================

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_export
      assign flush_slot_queue[g*AW+:AW] = slot_queue[g];
      assign flush_slot_gen[g*GW+:GW]   = slot_gen[g];
    end
  endgenerate

  assign flush_slot_valid = slot_valid;

endmodule
