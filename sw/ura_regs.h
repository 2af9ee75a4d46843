/* Uranophane-D2D register map and firmware calls */
#ifndef URA_REGS_H
#define URA_REGS_H

#include <stdint.h>

/* URA_BASE is defined by the integrator, for example
 * #define URA_BASE ((volatile uint32_t *)0x40010000u) */
#ifndef URA_BASE
#error "define URA_BASE before including ura_regs.h"
#endif

#define URA_REG(offset) (*(volatile uint32_t *)((uintptr_t)(URA_BASE) + (uintptr_t)(offset)))

/* Offsets */
#define URA_ID                0x000u
#define URA_LINK_CTRL         0x004u
#define URA_LINK_STATUS       0x008u
#define URA_LANE_GOOD         0x00Cu
#define URA_LANE_LOCKED       0x010u
#define URA_IRQ_STATUS        0x014u
#define URA_IRQ_ENABLE        0x018u
#define URA_VC_WEIGHT         0x01Cu
#define URA_ACK_TIMEOUT       0x020u
#define URA_NAK_TIMEOUT       0x024u
#define URA_MARKER_INTERVAL   0x028u
#define URA_CREDIT_INTERVAL   0x02Cu
#define URA_MARKER_ERR_LIMIT  0x030u
#define URA_TRAIN_TIMEOUT     0x034u

#define URA_FLITS_SENT        0x040u
#define URA_FLITS_RCVD        0x044u
#define URA_CRC_ERR           0x048u
#define URA_FEC_UNCORR        0x04Cu
#define URA_FEC_CORR_WAY(w)   (0x050u + 4u * (uint32_t)(w))
#define URA_NAK_SENT          0x05Cu
#define URA_NAK_RCVD          0x060u
#define URA_REPLAYS           0x064u
#define URA_ACK_TIMEOUTS      0x068u
#define URA_SEQ_GAPS          0x06Cu
#define URA_DUP_DROPS         0x070u
#define URA_FIFO_DROPS        0x074u
#define URA_PROTOCOL_ERRORS   0x078u
#define URA_RECOVERIES        0x07Cu
#define URA_LANE_CORR(l)      (0x080u + 4u * (uint32_t)(l))
#define URA_LANE_MARKER_ERR(l) (0x0C8u + 4u * (uint32_t)(l))
#define URA_STRM_IN_DROPS     0x110u
#define URA_STRM_OUT_DROPS    0x114u
#define URA_STRM_TRUNC        0x118u
#define URA_MSG_DROPS         0x11Cu

#define URA_PRS_CTRL(i)       (0x800u + 0x40u * (uint32_t)(i))
#define URA_PRS_FIELD(i, f)   (0x804u + 0x40u * (uint32_t)(i) + 4u * (uint32_t)(f))

#define URA_ID_VALUE          0x55524132u

/* LINK_CTRL */
#define URA_LINK_CTRL_UP            (1u << 0)
#define URA_LINK_CTRL_DOWN          (1u << 1)
#define URA_LINK_CTRL_WIDTH_SHIFT   2
#define URA_LINK_CTRL_WIDTH_MASK    (0x3u << URA_LINK_CTRL_WIDTH_SHIFT)
#define URA_LINK_CTRL_SPARE_SHIFT   4
#define URA_LINK_CTRL_SPARE_MASK    (0x3u << URA_LINK_CTRL_SPARE_SHIFT)
#define URA_LINK_CTRL_FEC_SHIFT     8
#define URA_LINK_CTRL_FEC_MASK      (0x1u << URA_LINK_CTRL_FEC_SHIFT)

#define URA_WIDTH_16 0u
#define URA_WIDTH_8  1u
#define URA_WIDTH_4  2u
#define URA_FEC_NONE 0u
#define URA_FEC_SSC3 1u

/* LINK_STATUS */
#define URA_LINK_STATUS_STATE_SHIFT     0
#define URA_LINK_STATUS_STATE_MASK      (0x7u << URA_LINK_STATUS_STATE_SHIFT)
#define URA_LINK_STATUS_TX_WIDTH_SHIFT  4
#define URA_LINK_STATUS_TX_WIDTH_MASK   (0x3u << URA_LINK_STATUS_TX_WIDTH_SHIFT)
#define URA_LINK_STATUS_RX_WIDTH_SHIFT  6
#define URA_LINK_STATUS_RX_WIDTH_MASK   (0x3u << URA_LINK_STATUS_RX_WIDTH_SHIFT)
#define URA_LINK_STATUS_FEC             (1u << 8)
#define URA_LINK_STATUS_RX_REVERSED     (1u << 9)

#define URA_STATE_DOWN     0u
#define URA_STATE_TRAIN    1u
#define URA_STATE_DESKEW   2u
#define URA_STATE_CONFIG   3u
#define URA_STATE_ACTIVE   4u
#define URA_STATE_RECOVERY 5u

#define URA_LANE_MASK 0x3FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define URA_IRQ_PROTOCOL_ERROR (1u << 0)
#define URA_IRQ_LINK_DOWN      (1u << 1)
#define URA_IRQ_LINK_UP        (1u << 2)
#define URA_IRQ_RECOVERY       (1u << 3)
#define URA_IRQ_TRAIN_TIMEOUT  (1u << 4)

