/* wildebeest-tbm register map: offsets from the block base, fields, keys and commit codes */
#ifndef WTB_REGS_H
#define WTB_REGS_H

/* Identification */
#define WTB_ID_VALUE            0x57544231u
#define WTB_VERSION_VALUE       0x0100u

/* Control and status (clk_sys) */
#define WTB_ID                  0x000u
#define WTB_BUILD               0x004u
#define WTB_LOCK                0x008u
#define WTB_CTRL                0x00Cu
#define WTB_STATUS              0x010u
#define WTB_SYS_FAULT           0x014u
#define WTB_SYS_IRQ_EN          0x018u
#define WTB_COMMIT_TIMEOUT      0x01Cu
#define WTB_OP_AMOUNT_LO        0x020u
#define WTB_OP_AMOUNT_HI        0x024u
#define WTB_OP_CTRL             0x028u
#define WTB_OP_STATUS           0x02Cu
#define WTB_TIME_LO             0x030u
#define WTB_TIME_MID            0x034u
#define WTB_TIME_HI             0x038u
#define WTB_OUT_STATUS          0x03Cu
#define WTB_REF_TIMEOUT         0x040u
#define WTB_HEARTBEAT           0x044u

/* BUILD */
#define WTB_BUILD_VERSION_MASK  0x0000FFFFu
#define WTB_BUILD_EN_FRESH      (1u << 16)
#define WTB_BUILD_EN_SELFTEST   (1u << 17)
#define WTB_BUILD_EN_LOCKSTEP   (1u << 18)
#define WTB_BUILD_EN_NET        (1u << 19)

/* LOCK: write KEY1 then KEY2 */
#define WTB_UNLOCK_KEY1         0xA5C30F96u
#define WTB_UNLOCK_KEY2         0x5A3CF069u
#define WTB_LOCK_UNLOCKED       (1u << 0)
#define WTB_LOCK_KEY1_SEEN      (1u << 1)

/* CTRL (write only, reads zero) */
#define WTB_CTRL_COMMIT         (1u << 0)
#define WTB_CTRL_TO_SECONDARY   (1u << 1)
#define WTB_CTRL_TO_PRIMARY     (1u << 2)

/* STATUS */
#define WTB_STATUS_CODE_MASK    0x0000000Fu
#define WTB_STATUS_CODE_SHIFT   0
#define WTB_STATUS_PENDING      (1u << 4)
#define WTB_STATUS_BY_TIMEOUT   (1u << 5)
#define WTB_STATUS_REF_IN_RESET (1u << 6)
#define WTB_STATUS_LOST_REF     (1u << 7)
#define WTB_STATUS_UNLOCKED     (1u << 8)

/* Commit status codes (STATUS.CODE) */
#define WTB_CS_OK               0u
#define WTB_CS_PENDING          1u
#define WTB_CS_BAD_INC          2u
#define WTB_CS_BAD_WINDOW       3u
#define WTB_CS_BAD_THRESH       4u
#define WTB_CS_BAD_NOFM         5u
#define WTB_CS_BAD_SLEW         6u
#define WTB_CS_BAD_LOST         7u
#define WTB_CS_BAD_FRESH        8u
#define WTB_CS_BAD_SERVO        9u
#define WTB_CS_BUSY             10u
#define WTB_CS_ROLLED_BACK      11u
#define WTB_CS_BAD_REACT        12u

/* Commit validation limits, inclusive (increments are 8 ns bits above 32 fraction bits) */
#define WTB_PRI_INC_MIN         0x02B0000000ull
#define WTB_PRI_INC_MAX         0x02E0000000ull
#define WTB_SEC_INC_MIN         0x1300000000ull
#define WTB_SEC_INC_MAX         0x1500000000ull
#define WTB_DET_EXPECT_MIN      0x17700000u
#define WTB_DET_EXPECT_MAX      0x23280000u
#define WTB_DET_WIN_MIN         10u
#define WTB_DET_WIN_MAX         16u
#define WTB_NOFM_M_MAX          8u
#define WTB_ERR_PERIOD_MIN      2u
#define WTB_SLEW_RATE_MAX       1048u
#define WTB_LOST_REF_MIN        10u
#define WTB_LOST_REF_MAX        24u
#define WTB_SERVO_CLAMP_MAX     85899345u

