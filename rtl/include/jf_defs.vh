// ============================================================================
// jf_defs.vh : field layouts, codes and register offsets
// ============================================================================
//
// Included inside every module body after jf_params.vh.

// Values are aligned in columns by hand, which the formatter would undo
// verilog_format: off

// ----------------------------------------------------------------------------
// Scalar widths
// ----------------------------------------------------------------------------
localparam integer JF_QID_W      = 14;   // queue field on the ports
localparam integer JF_LEN_W      = 14;
localparam integer JF_HANDLE_W   = 16;
localparam integer JF_HRANK_W    = 16;
localparam integer JF_KEY_W      = 16;   // tree key
localparam integer JF_WKEY_W     = 32;   // wide rank held in the store
localparam integer JF_GEN_W      = 2;
localparam integer JF_UNITS_W    = 9;    // 64-byte units of one descriptor
localparam integer JF_COUNT_W    = 16;   // enqueue and dequeue counts, modular
localparam integer JF_BACKLOG_W  = 24;   // enqueue and dequeue unit sums, modular
localparam integer JF_STALE_W    = 4;    // stale-made and stale-dropped, a bit per generation
localparam integer JF_CLASS_W    = 3;
localparam integer JF_ROUND_W    = 13;   // SP round in the tree key
localparam integer JF_WROUND_W   = 29;   // SP round in the wide rank
localparam integer JF_COST_W     = 16;
localparam integer JF_BUDGET_W   = 16;
localparam integer JF_CAP_W      = 16;
localparam integer JF_TIME_W     = 48;
localparam integer JF_TICK_LSB   = 6;    // EDF tick of 64 ns in time_ns
localparam integer JF_CREDIT_W   = 8;    // credits returned per cycle
localparam integer JF_BALANCE_W  = 20;   // signed credit balance
localparam integer JF_OP_W       = 2;
localparam integer JF_CLAMP_W    = 2;
localparam integer JF_STATUS_W   = 3;
localparam integer JF_POLICY_W   = 3;

// Window half-widths
localparam integer JF_WINDOW_SPAN    = 32767;  // 2^15 - 1, global window
localparam integer JF_SP_WINDOW_SPAN = 4095;   // 2^12 - 1, per SP class
localparam integer JF_SRPT_MAX       = 32767;  // SRPT key saturation

// ----------------------------------------------------------------------------
// Enqueue beat (s_enq_tdata, 64 bits)
// ----------------------------------------------------------------------------
localparam integer JF_ENQ_DATA_W     = 64;
localparam integer JF_ENQ_QUEUE_LSB  = 0;
localparam integer JF_ENQ_LEN_LSB    = 14;
localparam integer JF_ENQ_HANDLE_LSB = 28;
localparam integer JF_ENQ_HRANK_LSB  = 44;
localparam integer JF_ENQ_RSVD_LSB   = 60;
localparam integer JF_ENQ_RSVD_W     = 4;

// ----------------------------------------------------------------------------
// Response beat (m_rsp_tdata, 40 bits)
// ----------------------------------------------------------------------------
localparam integer JF_RSP_DATA_W      = 40;
localparam integer JF_RSP_HANDLE_LSB  = 0;
localparam integer JF_RSP_QUEUE_LSB   = 16;
localparam integer JF_RSP_STATUS_LSB  = 30;

// Response FIFO word: {status, queue, handle}
localparam integer JF_RSP_FIFO_W      = JF_STATUS_W + JF_QID_W + JF_HANDLE_W;

// ----------------------------------------------------------------------------
// Dequeue beat (m_deq_tdata, 64 bits)
// ----------------------------------------------------------------------------
localparam integer JF_DEQ_DATA_W      = 64;
localparam integer JF_DEQ_QUEUE_LSB   = 0;
localparam integer JF_DEQ_LEN_LSB     = 14;
localparam integer JF_DEQ_HANDLE_LSB  = 28;
localparam integer JF_DEQ_KEY_LSB     = 44;

// ----------------------------------------------------------------------------
// Response status codes
// ----------------------------------------------------------------------------
localparam [2:0] JF_ST_ACCEPT     = 3'd0;
localparam [2:0] JF_ST_QUEUE_FULL = 3'd1;
localparam [2:0] JF_ST_STORE_FULL = 3'd2;
localparam [2:0] JF_ST_BAD_QUEUE  = 3'd3;
localparam [2:0] JF_ST_DISABLED   = 3'd4;

// ----------------------------------------------------------------------------
// Policies
// ----------------------------------------------------------------------------
localparam [2:0] JF_POL_HOST = 3'd0;
localparam [2:0] JF_POL_SP   = 3'd1;
localparam [2:0] JF_POL_WFQ  = 3'd2;
localparam [2:0] JF_POL_EDF  = 3'd3;
localparam [2:0] JF_POL_SRPT = 3'd4;

