#ifndef SLB_REGS_H
#define SLB_REGS_H

/* offsets are bytes from the block's APB base; every register is 32 bits */

/* configured size, defaults of the RTL parameters; the map has room for 16 ports of 8 priorities */
#ifndef SLB_NUM_PORTS
#define SLB_NUM_PORTS 16u
#endif
#ifndef SLB_NUM_PRIOS
#define SLB_NUM_PRIOS 8u
#endif
#define SLB_NUM_PGS (SLB_NUM_PORTS * SLB_NUM_PRIOS)
#define SLB_NUM_QUEUES (SLB_NUM_PORTS * SLB_NUM_PRIOS)
#define SLB_NUM_POOLS 4u

#define SLB_PG_INDEX(port, prio) ((port) * SLB_NUM_PRIOS + (prio))
#define SLB_QUEUE_INDEX(port, tc) ((port) * SLB_NUM_PRIOS + (tc))

/* global registers */
#define SLB_ID 0x0000u
#define SLB_PORT_MODE 0x0008u
#define SLB_PORT_ENABLE 0x000Cu
#define SLB_COMMIT 0x0010u
#define SLB_GHDRM_SIZE 0x0014u
#define SLB_PAUSE_TIME 0x0018u
#define SLB_MIN_GAP 0x001Cu
#define SLB_POOL_SIZE(k) (0x0020u + 4u * (k))
#define SLB_QPC_50G 0x0030u
#define SLB_QPC_100G 0x0034u
#define SLB_QPC_400G 0x0038u
#define SLB_INT_STATUS 0x0040u
#define SLB_INT_ENABLE 0x0044u
#define SLB_WM_CLEAR 0x0048u
#define SLB_STAT_CLEAR 0x004Cu
#define SLB_RX_MODE 0x0050u
#define SLB_CRD_RSV_SIZE 0x0054u
#define SLB_ELIG_RSV_THR 0x0058u
#define SLB_ELIG_SHR_THR 0x005Cu
#define SLB_WD_CFG 0x0060u
#define SLB_WD_TICK 0x0064u
#define SLB_WD_LIMIT 0x0068u
#define SLB_WD_RESTORE 0x006Cu
#define SLB_PFC_STATE(port) (0x0080u + 4u * (port))
#define SLB_CRD_SHR_SIZE(port) (0x00C0u + 4u * (port))
#define SLB_PAUSE_STATE(port) (0x0100u + 4u * (port))
#define SLB_CRD_SHR_USED(port) (0x0140u + 4u * (port))
#define SLB_CRD_USED(q) (0x0200u + 4u * (q))

#define SLB_ID_VALUE 0x534C4201u

#define SLB_PORT_MODE_MASK 0x3u
#define SLB_PORT_MODE_SHIFT 0u
#define SLB_PORT_MODE_16X50G 0u
#define SLB_PORT_MODE_8X100G 1u
#define SLB_PORT_MODE_2X400G 2u
#define SLB_PORT_MODE_NONE 3u

#define SLB_PORT_BIT(port) (1u << (port))

#define SLB_LIMIT_MASK 0xFFFFu
#define SLB_QPC_MASK 0x3FFFFFFu
#define SLB_QPC_FRAC_BITS 24u

#define SLB_INT_LOSSLESS_DROP 0x01u
#define SLB_INT_REL_UFLOW 0x02u
#define SLB_INT_CRD_ERR 0x04u
#define SLB_INT_WD_STORM 0x08u
#define SLB_INT_RX_REJECT 0x10u
#define SLB_INT_ALL 0x1Fu

#define SLB_WM_CLEAR_KIND_MASK 0x7u
#define SLB_WM_CLEAR_KIND_SHIFT 0u
#define SLB_WM_CLEAR_INDEX_MASK 0xFF00u
#define SLB_WM_CLEAR_INDEX_SHIFT 8u
#define SLB_WM_KIND_PG_HDRM 0u
#define SLB_WM_KIND_QUEUE 1u
#define SLB_WM_KIND_POOL 2u
#define SLB_WM_KIND_GHDRM 3u
#define SLB_WM_KIND_TOTAL 4u
#define SLB_WM_KIND_ALL 7u
#define SLB_WM_CLEAR_VALUE(kind, index) \
  (((unsigned)(kind) << SLB_WM_CLEAR_KIND_SHIFT) | ((unsigned)(index) << SLB_WM_CLEAR_INDEX_SHIFT))

#define SLB_PFC_STATE_XOFF_MASK 0x00FFu
#define SLB_PFC_STATE_XOFF_SHIFT 0u
#define SLB_PFC_STATE_OWED_MASK 0xFF00u
#define SLB_PFC_STATE_OWED_SHIFT 8u

#define SLB_STAT_CLEAR_ALL 0x1u

/* receive mode, two bits per port */
#define SLB_RX_MODE_MASK 0x3u
#define SLB_RX_MODE_SHIFT(port) (2u * (port))
#define SLB_RX_MODE_OFF 0u
#define SLB_RX_MODE_PAUSE 1u
#define SLB_RX_MODE_PFC 2u
#define SLB_RX_MODE_OFF3 3u
#define SLB_RX_MODE_VALUE(port, mode) (((unsigned)(mode) & SLB_RX_MODE_MASK) << SLB_RX_MODE_SHIFT(port))

