/* Lenticular-GNSS register map for host software (byte addresses, 32-bit registers) */
#ifndef LNT_REGS_H
#define LNT_REGS_H

#define LNT_NUM_CHANNELS        24u
#define LNT_NUM_ENGINES         3u
#define LNT_NUM_SLOTS           8u
#define LNT_NUM_COUNTERS        16u
#define LNT_NUM_CODE_ENTRIES    64u
#define LNT_NUM_SEC_ENTRIES     64u
#define LNT_NUM_PROFILES        8u
#define LNT_HIST_BINS           16u
#define LNT_NUM_CORRELATORS     9u
#define LNT_NUM_RINGS           2u

/* Unit windows */
#define LNT_GLOBAL_BASE         0x00000u
#define LNT_SMP_BASE            0x01000u
#define LNT_CHCFG_BASE          0x02000u
#define LNT_CODE_BASE           0x03000u
#define LNT_DUMP_BASE           0x04000u
#define LNT_DISC_BASE           0x05000u
#define LNT_LOOP_BASE           0x06000u
#define LNT_SEQ_BASE            0x07000u
#define LNT_MEAS_BASE           0x08000u
#define LNT_ACQ_BASE            0x09000u
#define LNT_DMA_BASE            0x0A000u
#define LNT_NCO_BASE            0x10000u
#define LNT_CODE_RAM_BASE       0x40000u
#define LNT_SEC_RAM_BASE        0x80000u

#define LNT_CODE_RAM_WORDS      65536u
#define LNT_SEC_RAM_WORDS       4096u

/* Global registers (lnt_regs) */
#define LNT_ID                  (LNT_GLOBAL_BASE + 0x000u)
#define LNT_VERSION             (LNT_GLOBAL_BASE + 0x004u)
#define LNT_CAPS                (LNT_GLOBAL_BASE + 0x008u)
#define LNT_CTRL                (LNT_GLOBAL_BASE + 0x010u)
#define LNT_STATUS              (LNT_GLOBAL_BASE + 0x014u)
#define LNT_SCRATCH             (LNT_GLOBAL_BASE + 0x018u)
#define LNT_IRQ_STATUS          (LNT_GLOBAL_BASE + 0x020u)
#define LNT_IRQ_ENABLE          (LNT_GLOBAL_BASE + 0x024u)
#define LNT_IRQ_PENDING         (LNT_GLOBAL_BASE + 0x028u)
#define LNT_COUNTER(n)          (LNT_GLOBAL_BASE + 0x100u + 4u * (n))

#define LNT_ID_VALUE            0x4C4E5447u
#define LNT_VERSION_VALUE       0x00010000u
#define LNT_CAPS_VALUE          0x00008318u

#define LNT_CAPS_CHANNELS_SHIFT 0
#define LNT_CAPS_CHANNELS_MASK  0xFFu
#define LNT_CAPS_ENGINES_SHIFT  8
#define LNT_CAPS_ENGINES_MASK   0xFu
#define LNT_CAPS_SLOTS_SHIFT    12
#define LNT_CAPS_SLOTS_MASK     0xFu

#define LNT_CTRL_TRACK_EN       (1u << 0)
#define LNT_CTRL_ACQ_EN         (1u << 1)
#define LNT_CTRL_DMA_EN         (1u << 2)

#define LNT_STATUS_SMP_READY    (1u << 0)
#define LNT_STATUS_SMP_FLUSHING (1u << 1)

/* Counter indices; the matching IRQ status bit has the same number */
#define LNT_CNT_FIFO_OVERFLOW   0u
#define LNT_CNT_SAMPLE_GAP      1u
#define LNT_CNT_CHIP_UNDERRUN   2u
#define LNT_CNT_PSUM_OVERFLOW   3u
#define LNT_CNT_DUMPQ_OVERFLOW  4u
#define LNT_CNT_LATE_UPDATE     5u
#define LNT_CNT_STALE_DROP      6u
#define LNT_CNT_MEAS_OVERRUN    7u
#define LNT_CNT_RECFIFO_OVERFLOW 8u
#define LNT_CNT_MEAS_RING_FULL  9u
#define LNT_CNT_SYM_RING_FULL   10u
#define LNT_CNT_DMA_RESP_ERR    11u
#define LNT_CNT_BLANKED         12u
#define LNT_CNT_REG_REFUSED     13u
#define LNT_CNT_ACQ_REFUSED     14u
#define LNT_CNT_RESERVED15      15u

/* Counters saturate here */
#define LNT_COUNTER_MAX         0xFFFFFFFFu

/* IRQ bits 0..14 follow the counters; the rest are events */
#define LNT_IRQ_COUNTER(n)      (1u << (n))
#define LNT_IRQ_HIST_READY      (1u << 16)
#define LNT_IRQ_TIME_MARK       (1u << 17)
#define LNT_IRQ_MEAS_EPOCH      (1u << 18)
#define LNT_IRQ_CHAN_EVENT      (1u << 19)
#define LNT_IRQ_ACQ_DONE        (1u << 20)
#define LNT_IRQ_MEAS_RING_THR   (1u << 21)
#define LNT_IRQ_SYM_RING_THR    (1u << 22)

#define LNT_IRQ_COUNTER_BITS    0x00007FFFu
#define LNT_IRQ_EVENT_BITS      0x007F0000u
#define LNT_IRQ_ALL_BITS        (LNT_IRQ_COUNTER_BITS | LNT_IRQ_EVENT_BITS)

