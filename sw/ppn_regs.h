#ifndef PPN_REGS_H
#define PPN_REGS_H

/* APB register block: byte offsets from the block's APB base */

#define PPN_ID                    0x000u
#define PPN_HWCFG                 0x004u
#define PPN_STATUS                0x00Cu
#define PPN_SCHED_BANK_SEL        0x010u
#define PPN_CYCLE_LEN0            0x014u
#define PPN_CYCLE_LEN1            0x018u
#define PPN_COMMIT_AT_CYCLE       0x01Cu
#define PPN_CYCLE_LO              0x020u
#define PPN_CYCLE_HI              0x024u
#define PPN_TICK                  0x028u
#define PPN_TIME_LO               0x02Cu
#define PPN_TIME_HI               0x030u
#define PPN_RESYNC                0x034u
#define PPN_GUARD_CLEAR           0x038u
#define PPN_GUARD_LIMIT           0x03Cu
#define PPN_FAULT_LOG             0x040u
#define PPN_FAULT_LOG_COUNT       0x044u
#define PPN_IRQ_STATUS            0x048u
#define PPN_IRQ_ENABLE            0x04Cu
#define PPN_TILE_RUNNING          0x050u
#define PPN_TILE_STOPPED          0x054u
#define PPN_TILE_CUTOFF           0x058u
#define PPN_TILE_FAILSILENT       0x05Cu
#define PPN_BE_STALL_LIMIT        0x060u
#define PPN_EPOCH_LO              0x064u
#define PPN_EPOCH_HI              0x068u
#define PPN_EVAL_TICK0            0x070u
#define PPN_EVAL_TICK1            0x074u
#define PPN_DIAG_WEIGHT           0x080u
#define PPN_DIAG_DECAY            0x084u
#define PPN_DIAG_THRESHOLD        0x088u
#define PPN_DIAG_MARGIN           0x08Cu
#define PPN_DIAG_RECORDS          0x090u
#define PPN_DIAG_NAMED            0x094u
#define PPN_DIAG_GROUP            0x098u
#define PPN_DIAG_SUSP_SEL         0x09Cu
#define PPN_DIAG_SUSP             0x0A0u
#define PPN_FENCE_SET             0x0A4u
#define PPN_FENCE_CLEAR           0x0A8u
#define PPN_FENCED0               0x0B0u
#define PPN_FENCED1               0x0B4u
#define PPN_FENCED2               0x0B8u
#define PPN_CONTEXT               0x0C0u
#define PPN_PWR_TIMEOUT           0x0C4u
#define PPN_SCRUB_CTRL            0x0C8u
#define PPN_SCRUB_CORRECTED       0x0CCu
#define PPN_SCRUB_FATAL           0x0D0u
#define PPN_SCRUB_LAST            0x0D4u
#define PPN_FAULT_COUNT           0x400u
#define PPN_FAULT_EVENT           0x600u
#define PPN_RESOURCES             80u

#define PPN_FAULT_COUNT_ADDR(r)   (PPN_FAULT_COUNT + 4u * (unsigned)(r))
#define PPN_FAULT_EVENT_ADDR(r)   (PPN_FAULT_EVENT + 4u * (unsigned)(r))

#define PPN_ID_VALUE              0x50504E01u

/* HWCFG */
#define PPN_HWCFG_MESH_X_SHIFT       0
#define PPN_HWCFG_MESH_Y_SHIFT       4
#define PPN_HWCFG_TIME_MASTER_SHIFT  8
#define PPN_HWCFG_MGR_A_SHIFT        12
#define PPN_HWCFG_MGR_B_SHIFT        16
#define PPN_HWCFG_FIELD_MASK         0xFu

/* STATUS */
#define PPN_STATUS_RUNNING         (1u << 0)
#define PPN_STATUS_ACTIVE_VALID    (1u << 1)
#define PPN_STATUS_ACTIVE_BANK     (1u << 2)
#define PPN_STATUS_COMMIT_PENDING  (1u << 3)
#define PPN_STATUS_COMMIT_REFUSED  (1u << 4)
#define PPN_STATUS_STARTING        (1u << 5)
#define PPN_STATUS_LOADED0         (1u << 8)
#define PPN_STATUS_LOADED1         (1u << 9)