/* SYS_FAULT (write 1 to clear) and SYS_IRQ_EN */
#define WTB_SF_LOST_REF         (1u << 0)
#define WTB_SF_ACCESS           (1u << 1)
#define WTB_SF_REG_INTEGRITY    (1u << 2)
#define WTB_SF_STEP_REFUSED     (1u << 3)
#define WTB_SF_COMMIT_REFUSED   (1u << 4)
#define WTB_SF_COMMIT_TIMEOUT   (1u << 5)
#define WTB_SF_REF_TIMEOUT      (1u << 6)
#define WTB_SF_ROLLBACK         (1u << 7)
#define WTB_SF_MASK             0x000000FFu

/* COMMIT_TIMEOUT and REF_TIMEOUT, sys cycles */
#define WTB_TIMEOUT_MASK        0x0000FFFFu

/* OP_CTRL and OP_STATUS */
#define WTB_OP_KIND_MASK        0x00000003u
#define WTB_OP_KIND_NONE        0u
#define WTB_OP_KIND_STEP        1u
#define WTB_OP_KIND_SLEW        2u
#define WTB_OP_STATUS_BUSY      (1u << 0)
#define WTB_OP_STATUS_REFUSED   (1u << 1)
#define WTB_OP_STATUS_APPLIED   (1u << 2)
#define WTB_OP_STATUS_ABORTED   (1u << 3)
#define WTB_OP_STATUS_KIND_MASK 0x00000030u
#define WTB_OP_STATUS_KIND_SHIFT 4

/* OUT_STATUS */
#define WTB_OUT_ON_SECONDARY    (1u << 0)
#define WTB_OUT_BOTH_BAD        (1u << 1)
#define WTB_OUT_GUARD_HOLD      (1u << 2)
#define WTB_OUT_DECAYING        (1u << 3)
#define WTB_OUT_LOCKOUT         (1u << 4)
#define WTB_OUT_HOLDOVER        (1u << 5)
#define WTB_OUT_VALID           (1u << 8)

/* Configuration sets: shadow at the offset, active and LKG read only */
#define WTB_ACTIVE_OFS          0x300u
#define WTB_LKG_OFS             0x600u

#define WTB_PRI_INC_LO          0x100u
#define WTB_PRI_INC_HI          0x104u
#define WTB_SEC_INC_LO          0x108u
#define WTB_SEC_INC_HI          0x10Cu
#define WTB_SLEW_RATE           0x110u
#define WTB_DET_EXPECT          0x114u
#define WTB_DET_WIN             0x118u
#define WTB_DET_FAST_THR        0x11Cu
#define WTB_DET_SLOW_THR        0x120u
#define WTB_DET_PHASE_THR       0x124u
#define WTB_DET_PHASE_LEAK      0x128u
#define WTB_DET_NOFM            0x12Cu
#define WTB_LOST_REF            0x130u
#define WTB_XC_LATENCY          0x134u
#define WTB_XC_BAND             0x138u
#define WTB_XC_NOFM             0x13Cu
#define WTB_SERVO_KP            0x140u
#define WTB_SERVO_KI            0x144u
#define WTB_SERVO_CLAMP         0x148u
#define WTB_FO_CTRL             0x14Cu
#define WTB_GRACE               0x150u
#define WTB_ERR_OUT             0x154u
#define WTB_SELFTEST_CTRL       0x158u
#define WTB_NET_CTRL            0x15Cu
#define WTB_NET_FAST_THR        0x160u
#define WTB_NET_SLOW_THR        0x164u
#define WTB_NET_PHASE_THR       0x168u
#define WTB_NET_PHASE_LEAK      0x16Cu
#define WTB_FRESH_MIN(ch)       (0x180u + 0xCu * (ch))
#define WTB_FRESH_MAX(ch)       (0x184u + 0xCu * (ch))
#define WTB_FRESH_CTRL(ch)      (0x188u + 0xCu * (ch))
#define WTB_FAULT_CFG(id)       (0x200u + 4u * (id))

