#ifndef RCC_REGS_H
#define RCC_REGS_H

/* IDENTIFICATION */
#define RCC_ID_VALUE      0x52434301u
#define RCC_VERSION_VALUE 0x00010000u

/* GLOBAL REGISTERS */
#define RCC_REG_ID             0x0000u
#define RCC_REG_VERSION        0x0004u
#define RCC_REG_CTRL           0x0008u /* reserved, reads 0 */
#define RCC_REG_STATUS         0x000Cu
#define RCC_REG_TIME_LO        0x0010u
#define RCC_REG_TIME_HI        0x0014u
#define RCC_REG_IRQ_STATUS     0x0018u
#define RCC_REG_IRQ_ENABLE     0x001Cu
#define RCC_REG_MTU            0x0020u
#define RCC_REG_UNREACH_RETRY  0x0024u
#define RCC_REG_FLOWLET_GAP    0x0028u
#define RCC_REG_EWMA_SHIFT     0x002Cu
#define RCC_REG_HYSTERESIS     0x0030u
#define RCC_REG_FAIL_THRESHOLD 0x0034u
#define RCC_REG_PROBE_INTERVAL 0x0038u
#define RCC_REG_DOWNLINK_RATE  0x003Cu
#define RCC_REG_CMD_FLOW       0x0040u
#define RCC_REG_CMD_ARGS       0x0044u
#define RCC_REG_CMD_DEST       0x0048u
#define RCC_REG_CMD_RATE       0x004Cu
#define RCC_REG_CMD_OP         0x0050u
#define RCC_REG_CMD_STATUS     0x0054u
#define RCC_REG_DOWNLINK_BURST 0x0058u
#define RCC_REG_GRANT_INTERVAL 0x005Cu
#define RCC_REG_FB_LAT_MAX     0x0060u /* any write clears it */
#define RCC_REG_CMD_DATA(k)    (0x0080u + 4u * (unsigned)(k))
#define RCC_CMD_DATA_WORDS     32u

/* CLASS REGISTERS */
#define RCC_NUM_CLASSES        8u
#define RCC_CLASS_BASE         0x0100u
#define RCC_CLASS_STRIDE       0x0040u
#define RCC_CLASS_REG(c, off)  (RCC_CLASS_BASE + RCC_CLASS_STRIDE * (unsigned)(c) + (off))

#define RCC_CLS_MODE           0x00u
#define RCC_CLS_QUANTUM        0x04u
#define RCC_CLS_BDP            0x08u
#define RCC_CLS_MAX_LAG        0x0Cu
#define RCC_CLS_TARGET_DELAY   0x10u
#define RCC_CLS_MD_SHIFT       0x14u
#define RCC_CLS_AI_RATE        0x18u
#define RCC_CLS_AI_WINDOW      0x1Cu
#define RCC_CLS_RATE_MIN       0x20u
#define RCC_CLS_RATE_MAX       0x24u
#define RCC_CLS_WINDOW_MAX     0x28u
#define RCC_CLS_RTO_MIN        0x2Cu
#define RCC_CLS_RTO_MAX        0x30u
#define RCC_CLS_GRANT_LIMIT    0x34u
#define RCC_CLS_GRANT_TIMEOUT  0x38u

/* COUNTERS */
/* Read the low word first: it latches the high word for the next high read. */
#define RCC_CNT_HI_OFFSET      4u
#define RCC_CNT_BASE           0x1000u
#define RCC_CNT_CLASS_STRIDE   0x20u
#define RCC_CNT_CLASS(c, off)  (RCC_CNT_BASE + RCC_CNT_CLASS_STRIDE * (unsigned)(c) + (off))
#define RCC_CNT_DECISIONS      0x00u
#define RCC_CNT_BYTES          0x08u
#define RCC_CNT_PIPE_DROPS     0x10u
#define RCC_CNT_DUPLICATES     0x18u
#define RCC_CNT_DROP(reason)   (0x1100u + 8u * (unsigned)(reason))
#define RCC_CNT_RTO            0x1180u
#define RCC_CNT_RTS_RESENT     0x1188u
#define RCC_CNT_GRANTS         0x1190u
#define RCC_CNT_WRITTEN_OFF    0x1198u
#define RCC_CNT_UNREACH        0x11A0u
#define RCC_CNT_PROBES         0x11A8u
#define RCC_CNT_RX_DROPS       0x11B0u