/* CYCLE_LEN0/1, TICK, CYCLE_HI, GUARD_LIMIT, BE_STALL_LIMIT */
#define PPN_CYCLE_LEN_MASK         0x1FFFFFu
#define PPN_CYCLE_LEN_MIN          64u
#define PPN_CYCLE_LEN_MAX          (1u << 20)
#define PPN_TICK_MASK              0xFFFFFu
#define PPN_CYCLE_HI_MASK          0xFFFu
#define PPN_GUARD_LIMIT_MASK       0xFu
#define PPN_BE_STALL_LIMIT_MASK    0xFFFFu

/* FAULT_LOG and FAULT_LOG_COUNT */
#define PPN_FAULT_LOG_VALID        (1u << 31)
#define PPN_FAULT_LOG_CLASS_SHIFT  28
#define PPN_FAULT_LOG_CLASS_MASK   0x7u
#define PPN_FAULT_LOG_RES_SHIFT    21
#define PPN_FAULT_LOG_RES_MASK     0x7Fu
#define PPN_FAULT_LOG_CYCLE_MASK   0x1FFFFFu
#define PPN_FAULT_LOG_DEPTH        16u
#define PPN_FAULT_LOG_WAITING_MASK 0x1Fu
#define PPN_FAULT_LOG_DROPPED_SHIFT 16
#define PPN_FAULT_LOG_DROPPED_MASK 0xFFu

/* fault classes: monitor results, then the log's own classes */
#define PPN_CLASS_GOOD             0u
#define PPN_CLASS_OMISSION         1u
#define PPN_CLASS_CORRUPTION       2u
#define PPN_CLASS_DELAY            3u
#define PPN_CLASS_MISROUTE         4u
#define PPN_CLASS_AMBIGUOUS        5u
#define PPN_CLASS_FENCE_REFUSED    6u
#define PPN_CLASS_MANUAL_FENCE     7u

/* EVAL_TICK0/1, DIAG_*, FENCE_*, CONTEXT */
#define PPN_EVAL_TICK_MASK         0xFFFFFu
#define PPN_DIAG_WEIGHT_MASK       0xFu
#define PPN_DIAG_DECAY_MASK        0xFu
#define PPN_DIAG_THRESHOLD_MASK    0xFFu
#define PPN_DIAG_MARGIN_MASK       0xFFu
#define PPN_DIAG_WEIGHT_RESET      1u
#define PPN_DIAG_DECAY_RESET       1u
#define PPN_DIAG_THRESHOLD_RESET   4u
#define PPN_DIAG_MARGIN_RESET      2u
#define PPN_DIAG_VALID             (1u << 31)
#define PPN_DIAG_NAMED_CLASS_SHIFT 8
#define PPN_DIAG_NAMED_CLASS_MASK  0x7u
#define PPN_DIAG_NAMED_RES_MASK    0x7Fu
#define PPN_DIAG_GROUP_COUNT_SHIFT 24
#define PPN_DIAG_GROUP_COUNT_MASK  0x3u
#define PPN_DIAG_GROUP_ID_SHIFT(i) (8 * (unsigned)(i))
#define PPN_DIAG_GROUP_ID_MASK     0x7Fu
#define PPN_DIAG_SUSP_MASK         0xFFu
#define PPN_RES_ID_MASK            0x7Fu
#define PPN_CONTEXT_CTX_MASK       0xFFu
#define PPN_CONTEXT_MODE_SHIFT     8
#define PPN_CONTEXT_MODE_MASK      0x7u
#define PPN_FAULT_EVENT_MASK       0xFFu

/* PWR_TIMEOUT and the scrub */
#define PPN_PWR_TIMEOUT_MASK       0xFFFFu
#define PPN_PWR_TIMEOUT_RESET      256u
#define PPN_SCRUB_ENABLE           (1u << 0)
#define PPN_SCRUB_INTERVAL_SHIFT   16
#define PPN_SCRUB_INTERVAL_MASK    0xFFFFu
#define PPN_SCRUB_LAST_VALID       (1u << 31)
#define PPN_SCRUB_LAST_TILE_SHIFT  16
#define PPN_SCRUB_LAST_TILE_MASK   0xFu
#define PPN_SCRUB_LAST_WINDOW      (1u << 12)
#define PPN_SCRUB_LAST_BANK        (1u << 10)
#define PPN_SCRUB_LAST_INDEX_MASK  0x3FFu

