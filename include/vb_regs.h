#ifndef VB_REGS_H
#define VB_REGS_H

#include <stdint.h>

/* host port, global registers */
#define VB_ID                   0x0000u
#define VB_PARAMS               0x0004u
#define VB_CTRL                 0x0008u
#define VB_STATUS               0x000Cu
#define VB_IRQ_STATUS           0x0010u
#define VB_IRQ_ENABLE           0x0014u
#define VB_LOG_STATUS           0x0018u
#define VB_LOG_POP              0x001Cu
#define VB_QUEUE_ERROR_LO       0x0020u
#define VB_QUEUE_ERROR_HI       0x0024u
#define VB_TRESET_DONE          0x0028u
#define VB_INLINE_CFG           0x002Cu
#define VB_INLINE_STATUS        0x0030u

#define VB_ID_VALUE             0x56420100u
#define VB_CTRL_ENABLE          (1u << 0)
#define VB_STATUS_IDLE          (1u << 0)
#define VB_IRQ_QUEUE_ERROR      (1u << 0)
#define VB_IRQ_UNEXPECTED_ID    (1u << 1)
#define VB_IRQ_CFG_IGNORED      (1u << 2)
#define VB_IRQ_TENANT_RESET     (1u << 3)
#define VB_IRQ_LOG_OVERFLOW     (1u << 4)
#define VB_INLINE_CFG_WEIGHT(w) ((uint32_t)(w) & 0xFFu)
#define VB_INLINE_CFG_TENANT(t) (((uint32_t)(t) & 0xFu) << 16)
#define VB_INLINE_STATUS_IDLE   (1u << 0)

/* host port, queue registers */
#define VB_QUEUE_BASE           0x1000u
#define VB_QUEUE_STRIDE         0x40u
#define VB_QUEUE(q, reg)        (VB_QUEUE_BASE + VB_QUEUE_STRIDE * (uint32_t)(q) + (reg))
#define VB_Q_SQ_BASE_LO         0x00u
#define VB_Q_SQ_BASE_HI         0x04u
#define VB_Q_CQ_BASE_LO         0x08u
#define VB_Q_CQ_BASE_HI         0x0Cu
#define VB_Q_RING_SIZE          0x10u
#define VB_Q_TENANT             0x14u
#define VB_Q_WEIGHT             0x18u
#define VB_Q_CTRL               0x1Cu
#define VB_Q_STATUS             0x20u
#define VB_Q_SQ_TAIL            0x24u
#define VB_Q_SQ_HEAD            0x28u
#define VB_Q_CQ_HEAD            0x2Cu
#define VB_Q_CQ_TAIL            0x30u
#define VB_Q_IRQ_COAL           0x34u
#define VB_Q_IRQ_STATUS         0x38u

#define VB_Q_RING_SIZE_SQ(log2) ((uint32_t)(log2) & 0xFu)
#define VB_Q_RING_SIZE_CQ(log2) (((uint32_t)(log2) & 0xFu) << 8)
#define VB_Q_CTRL_ENABLE        (1u << 0)
#define VB_Q_CTRL_IRQ_ENABLE    (1u << 1)
#define VB_Q_CTRL_ABORT         (1u << 2)
#define VB_Q_STATUS_ENABLED     (1u << 0)
#define VB_Q_STATUS_IDLE        (1u << 1)
#define VB_Q_STATUS_ERROR       (1u << 2)
#define VB_Q_STATUS_ABORTING    (1u << 3)
#define VB_Q_STATUS_RESETTING   (1u << 4)
#define VB_Q_IRQ_PENDING        (1u << 0)

/* host port, tenant registers */
#define VB_TENANT_BASE          0x3000u
#define VB_TENANT_STRIDE        0x20u
#define VB_TENANT(t, reg)       (VB_TENANT_BASE + VB_TENANT_STRIDE * (uint32_t)(t) + (reg))
#define VB_T_WEIGHT             0x00u
#define VB_T_CAP_PIPE_SLOTS     0x04u
#define VB_T_CAP_READ_TAGS      0x08u
#define VB_T_CAP_BUF_BYTES      0x0Cu
#define VB_T_CAP_JOBS           0x10u
#define VB_T_CAP_CACHE          0x14u
#define VB_T_RESET              0x18u