#define RCC_NUM_PATHS           16u
#define RCC_CNT_PATH_BASE       0x1200u
#define RCC_CNT_PATH_STRIDE     0x20u
#define RCC_CNT_PATH(p, off)    (RCC_CNT_PATH_BASE + RCC_CNT_PATH_STRIDE * (unsigned)(p) + (off))
#define RCC_CNT_PATH_DECISIONS  0x00u
#define RCC_CNT_PATH_BYTES      0x08u
#define RCC_CNT_PATH_TIMEOUTS   0x10u
#define RCC_CNT_PATH_FAILURES   0x18u

#define RCC_CNT_CLASS_EV_BASE   0x1400u
#define RCC_CNT_CLASS_EV_STRIDE 0x80u
#define RCC_CNT_CLASS_EV(c, off) \
  (RCC_CNT_CLASS_EV_BASE + RCC_CNT_CLASS_EV_STRIDE * (unsigned)(c) + (off))
#define RCC_CNT_EV_ACKS         0x00u
#define RCC_CNT_EV_NACKS        0x08u
#define RCC_CNT_EV_GRANTS       0x10u
#define RCC_CNT_EV_CNPS         0x18u
#define RCC_CNT_EV_POSTS        0x20u
#define RCC_CNT_EV_MARKS        0x28u
#define RCC_CNT_EV_RTOS         0x30u
#define RCC_CNT_EV_GRANTS_SENT  0x38u
#define RCC_CNT_EV_GRANT_BYTES  0x40u
#define RCC_CNT_EV_INVALID      0x48u
#define RCC_CNT_EV_GEN          0x50u
#define RCC_CNT_EV_RANGE        0x58u
#define RCC_CNT_EV_UNSUPPORTED  0x60u

/* REGISTER FIELDS */
#define RCC_STATUS_INIT_DONE      0x1u
#define RCC_STATUS_CMD_BUSY       0x2u

#define RCC_IRQ_INGRESS_DROP      0x1u
#define RCC_IRQ_CMD_ERROR         0x2u
#define RCC_IRQ_UNREACHABLE       0x4u

#define RCC_CMD_FLOW_MASK         0xFFFFu
#define RCC_CMD_DEST_MASK         0xFFFFu
#define RCC_CMD_ARGS_MODE_SHIFT   0u
#define RCC_CMD_ARGS_MODE_MASK    0x3u
#define RCC_CMD_ARGS_CLASS_SHIFT  2u
#define RCC_CMD_ARGS_CLASS_MASK   0x7u
#define RCC_CMD_ARGS_POLICY_SHIFT 5u
#define RCC_CMD_ARGS_POLICY_MASK  0x3u
#define RCC_CMD_ARGS_PATH_SHIFT   7u
#define RCC_CMD_ARGS_PATH_MASK    0xFu
#define RCC_CMD_ARGS(mode, cls, policy, path)                                        \
  ((((unsigned)(mode) & RCC_CMD_ARGS_MODE_MASK) << RCC_CMD_ARGS_MODE_SHIFT) |       \
   (((unsigned)(cls) & RCC_CMD_ARGS_CLASS_MASK) << RCC_CMD_ARGS_CLASS_SHIFT) |      \
   (((unsigned)(policy) & RCC_CMD_ARGS_POLICY_MASK) << RCC_CMD_ARGS_POLICY_SHIFT) | \
   (((unsigned)(path) & RCC_CMD_ARGS_PATH_MASK) << RCC_CMD_ARGS_PATH_SHIFT))

