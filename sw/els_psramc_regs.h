#ifndef ELS_PSRAMC_REGS_H
#define ELS_PSRAMC_REGS_H

/* GLOBAL REGISTERS */
#define ELS_REG_ID          0x000u
#define ELS_REG_CTRL        0x004u
#define ELS_REG_SCHED       0x008u
#define ELS_REG_COMMIT      0x00Cu
#define ELS_REG_STATUS      0x010u
#define ELS_REG_ERR         0x014u
#define ELS_REG_IRQ_EN      0x018u
#define ELS_REG_IRQ         0x01Cu
#define ELS_REG_MNT         0x020u
#define ELS_REG_CH0         0x028u
#define ELS_REG_CH1         0x02Cu
#define ELS_REG_CH(ch)      (ELS_REG_CH0 + 4u * (ch))
#define ELS_REG_PATTERN(n)  (0x040u + 4u * (n)) /* n = 0..3, byte 0 in bits [7:0] of word 0 */
#define ELS_REG_TRAIN       0x060u
#define ELS_REG_PWR_CTRL    0x070u
#define ELS_REG_PWR_STATUS  0x074u
#define ELS_ID_VALUE        0x454C5301u

/* PER-CS REGISTERS */
#define ELS_CS_BASE_ADDR    0x100u
#define ELS_CS_STRIDE       0x040u
#define ELS_CSR_BASE        0x00u
#define ELS_CSR_CFG         0x04u
#define ELS_CSR_TIMING      0x08u
#define ELS_CSR_WAKE_PULSE  0x0Cu
#define ELS_CSR_WAKE_TIME   0x10u
#define ELS_CSR_STROBE      0x14u
#define ELS_CSR_DESKEW_LO   0x18u
#define ELS_CSR_DESKEW_HI   0x1Cu
#define ELS_CSR_TR_STATUS   0x20u
#define ELS_CSR_TR_CK       0x24u
#define ELS_CSR_TR_EYE      0x28u
#define ELS_REG_CS(cs, reg) (ELS_CS_BASE_ADDR + ELS_CS_STRIDE * (cs) + (reg))

/* TABLES */
#define ELS_REG_TMPL_BASE   0x400u
#define ELS_REG_TMPL(entry, word) (ELS_REG_TMPL_BASE + 16u * (entry) + 4u * (word))
#define ELS_REG_TSET_BASE   0x800u
#define ELS_TSET_STRIDE     0x020u
#define ELS_TSET_INDEX(cs, ratio) (2u * (cs) + (ratio))
#define ELS_REG_TSET(index, word) (ELS_REG_TSET_BASE + ELS_TSET_STRIDE * (index) + 4u * (word))
#define ELS_REG_TRK_BASE    0xC00u
#define ELS_TRK_STRIDE      0x020u
#define ELS_TRK_CFG         0x00u
#define ELS_TRK_STARVE      0x04u
#define ELS_TRK_CODES       0x08u
#define ELS_TRK_PROBES      0x0Cu
#define ELS_TRK_FAILS       0x10u
#define ELS_TRK_STARVED     0x14u
#define ELS_TRK_OFFSET      0x18u
#define ELS_TRK_LOOP        0x1Cu
#define ELS_REG_TRK(cs, reg) (ELS_REG_TRK_BASE + ELS_TRK_STRIDE * (cs) + (reg))
#define ELS_REG_TRK_ACQ_BASE 0xC80u
#define ELS_TRK_ACQ_STRIDE  0x010u
#define ELS_TRK_ACQ         0x0u
#define ELS_TRK_REF         0x4u
#define ELS_TRK_EST         0x8u
#define ELS_TRK_LIMIT       0xCu
#define ELS_REG_TRK_ACQ(cs, reg) (ELS_REG_TRK_ACQ_BASE + ELS_TRK_ACQ_STRIDE * (cs) + (reg))
#define ELS_REG_TRK_ALLOW_BASE 0xCC0u
#define ELS_REG_TRK_ALLOW(ch) (ELS_REG_TRK_ALLOW_BASE + 4u * (ch))
#define ELS_REG_PRED_BASE   0x1000u
#define ELS_REG_PRED_CTRL   0x1000u
#define ELS_REG_PRED_OUT    0x1004u
#define ELS_REG_PRED_CELL1  0x1200u
#define ELS_REG_PRED_CELL2  0x1400u
#define ELS_REG_PRED_SEG    0x1800u
#define ELS_REG_PRED_END    0x1C00u /* tables end, exclusive */
#define ELS_REG_CELL1(i)    (ELS_REG_PRED_CELL1 + 4u * (i))  /* i = 0..127 */
#define ELS_REG_CELL2(j)    (ELS_REG_PRED_CELL2 + 4u * (j))  /* j = 8 * RAIL + X[2:0] */
#define ELS_REG_SEG_C0(k)   (ELS_REG_PRED_SEG + 16u * (k))   /* k = 0..63 */
#define ELS_REG_SEG_C1(k)   (ELS_REG_PRED_SEG + 16u * (k) + 4u)
#define ELS_REG_SEG_C2(k)   (ELS_REG_PRED_SEG + 16u * (k) + 8u)
#define ELS_REG_SEG_LG(k)   (ELS_REG_PRED_SEG + 16u * (k) + 12u)

