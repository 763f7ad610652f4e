/* Rovuma-RTR register map, as seen on the AXI4-Lite control port */
#ifndef RVR_REGS_H
#define RVR_REGS_H

#include <stdint.h>

/* bus widths and responses */
#define RVR_AXI_ADDR_BITS 16
#define RVR_AXI_DATA_BITS 32
#define RVR_AXI_RESP_OKAY 0x0u
#define RVR_AXI_RESP_SLVERR 0x2u
#define RVR_AXI_RESP_DECERR 0x3u

/* global registers */
#define RVR_REG_ID 0x0000u
#define RVR_REG_BUILD 0x0004u
#define RVR_REG_OWN_ID 0x0008u
#define RVR_REG_HOP_LIMIT 0x000Cu
#define RVR_REG_QUIESCE_BOUND 0x0010u
#define RVR_REG_CLASS_MODE 0x0014u
#define RVR_REG_CLASS_BIAS 0x0018u
#define RVR_REG_IRQ_STATUS 0x0020u
#define RVR_REG_IRQ_ENABLE 0x0024u
#define RVR_REG_ROUTE_VERSION 0x0028u
#define RVR_REG_STATS_CTRL 0x002Cu
#define RVR_REG_BANK_CMD 0x0030u
#define RVR_REG_BANK_STATUS 0x0034u
#define RVR_REG_TBL_ADDR 0x0038u
#define RVR_REG_TBL_DATA0 0x003Cu
#define RVR_REG_TBL_DATA1 0x0040u
#define RVR_REG_TBL_CMD 0x0044u
#define RVR_REG_ERR_CAPTURE 0x0048u
#define RVR_REG_LINK_EVENT0 0x0050u
#define RVR_REG_LINK_EVENT1 0x0054u
#define RVR_REG_CRD_EXCESS0 0x0058u
#define RVR_REG_CRD_EXCESS1 0x005Cu
#define RVR_PORT_MASK_REG(base, port) ((base) + 4u * ((uint32_t)(port) >> 5))
#define RVR_PORT_MASK_BIT(port) (1u << ((uint32_t)(port) & 31u))

/* address ranges; an unused offset inside a range answers DECERR */
#define RVR_RANGE_ADAPT_BASE 0x0060u
#define RVR_RANGE_RECONF_BASE 0x0080u
#define RVR_RANGE_EVT_BASE 0x0100u

/* reconfiguration */
#define RVR_REG_RCF_CMD 0x0080u
#define RVR_REG_RCF_PORTS0 0x0084u
#define RVR_REG_RCF_PORTS1 0x0088u
#define RVR_REG_RCF_STATUS 0x008Cu
#define RVR_REG_EPOCH_SEEN 0x0090u
#define RVR_REG_RCF_DONE0 0x0094u
#define RVR_REG_RCF_DONE1 0x0098u
#define RVR_REG_ROLE_STATUS 0x009Cu
#define RVR_REG_ROLE_TIMEOUT 0x00A0u
#define RVR_REG_EPOCH_PRESENT 0x00A4u
/* adaptive selection */
#define RVR_REG_HINT_CFG 0x0060u
#define RVR_REG_OCC_THRESH 0x0064u

/* event totals, 64 bits each; read the low word first, it latches the high word */
#define RVR_REG_EVT_BASE 0x0100u
#define RVR_REG_EVT_STRIDE 8u
#define RVR_REG_EVT_TOTAL_LO(code) (RVR_REG_EVT_BASE + RVR_REG_EVT_STRIDE * (uint32_t)(code))
#define RVR_REG_EVT_TOTAL_HI(code) (RVR_REG_EVT_TOTAL_LO(code) + 4u)

/* per-port registers, for ports below RADIX */
#define RVR_REG_PORT_BASE 0x1000u
#define RVR_REG_PORT_STRIDE 0x20u
#define RVR_PREG_CFG 0x00u
#define RVR_PREG_RSV_VC 0x04u
#define RVR_PREG_VC_MAP0 0x08u
#define RVR_PREG_VC_MAP1 0x0Cu
#define RVR_PREG_STATUS 0x10u
#define RVR_PREG_RCF 0x14u
#define RVR_PREG_DS_POOL 0x18u
#define RVR_REG_PORT(port, preg) (RVR_REG_PORT_BASE + RVR_REG_PORT_STRIDE * (uint32_t)(port) + (preg))

