/* ========================================================================== */
/* bxb_regs.h : register map and memory records for software                  */
/* ========================================================================== */

#ifndef BXB_REGS_H
#define BXB_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Register offsets */
#define BXB_ID              0x000u
#define BXB_VERSION         0x004u
#define BXB_CTRL            0x008u
#define BXB_STATUS          0x00Cu
#define BXB_RING_BASE_LO(n) (0x020u + 0x20u * (n))
#define BXB_RING_BASE_HI(n) (0x024u + 0x20u * (n))
#define BXB_RING_SIZE(n)    (0x028u + 0x20u * (n))
#define BXB_RING_PROD(n)    (0x02Cu + 0x20u * (n))
#define BXB_RING_CONS(n)    (0x030u + 0x20u * (n))
#define BXB_CQ_BASE_LO      0x060u
#define BXB_CQ_BASE_HI      0x064u
#define BXB_CQ_SIZE         0x068u
#define BXB_CQ_PROD         0x06Cu
#define BXB_CQ_CONS         0x070u
#define BXB_IRQ_STATUS      0x080u
#define BXB_IRQ_ENABLE      0x084u
#define BXB_IRQ_COUNT       0x088u
#define BXB_IRQ_TIMER       0x08Cu
#define BXB_ABORT           0x090u
#define BXB_CT_SEL          0x0A0u
#define BXB_CT_DATA         0x0A4u
#define BXB_CT_COMMIT       0x0A8u
#define BXB_CT_ACTIVE       0x0ACu
#define BXB_CT_VALID        0x0B0u
#define BXB_CT_ENCODABLE    0x0B4u
#define BXB_CT_BUSY         0x0B8u
#define BXB_CNT_DONE        0x0C0u
#define BXB_CNT_DEC_FAIL    0x0C4u
#define BXB_CNT_CRC_FAIL    0x0C8u
#define BXB_CNT_BUS_ERR     0x0CCu
#define BXB_CNT_ABORTED     0x0D0u
#define BXB_CNT_INVALID     0x0D4u

/* Offset table, field f (0 GF16, 1 GF64, 2 GF256), nibble nm mod 8 */
#define BXB_OFFSET(f, nm)       (0x100u + 0x20u * (f) + 4u * ((nm) / 8u))
#define BXB_OFFSET_SHIFT(nm)    (4u * ((nm) % 8u))

/* Min-max offset table (offset_mm), same layout as the offset table */
#define BXB_OFFSET_MM(f, nm)    (0x180u + 0x20u * (f) + 4u * ((nm) / 8u))

#define BXB_ID_VALUE            0x4E424C44u
#define BXB_VERSION_VALUE       0x00010002u

/* Register fields */
#define BXB_CTRL_RING0_EN       (1u << 0)
#define BXB_CTRL_RING1_EN       (1u << 1)
#define BXB_CTRL_CNT_CLEAR      (1u << 8)
#define BXB_STATUS_GLOBAL_ERR   (1u << 0)
#define BXB_STATUS_IDLE         (1u << 1)
#define BXB_STATUS_CQ_FULL      (1u << 2)
#define BXB_STATUS_IN_FLIGHT(v) (((v) >> 4) & 0x7u)
#define BXB_IRQ_CPL             (1u << 0)
#define BXB_IRQ_ERR             (1u << 1)
#define BXB_ABORT_VALUE(r, s)   ((((uint32_t)(r) & 1u) << 8) | ((uint32_t)(s) & 0xFFu))
#define BXB_CT_SEL_VALUE(c, w)  ((((uint32_t)(w) & 0x7Fu) << 8) | ((uint32_t)(c) & 0xFu))
#define BXB_RING_LOG2_MAX       8u

/* Code window words */
#define BXB_CT_HEADER(field, zsel, mb, nb, blocks)                                  \
  ((((uint32_t)(blocks) & 0x7Fu) << 16) | (((uint32_t)(nb) & 0x3Fu) << 8) |           \
   (((uint32_t)(mb) & 0xFu) << 4) | (((uint32_t)(zsel) & 0x3u) << 2) |                 \
   ((uint32_t)(field) & 0x3u))
#define BXB_CT_BLOCK(row, col, shift, h)                                            \
  ((((uint32_t)(h) & 0xFFu) << 16) | (((uint32_t)(shift) & 0x3Fu) << 10) |            \
   (((uint32_t)(col) & 0x3Fu) << 4) | ((uint32_t)(row) & 0xFu))