/* CTRL */
#define ELS_CTRL_PF_DEPTH_SHIFT 0
#define ELS_CTRL_PF_DEPTH_MASK  (0x3u << ELS_CTRL_PF_DEPTH_SHIFT)

/* SCHED */
#define ELS_SCHED_WR_AGE_SHIFT  0 /* units of 16 cycles */
#define ELS_SCHED_WR_AGE_MASK   (0xFFu << ELS_SCHED_WR_AGE_SHIFT)
#define ELS_SCHED_WMARK_SHIFT   8 /* 0 disables */
#define ELS_SCHED_WMARK_MASK    (0xFu << ELS_SCHED_WMARK_SHIFT)

/* COMMIT */
#define ELS_COMMIT_CS(cs)       (1u << (cs))       /* request, reads back as pending */
#define ELS_COMMIT_SEND(cs)     (1u << (8 + (cs))) /* send template 8 + cs first */

/* STATUS */
#define ELS_STATUS_IDLE(ch)     (1u << (ch))
#define ELS_STATUS_MNT_BUSY     (1u << 2)
#define ELS_STATUS_TRAIN_BUSY   (1u << 3)

/* ERR, IRQ_EN, IRQ */
#define ELS_ERR_TIMEOUT(ch)     (1u << (ch))
#define ELS_ERR_REFUSED(cs)     (1u << (2 + (cs)))
#define ELS_ERR_TRAIN_FAIL(cs)  (1u << (6 + (cs)))
#define ELS_ERR_TRK(cs)         (1u << (10 + (cs)))
#define ELS_ERR_VERIFY_FAIL(cs) (1u << (14 + (cs)))
#define ELS_ERR_WAKE(cs)        (1u << (18 + (cs)))
#define ELS_ERR_TRAIN_DONE(cs)  (1u << (22 + (cs))) /* an event, not an error */
#define ELS_ERR_MASK            0x03FFFFFFu

/* TRAIN */
#define ELS_TRAIN_START(cs)     (1u << (cs)) /* reads 1 until that training ends */
#define ELS_TRAIN_ALL           (1u << 4)

/* TR_STATUS, TR_CK, TR_EYE */
#define ELS_TRS_BUSY            (1u << 0)
#define ELS_TRS_DONE            (1u << 1)
#define ELS_TRS_FAIL            (1u << 2)
#define ELS_TRS_REASON_SHIFT    4
#define ELS_TRS_REASON_MASK     (0xFu << ELS_TRS_REASON_SHIFT)
#define ELS_TRS_VERIFIED        (1u << 8)
#define ELS_TRS_RETRAINED       (1u << 9)
#define ELS_TR_OK               0u
#define ELS_TR_NO_WINDOW        1u
#define ELS_TR_TRUNC_LOW        2u
#define ELS_TR_TRUNC_HIGH       3u
#define ELS_TR_NO_CK            4u
#define ELS_TR_DESKEW_RANGE     5u
#define ELS_TR_TIMEOUT          6u
#define ELS_TR_NOT_READY        7u
#define ELS_TR_CK_MASK          0x1FFu
#define ELS_TR_EYE_EARLY_SHIFT  0
#define ELS_TR_EYE_LATE_SHIFT   8
#define ELS_TR_EYE_CENTRE_SHIFT 16

