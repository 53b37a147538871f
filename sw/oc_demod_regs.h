/* ==========================================================================
 * oc_demod_regs.h : register map and beat formats of the burst demodulator
 * ========================================================================== */

#ifndef OC_DEMOD_REGS_H
#define OC_DEMOD_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define OCD_REG_ID              0x000u
#define OCD_REG_STATUS          0x004u
#define OCD_REG_IRQ_STATUS      0x008u
#define OCD_REG_IRQ_ENABLE      0x00Cu
#define OCD_REG_WINDOW          0x010u
#define OCD_REG_THRESHOLD       0x014u
#define OCD_REG_LOOP_GAIN       0x018u
#define OCD_REG_PILOT           0x01Cu
#define OCD_REG_UW0             0x020u
#define OCD_REG_UW1             0x024u
#define OCD_REG_UW2             0x028u
#define OCD_REG_UW3             0x02Cu
#define OCD_REG_UW(n)           (0x020u + 4u * (uint32_t)(n))
#define OCD_REG_BANK_EPOCH(b)   (0x040u + 4u * (uint32_t)(b))
#define OCD_REG_COUNTER(n)      (0x080u + 4u * (uint32_t)(n))
#define OCD_REG_MODCOD(b, i)    (0x100u + 0x40u * (uint32_t)(b) + 4u * (uint32_t)(i))

#define OCD_ID_VALUE            0x4F434444u
#define OCD_MODCOD_BANKS        2u
#define OCD_MODCOD_ENTRIES      16u

/* --------------------------------------------------------------------------
 * STATUS bits
 * -------------------------------------------------------------------------- */
#define OCD_STATUS_BANK_FREE(b) (1u << (b))
#define OCD_STATUS_BANK0_FREE   (1u << 0)
#define OCD_STATUS_BANK1_FREE   (1u << 1)
#define OCD_STATUS_INPUT_SEEN   (1u << 2)

/* --------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE bits
 * -------------------------------------------------------------------------- */
#define OCD_IRQ_MISSED          (1u << 0)
#define OCD_IRQ_LATE            (1u << 1)
#define OCD_IRQ_GAP             (1u << 2)
#define OCD_IRQ_OVERRUN         (1u << 3)
#define OCD_IRQ_NO_EPOCH        (1u << 4)
#define OCD_IRQ_DROP            (1u << 5)
#define OCD_IRQ_BAD_BEAT        (1u << 6)
#define OCD_IRQ_LIST_ERROR      (1u << 7)
#define OCD_IRQ_BANK_REFUSED    (1u << 8)
#define OCD_IRQ_ALL             0x1FFu

/* --------------------------------------------------------------------------
 * Settings
 * -------------------------------------------------------------------------- */
/* WINDOW: W in symbols, 0 to 8; a write above 8 gets SLVERR */
#define OCD_WINDOW_MAX          8u
#define OCD_WINDOW_RESET        8u

/* THRESHOLD: T in 1/256 */
#define OCD_THRESHOLD(t)        ((uint32_t)(t) & 0x3FFu)
#define OCD_THRESHOLD_RESET     144u

/* LOOP_GAIN: phase shift KP in [3:0], frequency shift KI in [11:8] */
#define OCD_LOOP_GAIN(kp, ki)   (((uint32_t)(kp) & 0xFu) | (((uint32_t)(ki) & 0xFu) << 8))
#define OCD_LOOP_GAIN_KP(r)     ((r) & 0xFu)
#define OCD_LOOP_GAIN_KI(r)     (((r) >> 8) & 0xFu)
#define OCD_LOOP_GAIN_RESET     0x801u

/* PILOT and UW words */
#define OCD_PILOT_RESET         0x4B1Eu
#define OCD_UW0_RESET           0x1ACFFC1Du
#define OCD_UW1_RESET           0x5E4D3A27u
#define OCD_UW2_RESET           0xC3A5960Fu
#define OCD_UW3_RESET           0x8E71B24Du

