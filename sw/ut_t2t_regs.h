/* Urbana-T2T register map: byte offsets from the block's APB base */
#ifndef UT_T2T_REGS_H
#define UT_T2T_REGS_H

#define UT_ID                   0x00000u
#define UT_ID_VALUE             0x55543254u
#define UT_STATUS               0x00004u
#define UT_STATUS_INIT_DONE     (1u << 0)
#define UT_STATUS_COMMIT_BUSY   (1u << 1)
#define UT_STATUS_KILL          (1u << 2)
#define UT_GAP_WINDOW           0x00010u
#define UT_PEND_TIMEOUT         0x00014u
#define UT_FSM_CTRL             0x00018u
#define UT_FSM_CTRL_KILL_ON_LEGGED (1u << 0)
#define UT_KILL                 0x00020u
#define UT_KILL_SET             (1u << 0)
#define UT_KILL_CLR             (1u << 1)
#define UT_GROSS                0x00024u
#define UT_COMMIT               0x00030u
#define UT_COMMIT_STATUS        0x00034u
#define UT_COMMIT_STATUS_BUSY   (1u << 0)
#define UT_COMMIT_STATUS_REFUSED (1u << 1)
#define UT_EPOCH                0x00038u
#define UT_IRQ_STATUS           0x00040u
#define UT_IRQ_ENABLE           0x00044u
#define UT_STAT_CLEAR           0x00048u

/* Interrupt bits */
#define UT_IRQ_KILL             (1u << 0)
#define UT_IRQ_GAP_LOSS         (1u << 1)
#define UT_IRQ_LEGGED           (1u << 2)
#define UT_IRQ_PEND_TIMEOUT     (1u << 3)
#define UT_IRQ_COMMIT_DONE      (1u << 4)
#define UT_IRQ_COMMIT_REFUSED   (1u << 5)
#define UT_IRQ_DRAINED          (1u << 6)
#define UT_IRQ_LOOKUP_DONE      (1u << 7)
#define UT_IRQ_FANOUT_DONE      (1u << 8)
#define UT_IRQ_MONITOR          (1u << 9)
#define UT_IRQ_LOG_LEVEL        (1u << 10)

/* Global risk values, word w of 0..3 */
#define UT_RISK_SHADOW(w)       (0x00060u + 4u * (w))
#define UT_RISK_ACTIVE(w)       (0x00070u + 4u * (w))
#define UT_RISK_BAND            0u
#define UT_RISK_MAX_QTY         1u
#define UT_RISK_GROSS_LIMIT     2u
#define UT_RISK_BUCKET          3u

/* Commands */
#define UT_LK_KEY               0x00080u
#define UT_LK_CMD               0x00084u
#define UT_LK_CMD_INSERT        0u
#define UT_LK_CMD_DELETE        1u
#define UT_LK_CMD_SLOT(s)       (((unsigned)(s) & 0x3FFu) << 16)
#define UT_LK_STATUS            0x00088u
#define UT_LK_STATUS_BUSY       (1u << 0)
#define UT_LK_STATUS_RESULT(v)  (((v) >> 4) & 0x7u)
#define UT_FO_CMD               0x00090u
#define UT_FO_CMD_WORD(slot, lane, pair, en) \
  (((unsigned)(slot) & 0x3FFu) | (((unsigned)(lane) & 0x3u) << 12) | \
   (((unsigned)(pair) & 0xFFu) << 16) | ((en) ? (1u << 31) : 0u))
#define UT_FO_STATUS            0x00094u
#define UT_BK_CMD               0x000A0u
#define UT_BK_STATUS            0x000A4u
#define UT_BK_INST_ID           0x000A8u
#define UT_BK_BID               0x000ACu
#define UT_BK_ASK               0x000B0u
#define UT_BK_BID_QTY           0x000B4u
#define UT_BK_ASK_QTY           0x000B8u
#define UT_BK_STATE             0x000BCu
#define UT_BK_STATE_STALE       (1u << 2)
#define UT_BK_SEQ_LO            0x000C0u
#define UT_BK_SEQ_HI            0x000C4u
#define UT_POS_CMD              0x000D0u
#define UT_POS_CMD_WRITE        (1u << 31)
#define UT_POS_WDATA            0x000D4u
#define UT_POS_STATUS           0x000D8u
#define UT_POS_POSITION         0x000DCu
#define UT_POS_OPEN_BUY         0x000E0u
#define UT_POS_OPEN_SELL        0x000E4u
#define UT_CMD_BUSY             (1u << 0)

