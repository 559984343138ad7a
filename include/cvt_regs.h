/* Cavite-ISL register map and packet layouts, as software sees them */

#ifndef CVT_REGS_H
#define CVT_REGS_H

#include <stdint.h>

/* Every register is a 32-bit word at a 4-byte aligned offset from the block's base. */

/* Global page */
#define CVT_ID                  0x000u
#define CVT_VERSION             0x004u
#define CVT_BUILD               0x008u
#define CVT_TIME_LO             0x010u
#define CVT_TIME_HI             0x014u
#define CVT_TSET_LO             0x018u
#define CVT_TSET_HI             0x01Cu
#define CVT_PPS_LO              0x020u
#define CVT_PPS_HI              0x024u
#define CVT_IRQ_STATUS          0x028u
#define CVT_IRQ_ENABLE          0x02Cu
#define CVT_ERROR               0x030u

#define CVT_ID_VALUE            0x43565449u
#define CVT_VERSION_MAJOR(v)    (((v) >> 16) & 0xFFFFu)
#define CVT_VERSION_MINOR(v)    ((v) & 0xFFFFu)

#define CVT_BUILD_NUM_PORTS(v)  ((v) & 0xFu)
#define CVT_BUILD_NUM_LANES(v)  (((v) >> 8) & 0x1Fu)

/* Port pages: port p at 0x100 * (p + 1) */
#define CVT_MAX_PORTS           4u
#define CVT_PORT_BASE(p)        (0x100u * ((uint32_t)(p) + 1u))
#define CVT_PORT_REG(p, off)    (CVT_PORT_BASE(p) + (off))

#define CVT_P_MODE              0x00u
#define CVT_P_AGC               0x04u
#define CVT_P_CFC               0x08u
#define CVT_P_FFC               0x0Cu
#define CVT_P_TIM               0x10u
#define CVT_P_COMMIT            0x14u
#define CVT_P_CTRL              0x18u
#define CVT_P_STATUS            0x1Cu
#define CVT_P_TX_SENT           0x20u
#define CVT_P_TX_MALFORMED      0x24u
#define CVT_P_TX_REFUSED        0x28u
#define CVT_P_RX_FRAMES         0x2Cu
#define CVT_P_RX_LOSS           0x30u
#define CVT_P_RX_OVERFLOW       0x34u
#define CVT_P_DEC_FRAMES        0x38u
#define CVT_P_DEC_SYNFAIL       0x3Cu
#define CVT_P_DEC_HOSTDROP      0x40u
#define CVT_P_RX_UNCONFIRMED    0x44u

/* MODE (pending until COMMIT) */
#define CVT_MODE_MOD_SHIFT      0
#define CVT_MODE_MOD_MASK       0x00000003u
#define CVT_MODE_LOG2F_SHIFT    4
#define CVT_MODE_LOG2F_MASK     0x00000070u
#define CVT_MODE_MAX_ITER_SHIFT 8
#define CVT_MODE_MAX_ITER_MASK  0x00001F00u
#define CVT_MODE_ET             0x00010000u
#define CVT_MODE_RESET          0x00011001u

#define CVT_MOD_BPSK            0u
#define CVT_MOD_QPSK            1u
#define CVT_MOD_OQPSK           2u
#define CVT_LOG2F_MAX           4u
#define CVT_MAX_ITER_MIN        1u
#define CVT_MAX_ITER_MAX        16u

#define CVT_MODE(mod, log2f, max_iter, et)                                  \
    ((((uint32_t)(mod) << CVT_MODE_MOD_SHIFT) & CVT_MODE_MOD_MASK) |       \
     (((uint32_t)(log2f) << CVT_MODE_LOG2F_SHIFT) & CVT_MODE_LOG2F_MASK) | \
     (((uint32_t)(max_iter) << CVT_MODE_MAX_ITER_SHIFT) &                  \
      CVT_MODE_MAX_ITER_MASK) |                                            \
     ((et) ? CVT_MODE_ET : 0u))

/*
 * Loop gain code: shift s in bits 15:11 and mantissa m in bits 10:0, standing
 * for the gain m * 2^-(10 + s). For example 0x2666 is s = 4, m = 0x666, about
 * 0.1. AGC and CFC hold one code in bits 15:0; FFC and TIM hold the
 * proportional gain in bits 15:0 and the integral gain in bits 31:16.
 */
#define CVT_GAIN_SHIFT_SHIFT    11
#define CVT_GAIN_SHIFT_MASK     0xF800u
#define CVT_GAIN_MANT_MASK      0x07FFu
#define CVT_GAIN_CODE(shift, mant)                                           \
    ((uint16_t)((((uint32_t)(shift) << CVT_GAIN_SHIFT_SHIFT) & CVT_GAIN_SHIFT_MASK) | \
                ((uint32_t)(mant) & CVT_GAIN_MANT_MASK)))
