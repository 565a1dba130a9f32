#ifndef ACB_REGS_H
#define ACB_REGS_H

/* byte offsets from the bridge APB base */
#define ACB_ID                      0x000u
#define ACB_CONFIG                  0x004u
#define ACB_STATUS                  0x008u
#define ACB_CTRL                    0x00Cu
#define ACB_ROUTE_SHIFT             0x010u
#define ACB_ROUTE_INTLV             0x014u
#define ACB_TIMEOUT_SNOOP           0x020u
#define ACB_TIMEOUT_HN              0x024u
#define ACB_TIMEOUT_HOME            0x028u
#define ACB_TIMEOUT_MARGIN          0x02Cu
#define ACB_IRQ_STATUS              0x030u
#define ACB_IRQ_ENABLE              0x034u
#define ACB_FENCE                   0x038u
#define ACB_ERROR_INFO              0x040u
#define ACB_ERROR_ADDR_LO           0x044u
#define ACB_ERROR_ADDR_HI           0x048u
#define ACB_ERROR_TXN               0x04Cu
#define ACB_ERROR_COUNT             0x050u
#define ACB_RANGE_BASE(i)           (0x100u + 16u * (i))
#define ACB_RANGE_LIMIT(i)          (0x104u + 16u * (i))
#define ACB_RANGE_HI(i)             (0x108u + 16u * (i))
#define ACB_RANGE_CTRL(i)           (0x10Cu + 16u * (i))
#define ACB_HT_QUOTA(p)             (0x200u + 8u * (p))
#define ACB_RT_QUOTA(p)             (0x204u + 8u * (p))
#define ACB_WEIGHT(p)               (0x240u + 4u * (p))
#define ACB_FLITS(p)                (0x300u + 8u * (p))
#define ACB_DATA_FLITS(p)           (0x304u + 8u * (p))
#define ACB_ROUTE_ERRS              0x330u
#define ACB_REQUESTS(p)             (0x400u + 4u * (p))
#define ACB_RETRIES(p)              (0x410u + 4u * (p))
#define ACB_SNOOPS(p)               (0x420u + 4u * (p))
#define ACB_EVICTIONS(p)            (0x430u + 4u * (p))
#define ACB_BACK_INVALIDATIONS(p)   (0x440u + 4u * (p))
#define ACB_TIMEOUTS(p)             (0x450u + 4u * (p))
#define ACB_FENCES(p)               (0x460u + 4u * (p))
#define ACB_POISONED(p)             (0x470u + 4u * (p))

#define ACB_ROUTE_RANGES            8u
#define ACB_ROUTE_INTLV_ENTRIES     16u

/* ID */
#define ACB_ID_VALUE                0x0ACB0001u

/* CONFIG */
#define ACB_CONFIG_NUM_SOCKETS_MASK 0x00000007u
#define ACB_CONFIG_NUM_SOCKETS_SHIFT 0
#define ACB_CONFIG_SOCKET_ID_MASK   0x00000030u
#define ACB_CONFIG_SOCKET_ID_SHIFT  4
#define ACB_CONFIG_HT_DEPTH32_MASK  0x00003F00u
#define ACB_CONFIG_HT_DEPTH32_SHIFT 8
#define ACB_CONFIG_RT_DEPTH32_MASK  0x003F0000u
#define ACB_CONFIG_RT_DEPTH32_SHIFT 16
#define ACB_CONFIG_SF_ENTRIES_LOG2_MASK  0x1F000000u
#define ACB_CONFIG_SF_ENTRIES_LOG2_SHIFT 24
#define ACB_CONFIG_SF_WAYS_LOG2_M2_MASK  0xE0000000u
#define ACB_CONFIG_SF_WAYS_LOG2_M2_SHIFT 29

/* STATUS */
#define ACB_STATUS_READY            0x00000001u
#define ACB_STATUS_RECOVERY_DONE    0x00000002u

/* CTRL */
#define ACB_CTRL_RECOVERY_DONE      0x00000001u

/* ROUTE_SHIFT, values above ACB_ROUTE_SHIFT_MAX are refused */
#define ACB_ROUTE_SHIFT_MASK        0x0000003Fu
#define ACB_ROUTE_SHIFT_MAX         36u

/* ROUTE_INTLV, entry i at bits 2i+1:2i */
#define ACB_ROUTE_INTLV_MASK(i)     (0x3u << (2u * (i)))
#define ACB_ROUTE_INTLV_SHIFT(i)    (2u * (i))