#define BXB_CT_BLOCKS_MAX       96u

/* Submission descriptor, 64 bytes, 64-byte aligned */
#define BXB_JOB_DECODE          0u
#define BXB_JOB_ENCODE          1u
#define BXB_FLAG_EARLY_STOP     (1u << 0)
#define BXB_FLAG_CRC_EN         (1u << 1)
#define BXB_FLAG_HARQ_IN        (1u << 2)
#define BXB_FLAG_HARQ_OUT       (1u << 3)
#define BXB_FLAG_MIN_MAX        (1u << 4)
#define BXB_FLAG_SYM_OUT        (1u << 5)

/* Descriptor byte offsets of the symbol output fields */
#define BXB_DESC_SYM_K          0x05u
#define BXB_DESC_SYM_ADDR       0x38u
#define BXB_SYM_K_MIN           1u
#define BXB_SYM_K_MAX           32u

struct bxb_desc {
  uint8_t  type;
  uint8_t  code;
  uint8_t  nm;
  uint8_t  iter_max;
  uint8_t  flags;
  uint8_t  sym_k;
  uint8_t  reserved_06[2];
  uint32_t tag;
  uint32_t llr_len;
  uint64_t llr_addr;
  uint64_t soft_in_addr;
  uint64_t soft_out_addr;
  uint64_t dec_addr;
  uint16_t punct_start;
  uint16_t punct_len;
  uint16_t short_start;
  uint16_t short_len;
  uint64_t sym_addr;
};

/* Encode descriptor, the same 64 bytes with the encode fields named */
struct bxb_enc_desc {
  uint8_t  type;
  uint8_t  code;
  uint8_t  reserved_02[6];
  uint32_t tag;
  uint32_t info_len;
  uint64_t info_addr;
  uint64_t reserved_18[2];
  uint64_t cw_addr;
  uint64_t reserved_30[2];
};

/* Symbol output record of one symbol, k entries, 16-byte stride */
#define BXB_SYM_STRIDE(k)       (16u * ((2u + 2u * (uint32_t)(k) + 15u) / 16u))
#define BXB_SYM_OUT_BYTES(n, k) ((uint32_t)(n) * BXB_SYM_STRIDE(k))
#define BXB_SYM_COUNT           0u
#define BXB_SYM_GAMMA           1u
#define BXB_SYM_ENTRY(i)        (2u + 2u * (uint32_t)(i))
#define BXB_SYM_ENTRY_LDR(i)    (3u + 2u * (uint32_t)(i))

/* Completion record, 16 bytes */
#define BXB_CPL_CRC_CHECKED     (1u << 0)
#define BXB_CPL_CRC_OK          (1u << 1)
#define BXB_CPL_SOFT_OUT_FULL   (1u << 2)
#define BXB_CPL_PHASE           (1u << 31)

struct bxb_cpl {
  uint32_t tag;
  uint8_t  status;
  uint8_t  iterations;
  uint8_t  flags;
  uint8_t  ring;
  uint16_t slot;
  uint16_t seq;
  uint32_t phase;
};

enum bxb_status {
  BXB_ST_OK           = 0,
  BXB_ST_DECODE_FAIL  = 1,
  BXB_ST_CRC_FAIL     = 2,
  BXB_ST_INVALID_DESC = 3,
  BXB_ST_INVALID_CODE = 4,
  BXB_ST_DESC_BUS_ERR = 5,
  BXB_ST_DATA_BUS_ERR = 6,
  BXB_ST_ABORTED      = 7,
  BXB_ST_NOT_ENCODABLE = 8
};

_Static_assert(sizeof(struct bxb_desc) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(struct bxb_desc, sym_k) == BXB_DESC_SYM_K, "sym_k at byte 0x05");
_Static_assert(offsetof(struct bxb_desc, sym_addr) == BXB_DESC_SYM_ADDR, "sym_addr at byte 0x38");
_Static_assert(BXB_SYM_STRIDE(7) == 16u && BXB_SYM_STRIDE(8) == 32u && BXB_SYM_STRIDE(32) == 80u,
               "symbol record stride");
_Static_assert(sizeof(struct bxb_enc_desc) == 64, "encode descriptor is 64 bytes");
_Static_assert(sizeof(struct bxb_cpl) == 16, "completion record is 16 bytes");

#endif
