// ============================================================================
// jf_shp_defs.vh : shaper field layouts, codes and register offsets
// ============================================================================
//
// Included inside every shaper module body after jf_shp_params.vh.

// Values are aligned in columns by hand, which the formatter would undo
// verilog_format: off

// ----------------------------------------------------------------------------
// Scalar widths
// ----------------------------------------------------------------------------
localparam integer JF_SHP_QID_W      = 14;   // queue field on the ports
localparam integer JF_SHP_LEN_W      = 14;
localparam integer JF_SHP_HANDLE_W   = 16;
localparam integer JF_SHP_RANK_W     = 16;
localparam integer JF_SHP_TIME_W     = 48;   // time_ns
localparam integer JF_SHP_ETIME_W    = 32;   // eligibility and decision times
localparam integer JF_SHP_GEN_W      = 2;
localparam integer JF_SHP_GAP_W      = 24;   // ns per byte, 12 fraction bits
localparam integer JF_SHP_GAP_FRAC_W = 12;
localparam integer JF_SHP_TAU_W      = 24;   // ns
localparam integer JF_SHP_TAT_W      = 44;   // ns, 12 fraction bits
localparam integer JF_SHP_PROD_W     = JF_SHP_LEN_W + JF_SHP_GAP_W;
localparam integer JF_SHP_CAP_W      = 15;   // holds 16,384
localparam integer JF_SHP_STATUS_W   = 3;
localparam integer JF_SHP_OP_W       = 2;
localparam integer JF_SHP_COUNTER_W  = 32;

// Time compare: a is not after b when (b - a) mod 2^32 is below 2^31
localparam integer JF_SHP_HALF_RANGE_BIT = 31;
// Stored times lagging by 2^29 ns or more are pulled forward
localparam integer JF_SHP_LAG_BIT        = 29;

// ----------------------------------------------------------------------------
// Enqueue beat (s_enq_tdata, 64 bits)
// ----------------------------------------------------------------------------
localparam integer JF_SHP_ENQ_DATA_W     = 64;
localparam integer JF_SHP_ENQ_QUEUE_LSB  = 0;
localparam integer JF_SHP_ENQ_LEN_LSB    = 14;
localparam integer JF_SHP_ENQ_HANDLE_LSB = 28;
localparam integer JF_SHP_ENQ_RANK_LSB   = 44;
localparam integer JF_SHP_ENQ_RSVD_LSB   = 60;
localparam integer JF_SHP_ENQ_RSVD_W     = 4;

// ----------------------------------------------------------------------------
// Response beat (m_rsp_tdata, 40 bits)
// ----------------------------------------------------------------------------
localparam integer JF_SHP_RSP_DATA_W     = 40;
localparam integer JF_SHP_RSP_HANDLE_LSB = 0;
localparam integer JF_SHP_RSP_QUEUE_LSB  = 16;
localparam integer JF_SHP_RSP_STATUS_LSB = 30;

// Response FIFO word: {status, queue, handle}
localparam integer JF_SHP_RSP_FIFO_W     = JF_SHP_STATUS_W + JF_SHP_QID_W + JF_SHP_HANDLE_W;

// ----------------------------------------------------------------------------
// Dequeue beat (m_deq_tdata, 64 bits, m_deq_tuser 32 bits)
// ----------------------------------------------------------------------------
localparam integer JF_SHP_DEQ_DATA_W     = 64;
localparam integer JF_SHP_DEQ_QUEUE_LSB  = 0;
localparam integer JF_SHP_DEQ_LEN_LSB    = 14;
localparam integer JF_SHP_DEQ_HANDLE_LSB = 28;
localparam integer JF_SHP_DEQ_RANK_LSB   = 44;
localparam integer JF_SHP_DEQ_USER_W     = 32;

// ----------------------------------------------------------------------------
// Response status codes
// ----------------------------------------------------------------------------
localparam [2:0] JF_SHP_ST_ACCEPT     = 3'd0;
localparam [2:0] JF_SHP_ST_QUEUE_FULL = 3'd1;
localparam [2:0] JF_SHP_ST_STORE_FULL = 3'd2;
localparam [2:0] JF_SHP_ST_BAD_QUEUE  = 3'd3;
localparam [2:0] JF_SHP_ST_DISABLED   = 3'd4;

