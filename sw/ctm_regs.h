/* Cretonne-TAM packet and register definitions */

#ifndef CTM_REGS_H
#define CTM_REGS_H

#include <stdint.h>

/* JTAG instructions */
#define CTM_IR_IDCODE 0x1u
#define CTM_IR_TAM_CTRL 0x8u
#define CTM_IR_TAM_STATUS 0x9u
#define CTM_IR_BYPASS 0xFu

/* TAM_CTRL bits */
#define CTM_TAM_CTRL_ENABLE (1u << 0)
#define CTM_TAM_CTRL_NET_SRST (1u << 1)

/* TAM_STATUS fields */
#define CTM_TAM_STATUS_SYNCED (1u << 0)
#define CTM_TAM_STATUS_CFG_BUSY (1u << 1)
#define CTM_TAM_STATUS_PKT_ERRORS(status) (((status) >> 8) & 0xFFu)
#define CTM_TAM_STATUS_LINK_ERRORS(status) (((status) >> 16) & 0xFFu)
#define CTM_TAM_STATUS_LOST(status) (((status) >> 24) & 0xFFu)

/* Memory-fed build: APB register offsets */
#define CTM_HOST_CTRL 0x000u
#define CTM_HOST_STATUS 0x004u
#define CTM_HOST_HOST_STATUS 0x008u
#define CTM_HOST_DESC_ADDR 0x010u
#define CTM_HOST_DESC_LENGTH 0x014u
#define CTM_HOST_DESC_PUSH 0x018u
#define CTM_HOST_DESC_DONE 0x020u
#define CTM_HOST_DESC_ERROR 0x024u
#define CTM_HOST_DESC_REFUSED 0x028u
#define CTM_HOST_WRITE_ERROR 0x02Cu
#define CTM_HOST_IRQ_ENABLE 0x030u
#define CTM_HOST_IRQ_STATUS 0x034u
#define CTM_HOST_RING_BASE 0x040u
#define CTM_HOST_RING_SIZE 0x044u
#define CTM_HOST_RING_WPTR 0x048u
#define CTM_HOST_RING_RPTR 0x04Cu

/* CTRL bits, STATUS has the fields of TAM_STATUS */
#define CTM_HOST_CTRL_ENABLE (1u << 0)
#define CTM_HOST_CTRL_NET_SRST (1u << 1)

/* HOST_STATUS fields */
#define CTM_HOST_QUEUED(status) ((status) & 0x7u)
#define CTM_HOST_READER_BUSY (1u << 4)
#define CTM_HOST_RING_FULL (1u << 5)
#define CTM_HOST_NET_RESET (1u << 6)

/* DESC_LENGTH: length in bytes, a non-zero multiple of 16 */
#define CTM_HOST_DESC_IRQ (1u << 31)
#define CTM_HOST_DESC_LENGTH_MAX 0xFFFFF0u
#define CTM_HOST_ALIGN 16u

/* IRQ_ENABLE and IRQ_STATUS bits, IRQ_STATUS is write-1-to-clear */
#define CTM_HOST_IRQ_DONE (1u << 0)
#define CTM_HOST_IRQ_READ_ERROR (1u << 1)
#define CTM_HOST_IRQ_WRITE_ERROR (1u << 2)
#define CTM_HOST_IRQ_RING_FULL (1u << 3)
#define CTM_HOST_IRQ_RESPONSE (1u << 4)

/* Response ring: RING_SIZE at least 64 bytes, one 16-byte beat always stays empty */
#define CTM_HOST_RING_MIN 64u

/* Packet types */
#define CTM_PKT_CFG 0x1u
#define CTM_PKT_SHIFT 0x2u
#define CTM_PKT_LAUNCH 0x3u
#define CTM_PKT_UNLOAD 0x4u
#define CTM_PKT_STATUS 0x5u
#define CTM_PKT_WRAP 0x6u
#define CTM_PKT_CFG_DONE 0x8u
#define CTM_PKT_STATUS_RSP 0x9u
#define CTM_PKT_UNLOAD_DATA 0xAu
#define CTM_PKT_WRAP_DATA 0xBu
#define CTM_PKT_ERROR 0xCu
#define CTM_PKT_RLSHIFT 0xEu

