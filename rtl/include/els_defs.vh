// Shared widths, formats and encodings of Elsinore-PSRAMC.
// Included inside every module body; each module sees its own copy.
/* verilator lint_off UNUSEDPARAM */
// A module uses a few of these names, so unused ones are expected here.

// BUS WIDTHS
localparam integer AXI_ADDR_W = 32;
localparam integer AXI_DATA_W = 64;
localparam integer AXI_STRB_W = 8;
localparam integer AXI_LEN_W = 8;
localparam integer AXI_SIZE_W = 3;
localparam integer AXI_BURST_W = 2;
localparam integer AXI_RESP_W = 2;
localparam integer SYS_ID_W = 3;
localparam integer XIP_ID_W = 4;
localparam integer APB_ADDR_W = 14;
localparam integer APB_DATA_W = 32;

// AXI ENCODINGS
localparam [1:0] BURST_FIXED = 2'd0;
localparam [1:0] BURST_INCR = 2'd1;
localparam [1:0] BURST_WRAP = 2'd2;
localparam [1:0] RESP_OKAY = 2'd0;
localparam [1:0] RESP_EXOKAY = 2'd1;
localparam [1:0] RESP_SLVERR = 2'd2;
localparam [1:0] RESP_DECERR = 2'd3;

// TOPOLOGY
localparam integer NUM_CH = 2;
localparam integer CS_PER_CH = 2;
localparam integer NUM_CS = 4;
localparam integer CS_IDX_W = 2;  // global index {channel, local select}

// REQUESTS AND QUEUE ENTRIES
localparam integer DEV_ADDR_W = 28;  // byte offset inside one device
localparam integer LEN_W = 11;  // byte count minus one, 1 to 2048 bytes
localparam integer WRAP_LG_W = 3;  // log2 of the wrap container in bytes, 0 for linear
localparam integer TAG_W = 4;  // system ID or XIP line index
localparam integer SRC_W = 2;
localparam [1:0] SRC_SYS = 2'd0;
localparam [1:0] SRC_XIP_FILL = 2'd1;
localparam [1:0] SRC_XIP_PF = 2'd2;
localparam integer QUEUE_DEPTH = 8;
localparam integer QUEUE_IDX_W = 3;
localparam integer QUEUE_CNT_W = 4;
localparam integer WRITE_CHUNK_LG = 9;  // system writes enter the queue per 512-byte block

// BUFFERS
localparam integer BUF_DEPTH = 128;  // 64-bit words in each read or write buffer
localparam integer BUF_AW = 7;
localparam integer BUF_CNT_W = 8;  // 0 to 128 words
localparam integer XIP_LINES = 8;
localparam integer XIP_LINE_W = 3;
localparam integer XIP_LINE_LG = 6;  // 64-byte lines
localparam integer XIP_WORDS = 8;
localparam integer XIP_WORD_W = 3;

// OPS
localparam integer OP_KIND_W = 3;
localparam [2:0] OP_RD = 3'd0;  // traffic read
localparam [2:0] OP_WR = 3'd1;  // traffic write
localparam [2:0] OP_PAT = 3'd2;  // pattern read for training, probes and verify
localparam [2:0] OP_REG = 3'd3;  // device register-write sequence
localparam [2:0] OP_WAKE = 3'd4;  // CS# pulse without CK
localparam [2:0] OP_SKIP = 3'd5;  // read piece of a failed transaction, no device access
localparam integer DEST_W = 2;
localparam [1:0] DEST_RBUF = 2'd0;
localparam [1:0] DEST_XIP = 2'd1;
localparam [1:0] DEST_CMP = 2'd2;
localparam [1:0] DEST_NONE = 2'd3;
localparam integer CPL_W = 2;
localparam [1:0] CPL_OK = 2'd0;  // every byte of the piece arrived
localparam [1:0] CPL_CUT = 2'd1;  // CS# limit ended the burst early
localparam [1:0] CPL_TIMEOUT = 2'd2;  // RWDS stopped toggling
localparam integer DROP_W = 6;  // bytes a read burst brings ahead of its first piece, 0 to 35

// PER-CS CONFIGURATION FIELDS
localparam integer BASE_W = 20;  // base address bits [31:12]
localparam integer SIZE_LG_W = 4;  // size is 4 KB << n
localparam integer LAT_W = 5;  // initial access count, 3 to 16
localparam integer PAGE_LG_W = 4;  // page is 2^n bytes, 7 to 15
localparam integer CS_MAX_W = 12;  // CS# low limit in clk cycles
localparam integer CS_HMIN_W = 4;  // CS# high minimum in clk cycles
localparam integer TIMEOUT_W = 8;  // RWDS timeout in CK periods
localparam integer WAKE_PULSE_W = 16;
localparam integer WAKE_TIME_W = 24;
localparam integer RXDLY_W = 5;  // receive delay in clk cycles
localparam integer AGE_W = 8;
localparam integer PF_DEPTH_W = 2;

