#ifndef PRS_REGS_H
#define PRS_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define PRS_REG_ID           0x000u
#define PRS_REG_VERSION      0x004u
#define PRS_REG_BUILD        0x008u
#define PRS_REG_CTRL         0x010u
#define PRS_REG_STATUS       0x014u
#define PRS_REG_RING_BASE_LO 0x020u
#define PRS_REG_RING_BASE_HI 0x024u
#define PRS_REG_RING_SIZE    0x028u
#define PRS_REG_RING_HEAD    0x02Cu
#define PRS_REG_RING_TAIL    0x030u
#define PRS_REG_RING_DONE    0x034u
#define PRS_REG_IRQ_STATUS   0x040u
#define PRS_REG_IRQ_ENABLE   0x044u
#define PRS_REG_ERR_CODE     0x050u
#define PRS_REG_ERR_LOC_LO   0x054u
#define PRS_REG_ERR_LOC_HI   0x058u
#define PRS_REG_ERR_JOB      0x05Cu

/* FIXED VALUES */
#define PRS_ID_VALUE      0x50525331u
#define PRS_VERSION_VALUE 0x00010000u

/* FIELDS */
#define PRS_BUILD_R(v)        ((v) & 0x1u)
#define PRS_BUILD_LANES(v)    (((v) >> 8) & 0xFFu)
#define PRS_BUILD_ADDR_W(v)   (((v) >> 16) & 0xFFu)
#define PRS_CTRL_ENABLE       (1u << 0)
#define PRS_CTRL_RESUME       (1u << 1)
#define PRS_STATUS_BUSY       (1u << 0)
#define PRS_STATUS_HALTED     (1u << 1)
#define PRS_RING_BASE_LO_MASK 0xFFFFFFC0u
#define PRS_RING_INDEX_MASK   0xFFFFu
#define PRS_IRQ_DONE          (1u << 0)
#define PRS_IRQ_ERROR         (1u << 1)
#define PRS_ERR_CODE_MASK     0xFFu

/* DESCRIPTOR */
#define PRS_DESC_BYTES      64u
#define PRS_FLAG_IRQ        (1u << 0)
#define PRS_FLAG_FENCE      (1u << 1)
#define PRS_FLAG_AFFINE     (1u << 2)
#define PRS_FLAG_RESIDUALS  (1u << 3)
#define PRS_PACK_2BIT       0u
#define PRS_PACK_5T         1u
#define PRS_PACK_3OF4       2u
#define PRS_SCALE_TENSOR    0u
#define PRS_SCALE_ROW       1u
#define PRS_SCALE_GROUP     2u

struct prs_desc {
    uint8_t  batch;
    uint8_t  packing;
    uint8_t  scale;
    uint8_t  flags;
    uint32_t n;
    uint32_t k;
    uint32_t tag;
    uint64_t w_addr;
    uint32_t w_len;
    uint32_t reserved0;
    uint64_t x_addr;
    uint32_t x_stride;
    uint32_t y_stride;
    uint64_t y_addr;
    uint64_t reserved1;
};

/* COMPLETION RECORD */
#define PRS_REC_STATUS_DONE (1u << 31)
#define PRS_REC_CODE(v)     ((v) & 0xFFu)

struct prs_record {
    uint32_t status;
    uint32_t tag;
    uint64_t loc;
    uint8_t  zero[48];
};

/* ERROR CODES */
#define PRS_ERR_NONE        0x00u
#define PRS_ERR_DESC_READ   0x01u
#define PRS_ERR_BATCH       0x02u
#define PRS_ERR_N           0x03u
#define PRS_ERR_K           0x04u
#define PRS_ERR_BK          0x05u
#define PRS_ERR_PACKING     0x06u
#define PRS_ERR_SCALE       0x07u
#define PRS_ERR_FLAGS       0x08u
#define PRS_ERR_W_ADDR      0x09u
#define PRS_ERR_W_LEN       0x0Au
#define PRS_ERR_X_ADDR      0x0Bu
#define PRS_ERR_X_STRIDE    0x0Cu
#define PRS_ERR_Y_ADDR      0x0Du
#define PRS_ERR_Y_STRIDE    0x0Eu
#define PRS_ERR_RESERVED    0x0Fu
#define PRS_ERR_X_READ      0x10u
#define PRS_ERR_X_NONFINITE 0x11u
#define PRS_ERR_W_READ      0x20u
#define PRS_ERR_W_CODE      0x21u
#define PRS_ERR_W_SHORT     0x22u
#define PRS_ERR_W_LONG      0x23u
#define PRS_ERR_W_SCALE     0x24u
#define PRS_ERR_W_RES_INDEX 0x25u
#define PRS_ERR_W_RES_NAN   0x26u
#define PRS_ERR_Y_WRITE     0x30u
#define PRS_ERR_REC_WRITE   0x31u

#endif
