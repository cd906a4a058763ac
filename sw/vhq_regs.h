/* ============================================================================
 * vhq_regs.h
 * Vanikoro-HQoS register map and table row formats
 * ============================================================================
 */

#ifndef VHQ_REGS_H
#define VHQ_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ----------------------------------------------------------------------------
 */

#define VHQ_ID                0x000u
#define VHQ_CTRL              0x004u
#define VHQ_STATUS            0x008u
#define VHQ_IRQ_STATUS        0x00Cu
#define VHQ_IRQ_ENABLE        0x010u
#define VHQ_COMMIT            0x014u
#define VHQ_RECONCILE_LEN     0x018u
#define VHQ_RSP_TIMEOUT       0x01Cu
#define VHQ_ERRLOG_STATUS     0x030u
#define VHQ_ERRLOG_POP        0x034u
#define VHQ_ERRLOG_REC        0x038u
#define VHQ_ERRLOG_TIME_LO    0x03Cu
#define VHQ_ERRLOG_TIME_HI    0x040u
#define VHQ_ERRLOG_DROPPED    0x044u
#define VHQ_IND_ADDR          0x080u
#define VHQ_IND_CMD           0x084u
#define VHQ_IND_STALE         0x088u
#define VHQ_IND_DATA(n)       (0x100u + 4u * (uint32_t)(n))
#define VHQ_IND_WORDS         32u
#define VHQ_SHAPER_REKEYS     0x2E4u
#define VHQ_REKEYS            0x3C0u

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */

#define VHQ_ID_VALUE               0x56485101u
#define VHQ_RECONCILE_LEN_RESET    64u
#define VHQ_RSP_TIMEOUT_RESET      1024u

/* ----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------
 */

/* CTRL */
#define VHQ_CTRL_SCHED_ENABLE            (1u << 0)

/* STATUS */
#define VHQ_STATUS_INIT_DONE             (1u << 0)
#define VHQ_STATUS_ACTIVE_BANK           (1u << 1)
#define VHQ_STATUS_COMMIT_BUSY           (1u << 2)
#define VHQ_STATUS_COMMIT_REFUSED        (1u << 3)
#define VHQ_STATUS_ERRLOG_NONEMPTY       (1u << 4)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define VHQ_IRQ_ERROR                    (1u << 0)
#define VHQ_IRQ_ERRLOG_OVERFLOW          (1u << 1)
#define VHQ_IRQ_COMMIT_DONE              (1u << 2)
#define VHQ_IRQ_COMMIT_REFUSED           (1u << 3)
#define VHQ_IRQ_CORRECTED                (1u << 4)
#define VHQ_IRQ_UNCORRECTED              (1u << 5)
#define VHQ_IRQ_AUDIT                    (1u << 6)
#define VHQ_IRQ_WATCHDOG                 (1u << 7)
#define VHQ_IRQ_PROTOCOL                 (1u << 8)
#define VHQ_IRQ_REBUILT                  (1u << 9)
#define VHQ_IRQ_GATE_SWITCH              (1u << 10)
#define VHQ_IRQ_GATE_ERROR               (1u << 11)
#define VHQ_IRQ_SHAPER                   (1u << 12)
#define VHQ_IRQ_MODE_MOVED               (1u << 13)
#define VHQ_IRQ_MODE_REFUSED             (1u << 14)
#define VHQ_IRQ_STATS                    (1u << 15)
#define VHQ_IRQ_ALL                      0xFFFFu

/* COMMIT */
#define VHQ_COMMIT_START                 (1u << 0)

/* RECONCILE_LEN and RSP_TIMEOUT */
#define VHQ_RECONCILE_LEN_MASK           0x3FFFu
#define VHQ_RSP_TIMEOUT_MASK             0xFFFFu

/* ERRLOG_STATUS */
#define VHQ_ERRLOG_STATUS_ENTRIES(v)     ((uint32_t)(v) & 0xFFFFu)
#define VHQ_ERRLOG_STATUS_OVERFLOWS(v)   (((uint32_t)(v) >> 16) & 0xFFFFu)

/* ERRLOG_POP */
#define VHQ_ERRLOG_POP_POP               (1u << 0)
#define VHQ_ERRLOG_POP_CLEAR             (1u << 1)