/* PWR_CTRL, PWR_STATUS */
#define ELS_PWR_MODE_SHIFT      0  /* per CS: 0 deep power-down, 1 hybrid sleep */
#define ELS_PWR_MODE_HS(cs)     (1u << (ELS_PWR_MODE_SHIFT + (cs)))
#define ELS_PWR_HOLD_SHIFT      8  /* clock-gate idle hold in cycles */
#define ELS_PWR_HOLD_MASK       (0xFFu << ELS_PWR_HOLD_SHIFT)
#define ELS_PWRS_STATE_SHIFT    0
#define ELS_PWRS_STATE(status, cs) (((status) >> (ELS_PWRS_STATE_SHIFT + 2u * (cs))) & 0x3u)
#define ELS_PWR_AWAKE           0u
#define ELS_PWR_ENTERING        1u
#define ELS_PWR_ASLEEP          2u
#define ELS_PWR_WAKING          3u
#define ELS_PWRS_ACK            (1u << 8)
#define ELS_PWRS_RETRAINED_SHIFT 12
#define ELS_PWRS_RETRAINED(cs)  (1u << (ELS_PWRS_RETRAINED_SHIFT + (cs)))

/* TSET words: 0 STROBE, ALIGN, VALID; 1 DQ0..DQ5; 2 DQ6, DQ7, EARLY; 3 LATE, DRIFT;
   4 KREF_E, KREF_L, REF_OK; 5 FRAC, WIDTH; 6 and 7 reserved */
#define ELS_TSW_ALIGN_SHIFT     8
#define ELS_TSW_ALIGN_MASK      (0x3FFu << ELS_TSW_ALIGN_SHIFT)
#define ELS_TSW_VALID           (1u << 31)
#define ELS_TSW_EARLY_SHIFT     16
#define ELS_TSW_EARLY_MASK      (0xFFu << ELS_TSW_EARLY_SHIFT)
#define ELS_TSW_LATE_MASK       0xFFu
#define ELS_TSW_DRIFT_SHIFT     16 /* signed, 9 bits */
#define ELS_TSW_DRIFT_MASK      (0x1FFu << ELS_TSW_DRIFT_SHIFT)
#define ELS_TSW_KREF_E_SHIFT    0  /* signed taps, 8 fraction bits, 12 bits */
#define ELS_TSW_KREF_E_MASK     (0xFFFu << ELS_TSW_KREF_E_SHIFT)
#define ELS_TSW_KREF_L_SHIFT    16
#define ELS_TSW_KREF_L_MASK     (0xFFFu << ELS_TSW_KREF_L_SHIFT)
#define ELS_TSW_REF_OK          (1u << 31)
#define ELS_TSW_FRAC_SHIFT      0  /* signed taps, 8 fraction bits, 9 bits */
#define ELS_TSW_FRAC_MASK       (0x1FFu << ELS_TSW_FRAC_SHIFT)
#define ELS_TSW_WIDTH_SHIFT     16 /* taps, 8 fraction bits */
#define ELS_TSW_WIDTH_MASK      (0xFFFFu << ELS_TSW_WIDTH_SHIFT)

