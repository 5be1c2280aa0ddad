#ifndef RH_REGS_H
#define RH_REGS_H

#include <stdint.h>

/* register offsets */
#define RH_REG_ID              0x000u
#define RH_REG_VERSION         0x004u
#define RH_REG_CONFIG          0x008u
#define RH_REG_CTRL            0x010u
#define RH_REG_STATUS          0x014u
#define RH_REG_IRQ_STATUS      0x018u
#define RH_REG_IRQ_ENABLE      0x01Cu
#define RH_REG_ABORT           0x020u
#define RH_REG_GLOBAL          0x024u
#define RH_REG_HRING_BASE_LO   0x040u
#define RH_REG_HRING_BASE_HI   0x044u
#define RH_REG_HRING_SIZE      0x048u
#define RH_REG_HRING_HEAD      0x04Cu
#define RH_REG_HRING_TAIL      0x050u
#define RH_REG_NRING_BASE_LO   0x060u
#define RH_REG_NRING_BASE_HI   0x064u
#define RH_REG_NRING_SIZE      0x068u
#define RH_REG_NRING_HEAD      0x06Cu
#define RH_REG_NRING_TAIL      0x070u
#define RH_REG_CRING_BASE_LO   0x080u
#define RH_REG_CRING_BASE_HI   0x084u
#define RH_REG_CRING_SIZE      0x088u
#define RH_REG_CRING_HEAD      0x08Cu
#define RH_REG_CRING_TAIL      0x090u
#define RH_REG_PERF_CYCLES     0x0C0u
#define RH_REG_PERF_JOBS       0x0C4u
#define RH_REG_PERF_RECORDS    0x0C8u
#define RH_REG_PERF_WR_IDLE    0x0CCu

#define RH_ID_VALUE            0x52484D53u

/* CTRL */
#define RH_CTRL_HRING_EN       (1u << 0)
#define RH_CTRL_NRING_EN       (1u << 1)
#define RH_CTRL_CRING_EN       (1u << 2)

/* STATUS */
#define RH_STATUS_IDLE         (1u << 0)
#define RH_STATUS_HRING_STOP   (1u << 1)
#define RH_STATUS_NRING_STOP   (1u << 2)
#define RH_STATUS_CRING_FULL   (1u << 3)
#define RH_STATUS_SLOTS_SHIFT  4
#define RH_STATUS_SLOTS_MASK   (0xFu << RH_STATUS_SLOTS_SHIFT)
#define RH_STATUS_CRING_STOP   (1u << 8)
#define RH_STATUS_HRING_BUSY   (1u << 9)
#define RH_STATUS_NRING_BUSY   (1u << 10)
#define RH_STATUS_CPL_ATTEMPT  (1u << 11)

/* IRQ_STATUS and IRQ_ENABLE */
#define RH_IRQ_COMPLETION      (1u << 0)
#define RH_IRQ_RING_ERROR      (1u << 1)
#define RH_IRQ_ABORT_MISS      (1u << 2)
#define RH_IRQ_CRING_STOP      (1u << 3)

/* GLOBAL */
#define RH_GLOBAL_CHECK_EN     (1u << 0)
#define RH_GLOBAL_RUN_CAP_SHIFT 8
#define RH_GLOBAL_RUN_CAP_MASK (0x1Fu << RH_GLOBAL_RUN_CAP_SHIFT)

/* key field word */
#define RH_FIELD_OFFSET(o)     ((uint32_t)(o) & 0xFFu)
#define RH_FIELD_SIZE_LOG2(s)  (((uint32_t)(s) & 0x3u) << 8)
#define RH_FIELD_BIG_ENDIAN    (1u << 10)
#define RH_FIELD_UNSIGNED      (0u << 11)
#define RH_FIELD_SIGNED        (1u << 11)
#define RH_FIELD_FLOAT         (2u << 11)
#define RH_FIELD_DESCENDING    (1u << 13)