/* ERRLOG_REC */
#define VHQ_ERRLOG_REC_CAUSE(v)          ((uint32_t)(v) & 0x1Fu)
#define VHQ_ERRLOG_REC_SOURCE(v)         (((uint32_t)(v) >> 8) & 0xFu)
#define VHQ_ERRLOG_REC_RAM(v)            (((uint32_t)(v) >> 12) & 0xFu)
#define VHQ_ERRLOG_REC_INDEX(v)          (((uint32_t)(v) >> 16) & 0x3FFFu)
#define VHQ_ERRLOG_REC_VALID             (1u << 31)

/* ERRLOG_DROPPED */
#define VHQ_ERRLOG_DROPPED_QTAB(v)       ((uint32_t)(v) & 0xFFFFu)

/* IND_ADDR */
#define VHQ_IND_ADDR_VALUE(table, row) \
  ((((uint32_t)(table) & 0x1Fu) << 16) | ((uint32_t)(row) & 0xFFFFu))

/* IND_CMD, write */
#define VHQ_IND_CMD_READ                 (1u << 0)
#define VHQ_IND_CMD_WRITE                (1u << 1)

/* IND_CMD, read */
#define VHQ_IND_CMD_BUSY                 (1u << 0)
#define VHQ_IND_CMD_DONE                 (1u << 1)
#define VHQ_IND_CMD_ERROR                (1u << 2)

/* IND_STALE */
#define VHQ_IND_STALE_COUNT(v)           ((uint32_t)(v) & 0xFFFFu)

/* ----------------------------------------------------------------------------
 * Indirect tables
 * ----------------------------------------------------------------------------
 */

#define VHQ_TBL_SUB_CFG          0u
#define VHQ_TBL_GROUP_CFG        1u
#define VHQ_TBL_CLASS_PROFILE    2u
#define VHQ_TBL_PORT_CFG         3u
#define VHQ_TBL_SUB_CFG_ACT      4u
#define VHQ_TBL_GROUP_CFG_ACT    5u
#define VHQ_TBL_CLASS_PROF_ACT   6u
#define VHQ_TBL_PORT_CFG_ACT     7u
#define VHQ_TBL_COUNTS           8u
#define VHQ_TBL_HEAD_CACHE       9u
#define VHQ_TBL_BACKLOG          10u
#define VHQ_TBL_TRACKER          11u
#define VHQ_TBL_CLASS_ROW        12u
#define VHQ_TBL_RING             13u
#define VHQ_TBL_GROUP_STATE      14u
#define VHQ_TBL_SHAPER_PROF      15u
#define VHQ_TBL_SHAPER_PROF_ACT  16u
#define VHQ_TBL_SHAPER_STATE     17u
#define VHQ_TBL_GATE_LIST        18u
#define VHQ_TBL_GATE_LIST_ACT    19u
#define VHQ_TBL_GATE_PORT        20u
#define VHQ_TBL_STATS            21u
#define VHQ_TBL_HEAD_LENGTH      22u
#define VHQ_TBL_INTEG            23u
#define VHQ_TBL_HEAP_BIND        24u
#define VHQ_TBL_HEAP             25u

/* Active table of a shadow table */
#define VHQ_TBL_ACTIVE(shadow)   ((shadow) + 4u)

#define VHQ_CLASS_PROFILES       16u

/* ----------------------------------------------------------------------------
 * Configuration row formats
 * ----------------------------------------------------------------------------
 * Each field is given as its lowest row bit (_LSB) and its width (_W). Row
 * bit n is bit n % 32 of IND_DATA[n / 32].
 */

/* SUB_CFG, 82 bits */
#define VHQ_SUB_CFG_BITS                 82u
#define VHQ_SUB_CFG_SHAPER_PROFILE_LSB   0u
#define VHQ_SUB_CFG_SHAPER_PROFILE_W     6u
#define VHQ_SUB_CFG_CLASS_PROFILE_LSB    6u
#define VHQ_SUB_CFG_CLASS_PROFILE_W      4u
#define VHQ_SUB_CFG_QUANTUM_RECIP_LSB    10u
#define VHQ_SUB_CFG_QUANTUM_RECIP_W      24u
#define VHQ_SUB_CFG_QUANTUM_LSB          34u
#define VHQ_SUB_CFG_QUANTUM_W            16u
#define VHQ_SUB_CFG_RECIP_WEIGHT_LSB     50u
#define VHQ_SUB_CFG_RECIP_WEIGHT_W       24u
#define VHQ_SUB_CFG_GROUP_LSB            74u
#define VHQ_SUB_CFG_GROUP_W              8u

