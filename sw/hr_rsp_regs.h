/* Hatchel-RSP register map */
#ifndef HR_RSP_REGS_H
#define HR_RSP_REGS_H

#include <stdint.h>

/* Control and status */
#define HR_ID                    0x0000u
#define HR_VERSION               0x0004u
#define HR_CTRL                  0x0008u
#define HR_STATUS                0x000Cu
#define HR_IRQ_STATUS            0x0010u
#define HR_IRQ_ENABLE            0x0014u
#define HR_EXPECTED_FRAME        0x0018u
#define HR_STATUS_MASK           0x001Cu
#define HR_CUBE_A_BASE_LO        0x0020u
#define HR_CUBE_A_BASE_HI        0x0024u
#define HR_CUBE_B_BASE_LO        0x0028u
#define HR_CUBE_B_BASE_HI        0x002Cu
#define HR_SPARE_BASE_LO         0x0030u
#define HR_SPARE_BASE_HI         0x0034u
#define HR_MEM_WRITE_WEIGHTS     0x0038u
#define HR_MEM_READ_WEIGHTS      0x003Cu
#define HR_MEM_RESERVED          0x0040u
#define HR_RING_PRODUCER         0x0044u
#define HR_RING_CONSUMER         0x0048u
#define HR_FRAME_NUMBER          0x004Cu
#define HR_RAW_STATUS            0x0050u

#define HR_ID_VALUE              0x48525350u
#define HR_VERSION_VALUE         0x00010000u
#define HR_VERSION_MAJOR(v)      (((v) >> 16) & 0xFFFFu)
#define HR_VERSION_MINOR(v)      ((v) & 0xFFFFu)

/* CTRL fields */
#define HR_CTRL_ENABLE           (1u << 0)
#define HR_CTRL_ABORT            (1u << 1)

/* STATUS fields */
#define HR_STATUS_ABORT_DONE     (1u << 0)
#define HR_STATUS_INGEST_BUSY    (1u << 1)
#define HR_STATUS_POST_BUSY      (1u << 2)
#define HR_STATUS_OWNER_A(s)     (((s) >> 4) & 0x3u)
#define HR_STATUS_OWNER_B(s)     (((s) >> 6) & 0x3u)
#define HR_STATUS_RING_COUNT(s)  (((s) >> 8) & 0x7u)
#define HR_STATUS_CTX0_OPEN      (1u << 12)
#define HR_STATUS_CTX1_OPEN      (1u << 13)
#define HR_OWNER_FREE            0u
#define HR_OWNER_INGEST          1u
#define HR_OWNER_POST            2u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define HR_IRQ_FRAME_DONE        (1u << 0)
#define HR_IRQ_FRAME_SKIPPED     (1u << 1)
#define HR_IRQ_DESC_REFUSED      (1u << 2)
#define HR_IRQ_MEM_ERROR         (1u << 3)
#define HR_IRQ_LIST_OVERFLOW     (1u << 4)
#define HR_IRQ_FRAGMENT_MISSING  (1u << 5)
#define HR_IRQ_SATURATION        (1u << 6)
#define HR_IRQ_RAW_INCOMPLETE    (1u << 7)
#define HR_IRQ_ABORT_DONE        (1u << 8)
#define HR_IRQ_INGRESS_ERROR     (1u << 9)

/* Counters */
#define HR_CNT_BAD_HEADER(m)     (0x0100u + 4u * (m))
#define HR_CNT_CRC_ERROR(m)      (0x0110u + 4u * (m))
#define HR_CNT_LENGTH_ERROR(m)   (0x0120u + 4u * (m))
#define HR_CNT_SEQUENCE_GAP(m)   (0x0130u + 4u * (m))
#define HR_CNT_LATE_DUP(m)       (0x0140u + 4u * (m))
#define HR_CNT_ALIGNER_LATE      0x0150u
#define HR_CNT_MISSING           0x0154u
#define HR_CNT_CHIRPS_CLOSED     0x0158u
#define HR_CNT_FRAMES_DONE       0x015Cu
#define HR_CNT_FRAMES_SKIPPED    0x0160u
#define HR_CNT_RANGE_SAT         0x0164u
#define HR_CNT_DOPPLER_SAT       0x0168u
#define HR_CNT_LIST_OVERFLOW     0x016Cu
#define HR_CNT_MEM_ERROR         0x0170u

