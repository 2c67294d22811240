/* ============================================================================
 * bdl_regs.h : Badile-ECP registers, descriptor and status word
 * ============================================================================
 */

#ifndef BDL_REGS_H
#define BDL_REGS_H

#include <stdint.h>

#ifdef __cplusplus
#define BDL_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define BDL_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

/* ----------------------------------------------------------------------------
 * Register offsets (bytes from the block base, 4 KiB window)
 * ----------------------------------------------------------------------------
 */
#define BDL_REG_ID              0x000u
#define BDL_REG_VERSION         0x004u
#define BDL_REG_CONFIG          0x008u
#define BDL_REG_IRQ_STATUS      0x010u
#define BDL_REG_IRQ_ENABLE      0x014u
#define BDL_REG_ALARM           0x018u
#define BDL_REG_SLOT_STATE      0x01Cu
#define BDL_REG_KEY_VALID       0x020u
#define BDL_REG_KEY_CLEAR       0x024u
#define BDL_REG_SLOT_CURVE      0x028u

#define BDL_REG_CTX_BASE        0x100u
#define BDL_REG_CTX_STRIDE      0x040u
#define BDL_CTX_RING_LO         0x000u
#define BDL_CTX_RING_HI         0x004u
#define BDL_CTX_RING_SIZE       0x008u
#define BDL_CTX_PROD            0x00Cu
#define BDL_CTX_CONS            0x010u
#define BDL_CTX_CTRL            0x014u
#define BDL_CTX_STATUS          0x018u
#define BDL_CTX_CYCLES          0x01Cu
#define BDL_REG_CTX(ctx, reg)   (BDL_REG_CTX_BASE + (ctx) * BDL_REG_CTX_STRIDE + (reg))

#define BDL_REG_KEY_BASE        0x800u
#define BDL_REG_KEY_STRIDE      0x040u
#define BDL_REG_KEY(slot, word) (BDL_REG_KEY_BASE + (slot) * BDL_REG_KEY_STRIDE + 4u * (word))

#define BDL_NUM_CTX             2u
#define BDL_NUM_KEYS            8u
#define BDL_MAX_SLOTS           8u
#define BDL_KEY_WORDS           16u

/* ----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------
 */
#define BDL_ID_VALUE            0x42444C45u
#define BDL_VERSION_VALUE       0x00010501u

#define BDL_CONFIG_SLOTS_SHIFT  0u
#define BDL_CONFIG_SLOTS_MASK   0x0000000Fu
#define BDL_CONFIG_CTX_SHIFT    4u
#define BDL_CONFIG_CTX_MASK     0x000000F0u
#define BDL_CONFIG_KEYS_SHIFT   8u
#define BDL_CONFIG_KEYS_MASK    0x0000FF00u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define BDL_IRQ_DONE(ctx)       (1u << (ctx))
#define BDL_IRQ_ERROR(ctx)      (1u << (2u + (ctx)))
#define BDL_IRQ_ALARM           (1u << 4)
#define BDL_IRQ_ALL             0x0000001Fu

/* ALARM: write BDL_ALARM_ACTIVE to clear */
#define BDL_ALARM_ACTIVE           (1u << 0)
#define BDL_ALARM_CAUSE_SHIFT      4u
#define BDL_ALARM_CAUSE_MASK       0x00001FF0u
#define BDL_ALARM_CAUSE_CTX0       (1u << 4)
#define BDL_ALARM_CAUSE_CTX1       (1u << 5)
#define BDL_ALARM_CAUSE_COMB       (1u << 6)
#define BDL_ALARM_CAUSE_CONTROL    (1u << 7)
#define BDL_ALARM_CAUSE_RING0      (1u << 8)
#define BDL_ALARM_CAUSE_RING1      (1u << 9)
#define BDL_ALARM_CAUSE_AXI        (1u << 10)
#define BDL_ALARM_CAUSE_REGS       (1u << 11)
#define BDL_ALARM_CAUSE_TABLE_MASK (1u << 12)

