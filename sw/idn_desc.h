/*
 * idn_desc.h: descriptor and completion formats of Idaho-NFC in host memory, for firmware.
 * The register map is in idn_regs.h, generated from the register description.
 */
#ifndef IDN_DESC_H
#define IDN_DESC_H

#include <stdint.h>

/* Descriptor opcodes (dw0 [3:0]). */
#define IDN_DESC_OP_READ        0x1u
#define IDN_DESC_OP_PROGRAM     0x2u
#define IDN_DESC_OP_ERASE       0x3u
#define IDN_DESC_OP_RESET       0x4u

/* Completion status codes (dw0 [15:8]). */
#define IDN_ST_SUCCESS          0x00u
#define IDN_ST_UNCORRECTABLE    0x01u
#define IDN_ST_ERASED           0x02u
#define IDN_ST_CRC_ERROR        0x03u
#define IDN_ST_PROGRAM_FAIL     0x04u
#define IDN_ST_ERASE_FAIL       0x05u
#define IDN_ST_TIMEOUT          0x06u
#define IDN_ST_AXI_ERROR        0x07u
#define IDN_ST_ABORTED          0x08u
#define IDN_ST_RESET_FAIL       0x09u
#define IDN_ST_CHAN_RESET       0x0Au
#define IDN_ST_BUF_ECC          0x0Bu
#define IDN_ST_XOR_ERROR        0x0Cu
#define IDN_ST_DIE_OFFLINE      0x0Du
#define IDN_ST_PAIR_ERROR       0x0Eu
#define IDN_ST_CTRL_ECC         0x0Fu
#define IDN_ST_BAD_OPCODE       0x10u
#define IDN_ST_BAD_ADDRESS      0x11u
#define IDN_ST_BAD_T            0x12u
#define IDN_ST_BAD_MASK         0x13u
#define IDN_ST_BAD_SGL          0x14u
#define IDN_ST_TAG_BUSY         0x15u
#define IDN_ST_AXI_TIMEOUT      0x20u

#define IDN_SG_SEGMENTS         8u
#define IDN_GRANULE_BYTES       64u
#define IDN_SEG_MAX_GRANULES    64u  /* a segment covers at most 4 KiB */
#define IDN_SEG_ADDR_BITS       48u
#define IDN_NUM_RINGS           4u
#define IDN_RING_LOG2_MIN       1u
#define IDN_RING_LOG2_MAX       12u

/* Descriptor dw2 fields. */
#define IDN_DESC_DW2_SEG_COUNT_LSB   16u
#define IDN_DESC_DW2_RETRY_FIRST_LSB 20u
#define IDN_DESC_DW2_META_EN_BIT     24u /* per-sector metadata from / to the host */

/* Completion dw0 flags. */
#define IDN_CPL_DW0_ABORT_LATE_BIT   22u /* the abort came after the die executed it */
#define IDN_CPL_DW0_PLANE_FAIL_LSB   23u /* [24:23]: plane 0, plane 1 reported FAIL */

/* 64-byte submission descriptor. */
struct idn_desc {
  uint32_t dw0;         /* [3:0] op [4] raw [11:5] t [15:12] retry_max [23:16] tag [31:24] die */
  uint32_t dw1;         /* [15:0] block (plane in bit 0) [31:16] page */
  uint32_t dw2;         /* [15:0] sector mask [19:16] segment count [23:20] retry_first
                           [24] meta_en: each sector's metadata follows the data in the
                           scatter space (layout in the DMA chapter) */
  uint32_t user_meta;   /* dw3, written into every sector's metadata */
  uint8_t  seg[IDN_SG_SEGMENTS][6]; /* 48-bit LE: [41:0] addr[47:6], [47:42] granules (0 = 64) */
};

/* 16-byte completion. */
struct idn_cpl {
  uint32_t dw0;         /* [7:0] tag [15:8] status [17:16] ring [21:18] retries
                           [22] abort_late [24:23] plane_fail [31] phase */
  uint32_t dw1;         /* [15:0] failed sector mask [31:16] erased sector mask */
  uint32_t dw2;         /* [7:0] max corrected bits [23:8] total corrected bits */
  uint32_t dw3;         /* [15:0] descriptor index in its ring */
};

/* Layout checks at compile time, in C11 and in C99 (a negative array size fails). */
#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct idn_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct idn_cpl) == 16, "completion is 16 bytes");
#else
typedef char idn_desc_is_64_bytes[(sizeof(struct idn_desc) == 64) ? 1 : -1];
typedef char idn_cpl_is_16_bytes[(sizeof(struct idn_cpl) == 16) ? 1 : -1];
#endif

#endif /* IDN_DESC_H */
