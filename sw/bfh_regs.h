#ifndef BFH_REGS_H
#define BFH_REGS_H

#include <stdint.h>

#define BFH_ID_VALUE 0x42464801u

/* GLOBAL REGISTERS */
#define BFH_ID             0x0000u
#define BFH_IRQ_STATUS     0x000Cu
#define BFH_IRQ_ENABLE     0x0010u
#define BFH_CHAN_ENABLE    0x0014u
#define BFH_CHAN_FLUSH     0x0018u
#define BFH_LOST_STATUS    0x001Cu
#define BFH_STALE_A        0x0020u
#define BFH_STALE_B        0x0024u
#define BFH_WINDOW         0x0040u
#define BFH_STALE_DIST     0x0044u
#define BFH_PEER_WAIT      0x0048u
#define BFH_RETRY_INTERVAL 0x004Cu
#define BFH_RETRY_LIMIT    0x0050u
#define BFH_REQ_PACING     0x0054u
#define BFH_REPLY_TIMEOUT  0x0058u
#define BFH_STALE_TIMEOUT  0x005Cu
#define BFH_GRACE          0x0060u
#define BFH_HOLDOFF        0x0064u
#define BFH_LOW_WATER      0x0068u

/* RETRANSMISSION ENDPOINTS */
#define BFH_LOCAL_MAC_HI  0x0080u
#define BFH_LOCAL_MAC_LO  0x0084u
#define BFH_LOCAL_IP      0x0088u
#define BFH_LOCAL_PORT    0x008Cu
#define BFH_SERVER_MAC_HI 0x0090u
#define BFH_SERVER_MAC_LO 0x0094u
#define BFH_SERVER_IP     0x0098u
#define BFH_SERVER_PORT   0x009Cu
#define BFH_REQ_VLAN      0x00A0u

/* KEYS (encrypted build only) */
#define BFH_KEY_WORD(k)  (0x0100u + 4u * (uint32_t)(k)) /* k = 0 to 7 */
#define BFH_KEY_SALT     0x0120u
#define BFH_KEY_CTRL     0x0124u
#define BFH_KEY_CMD      0x0128u
#define BFH_KEY_STATUS   0x012Cu
#define BFH_KEY_SLOT(c)  (0x0140u + 4u * (uint32_t)(c)) /* c = 0 to 31 */
#define BFH_KEY_GRACE(c) (0x0600u + 4u * (uint32_t)(c)) /* c = 0 to 31 */

/* FLOW TABLE */
#define BFH_FLOW_GROUP(e) (0x0200u + 16u * (uint32_t)(e)) /* e = 0 to 63 */
#define BFH_FLOW_PORT(e)  (0x0204u + 16u * (uint32_t)(e))
#define BFH_FLOW_CHAN(e)  (0x0208u + 16u * (uint32_t)(e))

/* COUNTERS */
/* A 48-bit counter is read low word first, which latches the high word. */
#define BFH_LINE_ERR(l, k)   (0x0800u + 0x80u * (uint32_t)(l) + 4u * (uint32_t)(k))
#define BFH_GLOBAL_LO(k)     (0x0A00u + 8u * (uint32_t)(k))
#define BFH_GLOBAL_HI(k)     (0x0A04u + 8u * (uint32_t)(k))
#define BFH_CHAN_LO(c, k)    (0x1000u + 0x80u * (uint32_t)(c) + 8u * (uint32_t)(k))
#define BFH_CHAN_HI(c, k)    (0x1004u + 0x80u * (uint32_t)(c) + 8u * (uint32_t)(k))

/* FIELDS */
#define BFH_IRQ_GAP_LOST   (1u << 0)
#define BFH_IRQ_LINE_STALE (1u << 1)

#define BFH_CHAN_FLUSH_CHANNEL_MASK 0x1Fu
#define BFH_WINDOW_MASK             0xFFFFu
#define BFH_WINDOW_MAX              32768u
#define BFH_STALE_DIST_MASK         0xFFFFu
#define BFH_RETRY_LIMIT_MASK        0xFu
#define BFH_LOW_WATER_MASK          0xFFFu
#define BFH_PORT_MASK               0xFFFFu
#define BFH_MAC_HI_MASK             0xFFFFu

#define BFH_REQ_VLAN_ENABLE   (1u << 16)
#define BFH_REQ_VLAN_TCI_MASK 0xFFFFu