// ----------------------------------------------------------------------------
// PIEO list entry: {index, eligibility, rank, generation, queue}
// ----------------------------------------------------------------------------
localparam integer JF_SHP_ENT_QUEUE_LSB = 0;
localparam integer JF_SHP_ENT_GEN_LSB   = JF_SHP_QUEUE_AW;
localparam integer JF_SHP_ENT_RANK_LSB  = JF_SHP_ENT_GEN_LSB + JF_SHP_GEN_W;
localparam integer JF_SHP_ENT_ELIG_LSB  = JF_SHP_ENT_RANK_LSB + JF_SHP_RANK_W;
localparam integer JF_SHP_ENT_INDEX_LSB = JF_SHP_ENT_ELIG_LSB + JF_SHP_ETIME_W;
localparam integer JF_SHP_ENT_W         = JF_SHP_ENT_INDEX_LSB + JF_SHP_INDEX_W;

// One sublist row of the RAM
localparam integer JF_SHP_ROW_W         = JF_SHP_ROW_ENTRIES * JF_SHP_ENT_W;

// PIEO op kinds
localparam [1:0] JF_SHP_OP_NONE    = 2'd0;
localparam [1:0] JF_SHP_OP_INSERT  = 2'd1;
localparam [1:0] JF_SHP_OP_EXTRACT = 2'd2;
localparam [1:0] JF_SHP_OP_SCRUB   = 2'd3;

// ----------------------------------------------------------------------------
// Store words
// ----------------------------------------------------------------------------
// Payload: {length, handle}
localparam integer JF_SHP_PAY_HANDLE_LSB = 0;
localparam integer JF_SHP_PAY_LEN_LSB    = JF_SHP_HANDLE_W;
localparam integer JF_SHP_PAY_W          = JF_SHP_HANDLE_W + JF_SHP_LEN_W;

// Next word: {rank of next, index of next}
localparam integer JF_SHP_NEXT_INDEX_LSB = 0;
localparam integer JF_SHP_NEXT_RANK_LSB  = JF_SHP_INDEX_W;
localparam integer JF_SHP_NEXT_W         = JF_SHP_INDEX_W + JF_SHP_RANK_W;

// ----------------------------------------------------------------------------
// Per-queue tables
// ----------------------------------------------------------------------------
// Queue state: {generation, count, tail, head}
localparam integer JF_SHP_QST_HEAD_LSB  = 0;
localparam integer JF_SHP_QST_TAIL_LSB  = JF_SHP_INDEX_W;
localparam integer JF_SHP_QST_COUNT_LSB = 2 * JF_SHP_INDEX_W;
localparam integer JF_SHP_QST_GEN_LSB   = 2 * JF_SHP_INDEX_W + JF_SHP_DCOUNT_W;
localparam integer JF_SHP_QST_W         = JF_SHP_QST_GEN_LSB + JF_SHP_GEN_W;

// Queue configuration: {cap, enable pending, enabled}
localparam integer JF_SHP_QCFG_EN       = 0;
localparam integer JF_SHP_QCFG_PEND     = 1;
localparam integer JF_SHP_QCFG_CAP_LSB  = 2;
localparam integer JF_SHP_QCFG_W        = JF_SHP_QCFG_CAP_LSB + JF_SHP_CAP_W;

// Pacing word: {tau, gap, TAT, TAT valid}
localparam integer JF_SHP_PW_VALID      = 0;
localparam integer JF_SHP_PW_TAT_LSB    = 1;
localparam integer JF_SHP_PW_GAP_LSB    = JF_SHP_PW_TAT_LSB + JF_SHP_TAT_W;
localparam integer JF_SHP_PW_TAU_LSB    = JF_SHP_PW_GAP_LSB + JF_SHP_GAP_W;
localparam integer JF_SHP_PW_W          = JF_SHP_PW_TAU_LSB + JF_SHP_TAU_W;

// ----------------------------------------------------------------------------
// Unit-to-unit request kinds
// ----------------------------------------------------------------------------
// Queue manager to pacing engine
localparam JF_SHP_PACE_HEAD = 1'b0;  // head arrival
localparam JF_SHP_PACE_SEND = 1'b1;  // head descriptor sent