/* GROUP_CFG, 35 bits */
#define VHQ_GROUP_CFG_BITS               35u
#define VHQ_GROUP_CFG_SHAPER_PROFILE_LSB 0u
#define VHQ_GROUP_CFG_SHAPER_PROFILE_W   6u
#define VHQ_GROUP_CFG_HEAP_LSB           6u
#define VHQ_GROUP_CFG_HEAP_W             3u
#define VHQ_GROUP_CFG_RECIP_WEIGHT_LSB   9u
#define VHQ_GROUP_CFG_RECIP_WEIGHT_W     24u
#define VHQ_GROUP_CFG_MODE_LSB           33u
#define VHQ_GROUP_CFG_MODE_W             2u
#define VHQ_GROUP_MODE_DWRR              0u
#define VHQ_GROUP_MODE_WF2QP             1u
#define VHQ_GROUP_MODE_AUTO              2u

/* CLASS_PROFILE, 144 bits: weight of class c (2 to 7) */
#define VHQ_CLASS_PROFILE_BITS           144u
#define VHQ_CLASS_PROFILE_WEIGHT_LSB(c)  (24u * ((uint32_t)(c) - 2u))
#define VHQ_CLASS_PROFILE_WEIGHT_W       24u

/* PORT_CFG, 34 bits */
#define VHQ_PORT_CFG_BITS                34u
#define VHQ_PORT_CFG_TX_LATENCY_NS_LSB   0u
#define VHQ_PORT_CFG_TX_LATENCY_NS_W     16u
#define VHQ_PORT_CFG_LEAD_WINDOW_NS_LSB  16u
#define VHQ_PORT_CFG_LEAD_WINDOW_NS_W    16u
#define VHQ_PORT_CFG_RATE_LSB            32u
#define VHQ_PORT_CFG_RATE_W              2u
#define VHQ_RATE_100M                    0u
#define VHQ_RATE_1G                      1u
#define VHQ_RATE_10G                     2u
#define VHQ_RATE_25G                     3u

/* Reciprocal weights are in units of 1/256 */
#define VHQ_RECIP_ONE                    256u

/* ----------------------------------------------------------------------------
 * Error records
 * ----------------------------------------------------------------------------
 */

#define VHQ_ERR_RSP_UNMATCHED    1u
#define VHQ_ERR_RSP_TIMEOUT      2u
#define VHQ_ERR_LEN_INVALID      3u
#define VHQ_ERR_COUNT_OVERFLOW   4u
#define VHQ_ERR_RAM_CORRECTED    5u
#define VHQ_ERR_RAM_UNCORRECTED  6u
#define VHQ_ERR_CFG_SHADOW_BAD   7u
#define VHQ_ERR_RSP_LENGTH       8u
#define VHQ_ERR_QUEUE_RANGE      9u
#define VHQ_ERR_GROUP_EVENT      10u
#define VHQ_ERR_NO_ENGINE        11u

#define VHQ_SRC_QTAB             0u
#define VHQ_SRC_CSEL             1u
#define VHQ_SRC_DWRR             2u
#define VHQ_SRC_PORT             3u
#define VHQ_SRC_RECONF           4u
#define VHQ_SRC_CSR              5u
#define VHQ_SRC_HEAP             6u

/* RAM field of a RECONF record, and the engine of a HEAP record */
#define VHQ_RECONF_RAM_BINDING     8u
#define VHQ_HEAP_REC_ENGINE(index) (((uint32_t)(index) >> 11) & 0x7u)
#define VHQ_RECONF_RAM_TABLE(ram)  ((uint32_t)(ram) & 0x3u)
#define VHQ_RECONF_RAM_BANK(ram)   (((uint32_t)(ram) >> 2) & 0x1u)

#define VHQ_ERRLOG_DEPTH         32u
#define VHQ_IND_TIMEOUT_CYCLES   256u

/* ----------------------------------------------------------------------------
 * Statistics
 * ----------------------------------------------------------------------------
 */