/* IRQ_STATUS and IRQ_ENABLE */
#define PPN_IRQ_COMMIT_DONE        (1u << 0)
#define PPN_IRQ_COMMIT_REFUSED     (1u << 1)
#define PPN_IRQ_FAULT_LOG          (1u << 2)
#define PPN_IRQ_AMBIGUOUS          (1u << 3)
#define PPN_IRQ_TT_STOPPED         (1u << 4)
#define PPN_IRQ_CUT_OFF            (1u << 5)
#define PPN_IRQ_FENCED             (1u << 6)
#define PPN_IRQ_FENCE_REFUSED      (1u << 7)
#define PPN_IRQ_SCRUB_FATAL        (1u << 8)
#define PPN_IRQ_POWER              (1u << 9)
#define PPN_IRQ_MON_OVERRUN        (1u << 10)
#define PPN_IRQ_DECISION_LOST      (1u << 11)
#define PPN_IRQ_FAULT_LOG_LOST     (1u << 12)

/* per-tile windows; each addresses bank SCHED_BANK_SEL */
#define PPN_TILE_BASE              0x00100000u
#define PPN_TILE_STRIDE            0x00010000u
#define PPN_TILE(t)                (PPN_TILE_BASE + PPN_TILE_STRIDE * (unsigned)(t))

#define PPN_SCHED_ENTRY            0x0000u
#define PPN_SCHED_ENTRY_STRIDE     0x10u
#define PPN_SCHED_ENTRY_WORD0      0x0u
#define PPN_SCHED_ENTRY_WORD1      0x4u
#define PPN_SCHED_ENTRY_WORD2      0x8u
#define PPN_SCHED_ENTRY_CHECK      0xCu
#define PPN_SCHED_ENTRIES          1024u
#define PPN_WINDOW                 0x4000u
#define PPN_WINDOWS                1024u
#define PPN_BE_ROUTE               0x5000u
#define PPN_GUARD_ROOT             0x5040u
#define PPN_TILE_STAT              0x5100u
#define PPN_GUARD_VIOLATIONS       0x5104u
#define PPN_BE_DROPS               0x5108u
#define PPN_COLLISIONS             0x510Cu
#define PPN_ECC_CORRECTED          0x5110u
#define PPN_MON_FAILS              0x5114u
#define PPN_MON_OVERRUNS           0x5118u
#define PPN_PWR_DENIES             0x511Cu
#define PPN_PWR_TIMEOUTS           0x5120u
#define PPN_DECISIONS_LOST         0x5124u
#define PPN_PWR_STATE              0x5128u
#define PPN_PWR_STATE_QUIESCENT    (1u << 0)
#define PPN_SCHED_ERRORS           0x512Cu
#define PPN_ROUTE_ERRORS           0x5130u
#define PPN_BE_DISCARDS            0x5134u
#define PPN_BE_REJECTS             0x5138u
#define PPN_SINGLE_COPY            0x513Cu

#define PPN_SCHED_ENTRY_ADDR(t, e, w) (PPN_TILE(t) + PPN_SCHED_ENTRY + PPN_SCHED_ENTRY_STRIDE * (unsigned)(e) + (w))
#define PPN_WINDOW_ADDR(t, w)      (PPN_TILE(t) + PPN_WINDOW + 4u * (unsigned)(w))
#define PPN_BE_ROUTE_ADDR(t, d)    (PPN_TILE(t) + PPN_BE_ROUTE + 4u * (unsigned)(d))
#define PPN_GUARD_ROOT_ADDR(t, m)  (PPN_TILE(t) + PPN_GUARD_ROOT + 4u * (unsigned)(m))

#define PPN_ROUTE_MASK             0x3FFFFFFu
#define PPN_GUARD_ROOT_MASK        0x3FFu
#define PPN_COUNTER_MASK           0xFFFFu

/* TILE_STAT here and TILE_STATUS on the tile AXI port */
#define PPN_TILE_STATUS_RUNNING     (1u << 0)
#define PPN_TILE_STATUS_BANK        (1u << 1)
#define PPN_TILE_STATUS_MODE_SHIFT  2
#define PPN_TILE_STATUS_MODE_MASK   0x7u
#define PPN_TILE_STATUS_TIME_VALID  (1u << 5)
#define PPN_TILE_STATUS_FAIL_SILENT (1u << 6)
#define PPN_TILE_STATUS_TT_STOPPED  (1u << 7)
#define PPN_TILE_STATUS_CUT_OFF     (1u << 8)

