// ============================================================================
// jf_tree_node.v : sorted node update, one slot out and one in
// ============================================================================

module jf_tree_node #(
    parameter WAYS    = 4,
    parameter ENTRY_W = 47,
    parameter TAG_W   = 2
) (
    in_entry,
    in_valid,
    in_tag,
    remove,
    insert_entry,
    insert_valid,
    insert_front,
    insert_after,
    out_entry,
    out_valid,
    out_tag,
    out_insert_first
);

  // verilog_format: off
  input  wire [WAYS*ENTRY_W-1:0] in_entry;
  input  wire [        WAYS-1:0] in_valid;
  input  wire [  WAYS*TAG_W-1:0] in_tag;
  input  wire [        WAYS-1:0] remove;
  input  wire [     ENTRY_W-1:0] insert_entry;
  input  wire                    insert_valid;
  input  wire                    insert_front;
  input  wire [        WAYS-1:0] insert_after;
  output reg  [WAYS*ENTRY_W-1:0] out_entry;
  output reg  [        WAYS-1:0] out_valid;
  output reg  [  WAYS*TAG_W-1:0] out_tag;
  output reg                     out_insert_first;
  // verilog_format: on

  // Remaining slots, padded with one spare at each end
  reg     [(WAYS+1)*ENTRY_W-1:0] rest_entry;
  reg     [              WAYS:0] rest_valid;
  reg     [  (WAYS+1)*TAG_W-1:0] rest_tag;
  reg     [              WAYS:0] rest_ahead;
  reg     [            WAYS-1:0] slot_ahead;
  reg     [            WAYS-1:0] above_removed;
  reg                            removed_seen;
  reg     [           TAG_W-1:0] insert_tag;
  reg                            this_ahead;
  reg                            prev_ahead;

  integer                        i;

  always @* begin
    // Slot order against the new entry
    insert_tag = {TAG_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      slot_ahead[i] = in_valid[i] && !insert_front && (!insert_valid || insert_after[i]);
      if (remove[i]) begin
        insert_tag = insert_tag | in_tag[i*TAG_W+:TAG_W];
      end
    end

    // Close the gap left by the removed slot
    removed_seen = 1'b0;
    for (i = WAYS - 1; i >= 0; i = i - 1) begin
      above_removed[i] = removed_seen;
      removed_seen     = removed_seen | remove[i];
    end

    rest_entry = {((WAYS + 1) * ENTRY_W) {1'b0}};
    rest_valid = {(WAYS + 1) {1'b0}};
    rest_tag = {((WAYS + 1) * TAG_W) {1'b0}};
    rest_ahead = {(WAYS + 1) {1'b0}};
    rest_ahead[0] = 1'b1;
    for (i = 0; i < WAYS - 1; i = i + 1) begin
      if (above_removed[i]) begin
        rest_entry[(i+1)*ENTRY_W+:ENTRY_W] = in_entry[i*ENTRY_W+:ENTRY_W];
        rest_valid[i+1]                    = in_valid[i];
        rest_tag[(i+1)*TAG_W+:TAG_W]       = in_tag[i*TAG_W+:TAG_W];
        rest_ahead[i+1]                    = slot_ahead[i];
      end else begin
        rest_entry[(i+1)*ENTRY_W+:ENTRY_W] = in_entry[(i+1)*ENTRY_W+:ENTRY_W];
        rest_valid[i+1]                    = in_valid[i+1];
        rest_tag[(i+1)*TAG_W+:TAG_W]       = in_tag[(i+1)*TAG_W+:TAG_W];
        rest_ahead[i+1]                    = slot_ahead[i+1];
      end
    end

    // Drop the new entry in after the last slot that sorts ahead of it
    out_insert_first = removed_seen && !rest_ahead[1];
    for (i = 0; i < WAYS; i = i + 1) begin
      prev_ahead = rest_ahead[i];
      this_ahead = rest_ahead[i+1];
      if (!removed_seen) begin
        out_entry[i*ENTRY_W+:ENTRY_W] = in_entry[i*ENTRY_W+:ENTRY_W];
        out_valid[i]                  = in_valid[i];
        out_tag[i*TAG_W+:TAG_W]       = in_tag[i*TAG_W+:TAG_W];
      end else if (this_ahead) begin
        out_entry[i*ENTRY_W+:ENTRY_W] = rest_entry[(i+1)*ENTRY_W+:ENTRY_W];
        out_valid[i]                  = rest_valid[i+1];
        out_tag[i*TAG_W+:TAG_W]       = rest_tag[(i+1)*TAG_W+:TAG_W];
      end else if (prev_ahead) begin
        out_entry[i*ENTRY_W+:ENTRY_W] = insert_entry;
        out_valid[i]                  = insert_valid;
        out_tag[i*TAG_W+:TAG_W]       = insert_tag;
      end else begin
        out_entry[i*ENTRY_W+:ENTRY_W] = rest_entry[i*ENTRY_W+:ENTRY_W];
        out_valid[i]                  = rest_valid[i];
        out_tag[i*TAG_W+:TAG_W]       = rest_tag[i*TAG_W+:TAG_W];
      end
    end
  end

endmodule