#define VHQ_STATS_CTRL                   0x200u
#define VHQ_STATS_CLEARED                0x204u
#define VHQ_STATS_QUEUES                 0x208u

#define VHQ_STATS_CTRL_RESET             0x1u
#define VHQ_STATS_CTRL_COUNT_ENABLE      (1u << 0)
#define VHQ_STATS_CTRL_CLEAR_ON_READ     (1u << 1)
#define VHQ_STATS_CLEARED_COUNT(v)       ((uint32_t)(v) & 0xFFFFu)

/* STATS, 128 bits: row q holds queue q */
#define VHQ_STATS_BITS                   128u
#define VHQ_STATS_BYTES_LSB              0u
#define VHQ_STATS_BYTES_W                64u
#define VHQ_STATS_PACKETS_LSB            64u
#define VHQ_STATS_PACKETS_W              64u

#define VHQ_ERR_STATS_CLEARED            27u
#define VHQ_SRC_STATS                    9u

/* ----------------------------------------------------------------------------
 * Gates
 * ----------------------------------------------------------------------------
 */

#define VHQ_GATE_LEAD                    0x240u
#define VHQ_GATE_HORIZON                 0x244u
#define VHQ_GATE_CHANGE                  0x248u
#define VHQ_GATE_PENDING                 0x24Cu
#define VHQ_GATE_BANK                    0x250u
#define VHQ_GATE_ACTIVE                  0x254u
#define VHQ_GATE_LATE                    0x258u
#define VHQ_GATE_HALTED                  0x25Cu
#define VHQ_GATE_OPEN(n)                 (0x260u + 4u * (uint32_t)(n))

#define VHQ_GATE_HORIZON_RESET           0x00100000u
#define VHQ_GATE_NS_MASK                 0x3FFFFFFFu
#define VHQ_GATE_PORT_BIT(p)             (1u << (p))
#define VHQ_GATE_OPEN_CLASSES(v, p)      (((uint32_t)(v) >> (8u * ((p) & 3u))) & 0xFFu)

/* GATE_LIST and GATE_LIST_ACT, 40 bits: row p * 256 + e is entry e of port p */
#define VHQ_GATE_ENTRIES                 256u
#define VHQ_GATE_LIST_BITS               40u
#define VHQ_GATE_LIST_ROW(p, e)          ((uint32_t)(p) * VHQ_GATE_ENTRIES + (uint32_t)(e))
#define VHQ_GATE_LIST_GATES_LSB          0u
#define VHQ_GATE_LIST_GATES_W            8u
#define VHQ_GATE_LIST_INTERVAL_LSB       8u
#define VHQ_GATE_LIST_INTERVAL_W         32u

/* GATE_PORT, 246 bits: row p is port p */
#define VHQ_GATE_PORT_BITS               246u
#define VHQ_GATE_PORT_BASE_LSB           0u
#define VHQ_GATE_PORT_BASE_W             64u
#define VHQ_GATE_PORT_CYCLE_LSB          64u
#define VHQ_GATE_PORT_CYCLE_W            32u
#define VHQ_GATE_PORT_LENGTH_LSB         96u
#define VHQ_GATE_PORT_LENGTH_W           9u
#define VHQ_GATE_PORT_TAKE_LSB           128u
#define VHQ_GATE_PORT_TAKE_W             64u
#define VHQ_GATE_PORT_RUN_CYCLE_LSB      192u
#define VHQ_GATE_PORT_RUN_LENGTH_LSB     224u
#define VHQ_GATE_PORT_PENDING_BIT        240u
#define VHQ_GATE_PORT_BANK_BIT           241u
#define VHQ_GATE_PORT_STATE_LSB          242u
#define VHQ_GATE_PORT_LATE_BIT           244u
#define VHQ_GATE_PORT_WALK_BANK_BIT      245u

#define VHQ_GATE_STATE_FREE              0u
#define VHQ_GATE_STATE_RUN               1u
#define VHQ_GATE_STATE_HALT              2u

#define VHQ_ERR_GATE_LIST                21u
#define VHQ_ERR_GATE_FIT                 22u
#define VHQ_ERR_GATE_LATE                23u
#define VHQ_SRC_GATE                     8u
#define VHQ_GATE_RAM_LIST                0u
#define VHQ_GATE_RAM_PORT                1u
#define VHQ_GATE_REC_PORT(index)         (((uint32_t)(index) >> 8) & 0xFu)
#define VHQ_GATE_REC_ENTRY(index)        ((uint32_t)(index) & 0xFFu)