#define CVT_GAIN_CODE_SHIFT(c)  (((uint32_t)(c) & CVT_GAIN_SHIFT_MASK) >> CVT_GAIN_SHIFT_SHIFT)
#define CVT_GAIN_CODE_MANT(c)   ((uint32_t)(c) & CVT_GAIN_MANT_MASK)
#define CVT_GAIN_PAIR(kp, ki)   (((uint32_t)(uint16_t)(ki) << 16) | (uint16_t)(kp))
#define CVT_GAIN_KP(v)          ((uint16_t)((v) & 0xFFFFu))
#define CVT_GAIN_KI(v)          ((uint16_t)((v) >> 16))

/* COMMIT: copies MODE, AGC, CFC, FFC and TIM into the port's committed set */
#define CVT_COMMIT_GO           0x00000001u

/* CTRL */
#define CVT_CTRL_TX_EN          0x00000001u
#define CVT_CTRL_RX_EN          0x00000002u

/* STATUS */
#define CVT_STATUS_LOCK_MASK    0x00000003u
#define CVT_STATUS_STREAMING    0x00000004u
#define CVT_LOCK_SEARCH         0u
#define CVT_LOCK_VERIFY         1u
#define CVT_LOCK_LOCKED         2u

/* IRQ_STATUS and IRQ_ENABLE (write one to clear IRQ_STATUS) */
#define CVT_IRQ_REFUSED(p)      (0x1u << (4u * (uint32_t)(p)))
#define CVT_IRQ_OVERFLOW(p)     (0x2u << (4u * (uint32_t)(p)))
#define CVT_IRQ_HOSTDROP(p)     (0x4u << (4u * (uint32_t)(p)))
#define CVT_IRQ_LOSS(p)         (0x8u << (4u * (uint32_t)(p)))
#define CVT_IRQ_PORT(p)         (0xFu << (4u * (uint32_t)(p)))
#define CVT_IRQ_PPS             0x00010000u
#define CVT_IRQ_ERROR           0x00020000u

/* ERROR (write one to clear) */
#define CVT_ERROR_STROBE        0x00000001u
#define CVT_ERROR_MODE          0x00000002u

/* Bus responses */
#define CVT_RESP_OKAY           0u
#define CVT_RESP_SLVERR         2u

/* Transmit packet: eight words on the port's stream */
#define CVT_TX_WORDS            8u
#define CVT_TX_LAUNCH_LO        0u
#define CVT_TX_LAUNCH_HI        1u
#define CVT_TX_PAYLOAD          2u
#define CVT_TX_PAYLOAD_WORDS    6u
#define CVT_INFO_BITS           175u
#define CVT_TX_PAD_MASK         0xFFFF8000u /* word 7, must be zero */

/* Decoded packet: twelve words on the receive stream */
#define CVT_RX_WORDS            12u
#define CVT_RX_STATUS           0u
#define CVT_RX_FRAC             1u
#define CVT_RX_TIME_LO          2u
#define CVT_RX_TIME_HI          3u
#define CVT_RX_EVM_ERR          4u
#define CVT_RX_EVM_REF          5u
#define CVT_RX_PAYLOAD          6u

#define CVT_RX_ST_PORT(w)       ((w) & 0x3u)
#define CVT_RX_ST_MOD(w)        (((w) >> 2) & 0x3u)
#define CVT_RX_ST_ITER(w)       (((w) >> 4) & 0x1Fu)
#define CVT_RX_ST_SYN_OK        0x00000200u
#define CVT_RX_ST_TSET          0x00000400u
#define CVT_RX_ST_UNCONF        0x00000800u
#define CVT_RX_ST_TDRIFT        0x00001000u
#define CVT_RX_ST_SEQ(w)        (((w) >> 16) & 0xFFFFu)

/* Register access through a mapped base */
static inline uint32_t cvt_read(volatile const uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void cvt_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

/* 64-bit reads: the low word first, which captures the high word */
static inline uint64_t cvt_read_time(volatile const uint32_t *base)
{
    uint32_t low = cvt_read(base, CVT_TIME_LO);
    return ((uint64_t)cvt_read(base, CVT_TIME_HI) << 32) | low;
}

static inline uint64_t cvt_read_pps(volatile const uint32_t *base)
{
    uint32_t low = cvt_read(base, CVT_PPS_LO);
    return ((uint64_t)cvt_read(base, CVT_PPS_HI) << 32) | low;
}

/* Time set: the write of the high word requests the set at the next strobe */
static inline void cvt_set_time(volatile uint32_t *base, uint64_t time)
{
    cvt_write(base, CVT_TSET_LO, (uint32_t)time);
    cvt_write(base, CVT_TSET_HI, (uint32_t)(time >> 32));
}

#endif /* CVT_REGS_H */