/* tx fifo credits and eligibility thresholds, in cells */
#define SLB_CRD_MASK 0xFFFu
#define SLB_CRD_USED_RSV_MASK 0x00000FFFu
#define SLB_CRD_USED_RSV_SHIFT 0u
#define SLB_CRD_USED_BORROW_MASK 0x0FFF0000u
#define SLB_CRD_USED_BORROW_SHIFT 16u

#define SLB_PAUSE_STATE_PAUSED_MASK 0x00FFu
#define SLB_PAUSE_STATE_PAUSED_SHIFT 0u
#define SLB_PAUSE_STATE_RECOVER_MASK 0xFF00u
#define SLB_PAUSE_STATE_RECOVER_SHIFT 8u

/* pfc watchdog */
#define SLB_WD_CFG_EN 0x1u
#define SLB_WD_CFG_DROP 0x2u
#define SLB_WD_MASK 0xFFFFu

/* global reset values, write-only registers read zero */
#define SLB_PORT_MODE_RESET 0x0u
#define SLB_PORT_ENABLE_RESET ((1u << SLB_NUM_PORTS) - 1u)
#define SLB_GHDRM_SIZE_RESET 4096u
#define SLB_PAUSE_TIME_RESET 0xFFFFu
#define SLB_MIN_GAP_RESET 64u
#define SLB_POOL_SIZE0_RESET 20480u
#define SLB_POOL_SIZE_RESET 0u
#define SLB_QPC_50G_RESET 0x0341556u
#define SLB_QPC_100G_RESET 0x0682AABu
#define SLB_QPC_400G_RESET 0x1A0AAABu
#define SLB_INT_STATUS_RESET 0x0u
#define SLB_INT_ENABLE_RESET 0x0u
#define SLB_COMMIT_RESET 0x0u
#define SLB_WM_CLEAR_RESET 0x0u
#define SLB_STAT_CLEAR_RESET 0x0u
#define SLB_RX_MODE_RESET (0xAAAAAAAAu >> (32u - 2u * SLB_NUM_PORTS))
#define SLB_CRD_RSV_SIZE_RESET 384u
#define SLB_ELIG_RSV_THR_RESET 378u
#define SLB_ELIG_SHR_THR_RESET 378u
#define SLB_WD_CFG_RESET 0x0u
#define SLB_WD_TICK_RESET 480u
#define SLB_WD_LIMIT_RESET 200u
#define SLB_WD_RESTORE_RESET 200u
#define SLB_PFC_STATE_RESET 0x0u
#define SLB_CRD_SHR_SIZE_RESET 1024u
#define SLB_PAUSE_STATE_RESET 0x0u
#define SLB_CRD_SHR_USED_RESET 0x0u
#define SLB_CRD_USED_RESET 0x0u

/* per-pg threshold banks, shadow read-write and active read-only */
#define SLB_SHADOW_BASE 0x1000u
#define SLB_ACTIVE_BASE 0x3000u
#define SLB_BANK_PORT_STRIDE 0x200u
#define SLB_BANK_PRIO_STRIDE 0x20u

#define SLB_MIN_LIMIT 0x00u
#define SLB_HDRM_LIMIT 0x04u
#define SLB_XOFF_THR 0x08u
#define SLB_XON_THR 0x0Cu
#define SLB_PG_CFG 0x10u

#define SLB_SHADOW(port, prio, reg) \
  (SLB_SHADOW_BASE + (port) * SLB_BANK_PORT_STRIDE + (prio) * SLB_BANK_PRIO_STRIDE + (reg))
#define SLB_ACTIVE(port, prio, reg) \
  (SLB_ACTIVE_BASE + (port) * SLB_BANK_PORT_STRIDE + (prio) * SLB_BANK_PRIO_STRIDE + (reg))

#define SLB_PG_CFG_ALPHA_MASK 0x00Fu
#define SLB_PG_CFG_ALPHA_SHIFT 0u
#define SLB_PG_CFG_POOL_MASK 0x030u
#define SLB_PG_CFG_POOL_SHIFT 4u
#define SLB_PG_CFG_LOSSLESS_MASK 0x100u
#define SLB_PG_CFG_LOSSLESS_SHIFT 8u

/* alpha code a gives alpha = 2^(a - 7); codes above 10 act as 10 */
#define SLB_ALPHA_CODE_ONE 7u
#define SLB_ALPHA_CODE_MAX 10u

#define SLB_PG_CFG_VALUE(alpha, pool, lossless) \
  ((((unsigned)(alpha) << SLB_PG_CFG_ALPHA_SHIFT) & SLB_PG_CFG_ALPHA_MASK) | \
   (((unsigned)(pool) << SLB_PG_CFG_POOL_SHIFT) & SLB_PG_CFG_POOL_MASK) | \
   (((unsigned)(lossless) << SLB_PG_CFG_LOSSLESS_SHIFT) & SLB_PG_CFG_LOSSLESS_MASK))

