/*
 * idn_regs.h: register map, descriptor and completion formats of Idaho-NFC, for firmware.
 * Offsets and fields mirror rtl/pkg/idn_enc_pkg.sv; doc/registers.rst describes each one.
 */
#ifndef IDN_REGS_H
#define IDN_REGS_H

#include <stdint.h>

/* Register offsets (APB4, 32-bit registers). */
#define IDN_REG_ID              0x000u /* RO, reads IDN_ID_VALUE */
#define IDN_REG_CFG_INFO        0x004u /* RO configuration summary */
#define IDN_REG_CTRL            0x008u
#define IDN_REG_STATUS          0x00Cu /* RO, bit 0 idle */
#define IDN_REG_ERR_CAUSE       0x010u /* W1C */
#define IDN_REG_IRQ_STATUS      0x014u /* W1C */
#define IDN_REG_IRQ_ENABLE      0x018u
#define IDN_REG_IRQ_COAL        0x01Cu /* [7:0] count, [31:8] time-out in core cycles */
#define IDN_REG_ABORT           0x020u /* WO, [7:0] tag */
#define IDN_REG_ERASED_THRESH   0x024u
#define IDN_REG_SCRAMBLE_KEY    0x028u
#define IDN_REG_POLL_INTERVAL   0x02Cu
#define IDN_REG_TIMEOUT_READ    0x030u
#define IDN_REG_TIMEOUT_PROG    0x034u
#define IDN_REG_TIMEOUT_ERASE   0x038u
#define IDN_REG_TIMEOUT_MISC    0x03Cu
#define IDN_REG_T_WC            0x040u
#define IDN_REG_T_ADL           0x044u
#define IDN_REG_T_WHR           0x048u
#define IDN_REG_T_RHW           0x04Cu
#define IDN_REG_T_WB            0x050u
#define IDN_REG_T_CCS           0x054u
#define IDN_REG_T_RR            0x058u
#define IDN_REG_T_FEAT          0x05Cu
#define IDN_REG_T_DBSY          0x060u
#define IDN_REG_RING_BASE_LO(r) (0x080u + 16u * (r))
#define IDN_REG_RING_BASE_HI(r) (0x084u + 16u * (r))
#define IDN_REG_RING_SIZE(r)    (0x088u + 16u * (r)) /* [3:0] log2 entries, [15:8] weight */
#define IDN_REG_DOORBELL(r)     (0x08Cu + 16u * (r)) /* new tail index */
#define IDN_REG_CPL_BASE_LO     0x0C0u
#define IDN_REG_CPL_BASE_HI     0x0C4u
#define IDN_REG_CPL_SIZE        0x0C8u /* [3:0] log2 entries */
#define IDN_REG_CPL_HEAD        0x0CCu
#define IDN_REG_CPL_TAIL        0x0D0u /* RO */
#define IDN_REG_RING_HEAD(r)    (0x0E0u + 4u * (r)) /* RO */
#define IDN_REG_OPCODE(i)       (0x100u + 4u * (i)) /* [7:0] opcode, [8] valid */
#define IDN_REG_RETRY_FEAT      0x180u /* [7:0] feature address, [8] valid */
#define IDN_REG_RETRY_DEFAULT   0x184u
#define IDN_REG_RETRY_TABLE(i)  (0x1C0u + 4u * (i))
#define IDN_REG_STAT_CPL        0x200u /* RO */
#define IDN_REG_STAT_CORR       0x204u /* RO */

#define IDN_ID_VALUE            0x464E4449u

/* CTRL bits. */
#define IDN_CTRL_ENABLE         (1u << 0)
#define IDN_CTRL_SCRAMBLE       (1u << 1)
#define IDN_CTRL_SUSPEND        (1u << 2)
#define IDN_CTRL_POLL_RB        (1u << 3)

/* ERR_CAUSE bits. */
#define IDN_ERR_DOORBELL        (1u << 0)
#define IDN_ERR_DESC_AXI        (1u << 1)
#define IDN_ERR_CPL_AXI         (1u << 2)

/* IRQ bits. */
#define IDN_IRQ_CPL             (1u << 0)
#define IDN_IRQ_ERR             (1u << 1)

/* Opcode table indices. */
enum idn_opc_idx {
  IDN_OPC_RESET = 0,
  IDN_OPC_READ_ID,
  IDN_OPC_READ_STATUS,
  IDN_OPC_READ_1,
  IDN_OPC_READ_2,
  IDN_OPC_READ_CACHE_SEQ,
  IDN_OPC_READ_CACHE_END,
  IDN_OPC_READ_2PLANE,
  IDN_OPC_CHG_RCOL_1,
  IDN_OPC_CHG_RCOL_ENH,
  IDN_OPC_CHG_RCOL_2,
  IDN_OPC_PROG_1,
  IDN_OPC_PROG_2,
  IDN_OPC_PROG_2PLANE,
  IDN_OPC_PROG_CACHE,
  IDN_OPC_CHG_WCOL,
  IDN_OPC_ERASE_1,
  IDN_OPC_ERASE_2,
  IDN_OPC_ERASE_2PLANE,
  IDN_OPC_SET_FEAT,
  IDN_OPC_GET_FEAT,
  IDN_OPC_SUSPEND,
  IDN_OPC_RESUME
};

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
#define IDN_ST_BAD_OPCODE       0x10u
#define IDN_ST_BAD_ADDRESS      0x11u
#define IDN_ST_BAD_T            0x12u
#define IDN_ST_BAD_MASK         0x13u
#define IDN_ST_BAD_SGL          0x14u
#define IDN_ST_TAG_BUSY         0x15u

#define IDN_SG_SEGMENTS         8u
#define IDN_GRANULE_BYTES       64u

/* 64-byte submission descriptor. */
struct idn_desc {
  uint32_t dw0;         /* [3:0] op [4] raw [11:5] t [15:12] retry_max [23:16] tag [31:24] die */
  uint32_t dw1;         /* [15:0] block (plane in bit 0) [31:16] page */
  uint32_t dw2;         /* [15:0] sector mask [19:16] segment count */
  uint32_t user_meta;   /* dw3, written into every sector's metadata */
  uint8_t  seg[IDN_SG_SEGMENTS][6]; /* 48-bit LE: [41:0] addr[47:6], [47:42] granules (0 = 64) */
};

/* 16-byte completion. */
struct idn_cpl {
  uint32_t dw0;         /* [7:0] tag [15:8] status [17:16] ring [21:18] retries [31] phase */
  uint32_t dw1;         /* [15:0] failed sector mask [31:16] erased sector mask */
  uint32_t dw2;         /* [7:0] max corrected bits [23:8] total corrected bits */
  uint32_t dw3;         /* [15:0] descriptor index in its ring */
};

_Static_assert(sizeof(struct idn_desc) == 64, "descriptor is 64 bytes");
_Static_assert(sizeof(struct idn_cpl) == 16, "completion is 16 bytes");

#endif /* IDN_REGS_H */