/* Sample input (lnt_smp_in) */
#define LNT_SMP_CFG             (LNT_SMP_BASE + 0x000u)
#define LNT_SMP_BLANK           (LNT_SMP_BASE + 0x004u)
#define LNT_SMP_HIST_CFG        (LNT_SMP_BASE + 0x008u)
#define LNT_SMP_HIST_SEQ        (LNT_SMP_BASE + 0x00Cu)
#define LNT_SMP_DC_EST          (LNT_SMP_BASE + 0x010u)
#define LNT_SMP_STATUS          (LNT_SMP_BASE + 0x014u)
#define LNT_SMP_INDEX_LO        (LNT_SMP_BASE + 0x018u)
#define LNT_SMP_INDEX_HI        (LNT_SMP_BASE + 0x01Cu)
#define LNT_SMP_TMARK_LO        (LNT_SMP_BASE + 0x020u)
#define LNT_SMP_TMARK_HI        (LNT_SMP_BASE + 0x024u)
#define LNT_SMP_TMARK_CTRL      (LNT_SMP_BASE + 0x028u)
#define LNT_SMP_HIST_BIN(n)     (LNT_SMP_BASE + 0x040u + 4u * (n))

#define LNT_SMP_CFG_BITS_SHIFT      0
#define LNT_SMP_CFG_BITS_MASK       0xFu
#define LNT_SMP_CFG_SIGN_MAG        (1u << 4)
#define LNT_SMP_CFG_DC_EN           (1u << 5)
#define LNT_SMP_CFG_BLANK_EN        (1u << 6)
#define LNT_SMP_CFG_DC_SHIFT_SHIFT  8
#define LNT_SMP_CFG_DC_SHIFT_MASK   0x1Fu
#define LNT_SMP_BLANK_THRESH_SHIFT  0
#define LNT_SMP_BLANK_THRESH_MASK   0xFFu
#define LNT_SMP_BLANK_HOLD_SHIFT    16
#define LNT_SMP_BLANK_HOLD_MASK     0xFFFFu
#define LNT_SMP_HIST_WINDOW_SHIFT   0
#define LNT_SMP_HIST_WINDOW_MASK    0x1Fu
#define LNT_SMP_HIST_EN             (1u << 8)
#define LNT_SMP_TMARK_ARM           (1u << 0)
#define LNT_SMP_TMARK_BUSY          (1u << 1)
#define LNT_SMP_TMARK_ARMED         (1u << 2)

/* Full-name aliases */
#define LNT_SMP_HIST_CFG_WINDOW_SHIFT   LNT_SMP_HIST_WINDOW_SHIFT
#define LNT_SMP_HIST_CFG_WINDOW_MASK    LNT_SMP_HIST_WINDOW_MASK
#define LNT_SMP_HIST_CFG_HIST_EN        LNT_SMP_HIST_EN
#define LNT_SMP_TMARK_CTRL_ARM          LNT_SMP_TMARK_ARM
#define LNT_SMP_TMARK_CTRL_BUSY         LNT_SMP_TMARK_BUSY
#define LNT_SMP_TMARK_CTRL_ARMED        LNT_SMP_TMARK_ARMED

#define LNT_SMP_DC_EST_I_SHIFT  0
#define LNT_SMP_DC_EST_I_MASK   0xFFFFu
#define LNT_SMP_DC_EST_Q_SHIFT  16
#define LNT_SMP_DC_EST_Q_MASK   0xFFFFu
#define LNT_SMP_STATUS_READY    (1u << 0)
#define LNT_SMP_STATUS_FLUSHING (1u << 1)
#define LNT_SMP_INDEX_HI_MASK   0xFFFFu
#define LNT_SMP_TMARK_HI_MASK   0xFFFFu

/* Accepted ranges */
#define LNT_SMP_CFG_BITS_MIN        2u
#define LNT_SMP_CFG_BITS_MAX        8u
#define LNT_SMP_CFG_DC_SHIFT_MIN    4u
#define LNT_SMP_CFG_DC_SHIFT_MAX    20u
#define LNT_SMP_HIST_CFG_WINDOW_MIN 4u
#define LNT_SMP_HIST_CFG_WINDOW_MAX 24u

/* Reset values */
#define LNT_SMP_CFG_RESET       0x00000C08u
#define LNT_SMP_BLANK_RESET     0x000000FFu
#define LNT_SMP_HIST_CFG_RESET  0x00000010u

/* Channel configuration (lnt_regs), 32 bytes a channel */
#define LNT_CH_STRIDE           0x20u
#define LNT_CH_MODE(c)          (LNT_CHCFG_BASE + LNT_CH_STRIDE * (c) + 0x00u)
#define LNT_CH_SPACING(c)       (LNT_CHCFG_BASE + LNT_CH_STRIDE * (c) + 0x04u)
#define LNT_CH_CODES(c)         (LNT_CHCFG_BASE + LNT_CH_STRIDE * (c) + 0x08u)
#define LNT_CH_PROFILE(c)       (LNT_CHCFG_BASE + LNT_CH_STRIDE * (c) + 0x0Cu)
#define LNT_CH_TAG(c)           (LNT_CHCFG_BASE + LNT_CH_STRIDE * (c) + 0x10u)

#define LNT_MODE_OFF            0u
#define LNT_MODE_B1I_LEGACY     1u
#define LNT_MODE_B1I_BPSK_LIKE  2u
#define LNT_MODE_B1C_PILOT      3u
#define LNT_MODE_B1C_DATA_PILOT 4u
#define LNT_MODE_JOINT          5u

#define LNT_CH_MODE_MODE_SHIFT      0
#define LNT_CH_MODE_MODE_MASK       0x7u
#define LNT_CH_MODE_EPOCHS_SHIFT    8
#define LNT_CH_MODE_EPOCHS_MASK     0x1Fu
#define LNT_CH_MODE_DUMP_REC_EN     (1u << 16)
#define LNT_CH_MODE_SYM_EN          (1u << 17)
#define LNT_CH_SPACING_B1I_SHIFT    0
#define LNT_CH_SPACING_B1I_MASK     0x1Fu
#define LNT_CH_SPACING_B1C_SHIFT    8
#define LNT_CH_SPACING_B1C_MASK     0x1Fu
#define LNT_CH_CODES_B1I_SHIFT      0
#define LNT_CH_CODES_PILOT_SHIFT    8
#define LNT_CH_CODES_DATA_SHIFT     16
#define LNT_CH_CODES_SEC_SHIFT      24
#define LNT_CH_CODES_ENTRY_MASK     0x3Fu
#define LNT_CH_PROFILE_PULLIN_SHIFT 0
#define LNT_CH_PROFILE_LOCK_SHIFT   4
#define LNT_CH_PROFILE_COH_SHIFT    8
#define LNT_CH_PROFILE_FREQ_SHIFT   12
#define LNT_CH_PROFILE_MASK         0x7u
#define LNT_CH_TAG_MASK             0xFFu