/* Logs and histograms */
#define HR_CRC_LOG(m)            (0x0200u + 0x40u * (m))
#define HR_ARRIVAL_LOG(m)        (0x0300u + 0x40u * (m))
#define HR_SKEW_HIST(m)          (0x0400u + 0x40u * (m))
#define HR_CRC_LOG_PTR(m)        (0x0500u + 4u * (m))
#define HR_ARRIVAL_LOG_PTR(m)    (0x0510u + 4u * (m))
#define HR_SKEW_SHIFT            0x0520u
#define HR_SKID_HIGH_WATER(m)    (0x0530u + 4u * (m))
#define HR_CRC_LOG_ENTRIES       8u
#define HR_ARRIVAL_LOG_ENTRIES   16u
#define HR_SKEW_BINS             16u
#define HR_LOG_PTR_NEXT(p, n)    ((p) & ((n) - 1u))
#define HR_LOG_PTR_WRAPPED(p, n) (((p) & (n)) != 0u)

/* Descriptor ring */
#define HR_RING_ENTRIES          4u
#define HR_DESC(e)               (0x0800u + 0x40u * (e))
#define HR_DESC_WORDS            16u

/* Tables: base of bank b */
#define HR_TBL_RANGE_WINDOW(b)   (0x4000u + 0x1000u * (b))
#define HR_TBL_DOPPLER_WINDOW(b) (0x6000u + 0x0400u * (b))
#define HR_TBL_RX_CAL(b)         (0x6800u + 0x0040u * (b))
#define HR_TBL_VA_CAL(b)         (0x7000u + 0x0400u * (b))
#define HR_TBL_ANTENNA(b)        (0x7800u + 0x0400u * (b))

/* Descriptor word 0 */
#define HR_D0_TX_COUNT(t)        ((uint32_t)(t) & 0xFu)
#define HR_D0_LOG2_DOPPLER(x)    (((uint32_t)(x) & 0xFu) << 4)
#define HR_D0_LOG2_SAMPLES(x)    (((uint32_t)(x) & 0xFu) << 8)
#define HR_D0_KEPT_BINS(k)       (((uint32_t)(k) & 0x3FFu) << 12)
#define HR_D0_REPEAT             (1u << 22)
#define HR_D0_BANK_RANGE_WINDOW  (1u << 23)
#define HR_D0_BANK_RX_CAL        (1u << 24)
#define HR_D0_BANK_DOPPLER_WIN   (1u << 25)
#define HR_D0_BANK_VA_CAL        (1u << 26)
#define HR_D0_BANK_ANTENNA       (1u << 27)

/* Descriptor word 3 */
#define HR_D3_RANGE_SCALE(x)     ((uint32_t)(x) & 0x3FFu)
#define HR_D3_RANGE_SHIFT(x)     (((uint32_t)(x) & 0xFu) << 10)
#define HR_D3_DOPPLER_SCALE(x)   (((uint32_t)(x) & 0xFFu) << 14)
#define HR_D3_DOPPLER_SHIFT(x)   (((uint32_t)(x) & 0xFu) << 22)
#define HR_D3_MAP_SHIFT(x)       (((uint32_t)(x) & 0x1Fu) << 26)

/* Descriptor word 5 */
#define HR_D5_LIST_ADDRESS_HI(a) ((uint32_t)((a) >> 32) & 0xFFu)
#define HR_D5_CAPACITY(c)        (((uint32_t)(c) & 0x1FFFu) << 8)

/* Descriptor word 7 */
#define HR_D7_RAW_ADDRESS_HI(a)  ((uint32_t)((a) >> 32) & 0xFFu)
#define HR_D7_RAW_FIRST(c)       (((uint32_t)(c) & 0x3FFu) << 8)
#define HR_D7_RAW_COUNT(n)       (((uint32_t)(n) & 0x1Fu) << 18)

