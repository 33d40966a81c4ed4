#ifndef IL_L1CALO_REGS_H
#define IL_L1CALO_REGS_H

/*
 * Register map of the Ilish-L1Calo APB4 slave. Addresses are byte offsets of
 * 32-bit registers. Field masks are given in place, so a field reads as
 * (value & MASK) >> SHIFT.
 */

#define IL_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define IL_FIELD_PUT(field, x) (((unsigned int)(x) << field##_SHIFT) & field##_MASK)

/* control registers */
#define IL_ID 0x0000u
#define IL_ID_VALUE 0x494C4331u

#define IL_CTRL 0x0004u
#define IL_CTRL_COMMIT_REQUEST_SHIFT 0
#define IL_CTRL_COMMIT_REQUEST_MASK 0x00000001u
#define IL_CTRL_RESTART_SHIFT 1
#define IL_CTRL_RESTART_MASK 0x00000002u

#define IL_STATUS 0x0008u
#define IL_STATUS_RESET 0x00000004u
#define IL_STATUS_RUNNING_SHIFT 0
#define IL_STATUS_RUNNING_MASK 0x00000001u
#define IL_STATUS_DRAINING_SHIFT 1
#define IL_STATUS_DRAINING_MASK 0x00000002u
#define IL_STATUS_WAITING_SHIFT 2
#define IL_STATUS_WAITING_MASK 0x00000004u
#define IL_STATUS_COMMIT_PENDING_SHIFT 3
#define IL_STATUS_COMMIT_PENDING_MASK 0x00000008u
#define IL_STATUS_COMMIT_DEFERRED_SHIFT 4
#define IL_STATUS_COMMIT_DEFERRED_MASK 0x00000010u
#define IL_STATUS_EPOCH_SHIFT 5
#define IL_STATUS_EPOCH_MASK 0x00000020u

/* IRQ_STATUS and IRQ_ENABLE share the bit layout */
#define IL_IRQ_STATUS 0x000Cu
#define IL_IRQ_ENABLE 0x0010u
#define IL_IRQ_MASK 0x000000FFu
#define IL_IRQ_COMMIT_DONE_SHIFT 0
#define IL_IRQ_COMMIT_DONE_MASK 0x00000001u
#define IL_IRQ_CZ_IGNORED_SHIFT 1
#define IL_IRQ_CZ_IGNORED_MASK 0x00000002u
#define IL_IRQ_LINK_ERROR_SHIFT 2
#define IL_IRQ_LINK_ERROR_MASK 0x00000004u
#define IL_IRQ_SELFCHECK_SHIFT 3
#define IL_IRQ_SELFCHECK_MASK 0x00000008u
#define IL_IRQ_DERAND_OVERFLOW_SHIFT 4
#define IL_IRQ_DERAND_OVERFLOW_MASK 0x00000010u
#define IL_IRQ_WINDOW_ERROR_SHIFT 5
#define IL_IRQ_WINDOW_ERROR_MASK 0x00000020u
#define IL_IRQ_SPY_DONE_SHIFT 6
#define IL_IRQ_SPY_DONE_MASK 0x00000040u
#define IL_IRQ_HOT_TOWER_SHIFT 7
#define IL_IRQ_HOT_TOWER_MASK 0x00000080u

#define IL_BCID 0x0014u
#define IL_BCID_SHIFT 0
#define IL_BCID_MASK 0x00000FFFu

#define IL_SLOT_INDEX 0x0018u
#define IL_SLOT_INDEX_SHIFT 0
#define IL_SLOT_INDEX_MASK 0x0000FFFFu

/* counters: 32 bits, saturating, cleared by any write */
#define IL_CZ_IGNORED_COUNT 0x001Cu
#define IL_DEFER_COUNT 0x0020u
#define IL_COMMIT_COUNT 0x0024u
#define IL_REFUSED_COUNT 0x0028u
#define IL_COUNTER_MAX 0xFFFFFFFFu

#define IL_SCRATCH 0x002Cu