#define RCC_CMD_OP_MASK           0x7u
#define RCC_CMD_STATUS_BUSY       0x1u
#define RCC_CMD_STATUS_ERROR      0x2u
#define RCC_CMD_STATUS_GEN_SHIFT  8u
#define RCC_CMD_STATUS_GEN_MASK   0xFFu

#define RCC_FB_LAT_MAX_MASK       0xFFu

#define RCC_CLS_MODE_MODE_SHIFT   0u
#define RCC_CLS_MODE_MODE_MASK    0x3u
#define RCC_CLS_MODE_POLICY_SHIFT 2u
#define RCC_CLS_MODE_POLICY_MASK  0x3u
#define RCC_CLS_QUANTUM_MASK      0xFFFFu

/* RESET VALUES AND LEGAL RANGES */
#define RCC_MTU_RESET             4096u
#define RCC_MTU_MIN               64u
#define RCC_MTU_MAX               9216u
#define RCC_UNREACH_RETRY_RESET   4096u
#define RCC_FLOWLET_GAP_RESET     2048u
#define RCC_EWMA_SHIFT_RESET      3u
#define RCC_HYSTERESIS_RESET      16u
#define RCC_FAIL_THRESHOLD_RESET  3u
#define RCC_PROBE_INTERVAL_RESET  4500u
#define RCC_DOWNLINK_RATE_RESET   0xDE000000u
#define RCC_DOWNLINK_BURST_RESET  8192u
#define RCC_GRANT_INTERVAL_RESET  0x00012735u
#define RCC_CLS_MODE_RESET        0x0000000Du
#define RCC_QUANTUM_RESET         4096u
#define RCC_QUANTUM_MAX           65535u
#define RCC_BDP_RESET             1048576u
#define RCC_BDP_MAX               (1u << 30)
#define RCC_MAX_LAG_RESET         65536u
#define RCC_TARGET_DELAY_RESET    6750u
#define RCC_MD_SHIFT_RESET        2u
#define RCC_AI_RATE_RESET         0x00010000u
#define RCC_AI_WINDOW_RESET       64u
#define RCC_RATE_MIN_RESET        0x00010000u
#define RCC_RATE_MAX_RESET        0xDE000000u
#define RCC_WINDOW_MAX_RESET      2097152u
#define RCC_RTO_MIN_RESET         45000u
#define RCC_RTO_MAX_RESET         4500000u
#define RCC_GRANT_LIMIT_RESET     1048576u
#define RCC_GRANT_TIMEOUT_RESET   90000u
/* Bounds in cycles are at most 2^(stamp_w - 2); stamp_w is 32 except in the narrow test build. */
#define RCC_TIME_BOUND(stamp_w)   (1u << ((stamp_w) - 2u))
/* A write outside its range returns SLVERR and changes nothing. Bounds named
   MTU, RATE_MIN, RATE_MAX, RTO_MIN or RTO_MAX take that register's value at
   the time of the write. */
#define RCC_CYCLES_MIN            1u /* UNREACH_RETRY, FLOWLET_GAP, PROBE_INTERVAL, RTO_MIN, GRANT_TIMEOUT */
#define RCC_EWMA_SHIFT_MIN        1u
#define RCC_EWMA_SHIFT_MAX        8u
#define RCC_HYSTERESIS_MAX        0xFFFFFu
#define RCC_FAIL_THRESHOLD_MIN    1u
#define RCC_FAIL_THRESHOLD_MAX    15u
#define RCC_DOWNLINK_RATE_MIN     256u
#define RCC_DOWNLINK_BURST_MAX    (1u << 20) /* at least MTU */
#define RCC_MD_SHIFT_MIN          1u
#define RCC_MD_SHIFT_MAX          8u
#define RCC_TARGET_DELAY_MIN      1u
#define RCC_TARGET_DELAY_MAX      0x00FFFFFFu
#define RCC_AI_WINDOW_MAX         65535u
#define RCC_WINDOW_MAX_MAX        (1u << 30) /* at least MTU */
#define RCC_GRANT_LIMIT_MAX       (1u << 30) /* at least MTU */