/* Full-name alias */
#define LNT_CH_PROFILE_COHERENT_SHIFT   LNT_CH_PROFILE_COH_SHIFT

/* Accepted ranges. In modes 1, 2 and 5 EPOCHS must also divide 20. */
#define LNT_CH_MODE_MODE_MAX    5u
#define LNT_CH_MODE_EPOCHS_MIN  1u
#define LNT_CH_MODE_EPOCHS_MAX  20u
#define LNT_CH_SPACING_B1I_MIN  1u
#define LNT_CH_SPACING_B1I_MAX  24u
#define LNT_CH_SPACING_B1C_MIN  1u
#define LNT_CH_SPACING_B1C_MAX  8u

/* Reset values */
#define LNT_CH_MODE_RESET       0x00000100u
#define LNT_CH_SPACING_RESET    0x00000408u

/* Code memory (lnt_code_mem) */
#define LNT_CODE_ENTRY_BASE(e)  (LNT_CODE_BASE + 0x000u + 8u * (e))
#define LNT_CODE_ENTRY_LEN(e)   (LNT_CODE_BASE + 0x004u + 8u * (e))
#define LNT_SEC_ENTRY_BASE(e)   (LNT_CODE_BASE + 0x200u + 8u * (e))
#define LNT_SEC_ENTRY_LEN(e)    (LNT_CODE_BASE + 0x204u + 8u * (e))
#define LNT_CODE_STATUS         (LNT_CODE_BASE + 0x400u)
#define LNT_CODE_RAM(w)         (LNT_CODE_RAM_BASE + 4u * (w))
#define LNT_SEC_RAM(w)          (LNT_SEC_RAM_BASE + 4u * (w))

#define LNT_CODE_ENTRY_BASE_MASK        0xFFFFu
#define LNT_CODE_ENTRY_LEN_MASK         0x3FFFu
#define LNT_SEC_ENTRY_BASE_MASK         0xFFFu
#define LNT_SEC_ENTRY_LEN_MASK          0x7FFu
#define LNT_CODE_STATUS_ACQ_READING     (1u << 0)
#define LNT_CODE_STATUS_HOST_WAITING    (1u << 1)

/* Entry lengths in chips */
#define LNT_CODE_ENTRY_LEN_UNUSED   0u
#define LNT_CODE_ENTRY_LEN_B1I      2046u
#define LNT_CODE_ENTRY_LEN_B1C      10230u
#define LNT_SEC_ENTRY_LEN_UNUSED    0u
#define LNT_SEC_ENTRY_LEN_PILOT     1800u

/* SRAM words taken by one code, 32 chips a word */
#define LNT_CODE_WORDS_B1I      64u
#define LNT_CODE_WORDS_B1C      320u
#define LNT_SEC_WORDS_PILOT     57u

/* Integrate and dump (lnt_dump) */
#define LNT_DUMP_NH_CODE        (LNT_DUMP_BASE + 0x000u)
#define LNT_DUMP_QUEUE_LEVEL    (LNT_DUMP_BASE + 0x004u)
#define LNT_DUMP_SEC_PHASE(c)   (LNT_DUMP_BASE + 0x100u + 4u * (c))
#define LNT_DUMP_NH_PHASE(c)    (LNT_DUMP_BASE + 0x200u + 4u * (c))
#define LNT_DUMP_PHASE_VALID    (1u << 31)

#define LNT_DUMP_NH_CODE_MASK           0x000FFFFFu
#define LNT_DUMP_QUEUE_LEVEL_MASK       0x3Fu
#define LNT_DUMP_SEC_PHASE_OFFSET_SHIFT 0
#define LNT_DUMP_SEC_PHASE_OFFSET_MASK  0x7FFu
#define LNT_DUMP_SEC_PHASE_VALID        LNT_DUMP_PHASE_VALID
#define LNT_DUMP_NH_PHASE_OFFSET_SHIFT  0
#define LNT_DUMP_NH_PHASE_OFFSET_MASK   0x1Fu
#define LNT_DUMP_NH_PHASE_VALID         LNT_DUMP_PHASE_VALID

/* NH code and dump queue sizes */
#define LNT_NH_CHIPS            20u
#define LNT_DUMP_QUEUE_DEPTH    32u

/* Reset value, the B1I D1 NH code with chip k in bit k */
#define LNT_DUMP_NH_CODE_RESET  0x00072B20u

/* Discriminators (lnt_disc) */
#define LNT_DISC_CN0_SCALE      (LNT_DISC_BASE + 0x000u)
#define LNT_DISC_LOCK_FILTER    (LNT_DISC_BASE + 0x004u)

/* CN0_SCALE is signed, in 1/256 dB */
#define LNT_DISC_CN0_SCALE_MASK             0xFFFFu
#define LNT_DISC_LOCK_FILTER_SHIFT_SHIFT    0
#define LNT_DISC_LOCK_FILTER_SHIFT_MASK     0xFu
#define LNT_DISC_LOCK_FILTER_SHIFT_MIN      1u
#define LNT_DISC_LOCK_FILTER_SHIFT_MAX      10u
#define LNT_DISC_LOCK_FILTER_RESET          0x00000004u