/* BANKb_EPOCH: first epoch in [7:0], valid in [31]. Refused (SLVERR, counted
 * in BANK_REFUSED) while bank b is referenced, that is while its STATUS free
 * bit is 0. */
#define OCD_BANK_EPOCH(first)   (((uint32_t)(first) & 0xFFu) | (1u << 31))
#define OCD_BANK_EPOCH_NONE     0u
#define OCD_BANK_EPOCH_VALID(r) (((r) >> 31) & 1u)
#define OCD_BANK_EPOCH_FIRST(r) ((r) & 0xFFu)

/* MODCOD entry: modulation [1:0], LLR shift [6:2], 16APSK radii r1 [16:7] and
 * r2 [26:17] in 1/512. Refused while the bank is referenced. */
enum ocd_modulation {
  OCD_MOD_QPSK   = 0,
  OCD_MOD_8PSK   = 1,
  OCD_MOD_16APSK = 2
};

#define OCD_MODCOD_ENTRY(mod, shift, r1, r2) \
  (((uint32_t)(mod) & 0x3u) | (((uint32_t)(shift) & 0x1Fu) << 2) | \
   (((uint32_t)(r1) & 0x3FFu) << 7) | (((uint32_t)(r2) & 0x3FFu) << 17))
#define OCD_MODCOD_MODULATION(r) ((r) & 0x3u)
#define OCD_MODCOD_SHIFT(r)      (((r) >> 2) & 0x1Fu)
#define OCD_MODCOD_R1(r)         (((r) >> 7) & 0x3FFu)
#define OCD_MODCOD_R2(r)         (((r) >> 17) & 0x3FFu)

/* Unit mean symbol energy at ring ratio 2.85 */
#define OCD_16APSK_R1_285       203u
#define OCD_16APSK_R2_285       579u

/* --------------------------------------------------------------------------
 * Counter indices
 * -------------------------------------------------------------------------- */
enum ocd_counter {
  OCD_CNT_BURSTS          = 0,
  OCD_CNT_DETECTED        = 1,
  OCD_CNT_MISSED          = 2,
  OCD_CNT_LATE            = 3,
  OCD_CNT_GAP             = 4,
  OCD_CNT_OVERRUN         = 5,
  OCD_CNT_NO_EPOCH        = 6,
  OCD_CNT_BURSTS_DROPPED  = 7,
  OCD_CNT_LLR_DROPPED     = 8,
  OCD_CNT_REPORTS_DROPPED = 9,
  OCD_CNT_BAD_BEATS       = 10,
  OCD_CNT_LIST_ERRORS     = 11,
  OCD_CNT_BANK_REFUSED    = 12,
  OCD_CNT_LISTS           = 13,
  OCD_COUNTERS            = 14
};

/* --------------------------------------------------------------------------
 * Status codes of header and trailer beats
 * -------------------------------------------------------------------------- */
enum ocd_status {
  OCD_ST_OK       = 0,
  OCD_ST_MISSED   = 1,
  OCD_ST_LATE     = 2,
  OCD_ST_GAP      = 3,
  OCD_ST_OVERRUN  = 4,
  OCD_ST_NO_EPOCH = 5
};

/* --------------------------------------------------------------------------
 * Burst output beats (m_burst, 64 bits)
 * -------------------------------------------------------------------------- */
enum ocd_beat_kind {
  OCD_KIND_HEADER   = 0,
  OCD_KIND_ESTIMATE = 1,
  OCD_KIND_LLR      = 2,
  OCD_KIND_TRAILER  = 3
};

#define OCD_FIELD(v, lsb, mask)  ((uint32_t)(((uint64_t)(v) >> (lsb)) & (mask)))
/* Sign extension of an n-bit field */
#define OCD_SIGNED(v, n)         ((int32_t)((uint32_t)(v) << (32 - (n))) >> (32 - (n)))