// SPLITTER CONSTANTS
localparam integer CA_PERIODS_MAX = 4;  // longest CA phase of any template
localparam integer TAIL_PERIODS = 1;  // CS# setup and hold, one period covers both

// PHY
localparam integer PHY_DQ_W = 16;
localparam integer PHY_RWDS_W = 2;
localparam integer STROBE_W = 8;
localparam integer DESKEW_W = 5;
localparam integer DQ_BITS = 8;
localparam integer DESKEW_BUS_W = 40;
localparam [4:0] DESKEW_HOME = 5'd16;

// TEMPLATE TABLE
localparam integer TMPL_ENTRIES = 16;
localparam integer TMPL_IDX_W = 4;
localparam integer TMPL_ENTRY_W = 128;
localparam [3:0] TMPL_RD = 4'd0;
localparam [3:0] TMPL_WR = 4'd1;
localparam [3:0] TMPL_WRAP_RD = 4'd2;
localparam [3:0] TMPL_WRAP_WR = 4'd3;
localparam [3:0] TMPL_PAT_RD = 4'd4;
localparam [3:0] TMPL_DPD = 4'd5;
localparam [3:0] TMPL_HS = 4'd6;
localparam [3:0] TMPL_CFG_BASE = 4'd8;  // 8 + global CS index
// Entry fields, bit positions in the 128-bit entry
localparam integer TF_CA_LSB = 0;  // [63:0] constant CA bits, beat 0 in [63:56]
localparam integer TF_CA_W = 64;
localparam integer TF_BEATS_LSB = 64;  // CA beats, 2 to 8, even
localparam integer TF_BEATS_W = 4;
localparam integer TF_LO_POS_LSB = 68;  // CA bit of word address bit 0
localparam integer TF_LO_POS_W = 6;
localparam integer TF_LO_W_LSB = 74;  // word address bits in the low field
localparam integer TF_LO_W_W = 5;
localparam integer TF_HI_POS_LSB = 79;  // CA bit of the next address bit
localparam integer TF_HI_POS_W = 6;
localparam integer TF_HI_W_LSB = 85;  // word address bits in the high field
localparam integer TF_HI_W_W = 5;
localparam integer TF_REG_DATA_LSB = 96;  // register-write data, first byte in [15:8]
localparam integer TF_REG_DATA_W = 16;
localparam integer TF_USE_LAT = 112;  // latency follows the CA phase
localparam integer TF_DATA_WR = 113;  // controller drives data after the latency
localparam integer TF_DATA_RD = 114;  // device returns data after the latency
localparam integer TF_REG_WR = 115;  // one register-data period right after CA
// TRAINING
localparam integer REASON_W = 4;
localparam [3:0] TR_OK = 4'd0;
localparam [3:0] TR_NO_WINDOW = 4'd1;  // no passing code in the sweep
localparam [3:0] TR_TRUNC_LOW = 4'd2;  // a DQ window touches code 0
localparam [3:0] TR_TRUNC_HIGH = 4'd3;  // a DQ window touches the top code
localparam [3:0] TR_NO_CK = 4'd4;  // no neighbouring beat found for taps per CK
localparam [3:0] TR_DESKEW_RANGE = 4'd5;
localparam [3:0] TR_TIMEOUT = 4'd6;
localparam [3:0] TR_NOT_READY = 4'd7;  // CS disabled or asleep
localparam integer TAPS_CK_W = 9;
localparam integer CMP_SHIFT_W = 2;
localparam [1:0] CMP_SHIFT_NONE = 2'd0;
localparam [1:0] CMP_SHIFT_NEXT = 2'd1;  // byte i against pattern byte i+1
localparam [1:0] CMP_SHIFT_PREV = 2'd2;  // byte i against pattern byte i-1
localparam integer PAT_TRAIN_LEN = 16;  // bytes of a training read

