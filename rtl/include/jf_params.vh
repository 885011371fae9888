// ============================================================================
// jf_params.vh : block sizes for the shipped and small builds
// ============================================================================
//
// Included inside every module body. The small build (+define+JF_CFG_SMALL)
// is the formal configuration: 2-way tree, 3 levels, 8 queues, 32 entries.

// Values are aligned in columns by hand, which the formatter would undo
// verilog_format: off

`ifdef JF_CFG_SMALL
localparam integer JF_QUEUES         = 8;
localparam integer JF_QUEUE_AW       = 3;
localparam integer JF_DESCS          = 32;
localparam integer JF_INDEX_W        = 5;
localparam integer JF_TREE_WAYS      = 2;
localparam integer JF_TREE_TAG_W     = 1;
localparam integer JF_TREE_LEVELS    = 3;
localparam integer JF_TREE_FF_LEVELS = 2;
localparam integer JF_TREE_ENTRIES   = 14;
localparam integer JF_INIT_CYCLES    = 8;
`else
localparam integer JF_QUEUES         = 16384;
localparam integer JF_QUEUE_AW       = 14;
localparam integer JF_DESCS          = 32768;
localparam integer JF_INDEX_W        = 15;
localparam integer JF_TREE_WAYS      = 4;
localparam integer JF_TREE_TAG_W     = 2;
localparam integer JF_TREE_LEVELS    = 7;
localparam integer JF_TREE_FF_LEVELS = 3;
localparam integer JF_TREE_ENTRIES   = 21844;
localparam integer JF_INIT_CYCLES    = 16384;
`endif

// Tree capacity left over when every queue holds one live entry
localparam integer JF_STALE_LIMIT     = JF_TREE_ENTRIES - JF_QUEUES;

// Free-count and descriptor-count width (holds JF_DESCS itself)
localparam integer JF_DCOUNT_W        = JF_INDEX_W + 1;

// Queue-count width (holds JF_QUEUES itself)
localparam integer JF_QCOUNT_W        = JF_QUEUE_AW + 1;

// Push FIFO in the tracker
localparam integer JF_PUSH_FIFO_DEPTH = 16;
localparam integer JF_PUSH_FIFO_AW    = 4;
localparam integer JF_PUSH_FIFO_FREE  = 8;

// Dequeue output FIFO
localparam integer JF_DEQ_FIFO_DEPTH  = 8;
localparam integer JF_DEQ_FIFO_AW     = 3;

// Response FIFO
localparam integer JF_RSP_FIFO_DEPTH  = 16;
localparam integer JF_RSP_FIFO_AW     = 4;
localparam integer JF_RSP_FIFO_FREE   = 8;

// Enqueue pipeline: a beat accepted in cycle a commits (E4) in cycle a + 5
localparam integer JF_ENQ_COMMIT_DELAY = 5;