/* per-port statistics, 64-bit counters; read the low word first, it latches the high word */
#define RVR_REG_CNT_BASE 0x4000u
#define RVR_REG_CNT_STRIDE 0x100u
#define RVR_CNT_EVT(code) (8u * (uint32_t)(code))
#define RVR_CNT_PKT_IN 0x80u
#define RVR_CNT_FLIT_IN 0x88u
#define RVR_CNT_PKT_OUT 0x90u
#define RVR_CNT_FLIT_OUT 0x98u
#define RVR_REG_CNT_LO(port, cnt) (RVR_REG_CNT_BASE + RVR_REG_CNT_STRIDE * (uint32_t)(port) + (cnt))
#define RVR_REG_CNT_HI(port, cnt) (RVR_REG_CNT_LO(port, cnt) + 4u)

/* ID and BUILD */
#define RVR_ID_VALUE 0x52565231u
#define RVR_BUILD_RADIX_LSB 0
#define RVR_BUILD_BUF_LSB 8
#define RVR_BUILD_VCS_LSB 20
#define RVR_BUILD_RADIX(v) (((v) >> RVR_BUILD_RADIX_LSB) & 0xFFu)
#define RVR_BUILD_BUF_FLITS(v) (((v) >> RVR_BUILD_BUF_LSB) & 0xFFFu)
#define RVR_BUILD_VCS(v) (((v) >> RVR_BUILD_VCS_LSB) & 0xFu)

/* OWN_ID */
#define RVR_OWN_GROUP_LSB 0
#define RVR_OWN_GROUP_MASK 0x3FFu
#define RVR_OWN_ROUTER_LSB 16
#define RVR_OWN_ROUTER_MASK 0x1Fu

/* HOP_LIMIT, QUIESCE_BOUND */
#define RVR_HOP_LIMIT_MASK 0xFu
#define RVR_HOP_LIMIT_RESET 5u
#define RVR_QUIESCE_BITS 9
#define RVR_QUIESCE_MASK 0x1FFu
#define RVR_QUIESCE_RESET 256u

/* CLASS_MODE and CLASS_BIAS, class c in 0..3 (class 0 mode reads as zero) */
#define RVR_CLASS_MODE_LSB(c) (2 * (c))
#define RVR_CLASS_BIAS_LSB(c) (8 * (c))
#define RVR_MODE_DETERMINISTIC 0u
#define RVR_MODE_MIN_ADAPTIVE 1u
#define RVR_MODE_UGAL 2u
#define RVR_MODE_VALIANT 3u

/* HINT_CFG and OCC_THRESH (thresholds in flit credits, T1 <= T2 <= T3) */
#define RVR_HINT_AGE_MASK 0xFFFu
#define RVR_HINT_AGE_RESET 1024u
#define RVR_HINT_SEND_BIT 16
#define RVR_OCC_T1_LSB 0
#define RVR_OCC_T2_LSB 10
#define RVR_OCC_T3_LSB 20
#define RVR_OCC_T_MASK 0x3FFu

/* IRQ_STATUS and IRQ_ENABLE */
#define RVR_IRQ_ERR_OVERFLOW 0
#define RVR_IRQ_ERR_FRAMING 1
#define RVR_IRQ_LINK_CHANGE 2
#define RVR_IRQ_RECONFIG_ABORT 3
#define RVR_IRQ_RECONFIG_DONE 4
#define RVR_IRQ_CRD_EXCESS 5
#define RVR_IRQ_ROLE_DONE 6
#define RVR_IRQ_ROLE_ABORT 7
#define RVR_IRQ_PEER_MISS 8
#define RVR_IRQ_BITS 9
#define RVR_IRQ_MASK(bit) (1u << (bit))

/* STATS_CTRL */
#define RVR_STATS_CLEAR_BIT 0
#define RVR_STATS_CLEAR (1u << RVR_STATS_CLEAR_BIT)
#define RVR_STATS_CLEAR_ALL_BIT 1
#define RVR_STATS_CLEAR_ALL (1u << RVR_STATS_CLEAR_ALL_BIT)
#define RVR_STATS_CLEAR_PORT_BIT 2
#define RVR_STATS_PORT_LSB 16
#define RVR_STATS_CLEAR_PORT(port) ((1u << RVR_STATS_CLEAR_PORT_BIT) | (((uint32_t)(port) & 0x3Fu) << RVR_STATS_PORT_LSB))

/* BANK_CMD */
#define RVR_BANK_CMD_OPEN 1u
#define RVR_BANK_CMD_CLOSE 2u
#define RVR_BANK_CMD_COMMIT 3u
#define RVR_BANK_CMD_BANK_BIT 4
#define RVR_BANK_CMD(cmd, bank) ((uint32_t)(cmd) | ((uint32_t)(bank) << RVR_BANK_CMD_BANK_BIT))