/* TRK_CFG, TRK_STARVE, TRK_CODES, TRK_OFFSET, TRK_LOOP */
#define ELS_TRKC_PERIOD_SHIFT   0
#define ELS_TRKC_PERIOD_MASK    (0xFFFFu << ELS_TRKC_PERIOD_SHIFT)
#define ELS_TRKC_MIN_EYE_SHIFT  16
#define ELS_TRKC_MIN_EYE_MASK   (0xFFu << ELS_TRKC_MIN_EYE_SHIFT)
#define ELS_TRKC_AUTO           (1u << 24)
#define ELS_TRKC_EN             (1u << 25)
#define ELS_TRK_STARVE_MASK     0xFFFFu
#define ELS_TRK_ACQ_SHIFT_SHIFT 24
#define ELS_TRK_ACQ_SHIFT_MASK  (0xFu << ELS_TRK_ACQ_SHIFT_SHIFT)
#define ELS_TRK_CODES_EARLY_SHIFT 0
#define ELS_TRK_CODES_LATE_SHIFT  8
#define ELS_TRK_CODES_LIVE_SHIFT  16
#define ELS_TRK_CODES_TRACKED   (1u << 24)
#define ELS_TRK_PENDING_MASK    0xFFFFu /* signed taps */
#define ELS_TRK_DRIFT_SHIFT     16      /* signed, 9 bits */
#define ELS_TRK_DRIFT_MASK      (0x1FFu << ELS_TRK_DRIFT_SHIFT)
#define ELS_TRKL_POS_SHIFT_SHIFT   0
#define ELS_TRKL_POS_SHIFT_MASK    (0xFu << ELS_TRKL_POS_SHIFT_SHIFT)
#define ELS_TRKL_RATE_SHIFT_SHIFT  4
#define ELS_TRKL_RATE_SHIFT_MASK   (0x1Fu << ELS_TRKL_RATE_SHIFT_SHIFT)
#define ELS_TRKL_WIDTH_SHIFT_SHIFT 12
#define ELS_TRKL_WIDTH_SHIFT_MASK  (0xFu << ELS_TRKL_WIDTH_SHIFT_SHIFT)
#define ELS_TRKL_RATE_SHIFT     16 /* signed, 2^-20 tap per cycle, read-only */
#define ELS_TRKL_RATE_MASK      (0xFFFFu << ELS_TRKL_RATE_SHIFT)

/* TRK_ACQ, TRK_REF, TRK_EST, TRK_ALLOW */
#define ELS_TRKA_LEN_SHIFT      0 /* rate window of 2^LEN cycles */
#define ELS_TRKA_LEN_MASK       (0x1Fu << ELS_TRKA_LEN_SHIFT)
#define ELS_TRKA_POS_SHIFT_SHIFT 8
#define ELS_TRKA_POS_SHIFT_MASK (0xFu << ELS_TRKA_POS_SHIFT_SHIFT)
#define ELS_TRKA_THRESH_SHIFT   12 /* taps, 4 fraction bits */
#define ELS_TRKA_THRESH_MASK    (0xFFu << ELS_TRKA_THRESH_SHIFT)
#define ELS_TRKA_RUN_SHIFT      20 /* 0 disables */
#define ELS_TRKA_RUN_MASK       (0xFu << ELS_TRKA_RUN_SHIFT)
#define ELS_TRKA_SETTLE_SHIFT   24
#define ELS_TRKA_SETTLE_MASK    (0xFu << ELS_TRKA_SETTLE_SHIFT)
#define ELS_TRKR_KREF_E_SHIFT   0  /* signed taps, 8 fraction bits, 12 bits */
#define ELS_TRKR_KREF_E_MASK    (0xFFFu << ELS_TRKR_KREF_E_SHIFT)
#define ELS_TRKR_KREF_L_SHIFT   16
#define ELS_TRKR_KREF_L_MASK    (0xFFFu << ELS_TRKR_KREF_L_SHIFT)
#define ELS_TRKR_OK_E           (1u << 30)
#define ELS_TRKR_OK_L           (1u << 31)
#define ELS_TRKE_OFFSET_SHIFT   0  /* signed, 1/256 tap */
#define ELS_TRKE_OFFSET_MASK    (0xFFFFu << ELS_TRKE_OFFSET_SHIFT)
#define ELS_TRKE_ACQ            (1u << 16)
#define ELS_TRKM_ACQ_STARVE_SHIFT 0  /* cycles */
#define ELS_TRKM_ACQ_STARVE_MASK (0xFFFu << ELS_TRKM_ACQ_STARVE_SHIFT)
#define ELS_TRKM_SLEEP_CAP_SHIFT 16 /* whole taps */
#define ELS_TRKM_SLEEP_CAP_MASK (0xFu << ELS_TRKM_SLEEP_CAP_SHIFT)
#define ELS_ALLOW_SHARE_SHIFT   0  /* 2^-12 cycle per cycle */
#define ELS_ALLOW_SHARE_MASK    (0xFFu << ELS_ALLOW_SHARE_SHIFT)
#define ELS_ALLOW_LEVEL_SHIFT   16 /* whole cycles, read-only */
#define ELS_ALLOW_LEVEL_MASK    (0xFFFFu << ELS_ALLOW_LEVEL_SHIFT)

