/* Tablas-SUL register map */

#ifndef TBL_REGS_H
#define TBL_REGS_H

/* Byte offsets on the APB port. Every register is 32 bits wide. */
#define TBL_REG_ID                0x000u
#define TBL_REG_LINK_CTRL         0x004u
#define TBL_REG_LINK_STATUS       0x008u
#define TBL_REG_DIE_ID            0x00Cu
#define TBL_REG_IRQ_STATUS        0x010u
#define TBL_REG_IRQ_ENABLE        0x014u
#define TBL_REG_VC_WEIGHT_LO      0x020u
#define TBL_REG_VC_WEIGHT_HI      0x024u
#define TBL_REG_PORT_WEIGHT       0x028u
#define TBL_REG_VC_CAP(v)         (0x040u + 4u * (unsigned)(v))
#define TBL_REG_CLASS_LIMIT(c)    (0x060u + 4u * (unsigned)(c))
#define TBL_REG_CREDIT_CFG        0x070u
#define TBL_REG_SYNC_INTERVAL     0x074u
#define TBL_REG_REPLAY_TIMEOUT    0x078u
#define TBL_REG_RETRY_LIMIT       0x07Cu
#define TBL_REG_INIT_QUIET        0x080u
#define TBL_REG_CNT_CRC           0x100u
#define TBL_REG_CNT_SEQ           0x104u
#define TBL_REG_CNT_REPLAY        0x108u
#define TBL_REG_CNT_TIMEOUT       0x10Cu
#define TBL_REG_CNT_SYNC          0x110u
#define TBL_REG_CNT_PROTOCOL      0x114u

#define TBL_NUM_VC                8u
#define TBL_NUM_CLASS             4u
#define TBL_NUM_PORT              4u

/* ID */
#define TBL_ID_VALUE              0x54424C01u

/* LINK_CTRL: writing 1 restarts link initialization, reads as 0 */
#define TBL_LINK_CTRL_RESTART     (1u << 0)

/* LINK_STATUS, read only */
#define TBL_LINK_STATUS_UP        (1u << 0)
#define TBL_LINK_STATUS_INIT      (1u << 1)
#define TBL_LINK_STATUS_FAILED    (1u << 2)

/* DIE_ID */
#define TBL_DIE_ID_MASK           0xFFu

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define TBL_IRQ_CRC               (1u << 0)
#define TBL_IRQ_SEQ               (1u << 1)
#define TBL_IRQ_REPLAY            (1u << 2)
#define TBL_IRQ_TIMEOUT           (1u << 3)
#define TBL_IRQ_SYNC              (1u << 4)
#define TBL_IRQ_PROTOCOL          (1u << 5)
#define TBL_IRQ_LINK_FAIL         (1u << 6)
#define TBL_IRQ_PEER_RESET        (1u << 7)
#define TBL_IRQ_LINK_UP           (1u << 8)
#define TBL_IRQ_ALL               0x1FFu

/* VC_WEIGHT_LO holds VCs 0 to 3, VC_WEIGHT_HI VCs 4 to 7, PORT_WEIGHT ports 0 to 3 */
#define TBL_WEIGHT_SHIFT(i)       (8u * ((unsigned)(i) & 3u))
#define TBL_WEIGHT_MASK           0xFFu

/* VC_CAP, in slots */
#define TBL_VC_CAP_MASK           0x1FFFu

/* CLASS_LIMIT, outstanding HBM transactions */
#define TBL_CLASS_LIMIT_MASK      0x1FFu

/* CREDIT_CFG */
#define TBL_CREDIT_THRESH_SHIFT   0u
#define TBL_CREDIT_THRESH_MASK    0xFFu
#define TBL_CREDIT_TIMER_SHIFT    16u
#define TBL_CREDIT_TIMER_MASK     0xFFu

/* SYNC_INTERVAL, REPLAY_TIMEOUT, RETRY_LIMIT, INIT_QUIET */
#define TBL_SYNC_INTERVAL_MASK    0xFFFFu
#define TBL_REPLAY_TIMEOUT_MASK   0xFFFFu
#define TBL_RETRY_LIMIT_MASK      0xFFu
#define TBL_INIT_QUIET_MASK       0xFFFFu

/* Reset values */
#define TBL_RST_VC_WEIGHT         0x01010101u
#define TBL_RST_PORT_WEIGHT       0x01010101u
#define TBL_RST_VC_CAP            7552u
#define TBL_RST_CLASS_LIMIT       256u
#define TBL_RST_CREDIT_CFG        0x00200010u
#define TBL_RST_SYNC_INTERVAL     512u
#define TBL_RST_REPLAY_TIMEOUT    1500u
#define TBL_RST_RETRY_LIMIT       8u
#define TBL_RST_INIT_QUIET        1024u

/*
 * Error counters are 32 bits and stop at 0xFFFFFFFF. A write of any value,
 * with any byte strobes, clears the counter.
 */
#define TBL_CNT_MAX               0xFFFFFFFFu

#endif /* TBL_REGS_H */