/* key port */
#define VB_KEY_DATA(i)          (0x00u + 4u * (uint32_t)(i))
#define VB_KEY_SLOT             0x20u
#define VB_KEY_OWNER            0x24u
#define VB_KEY_CMD              0x28u
#define VB_KEY_STATUS           0x2Cu
#define VB_KEY_SLOT_STATE       0x30u
#define VB_KEY_PARAMS           0x34u

#define VB_KEY_CMD_LOAD         1u
#define VB_KEY_CMD_FREE         2u
#define VB_KEY_STATUS_BUSY      (1u << 0)
#define VB_KEY_STATUS_RESULT(v) (((uint32_t)(v) >> 8) & 0xFu)

enum vb_key_result {
  VB_KEY_OK = 0,
  VB_KEY_RANGE = 1,
  VB_KEY_OCCUPIED = 2,
  VB_KEY_EMPTY = 3,
  VB_KEY_BUSY = 4,
  VB_KEY_BAD_CMD = 5
};

/* descriptors and completions */
enum vb_mode {
  VB_MODE_ECB = 0,
  VB_MODE_CBC = 1,
  VB_MODE_CTR = 2,
  VB_MODE_GCM = 3,
  VB_MODE_XTS = 4
};

enum vb_data_unit {
  VB_DU_WHOLE = 0,
  VB_DU_512 = 1,
  VB_DU_4K = 2
};

enum vb_status {
  VB_ST_OK = 0,
  VB_ST_BAD_DESCRIPTOR = 1,
  VB_ST_KEY_ERROR = 2,
  VB_ST_READ_SLVERR = 3,
  VB_ST_READ_DECERR = 4,
  VB_ST_WRITE_SLVERR = 5,
  VB_ST_WRITE_DECERR = 6,
  VB_ST_AUTH_FAIL = 7,
  VB_ST_ABORTED = 8,
  VB_ST_FRAME_ERROR = 9
};

/* inline port sideband, first input beat: LBA in [63:0] */
#define VB_INLINE_USER_SLOT_SHIFT     64u
#define VB_INLINE_USER_SLOT_MASK      0x3FFu
#define VB_INLINE_USER_DECRYPT_BIT    74u
#define VB_INLINE_USER_SECTOR_4K_BIT  75u
#define VB_INLINE_SECTOR_BEATS_512    16u
#define VB_INLINE_SECTOR_BEATS_4K     128u

enum vb_log_code {
  VB_LOG_DESC_READ = 1,
  VB_LOG_CMPL_WRITE = 2,
  VB_LOG_UNEXPECTED_R = 3,
  VB_LOG_UNEXPECTED_B = 4,
  VB_LOG_CFG_IGNORED = 5,
  VB_LOG_KEY_REFUSED = 6
};

#define VB_DESC_MODE(m)         ((uint32_t)(m) & 0xFu)
#define VB_DESC_DECRYPT         (1u << 4)
#define VB_DESC_SRC_SGL         (1u << 5)
#define VB_DESC_DST_SGL         (1u << 6)
#define VB_DESC_TAG_LEN(n)      (((uint32_t)(n) & 0x1Fu) << 8)
#define VB_DESC_DU(d)           (((uint32_t)(d) & 0x3u) << 16)

struct vb_desc {
  uint32_t ctrl;
  uint16_t key_slot;
  uint16_t reserved_06;
  uint64_t cookie;
  uint64_t src;
  uint64_t dst;
  uint32_t length;
  uint32_t aad_len;
  uint16_t src_count;
  uint16_t dst_count;
  uint32_t reserved_2c;
  uint8_t iv[16];
};

struct vb_sgl_entry {
  uint64_t addr;
  uint32_t len;
  uint32_t reserved;
};

#define VB_CMPL_PHASE           (1u << 0)

struct vb_cmpl {
  uint64_t cookie;
  uint16_t status;
  uint16_t sq_head;
  uint16_t queue;
  uint16_t flags;
};

_Static_assert(sizeof(struct vb_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct vb_sgl_entry) == 16, "SGL entry is 16 bytes");
_Static_assert(sizeof(struct vb_cmpl) == 16, "completion is 16 bytes");

#endif