/* shadow registers, taken into effect by a commit */
#define IL_CLASS_CODES 6
#define IL_CLASS_CFG(c) (0x0100u + 4u * ((unsigned int)(c) - 1u)) /* c = 1 to 6 */
#define IL_CLASS_CFG_THRESHOLD_SHIFT 0
#define IL_CLASS_CFG_THRESHOLD_MASK 0x00000FFFu
#define IL_CLASS_CFG_ELECTRON_SHIFT 16
#define IL_CLASS_CFG_ELECTRON_MASK 0x00010000u
#define IL_CLASS_CFG_RESET(c) (0x00010000u | (16u * (unsigned int)(c)))

#define IL_QUIET_BOUND 0x0118u
#define IL_QUIET_BOUND_SHIFT 0
#define IL_QUIET_BOUND_MASK 0x00000FFFu
#define IL_QUIET_BOUND_RESET 8u

#define IL_BAND_EDGES 5
#define IL_BAND_EDGE(i) (0x0120u + 4u * (unsigned int)(i)) /* i = 0 to 4 */
#define IL_BAND_EDGE_SHIFT 0
#define IL_BAND_EDGE_MASK 0x00000FFFu
#define IL_BAND_EDGE_RESET(i) (64u * ((unsigned int)(i) + 1u))

#define IL_BANDS 6
#define IL_RATIO_CUT(b) (0x0140u + 4u * (unsigned int)(b)) /* b = 0 to 5 */
#define IL_RATIO_CUT_SHIFT 0
#define IL_RATIO_CUT_MASK 0x000000FFu
#define IL_RATIO_CUT_RESET 64u

#define IL_PLANE_CTRL 0x0160u
#define IL_PLANE_CTRL_ENABLE_SHIFT 0
#define IL_PLANE_CTRL_ENABLE_MASK 0x0000003Fu
#define IL_PLANE_CTRL_ENABLE_PLANE(p) (1u << ((unsigned int)(p) - 1u)) /* p = 1 to 6 */
#define IL_PLANE_CTRL_SELFCHECK_SHIFT 8
#define IL_PLANE_CTRL_SELFCHECK_MASK 0x00000100u
#define IL_PLANE_CTRL_SELFCHECK_THRESHOLD_SHIFT 16
#define IL_PLANE_CTRL_SELFCHECK_THRESHOLD_MASK 0x00070000u
#define IL_PLANE_CTRL_RESET 0x0001003Fu

#define IL_JET_SEED 0x0164u
#define IL_JET_SEED_SHIFT 0
#define IL_JET_SEED_MASK 0x00007FFFu
#define IL_JET_SEED_RESET 32u

#define IL_SUM_THRESHOLD 0x0168u
#define IL_SUM_THRESHOLD_SHIFT 0
#define IL_SUM_THRESHOLD_MASK 0x00001FFFu
#define IL_SUM_THRESHOLD_RESET 0u

#define IL_READOUT 0x016Cu
#define IL_READOUT_LATENCY_SHIFT 0
#define IL_READOUT_LATENCY_MASK 0x000001FFu
#define IL_READOUT_WINDOW_SHIFT 16
#define IL_READOUT_WINDOW_MASK 0x00030000u
#define IL_READOUT_RESET 0x00010064u

/* link L in bit (L mod 32) of word L / 32 */
#define IL_LINKS 36
#define IL_LINK_MASK_WORDS 2
#define IL_LINK_MASK(i) (0x0170u + 4u * (unsigned int)(i)) /* i = 0 to 1 */
#define IL_LINK_MASK_OF(link) IL_LINK_MASK((unsigned int)(link) / 32u)
#define IL_LINK_MASK_BIT(link) (1u << ((unsigned int)(link) % 32u))