/* BANK_STATUS */
#define RVR_BANK_ACTIVE 0u
#define RVR_BANK_STANDBY 1u
#define RVR_BANK_OPEN 2u
#define RVR_BANK_STATE(v, bank) (((v) >> (2 * (bank))) & 0x3u)
#define RVR_BANK_STATUS_ACTIVE_BIT 4
#define RVR_BANK_STATUS_INIT_BIT 8
#define RVR_BANK_STATUS_INIT_DONE (1u << RVR_BANK_STATUS_INIT_BIT)
#define RVR_BANK_STATUS_RESET 0x00000004u

/* TBL_ADDR, TBL_DATA1, TBL_CMD */
#define RVR_TBL_INDEX_MASK 0x3FFu
#define RVR_TBL_ADDR_SEL_LSB 16
#define RVR_TBL_ADDR_BANK_BIT 20
#define RVR_TBL_GROUP 0u
#define RVR_TBL_ROUTER 1u
#define RVR_TBL_TERMINAL 2u
#define RVR_TBL_ADDR(table, bank, index)                                                    \
  (((uint32_t)(index) & RVR_TBL_INDEX_MASK) | ((uint32_t)(table) << RVR_TBL_ADDR_SEL_LSB) |  \
   ((uint32_t)(bank) << RVR_TBL_ADDR_BANK_BIT))
#define RVR_TBL_DATA1_MASK 0xFFFu
#define RVR_TBL_CMD_WRITE 1u
#define RVR_TBL_CMD_READ 2u
#define RVR_GROUP_ENTRIES 1024u
#define RVR_LOCAL_ENTRIES 32u

/* table entries, bits of TBL_DATA1:TBL_DATA0 */
#define RVR_GCAND_LSB(k) (11 * (k))
#define RVR_GCAND_PORT_LSB 0
#define RVR_GCAND_SLOT_LSB 6
#define RVR_GCAND_VALID_LSB 10
#define RVR_RCAND_LSB(k) (7 * (k))
#define RVR_RCAND_PORT_LSB 0
#define RVR_RCAND_VALID_LSB 6
#define RVR_TCAND_PORT_LSB 0
#define RVR_TCAND_VALID_LSB 6

/* ERR_CAPTURE */
#define RVR_ERR_PORT_LSB 0
#define RVR_ERR_CODE_LSB 8
#define RVR_ERR_VALID_BIT 31
#define RVR_ERR_PORT(v) (((v) >> RVR_ERR_PORT_LSB) & 0x3Fu)
#define RVR_ERR_CODE(v) (((v) >> RVR_ERR_CODE_LSB) & 0xFu)
#define RVR_ERR_VALID (1u << RVR_ERR_VALID_BIT)

/* PORT_CFG */
#define RVR_CFG_ROLE_LSB 0
#define RVR_CFG_ROLE_MASK 0x3u
#define RVR_CFG_ENABLE_BIT 4
#define RVR_CFG_LINK_EN_BIT 5
#define RVR_CFG_ENABLE (1u << RVR_CFG_ENABLE_BIT)
#define RVR_CFG_LINK_EN (1u << RVR_CFG_LINK_EN_BIT)
#define RVR_CFG_SLOT_LSB 8
#define RVR_CFG_SLOT_MASK 0xFu
#define RVR_ROLE_DISABLED 0u
#define RVR_ROLE_TERMINAL 1u
#define RVR_ROLE_LOCAL 2u
#define RVR_ROLE_GLOBAL 3u

/* PORT_RSV_VC, PORT_VC_MAP0/1 */
#define RVR_RSV_VC_RESET 0xFFFu
#define RVR_VC_MAP_RESET 0xBA9876543210ull
#define RVR_VC_MAP0_RESET 0x76543210u
#define RVR_VC_MAP1_RESET 0x0000BA98u
#define RVR_VC_MAP_ENTRY(cls, level) (3 * (cls) + (level))