/* PRED_CTRL, PRED_OUT, tables (written whole, only while PRED_CTRL.EN = 0) */
#define ELS_PRED_EN             (1u << 0)
#define ELS_PRED_OUT_VALUE_MASK 0xFFFFu /* Q7.8 taps, signed */
#define ELS_PRED_OUT_CODE_SHIFT 16
#define ELS_PRED_OUT_CODE_MASK  (0x3FFu << ELS_PRED_OUT_CODE_SHIFT)
#define ELS_PRED_OUT_VALID      (1u << 31)
#define ELS_CELL1_RAIL_MASK     0x1Fu
#define ELS_CELL1_ARAIL_SHIFT   8
#define ELS_CELL1_ARAIL_MASK    (0x3Fu << ELS_CELL1_ARAIL_SHIFT)
#define ELS_CELL2_ARAIL_MASK    0x7u
#define ELS_SEG_COEF_MASK       0x3FFFFu /* C0 2^-8, C1 2^-19, C2 2^-30 taps, signed */
#define ELS_SEG_LG_MASK         0xFu

/* MNT */
#define ELS_MNT_CS_SHIFT        0
#define ELS_MNT_CS_MASK         (0x3u << ELS_MNT_CS_SHIFT)
#define ELS_MNT_KIND_SHIFT      4
#define ELS_MNT_KIND_MASK       (0x7u << ELS_MNT_KIND_SHIFT)
#define ELS_MNT_TMPL_SHIFT      8
#define ELS_MNT_TMPL_MASK       (0xFu << ELS_MNT_TMPL_SHIFT)
#define ELS_MNT_BUSY            (1u << 31)
#define ELS_OP_REG              3u
#define ELS_OP_WAKE             4u

/* CH0, CH1 */
#define ELS_CH_RXDLY_SHIFT      0
#define ELS_CH_RXDLY_MASK       (0x1Fu << ELS_CH_RXDLY_SHIFT)

/* CS_BASE: address bits [31:12] in place */
#define ELS_CS_BASE_MASK        0xFFFFF000u

/* CS_CFG */
#define ELS_CFG_EN              (1u << 0)
#define ELS_CFG_VAR_LAT         (1u << 1)
#define ELS_CFG_WRAP_MODE       (1u << 2)
#define ELS_CFG_CK_DIV          (1u << 3)
#define ELS_CFG_LAT_SHIFT       4  /* 3 to 16 */
#define ELS_CFG_LAT_MASK        (0x1Fu << ELS_CFG_LAT_SHIFT)
#define ELS_CFG_WRAP_LG_SHIFT   9  /* 4 to 7 */
#define ELS_CFG_WRAP_LG_MASK    (0x7u << ELS_CFG_WRAP_LG_SHIFT)
#define ELS_CFG_SIZE_LG_SHIFT   12 /* size is 4 KB << n */
#define ELS_CFG_SIZE_LG_MASK    (0xFu << ELS_CFG_SIZE_LG_SHIFT)
#define ELS_CFG_PAGE_LG_SHIFT   16 /* 7 to 15 */
#define ELS_CFG_PAGE_LG_MASK    (0xFu << ELS_CFG_PAGE_LG_SHIFT)

/* CS_TIMING */
#define ELS_TIM_CS_MAX_SHIFT    0  /* clk cycles */
#define ELS_TIM_CS_MAX_MASK     (0xFFFu << ELS_TIM_CS_MAX_SHIFT)
#define ELS_TIM_HMIN_SHIFT      12 /* clk cycles */
#define ELS_TIM_HMIN_MASK       (0xFu << ELS_TIM_HMIN_SHIFT)
#define ELS_TIM_TIMEOUT_SHIFT   16 /* CK periods */
#define ELS_TIM_TIMEOUT_MASK    (0xFFu << ELS_TIM_TIMEOUT_SHIFT)