/* Loop filters (lnt_loop), 64 bytes a profile */
#define LNT_PROFILE_STRIDE      0x40u
#define LNT_PROF_PLL_K1(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x00u)
#define LNT_PROF_PLL_K2(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x04u)
#define LNT_PROF_PLL_K3(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x08u)
#define LNT_PROF_FLL_K1(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x0Cu)
#define LNT_PROF_FLL_K2(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x10u)
#define LNT_PROF_DLL_K1(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x14u)
#define LNT_PROF_DLL_K2(p)      (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x18u)
#define LNT_PROF_SC_K1(p)       (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x1Cu)
#define LNT_PROF_SC_K2(p)       (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x20u)
#define LNT_PROF_PULLIN_AVG(p)  (LNT_LOOP_BASE + LNT_PROFILE_STRIDE * (p) + 0x24u)
#define LNT_LOOP_F_SC           (LNT_LOOP_BASE + 0x400u)
#define LNT_LOOP_F_TICK         (LNT_LOOP_BASE + 0x404u)

/* Loop coefficient, signed mantissa and shift */
#define LNT_PROF_COEF_SHIFT_SHIFT       0
#define LNT_PROF_COEF_SHIFT_MASK        0x3Fu
#define LNT_PROF_COEF_MANTISSA_SHIFT    8
#define LNT_PROF_COEF_MANTISSA_MASK     0x00FFFFFFu
#define LNT_PROF_COEF_MANTISSA_MIN      (-8388608)
#define LNT_PROF_COEF_MANTISSA_MAX      8388607
#define LNT_PROF_COEF(mantissa, shift) \
    ((((unsigned int)(mantissa) & LNT_PROF_COEF_MANTISSA_MASK) << LNT_PROF_COEF_MANTISSA_SHIFT) | \
     ((unsigned int)(shift) & LNT_PROF_COEF_SHIFT_MASK))

#define LNT_PROF_PULLIN_AVG_LOG2_SHIFT  0
#define LNT_PROF_PULLIN_AVG_LOG2_MASK   0x7u
#define LNT_PROF_PULLIN_AVG_FLL_LONG    (1u << 8)
#define LNT_PROF_PULLIN_AVG_ROUNDS_SHIFT 12
#define LNT_PROF_PULLIN_AVG_ROUNDS_MASK 0x3u
#define LNT_PROF_PULLIN_AVG_RESET       0x00001004u

/* Reset frequency words (14.322 MHz and 2.046 MHz) */
#define LNT_LOOP_F_SC_RESET     0x5BA92A30u
#define LNT_LOOP_F_TICK_RESET   0x0D182A99u

/* round(2^32 / n) for the frequency-plan ratios 110, 770 and 763 */
#define LNT_LOOP_RECIP_110      39045157u
#define LNT_LOOP_RECIP_770      5577880u
#define LNT_LOOP_RECIP_763      5629053u

/* Channel sequencer (lnt_chan_seq) */
#define LNT_SEQ_PLL_LOCK_THR    (LNT_SEQ_BASE + 0x000u)
#define LNT_SEQ_CODE_LOCK_THR   (LNT_SEQ_BASE + 0x004u)
#define LNT_SEQ_SC_LOCK_THR     (LNT_SEQ_BASE + 0x008u)
#define LNT_SEQ_DWELL_PULLIN    (LNT_SEQ_BASE + 0x00Cu)
#define LNT_SEQ_DWELL_PLL       (LNT_SEQ_BASE + 0x010u)
#define LNT_SEQ_DWELL_SC        (LNT_SEQ_BASE + 0x014u)
#define LNT_SEQ_AMBIG_EPOCHS    (LNT_SEQ_BASE + 0x018u)
#define LNT_SEQ_FALLBACK_DWELL  (LNT_SEQ_BASE + 0x01Cu)
#define LNT_SEQ_RETRY_LIMIT     (LNT_SEQ_BASE + 0x020u)
#define LNT_SEQ_LOSS_COUNT      (LNT_SEQ_BASE + 0x024u)
#define LNT_SEQ_DWELL_FLL       (LNT_SEQ_BASE + 0x028u)
#define LNT_SEQ_EVENT_SUMMARY   (LNT_SEQ_BASE + 0x040u)
#define LNT_SEQ_CH_CMD(c)       (LNT_SEQ_BASE + 0x100u + 0x10u * (c))
#define LNT_SEQ_CH_STATE(c)     (LNT_SEQ_BASE + 0x104u + 0x10u * (c))
#define LNT_SEQ_CH_EVENT(c)     (LNT_SEQ_BASE + 0x108u + 0x10u * (c))
#define LNT_SEQ_CH_EVENT_EN(c)  (LNT_SEQ_BASE + 0x10Cu + 0x10u * (c))

#define LNT_STATE_IDLE          0u
#define LNT_STATE_HANDOFF       1u
#define LNT_STATE_PULL_IN       2u
#define LNT_STATE_PLL_LOCK      3u
#define LNT_STATE_SC_ENABLE     4u
#define LNT_STATE_AMBIGUITY     5u
#define LNT_STATE_COHERENT      6u
#define LNT_STATE_FALLBACK      7u
#define LNT_STATE_REACQ         8u

/* Lock thresholds. SC_LOCK_THR is compared with Jbar / (Pbar - Nbar), the
   in-phase B1I prompt power against the PLL prompt's signal power. */
#define LNT_SEQ_PLL_LOCK_THR_MASK   0xFFFFu
#define LNT_SEQ_CODE_LOCK_THR_MASK  0xFFFFu
#define LNT_SEQ_SC_LOCK_THR_MASK    0xFFFFu

/* Dwells and counts in epochs */
#define LNT_SEQ_DWELL_PULLIN_MASK   0xFFFFu
#define LNT_SEQ_DWELL_PLL_MASK      0xFFFFu
#define LNT_SEQ_DWELL_SC_MASK       0xFFFFu
#define LNT_SEQ_AMBIG_EPOCHS_MASK   0xFFFFu
#define LNT_SEQ_FALLBACK_DWELL_MASK 0xFFFFu
#define LNT_SEQ_LOSS_COUNT_MASK     0xFFFFu
#define LNT_SEQ_DWELL_FLL_MASK      0xFFFFu

