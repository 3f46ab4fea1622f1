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

#define LNT_CAPS_CHANNELS_SHIFT 0
#define LNT_CAPS_ENGINES_SHIFT  8
#define LNT_CAPS_SLOTS_SHIFT    12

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

/* IRQ bits 0..14 follow the counters; the rest are events */
#define LNT_IRQ_COUNTER(n)      (1u << (n))
#define LNT_IRQ_HIST_READY      (1u << 16)
#define LNT_IRQ_TIME_MARK       (1u << 17)
#define LNT_IRQ_MEAS_EPOCH      (1u << 18)
#define LNT_IRQ_CHAN_EVENT      (1u << 19)
#define LNT_IRQ_ACQ_DONE        (1u << 20)
#define LNT_IRQ_MEAS_RING_THR   (1u << 21)
#define LNT_IRQ_SYM_RING_THR    (1u << 22)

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
#define LNT_CH_PROFILE_MASK         0x7u
#define LNT_CH_TAG_MASK             0xFFu

/* Code memory (lnt_code_mem) */
#define LNT_CODE_ENTRY_BASE(e)  (LNT_CODE_BASE + 0x000u + 8u * (e))
#define LNT_CODE_ENTRY_LEN(e)   (LNT_CODE_BASE + 0x004u + 8u * (e))
#define LNT_SEC_ENTRY_BASE(e)   (LNT_CODE_BASE + 0x200u + 8u * (e))
#define LNT_SEC_ENTRY_LEN(e)    (LNT_CODE_BASE + 0x204u + 8u * (e))
#define LNT_CODE_STATUS         (LNT_CODE_BASE + 0x400u)
#define LNT_CODE_RAM(w)         (LNT_CODE_RAM_BASE + 4u * (w))
#define LNT_SEC_RAM(w)          (LNT_SEC_RAM_BASE + 4u * (w))

/* Integrate and dump (lnt_dump) */
#define LNT_DUMP_NH_CODE        (LNT_DUMP_BASE + 0x000u)
#define LNT_DUMP_QUEUE_LEVEL    (LNT_DUMP_BASE + 0x004u)
#define LNT_DUMP_SEC_PHASE(c)   (LNT_DUMP_BASE + 0x100u + 4u * (c))
#define LNT_DUMP_NH_PHASE(c)    (LNT_DUMP_BASE + 0x200u + 4u * (c))
#define LNT_DUMP_PHASE_VALID    (1u << 31)

/* Discriminators (lnt_disc) */
#define LNT_DISC_CN0_SCALE      (LNT_DISC_BASE + 0x000u)
#define LNT_DISC_LOCK_FILTER    (LNT_DISC_BASE + 0x004u)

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

/* Measurements (lnt_meas) */
#define LNT_MEAS_CFG            (LNT_MEAS_BASE + 0x000u)
#define LNT_MEAS_STATUS         (LNT_MEAS_BASE + 0x004u)
#define LNT_MEAS_EPOCHS         (LNT_MEAS_BASE + 0x008u)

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
#define LNT_DMA_RING_MEAS       0u
#define LNT_DMA_RING_SYM        1u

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

#endif