/* ----------------------------------------------------------------------------
 * Integrity
 * ----------------------------------------------------------------------------
 */

#define VHQ_INTEG_CTRL                   0x300u
#define VHQ_INTEG_WATCHDOG_LIMIT         0x304u
#define VHQ_INTEG_QTAB_SCRUB             0x308u
#define VHQ_INTEG_WATCHDOG_LAST          0x30Cu
#define VHQ_INTEG_RECORDS_LOST           0x310u
#define VHQ_INTEG_COUNT(n)               (0x320u + 4u * (uint32_t)(n))

#define VHQ_INTEG_CTRL_RESET             0x1u
#define VHQ_INTEG_CTRL_QTAB_SCRUB        (1u << 0)
#define VHQ_INTEG_LIMIT_MASK             0x7FFFFFu
#define VHQ_INTEG_SCRUB_PASSES(v)        ((uint32_t)(v) & 0xFFFFu)
#define VHQ_INTEG_SCRUB_ROW(v)           (((uint32_t)(v) >> 16) & 0x7FFu)
#define VHQ_INTEG_LAST_GROUP(v)          ((uint32_t)(v) & 0xFFu)
#define VHQ_INTEG_LAST_SEEN              (1u << 31)
#define VHQ_INTEG_COUNT_VALUE(v)         ((uint32_t)(v) & 0xFFFFFFu)
#define VHQ_INTEG_COUNT_SATURATED        (1u << 31)

/* COUNT(n) */
#define VHQ_INTEG_CNT_CORRECTED          0u
#define VHQ_INTEG_CNT_UNCORRECTED        1u
#define VHQ_INTEG_CNT_REPAIRED           2u
#define VHQ_INTEG_CNT_UNMATCHED          3u
#define VHQ_INTEG_CNT_TIMEOUT            4u
#define VHQ_INTEG_CNT_RSP_LENGTH         5u
#define VHQ_INTEG_CNT_WATCHDOG           6u
#define VHQ_INTEG_CNT_AUDIT              7u
#define VHQ_INTEG_COUNTERS               8u

/* RAM field of records with source INTEG */
#define VHQ_INTEG_RAM_NONE               0u
#define VHQ_INTEG_RAM_BACKLOG            1u
#define VHQ_INTEG_RAM_AGE                2u
#define VHQ_INTEG_RAM_REBUILD            4u
#define VHQ_INTEG_RAM_MIRROR             5u
#define VHQ_INTEG_RAM_LAST_HEAD          6u
#define VHQ_INTEG_RAM_LOCATION           7u

/* Subscriber locations of table 23, eight subscribers per row */
#define VHQ_LOC_UNFILED                  0u
#define VHQ_LOC_STRUCT                   1u
#define VHQ_LOC_HEAD                     2u
#define VHQ_LOC_WHEEL                    3u
#define VHQ_LOC_DEFERRED                 4u
#define VHQ_LOC_ROW_SUBS                 8u

/* Quarantine and rebuild */
#define VHQ_REBUILD_CTRL                 0x340u
#define VHQ_REBUILD_START                0x344u
#define VHQ_REBUILD_LAST                 0x348u
#define VHQ_REBUILD_CYCLES               0x34Cu
#define VHQ_REBUILD_COUNT                0x350u
#define VHQ_REBUILD_CHILDREN             0x354u

#define VHQ_REBUILD_CTRL_RESET           0x1u
#define VHQ_REBUILD_CTRL_ENABLE          (1u << 0)
#define VHQ_REBUILD_CTRL_WATCHDOG        (1u << 1)
#define VHQ_REBUILD_START_REQUEST        (1u << 31)
#define VHQ_REBUILD_START_GROUP(g)       ((uint32_t)(g) & 0xFFu)
#define VHQ_REBUILD_LAST_GROUP(v)        ((uint32_t)(v) & 0xFFu)
#define VHQ_REBUILD_LAST_HEADLESS        (1u << 30)
#define VHQ_REBUILD_LAST_SEEN            (1u << 31)
#define VHQ_REBUILD_CYCLES_VALUE(v)      ((uint32_t)(v) & 0xFFFFFu)
#define VHQ_REBUILD_COUNT_VALUE(v)       ((uint32_t)(v) & 0xFFFFu)
#define VHQ_REBUILD_CHILDREN_VALUE(v)    ((uint32_t)(v) & 0xFFFu)

