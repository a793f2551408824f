/* Banksia-GNSS register map, byte offsets on the AXI4-Lite slave */
#ifndef BK_REGS_H
#define BK_REGS_H

/* Global */
#define BK_ID                     0x00000u
#define BK_VERSION                0x00004u
#define BK_BUILD_CONFIG           0x00008u
#define BK_CONTROL                0x0000Cu
#define BK_STATUS                 0x00010u
#define BK_SCRATCH                0x00014u
#define BK_SAMPLE_LO              0x00020u
#define BK_SAMPLE_HI              0x00024u

#define BK_ID_VALUE               0x424B4753u
#define BK_VERSION_VALUE          0x00010000u

#define BK_BUILD_SLOTS_SHIFT      0
#define BK_BUILD_SLOTS_MASK       0x000000FFu
#define BK_BUILD_FRAME_SHIFT      8
#define BK_BUILD_FRAME_MASK       0x0000FF00u
#define BK_BUILD_PES_SHIFT        16
#define BK_BUILD_PES_MASK         0x0FFF0000u
#define BK_BUILD_LANES_SHIFT      28
#define BK_BUILD_LANES_MASK       0xF0000000u

#define BK_CONTROL_ENABLE         (1u << 0)

#define BK_STATUS_PRIMED          (1u << 0)
#define BK_STATUS_EVENT_PENDING   (1u << 1)
#define BK_STATUS_ACQ_BUSY        (1u << 2)
#define BK_STATUS_JOB_QUEUE_FULL  (1u << 3)

/* Ingress */
#define BK_INGRESS_CTRL           0x00040u
#define BK_BLANK_CTRL             0x00044u
#define BK_INGRESS_WINDOW         0x00048u
#define BK_STUCK_STATUS           0x0004Cu
#define BK_UNDERFLOW_COUNT        0x00050u
#define BK_OVERFLOW_COUNT         0x00054u
#define BK_GAP_COUNT              0x00058u
#define BK_BLANK_HOLD             0x0005Cu
#define BK_WINDOW_STATUS          0x00060u
#define BK_WINDOW_END_LO          0x00064u
#define BK_WINDOW_END_HI          0x00068u
#define BK_STUCK_LEVEL            0x0006Cu
#define BK_BLANK_COUNT(s)         (0x00070u + 4u * (unsigned)(s))
#define BK_GAP_RUN_COUNT          0x00090u
#define BK_BLANK_RUN_COUNT        0x00094u
#define BK_HISTOGRAM_BASE         0x00200u
#define BK_HIST_BIN(s, c, b)      (BK_HISTOGRAM_BASE + 0x80u * (unsigned)(s) + 0x40u * (unsigned)(c) + 4u * (unsigned)(b))

#define BK_INGRESS_DC_SHIFT_SHIFT 0
#define BK_INGRESS_DC_SHIFT_MASK  0x0000000Fu
#define BK_INGRESS_GAP_EVENT_OFF  (1u << 8)
#define BK_INGRESS_BLANK_EVENT_OFF (1u << 9)

#define BK_BLANK_FIELD_SHIFT(s)   (8u * (unsigned)(s))
#define BK_BLANK_FIELD_MASK       0x000000FFu
#define BK_BLANK_POWER_MAX        128u

#define BK_INGRESS_WINDOW_MASK    0x00FFFFFFu
#define BK_STUCK_MIN_ENTRIES      64u
#define BK_HIST_I                 0u
#define BK_HIST_Q                 1u
#define BK_HIST_BINS              16u
#define BK_HIST_COUNT_MASK        0x00FFFFFFu

#define BK_WINDOW_SEQUENCE_MASK   0x0000FFFFu
#define BK_WINDOW_VALID           (1u << 16)

/* Interrupts */
#define BK_IRQ_STATUS             0x00080u
#define BK_IRQ_ENABLE             0x00084u
#define BK_IRQ_PENDING            0x00088u