#define LNT_SEQ_RETRY_LIMIT_SC_SHIFT    0
#define LNT_SEQ_RETRY_LIMIT_SC_MASK     0xFu
#define LNT_SEQ_RETRY_LIMIT_ACQ_SHIFT   8
#define LNT_SEQ_RETRY_LIMIT_ACQ_MASK    0xFu
#define LNT_SEQ_RETRY_LIMIT_ACQ_MIN     1u
#define LNT_SEQ_EVENT_SUMMARY_MASK      0x00FFFFFFu

/* Reset values */
#define LNT_SEQ_PLL_LOCK_THR_RESET      0x00004CCDu
#define LNT_SEQ_CODE_LOCK_THR_RESET     0x00001A00u
#define LNT_SEQ_SC_LOCK_THR_RESET       0x00004CCDu
#define LNT_SEQ_DWELL_PULLIN_RESET      120u
#define LNT_SEQ_DWELL_PLL_RESET         50u
#define LNT_SEQ_DWELL_SC_RESET          50u
#define LNT_SEQ_AMBIG_EPOCHS_RESET      50u
#define LNT_SEQ_FALLBACK_DWELL_RESET    1000u
#define LNT_SEQ_RETRY_LIMIT_RESET       0x00000303u
#define LNT_SEQ_LOSS_COUNT_RESET        20u
#define LNT_SEQ_DWELL_FLL_RESET         0u

/* Channel commands */
#define LNT_SEQ_CH_CMD_CMD_SHIFT    0
#define LNT_SEQ_CH_CMD_CMD_MASK     0xFu
#define LNT_CMD_ACQUIRE             1u
#define LNT_CMD_STOP                2u
#define LNT_CMD_MANUAL              3u
#define LNT_CMD_AUTO                4u

/* Channel state */
#define LNT_SEQ_CH_STATE_STATE_SHIFT        0
#define LNT_SEQ_CH_STATE_STATE_MASK         0xFu
#define LNT_SEQ_CH_STATE_PLL_LOCKED         (1u << 4)
#define LNT_SEQ_CH_STATE_CODE_LOCKED        (1u << 5)
#define LNT_SEQ_CH_STATE_SC_LOCKED          (1u << 6)
#define LNT_SEQ_CH_STATE_NH_VALID           (1u << 7)
#define LNT_SEQ_CH_STATE_SEC_VALID          (1u << 8)
#define LNT_SEQ_CH_STATE_PILOT_CONFIRMED    (1u << 9)
#define LNT_SEQ_CH_STATE_REQ_PENDING        (1u << 10)
#define LNT_SEQ_CH_STATE_MANUAL             (1u << 11)
#define LNT_SEQ_CH_STATE_SC_RETRIES_SHIFT   12
#define LNT_SEQ_CH_STATE_SC_RETRIES_MASK    0xFu
#define LNT_SEQ_CH_STATE_ACQ_TRIES_SHIFT    16
#define LNT_SEQ_CH_STATE_ACQ_TRIES_MASK     0xFu

/* Channel event and enable bits */
#define LNT_SEQ_CH_EVENT_STATE          (1u << 0)
#define LNT_SEQ_CH_EVENT_CODE_LOSS      (1u << 1)
#define LNT_SEQ_CH_EVENT_CARRIER_LOSS   (1u << 2)
#define LNT_SEQ_CH_EVENT_SC_LOSS        (1u << 3)
#define LNT_SEQ_CH_EVENT_BIT_SYNC       (1u << 4)
#define LNT_SEQ_CH_EVENT_PILOT          (1u << 5)
#define LNT_SEQ_CH_EVENT_ACQ_FAIL       (1u << 6)
#define LNT_SEQ_CH_EVENT_START_LATE     (1u << 7)
#define LNT_SEQ_CH_EVENT_MASK           0xFFu
#define LNT_SEQ_CH_EVENT_EN_MASK        0xFFu

/* Measurements (lnt_meas) */
#define LNT_MEAS_CFG            (LNT_MEAS_BASE + 0x000u)
#define LNT_MEAS_STATUS         (LNT_MEAS_BASE + 0x004u)
#define LNT_MEAS_EPOCHS         (LNT_MEAS_BASE + 0x008u)

#define LNT_MEAS_CFG_EN         (1u << 0)
#define LNT_MEAS_STATUS_BUSY    (1u << 0)

/* Acquisition (lnt_acq) */
#define LNT_ACQ_CENTER          (LNT_ACQ_BASE + 0x000u)
#define LNT_ACQ_CODE            (LNT_ACQ_BASE + 0x004u)
#define LNT_ACQ_DOPP_START      (LNT_ACQ_BASE + 0x008u)
#define LNT_ACQ_DOPP_STEP       (LNT_ACQ_BASE + 0x00Cu)
#define LNT_ACQ_GRID            (LNT_ACQ_BASE + 0x010u)
#define LNT_ACQ_RATIO           (LNT_ACQ_BASE + 0x014u)
#define LNT_ACQ_TAG             (LNT_ACQ_BASE + 0x018u)
#define LNT_ACQ_PUSH            (LNT_ACQ_BASE + 0x01Cu)
#define LNT_ACQ_STATUS          (LNT_ACQ_BASE + 0x020u)
#define LNT_ACQ_RES_STATUS      (LNT_ACQ_BASE + 0x040u)
#define LNT_ACQ_RES_PEAK        (LNT_ACQ_BASE + 0x044u)
#define LNT_ACQ_RES_SECOND      (LNT_ACQ_BASE + 0x048u)
#define LNT_ACQ_RES_CODE_PHASE  (LNT_ACQ_BASE + 0x04Cu)
#define LNT_ACQ_RES_DOPPLER     (LNT_ACQ_BASE + 0x050u)
#define LNT_ACQ_RES_INDEX_LO    (LNT_ACQ_BASE + 0x054u)
#define LNT_ACQ_RES_INDEX_HI    (LNT_ACQ_BASE + 0x058u)
#define LNT_ACQ_RES_POP         (LNT_ACQ_BASE + 0x05Cu)