#define BFH_KEY_CTRL_CHANNEL_SHIFT 0
#define BFH_KEY_CTRL_CHANNEL_MASK  (0x1Fu << 0)
#define BFH_KEY_CTRL_SLOT          (1u << 8)
#define BFH_KEY_CTRL_EPOCH_SHIFT   16
#define BFH_KEY_CTRL_EPOCH_MASK    (0xFFu << 16)
#define BFH_KEY_CTRL_AES256        (1u << 24)

#define BFH_KEY_CMD_COMMIT 1u
#define BFH_KEY_CMD_RETIRE 2u

#define BFH_KEY_STATUS_BUSY    (1u << 0)
#define BFH_KEY_STATUS_REFUSED (1u << 1)

#define BFH_KEY_SLOT0_VALID       (1u << 0)
#define BFH_KEY_SLOT0_GRACE       (1u << 1)
#define BFH_KEY_SLOT0_EPOCH_SHIFT 8
#define BFH_KEY_SLOT0_EPOCH_MASK  (0xFFu << 8)
#define BFH_KEY_SLOT1_VALID       (1u << 16)
#define BFH_KEY_SLOT1_GRACE       (1u << 17)
#define BFH_KEY_SLOT1_EPOCH_SHIFT 24
#define BFH_KEY_SLOT1_EPOCH_MASK  (0xFFu << 24)

#define BFH_FLOW_CHAN_CHANNEL_MASK 0x1Fu
#define BFH_FLOW_CHAN_VALID        (1u << 31)

/* RESET VALUES */
#define BFH_WINDOW_RESET         4096u
#define BFH_STALE_DIST_RESET     4096u
#define BFH_PEER_WAIT_RESET      1000u
#define BFH_RETRY_INTERVAL_RESET 4000u
#define BFH_RETRY_LIMIT_RESET    3u
#define BFH_REQ_PACING_RESET     100u
#define BFH_REPLY_TIMEOUT_RESET  20000u
#define BFH_STALE_TIMEOUT_RESET  1000000u
#define BFH_GRACE_RESET          100000u
#define BFH_GRACE_LIMIT          0x80000000u /* GRACE must stay below */
#define BFH_HOLDOFF_RESET        1000u
#define BFH_LOW_WATER_RESET      64u

/* SIZES */
#define BFH_CHANNELS     32u
#define BFH_FLOW_ENTRIES 64u
#define BFH_KEY_WORDS    8u
#define BFH_LINES        3u

/* LINES */
#define BFH_LINE_A 0u
#define BFH_LINE_B 1u
#define BFH_LINE_R 2u

/* PER-CHANNEL COUNTERS (k of BFH_CHAN_LO and BFH_CHAN_HI) */
#define BFH_CNT_WIN_A     0u
#define BFH_CNT_WIN_B     1u
#define BFH_CNT_WIN_R     2u
#define BFH_CNT_AUTH_FAIL 3u
#define BFH_CNT_DUPLICATE 4u
#define BFH_CNT_GAP_OPEN  5u
#define BFH_CNT_FILL_PEER 6u
#define BFH_CNT_FILL_RETX 7u
#define BFH_CNT_LOST      8u
#define BFH_CHAN_COUNTERS 9u

/* PER-LINE ERROR COUNTERS (k of BFH_LINE_ERR) */
#define BFH_LERR_RUNT       0u
#define BFH_LERR_CHECKSUM   1u
#define BFH_LERR_IP_FORMAT  2u
#define BFH_LERR_NO_FLOW    3u
#define BFH_LERR_DISABLED   4u
#define BFH_LERR_VERSION    5u
#define BFH_LERR_TOO_LONG   6u
#define BFH_LERR_TRUNCATED  7u
#define BFH_LERR_MAC_ERROR  8u
#define BFH_LERR_KEY_MISS   9u
#define BFH_LERR_FRAMING    10u
#define BFH_LERR_STALE      11u
#define BFH_LERR_LATE_REPLY 12u
#define BFH_LERR_RESET      13u
#define BFH_LERR_NOT_REPLY  14u /* line R only, reads 0 on lines A and B */
#define BFH_LINE_ERRORS     15u

/* GLOBAL COUNTERS (k of BFH_GLOBAL_LO and BFH_GLOBAL_HI) */
#define BFH_GLOB_REQ_SENT        0u
#define BFH_GLOB_REPLY_MATCHED   1u
#define BFH_GLOB_REPLY_PARTIAL   2u
#define BFH_GLOB_REPLY_UNMATCHED 3u
#define BFH_GLOB_GAP_FULL        4u
#define BFH_GLOB_SLOTS_FULL      5u
#define BFH_GLOB_REORDER_FULL    6u
#define BFH_GLOB_COUNTERS        7u

#endif /* BFH_REGS_H */