#define OCD_BEAT_KIND(b)         OCD_FIELD(b, 62, 0x3u)

/* First header beat */
#define OCD_HDR_STATUS(b)        OCD_FIELD(b, 59, 0x7u)
#define OCD_HDR_TID(b)           OCD_FIELD(b, 46, 0x1FFFu)
#define OCD_HDR_SF(b)            OCD_FIELD(b, 22, 0xFFFFFFu)
#define OCD_HDR_START(b)         OCD_FIELD(b, 13, 0x1FFu)
#define OCD_HDR_MODCOD(b)        OCD_FIELD(b, 9, 0xFu)
#define OCD_HDR_EPOCH(b)         OCD_FIELD(b, 1, 0xFFu)

/* Second header beat (estimates; 0 for a burst that was not searched) */
#define OCD_EST_CLASS(b)         OCD_FIELD(b, 59, 0x7u)
#define OCD_EST_METRIC(b)        OCD_SIGNED(OCD_FIELD(b, 47, 0xFFFu), 12)  /* 1/16 dB */
#define OCD_EST_TIMING(b)        OCD_SIGNED(OCD_FIELD(b, 37, 0x3FFu), 10)  /* 1/32 symbol */
#define OCD_EST_FREQ(b)          OCD_SIGNED(OCD_FIELD(b, 21, 0xFFFFu), 16) /* 2^-20 cyc/sym */
#define OCD_EST_PHASE(b)         OCD_FIELD(b, 5, 0xFFFFu)                  /* 2^-16 cycles */

/* LLR beat: data symbol d and the LLR of label bit n (signed 8 bits) */
#define OCD_LLR_SYMBOL(b)        OCD_FIELD(b, 32, 0x3FFu)
#define OCD_LLR_BIT(b, n)        OCD_SIGNED(OCD_FIELD(b, 8u * (n), 0xFFu), 8)

/* Trailer */
#define OCD_TRL_STATUS(b)        OCD_FIELD(b, 59, 0x7u)
#define OCD_TRL_ESN0(b)          OCD_SIGNED(OCD_FIELD(b, 47, 0xFFFu), 12)  /* 1/16 dB */
#define OCD_TRL_DROPPED(b)       OCD_FIELD(b, 37, 0x3FFu)
#define OCD_TRL_LLRS(b)          OCD_FIELD(b, 27, 0x3FFu)

/* --------------------------------------------------------------------------
 * Es/N0 report (m_report, 64 bits, the scheduler's ingest format)
 * -------------------------------------------------------------------------- */
#define OCD_REPORT_TYPE_ESN0     3u
#define OCD_RPT_TYPE(r)          OCD_FIELD(r, 60, 0xFu)
#define OCD_RPT_TID(r)           OCD_FIELD(r, 32, 0x1FFFu)
#define OCD_RPT_CLASS(r)         OCD_FIELD(r, 16, 0x7u)
#define OCD_RPT_ESN0(r)          OCD_SIGNED(OCD_FIELD(r, 0, 0xFFFu), 12)

/* --------------------------------------------------------------------------
 * Burst-list beats (s_list, 64 bits, the scheduler's burst-list format)
 * -------------------------------------------------------------------------- */
static inline uint64_t ocd_list_header(uint32_t sf, uint32_t epoch, uint32_t class_id,
                                       uint32_t records)
{
  return (1ull << 60) | ((uint64_t)(sf & 0xFFFFFFu) << 32) | ((uint64_t)(epoch & 0xFFu) << 24) |
         ((uint64_t)(class_id & 0x7u) << 16) | (records & 0x1FFu);
}

static inline uint64_t ocd_list_record(uint32_t tid, uint32_t start, uint32_t modcod)
{
  return (2ull << 60) | ((uint64_t)(tid & 0x1FFFu) << 32) | ((uint64_t)(start & 0x1FFu) << 16) |
         ((uint64_t)(modcod & 0xFu) << 8);
}

#endif