#define BK_IRQ_EVENT              (1u << 0)
#define BK_IRQ_EVENT_DROP         (1u << 1)
#define BK_IRQ_MEAS_RECORD        (1u << 2)
#define BK_IRQ_NAV_RECORD         (1u << 3)
#define BK_IRQ_ACQ_RECORD         (1u << 4)
#define BK_IRQ_ACQ_DONE           (1u << 5)
#define BK_IRQ_EPOCH              (1u << 6)
#define BK_IRQ_EPOCH_SKIP         (1u << 7)
#define BK_IRQ_RING_DROP          (1u << 8)
#define BK_IRQ_COMMIT_ERROR       (1u << 9)
#define BK_IRQ_PUSH_ERROR         (1u << 10)
#define BK_IRQ_FE_UNDERFLOW       (1u << 11)
#define BK_IRQ_FE_OVERFLOW        (1u << 12)
#define BK_IRQ_FE_GAP             (1u << 13)
#define BK_IRQ_FE_STUCK           (1u << 14)
#define BK_IRQ_FE_BLANK           (1u << 15)
#define BK_IRQ_MEAS_RING_ERR      (1u << 16)
#define BK_IRQ_NAV_RING_ERR       (1u << 17)
#define BK_IRQ_ACQ_RING_ERR       (1u << 18)
#define BK_IRQ_FE_WINDOW          (1u << 19)
#define BK_IRQ_STICKY_MASK        0x0008FFFFu
#define BK_IRQ_ALL_MASK           0x000FFFFFu

/* Events */
#define BK_EVENT_WORD0            0x000A0u
#define BK_EVENT_WORD1            0x000A4u
#define BK_EVENT_WORD2            0x000A8u
#define BK_EVENT_WORD3            0x000ACu
#define BK_EVENT_POP              0x000B0u

#define BK_EVENT_VALID            (1u << 31)
#define BK_EVENT_SLOT_SHIFT       8
#define BK_EVENT_SLOT_MASK        0x00007F00u
#define BK_EVENT_TYPE_SHIFT       0
#define BK_EVENT_TYPE_MASK        0x0000000Fu
#define BK_EVENT_DETAIL_MASK      0x00FFFFFFu

#define BK_EV_FE_UNDERFLOW        0u
#define BK_EV_FE_OVERFLOW         1u
#define BK_EV_FE_WINDOW           2u
#define BK_EV_DUMP_OVERRUN        3u
#define BK_EV_LATE_UPDATE         4u
#define BK_EV_SLIP                5u
#define BK_EV_STATE               6u
#define BK_EV_STATE_PARITY        7u
#define BK_EV_CODE_PARITY         8u
#define BK_EV_HANDOFF             9u
#define BK_EV_HANDOFF_CANCEL      10u
#define BK_EV_ACQ_DONE            11u
#define BK_EV_EPOCH_SKIP          12u
#define BK_EV_RING_DROP           13u
#define BK_EV_FE_GAP              14u
#define BK_EV_FE_BLANK            15u

#define BK_EV_WINDOW_SEQUENCE_MASK 0x0000FFFFu
#define BK_EV_WINDOW_NEW_STUCK    (1u << 16)
#define BK_EV_WINDOW_BIT_SHIFT    17
#define BK_EV_WINDOW_BIT_MASK     0x003E0000u

/* Counters */
#define BK_COUNTER(i)             (0x000C0u + 4u * (unsigned)(i))
#define BK_DUMP_OVERRUN_COUNT     BK_COUNTER(0)
#define BK_LATE_UPDATE_COUNT      BK_COUNTER(1)
#define BK_EPOCH_SKIP_COUNT       BK_COUNTER(2)
#define BK_EVENT_DROP_COUNT       BK_COUNTER(3)
#define BK_SLIP_COUNT             BK_COUNTER(4)
#define BK_STATE_PARITY_COUNT     BK_COUNTER(5)
#define BK_CODE_PARITY_COUNT      BK_COUNTER(6)
#define BK_HANDOFF_COUNT          BK_COUNTER(7)
#define BK_HANDOFF_CANCEL_COUNT   BK_COUNTER(8)
#define BK_ACQ_JOB_COUNT          BK_COUNTER(9)
#define BK_EPOCH_COUNT            BK_COUNTER(10)
#define BK_RECORD_COUNT           BK_COUNTER(11)
#define BK_COMMIT_COUNT           BK_COUNTER(12)
#define BK_COMMIT_REJECT_COUNT    BK_COUNTER(13)
#define BK_PUSH_COUNT             BK_COUNTER(14)
#define BK_PUSH_REJECT_COUNT      BK_COUNTER(15)

/* Measurement epochs */
#define BK_EPOCH_NEXT_LO          0x00100u
#define BK_EPOCH_NEXT_HI          0x00104u
#define BK_EPOCH_PERIOD           0x00108u
#define BK_EPOCH_CTRL             0x0010Cu
#define BK_EPOCH_LAST_LO          0x00110u
#define BK_EPOCH_LAST_HI          0x00114u