/* Increment high words: ns part of the increment */
#define WTB_INC_HI_MASK         0x000000FFu
#define WTB_SLEW_RATE_MASK      0x000007FFu

/* DET_WIN: log2 of the window in ticks, 10..16 */
#define WTB_DET_WIN_FAST_MASK   0x0000001Fu
#define WTB_DET_WIN_FAST_SHIFT  0
#define WTB_DET_WIN_SLOW_MASK   0x00001F00u
#define WTB_DET_WIN_SLOW_SHIFT  8

/* DET_*_THR */
#define WTB_THR_ON_MASK         0x0000FFFFu
#define WTB_THR_ON_SHIFT        0
#define WTB_THR_OFF_MASK        0xFFFF0000u
#define WTB_THR_OFF_SHIFT       16
#define WTB_DET_PHASE_LEAK_MASK 0x0000FFFFu

/* DET_NOFM and XC_NOFM: N and M nibbles */
#define WTB_NOFM_FAST_N_SHIFT   0
#define WTB_NOFM_FAST_M_SHIFT   4
#define WTB_NOFM_SLOW_N_SHIFT   8
#define WTB_NOFM_SLOW_M_SHIFT   12
#define WTB_NOFM_PHASE_N_SHIFT  16
#define WTB_NOFM_PHASE_M_SHIFT  20
#define WTB_NOFM_XC_N_SHIFT     0
#define WTB_NOFM_XC_M_SHIFT     4
#define WTB_NOFM_FIELD_MASK     0xFu

#define WTB_LOST_REF_MASK       0x0000001Fu

/* SERVO_KP and SERVO_KI: mantissa and shift */
#define WTB_GAIN_MANT_MASK      0x0000FFFFu
#define WTB_GAIN_MANT_SHIFT     0
#define WTB_GAIN_SHIFT_MASK     0x001F0000u
#define WTB_GAIN_SHIFT_SHIFT    16

/* FO_CTRL */
#define WTB_FO_LOCKOUT_MASK     0x0000FFFFu
#define WTB_FO_SEL_SECONDARY    (1u << 16)

#define WTB_GRACE_MASK          0x0000FFFFu

/* ERR_OUT */
#define WTB_ERR_PERIOD_MASK     0x0000FFFFu
#define WTB_ERR_SEV_MASK        0x00030000u
#define WTB_ERR_SEV_SHIFT       16

/* SELFTEST_CTRL */
#define WTB_SELFTEST_PERIOD_MASK  0x0000FFFFu
#define WTB_SELFTEST_ENABLE       (1u << 16)

/* NET_CTRL: latency in ns */
#define WTB_NET_CTRL_ENABLE     (1u << 0)
#define WTB_NET_CTRL_REARM      (1u << 1)
#define WTB_NET_LATENCY_MASK    0xFFFF0000u
#define WTB_NET_LATENCY_SHIFT   16

/* NET_*_THR use the WTB_THR_* fields, in ns. NET_PHASE_LEAK is ns per slot in Q8.8. */
#define WTB_NET_PHASE_LEAK_MASK 0x0000FFFFu

/* Reset values of the network words, zero in a build without EN_NET */
#define WTB_NET_CTRL_RESET       0x00140000u
#define WTB_NET_FAST_THR_RESET   0x006700CEu
#define WTB_NET_SLOW_THR_RESET   0x00A70105u
#define WTB_NET_PHASE_THR_RESET  0x016402C7u
#define WTB_NET_PHASE_LEAK_RESET 0x0000042Bu