/* ----------------------------------------------------------------------------
 * Group modes and heap engines
 * ----------------------------------------------------------------------------
 */

#define VHQ_MODE_STATUS                  0x380u
#define VHQ_MODE_REFUSED                 0x384u
#define VHQ_MODE_THRESHOLD               0x388u
#define VHQ_MODE_MOVES                   0x38Cu
#define VHQ_MODE_MOVE_LAST               0x390u
#define VHQ_MODE_ENGINES                 0x394u
#define VHQ_MODE_HELD                    0x398u

#define VHQ_MODE_THRESHOLD_RESET         0x01000040u
#define VHQ_MODE_STATUS_NO_ENGINE        (1u << 0)
#define VHQ_MODE_STATUS_MOVING           (1u << 1)
#define VHQ_MODE_STATUS_HIGH_REFUSED     (1u << 2)
#define VHQ_MODE_STATUS_MOVING_GROUP(v)  (((uint32_t)(v) >> 8) & 0xFFu)
#define VHQ_MODE_STATUS_REFUSED_GROUP(v) (((uint32_t)(v) >> 16) & 0xFFu)
#define VHQ_MODE_STATUS_HIGH_GROUP(v)    (((uint32_t)(v) >> 24) & 0xFFu)
#define VHQ_MODE_HELD_HIGH_REFUSED(v)    ((uint32_t)(v) & 0xFFFFu)
#define VHQ_MODE_REFUSED_COUNT(v)        ((uint32_t)(v) & 0xFFFFu)
#define VHQ_MODE_GUARDED_COUNT(v)        (((uint32_t)(v) >> 16) & 0xFFFFu)
#define VHQ_MODE_LOW(v)                  ((uint32_t)(v) & 0x1FFu)
#define VHQ_MODE_HIGH(v)                 (((uint32_t)(v) >> 16) & 0x1FFu)
#define VHQ_MODE_THRESHOLDS(low, high)   (((uint32_t)(low) & 0x1FFu) | (((uint32_t)(high) & 0x1FFu) << 16))
#define VHQ_MODE_MIGRATIONS(v)           ((uint32_t)(v) & 0xFFFFu)
#define VHQ_MODE_IDLE_MOVES(v)           (((uint32_t)(v) >> 16) & 0xFFFFu)
#define VHQ_MODE_LAST_CYCLES(v)          ((uint32_t)(v) & 0xFFFFu)
#define VHQ_MODE_LAST_CHILDREN(v)        (((uint32_t)(v) >> 16) & 0xFFFu)
#define VHQ_MODE_ENGINES_BOUND(v)        ((uint32_t)(v) & 0xFFu)
#define VHQ_MODE_ENGINES_CLEARING(v)     (((uint32_t)(v) >> 8) & 0xFFu)
#define VHQ_MODE_ENGINES_QUARANTINE(v)   (((uint32_t)(v) >> 16) & 0xFFu)

/* HEAP_BIND, 22 bits: row g is group g */
#define VHQ_HEAP_BIND_BITS               22u
#define VHQ_HEAP_BIND_HEAP               (1u << 0)
#define VHQ_HEAP_BIND_ENGINE(v)          (((uint32_t)(v) >> 1) & 0x7u)
#define VHQ_HEAP_BIND_MODE(v)            (((uint32_t)(v) >> 4) & 0x3u)
#define VHQ_HEAP_BIND_WANTS_HEAP         (1u << 6)
#define VHQ_HEAP_BIND_WAITING            (1u << 7)
#define VHQ_HEAP_BIND_GUARDED            (1u << 8)
#define VHQ_HEAP_BIND_MOVING             (1u << 9)
#define VHQ_HEAP_BIND_ACTIVE(v)          (((uint32_t)(v) >> 10) & 0xFFFu)

#define VHQ_ERR_MOVE_REFUSED             18u
#define VHQ_ERR_MIGRATION                19u
#define VHQ_RECONF_RAM_BINDING           8u
#define VHQ_RECONF_RAM_LAST_HEAD         9u

#endif /* VHQ_REGS_H */