/* SLOT_STATE: four bits per table slot */
#define BDL_SLOT_SHIFT(slot)    (4u * (slot))
#define BDL_SLOT_STATE_MASK     0x3u
#define BDL_SLOT_CURVE_BIT      (1u << 2)
#define BDL_SLOT_OWNER_BIT      (1u << 3)
#define BDL_SLOT_FIELD(reg, slot) (((reg) >> BDL_SLOT_SHIFT(slot)) & 0xFu)

#define BDL_SLOT_EMPTY          0u
#define BDL_SLOT_BUILDING       1u
#define BDL_SLOT_READY          2u

/* SLOT_CURVE: two bits per table slot, the curve of a BUILDING or READY
 * slot, 0 when EMPTY
 */
#define BDL_SLOT_CURVE_SHIFT(slot)     (2u * (slot))
#define BDL_SLOT_CURVE_MASK            0x3u
#define BDL_SLOT_CURVE_FIELD(reg, slot) (((reg) >> BDL_SLOT_CURVE_SHIFT(slot)) & BDL_SLOT_CURVE_MASK)

/* RING_LO, RING_SIZE, PROD and CONS. RING_LO, RING_HI, RING_SIZE and CONS
 * take a write only while CTRL.RUN is 0 and STATUS.busy reads 0, and ignore
 * it otherwise.
 */
#define BDL_RING_ALIGN          64u
#define BDL_RING_LO_MASK        0xFFFFFFC0u
#define BDL_RING_SIZE_MASK      0x0000000Fu
#define BDL_RING_LOG2_MAX       12u
#define BDL_RING_INDEX_MASK     0x0000FFFFu

/* CTRL: the whole word must be written */
#define BDL_CTRL_RUN            (1u << 0)
#define BDL_CTRL_ABORT          (1u << 1)

/* STATUS */
#define BDL_STATUS_BUSY         (1u << 0)
#define BDL_STATUS_HALTED       (1u << 1)
#define BDL_STATUS_ERR_SHIFT    8u
#define BDL_STATUS_ERR_MASK     0x0000FF00u
#define BDL_STATUS_IDX_SHIFT    16u
#define BDL_STATUS_IDX_MASK     0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Modes, curves and status codes
 * ----------------------------------------------------------------------------
 */
enum bdl_mode {
  BDL_MODE_COMMIT2  = 0,
  BDL_MODE_COMMITN  = 1,
  BDL_MODE_VARMUL   = 2,
  BDL_MODE_BUILD    = 3,
  BDL_MODE_REDUCE   = 4,
  BDL_MODE_VALIDATE = 5,
  BDL_MODE_BATCH    = 6,
  BDL_MODE_HASH     = 7,
  BDL_MODE_PEDHASH  = 8
};

enum bdl_curve {
  BDL_CURVE_ED25519 = 0,
  BDL_CURVE_JUBJUB  = 1,
  BDL_CURVE_PALLAS  = 2
};

enum bdl_status {
  BDL_ST_NONE     = 0x00,
  BDL_ST_OK       = 0x01,
  BDL_ST_INVALID  = 0x02,
  BDL_ST_BAD_DESC = 0x03,
  BDL_ST_SLOT     = 0x04,
  BDL_ST_BUSY     = 0x05,
  BDL_ST_KEY      = 0x06,
  BDL_ST_BUS_ERR  = 0x07,
  BDL_ST_FAULT    = 0x08,
  BDL_ST_ABORTED  = 0x09,
  BDL_ST_MISMATCH = 0x0A
};

/* ----------------------------------------------------------------------------
 * Descriptor, 64 bytes, little-endian
 * ----------------------------------------------------------------------------
 */
#define BDL_DESC_BYTES          64u
#define BDL_MAX_BASES           8u
#define BDL_BATCH_MAX           64u
#define BDL_KEY_SELECTS         2u

#define BDL_DESC_MODE           0u
#define BDL_DESC_CURVE          1u
#define BDL_DESC_NUM_BASES      2u
#define BDL_DESC_BUILD_SLOT     3u
#define BDL_DESC_TAG            4u
#define BDL_DESC_BASE_SLOTS     8u
#define BDL_DESC_KEY_SEL        16u
#define BDL_DESC_MSG_LEN        20u
#define BDL_DESC_PED_COMMIT     22u
#define BDL_DESC_PED_OUTPUT     23u
#define BDL_DESC_OPND_ADDR      24u
#define BDL_DESC_RESULT_ADDR    32u
#define BDL_DESC_STATUS_ADDR    40u
#define BDL_DESC_PERSON         48u