/* Request registers */
#define LNT_ACQ_CODE_ENTRY_SHIFT    0
#define LNT_ACQ_CODE_ENTRY_MASK     0x3Fu
#define LNT_ACQ_CODE_BOC            (1u << 8)
#define LNT_ACQ_DOPP_STEP_MASK      0xFFFFu
#define LNT_ACQ_GRID_BINS_SHIFT     0
#define LNT_ACQ_GRID_BINS_MASK      0xFFu
#define LNT_ACQ_GRID_BINS_MIN       1u
#define LNT_ACQ_GRID_COH_SHIFT      8
#define LNT_ACQ_GRID_COH_MASK       0x3u
#define LNT_ACQ_RATIO_MASK          0xFFFFu
#define LNT_ACQ_TAG_MASK            0xFFu
#define LNT_ACQ_PUSH_GO             (1u << 0)

/* Largest DOPP_STEP for COH 0 to 3 */
#define LNT_ACQ_DOPP_STEP_MAX_COH0  53687u
#define LNT_ACQ_DOPP_STEP_MAX_COH1  26843u
#define LNT_ACQ_DOPP_STEP_MAX_COH2  17895u
#define LNT_ACQ_DOPP_STEP_MAX_COH3  13421u

/* Queue and result status */
#define LNT_ACQ_STATUS_QUEUED_SHIFT     0
#define LNT_ACQ_STATUS_QUEUED_MASK      0x7u
#define LNT_ACQ_STATUS_BUSY             (1u << 3)
#define LNT_ACQ_STATUS_RESULTS_SHIFT    4
#define LNT_ACQ_STATUS_RESULTS_MASK     0x7u
#define LNT_ACQ_STATUS_HOST_SHIFT       8
#define LNT_ACQ_STATUS_HOST_MASK        0x7u
#define LNT_ACQ_RES_STATUS_VALID        (1u << 0)
#define LNT_ACQ_RES_STATUS_DETECTED     (1u << 1)
#define LNT_ACQ_RES_STATUS_TAG_SHIFT    8
#define LNT_ACQ_RES_STATUS_TAG_MASK     0xFFu
#define LNT_ACQ_RES_STATUS_BIN_SHIFT    16
#define LNT_ACQ_RES_STATUS_BIN_MASK     0xFFu
#define LNT_ACQ_RES_CODE_PHASE_MASK     0xFFFFu
#define LNT_ACQ_RES_INDEX_HI_MASK       0xFFFFu
#define LNT_ACQ_RES_POP_GO              (1u << 0)

/* Queue and FIFO depths */
#define LNT_ACQ_QUEUE_DEPTH     4u
#define LNT_ACQ_HOST_LIMIT      4u
#define LNT_ACQ_RESULT_DEPTH    4u

/* Reset values */
#define LNT_ACQ_GRID_RESET      0x00000001u
#define LNT_ACQ_RATIO_RESET     0x00000180u

/* DMA (lnt_dma); ring 0 holds measurements, ring 1 symbols and dump records */
#define LNT_DMA_RING_STRIDE     0x40u
#define LNT_DMA_BASE_LO(r)      (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x00u)
#define LNT_DMA_BASE_HI(r)      (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x04u)
#define LNT_DMA_SIZE(r)         (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x08u)
#define LNT_DMA_WPTR(r)         (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x0Cu)
#define LNT_DMA_RPTR(r)         (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x10u)
#define LNT_DMA_RING_CTRL(r)    (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x14u)
#define LNT_DMA_RING_STATUS(r)  (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x18u)
#define LNT_DMA_RING_THRESH(r)  (LNT_DMA_BASE + LNT_DMA_RING_STRIDE * (r) + 0x1Cu)
#define LNT_DMA_AXI_CFG         (LNT_DMA_BASE + 0x100u)
#define LNT_DMA_FIFO_PEAK       (LNT_DMA_BASE + 0x104u)
#define LNT_DMA_RING_MEAS       0u
#define LNT_DMA_RING_SYM        1u

/* Ring registers, sizes and pointers in 64-bit words */
#define LNT_DMA_BASE_LO_ALIGN_MASK  0x7u
#define LNT_DMA_BASE_HI_MASK        0xFFu
#define LNT_DMA_SIZE_MASK           0x00FFFFFFu
#define LNT_DMA_SIZE_MIN            16u
#define LNT_DMA_WPTR_MASK           0x00FFFFFFu
#define LNT_DMA_RPTR_MASK           0x00FFFFFFu
#define LNT_DMA_RING_CTRL_EN        (1u << 0)
#define LNT_DMA_RING_STATUS_ERR     (1u << 0)
#define LNT_DMA_RING_STATUS_FULL    (1u << 1)
#define LNT_DMA_RING_STATUS_BUSY    (1u << 2)
#define LNT_DMA_RING_THRESH_MASK    0x00FFFFFFu

/* AXI settings, MAX_LEN is the burst length minus one */
#define LNT_DMA_AXI_CFG_AWCACHE_SHIFT   0
#define LNT_DMA_AXI_CFG_AWCACHE_MASK    0xFu
#define LNT_DMA_AXI_CFG_AWPROT_SHIFT    4
#define LNT_DMA_AXI_CFG_AWPROT_MASK     0x7u
#define LNT_DMA_AXI_CFG_MAX_LEN_SHIFT   8
#define LNT_DMA_AXI_CFG_MAX_LEN_MASK    0xFu

/* Record FIFO size and peak level in 64-bit words; a write restarts the peak */
#define LNT_DMA_RECFIFO_WORDS   1024u
#define LNT_DMA_FIFO_PEAK_MASK  0x7FFu

/* Reset values */
#define LNT_DMA_SIZE_RESET      0x00000010u
#define LNT_DMA_AXI_CFG_RESET   0x00000F03u