/* RANGE_HI */
#define ACB_RANGE_HI_BASE_MASK      0x00000003u
#define ACB_RANGE_HI_BASE_SHIFT     0
#define ACB_RANGE_HI_LIMIT_MASK     0x00000300u
#define ACB_RANGE_HI_LIMIT_SHIFT    8

/* RANGE_CTRL */
#define ACB_RANGE_CTRL_VALID        0x00000001u
#define ACB_RANGE_CTRL_DEVICE       0x00000002u
#define ACB_RANGE_CTRL_HOME_MASK    0x00000030u
#define ACB_RANGE_CTRL_HOME_SHIFT   4

/* HT_QUOTA and RT_QUOTA, per slice */
#define ACB_QUOTA_FLOOR_MASK        0x000001FFu
#define ACB_QUOTA_FLOOR_SHIFT       0
#define ACB_QUOTA_CAP_MASK          0x01FF0000u
#define ACB_QUOTA_CAP_SHIFT         16

/* WEIGHT, 0 counts as 1 */
#define ACB_WEIGHT_MASK             0x0000000Fu

/* TIMEOUT_*, in ticks of ACB_TIMEOUT_TICK cycles */
#define ACB_TIMEOUT_TICK            1024u
#define ACB_TIMEOUT_MASK            0x0000FFFFu
#define ACB_TIMEOUT_MARGIN_FIFO_MASK 0x0000FFFFu
#define ACB_TIMEOUT_MARGIN_FIFO_SHIFT 0
#define ACB_TIMEOUT_MARGIN_ROUND_TRIP_MASK 0xFFFF0000u
#define ACB_TIMEOUT_MARGIN_ROUND_TRIP_SHIFT 16
#define ACB_TIMEOUT_SNOOP_RESET     16u
#define ACB_TIMEOUT_HN_RESET        64u
#define ACB_TIMEOUT_HOME_RESET      1024u
#define ACB_TIMEOUT_FIFO_RESET      64u
#define ACB_TIMEOUT_ROUND_TRIP_RESET 4u

/* a timeout write is refused unless this holds with the new value in place */
#define ACB_TIMEOUT_LEGAL(s, h, r, f, t) \
    ((s) >= 1u && (s) < (h) && (h) < (r) && \
     (unsigned long long)(r) > (unsigned long long)(f) + (t) + 4ull * ((unsigned long long)(s) + 2ull * (h)))

/* error codes, in ERROR_INFO and as IRQ bit (code - 1) */
#define ACB_ERROR_ROUTE             1u
#define ACB_ERROR_PROTOCOL          2u
#define ACB_ERROR_REFUSED           3u
#define ACB_ERROR_TIMEOUT           4u
#define ACB_ERROR_LINK_DOWN         5u
#define ACB_ERROR_FENCE             6u
#define ACB_ERROR_POISON            7u
#define ACB_ERROR_SNP_STATE         8u

/* IRQ_STATUS (W1C) and IRQ_ENABLE */
#define ACB_IRQ_BIT(code)           (1u << ((code) - 1u))
#define ACB_IRQ_MASK                0x000000FFu
#define ACB_IRQ_ENABLE_RESET        0x000000FFu

/* FENCE (W1S), bit p reads 1 while peer p is fenced */
#define ACB_FENCE_PEER(p)           (1u << (p))
#define ACB_ERROR_PEER_HN           3u

/* ERROR_INFO, writing ACB_ERROR_INFO_VALID clears the log and ERROR_COUNT */
#define ACB_ERROR_INFO_CODE_MASK    0x0000000Fu
#define ACB_ERROR_INFO_CODE_SHIFT   0
#define ACB_ERROR_INFO_PEER_MASK    0x00000300u
#define ACB_ERROR_INFO_PEER_SHIFT   8
#define ACB_ERROR_INFO_VALID        0x80000000u

/* ERROR_ADDR_HI and ERROR_TXN */
#define ACB_ERROR_ADDR_HI_MASK      0x000000FFu
#define ACB_ERROR_TXN_TXN_MASK      0x00001FFFu
#define ACB_ERROR_TXN_TXN_SHIFT     0
#define ACB_ERROR_TXN_AGENT_MASK    0x003F0000u
#define ACB_ERROR_TXN_AGENT_SHIFT   16

#endif
