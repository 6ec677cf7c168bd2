// Register offsets, fields and reset values of the APB register block.
// Included inside module bodies; sw/els_psramc_regs.h carries the same map for software.
/* verilator lint_off UNUSEDPARAM */
// A module uses a few of these names, so unused ones are expected here.

// GLOBAL REGISTERS
localparam [13:0] REG_ID = 14'h000;
localparam [13:0] REG_CTRL = 14'h004;
localparam [13:0] REG_SCHED = 14'h008;
localparam [13:0] REG_COMMIT = 14'h00C;
localparam [13:0] REG_STATUS = 14'h010;
localparam [13:0] REG_ERR = 14'h014;
localparam [13:0] REG_IRQ_EN = 14'h018;
localparam [13:0] REG_IRQ = 14'h01C;
localparam [13:0] REG_MNT = 14'h020;
localparam [13:0] REG_CH0 = 14'h028;
localparam [13:0] REG_CH1 = 14'h02C;
localparam [13:0] REG_PATTERN = 14'h040;  // four words, byte 0 in bits [7:0]
localparam [31:0] ID_VALUE = 32'h454C_5301;

// PER-CS REGISTERS, 0x100 + 0x40 * cs
localparam [13:0] REG_CS_BASE = 14'h100;
localparam [13:0] REG_CS_STRIDE = 14'h040;
localparam [13:0] CSR_BASE = 14'h00;
localparam [13:0] CSR_CFG = 14'h04;
localparam [13:0] CSR_TIMING = 14'h08;
localparam [13:0] CSR_WAKE_PULSE = 14'h0C;
localparam [13:0] CSR_WAKE_TIME = 14'h10;
localparam [13:0] CSR_STROBE = 14'h14;
localparam [13:0] CSR_DESKEW_LO = 14'h18;
localparam [13:0] CSR_DESKEW_HI = 14'h1C;

// TABLES
localparam [13:0] REG_TMPL_BASE = 14'h400;  // 16 entries of four words
localparam [13:0] REG_TSET_BASE = 14'h800;  // stored training sets
localparam [13:0] REG_TRK_BASE = 14'hC00;  // tracker settings, counters and allowances
localparam [13:0] REG_PRED_BASE = 14'h1000;  // predictor tables, reserved

// CTRL FIELDS
localparam integer CTRL_PF_DEPTH_LSB = 0;  // [1:0] prefetch depth, 0 to 2

// SCHED FIELDS
localparam integer SCHED_WR_AGE_LSB = 0;  // [7:0] write age limit in units of 16 cycles
localparam integer SCHED_WMARK_LSB = 8;  // [11:8] write watermark, 0 disables

// COMMIT FIELDS
localparam integer COMMIT_CS_LSB = 0;  // [3:0] commit request per CS, reads as pending
localparam integer COMMIT_SEND_LSB = 8;  // [11:8] send the CS's configuration template first

// ERR, IRQ_EN AND IRQ FIELDS
localparam integer ERR_TIMEOUT_LSB = 0;  // [1:0] RWDS timeout on a traffic read, per channel
localparam integer ERR_REFUSED_LSB = 2;  // [5:2] commit refused, per CS
localparam integer ERR_W = 6;

// STATUS FIELDS
localparam integer STATUS_IDLE_LSB = 0;  // [1:0] channel idle
localparam integer STATUS_MNT_BUSY = 2;

// MNT FIELDS
localparam integer MNT_CS_LSB = 0;  // [1:0] global CS
localparam integer MNT_KIND_LSB = 4;  // [6:4] OP_REG or OP_WAKE
localparam integer MNT_TMPL_LSB = 8;  // [11:8] template entry for OP_REG
localparam integer MNT_BUSY = 31;

// CHANNEL FIELDS
localparam integer CH_RXDLY_LSB = 0;  // [4:0] receive delay in clk cycles

// CS_CFG FIELDS
localparam integer CFG_EN = 0;
localparam integer CFG_VAR_LAT = 1;
localparam integer CFG_WRAP_MODE = 2;
localparam integer CFG_CK_DIV = 3;
localparam integer CFG_LAT_LSB = 4;  // [8:4]
localparam integer CFG_WRAP_LG_LSB = 9;  // [11:9]
localparam integer CFG_SIZE_LG_LSB = 12;  // [15:12]
localparam integer CFG_PAGE_LG_LSB = 16;  // [19:16]

// CS_TIMING FIELDS
localparam integer TIM_CS_MAX_LSB = 0;  // [11:0]
localparam integer TIM_HMIN_LSB = 12;  // [15:12]
localparam integer TIM_TIMEOUT_LSB = 16;  // [23:16]

