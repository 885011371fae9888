// ============================================================================
// jf_shp_params.vh : shaper sizes for the shipped and small builds
// ============================================================================
//
// Included inside every shaper module body. The small build
// (+define+JF_SHP_CFG_SMALL) is the formal and unit-test configuration.

// Values are aligned in columns by hand, which the formatter would undo
// verilog_format: off

`ifdef JF_SHP_CFG_SMALL
localparam integer JF_SHP_QUEUES         = 8;
localparam integer JF_SHP_QUEUE_AW       = 3;
localparam integer JF_SHP_DESCS          = 32;
localparam integer JF_SHP_INDEX_W        = 5;
localparam integer JF_SHP_ROWS           = 4;
localparam integer JF_SHP_ROW_AW         = 2;
localparam integer JF_SHP_ROW_ENTRIES    = 4;
localparam integer JF_SHP_POS_W          = 2;
localparam integer JF_SHP_SCRUB_PERIOD   = 64;
localparam integer JF_SHP_SCRUB_PERIOD_W = 6;
`else
localparam integer JF_SHP_QUEUES         = 4096;
localparam integer JF_SHP_QUEUE_AW       = 12;
localparam integer JF_SHP_DESCS          = 16384;
localparam integer JF_SHP_INDEX_W        = 14;
localparam integer JF_SHP_ROWS           = 128;
localparam integer JF_SHP_ROW_AW         = 7;
localparam integer JF_SHP_ROW_ENTRIES    = 64;
localparam integer JF_SHP_POS_W          = 6;
localparam integer JF_SHP_SCRUB_PERIOD   = 256;
localparam integer JF_SHP_SCRUB_PERIOD_W = 8;
`endif

// Count widths, each holding its maximum itself
localparam integer JF_SHP_QCOUNT_W     = JF_SHP_QUEUE_AW + 1;  // queues, list entries
localparam integer JF_SHP_DCOUNT_W     = JF_SHP_INDEX_W + 1;   // descriptors
localparam integer JF_SHP_ROW_COUNT_W  = JF_SHP_POS_W + 1;     // entries of one row
localparam integer JF_SHP_SLOT_COUNT_W = JF_SHP_ROW_AW + 1;    // sublists in use

// Sweep of the per-queue tables after reset, one queue per cycle
localparam integer JF_SHP_INIT_CYCLES  = JF_SHP_QUEUES;

// Flush table
localparam integer JF_SHP_FLUSH_SLOTS  = 8;
localparam integer JF_SHP_FLUSH_SLOT_W = 3;

// Head-arrival FIFO in the scheduler. s_enq_tready falls while fewer than
// JF_SHP_HA_FIFO_FREE words are free, which covers every beat between the
// ready register and the FIFO write.
localparam integer JF_SHP_HA_FIFO_DEPTH = 32;
localparam integer JF_SHP_HA_FIFO_AW    = 5;
localparam integer JF_SHP_HA_FIFO_FREE  = 12;

// Reinsert FIFO in the scheduler, reserved by every EXTRACT in flight
localparam integer JF_SHP_RI_FIFO_DEPTH = 8;
localparam integer JF_SHP_RI_FIFO_AW    = 3;

// Dequeue output FIFO, reserved by every EXTRACT in flight
localparam integer JF_SHP_DEQ_FIFO_DEPTH = 8;
localparam integer JF_SHP_DEQ_FIFO_AW    = 3;

// Response FIFO
localparam integer JF_SHP_RSP_FIFO_DEPTH = 16;
localparam integer JF_SHP_RSP_FIFO_AW    = 4;
localparam integer JF_SHP_RSP_FIFO_FREE  = 6;

// PIEO op pipeline: an op selected in S0 of cycle s takes the next op in s + 4
localparam integer JF_SHP_OP_INTERVAL  = 4;

// verilog_format: on