// STORED TRAINING SETS, one per CS and CK ratio, index {cs, ratio}
localparam integer TSET_NUM = 8;
localparam integer TSET_IDX_W = 3;
localparam integer DRIFT_W = 9;  // signed taps
localparam integer TS_STROBE_LSB = 0;
localparam integer TS_DESKEW_LSB = 8;
localparam integer TS_EARLY_LSB = 48;
localparam integer TS_LATE_LSB = 56;
localparam integer TS_ALIGN_LSB = 64;
localparam integer TS_DRIFT_LSB = 74;
localparam integer TS_VALID = 83;
localparam integer TS_KREF_E_LSB = 84;  // early edge reference, signed, EDGE_FRAC fraction bits
localparam integer TS_KREF_L_LSB = 96;
localparam integer TS_FRAC_LSB = 108;  // centre estimate minus the strobe code
localparam integer TS_WIDTH_LSB = 117;  // eye width, EDGE_FRAC fraction bits
localparam integer TS_REF_OK = 133;  // both references hold a measurement
localparam integer TSET_W = 134;
localparam integer KREF_W = 12;  // signed taps, EDGE_FRAC fraction bits, -8 to +8
localparam integer FRAC_W = 9;  // signed taps, EDGE_FRAC fraction bits, -1/2 to +1/2

// TRACKER
localparam integer TRK_PERIOD_W = 16;
localparam integer TRK_STARVE_W = 16;
localparam integer TRK_CNT_W = 32;
localparam integer EYE_W = 8;
localparam integer PASS_CNT_W = 4;  // bytes of a probe that matched on one DQ, 0 to 8
localparam integer PAT_PROBE_LEN = 8;  // bytes of a ladder probe or verify read
localparam integer RUNG_HALF = 4;  // DQ i reads at rung i - RUNG_HALF
localparam integer READ_W = 13;  // signed probe reading in eighths of a tap
localparam integer EDGE_FRAC = 8;
localparam integer EDGE_FX_W = 18;  // signed taps with EDGE_FRAC fraction bits
localparam integer TRK_LOOP_FRAC = 20;
localparam integer TRK_RATE_W = 16;  // signed, 2^-20 tap per cycle
localparam integer TRK_RATE_MAX = 1024;
localparam integer TRK_LOOP_W = 30;  // signed loop offset F, TRK_LOOP_FRAC fraction bits
localparam integer TRK_WIDTH_W = 16;  // eye width W, EDGE_FRAC fraction bits
localparam integer TRK_ACQ_W = 8;
localparam integer TRK_ACQ_SHIFT_W = 4;
localparam integer TRK_POS_SHIFT_W = 4;
localparam integer TRK_RATE_SHIFT_W = 5;
localparam integer TRK_WIDTH_SHIFT_W = 4;
localparam integer TRK_RATE_SHIFT_MIN = 12;
localparam integer TRK_ACQ_LEN_W = 5;  // log2 of the rate window in cycles
localparam integer TRK_ACQ_THRESH_W = 8;  // taps with 4 fraction bits
localparam integer TRK_ACQ_RUN_W = 4;  // same-sign readings that start an acquisition
localparam integer TRK_ACQ_SETTLE_W = 4;  // readings before the rate window opens
localparam integer TRK_ACQ_STARVE_W = 12;  // cycles an acquisition probe waits for an idle slot
localparam integer TRK_SLEEP_CAP_W = 4;  // whole taps the rate may carry while a CS sleeps
localparam integer ALLOW_SHARE_W = 8;  // probe allowance per cycle, 2^-12 of a cycle
localparam integer ALLOW_FRAC = 12;
localparam integer ALLOW_LEVEL_W = 16;  // whole cycles of allowance, as read by firmware
localparam integer TRK_OFFSET_W = 16;  // C - S in 1/256 tap, as read by firmware

// PREDICTOR
localparam integer TEMP_W = 10;
localparam integer PRED_W = 16;  // Q7.8 taps
localparam integer PRED_FRAC = 8;
localparam integer COEF_W = 18;
localparam integer C2_FRAC = 30;
localparam integer C1_FRAC = 19;
localparam integer C0_FRAC = 8;
localparam integer SEG_NUM = 64;
localparam integer SEG_IDX_W = 6;
localparam integer SEG_LG_W = 4;
localparam integer RAIL_W = 5;
localparam integer ARAIL1_W = 6;
localparam integer ARAIL2_W = 3;
localparam integer CELL1_NUM = 128;
localparam integer CELL2_NUM = 256;
localparam integer PD_ADDR_W = 10;  // word index inside the predictor region

// POWER
localparam integer PWR_HOLD_W = 8;
localparam integer PWR_STATE_W = 2;
localparam [1:0] PS_AWAKE = 2'd0;
localparam [1:0] PS_ENTER = 2'd1;
localparam [1:0] PS_ASLEEP = 2'd2;
localparam [1:0] PS_WAKING = 2'd3;
localparam integer SLEEP_HS = 1;  // PWR_CTRL.MODE bit value for hybrid sleep
/* verilator lint_on UNUSEDPARAM */