/* Line configuration, line 0 is A */
#define UT_LINE_BASE(l)         (0x00100u + 0x40u * (l))
#define UT_LINE_CTRL(l)         (UT_LINE_BASE(l) + 0x00u)
#define UT_LINE_CTRL_ENABLE     (1u << 0)
#define UT_LINE_CTRL_VLAN_MODE(m) (((unsigned)(m) & 0x3u) << 1)
#define UT_LINE_CTRL_VLAN_ID(v) (((unsigned)(v) & 0xFFFu) << 16)
#define UT_VLAN_NONE            0u
#define UT_VLAN_REQUIRED        1u
#define UT_VLAN_OPTIONAL        2u
#define UT_LINE_UDP_PORT(l)     (UT_LINE_BASE(l) + 0x04u)
#define UT_LINE_GROUP_VALID(l)  (UT_LINE_BASE(l) + 0x08u)
#define UT_LINE_GROUP(l, g)     (UT_LINE_BASE(l) + 0x20u + 4u * (g))

/* Drain, 32 pairs a word */
#define UT_DRAIN_REQ(w)         (0x00200u + 4u * (w))
#define UT_DRAINED(w)           (0x00220u + 4u * (w))

/* Integrity monitor: 64-bit timestamps read low word first */
#define UT_MON_CTRL             0x00300u
#define UT_MON_CTRL_ENABLE      (1u << 0)
#define UT_MON_CTRL_CAUSE_CLR   (1u << 1)
#define UT_MON_CAUSE            0x00304u
#define UT_MON_CAUSE_VALID      (1u << 0)
#define UT_MON_CAUSE_KIND(v)    (((v) >> 1) & 0x7u)
#define UT_MON_CAUSE_STAGE(v)   (((v) >> 4) & 0xFu)
#define UT_MON_CAUSE_TAG(v)     (((v) >> 8) & 0x7Fu)
#define UT_MON_CAUSE_LANE(v)    (((v) >> 16) & 0x3u)
#define UT_MON_TS_PREV_LO       0x00308u
#define UT_MON_TS_PREV_HI       0x0030Cu
#define UT_MON_TS_EVENT_LO      0x00310u
#define UT_MON_TS_EVENT_HI      0x00314u
#define UT_MON_NOW_LO           0x00318u
#define UT_MON_NOW_HI           0x0031Cu
#define UT_MON_MAP(s)           (0x00340u + 4u * (s))
#define UT_MON_MAP_END_OK       (1u << 16)
#define UT_MON_WIN(s)           (0x00380u + 4u * (s))
#define UT_MON_WIN_WORD(min, max) (((unsigned)(min) & 0xFFFFu) | (((unsigned)(max) & 0xFFFFu) << 16))
#define UT_NUM_STAGES           12u

/* Monitor stages and violation kinds */
#define UT_STG_INGRESS          0u
#define UT_STG_LOOKUP           1u
#define UT_STG_FIELD            2u
#define UT_STG_BOOK             3u
#define UT_STG_FANOUT           4u
#define UT_STG_ESTIMATE         5u
#define UT_STG_COMPARE          6u
#define UT_STG_DECIDE           7u
#define UT_STG_RISK             8u
#define UT_STG_ORDER            9u
#define UT_STG_BEAT             10u
#define UT_STG_VERDICT          11u
#define UT_VIO_MAP              1u
#define UT_VIO_EARLY            2u
#define UT_VIO_LATE             3u
#define UT_VIO_DEADLINE         4u
#define UT_VIO_FIFO_FULL        5u
#define UT_VIO_TAG_REUSE        6u