// Pacing engine to scheduler
localparam JF_SHP_INS_HEAD     = 1'b0;
localparam JF_SHP_INS_REINSERT = 1'b1;

// Per-queue register operations, registers to queue manager
localparam integer JF_SHP_QF_W     = 2;
localparam [1:0] JF_SHP_QF_CTRL    = 2'd0;
localparam [1:0] JF_SHP_QF_CAP     = 2'd1;
localparam [1:0] JF_SHP_QF_DEPTH   = 2'd2;
localparam [1:0] JF_SHP_QF_RECHECK = 2'd3;  // flush ended, from flush unit

// Per-queue register operations, registers to pacing engine
localparam JF_SHP_PF_GAP = 1'b0;
localparam JF_SHP_PF_TAU = 1'b1;

// Outcome of a per-queue operation
localparam integer JF_SHP_QOP_ST_W = 2;
localparam [1:0] JF_SHP_QOP_OK     = 2'd0;
localparam [1:0] JF_SHP_QOP_HELD   = 2'd1;  // disable with the flush table full, retry
localparam [1:0] JF_SHP_QOP_PEND   = 2'd2;  // enable held until the flush ends

// ----------------------------------------------------------------------------
// Registers (byte offsets in the 4 KB AXI4-Lite window)
// ----------------------------------------------------------------------------
localparam integer JF_SHP_AXIL_AW = 12;

localparam [11:0] JF_SHP_REG_ID             = 12'h000;
localparam [11:0] JF_SHP_REG_STATUS         = 12'h004;
localparam [11:0] JF_SHP_REG_CONTROL        = 12'h008;
localparam [11:0] JF_SHP_REG_QUEUE_COUNT    = 12'h00C;
localparam [11:0] JF_SHP_REG_LIST_COUNT     = 12'h010;
localparam [11:0] JF_SHP_REG_FREE_COUNT     = 12'h014;
localparam [11:0] JF_SHP_REG_FLUSH_STATUS   = 12'h018;

localparam [11:0] JF_SHP_REG_CNT_ACCEPTED   = 12'h040;
localparam [11:0] JF_SHP_REG_CNT_QFULL      = 12'h044;
localparam [11:0] JF_SHP_REG_CNT_SFULL      = 12'h048;
localparam [11:0] JF_SHP_REG_CNT_BADQ       = 12'h04C;
localparam [11:0] JF_SHP_REG_CNT_DISABLED   = 12'h050;
localparam [11:0] JF_SHP_REG_CNT_SENT       = 12'h054;
localparam [11:0] JF_SHP_REG_CNT_STALE      = 12'h058;
localparam [11:0] JF_SHP_REG_CNT_SCRUBBED   = 12'h05C;
localparam [11:0] JF_SHP_REG_CNT_FLUSHED    = 12'h060;

localparam [11:0] JF_SHP_REG_QSEL           = 12'h080;
localparam [11:0] JF_SHP_REG_QCTRL          = 12'h084;
localparam [11:0] JF_SHP_REG_QGAP           = 12'h088;
localparam [11:0] JF_SHP_REG_QTAU           = 12'h08C;
localparam [11:0] JF_SHP_REG_QCAP           = 12'h090;
localparam [11:0] JF_SHP_REG_QDEPTH         = 12'h094;
localparam [11:0] JF_SHP_REG_QSENT          = 12'h098;
localparam [11:0] JF_SHP_REG_QDROPPED       = 12'h09C;

// ID register: "JS", then major and minor version
localparam [31:0] JF_SHP_ID_VALUE = 32'h4A53_0001;

// STATUS, CONTROL and QCTRL fields
localparam integer JF_SHP_STATUS_INIT_DONE  = 0;
localparam integer JF_SHP_STATUS_FLUSHING   = 1;
localparam integer JF_SHP_STATUS_FLUSH_FULL = 2;
localparam integer JF_SHP_CONTROL_PAUSE     = 0;
localparam integer JF_SHP_QCTRL_ENABLE      = 0;
localparam integer JF_SHP_QCTRL_PENDING     = 1;
localparam integer JF_SHP_QCTRL_FLUSHING    = 2;

// AXI4-Lite responses
localparam [1:0] JF_SHP_RESP_OKAY   = 2'b00;
localparam [1:0] JF_SHP_RESP_SLVERR = 2'b10;

// verilog_format: on