/* NUMBER FORMATS */
#define RCC_RATE_FRAC_BITS        24u /* Q8.24 bytes per cycle */
#define RCC_INTERVAL_FRAC_BITS    24u /* Q16.24 cycles per byte */
#define RCC_INTERVAL_BITS         40u
#define RCC_RATE_MIN_LEGAL        256u /* 2^-16 bytes per cycle */
#define RCC_GEN_BITS              8u
#define RCC_OFFSET_BITS           32u

/* MODES AND POLICIES */
#define RCC_MODE_CLASS            0u
#define RCC_MODE_PULL             1u
#define RCC_MODE_SENDER           2u
#define RCC_MODE_HYBRID           3u

#define RCC_POLICY_CLASS          0u
#define RCC_POLICY_SPRAY          1u
#define RCC_POLICY_FLOWLET        2u
#define RCC_POLICY_FIXED          3u

/* FLOW COMMANDS */
#define RCC_OP_NONE               0u
#define RCC_OP_SETUP              1u
#define RCC_OP_TEARDOWN           2u
#define RCC_OP_MODIFY             3u
#define RCC_OP_READ               4u
#define RCC_OP_RX_SETUP           5u
#define RCC_OP_RX_TEARDOWN        6u

/* EVENT AND DECISION CODES */
#define RCC_FB_ACK                1u
#define RCC_FB_NACK               2u
#define RCC_FB_GRANT              3u
#define RCC_FB_CNP                4u
#define RCC_FB_RTS                5u
#define RCC_FB_RX_PROG            6u
#define RCC_FB_PROBE_ACK          7u

#define RCC_REQ_POST              1u

#define RCC_DEC_DATA              0u
#define RCC_DEC_RTS               1u
#define RCC_DEC_PROBE             2u

#define RCC_DROP_BAD_TYPE         1u
#define RCC_DROP_RESERVED         2u
#define RCC_DROP_FLOW_RANGE       3u
#define RCC_DROP_DEST_RANGE       4u
#define RCC_DROP_INVALID          5u
#define RCC_DROP_GEN              6u
#define RCC_DROP_RANGE            7u
#define RCC_DROP_DUPLICATE        8u
#define RCC_DROP_UNSUPPORTED      9u

/* DESCRIPTOR FIELDS */
/* Each field is given as its lowest bit and width within the beat or slot. */
#define RCC_FB_DESC_BITS          192u
#define RCC_FB_KIND_LSB           0u
#define RCC_FB_KIND_WIDTH         4u
#define RCC_FB_RSVD_LSB           4u
#define RCC_FB_RSVD_WIDTH         30u
#define RCC_FB_CNP_LSB            34u
#define RCC_FB_ECN_LSB            35u
#define RCC_FB_PATH_LSB           36u
#define RCC_FB_PATH_WIDTH         4u
#define RCC_FB_GEN_LSB            40u
#define RCC_FB_GEN_WIDTH          8u
#define RCC_FB_FLOW_LSB           48u
#define RCC_FB_FLOW_WIDTH         16u
#define RCC_FB_DEST_LSB           64u
#define RCC_FB_DEST_WIDTH         16u
#define RCC_FB_OFFSET_LSB         80u
#define RCC_FB_OFFSET_WIDTH       32u
#define RCC_FB_TS_ECHO_LSB        112u
#define RCC_FB_TS_ECHO_WIDTH      64u
#define RCC_FB_QDEPTH_LSB         176u
#define RCC_FB_QDEPTH_WIDTH       16u