/* Descriptor word 10 */
#define HR_D10_RATIO(r)          ((uint32_t)(r) & 0xFFu)
#define HR_D10_TC(t)             (((uint32_t)(t) & 0xFu) << 8)
#define HR_D10_DETECTOR_ENABLE   (1u << 12)
#define HR_D10_ADC_LEVEL(l)      (((uint32_t)(l) & 0xFFFFu) << 16)

/* Descriptor word 12 */
#define HR_D12_GR(x)             ((uint32_t)(x) & 0x1Fu)
#define HR_D12_TR(x)             (((uint32_t)(x) & 0x1Fu) << 5)
#define HR_D12_RANK(x)           (((uint32_t)(x) & 0x3Fu) << 10)
#define HR_D12_GD(x)             (((uint32_t)(x) & 0x7u) << 16)
#define HR_D12_TD_LOG2(x)        (((uint32_t)(x) & 0x7u) << 19)

/* Descriptor word 14 */
#define HR_D14_LOG2_AZIMUTH(x)   ((uint32_t)(x) & 0xFu)
#define HR_D14_AZ_SCALE(x)       (((uint32_t)(x) & 0x7Fu) << 4)
#define HR_D14_AZ_SHIFT(x)       (((uint32_t)(x) & 0xFu) << 11)
#define HR_D14_EL_SCALE(x)       (((uint32_t)(x) & 0xFu) << 15)
#define HR_D14_EL_SHIFT(x)       (((uint32_t)(x) & 0xFu) << 19)
#define HR_D14_SECOND_THR(x)     (((uint32_t)(x) & 0xFFu) << 23)

/* Antenna table entry */
#define HR_ANT_ENTRY(enable, column, row) \
  ((((uint32_t)(enable) & 1u) << 15) | (((uint32_t)(column) & 0x7Fu) << 4) | ((uint32_t)(row) & 0xFu))

/* Detection list layout */
#define HR_LIST_HEADER_BYTES     64u
#define HR_LIST_RECORD_BYTES     16u
#define HR_LIST_STATS_BYTES      256u
#define HR_LIST_STATS_OFFSET(c)  (64u + 32u * (((c) + 1u) / 2u))
#define HR_LIST_MAP_OFFSET(c)    (HR_LIST_STATS_OFFSET(c) + HR_LIST_STATS_BYTES)
#define HR_HEADER_MAGIC          0x48524448u

/* Statistics block word indices */
#define HR_STAT_CHIRPS_COMPLETE  0u
#define HR_STAT_CHIRPS_MISSING   1u
#define HR_STAT_CHIRPS_EMPTY     2u
#define HR_STAT_BAD_HEADER(m)    (3u + (m))
#define HR_STAT_CRC_ERROR(m)     (7u + (m))
#define HR_STAT_LENGTH_ERROR(m)  (11u + (m))
#define HR_STAT_SEQUENCE_GAP(m)  (15u + (m))
#define HR_STAT_LATE_DUP(m)      (19u + (m))
#define HR_STAT_ALIGNER_LATE     23u
#define HR_STAT_RANGE_SAT        24u
#define HR_STAT_DOPPLER_SAT      25u
#define HR_STAT_FLAGGED          26u
#define HR_STAT_FLAGGED_ADC      27u
#define HR_STAT_DETECTIONS       28u
#define HR_STAT_RECORDS          29u
#define HR_STAT_MEM_ERROR(r)     (30u + (r))
#define HR_STAT_GOOD_FRAGS(m)    (34u + (m))
#define HR_STAT_ALIGNER_LATE_M(m) (38u + (m))
#define HR_STAT_MAX_OFFSET(m)    (42u + (m))
#define HR_STAT_CAL_SAT          46u
#define HR_STAT_FFT_SAT          47u
#define HR_STAT_CUBE_SAT         48u
#define HR_STAT_FLAGGED_LANE(l)  (49u + (l))
#define HR_STAT_FLAGGED_ADC_LANE(l) (51u + (l))
#define HR_STAT_FRAME_NUMBER     53u
#define HR_STAT_DESC_TAG         54u
#define HR_STAT_JOINED(m)        (55u + (m))
#define HR_STAT_ANGLE_SAT        59u
#define HR_STAT_MAP_CLAMP        60u

#endif