#define BK_EPOCH_CTRL_ENABLE      (1u << 0)
#define BK_EPOCH_PERIOD_MIN       1024u
#define BK_EPOCH_PERIOD_RESET     20460u

/* DMA rings: 0 measurement, 1 navigation, 2 acquisition */
#define BK_RING_MEAS              0u
#define BK_RING_NAV               1u
#define BK_RING_ACQ               2u
#define BK_RING(r)                (0x00400u + 0x20u * (unsigned)(r))
#define BK_RING_BASE_LO(r)        (BK_RING(r) + 0x00u)
#define BK_RING_BASE_HI(r)        (BK_RING(r) + 0x04u)
#define BK_RING_SIZE(r)           (BK_RING(r) + 0x08u)
#define BK_RING_WRITE_INDEX(r)    (BK_RING(r) + 0x0Cu)
#define BK_RING_READ_INDEX(r)     (BK_RING(r) + 0x10u)
#define BK_RING_CTRL(r)           (BK_RING(r) + 0x14u)
#define BK_RING_STATUS(r)         (BK_RING(r) + 0x18u)
#define BK_RING_DROP_COUNT(r)     (BK_RING(r) + 0x1Cu)

#define BK_RING_BASE_LO_MASK      0xFFFFFFC0u
#define BK_RING_BASE_HI_MASK      0x000000FFu
#define BK_RING_INDEX_MASK        0x0000FFFFu
#define BK_RING_CTRL_ENABLE       (1u << 0)
#define BK_RING_STATUS_ERROR      (1u << 0)
#define BK_RING_STATUS_FULL       (1u << 1)
#define BK_RECORD_BYTES           64u

#define BK_DMA_CTRL               0x00460u
#define BK_DMA_STATUS             0x00464u

#define BK_DMA_AWCACHE_SHIFT      0
#define BK_DMA_AWCACHE_MASK       0x0000000Fu
#define BK_DMA_AWPROT_SHIFT       4
#define BK_DMA_AWPROT_MASK        0x00000070u
#define BK_DMA_OUTSTANDING_MASK   0x00000007u

/* Acquisition jobs */
#define BK_JOB_SOURCE             0x00500u
#define BK_JOB_CODE_LENGTH        0x00504u
#define BK_JOB_LFSR               0x00508u
#define BK_JOB_PERIOD             0x0050Cu
#define BK_JOB_CODE_RATE          0x00510u
#define BK_JOB_CENTER_FREQ        0x00514u
#define BK_JOB_BIN_STEP           0x00518u
#define BK_JOB_BINS               0x0051Cu
#define BK_JOB_HYP                0x00520u
#define BK_JOB_INTEGRATION        0x00524u
#define BK_JOB_THRESHOLD          0x00528u
#define BK_JOB_RATIO              0x0052Cu
#define BK_JOB_TARGET             0x00530u
#define BK_JOB_CAPTURE_FREQ       0x00534u
#define BK_JOB_PUSH               0x00540u
#define BK_ACQ_STATUS             0x00544u
#define BK_REACQ_DELAY            0x00548u

/* Reacquisition search settings, fields as in the JOB_ words of the same names */
#define BK_REACQ_BIN_STEP         0x0054Cu
#define BK_REACQ_BINS             0x00550u
#define BK_REACQ_INTEGRATION      0x00554u
#define BK_REACQ_THRESHOLD        0x00558u
#define BK_REACQ_RATIO            0x0055Cu

#define BK_JOB_STREAM_SHIFT       0
#define BK_JOB_STREAM_MASK        0x00000003u
#define BK_JOB_REUSE              (1u << 4)
#define BK_JOB_CODE_SRC_GOLD      (1u << 8)
#define BK_JOB_CODE_LANE_SHIFT    12
#define BK_JOB_CODE_LANE_MASK     0x00003000u
#define BK_JOB_CODE_INDEX_SHIFT   16
#define BK_JOB_CODE_INDEX_MASK    0x000F0000u
#define BK_JOB_LFSR1_SHIFT        0
#define BK_JOB_LFSR1_MASK         0x00003FFFu
#define BK_JOB_LFSR2_SHIFT        16
#define BK_JOB_LFSR2_MASK         0x3FFF0000u
#define BK_JOB_HYP_START_SHIFT    0
#define BK_JOB_HYP_START_MASK     0x0000FFFFu
#define BK_JOB_HYP_COUNT_SHIFT    16
#define BK_JOB_HYP_COUNT_MASK     0xFFFF0000u
#define BK_JOB_COHERENT_SHIFT     0
#define BK_JOB_COHERENT_MASK      0x000000FFu
#define BK_JOB_NONCOHERENT_SHIFT  8
#define BK_JOB_NONCOHERENT_MASK   0x0000FF00u
#define BK_JOB_DECIM_SHIFT_SHIFT   16
#define BK_JOB_DECIM_SHIFT_MASK    0x00070000u
#define BK_JOB_BINS_MASK          0x0000007Fu
#define BK_JOB_RATIO_MASK         0x0000FFFFu
#define BK_JOB_TARGET_SLOT_MASK   0x0000007Fu
#define BK_JOB_TARGET_VALID       (1u << 31)