/* descriptor flags */
#define RH_DESC_GATHER         (1u << 0)

/* completion status */
#define RH_CPL_OK                 0x00u
#define RH_CPL_BAD_FIELD_COUNT    0x01u
#define RH_CPL_BAD_FIELD          0x02u
#define RH_CPL_FIELD_OUTSIDE      0x03u
#define RH_CPL_KEY_TOO_LONG       0x04u
#define RH_CPL_BAD_TRACE_LEN      0x05u
#define RH_CPL_BAD_RUN_LEN        0x06u
#define RH_CPL_SCRATCH_SMALL      0x07u
#define RH_CPL_ADDRESS_WRAP       0x08u
#define RH_CPL_WINDOW_OVERLAP     0x09u
#define RH_CPL_BAD_ALIGN          0x0Au
#define RH_CPL_BUS_ERROR          0x10u
#define RH_CPL_WINDOW_FAULT       0x11u
#define RH_CPL_CHECK_ERROR        0x12u
#define RH_CPL_ABORTED            0x13u

/* AXI ID of memory requests, slot 0 and client 0 for rings */
#define RH_AXI_ID_BITS         10
#define RH_AXI_ID_TAG_SHIFT    0
#define RH_AXI_ID_TAG_MASK     (0x3Fu << RH_AXI_ID_TAG_SHIFT)
#define RH_AXI_ID_CLIENT_SHIFT 6
#define RH_AXI_ID_CLIENT_MASK  (0x3u << RH_AXI_ID_CLIENT_SHIFT)
#define RH_AXI_ID_SLOT_SHIFT   8
#define RH_AXI_ID_SLOT_MASK    (0x3u << RH_AXI_ID_SLOT_SHIFT)
#define RH_AXI_ID_TAG(id)      (((uint32_t)(id) & RH_AXI_ID_TAG_MASK) >> RH_AXI_ID_TAG_SHIFT)
#define RH_AXI_ID_CLIENT(id)   (((uint32_t)(id) & RH_AXI_ID_CLIENT_MASK) >> RH_AXI_ID_CLIENT_SHIFT)
#define RH_AXI_ID_SLOT(id)     (((uint32_t)(id) & RH_AXI_ID_SLOT_MASK) >> RH_AXI_ID_SLOT_SHIFT)

/* AXI ID clients */
#define RH_AXI_CLIENT_HOST     0u
#define RH_AXI_RD_EXTRACT      1u
#define RH_AXI_RD_FETCH        2u
#define RH_AXI_RD_GATHER       3u
#define RH_AXI_WR_RUNGEN       1u
#define RH_AXI_WR_WRITER       2u
#define RH_AXI_WR_GATHER       3u

/* descriptor in host memory, 128 bytes, little-endian */
struct rh_desc {
  uint32_t tag;
  uint32_t flags;
  uint32_t count;
  uint8_t field_count;
  uint8_t run_log2;
  uint16_t reserved0;
  uint64_t hdr_base;
  uint32_t hdr_stride;
  uint32_t trace_len;
  uint64_t trace_base;
  uint64_t scratch_base;
  uint64_t scratch_size;
  uint64_t index_base;
  uint64_t trace_out_base;
  uint32_t fields[8];
  uint8_t reserved1[24];
};

/* completion entry, 32 bytes */
struct rh_cpl {
  uint32_t tag;
  uint32_t status_detail; /* status in bits 7:0, detail in bits 31:8 */
  uint32_t count;
  uint32_t checksum;
  uint8_t reserved[16];
};

_Static_assert(sizeof(struct rh_desc) == 128, "descriptor size");
_Static_assert(sizeof(struct rh_cpl) == 32, "completion size");
_Static_assert((RH_AXI_ID_TAG_MASK | RH_AXI_ID_CLIENT_MASK | RH_AXI_ID_SLOT_MASK) ==
                   (1u << RH_AXI_ID_BITS) - 1u,
               "AXI ID fields");

#endif
