#ifndef SLB_SCH_REGS_H
#define SLB_SCH_REGS_H

/* offsets are bytes from the scheduler's APB base; every register is 32 bits */

/* configured size, defaults of the RTL parameters; the map has room for 16 ports of 8 classes */
#ifndef SLB_SCH_NUM_PORTS
#define SLB_SCH_NUM_PORTS 16u
#endif
#ifndef SLB_SCH_NUM_PRIOS
#define SLB_SCH_NUM_PRIOS 8u
#endif
#define SLB_SCH_NUM_QUEUES (SLB_SCH_NUM_PORTS * SLB_SCH_NUM_PRIOS)
#define SLB_SCH_MAP_PORTS 16u
#define SLB_SCH_MAP_QUEUES 128u

#define SLB_SCH_QUEUE_INDEX(port, tc) ((port) * SLB_SCH_NUM_PRIOS + (tc))

/* global registers */
#define SLB_SCH_ID 0x0000u
#define SLB_SCH_PARAMS 0x0004u
#define SLB_SCH_OVERHEAD 0x0010u
#define SLB_SCH_INT_STATUS 0x0040u
#define SLB_SCH_INT_ENABLE 0x0044u
#define SLB_SCH_STAT_CLEAR 0x004Cu

#define SLB_SCH_ID_VALUE 0x534C5301u

#define SLB_SCH_PARAMS_PORTS_MASK 0x000000FFu
#define SLB_SCH_PARAMS_PORTS_SHIFT 0u
#define SLB_SCH_PARAMS_PRIOS_MASK 0x0000FF00u
#define SLB_SCH_PARAMS_PRIOS_SHIFT 8u
#define SLB_SCH_PARAMS_OUT_LIMIT_MASK 0x00FF0000u
#define SLB_SCH_PARAMS_OUT_LIMIT_SHIFT 16u
#define SLB_SCH_OUT_LIMIT 64u

#define SLB_SCH_OVERHEAD_MASK 0xFFu

#define SLB_SCH_INT_ENQ_FULL 0x1u
#define SLB_SCH_INT_RPT_UNEXPECTED 0x2u
#define SLB_SCH_INT_RPT_ZERO 0x4u
#define SLB_SCH_INT_ALL 0x7u

#define SLB_SCH_STAT_CLEAR_ALL 0x1u

/* global reset values, write-only registers read zero */
#define SLB_SCH_OVERHEAD_RESET 20u
#define SLB_SCH_INT_STATUS_RESET 0x0u
#define SLB_SCH_INT_ENABLE_RESET 0x0u
#define SLB_SCH_STAT_CLEAR_RESET 0x0u

/* per-port registers; PORT_BUCKET is read-only */
#define SLB_SCH_PORT_BASE 0x0100u
#define SLB_SCH_PORT_STRIDE 0x10u

#define SLB_SCH_PORT_SHAPER 0x0u
#define SLB_SCH_PORT_RATE 0x4u
#define SLB_SCH_PORT_BURST 0x8u
#define SLB_SCH_PORT_BUCKET 0xCu

#define SLB_SCH_PORT(port, reg) (SLB_SCH_PORT_BASE + (port) * SLB_SCH_PORT_STRIDE + (reg))

/* per-queue registers; Q_STATE, Q_DEFICIT and Q_BUCKET are read-only */
#define SLB_SCH_QUEUE_BASE 0x1000u
#define SLB_SCH_QUEUE_STRIDE 0x20u

#define SLB_SCH_Q_CFG 0x00u
#define SLB_SCH_Q_QUANTUM 0x04u
#define SLB_SCH_Q_ESTIMATE 0x08u
#define SLB_SCH_Q_RATE 0x0Cu
#define SLB_SCH_Q_BURST 0x10u
#define SLB_SCH_Q_STATE 0x14u
#define SLB_SCH_Q_DEFICIT 0x18u
#define SLB_SCH_Q_BUCKET 0x1Cu

#define SLB_SCH_QUEUE(q, reg) (SLB_SCH_QUEUE_BASE + (q) * SLB_SCH_QUEUE_STRIDE + (reg))

#define SLB_SCH_SHAPER_EN 0x1u

#define SLB_SCH_Q_CFG_DWRR 0x1u
#define SLB_SCH_Q_CFG_SHAPER 0x2u

/* rates are bytes per clock with 16 fraction bits, bursts whole bytes */
#define SLB_SCH_RATE_MASK 0xFFFFFFu
#define SLB_SCH_RATE_FRAC_BITS 16u
#define SLB_SCH_BURST_MASK 0xFFFFFu

/* a quantum below the minimum is written as the minimum, an estimate of zero as one */
#define SLB_SCH_QUANTUM_MASK 0xFFFFu
#define SLB_SCH_QUANTUM_MIN 256u
#define SLB_SCH_ESTIMATE_MASK 0x3FFFu
#define SLB_SCH_ESTIMATE_MIN 1u

#define SLB_SCH_Q_STATE_COUNT_MASK 0x0000FFFFu
#define SLB_SCH_Q_STATE_COUNT_SHIFT 0u
#define SLB_SCH_Q_STATE_OUT_MASK 0x007F0000u
#define SLB_SCH_Q_STATE_OUT_SHIFT 16u
#define SLB_SCH_Q_STATE_CAND_MASK 0x03000000u
#define SLB_SCH_Q_STATE_CAND_SHIFT 24u

/* Q_DEFICIT, Q_BUCKET and PORT_BUCKET read as signed whole bytes */
#define SLB_SCH_BUCKET_FRAC_BITS 16u

#define SLB_SCH_PORT_SHAPER_RESET 0x0u
#define SLB_SCH_PORT_RATE_RESET 0x682AABu
#define SLB_SCH_PORT_BURST_RESET 16384u
#define SLB_SCH_Q_CFG_RESET 0x1u
#define SLB_SCH_Q_QUANTUM_RESET 2048u
#define SLB_SCH_Q_ESTIMATE_RESET 1024u
#define SLB_SCH_Q_RATE_RESET 0x682AABu
#define SLB_SCH_Q_BURST_RESET 16384u

/* statistics, 32-bit event counters that wrap, read-write and zero after reset */
#define SLB_SCH_GRANT_NORMAL(q) (0x4000u + 4u * (q))
#define SLB_SCH_GRANT_DISCARD(q) (0x4200u + 4u * (q))
#define SLB_SCH_REPORT_BYTES(q) (0x4400u + 4u * (q))

#define SLB_SCH_STAT_MASK 0xFFFFFFFFu
#define SLB_SCH_STAT_RESET 0x0u

#endif