/* CS_WAKE_PULSE, CS_WAKE_TIME (clk cycles) */
#define ELS_WAKE_PULSE_MASK     0x0000FFFFu
#define ELS_WAKE_TIME_MASK      0x00FFFFFFu

/* CS_STROBE */
#define ELS_STROBE_CODE_MASK    0xFFu
#define ELS_STROBE_VALID        (1u << 31)

/* CS_DESKEW_LO holds DQ0 to DQ5, CS_DESKEW_HI holds DQ6 and DQ7, 5 bits each */
#define ELS_DESKEW_BITS         5
#define ELS_DESKEW_REG(dq)      ((dq) < 6 ? ELS_CSR_DESKEW_LO : ELS_CSR_DESKEW_HI)
#define ELS_DESKEW_SHIFT(dq)    (ELS_DESKEW_BITS * ((dq) < 6 ? (dq) : (dq) - 6))
#define ELS_DESKEW_HOME         16u

/* TEMPLATE ENTRY: word 0 CA [31:0], word 1 CA [63:32], words 2 and 3 entry bits [127:64] */
#define ELS_TF_BEATS_SHIFT      0  /* word 2 */
#define ELS_TF_BEATS_MASK       (0xFu << ELS_TF_BEATS_SHIFT)
#define ELS_TF_LO_POS_SHIFT     4
#define ELS_TF_LO_POS_MASK      (0x3Fu << ELS_TF_LO_POS_SHIFT)
#define ELS_TF_LO_W_SHIFT       10
#define ELS_TF_LO_W_MASK        (0x1Fu << ELS_TF_LO_W_SHIFT)
#define ELS_TF_HI_POS_SHIFT     15
#define ELS_TF_HI_POS_MASK      (0x3Fu << ELS_TF_HI_POS_SHIFT)
#define ELS_TF_HI_W_SHIFT       21
#define ELS_TF_HI_W_MASK        (0x1Fu << ELS_TF_HI_W_SHIFT)
#define ELS_TF_REG_DATA_SHIFT   0  /* word 3, first byte in [15:8] */
#define ELS_TF_REG_DATA_MASK    (0xFFFFu << ELS_TF_REG_DATA_SHIFT)
#define ELS_TF_USE_LAT          (1u << 16) /* word 3 */
#define ELS_TF_DATA_WR          (1u << 17)
#define ELS_TF_DATA_RD          (1u << 18)
#define ELS_TF_REG_WR           (1u << 19)
#define ELS_TMPL_RD             0u
#define ELS_TMPL_WR             1u
#define ELS_TMPL_WRAP_RD        2u
#define ELS_TMPL_WRAP_WR        3u
#define ELS_TMPL_PAT_RD         4u
#define ELS_TMPL_DPD            5u
#define ELS_TMPL_HS             6u
#define ELS_TMPL_CFG(cs)        (8u + (cs))

/* RESET VALUES */
#define ELS_RST_CTRL            0x00000001u
#define ELS_RST_SCHED           0x00000610u
#define ELS_RST_CH              0x0000000Au
#define ELS_RST_CS_CFG          0x000A0A60u
#define ELS_RST_CS_TIMING       0x00202535u
#define ELS_RST_CS_WAKE_PULSE   100u
#define ELS_RST_CS_WAKE_TIME    50000u
#define ELS_RST_CS_DESKEW_LO    0x21084210u
#define ELS_RST_CS_DESKEW_HI    0x00000210u
#define ELS_RST_TRK_CFG         0x02080BB8u
#define ELS_RST_TRK_STARVE      0x01000100u
#define ELS_RST_TRK_ACQ         0x0210C00Eu
#define ELS_RST_TRK_ALLOW       0x0000004Du
#define ELS_RST_TRK_LOOP        0x000040F1u
#define ELS_RST_TRK_LIMIT       0x00030100u
#define ELS_RST_PWR_CTRL        0x00000400u
#define ELS_RST_PWR_STATUS      0x000000AAu

#endif