#define RCC_REQ_DESC_BITS         64u
#define RCC_REQ_KIND_LSB          0u
#define RCC_REQ_KIND_WIDTH        4u
#define RCC_REQ_RSVD_LSB          4u
#define RCC_REQ_RSVD_WIDTH        4u
#define RCC_REQ_GEN_LSB           8u
#define RCC_REQ_GEN_WIDTH         8u
#define RCC_REQ_FLOW_LSB          16u
#define RCC_REQ_FLOW_WIDTH        16u
#define RCC_REQ_POST_END_LSB      32u
#define RCC_REQ_POST_END_WIDTH    32u

/* Slot 0 is tdata[255:0] and holds the older decision. */
#define RCC_TX_BEAT_BITS          512u
#define RCC_DEC_SLOT_BITS         256u
#define RCC_DEC_SLOT_LSB(slot)    (256u * (unsigned)(slot))
#define RCC_DEC_VALID_LSB         0u
#define RCC_DEC_RSVD_LSB          1u
#define RCC_DEC_RSVD_WIDTH        61u
#define RCC_DEC_KIND_LSB          62u
#define RCC_DEC_KIND_WIDTH        2u
#define RCC_DEC_UNSCHED_LSB       64u
#define RCC_DEC_CLS_LSB           65u
#define RCC_DEC_CLS_WIDTH         3u
#define RCC_DEC_PATH_LSB          68u
#define RCC_DEC_PATH_WIDTH        4u
#define RCC_DEC_GEN_LSB           72u
#define RCC_DEC_GEN_WIDTH         8u
#define RCC_DEC_LEN_LSB           80u
#define RCC_DEC_LEN_WIDTH         16u
#define RCC_DEC_FLOW_LSB          96u
#define RCC_DEC_FLOW_WIDTH        16u
#define RCC_DEC_DEST_LSB          112u
#define RCC_DEC_DEST_WIDTH        16u
#define RCC_DEC_SEQ_LSB           128u
#define RCC_DEC_SEQ_WIDTH         32u
#define RCC_DEC_DEMAND_LSB        160u
#define RCC_DEC_DEMAND_WIDTH      32u
#define RCC_DEC_TS_LSB            192u
#define RCC_DEC_TS_WIDTH          64u

#define RCC_GRANT_DESC_BITS       64u
#define RCC_GRANT_CLS_LSB         0u
#define RCC_GRANT_CLS_WIDTH       3u
#define RCC_GRANT_RSVD_LSB        3u
#define RCC_GRANT_RSVD_WIDTH      5u
#define RCC_GRANT_GEN_LSB         8u
#define RCC_GRANT_GEN_WIDTH       8u
#define RCC_GRANT_FLOW_LSB        16u
#define RCC_GRANT_FLOW_WIDTH      16u
#define RCC_GRANT_END_LSB         32u
#define RCC_GRANT_END_WIDTH       32u

/* READ DATA */
/* CMD_DATA word k holds bits [32k+31:32k] of {TX, FB}, FB in the low bits. */
#define RCC_CTX_BITS                719u
#define RCC_CTX_WORDS               23u
#define RCC_CTX_FB_BITS             468u
#define RCC_CTX_TX_LSB              468u