/* Decision log */
#define UT_LOG_CTRL             0x003C0u
#define UT_LOG_CTRL_ENABLE      (1u << 0)
#define UT_LOG_LEVEL            0x003C4u
#define UT_LOG_FILL             0x003C8u

/* Counters: read the low word first, then the high word */
#define UT_STAT_LO(n)           (0x01000u + 8u * (n))
#define UT_STAT_HI(n)           (UT_STAT_LO(n) + 4u)
#define UT_LOST_LO              0x01200u
#define UT_LOST_HI              0x01204u
#define UT_DROP_LO(l, r)        (0x01400u + 0x80u * (l) + 8u * (r))
#define UT_DROP_HI(l, r)        (UT_DROP_LO(l, r) + 4u)
#define UT_NUM_STATS            44u
#define UT_STAT_MONITOR_TRIPS   38u
#define UT_STAT_A_LONG_FRAMES   39u
#define UT_STAT_B_LONG_FRAMES   40u
#define UT_STAT_LOG_RECORDS     41u
#define UT_STAT_LOG_OVERFLOW    42u
#define UT_STAT_RPT_UNMATCHED   43u

/* Pair windows, word offsets inside a pair's block */
#define UT_PAIR_SHADOW(p)       (0x10000u + 0x40u * (p))
#define UT_PAIR_ACTIVE(p)       (0x14000u + 0x40u * (p))
#define UT_PAIR_CTRL            0x00u
#define UT_PAIR_CTRL_ENABLE     (1u << 0)
#define UT_PAIR_CTRL_WEIGHTED   (1u << 1)
#define UT_PAIR_LEGS            0x04u
#define UT_PAIR_LEGS_WORD(a, b) (((unsigned)(a) & 0x3FFu) | (((unsigned)(b) & 0x3FFu) << 16))
#define UT_PAIR_BETA            0x08u
#define UT_PAIR_K               0x0Cu
#define UT_PAIR_THETA           0x10u
#define UT_PAIR_THETA_WORD(in, out) (((unsigned)(in) & 0xFFu) | (((unsigned)(out) & 0xFFu) << 8))
#define UT_PAIR_SIZE            0x14u
#define UT_PAIR_HEDGE_TOL       0x18u
#define UT_PAIR_WARM            0x1Cu
#define UT_PAIR_COOLDOWN        0x20u
#define UT_PAIR_SEED_VAR        0x24u
#define UT_PAIR_BUCKET          0x28u
#define UT_PAIR_GEN             0x2Cu
#define UT_PAIR_THETA2          0x30u
#define UT_PAIR_QTY_B           0x34u
#define UT_PAIR_QTY_B_BETA_NEG  (1u << 31)
#define UT_PAIR_STATE           0x38u
#define UT_PAIR_STATE_PENDING   (1u << 0)
#define UT_PAIR_STATE_STRUCT    (1u << 1)

/* Basket windows: leg c of pair-table entry p, word offsets inside its block */
#define UT_BASKET_SHADOW(p)     (0x1A000u + 0x10u * (p))
#define UT_BASKET_ACTIVE(p)     (0x1B000u + 0x10u * (p))
#define UT_BASKET_LEG_C         0x0u
#define UT_BASKET_LEG_C_BASKET  (1u << 16)
#define UT_BASKET_LEG_C_WORD(slot, basket) (((unsigned)(slot) & 0x3FFu) | ((basket) ? UT_BASKET_LEG_C_BASKET : 0u))
#define UT_BASKET_BETA_C        0x4u
#define UT_BASKET_QTY_C         0x8u
#define UT_BASKET_QTY_C_BETA_C_NEG (1u << 31)

/* Position limits per instrument slot */
#define UT_LIMIT_SHADOW(s)      (0x18000u + 4u * (s))
#define UT_LIMIT_ACTIVE(s)      (0x19000u + 4u * (s))

#endif