/* group g = 12i + j of super-tower (i, j) in bit (g mod 32) of word g / 32 */
#define IL_GEOM_GROUPS 144
#define IL_GEOM_MASK_WORDS 5
#define IL_GEOM_MASK(i) (0x0180u + 4u * (unsigned int)(i)) /* i = 0 to 4 */
#define IL_GEOM_GROUP(i, j) (12u * (unsigned int)(i) + (unsigned int)(j))
#define IL_GEOM_MASK_OF(group) IL_GEOM_MASK((unsigned int)(group) / 32u)
#define IL_GEOM_MASK_BIT(group) (1u << ((unsigned int)(group) % 32u))

#define IL_PILEUP_CTRL 0x01A0u
#define IL_PILEUP_CTRL_ENABLE_SHIFT 0
#define IL_PILEUP_CTRL_ENABLE_MASK 0x00000001u
#define IL_PILEUP_CTRL_MIN_COUNT_SHIFT 8
#define IL_PILEUP_CTRL_MIN_COUNT_MASK 0x0000FF00u
#define IL_PILEUP_CTRL_QUIET_THRESHOLD_SHIFT 16
#define IL_PILEUP_CTRL_QUIET_THRESHOLD_MASK 0x0FFF0000u
#define IL_PILEUP_CTRL_RESET 0x00100100u

#define IL_PILEUP_FALLBACK 0x01A4u
#define IL_PILEUP_FALLBACK_SHIFT 0
#define IL_PILEUP_FALLBACK_MASK 0x0000FFFFu
#define IL_PILEUP_FALLBACK_RESET 0u

#define IL_ROWS 24
#define IL_ROW_FACTOR(row) (0x0200u + 4u * (unsigned int)(row)) /* row = 0 to 23 */
#define IL_ROW_FACTOR_EM_SHIFT 0
#define IL_ROW_FACTOR_EM_MASK 0x000003FFu
#define IL_ROW_FACTOR_HAD_SHIFT 16
#define IL_ROW_FACTOR_HAD_MASK 0x03FF0000u
#define IL_ROW_FACTOR_RESET 0x03FF03FFu

/* cos and sin are signed 12-bit values in units of 2^-10 */
#define IL_CORE_COLUMNS 16
#define IL_COL_FACTOR(c) (0x0280u + 4u * (unsigned int)(c)) /* c = 0 to 15 */
#define IL_COL_FACTOR_COS_SHIFT 0
#define IL_COL_FACTOR_COS_MASK 0x00000FFFu
#define IL_COL_FACTOR_SIN_SHIFT 16
#define IL_COL_FACTOR_SIN_MASK 0x0FFF0000u
#define IL_COL_FACTOR_RESET 0u

/* monitoring registers, 0x1000 to 0x7FFF */
#define IL_MON_BASE 0x1000u
#define IL_MON_LIMIT 0x7FFFu

#define IL_LINK_CRC_COUNT(link) (0x1000u + 16u * (unsigned int)(link))
#define IL_LINK_BCID_COUNT(link) (0x1004u + 16u * (unsigned int)(link))
#define IL_LINK_DOWN_COUNT(link) (0x1008u + 16u * (unsigned int)(link))
#define IL_LINK_STATUS(link) (0x100Cu + 16u * (unsigned int)(link))
#define IL_LINK_STATUS_CODE_SHIFT 0
#define IL_LINK_STATUS_CODE_MASK 0x00000007u
#define IL_LINK_STATUS_SKEW_SHIFT 8
#define IL_LINK_STATUS_SKEW_MASK 0x00000F00u
#define IL_LINK_STATUS_SKEW_NONE 0xFu
#define IL_LINK_STATUS_RESET 0x00000F03u
#define IL_LINK_GOOD 0u
#define IL_LINK_CRC_ERROR 1u
#define IL_LINK_BCID_ERROR 2u
#define IL_LINK_DOWN 3u
#define IL_LINK_MASKED 4u

#define IL_EG_RATE(p) (0x1400u + 4u * ((unsigned int)(p) - 1u)) /* p = 1 to 6 */
#define IL_JET_RATE 0x1420u

