/* ==========================================================================
 * oc_btp_regs.h : register map of the burst time plan scheduler
 * ========================================================================== */

#ifndef OC_BTP_REGS_H
#define OC_BTP_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */
#define OC_REG_ID            0x000u
#define OC_REG_STATUS        0x004u
#define OC_REG_IRQ_STATUS    0x008u
#define OC_REG_IRQ_ENABLE    0x00Cu
#define OC_REG_CMD_ARG0      0x010u
#define OC_REG_CMD_ARG1      0x014u
#define OC_REG_CMD_PUSH      0x018u
#define OC_REG_CMD_FREE      0x01Cu
#define OC_REG_RESP          0x020u
#define OC_REG_RESP_COUNT    0x024u
#define OC_REG_LEAD          0x030u
#define OC_REG_MIN_LEAD      0x034u
#define OC_REG_DEADLINE      0x038u
#define OC_REG_MCS_CONFIG    0x03Cu
#define OC_REG_ESN0_INIT     0x040u
#define OC_REG_RBDC_TIMEOUT  0x044u
#define OC_REG_FCA_MAX       0x048u
#define OC_REG_VBDC_LIMIT    0x04Cu
#define OC_REG_CURRENT_SF    0x050u
#define OC_REG_NEXT_TARGET   0x054u
#define OC_REG_EPOCH         0x058u
#define OC_REG_COMMIT_SF     0x05Cu
#define OC_REG_COUNTER(n)    (0x080u + 4u * (uint32_t)(n))

#define OC_ID_VALUE          0x4F434254u

/* --------------------------------------------------------------------------
 * STATUS bits
 * -------------------------------------------------------------------------- */
#define OC_STATUS_INIT_DONE       (1u << 0)
#define OC_STATUS_TIME_VALID      (1u << 1)
#define OC_STATUS_PLAN_ACTIVE     (1u << 2)
#define OC_STATUS_HOLD            (1u << 3)
#define OC_STATUS_COMMIT_PENDING  (1u << 4)

/* --------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE bits
 * -------------------------------------------------------------------------- */
#define OC_IRQ_DEADLINE      (1u << 0)
#define OC_IRQ_SKIPPED       (1u << 1)
#define OC_IRQ_TIME_FAULT    (1u << 2)
#define OC_IRQ_DROPPED       (1u << 3)
#define OC_IRQ_CMD_OVERFLOW  (1u << 4)
#define OC_IRQ_RESPONSE      (1u << 5)
#define OC_IRQ_PLAN_DONE     (1u << 6)

/* --------------------------------------------------------------------------
 * Counter indices
 * -------------------------------------------------------------------------- */
enum oc_counter {
  OC_CNT_PLANS_DONE        = 0,
  OC_CNT_PLANS_CRA_ONLY    = 1,
  OC_CNT_PLANS_SKIPPED     = 2,
  OC_CNT_PLANS_DROPPED     = 3,
  OC_CNT_TIME_FAULTS       = 4,
  OC_CNT_INGEST_DROPPED    = 5,
  OC_CNT_VBDC_CLIPPED      = 6,
  OC_CNT_VBDC_DISCARDED    = 7,
  OC_CNT_NO_USABLE_CLASS   = 8,
  OC_CNT_UNPLACED_CRA      = 9,
  OC_CNT_UNPLACED_RBDC     = 10,
  OC_CNT_UNPLACED_VBDC     = 11,
  OC_CNT_UNPLACED_FCA      = 12,
  OC_CNT_VBDC_GRANTED      = 13,
  OC_CNT_VBDC_DROPPED      = 14,
  OC_CNT_CMD_OVERFLOW      = 15,
  OC_CNT_LAST_PLAN_CYCLES  = 16,
  OC_CNT_LAST_PLAN_RECORDS = 17
};

/* --------------------------------------------------------------------------
 * Commands
 * -------------------------------------------------------------------------- */
enum oc_opcode {
  OC_OP_NOP            = 0,
  OC_OP_STAGE_CARRIER  = 1,
  OC_OP_STAGE_MODCOD   = 2,
  OC_OP_STAGE_GROUP    = 3,
  OC_OP_COMMIT         = 4,
  OC_OP_LOGON          = 5,
  OC_OP_LOGOFF         = 6
};

enum oc_result {
  OC_RC_OK             = 0,
  OC_RC_COMMIT_LATE    = 1,
  OC_RC_COMMIT_PENDING = 2,
  OC_RC_CAPACITY       = 3,
  OC_RC_RANGE          = 4,
  OC_RC_TID_BUSY       = 5,
  OC_RC_TID_ABSENT     = 6,
  OC_RC_BAD_OPCODE     = 7
};

#define OC_CMD_PUSH(opcode, tag)  (((uint32_t)(opcode) & 0xFu) | (((uint32_t)(tag) & 0xFFu) << 8))

/* Argument packing */
#define OC_ARG_CARRIER(idx, cls, en) \
  (((uint32_t)(idx) & 0x3Fu) | (((uint32_t)(cls) & 0x7u) << 8) | (((uint32_t)(en) & 1u) << 16))
#define OC_ARG0_MODCOD(idx, esn0_req_q4) \
  (((uint32_t)(idx) & 0xFu) | (((uint32_t)(esn0_req_q4) & 0xFFFu) << 16))
#define OC_ARG1_MODCOD(payload_bytes)  ((uint32_t)(payload_bytes) & 0xFFFu)
#define OC_ARG0_GROUP(idx, weight) \
  (((uint32_t)(idx) & 0x1Fu) | (((uint32_t)(weight) & 0xFFu) << 8))
#define OC_ARG1_GROUP(guarantee, cap) \
  (((uint32_t)(guarantee) & 0x1FFFu) | (((uint32_t)(cap) & 0x1FFFu) << 16))
#define OC_ARG0_COMMIT(sf)  ((uint32_t)(sf) & 0xFFFFFFu)
#define OC_ARG0_LOGON(tid, group, class_min) \
  (((uint32_t)(tid) & 0x1FFFu) | (((uint32_t)(group) & 0x1Fu) << 16) | \
   (((uint32_t)(class_min) & 0x7u) << 24))
#define OC_ARG1_LOGON(cra_kbps, rbdc_max_kbps) \
  (((uint32_t)(cra_kbps) & 0xFFFFu) | (((uint32_t)(rbdc_max_kbps) & 0xFFFFu) << 16))
#define OC_ARG0_LOGOFF(tid)  ((uint32_t)(tid) & 0x1FFFu)

/* Response fields */
#define OC_RESP_VALID(r)   (((r) >> 31) & 1u)
#define OC_RESP_TAG(r)     (((r) >> 8) & 0xFFu)
#define OC_RESP_OPCODE(r)  (((r) >> 4) & 0xFu)
#define OC_RESP_CODE(r)    ((r) & 0xFu)

/* MCS_CONFIG fields */
#define OC_MCS_CONFIG(margin_q4, hyst_n, shift) \
  (((uint32_t)(margin_q4) & 0xFFu) | (((uint32_t)(hyst_n) & 0xFu) << 8) | \
   (((uint32_t)(shift) & 0x7u) << 12))

/* --------------------------------------------------------------------------
 * Ingest message
 * -------------------------------------------------------------------------- */
#define OC_MSG_RBDC  1u
#define OC_MSG_VBDC  2u
#define OC_MSG_ESN0  3u

static inline uint64_t oc_ingest_msg(uint32_t type, uint32_t tid, uint32_t value)
{
  return ((uint64_t)(type & 0xFu) << 60) | ((uint64_t)(tid & 0x1FFFu) << 32) | value;
}

#endif