/* VC_WEIGHT */
#define URA_VC_WEIGHT_REQ_SHIFT  0
#define URA_VC_WEIGHT_RSP_SHIFT  4
#define URA_VC_WEIGHT_STRM_SHIFT 8
#define URA_VC_WEIGHT_MSG_SHIFT  12
#define URA_VC_WEIGHT_MASK       0xFu

/* Timers and limits */
#define URA_ACK_TIMEOUT_MASK      0xFFFFu
#define URA_NAK_TIMEOUT_MASK      0xFFFFu
#define URA_MARKER_INTERVAL_MASK  0x3FCu
#define URA_CREDIT_INTERVAL_MASK  0x1Fu
#define URA_MARKER_ERR_LIMIT_MASK 0xFFu
#define URA_TRAIN_TIMEOUT_MASK    0xFFFFFFu

/* PRS_CTRL */
#define URA_PRS_VALID             (1u << 0)
#define URA_PRS_CHAN_SHIFT        1
#define URA_PRS_CHAN_MASK         (0x7u << URA_PRS_CHAN_SHIFT)
#define URA_PRS_NEXT_STATE        (1u << 4)
#define URA_PRS_LEN_BASE_SHIFT    8
#define URA_PRS_LEN_BASE_MASK     (0x3Fu << URA_PRS_LEN_BASE_SHIFT)
#define URA_PRS_LEN_WIDTH_SHIFT   16
#define URA_PRS_LEN_WIDTH_MASK    (0x7u << URA_PRS_LEN_WIDTH_SHIFT)
#define URA_PRS_LEN_OFFSET_SHIFT  20
#define URA_PRS_LEN_OFFSET_MASK   (0x1FFu << URA_PRS_LEN_OFFSET_SHIFT)
#define URA_PRS_LEN_BASE_MAX      58u

/* PRS_FIELD */
#define URA_PRS_FIELD_OFFSET_SHIFT 0
#define URA_PRS_FIELD_OFFSET_MASK  (0x1FFu << URA_PRS_FIELD_OFFSET_SHIFT)
#define URA_PRS_FIELD_WIDTH_SHIFT  16
#define URA_PRS_FIELD_WIDTH_MASK   (0x3Fu << URA_PRS_FIELD_WIDTH_SHIFT)
#define URA_PRS_FIELD_EN           (1u << 31)

/* Channels, in the order of the credit block */
#define URA_CHAN_AR   0u
#define URA_CHAN_AW   1u
#define URA_CHAN_W    2u
#define URA_CHAN_R    3u
#define URA_CHAN_B    4u
#define URA_CHAN_STRM 5u
#define URA_CHAN_MSG  6u

/* Request link-up with a lane count of 16, 8 or 4. With another FEC mode
 * while the link is up this restarts at once, with no time in DOWN to rewrite
 * the stream entries of the parser table. To change the FEC mode, call
 * ura_link_down, rewrite the stream entries for the new mode, then call
 * ura_link_up. */
static inline void ura_link_up(unsigned lanes, unsigned spare_mask, unsigned fec)
{
    uint32_t width = (lanes == 16u) ? URA_WIDTH_16 : (lanes == 8u) ? URA_WIDTH_8 : URA_WIDTH_4;

    URA_REG(URA_LINK_CTRL) = URA_LINK_CTRL_UP
        | (width << URA_LINK_CTRL_WIDTH_SHIFT)
        | ((spare_mask << URA_LINK_CTRL_SPARE_SHIFT) & URA_LINK_CTRL_SPARE_MASK)
        | ((fec << URA_LINK_CTRL_FEC_SHIFT) & URA_LINK_CTRL_FEC_MASK);
}

/* Request link-down and keep the configured width, spares and FEC mode */
static inline void ura_link_down(void)
{
    URA_REG(URA_LINK_CTRL) = URA_REG(URA_LINK_CTRL) | URA_LINK_CTRL_DOWN;
}

/* Program and enable the table entry of slot_type, the index {state, slot type} */
static inline void ura_parse_slot(unsigned slot_type, unsigned chan, unsigned len_base,
                                  unsigned len_offset, unsigned len_width, unsigned next_state)
{
    URA_REG(URA_PRS_CTRL(slot_type)) = URA_PRS_VALID
        | ((chan << URA_PRS_CHAN_SHIFT) & URA_PRS_CHAN_MASK)
        | (next_state ? URA_PRS_NEXT_STATE : 0u)
        | ((len_base << URA_PRS_LEN_BASE_SHIFT) & URA_PRS_LEN_BASE_MASK)
        | ((len_width << URA_PRS_LEN_WIDTH_SHIFT) & URA_PRS_LEN_WIDTH_MASK)
        | ((len_offset << URA_PRS_LEN_OFFSET_SHIFT) & URA_PRS_LEN_OFFSET_MASK);
}

/* Enable record field `field` of entry slot_type, width in bits from 1 to 64 */
static inline void ura_parse_entry(unsigned slot_type, unsigned field, unsigned offset,
                                   unsigned width)
{
    URA_REG(URA_PRS_FIELD(slot_type, field)) = URA_PRS_FIELD_EN
        | ((offset << URA_PRS_FIELD_OFFSET_SHIFT) & URA_PRS_FIELD_OFFSET_MASK)
        | (((width - 1u) << URA_PRS_FIELD_WIDTH_SHIFT) & URA_PRS_FIELD_WIDTH_MASK);
}

#endif /* URA_REGS_H */