#define IL_HOT_CTRL 0x1500u
#define IL_HOT_CTRL_WINDOW_SHIFT 0
#define IL_HOT_CTRL_WINDOW_MASK 0x0000FFFFu
#define IL_HOT_CTRL_THRESHOLD_SHIFT 16
#define IL_HOT_CTRL_THRESHOLD_MASK 0xFFFF0000u
#define IL_HOT_CTRL_RESET 0x08001000u
#define IL_HOT_MAP(q) (0x1504u + 4u * (unsigned int)(q)) /* towers 32q to 32q + 31 */
#define IL_OCCUPANCY 0x1530u

#define IL_SELFCHECK_STATUS 0x1600u
#define IL_SELFCHECK_STATUS_PLANE(p) (1u << ((unsigned int)(p) - 1u))
#define IL_SELFCHECK_COUNT 0x1604u

#define IL_SPY_CTRL 0x1700u
#define IL_SPY_CTRL_ARM_SHIFT 0
#define IL_SPY_CTRL_ARM_MASK 0x00000001u
#define IL_SPY_CTRL_TRIGGER_SHIFT 1
#define IL_SPY_CTRL_TRIGGER_MASK 0x00000006u
#define IL_SPY_TRIGGER_IMMEDIATE 0u
#define IL_SPY_TRIGGER_TEST_PULSE 1u
#define IL_SPY_TRIGGER_LINK_ERROR 2u
#define IL_SPY_TRIGGER_NEVER 3u
#define IL_SPY_CTRL_SOURCE_SHIFT 3
#define IL_SPY_CTRL_SOURCE_MASK 0x00000008u
#define IL_SPY_SOURCE_OUTPUT 0u
#define IL_SPY_SOURCE_INPUT 1u
#define IL_SPY_CTRL_BASE_SHIFT 8
#define IL_SPY_CTRL_BASE_MASK 0x0000FF00u

#define IL_SPY_STATUS 0x1704u
#define IL_SPY_STATUS_ARMED_SHIFT 0
#define IL_SPY_STATUS_ARMED_MASK 0x00000001u
#define IL_SPY_STATUS_DONE_SHIFT 1
#define IL_SPY_STATUS_DONE_MASK 0x00000002u

#define IL_INJECT_CTRL 0x1800u
#define IL_INJECT_CTRL_ENABLE_SHIFT 0
#define IL_INJECT_CTRL_ENABLE_MASK 0x00000001u
#define IL_INJECT_CTRL_MODE_SHIFT 1
#define IL_INJECT_CTRL_MODE_MASK 0x00000002u
#define IL_INJECT_MODE_TEST_PULSE 0u
#define IL_INJECT_MODE_EVERY 1u
#define IL_INJECT_SELECT(i) (0x1804u + 4u * (unsigned int)(i)) /* i = 0 to 1 */

/* crossing q = 0 to 15, frame word i = 0 to 8, captured link n = 0 to 3 */
#define IL_SPY_DATA(q, i, n) \
  (0x2000u + 4u * (36u * (unsigned int)(q) + 4u * (unsigned int)(i) + (unsigned int)(n)))

/* payload word w + 1 of link L, w = 0 to 7 */
#define IL_PATTERN(w, link) (0x4000u + 4u * (36u * (unsigned int)(w) + (unsigned int)(link)))

/* readout registers, 0x8000 to 0x80FF */
#define IL_RO_BASE 0x8000u
#define IL_RO_LIMIT 0x80FFu

#define IL_RO_WATERMARK 0x8000u
#define IL_RO_WATERMARK_HIGH_SHIFT 0
#define IL_RO_WATERMARK_HIGH_MASK 0x000000FFu
#define IL_RO_WATERMARK_LOW_SHIFT 16
#define IL_RO_WATERMARK_LOW_MASK 0x00FF0000u
#define IL_RO_WATERMARK_RESET 0x00200030u

#define IL_RO_OCCUPANCY 0x8004u
#define IL_RO_ACCEPT_COUNT 0x8008u
#define IL_RO_DROP_COUNT 0x800Cu
#define IL_RO_WINDOW_ERROR_COUNT 0x8010u
#define IL_RO_THROTTLE_COUNT 0x8014u

#endif