#define BK_ACQ_STATUS_LEVEL_MASK      0x0000000Fu
#define BK_ACQ_STATUS_BUSY            (1u << 8)
#define BK_ACQ_STATUS_FULL            (1u << 9)
#define BK_ACQ_STATUS_PUSH_ERROR      (1u << 16)
#define BK_ACQ_STATUS_CAPTURE_VALID   (1u << 24)
#define BK_ACQ_STATUS_CAPTURE_REACQ   (1u << 25)
#define BK_ACQ_STATUS_CAPTURE_STREAM_SHIFT 26
#define BK_ACQ_STATUS_CAPTURE_STREAM_MASK  0x0C000000u
#define BK_REACQ_DELAY_RESET          204600u

/* Slot config staging and commit */
#define BK_CFG_FIRST(w)           (0x00800u + 4u * (unsigned)(w))
#define BK_CFG_SECOND(w)          (0x00820u + 4u * (unsigned)(w))
#define BK_CFG_MODE               0u
#define BK_CFG_LFSR               1u
#define BK_CFG_TRACK              2u
#define BK_CFG_LOOP               3u
#define BK_CFG_CARR_FREQ          4u
#define BK_CFG_CODE_RATE          5u
#define BK_CFG_REL_FREQ           6u

#define BK_ROLE_OFF               0u
#define BK_ROLE_SINGLE            1u
#define BK_ROLE_MASTER            2u
#define BK_ROLE_SLAVE             3u

#define BK_MODE_ROLE_SHIFT        0
#define BK_MODE_ROLE_MASK         0x00000003u
#define BK_MODE_ANTENNA           (1u << 4)
#define BK_MODE_BAND              (1u << 5)
#define BK_MODE_CODE_SRC_GOLD     (1u << 8)
#define BK_MODE_CODE_INDEX_SHIFT  12
#define BK_MODE_CODE_INDEX_MASK   0x0000F000u
#define BK_MODE_CODE_LENGTH_SHIFT 16
#define BK_MODE_CODE_LENGTH_MASK  0x3FFF0000u

#define BK_LFSR_INIT1_SHIFT       0
#define BK_LFSR_INIT1_MASK        0x00003FFFu
#define BK_LFSR_INIT2_SHIFT       16
#define BK_LFSR_INIT2_MASK        0x3FFF0000u

#define BK_TRACK_BOC              (1u << 0)
#define BK_TRACK_SEC_ENABLE       (1u << 4)
#define BK_TRACK_SEC_INDEX_SHIFT  8
#define BK_TRACK_SEC_INDEX_MASK   0x00000700u
#define BK_TRACK_PERIODS_SHIFT    16
#define BK_TRACK_PERIODS_MASK     0x001F0000u
#define BK_TRACK_SPACING_SHIFT    24
#define BK_TRACK_SPACING_MASK     0x1F000000u

#define BK_LOOP_PULL_IN_SHIFT     0
#define BK_LOOP_PULL_IN_MASK      0x00000007u
#define BK_LOOP_TRACK_SHIFT       4
#define BK_LOOP_TRACK_MASK        0x00000070u

#define BK_APPLY_INDEX_LO         0x00840u
#define BK_APPLY_INDEX_HI         0x00844u
#define BK_COMMIT                 0x00848u
#define BK_COMMIT_STATUS          0x0084Cu

#define BK_COMMIT_SLOT_MASK       0x0000007Fu
#define BK_COMMIT_PAIR            (1u << 8)
#define BK_COMMIT_START           (1u << 9)
#define BK_COMMIT_STATUS_ERROR    (1u << 0)
#define BK_COMMIT_REASON_SHIFT    8
#define BK_COMMIT_REASON_MASK     0x00000700u

#define BK_COMMIT_REASON_NONE     0u
#define BK_COMMIT_REASON_SLOT     1u
#define BK_COMMIT_REASON_ODD_PAIR 2u
#define BK_COMMIT_REASON_PAIR_ROLE 3u
#define BK_COMMIT_REASON_SINGLE_ROLE 4u
#define BK_COMMIT_REASON_RANGE    5u