/* NCO (lnt_nco), 256 bytes a channel */
#define LNT_NCO_STRIDE          0x100u
#define LNT_NCO_REG(c, off)     (LNT_NCO_BASE + LNT_NCO_STRIDE * (c) + (off))
#define LNT_NCO_STG_B1C_PHASE   0x00u
#define LNT_NCO_STG_B1C_FREQ    0x04u
#define LNT_NCO_STG_B1I_PHASE   0x08u
#define LNT_NCO_STG_B1I_FREQ    0x0Cu
#define LNT_NCO_STG_CODE_FRAC   0x10u
#define LNT_NCO_STG_CODE_TICK   0x14u
#define LNT_NCO_STG_CODE_FREQ   0x18u
#define LNT_NCO_STG_EPOCH       0x1Cu
#define LNT_NCO_STG_START_LO    0x20u
#define LNT_NCO_STG_START_HI    0x24u
#define LNT_NCO_START           0x28u
#define LNT_NCO_STATUS          0x2Cu
#define LNT_NCO_SHD_B1C_FREQ    0x40u
#define LNT_NCO_SHD_B1I_FREQ    0x44u
#define LNT_NCO_SHD_CODE_FREQ   0x48u
#define LNT_NCO_SHD_SLEW_RATE   0x4Cu
#define LNT_NCO_SHD_SLEW_COUNT  0x50u
#define LNT_NCO_SHD_STEP        0x54u
#define LNT_NCO_COMMIT          0x5Cu
#define LNT_NCO_B1C_PHASE       0x80u
#define LNT_NCO_B1C_CYCLES      0x84u
#define LNT_NCO_B1C_FREQ        0x88u
#define LNT_NCO_B1I_PHASE       0x8Cu
#define LNT_NCO_B1I_CYCLES      0x90u
#define LNT_NCO_B1I_FREQ        0x94u
#define LNT_NCO_CODE_FRAC       0x98u
#define LNT_NCO_CODE_TICK       0x9Cu
#define LNT_NCO_CODE_FREQ       0xA0u
#define LNT_NCO_EPOCH           0xA4u

#define LNT_NCO_START_GO        1u
#define LNT_NCO_START_STOP      2u
#define LNT_NCO_STEP_B1C_HALF   (1u << 0)
#define LNT_NCO_STEP_B1I_HALF   (1u << 1)

#define LNT_NCO_SHD_STEP_B1C_HALF   LNT_NCO_STEP_B1C_HALF
#define LNT_NCO_SHD_STEP_B1I_HALF   LNT_NCO_STEP_B1I_HALF

/* Narrow staging and live fields */
#define LNT_NCO_STG_CODE_TICK_MASK  0x7FFFu
#define LNT_NCO_STG_EPOCH_MASK      0x7FFFu
#define LNT_NCO_STG_START_HI_MASK   0xFFFFu
#define LNT_NCO_SHD_SLEW_COUNT_MASK 0xFFFFu
#define LNT_NCO_CODE_TICK_MASK      0x7FFFu
#define LNT_NCO_EPOCH_MASK          0x7FFFu

/* Status */
#define LNT_NCO_STATUS_RUN_SHIFT        0
#define LNT_NCO_STATUS_RUN_MASK         0x3u
#define LNT_NCO_STATUS_START_LATE       (1u << 2)
#define LNT_NCO_STATUS_SLEWING          (1u << 3)
#define LNT_NCO_STATUS_PENDING_SHIFT    4
#define LNT_NCO_STATUS_PENDING_MASK     0x1Fu
#define LNT_NCO_STATUS_GEN_SHIFT        16
#define LNT_NCO_STATUS_GEN_MASK         0xFFu
#define LNT_NCO_RUN_STOPPED             0u
#define LNT_NCO_RUN_STARTING            1u
#define LNT_NCO_RUN_RUNNING             2u

/* Commit */
#define LNT_NCO_COMMIT_FIELDS_SHIFT 0
#define LNT_NCO_COMMIT_FIELDS_MASK  0x1Fu
#define LNT_NCO_COMMIT_GEN_SHIFT    8
#define LNT_NCO_COMMIT_GEN_MASK     0xFFu

/* Shadow field bits of FIELDS and PENDING */
#define LNT_NCO_FIELD_B1C_FREQ  (1u << 0)
#define LNT_NCO_FIELD_B1I_FREQ  (1u << 1)
#define LNT_NCO_FIELD_CODE_FREQ (1u << 2)
#define LNT_NCO_FIELD_SLEW      (1u << 3)
#define LNT_NCO_FIELD_STEP      (1u << 4)

/* Code period, epoch and frame lengths */
#define LNT_TICKS_B1I               2046u
#define LNT_TICKS_B1C               20460u
#define LNT_TICKS_PER_EPOCH         2046u
#define LNT_TICKS_PER_HALF_EPOCH    1023u
#define LNT_EPOCHS_PER_FRAME        18000u

/* A start sample this far past the index at the GO write is always met */
#define LNT_START_LEAD_SAMPLES  4096u

/* Correlators, in record order */
#define LNT_CORR_B1I_E          0u
#define LNT_CORR_B1I_P          1u
#define LNT_CORR_B1I_L          2u
#define LNT_CORR_PILOT_P        3u
#define LNT_CORR_PILOT_E        4u
#define LNT_CORR_PILOT_L        5u
#define LNT_CORR_BOC6_P         6u
#define LNT_CORR_DATA_P         7u
#define LNT_CORR_NOISE          8u

/* Records are built of 64-bit words, word k at byte offset 8k. Shifts count from
   bit 0 of the 64-bit word, so fields at bit 32 and above need a 64-bit type. */
#define LNT_REC_WORD_BYTES      8u
#define LNT_REC_TYPE_MEAS       1u
#define LNT_REC_TYPE_SYM        2u
#define LNT_REC_TYPE_DUMP       3u
#define LNT_REC_MEAS_WORDS      7u
#define LNT_REC_SYM_WORDS       2u
#define LNT_REC_DUMP_WORDS      12u