/* schedule entries: kind, instant and next in every list entry */
#define PPN_ENTRY_KIND_TX          0u
#define PPN_ENTRY_KIND_RX          1u
#define PPN_ENTRY_KIND_BRANCH      2u
#define PPN_ENTRY_KIND_POWER       3u
#define PPN_ENTRY_KIND_SHIFT       0
#define PPN_ENTRY_INSTANT_SHIFT    2
#define PPN_ENTRY_NEXT_SHIFT       22
#define PPN_ENTRY_ROUTE_SHIFT      32
#define PPN_ENTRY_TILE_SHIFT       58
#define PPN_ENTRY_PORT_SHIFT       62
#define PPN_ENTRY_WORDS_M1_SHIFT   67
#define PPN_ENTRY_MASK_SHIFT       32
#define PPN_ENTRY_MATCH_SHIFT      40
#define PPN_ENTRY_TARGET_SHIFT     48
#define PPN_ENTRY_POWER_OP_SHIFT   32
#define PPN_ENTRY_POWER_LEVEL_SHIFT 34
#define PPN_HEADER_TX_ROOT_SHIFT   0
#define PPN_HEADER_RX_ROOT_SHIFT   10
#define PPN_HEADER_BRANCH_ROOT_SHIFT 20
#define PPN_HEADER_VALID_SHIFT     30
#define PPN_HEADER_AGREED_SHIFT    31
#define PPN_HEADER_TX_PAIRS_SHIFT  32
#define PPN_HEADER_RX_PAIRS_SHIFT  48

/* guard windows */
#define PPN_WINDOW_START_SHIFT     0
#define PPN_WINDOW_START_MASK      0xFFFFFu
#define PPN_WINDOW_LENGTH_SHIFT    20
#define PPN_WINDOW_LENGTH_MASK     0x7FFu
#define PPN_WINDOW_LAST            (1u << 31)

/* tile AXI port: byte offsets from the tile's own base */
#define PPN_AXI_TX_BUF             0x0000u
#define PPN_AXI_TX_BUF_STRIDE      0x40u
#define PPN_AXI_RX_BUF             0x0800u
#define PPN_AXI_RX_BUF_STRIDE      0x80u
#define PPN_AXI_BE_TX              0x1000u
#define PPN_AXI_BE_RX              0x1100u
#define PPN_AXI_BE_RX_COUNT        0x1180u
#define PPN_AXI_EVENTS             0x1200u
#define PPN_AXI_IRQ_STATUS         0x1208u
#define PPN_AXI_IRQ_ENABLE         0x1210u
#define PPN_AXI_TILE_STATUS        0x1218u
#define PPN_AXI_TIME               0x1220u
#define PPN_AXI_CYCLE              0x1228u

#define PPN_AXI_TX_BUF_ADDR(p)     (PPN_AXI_TX_BUF + PPN_AXI_TX_BUF_STRIDE * (unsigned)(p))
#define PPN_AXI_RX_BUF_ADDR(p)     (PPN_AXI_RX_BUF + PPN_AXI_RX_BUF_STRIDE * (unsigned)(p))

/* RX buffer status, word 8 */
#define PPN_RX_STATUS_WORD         8u
#define PPN_RX_ARRIVAL_WORD        9u
#define PPN_RX_STATUS_VALID        (1ull << 0)
#define PPN_RX_STATUS_CLASS_SHIFT  1
#define PPN_RX_STATUS_WORDS_SHIFT  4
#define PPN_RX_STATUS_SEQ_SHIFT    8
#define PPN_RX_STATUS_MODE_SHIFT   16
#define PPN_RX_STATUS_SRC_SHIFT    20
#define PPN_RX_STATUS_COPY         (1ull << 24)
#define PPN_RX_STATUS_PAIRED       (1ull << 25)
#define PPN_RX_STATUS_COUNT_SHIFT  32

/* BE descriptors */
#define PPN_BE_TX_DST_SHIFT        0
#define PPN_BE_TX_VC               (1u << 4)
#define PPN_BE_TX_WORDS_SHIFT      8
#define PPN_BE_RX_VALID            (1u << 31)
#define PPN_BE_RX_SRC_SHIFT        0
#define PPN_BE_RX_VC               (1u << 4)
#define PPN_BE_RX_WORDS_SHIFT      8
#define PPN_BE_RX_POISONED         (1u << 12)

/* tile IRQ_STATUS and IRQ_ENABLE */
#define PPN_TILE_IRQ_BE_RX         (1u << 0)
#define PPN_TILE_IRQ_RX_NEW        (1u << 1)
#define PPN_TILE_IRQ_TT_STOPPED    (1u << 2)
#define PPN_TILE_IRQ_TIME_LOST     (1u << 3)

#endif