// CS_STROBE FIELDS
localparam integer STROBE_VALID = 31;

// RESET VALUES
localparam [31:0] RST_CS_CFG = 32'h000A_0A60;  // disabled, fixed 6, 32-byte wrap, 4 KB, 1 KB page
localparam [31:0] RST_CS_TIMING = 32'h0020_2535;  // 1333 cycles, 2 cycles high, 32 periods
localparam [31:0] RST_CS_WAKE_PULSE = 32'd100;
localparam [31:0] RST_CS_WAKE_TIME = 32'd50000;
localparam [31:0] RST_CS_DESKEW_LO = 32'h2108_4210;  // every DQ at 16
localparam [31:0] RST_CS_DESKEW_HI = 32'h0000_0210;
localparam [31:0] RST_CH = 32'd10;
localparam [31:0] RST_SCHED = 32'h0000_0610;  // 256 cycles, watermark 6
localparam [31:0] RST_CTRL = 32'd1;
// TRAINING, POWER AND PREDICTOR REGISTERS
localparam [13:0] REG_TRAIN = 14'h060;
localparam [13:0] REG_PWR_CTRL = 14'h070;
localparam [13:0] REG_PWR_STATUS = 14'h074;
localparam [13:0] CSR_TR_STATUS = 14'h20;
localparam [13:0] CSR_TR_CK = 14'h24;
localparam [13:0] CSR_TR_EYE = 14'h28;
localparam [13:0] REG_TSET_STRIDE = 14'h020;
localparam [13:0] REG_TRK_STRIDE = 14'h020;
localparam [13:0] REG_TRK_ACQ_BASE = 14'hC80;  // acquisition, reference and estimate per CS
localparam [13:0] REG_TRK_ACQ_STRIDE = 14'h010;
localparam [13:0] REG_TRK_ALLOW_BASE = 14'hCC0;  // probe allowance per channel
localparam [13:0] REG_TRK_ALLOW_STRIDE = 14'h004;
localparam [13:0] REG_TRK_END = 14'hCC8;
localparam [13:0] TRK_CFG = 14'h00;
localparam [13:0] TRK_STARVE = 14'h04;
localparam [13:0] TRK_CODES = 14'h08;
localparam [13:0] TRK_PROBES = 14'h0C;
localparam [13:0] TRK_FAILS = 14'h10;
localparam [13:0] TRK_STARVED = 14'h14;
localparam [13:0] TRK_OFFSET = 14'h18;
localparam [13:0] TRK_LOOP = 14'h1C;
localparam [13:0] TRK_ACQ = 14'h0;  // offsets in the acquisition block of a CS
localparam [13:0] TRK_REF = 14'h4;
localparam [13:0] TRK_EST = 14'h8;
localparam [13:0] TRK_LIMIT = 14'hC;
localparam [13:0] REG_PRED_CTRL = 14'h1000;
localparam [13:0] REG_PRED_OUT = 14'h1004;
localparam [13:0] REG_PRED_CELL1 = 14'h1200;
localparam [13:0] REG_PRED_CELL2 = 14'h1400;
localparam [13:0] REG_PRED_SEG = 14'h1800;
localparam [13:0] REG_PRED_END = 14'h1C00;

// ERR FIELDS OF THE NEW UNITS
localparam integer ERR_TRAIN_FAIL_LSB = 6;  // [9:6]
localparam integer ERR_TRK_LSB = 10;  // [13:10]
localparam integer ERR_VERIFY_LSB = 14;  // [17:14]
localparam integer ERR_WAKE_LSB = 18;  // [21:18]
localparam integer ERR_TRAIN_DONE_LSB = 22;  // [25:22]
localparam integer ERR_ALL_W = 26;
localparam integer STATUS_TRAIN_BUSY = 3;

// TRAIN FIELDS
localparam integer TRAIN_START_LSB = 0;  // [3:0]
localparam integer TRAIN_ALL = 4;

// TR_STATUS FIELDS
localparam integer TRS_BUSY = 0;
localparam integer TRS_DONE = 1;
localparam integer TRS_FAIL = 2;
localparam integer TRS_REASON_LSB = 4;  // [7:4]
localparam integer TRS_VERIFIED = 8;
localparam integer TRS_RETRAINED = 9;