/* Key select byte: enable and key slot; the next byte is the scalar index */
#define BDL_KEY_SEL_EN          0x80u
#define BDL_KEY_SEL_SLOT_MASK   0x07u
#define BDL_KEY_SEL_SCALAR_MASK 0x07u

struct bdl_key_sel {
  uint8_t key;
  uint8_t scalar;
};

/* HASH: key select 0 names the prefix slot and its scalar byte the prefix
 * length, key select 1 names the destination slot with a zero scalar byte.
 * A prefix needs a destination.
 */
#define BDL_HASH_PREFIX_SEL     0u
#define BDL_HASH_DEST_SEL       1u
#define BDL_HASH_PREFIX_32      0u
#define BDL_HASH_PREFIX_64      1u
#define BDL_HASH_MSG_MAX        65535u
#define BDL_HASH_PERSON_BYTES   16u
#define BDL_HASH_BLOCK_BYTES    128u
#define BDL_HASH_BLOCK_CYCLES   50u

/* PEDHASH: msg_len holds N in bits, bases n = S + c with S = ceil(N / 189),
 * r in operand bytes 0 to 31 (read only in a commitment without key select
 * 0) and the message from operand byte 32, bit k in bit k % 8 of byte
 * 32 + k / 8. Key select 0 replaces r and keeps a zero scalar byte.
 */
#define BDL_PED_BITS_MAX        1512u
#define BDL_PED_SEGMENT_BITS    189u
#define BDL_PED_MSG_OFFSET      32u
#define BDL_PED_HASH            0u
#define BDL_PED_COMMIT          1u
#define BDL_PED_OUT_ENCODING    0u
#define BDL_PED_OUT_X           1u

struct bdl_desc {
  uint8_t            mode;
  uint8_t            curve;
  uint8_t            num_bases;
  uint8_t            build_slot;
  uint16_t           tag;
  uint16_t           reserved0;
  uint8_t            base_slot[BDL_MAX_BASES];
  struct bdl_key_sel key_sel[BDL_KEY_SELECTS];
  uint16_t           msg_len;
  uint8_t            ped_commit;
  uint8_t            ped_output;
  uint64_t           opnd_addr;
  uint64_t           result_addr;
  uint64_t           status_addr;
  uint8_t            person[BDL_HASH_PERSON_BYTES];
};

BDL_STATIC_ASSERT(sizeof(struct bdl_desc) == BDL_DESC_BYTES, "descriptor size");

/* BATCH operand: num_bases records at opnd_addr, little-endian */
#define BDL_BATCH_RECORD_BYTES  64u

struct bdl_batch_record {
  uint8_t point[32];
  uint8_t scalar[32];
};

BDL_STATIC_ASSERT(sizeof(struct bdl_batch_record) == BDL_BATCH_RECORD_BYTES, "batch record size");

/* ----------------------------------------------------------------------------
 * Status word, 8 bytes
 * ----------------------------------------------------------------------------
 */
#define BDL_STW_CODE_SHIFT      0u
#define BDL_STW_CODE_MASK       0x00000000000000FFull
#define BDL_STW_INDEX_SHIFT     8u
#define BDL_STW_INDEX_MASK      0x000000000000FF00ull
#define BDL_STW_TAG_SHIFT       16u
#define BDL_STW_TAG_MASK        0x00000000FFFF0000ull
#define BDL_STW_CYCLES_SHIFT    32u
#define BDL_STW_CYCLES_MASK     0xFFFFFFFF00000000ull

/* index: first rejected base of a BATCH that ends INVALID, zero otherwise */
struct bdl_status_word {
  uint8_t  code;
  uint8_t  index;
  uint16_t tag;
  uint32_t cycles;
};

BDL_STATIC_ASSERT(sizeof(struct bdl_status_word) == 8u, "status word size");

#endif /* BDL_REGS_H */