/* FRESH_CTRL */
#define WTB_FRESH_ENABLE        (1u << 0)
#define WTB_FRESH_HEARTBEAT     (1u << 1)
#define WTB_FRESH_SEQ_CHECK     (1u << 2)
#define WTB_FRESH_CRC_LIMIT_MASK  0x0000FF00u
#define WTB_FRESH_CRC_LIMIT_SHIFT 8

/* FAULT_CFG */
#define WTB_FCFG_ENABLE         (1u << 0)
#define WTB_FCFG_SEV_MASK       0x00000006u
#define WTB_FCFG_SEV_SHIFT      1
#define WTB_FCFG_IRQ            (1u << 3)
#define WTB_FCFG_NMI            (1u << 4)
#define WTB_FCFG_FAILOVER       (1u << 5)
#define WTB_FCFG_RESET          (1u << 6)
#define WTB_FCFG_SAFE           (1u << 7)
#define WTB_FCFG_CFG_SENSITIVE  (1u << 8)

/* A commit that sets WTB_FCFG_FAILOVER for fault 13 is refused (WTB_CS_BAD_REACT) */
#define WTB_FAULT_BOTH_BAD      13u

/* Fault numbers of the network input and the vote */
#define WTB_FAULT_REF_OUTLIER   26u
#define WTB_FAULT_NET_OUTLIER   27u
#define WTB_FAULT_NET_LOST      28u

/* Ref register window (clk_ref, PREADY low until the answer) */
#define WTB_FAULT_STATUS_LO     0xA00u
#define WTB_FAULT_STATUS_HI     0xA04u
#define WTB_FAULT_LIVE_LO       0xA08u
#define WTB_FAULT_LIVE_HI       0xA0Cu
#define WTB_FAULT_REACT         0xA10u
#define WTB_LOG_STATUS          0xA14u
#define WTB_LOG_INDEX           0xA18u
#define WTB_LOG_RETIRE          0xA1Cu
#define WTB_LOG_VEC_LO          0xA20u
#define WTB_LOG_VEC_HI          0xA24u
#define WTB_LOG_TIME_LO         0xA28u
#define WTB_LOG_TIME_HI         0xA2Cu
#define WTB_LOG_SEQ             0xA30u
#define WTB_DET_STATUS          0xA40u
#define WTB_DET_FAST_VAL        0xA44u
#define WTB_DET_SLOW_VAL        0xA48u
#define WTB_DET_PHASE_VAL       0xA4Cu
#define WTB_DET_SLOT_DEV        0xA50u
/* XC_OFFSET: read LO first, HI then returns the upper bits of the same offset */
#define WTB_XC_OFFSET_LO        0xA60u
#define WTB_XC_OFFSET_HI        0xA64u
#define WTB_XC_STATUS           0xA68u
#define WTB_SERVO_TRIM          0xA70u
#define WTB_SERVO_STATUS        0xA74u
#define WTB_SERVO_TRIM_ACT      0xA78u
#define WTB_SELFTEST_STATUS     0xA80u
#define WTB_SEC_TIME_LO         0xA90u
#define WTB_SEC_TIME_MID        0xA94u
#define WTB_SEC_TIME_HI         0xA98u
#define WTB_NET_STATUS          0xAA0u
#define WTB_NET_NR_FAST         0xAA4u
#define WTB_NET_NR_SLOW         0xAA8u
#define WTB_NET_NR_PHASE        0xAACu
#define WTB_NET_PN_FAST         0xAB0u
#define WTB_NET_PN_SLOW         0xAB4u
#define WTB_NET_PN_PHASE        0xAB8u
#define WTB_VOTE_BLAMES         0xABCu
#define WTB_VOTE_NET            0xAC0u
#define WTB_REF_SCRATCH         0xAF0u

/* FAULT_REACT */
#define WTB_REACT_IRQ           (1u << 0)
#define WTB_REACT_NMI           (1u << 1)
#define WTB_REACT_FAILOVER      (1u << 2)
#define WTB_REACT_RESET         (1u << 3)
#define WTB_REACT_SAFE          (1u << 4)