#define RCC_CTX_FB_VALID_LSB        0u
#define RCC_CTX_FB_VALID_WIDTH      1u
#define RCC_CTX_FB_GEN_LSB          1u
#define RCC_CTX_FB_GEN_WIDTH        8u
#define RCC_CTX_FB_MODE_LSB         9u
#define RCC_CTX_FB_MODE_WIDTH       2u
#define RCC_CTX_FB_CLS_LSB          11u
#define RCC_CTX_FB_CLS_WIDTH        3u
#define RCC_CTX_FB_DEST_LSB         14u
#define RCC_CTX_FB_DEST_WIDTH       16u
#define RCC_CTX_FB_POLICY_LSB       30u
#define RCC_CTX_FB_POLICY_WIDTH     2u
#define RCC_CTX_FB_PATH_LSB         32u
#define RCC_CTX_FB_PATH_WIDTH       4u
#define RCC_CTX_FB_SND_UNA_LSB      36u
#define RCC_CTX_FB_SND_UNA_WIDTH    32u
#define RCC_CTX_FB_GRANT_END_LSB    68u
#define RCC_CTX_FB_GRANT_END_WIDTH  32u
#define RCC_CTX_FB_POST_END_LSB     100u
#define RCC_CTX_FB_POST_END_WIDTH   32u
#define RCC_CTX_FB_UNSCHED_END_LSB  132u
#define RCC_CTX_FB_UNSCHED_END_WIDTH 32u
#define RCC_CTX_FB_REWIND_OFF_LSB   164u
#define RCC_CTX_FB_REWIND_OFF_WIDTH 32u
#define RCC_CTX_FB_REWIND_CNT_LSB   196u
#define RCC_CTX_FB_REWIND_CNT_WIDTH 4u
#define RCC_CTX_FB_RATE_LSB         200u
#define RCC_CTX_FB_RATE_WIDTH       32u
#define RCC_CTX_FB_WINDOW_LSB       232u
#define RCC_CTX_FB_WINDOW_WIDTH     32u
#define RCC_CTX_FB_LAST_DEC_LSB     264u
#define RCC_CTX_FB_LAST_DEC_WIDTH   32u
#define RCC_CTX_FB_SRTT_LSB         296u
#define RCC_CTX_FB_SRTT_WIDTH       32u
#define RCC_CTX_FB_RTTVAR_LSB       328u
#define RCC_CTX_FB_RTTVAR_WIDTH     32u
#define RCC_CTX_FB_RTO_LSB          360u
#define RCC_CTX_FB_RTO_WIDTH        32u
#define RCC_CTX_FB_LAST_PROG_LSB    392u
#define RCC_CTX_FB_LAST_PROG_WIDTH  32u
#define RCC_CTX_FB_INTERVAL_LSB     424u
#define RCC_CTX_FB_INTERVAL_WIDTH   40u
#define RCC_CTX_FB_RTS_CNT_LSB      464u
#define RCC_CTX_FB_RTS_CNT_WIDTH    4u

#define RCC_CTX_TX_GEN_LSB          468u
#define RCC_CTX_TX_GEN_WIDTH        8u
#define RCC_CTX_TX_BUSY_LSB         476u
#define RCC_CTX_TX_BUSY_WIDTH       1u
#define RCC_CTX_TX_SND_NXT_LSB      477u
#define RCC_CTX_TX_SND_NXT_WIDTH    32u
#define RCC_CTX_TX_SND_MAX_LSB      509u
#define RCC_CTX_TX_SND_MAX_WIDTH    32u
#define RCC_CTX_TX_DEMAND_SENT_LSB  541u
#define RCC_CTX_TX_DEMAND_SENT_WIDTH 32u
#define RCC_CTX_TX_ELIG_LSB         573u
#define RCC_CTX_TX_ELIG_WIDTH       32u
#define RCC_CTX_TX_ELIG_FRAC_LSB    605u
#define RCC_CTX_TX_ELIG_FRAC_WIDTH  24u
#define RCC_CTX_TX_LAST_LEN_LSB     629u
#define RCC_CTX_TX_LAST_LEN_WIDTH   14u
#define RCC_CTX_TX_PATH_LSB         643u
#define RCC_CTX_TX_PATH_WIDTH       4u
#define RCC_CTX_TX_LAST_SEND_LSB    647u
#define RCC_CTX_TX_LAST_SEND_WIDTH  32u
#define RCC_CTX_TX_REWIND_CNT_LSB   679u
#define RCC_CTX_TX_REWIND_CNT_WIDTH 4u
#define RCC_CTX_TX_IDLE_SINCE_LSB   683u
#define RCC_CTX_TX_IDLE_SINCE_WIDTH 32u
#define RCC_CTX_TX_RTS_CNT_LSB      715u
#define RCC_CTX_TX_RTS_CNT_WIDTH    4u

#endif /* RCC_REGS_H */