// PWR FIELDS
localparam integer PWR_MODE_LSB = 0;  // [3:0]
localparam integer PWR_HOLD_LSB = 8;  // [15:8]
localparam integer PWRS_STATE_LSB = 0;  // [7:0]
localparam integer PWRS_ACK = 8;
localparam integer PWRS_RETRAINED_LSB = 12;  // [15:12]

// TRK_CFG FIELDS
localparam integer TRKC_PERIOD_LSB = 0;  // [15:0]
localparam integer TRKC_MIN_EYE_LSB = 16;  // [23:16]
localparam integer TRKC_AUTO = 24;
localparam integer TRKC_EN = 25;

// TRK_STARVE AND TRK_LOOP FIELDS
localparam integer TRKS_STARVE_LSB = 0;  // [15:0]
localparam integer TRKS_ACQ_SHIFT_LSB = 24;  // [27:24]
localparam integer TRKL_POS_SHIFT_LSB = 0;  // [3:0]
localparam integer TRKL_RATE_SHIFT_LSB = 4;  // [8:4]
localparam integer TRKL_WIDTH_SHIFT_LSB = 12;  // [15:12]
localparam integer TRKL_RATE_LSB = 16;  // [31:16], read-only

// TRK_ACQ FIELDS
localparam integer TRKA_LEN_LSB = 0;  // [4:0] rate window of 2^LEN cycles
localparam integer TRKA_POS_SHIFT_LSB = 8;  // [11:8]
localparam integer TRKA_THRESH_LSB = 12;  // [19:12] taps, 4 fraction bits
localparam integer TRKA_RUN_LSB = 20;  // [23:20] 0 disables
localparam integer TRKA_SETTLE_LSB = 24;  // [27:24]

// TRK_REF AND TRK_EST FIELDS, READ-ONLY
localparam integer TRKR_KREF_E_LSB = 0;  // [11:0]
localparam integer TRKR_KREF_L_LSB = 16;  // [27:16]
localparam integer TRKR_OK_E = 30;
localparam integer TRKR_OK_L = 31;
localparam integer TRKE_OFFSET_LSB = 0;  // [15:0] C - S in 1/256 tap, signed
localparam integer TRKE_OFFSET_W = 16;
localparam integer TRKE_ACQ = 16;

// TRK_LIMIT FIELDS
localparam integer TRKM_ACQ_STARVE_LSB = 0;  // [11:0] cycles
localparam integer TRKM_SLEEP_CAP_LSB = 16;  // [19:16] whole taps

// TRK_ALLOW FIELDS
localparam integer ALLOW_SHARE_LSB = 0;  // [7:0] per cycle, in 2^-12 cycle
localparam integer ALLOW_LEVEL_LSB = 16;  // [31:16] read-only, whole cycles
// TSET WORDS AND FIELDS
localparam integer TSW_ALIGN_LSB = 8;  // word 0 [17:8]
localparam integer TSW_VALID = 31;  // word 0
localparam integer TSW_EARLY_LSB = 16;  // word 2 [23:16]
localparam integer TSW_DRIFT_LSB = 16;  // word 3 [24:16]
localparam integer TSW_KREF_E_LSB = 0;  // word 4 [11:0]
localparam integer TSW_KREF_L_LSB = 16;  // word 4 [27:16]
localparam integer TSW_REF_OK = 31;  // word 4
localparam integer TSW_FRAC_LSB = 0;  // word 5 [8:0]
localparam integer TSW_WIDTH_LSB = 16;  // word 5 [31:16]
localparam integer TSET_WORDS = 8;  // six stored words, then two reserved ones

// RESET VALUES OF THE NEW UNITS
localparam [31:0] RST_TRK_CFG = 32'h0208_0BB8;  // enabled, minimum eye 8, period 3000
localparam [31:0] RST_TRK_STARVE = 32'h0100_0100;  // acquisition shift 1, starve 256
localparam [31:0] RST_TRK_ACQ = 32'h0210_C00E;  // settle 2, run 1, 0.75 tap, shift 0, 2^14 cycles
localparam [31:0] RST_TRK_ALLOW = 32'h0000_004D;  // 77 / 4096 of each cycle, 1.88%
localparam [31:0] RST_TRK_LIMIT = 32'h0003_0100;  // sleep cap 3 taps, acquisition starve 256
localparam [31:0] RST_TRK_LOOP = 32'h0000_40F1;  // width shift 4, rate shift 15, position shift 1
localparam [31:0] RST_PWR_CTRL = 32'h0000_0400;  // deep power-down, hold 4
localparam [31:0] RST_PWR_STATUS = 32'h0000_00AA;  // every CS possibly asleep
/* verilator lint_on UNUSEDPARAM */