/* SYNC sequence, sent at the start of every program and after every error */
#define CTM_SYNC_WORD0 0xF5A5C33Cu
#define CTM_SYNC_WORD1 0xFA5A3CC3u
#define CTM_SYNC_WORD2 0xF0F09669u

/* Header word */
#define CTM_HDR_TYPE(word) (((word) >> 28) & 0xFu)
#define CTM_HDR_CHECK(word) (((word) >> 20) & 0xFFu)
#define CTM_HDR_AUX(word) (((word) >> 16) & 0xFu)
#define CTM_HDR_LENGTH(word) ((word) & 0xFFFFu)

/* Header check: CRC-8, polynomial 0x07, initial 0, over type, aux and length, MSB first */
static inline uint32_t ctm_make_header(uint32_t type, uint32_t aux, uint32_t length)
{
    uint32_t bits = ((type & 0xFu) << 20) | ((aux & 0xFu) << 16) | (length & 0xFFFFu);
    uint32_t crc = 0;
    for (int bit = 23; bit >= 0; bit--) {
        uint32_t feedback = ((crc >> 7) ^ (bits >> bit)) & 1u;
        crc = ((crc << 1) & 0xFFu) ^ (feedback ? 0x07u : 0u);
    }
    return ((type & 0xFu) << 28) | (crc << 20) | ((aux & 0xFu) << 16) | (length & 0xFFFFu);
}

/* CFG control word */
#define CTM_CFG_ALL (1u << 31)

/* CFG registers */
#define CTM_REG_TILE_CTL 0x00u
#define CTM_REG_COMMON1 0x01u
#define CTM_REG_COMMON2 0x02u
#define CTM_REG_COMMON3 0x03u
#define CTM_REG_CLEAR 0x04u
#define CTM_REG_EP_GROUP 0x10u
#define CTM_REG_EP_SHAPE 0x11u
#define CTM_REG_EP_LENGTH 0x12u
#define CTM_REG_EP_TIMEOUT 0x13u

/* EP_GROUP and EP_SHAPE fields */
#define CTM_EP_GROUP(member, id) ((((member) & 1u) << 4) | ((id) & 0xFu))
#define CTM_EP_SHAPE(divider, compare, chains) \
    ((((divider) & 0xFFu) << 8) | (((compare) & 1u) << 5) | ((chains) & 0x1Fu))

/* SHIFT descriptor, first word */
#define CTM_DESC(words, frame_words, start, end, group)                                     \
    ((((words) & 0xFFFFu) << 16) | (((frame_words) & 0xFFu) << 8) | (((start) & 1u) << 7) | \
     (((end) & 1u) << 6) | ((group) & 0xFu))

/* LAUNCH, UNLOAD and STATUS payloads */
#define CTM_LAUNCH(pulses, groups) ((((pulses) & 3u) << 16) | ((groups) & 0xFFFFu))
#define CTM_UNLOAD(endpoint, cycles) ((((endpoint) & 0xFFu) << 16) | ((cycles) & 0xFFFFu))
#define CTM_STATUS_ALL (1u << 31)
#define CTM_STATUS_ROOT (1u << 30)

/* Response source word */
#define CTM_SRC_ROOT 0xFFu
#define CTM_SRC_SOURCE(word) ((word) & 0xFFu)
#define CTM_SRC_CODE(word) (((word) >> 8) & 0xFFu)
#define CTM_SRC_SEQ(word) (((word) >> 16) & 0xFFFFu)

/* Endpoint status word 0 */
#define CTM_STS_FAIL (1u << 0)
#define CTM_STS_DOWN (1u << 1)
#define CTM_STS_MISSED (1u << 2)
#define CTM_STS_CHAIN_VALID (1u << 3)
#define CTM_STS_OPEN (1u << 4)
#define CTM_STS_FAIL_COUNT(word) (((word) >> 16) & 0xFFFFu)

/* ERROR codes */
#define CTM_ERR_HDR_CHECK 0x01u
#define CTM_ERR_CRC 0x02u
#define CTM_ERR_LENGTH 0x03u
#define CTM_ERR_TYPE 0x04u
#define CTM_ERR_CUT 0x05u
#define CTM_ERR_ENCODING 0x06u

#endif