// ----------------------------------------------------------------------------
// Tree operations and clamp outcomes
// ----------------------------------------------------------------------------
localparam [1:0] JF_OP_NONE    = 2'd0;
localparam [1:0] JF_OP_PUSH    = 2'd1;
localparam [1:0] JF_OP_POP     = 2'd2;
localparam [1:0] JF_OP_REPLACE = 2'd3;

localparam [1:0] JF_CLAMP_NONE = 2'd0;
localparam [1:0] JF_CLAMP_LOW  = 2'd1;
localparam [1:0] JF_CLAMP_HIGH = 2'd2;

// ----------------------------------------------------------------------------
// Tree entry: {key, queue, gen, index}
// ----------------------------------------------------------------------------
localparam integer JF_ENTRY_INDEX_LSB = 0;
localparam integer JF_ENTRY_GEN_LSB   = JF_INDEX_W;
localparam integer JF_ENTRY_QUEUE_LSB = JF_INDEX_W + JF_GEN_W;
localparam integer JF_ENTRY_KEY_LSB   = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW;
localparam integer JF_ENTRY_W         = JF_INDEX_W + JF_GEN_W + JF_QUEUE_AW + JF_KEY_W;

// SP key inside the 16-bit key: {class, round}
localparam integer JF_SPKEY_ROUND_LSB = 0;
localparam integer JF_SPKEY_CLASS_LSB = 13;

// SP wide rank: {class, wide round}
localparam integer JF_SPWIDE_ROUND_LSB = 0;
localparam integer JF_SPWIDE_CLASS_LSB = 29;

// ----------------------------------------------------------------------------
// Store words
// ----------------------------------------------------------------------------
// Payload: {length, handle}
localparam integer JF_PAY_HANDLE_LSB  = 0;
localparam integer JF_PAY_LEN_LSB     = JF_HANDLE_W;
localparam integer JF_PAY_W           = JF_HANDLE_W + JF_LEN_W;

// Next word: {units of next, wide rank of next, index of next}
localparam integer JF_NEXT_INDEX_LSB  = 0;
localparam integer JF_NEXT_RANK_LSB   = JF_INDEX_W;
localparam integer JF_NEXT_UNITS_LSB  = JF_INDEX_W + JF_WKEY_W;
localparam integer JF_NEXT_W          = JF_INDEX_W + JF_WKEY_W + JF_UNITS_W;

// Enqueue replica: {generation, enqueue units, enqueue count}
localparam integer JF_ENQREP_COUNT_LSB = 0;
localparam integer JF_ENQREP_UNITS_LSB = JF_COUNT_W;
localparam integer JF_ENQREP_GEN_LSB   = JF_COUNT_W + JF_BACKLOG_W;
localparam integer JF_ENQREP_W         = JF_COUNT_W + JF_BACKLOG_W + JF_GEN_W;

// Queue configuration: {cap, budget, cost, class, enable request, enabled}
localparam integer JF_QCFG_EN         = 0;
localparam integer JF_QCFG_REQ        = 1;
localparam integer JF_QCFG_CLASS_LSB  = 2;
localparam integer JF_QCFG_COST_LSB   = JF_QCFG_CLASS_LSB + JF_CLASS_W;
localparam integer JF_QCFG_BUDGET_LSB = JF_QCFG_COST_LSB + JF_COST_W;
localparam integer JF_QCFG_CAP_LSB    = JF_QCFG_BUDGET_LSB + JF_BUDGET_W;
localparam integer JF_QCFG_W          = JF_QCFG_CAP_LSB + JF_CAP_W;

// Enqueue state: {flushing, stale made, generation, enqueue units, enqueue count, tail}
localparam integer JF_ENQST_TAIL_LSB  = 0;
localparam integer JF_ENQST_COUNT_LSB = JF_ENQST_TAIL_LSB + JF_INDEX_W;
localparam integer JF_ENQST_UNITS_LSB = JF_ENQST_COUNT_LSB + JF_COUNT_W;
localparam integer JF_ENQST_GEN_LSB   = JF_ENQST_UNITS_LSB + JF_BACKLOG_W;
localparam integer JF_ENQST_MADE_LSB  = JF_ENQST_GEN_LSB + JF_GEN_W;
localparam integer JF_ENQST_FLUSH     = JF_ENQST_MADE_LSB + JF_STALE_W;
localparam integer JF_ENQST_W         = JF_ENQST_FLUSH + 1;

// Dequeue state and replica: {stale dropped, dequeue units, dequeue count}
localparam integer JF_DEQREP_COUNT_LSB = 0;
localparam integer JF_DEQREP_UNITS_LSB = JF_COUNT_W;
localparam integer JF_DEQREP_DROP_LSB  = JF_COUNT_W + JF_BACKLOG_W;
localparam integer JF_DEQREP_W         = JF_COUNT_W + JF_BACKLOG_W + JF_STALE_W;

// ----------------------------------------------------------------------------
// Queue manager slot kinds
// ----------------------------------------------------------------------------
localparam integer JF_SLOT_W        = 2;
localparam [1:0] JF_SLOT_NONE       = 2'd0;
localparam [1:0] JF_SLOT_BEAT       = 2'd1;
localparam [1:0] JF_SLOT_QOP        = 2'd2;
localparam [1:0] JF_SLOT_RCL        = 2'd3;  // enable recheck from reclaim

