#ifndef ORW_REGS_H
#define ORW_REGS_H

/* register offsets */
#define ORW_CTRL            0x000u
#define ORW_QUANTUM         0x004u
#define ORW_CODE_BASE       0x008u
#define ORW_CODE_LIMIT      0x00Cu
#define ORW_BAR_TIMEOUT     0x010u
#define ORW_WATCHDOG        0x014u
#define ORW_ERRQ_STATUS     0x018u
#define ORW_ERRQ_LOST       0x01Cu
#define ORW_ERRQ_POP        0x020u
#define ORW_ERRQ_INFO       0x024u
#define ORW_ERRQ_PC         0x028u
#define ORW_ERRQ_MASK       0x02Cu
#define ORW_COUNTER_CLEAR   0x030u
#define ORW_ID              0x034u
#define ORW_YIELD_QUANTUM   0x038u

/* event counters */
#define ORW_CNT_CYCLES         0x040u
#define ORW_CNT_ISSUED_P0      0x044u
#define ORW_CNT_ISSUED_P1      0x048u
#define ORW_CNT_BANK_READS     0x04Cu
#define ORW_CNT_BANK_WRITES    0x050u
#define ORW_CNT_RFC_READ_HITS  0x054u
#define ORW_CNT_RFC_ALLOCS     0x058u
#define ORW_CNT_RFC_EVICTIONS  0x05Cu
#define ORW_CNT_BANK_CONFLICTS 0x060u
#define ORW_CNT_PORT_WAIT      0x064u
#define ORW_CNT_SWITCHES       0x068u
#define ORW_CNT_YIELDS         0x06Cu
#define ORW_CNT_ICACHE_MISSES  0x070u
#define ORW_CNT_TRAPS          0x074u

/* CTRL fields */
#define ORW_CTRL_RFC_EN           (1u << 0)
#define ORW_CTRL_ICACHE_INV       (1u << 1)
#define ORW_CTRL_IRQ_EN_NOT_EMPTY (1u << 2)
#define ORW_CTRL_IRQ_EN_OVERFLOW  (1u << 3)

/* ERRQ_STATUS fields */
#define ORW_ERRQ_STATUS_COUNT_MASK 0x3Fu
#define ORW_ERRQ_STATUS_OVERFLOW   (1u << 8)

/* ERRQ_INFO fields */
#define ORW_ERRQ_INFO_WARP(info)  ((info) & 0x3Fu)
#define ORW_ERRQ_INFO_CAUSE(info) (((info) >> 8) & 0xFu)
#define ORW_ERRQ_INFO_CTA(info)   (((info) >> 16) & 0xFFFFu)

/* ID fields */
#define ORW_ID_HALF_RATE  (1u << 0)
#define ORW_ID_WARPS(id)  (((id) >> 8) & 0xFFu)

/* trap causes */
#define ORW_CAUSE_ILLEGAL           1u
#define ORW_CAUSE_REG_RANGE         2u
#define ORW_CAUSE_PC_WINDOW         3u
#define ORW_CAUSE_PC_MISALIGNED     4u
#define ORW_CAUSE_FETCH_ERROR       5u
/* codes 6 to 8 are reserved and never raised */
#define ORW_CAUSE_BARRIER_PARTIAL   9u
#define ORW_CAUSE_BARRIER_TIMEOUT  10u
#define ORW_CAUSE_POISON           11u
#define ORW_CAUSE_WATCHDOG         12u
#define ORW_CAUSE_LAUNCH_ERROR     13u
#define ORW_CAUSE_DEADLOCK         14u

#endif