/* LOG_STATUS */
#define WTB_LOG_COUNT_MASK      0x0000001Fu
#define WTB_LOG_COUNT_SHIFT     0
#define WTB_LOG_OVERFLOW_MASK   0x0000FF00u
#define WTB_LOG_OVERFLOW_SHIFT  8
#define WTB_LOG_NEXT_SEQ_MASK   0x00FF0000u
#define WTB_LOG_NEXT_SEQ_SHIFT  16
#define WTB_LOG_INDEX_MASK      0x0000000Fu
#define WTB_LOG_RETIRE_ONE      (1u << 0)

/* NET_STATUS (NET_NR_* and NET_PN_* read signed ns) */
#define WTB_NET_STATE_MASK      0x00000003u
#define WTB_NET_STATE_SHIFT     0
#define WTB_NET_STATE_OFF       0u
#define WTB_NET_STATE_QUALIFY   1u
#define WTB_NET_STATE_ADMITTED  2u
#define WTB_NET_STATE_EXCLUDED  3u
#define WTB_NET_STATUS_VALID    (1u << 2)
#define WTB_NET_STATUS_LOST     (1u << 3)
#define WTB_NET_STATUS_IN_RESET (1u << 4)
#define WTB_NET_STATUS_DISTRUSTED (1u << 5)
#define WTB_NET_STATUS_BAND_PENDING (1u << 6)
#define WTB_NET_STATUS_FAULT_LOST (1u << 7)
/* Kinds of episode (all four) and of network check (the first three) */
#define WTB_NET_KIND_FAST       0u
#define WTB_NET_KIND_SLOW       1u
#define WTB_NET_KIND_PHASE      2u
#define WTB_NET_KIND_BAND       3u
#define WTB_NET_EPISODE_OPEN(k)    (1u << (8 + (k)))
#define WTB_NET_EPISODE_REF(k)     (1u << (12 + (k)))
#define WTB_NET_NR_CONFIRMED(k)    (1u << (16 + (k)))
#define WTB_NET_PN_CONFIRMED(k)    (1u << (19 + (k)))
#define WTB_NET_EPISODE_OPEN_MASK  0x00000F00u
#define WTB_NET_EPISODE_REF_MASK   0x0000F000u
#define WTB_NET_NR_CONFIRMED_MASK  0x00070000u
#define WTB_NET_PN_CONFIRMED_MASK  0x00380000u

/* VOTE_BLAMES and VOTE_NET: 16-bit saturating counts */
#define WTB_VOTE_PRIMARY_MASK   0x0000FFFFu
#define WTB_VOTE_PRIMARY_SHIFT  0
#define WTB_VOTE_REFERENCE_MASK 0xFFFF0000u
#define WTB_VOTE_REFERENCE_SHIFT 16
#define WTB_VOTE_NET_BLAMES_MASK  0x0000FFFFu
#define WTB_VOTE_NET_BLAMES_SHIFT 0
#define WTB_VOTE_NET_LOST_MASK    0xFFFF0000u
#define WTB_VOTE_NET_LOST_SHIFT   16

/* Freshness status (clk_sys) */
#define WTB_FRESH_STATUS        0xB00u
#define WTB_FRESH_LAST(ch)      (0xB10u + 4u * (ch))
#define WTB_FRESH_ALARM(ch)     (1u << (ch))
#define WTB_FRESH_SEEN(ch)      (1u << (8 + (ch)))
#define WTB_FRESH_SEQ_MASK      0x000000FFu
#define WTB_FRESH_REPEATS_MASK  0x0000FF00u
#define WTB_FRESH_REPEATS_SHIFT 8
#define WTB_FRESH_CAUSE_EARLY   (1u << 16)
#define WTB_FRESH_CAUSE_LATE    (1u << 17)
#define WTB_FRESH_CAUSE_SEQ     (1u << 18)
#define WTB_FRESH_CAUSE_FROZEN  (1u << 19)
#define WTB_FRESH_CAUSE_OVERRUN (1u << 20)

#endif /* WTB_REGS_H */