/* Slot status readback */
#define BK_SLOT_STATUS_INDEX      0x00880u
#define BK_SLOT_STATUS_STATE      0x00884u
#define BK_SLOT_STATUS_CN0        0x00888u
#define BK_SLOT_STATUS_SLIPS      0x0088Cu
#define BK_SLOT_STATUS_LATE       0x00890u

#define BK_SLOT_ROLE_SHIFT        0
#define BK_SLOT_ROLE_MASK         0x00000003u
#define BK_SLOT_STATE_SHIFT       4
#define BK_SLOT_STATE_MASK        0x00000070u
#define BK_SLOT_GENERATION_SHIFT  8
#define BK_SLOT_GENERATION_MASK   0x00000F00u
#define BK_SLOT_PHASE_LOCK        (1u << 16)
#define BK_SLOT_VALID             (1u << 17)
#define BK_SLOT_BIT_SYNC          (1u << 18)
#define BK_SLOT_SEC_SYNC          (1u << 19)
#define BK_SLOT_FREQ_LOCK         (1u << 20)
#define BK_SLOT_CONFIG_PENDING    (1u << 24)
#define BK_SLOT_RESTART_PENDING   (1u << 25)

#define BK_CH_OFF                 0u
#define BK_CH_PULL_IN             1u
#define BK_CH_TRACK               2u
#define BK_CH_DEGRADED            3u
#define BK_CH_LOST                4u
#define BK_SL_WAIT_MASTER         0u
#define BK_SL_SEED                1u
#define BK_SL_TRACK               2u
#define BK_SL_DEGRADED            3u
#define BK_SL_LOST                4u

/* Channel tables */
#define BK_TAP_TAPS1(e)           (0x01000u + 0x10u * (unsigned)(e) + 0x0u)
#define BK_TAP_TAPS2(e)           (0x01000u + 0x10u * (unsigned)(e) + 0x4u)
#define BK_TAP_LENGTH(e)          (0x01000u + 0x10u * (unsigned)(e) + 0x8u)
#define BK_TAP_RESET_COUNT(e)     (0x01000u + 0x10u * (unsigned)(e) + 0xCu)
#define BK_SEC_CHIPS(e, w)        (0x01100u + 0x20u * (unsigned)(e) + 4u * (unsigned)(w))
#define BK_SEC_LENGTH(e)          (0x01100u + 0x20u * (unsigned)(e) + 0x10u)
#define BK_COEF(s, w)             (0x01200u + 0x40u * (unsigned)(s) + 4u * (unsigned)(w))
#define BK_THRESHOLD(i)           (0x01400u + 4u * (unsigned)(i))
#define BK_BAND_RATIO             0x01440u
#define BK_PARTNER(p)             (0x01500u + 4u * (unsigned)(p))

#define BK_NUM_STREAMS            4u
#define BK_NUM_TAP_ENTRIES        16u
#define BK_NUM_SEC_ENTRIES        8u
#define BK_NUM_COEF_SETS          8u
#define BK_COEF_WORDS             16u
#define BK_NUM_THRESHOLDS         16u
#define BK_NUM_PARTNERS           56u
#define BK_PARTNER_PAIR_MASK      0x0000003Fu
#define BK_PARTNER_ENABLE         (1u << 31)

/* Acquisition result register file */
#define BK_RESULT_BEST(b)         (0x02000u + 0x10u * (unsigned)(b) + 0x0u)
#define BK_RESULT_BEST_POWER(b)   (0x02000u + 0x10u * (unsigned)(b) + 0x4u)
#define BK_RESULT_SECOND(b)       (0x02000u + 0x10u * (unsigned)(b) + 0x8u)
#define BK_RESULT_SECOND_POWER(b) (0x02000u + 0x10u * (unsigned)(b) + 0xCu)
#define BK_RESULT_BINS            64u
#define BK_RESULT_HYP_MASK        0x0000FFFFu
#define BK_RESULT_BIN_SHIFT       16
#define BK_RESULT_BIN_MASK        0x007F0000u

/* Code RAMs */
#define BK_CODE_WORD(lane, w)     (0x10000u + 0x2000u * (unsigned)(lane) + 4u * (unsigned)(w))
#define BK_CODE_WORDS_PER_LANE    1792u
#define BK_CODE_WORDS_PER_CODE    128u
#define BK_MEM_CODES              14u

#endif