// ----------------------------------------------------------------------------
// Per-queue register operations (regs and reclaim to queue manager)
// ----------------------------------------------------------------------------
localparam integer JF_QOP_FIELD_W   = 3;
localparam [2:0] JF_QF_CTRL         = 3'd0;
localparam [2:0] JF_QF_COST         = 3'd1;
localparam [2:0] JF_QF_BUDGET       = 3'd2;
localparam [2:0] JF_QF_CAP          = 3'd3;
localparam [2:0] JF_QF_DEPTH        = 3'd4;
localparam [2:0] JF_QF_RECHECK      = 3'd7;  // deferred enable, from reclaim

localparam integer JF_QOP_ST_W      = 2;
localparam [1:0] JF_QOP_OK          = 2'd0;
localparam [1:0] JF_QOP_PENDING     = 2'd1;  // enable held until the walk ends
localparam [1:0] JF_QOP_REFUSED     = 2'd2;  // enable refused, stale limit

// QCFG_CTRL register fields
localparam integer JF_QCTRL_ENABLE     = 0;
localparam integer JF_QCTRL_PENDING    = 1;
localparam integer JF_QCTRL_FLUSHING   = 2;
localparam integer JF_QCTRL_STALE_LSB  = 4;
localparam integer JF_QCTRL_STALE_W    = 2;
localparam integer JF_QCTRL_CLASS_LSB  = 8;

// ----------------------------------------------------------------------------
// Register map (byte offsets)
// ----------------------------------------------------------------------------
localparam integer JF_AXIL_AW          = 12;

localparam [11:0] JF_REG_ID            = 12'h000;
localparam [11:0] JF_REG_STATUS        = 12'h004;
localparam [11:0] JF_REG_CONTROL       = 12'h008;
localparam [11:0] JF_REG_POLICY        = 12'h00C;
localparam [11:0] JF_REG_QUEUE_COUNT   = 12'h010;
localparam [11:0] JF_REG_CREDIT_LIMIT  = 12'h014;
localparam [11:0] JF_REG_CREDIT_BAL    = 12'h018;
localparam [11:0] JF_REG_WFQ_SHIFT     = 12'h01C;
localparam [11:0] JF_REG_WINDOW_BASE   = 12'h020;
localparam [11:0] JF_REG_ERROR         = 12'h024;
localparam [11:0] JF_REG_FREE_COUNT    = 12'h028;
localparam [11:0] JF_REG_TREE_COUNT    = 12'h02C;

localparam [11:0] JF_REG_CNT_ACCEPTED  = 12'h040;
localparam [11:0] JF_REG_CNT_QFULL     = 12'h044;
localparam [11:0] JF_REG_CNT_SFULL     = 12'h048;
localparam [11:0] JF_REG_CNT_BADQ      = 12'h04C;
localparam [11:0] JF_REG_CNT_DISABLED  = 12'h050;
localparam [11:0] JF_REG_CNT_POPS      = 12'h054;
localparam [11:0] JF_REG_CNT_STALE     = 12'h058;
localparam [11:0] JF_REG_CNT_CLAMPS    = 12'h05C;
localparam [11:0] JF_REG_CNT_FLUSHED   = 12'h060;

localparam [11:0] JF_REG_QSEL          = 12'h080;
localparam [11:0] JF_REG_QCTRL         = 12'h084;
localparam [11:0] JF_REG_QCOST         = 12'h088;
localparam [11:0] JF_REG_QBUDGET       = 12'h08C;
localparam [11:0] JF_REG_QCAP          = 12'h090;
localparam [11:0] JF_REG_QDEPTH        = 12'h094;
localparam [11:0] JF_REG_QDROPS        = 12'h098;
localparam [11:0] JF_REG_QPOPS         = 12'h09C;

localparam [31:0] JF_ID_VALUE          = 32'h4A46_0101;

// STATUS and CONTROL bits
localparam integer JF_STATUS_INIT_DONE = 0;
localparam integer JF_STATUS_DRAINED   = 1;
localparam integer JF_STATUS_DRAIN_REQ = 2;
localparam integer JF_CONTROL_DRAIN    = 0;

// ERROR bits (write one to clear)
localparam integer JF_ERROR_POLICY     = 0;
localparam integer JF_ERROR_ENABLE     = 1;

// Reset defaults
localparam [2:0]  JF_DEF_POLICY        = JF_POL_HOST;
localparam [19:0] JF_DEF_CREDIT_LIMIT  = 20'd1024;
localparam [3:0]  JF_DEF_WFQ_SHIFT     = 4'd0;
localparam [15:0] JF_DEF_COST          = 16'd1;
localparam [15:0] JF_DEF_BUDGET        = 16'd0;
localparam [15:0] JF_DEF_CAP           = 16'hFFFF;
localparam [2:0]  JF_DEF_CLASS         = 3'd0;
