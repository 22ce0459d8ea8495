/* Boneset-QEC register map (APB4, 32-bit registers at byte offsets) */
#ifndef BSQ_REGS_H
#define BSQ_REGS_H

#define BSQ_ID_VALUE 0x42535101u

/* Offsets */
#define BSQ_ID_OFFSET 0x000u
#define BSQ_CTRL_OFFSET 0x004u
#define BSQ_DISTANCE_OFFSET 0x008u
#define BSQ_BASIS_OFFSET 0x00Cu
#define BSQ_COMMIT_OFFSET 0x010u
#define BSQ_BUFFER_OFFSET 0x014u
#define BSQ_WEIGHT_OFFSET 0x018u
#define BSQ_LAT_BOUND_OFFSET 0x01Cu
#define BSQ_FAULT_OFFSET 0x020u
#define BSQ_IRQ_EN_OFFSET 0x024u
#define BSQ_STATUS_OFFSET 0x028u
#define BSQ_LAT_MAX_OFFSET 0x02Cu
#define BSQ_LAT_LAST_OFFSET 0x030u
#define BSQ_LATE_COUNT_OFFSET 0x034u

/* Statistics counters, present only in builds with statistics */
#define BSQ_WINDOWS_OFFSET 0x040u
#define BSQ_LOST_OFFSET 0x044u
#define BSQ_DEFECTS_OFFSET 0x048u
#define BSQ_PAIRS_OFFSET 0x04Cu
#define BSQ_GROWTH_STEPS_OFFSET 0x050u
#define BSQ_BUSY_OFFSET 0x054u
#define BSQ_STALLS_OFFSET 0x058u
#define BSQ_CYCLES_OFFSET 0x05Cu
#define BSQ_COUNTER_MAX 0xFFFFFFFFu

/* Reset values */
#define BSQ_CTRL_RESET 0x1u
#define BSQ_DISTANCE_RESET 17u
#define BSQ_BASIS_RESET 0u
#define BSQ_COMMIT_RESET 17u
#define BSQ_BUFFER_RESET 17u
#define BSQ_WEIGHT_RESET 0x202u
#define BSQ_LAT_BOUND_RESET 1200u
#define BSQ_FAULT_RESET 0u
#define BSQ_IRQ_EN_RESET 0u

/* CTRL. CLEAR zeroes LAT_MAX, LAT_LAST, LATE_COUNT and the statistics
   counters of builds that have them. */
#define BSQ_CTRL_EDGE_LIST_SHIFT 0u
#define BSQ_CTRL_EDGE_LIST_MASK 0x1u
#define BSQ_CTRL_CLEAR_SHIFT 1u
#define BSQ_CTRL_CLEAR_MASK 0x2u

/* DISTANCE: odd, 3 to 17 */
#define BSQ_DISTANCE_D_SHIFT 0u
#define BSQ_DISTANCE_D_MASK 0x1Fu
#define BSQ_DISTANCE_MIN 3u
#define BSQ_DISTANCE_MAX 17u

/* BASIS */
#define BSQ_BASIS_Z_SHIFT 0u
#define BSQ_BASIS_Z_MASK 0x1u
#define BSQ_BASIS_X 0u
#define BSQ_BASIS_Z 1u

/* COMMIT and BUFFER: 1 to 32 each, C + B at most 34 for a session */
#define BSQ_COMMIT_C_SHIFT 0u
#define BSQ_COMMIT_C_MASK 0x3Fu
#define BSQ_COMMIT_MIN 1u
#define BSQ_COMMIT_MAX 32u
#define BSQ_BUFFER_B_SHIFT 0u
#define BSQ_BUFFER_B_MASK 0x3Fu
#define BSQ_BUFFER_MIN 1u
#define BSQ_BUFFER_MAX 32u
#define BSQ_WINDOW_SUM_MAX 34u

/* WEIGHT: each field 2 or 3 */
#define BSQ_WEIGHT_SPACE_SHIFT 0u
#define BSQ_WEIGHT_SPACE_MASK 0x3u
#define BSQ_WEIGHT_TIME_SHIFT 8u
#define BSQ_WEIGHT_TIME_MASK 0x300u
#define BSQ_WEIGHT_MIN 2u
#define BSQ_WEIGHT_MAX 3u

/* LAT_BOUND: 1 to 65535 cycles */
#define BSQ_LAT_BOUND_SHIFT 0u
#define BSQ_LAT_BOUND_MASK 0xFFFFu
#define BSQ_LAT_BOUND_MIN 1u
#define BSQ_LAT_BOUND_MAX 65535u

/* FAULT (write 1 to clear) and IRQ_EN share the bit layout */
#define BSQ_FAULT_MALFORMED (1u << 0)
#define BSQ_FAULT_REFUSED (1u << 1)
#define BSQ_FAULT_CLUSTERS (1u << 2)
#define BSQ_FAULT_FRONTIER (1u << 3)
#define BSQ_FAULT_ERASURE (1u << 4)
#define BSQ_FAULT_RING_GUARD (1u << 5)
#define BSQ_FAULT_LATE (1u << 6)
#define BSQ_FAULT_MASK 0x7Fu

/* STATUS */
#define BSQ_STATUS_SESSION_OPEN (1u << 0)
#define BSQ_STATUS_ENGINE_BUSY (1u << 1)
#define BSQ_STATUS_MASK 0x3u

/* LAT_MAX and LAT_LAST */
#define BSQ_LATENCY_SHIFT 0u
#define BSQ_LATENCY_MASK 0xFFFFu

/* Legality of a value written to a session register */
#define BSQ_DISTANCE_LEGAL(d)                                         \
  (((d) & 1u) != 0u && (d) >= BSQ_DISTANCE_MIN && (d) <= BSQ_DISTANCE_MAX)
#define BSQ_WINDOW_LEN_LEGAL(n) ((n) >= 1u && (n) <= 32u)
#define BSQ_WEIGHT_LEGAL(w) ((w) >= BSQ_WEIGHT_MIN && (w) <= BSQ_WEIGHT_MAX)
#define BSQ_SESSION_LEGAL(c, b) ((c) + (b) <= BSQ_WINDOW_SUM_MAX)

#endif