/* PORT_STATUS */
#define RVR_PSTATUS_LINK_UP_BIT 0
#define RVR_PSTATUS_USABLE_BIT 1
#define RVR_PSTATUS_LINK_EN_BIT 2
#define RVR_PSTATUS_ROLE_PEND_BIT 3
#define RVR_PSTATUS_EMPTY_LSB 16
#define RVR_PSTATUS_LINK_UP (1u << RVR_PSTATUS_LINK_UP_BIT)
#define RVR_PSTATUS_USABLE (1u << RVR_PSTATUS_USABLE_BIT)
#define RVR_PSTATUS_LINK_EN (1u << RVR_PSTATUS_LINK_EN_BIT)
#define RVR_PSTATUS_ROLE_PEND (1u << RVR_PSTATUS_ROLE_PEND_BIT)
#define RVR_PSTATUS_VC_EMPTY(v) (((v) >> RVR_PSTATUS_EMPTY_LSB) & 0xFFFu)

/* PORT_DS_POOL, limits of the next router's input for credit excess */
#define RVR_DS_SHARED_LSB 0
#define RVR_DS_SHARED_MASK 0x3FFu
#define RVR_DS_RSV_LSB 16
#define RVR_DS_RSV_MASK 0xFFFu
#define RVR_DS_POOL(shared, rsv_set) \
  (((uint32_t)(shared) & RVR_DS_SHARED_MASK) | (((uint32_t)(rsv_set) & RVR_DS_RSV_MASK) << RVR_DS_RSV_LSB))
#define RVR_DS_POOL_RESET 0x0FFF0194u

/* RCF_CMD, RCF_STATUS and PORT_RCF */
#define RVR_RCF_CMD_REMAP 1u
#define RVR_RCF_CMD(entry, vc) (RVR_RCF_CMD_REMAP | ((uint32_t)(entry) << 8) | ((uint32_t)(vc) << 16))
#define RVR_RCF_STATUS_BUSY (1u << 0)
#define RVR_RCF_STATUS_CODE(v) (((v) >> 4) & 0xFu)
#define RVR_RCF_STATUS_PORT(v) (((v) >> 8) & 0x3Fu)
#define RVR_RCF_CODE_NONE 0u
#define RVR_RCF_CODE_DONE 1u
#define RVR_RCF_CODE_ABORT 2u
#define RVR_RCF_CODE_BUSY 3u
#define RVR_RCF_CODE_BAD_ARG 4u
#define RVR_RCF_CODE_LEVEL 5u
#define RVR_RCF_CODE_PEER 6u
#define RVR_RCF_CODE_FENCE 7u
#define RVR_PRCF_FENCE(v, level) (((v) >> (level)) & 1u)
#define RVR_PRCF_IDLE (1u << 3)
#define RVR_PRCF_FENCE_VC(v, level) (((v) >> (4 + 4 * (level))) & 0xFu)
#define RVR_PRCF_RSV_SEEN(v) (((v) >> 16) & 0xFFFu)
#define RVR_PRCF_PEER_MISS (1u << 28)
#define RVR_PRCF_PEER_NONE (1u << 29)

/* ROLE_STATUS, ROLE_TIMEOUT and EPOCH_PRESENT */
#define RVR_ROLE_STATUS_BUSY (1u << 0)
#define RVR_ROLE_STATUS_CODE(v) (((v) >> 4) & 0xFu)
#define RVR_ROLE_STATUS_PORT(v) (((v) >> 8) & 0x3Fu)
#define RVR_ROLE_STATUS_ROLE(v) (((v) >> 16) & 0x3u)
#define RVR_ROLE_CODE_NONE 0u
#define RVR_ROLE_CODE_DONE 1u
#define RVR_ROLE_CODE_ABORT 2u
#define RVR_ROLE_CODE_BUSY 3u
#define RVR_ROLE_TIMEOUT_MASK 0xFFFFFFu
#define RVR_ROLE_TIMEOUT_RESET 0x00010000u
#define RVR_EPOCH_PRESENT(v, e) (((v) >> (e)) & 1u)

/* event codes */
#define RVR_EVT_DROP_CRC 1u
#define RVR_EVT_DROP_OVERFLOW 2u
#define RVR_EVT_DROP_NOROUTE 3u
#define RVR_EVT_DROP_MISROUTE 4u
#define RVR_EVT_DROP_HOPLIMIT 5u
#define RVR_EVT_DROP_LINKDOWN 6u
#define RVR_EVT_STOMP_CRC 7u
#define RVR_EVT_STOMP_ARRIVED 8u
#define RVR_EVT_STOMP_FILL 9u
#define RVR_EVT_FRAMING 10u
#define RVR_EVT_RESTAMP 11u
#define RVR_EVT_REROUTE 12u
#define RVR_EVT_DROP_DISABLED 13u
#define RVR_EVT_CRD_EXCESS 14u
#define RVR_EVT_NONMIN 15u
#define RVR_EVT_CODES 16u

#endif /* RVR_REGS_H */