/* Header, word 0 of every record */
#define LNT_REC_HEADER_WORD         0u
#define LNT_REC_HDR_TYPE_SHIFT      0
#define LNT_REC_HDR_TYPE_MASK       0x3u
#define LNT_REC_HDR_CHANNEL_SHIFT   2
#define LNT_REC_HDR_CHANNEL_MASK    0x1Fu
#define LNT_REC_HDR_GEN_SHIFT       7
#define LNT_REC_HDR_GEN_MASK        0xFFu
#define LNT_REC_HDR_EPOCH_SHIFT     15
#define LNT_REC_HDR_EPOCH_MASK      0x7FFFu

/* Measurement record, word 0 */
#define LNT_REC_MEAS_MODE_SHIFT         30
#define LNT_REC_MEAS_MODE_MASK          0x7u
#define LNT_REC_MEAS_STATE_SHIFT        33
#define LNT_REC_MEAS_STATE_MASK         0xFu
#define LNT_REC_MEAS_TAG_SHIFT          37
#define LNT_REC_MEAS_TAG_MASK           0xFFu
#define LNT_REC_MEAS_GAP_SHIFT          45
#define LNT_REC_MEAS_COMB_VALID_SHIFT   46
#define LNT_REC_MEAS_PLL_LOCKED_SHIFT   47
#define LNT_REC_MEAS_CODE_LOCKED_SHIFT  48
#define LNT_REC_MEAS_SC_LOCKED_SHIFT    49

/* Measurement record, words 1 to 6 */
#define LNT_REC_MEAS_INDEX_WORD         1u
#define LNT_REC_MEAS_INDEX_LO_SHIFT     0
#define LNT_REC_MEAS_INDEX_LO_MASK      0xFFFFFFFFu
#define LNT_REC_MEAS_INDEX_HI_SHIFT     32
#define LNT_REC_MEAS_INDEX_HI_MASK      0xFFFFu
#define LNT_REC_MEAS_CN0_SHIFT          48
#define LNT_REC_MEAS_CN0_MASK           0xFFFFu
#define LNT_REC_MEAS_CODE_WORD          2u
#define LNT_REC_MEAS_FRAC_SHIFT         0
#define LNT_REC_MEAS_FRAC_MASK          0xFFFFFFFFu
#define LNT_REC_MEAS_TICK_SHIFT         32
#define LNT_REC_MEAS_TICK_MASK          0x7FFFu
#define LNT_REC_MEAS_B1C_WORD           3u
#define LNT_REC_MEAS_B1I_WORD           4u
#define LNT_REC_MEAS_PHASE_SHIFT        0
#define LNT_REC_MEAS_PHASE_MASK         0xFFFFFFFFu
#define LNT_REC_MEAS_CYCLES_SHIFT       32
#define LNT_REC_MEAS_CYCLES_MASK        0xFFFFFFFFu
#define LNT_REC_MEAS_DELAY_WORD         5u
#define LNT_REC_MEAS_DELAY_FRAC_SHIFT   0
#define LNT_REC_MEAS_DELAY_FRAC_MASK    0xFFFFFFFFu
#define LNT_REC_MEAS_DELAY_INT_SHIFT    32
#define LNT_REC_MEAS_DELAY_INT_MASK     0x1FFFFFFFu
#define LNT_REC_MEAS_FREQ_WORD          6u
#define LNT_REC_MEAS_W_C_SHIFT          0
#define LNT_REC_MEAS_W_I_SHIFT          32
#define LNT_REC_MEAS_FREQ_MASK          0xFFFFFFFFu

/* The combined delay wraps at one frame, 18000 epochs of 28644 T_s */
#define LNT_REC_MEAS_DELAY_MODULUS  515592000u

/* Symbol record */
#define LNT_REC_SYM_KIND_SHIFT  30
#define LNT_REC_SYM_KIND_B1I    0u
#define LNT_REC_SYM_KIND_B1C    1u
#define LNT_REC_SYM_TAG_SHIFT   31
#define LNT_REC_SYM_TAG_MASK    0xFFu
#define LNT_REC_SYM_SUM_WORD    1u
#define LNT_REC_SYM_RE_SHIFT    0
#define LNT_REC_SYM_IM_SHIFT    32
#define LNT_REC_SYM_SUM_MASK    0xFFFFFFFFu

/* Dump record, word 0 */
#define LNT_REC_DUMP_EPOCHS_SHIFT       30
#define LNT_REC_DUMP_EPOCHS_MASK        0x1Fu
#define LNT_REC_DUMP_STEP_B1C_SHIFT     35
#define LNT_REC_DUMP_STEP_B1I_SHIFT     36
#define LNT_REC_DUMP_FIRST_SHIFT        37
#define LNT_REC_DUMP_UNDERRUN_SHIFT     38
#define LNT_REC_DUMP_LOST_SHIFT         39
#define LNT_REC_DUMP_SLEW_COUNT_SHIFT   40
#define LNT_REC_DUMP_SLEW_COUNT_MASK    0xFFFFu

/* Dump record, words 1 to 11 */
#define LNT_REC_DUMP_CARRIER_WORD       1u
#define LNT_REC_DUMP_W_C_SHIFT          0
#define LNT_REC_DUMP_W_I_SHIFT          32
#define LNT_REC_DUMP_CODE_WORD          2u
#define LNT_REC_DUMP_W_K_SHIFT          0
#define LNT_REC_DUMP_SLEW_RATE_SHIFT    32
#define LNT_REC_DUMP_SUM_WORD(k)        (3u + (k))
#define LNT_REC_DUMP_RE_SHIFT           0
#define LNT_REC_DUMP_IM_SHIFT           32
#define LNT_REC_DUMP_VALUE_MASK         0xFFFFFFFFu

#endif