#define SLB_MIN_LIMIT_RESET 32u
#define SLB_HDRM_LIMIT_RESET 32u
#define SLB_XOFF_THR_RESET 512u
#define SLB_XON_THR_RESET 256u
#define SLB_PG_CFG_RESET 0x007u

/* per-queue ecn parameters in the upper half of each port's banks, committed with the thresholds */
#define SLB_ECN_OFFSET 0x100u
#define SLB_ECN_TC_STRIDE 0x10u

#define SLB_ECN_KMIN 0x0u
#define SLB_ECN_KMAX 0x4u
#define SLB_ECN_PMAX 0x8u
#define SLB_ECN_SLOPE 0xCu

#define SLB_SHADOW_ECN(port, tc, reg) \
  (SLB_SHADOW_BASE + (port) * SLB_BANK_PORT_STRIDE + SLB_ECN_OFFSET + (tc) * SLB_ECN_TC_STRIDE + (reg))
#define SLB_ACTIVE_ECN(port, tc, reg) \
  (SLB_ACTIVE_BASE + (port) * SLB_BANK_PORT_STRIDE + SLB_ECN_OFFSET + (tc) * SLB_ECN_TC_STRIDE + (reg))

/* pmax is in units of 2^-16 and slope in units of 2^-24 per cell */
#define SLB_ECN_PROB_BITS 16u
#define SLB_ECN_SLOPE_BITS 24u

#define SLB_ECN_KMIN_RESET 0xFFFFu
#define SLB_ECN_KMAX_RESET 0xFFFFu
#define SLB_ECN_PMAX_RESET 0x0u
#define SLB_ECN_SLOPE_RESET 0x0u

/* counters and watermarks, read-only */
#define SLB_PG_CNT_BASE 0x8000u
#define SLB_PG_CNT_STRIDE 0x20u
#define SLB_PG_MIN 0x00u
#define SLB_PG_SHARED 0x04u
#define SLB_PG_HDRM 0x08u
#define SLB_PG_GHDRM 0x0Cu
#define SLB_PG_POOL 0x10u
#define SLB_PG_HDRM_WM 0x14u
#define SLB_PG_CNT(pg, reg) (SLB_PG_CNT_BASE + (pg) * SLB_PG_CNT_STRIDE + (reg))

#define SLB_Q_CNT_BASE 0x9000u
#define SLB_Q_CNT_STRIDE 0x8u
#define SLB_Q_DEPTH(q) (SLB_Q_CNT_BASE + (q) * SLB_Q_CNT_STRIDE)
#define SLB_Q_DEPTH_WM(q) (SLB_Q_CNT_BASE + (q) * SLB_Q_CNT_STRIDE + 4u)

#define SLB_POOL_CNT_BASE 0x9400u
#define SLB_POOL_CNT_STRIDE 0x8u
#define SLB_POOL_USED(k) (SLB_POOL_CNT_BASE + (k) * SLB_POOL_CNT_STRIDE)
#define SLB_POOL_USED_WM(k) (SLB_POOL_CNT_BASE + (k) * SLB_POOL_CNT_STRIDE + 4u)

#define SLB_GHDRM_USED 0x9420u
#define SLB_GHDRM_USED_WM 0x9424u
#define SLB_TOTAL 0x9428u
#define SLB_TOTAL_WM 0x942Cu

#define SLB_COUNTER_MASK 0xFFFFu
#define SLB_PG_POOL_MASK 0x3u

/* statistics, 32-bit event counters that wrap, read-write and zero after reset */
#define SLB_DROP_PG(pg) (0xA000u + 4u * (pg))
#define SLB_ECN_MARK(q) (0xA200u + 4u * (q))
#define SLB_PFC_TX(port) (0xA400u + 4u * (port))
#define SLB_PFC_RX(port) (0xA440u + 4u * (port))
#define SLB_PAUSE_RX(port) (0xA480u + 4u * (port))
#define SLB_RX_REJECT(port) (0xA4C0u + 4u * (port))
#define SLB_WD_STORM(port) (0xA500u + 4u * (port))
#define SLB_DROP_REASON(r) (0xA540u + 4u * (r))
#define SLB_REJECT_REASON(r) (0xA560u + 4u * (r))

#define SLB_STAT_MASK 0xFFFFFFFFu
#define SLB_STAT_RESET 0x0u

/* admission drop reasons, 1 to 5 */
#define SLB_DROP_BAD_LEN 1u
#define SLB_DROP_PORT_OFF 2u
#define SLB_DROP_BUF_FULL 3u
#define SLB_DROP_LOSSY 4u
#define SLB_DROP_LOSSLESS 5u

/* frame reject reasons, 1 to 6 */
#define SLB_REJECT_BAD 1u
#define SLB_REJECT_LENGTH 2u
#define SLB_REJECT_DA 3u
#define SLB_REJECT_ETHERTYPE 4u
#define SLB_REJECT_OPCODE 5u
#define SLB_REJECT_MODE 6u

#endif
