/* Ilfracombe-PKA register map, descriptor and completion record layouts */
#ifndef IPK_REGS_H
#define IPK_REGS_H

#include <stdint.h>

/* Block sizes */
#define IPK_NUM_CORES      4u
#define IPK_NUM_RINGS      16u
#define IPK_NUM_CONTEXTS   16u
#define IPK_NUM_KEY_SLOTS  32u
#define IPK_MAX_WORDS      9u

/* Global registers */
#define IPK_ID             0x0000u
#define IPK_VERSION        0x0004u
#define IPK_HWCFG          0x0008u
#define IPK_CTRL           0x0010u
#define IPK_STATUS         0x0014u
#define IPK_IRQ_STATUS     0x0018u
#define IPK_IRQ_ENABLE     0x001cu
#define IPK_ERR_INFO       0x0020u
#define IPK_ERR_ADDR_LO    0x0024u
#define IPK_ERR_ADDR_HI    0x0028u
#define IPK_KEY_CMD        0x0030u

#define IPK_ID_VALUE       0x49504b41u
#define IPK_VERSION_VALUE  0x00010000u
#define IPK_HWCFG_VALUE    0x20101004u

#define IPK_VERSION_MINOR_SHIFT  0
#define IPK_VERSION_MINOR_MASK   0x0000ffffu
#define IPK_VERSION_MAJOR_SHIFT  16
#define IPK_VERSION_MAJOR_MASK   0xffff0000u

#define IPK_HWCFG_CORES_SHIFT     0
#define IPK_HWCFG_CORES_MASK      0x000000ffu
#define IPK_HWCFG_RINGS_SHIFT     8
#define IPK_HWCFG_RINGS_MASK      0x0000ff00u
#define IPK_HWCFG_CONTEXTS_SHIFT  16
#define IPK_HWCFG_CONTEXTS_MASK   0x00ff0000u
#define IPK_HWCFG_SLOTS_SHIFT     24
#define IPK_HWCFG_SLOTS_MASK      0xff000000u

#define IPK_CTRL_ENABLE           0x00000001u

#define IPK_STATUS_SWEEP          0x00000001u
#define IPK_STATUS_ENT_FAIL       0x00000002u
#define IPK_STATUS_IDLE           0x00000004u
#define IPK_STATUS_CORE_BUSY_SHIFT 8
#define IPK_STATUS_CORE_BUSY_MASK 0x00000f00u
/* ENT_FAIL follows ent_health_fail_i at reset, low here */
#define IPK_STATUS_RESET          0x00000005u

#define IPK_IRQ_RING(r)           (1u << (r))
#define IPK_IRQ_RING_MASK         0x0000ffffu

#define IPK_ERR_INFO_STATUS_SHIFT  0
#define IPK_ERR_INFO_STATUS_MASK   0x000000ffu
#define IPK_ERR_INFO_RING_SHIFT    8
#define IPK_ERR_INFO_RING_MASK     0x00000f00u
#define IPK_ERR_INFO_RING_ERROR    0x00001000u
#define IPK_ERR_INFO_INDEX_SHIFT   16
#define IPK_ERR_INFO_INDEX_MASK    0x0fff0000u
#define IPK_ERR_INFO_VALID         0x80000000u
#define IPK_ERR_ADDR_HI_MASK       0x000000ffu

#define IPK_KEY_CMD_CMD_SHIFT      0
#define IPK_KEY_CMD_CMD_MASK       0x00000003u
#define IPK_KEY_CMD_SLOT_SHIFT     8
#define IPK_KEY_CMD_SLOT_MASK      0x00001f00u
#define IPK_KEY_CMD_ZEROIZE_SLOT   1u
#define IPK_KEY_CMD_ZEROIZE_ALL    2u

/* Key slot metadata view */
#define IPK_KEY_META_BASE          0x0100u
#define IPK_KEY_META_STRIDE        0x4u
#define IPK_KEY_META(s)            (IPK_KEY_META_BASE + IPK_KEY_META_STRIDE * (s))

#define IPK_KEY_META_VALID         0x00000001u
#define IPK_KEY_META_PENDING       0x00000002u
#define IPK_KEY_META_USAGE_SIGN    0x00000004u
#define IPK_KEY_META_USAGE_ECDH    0x00000008u
#define IPK_KEY_META_OWNER_SHIFT   4
#define IPK_KEY_META_OWNER_MASK    0x000000f0u
#define IPK_KEY_META_CURVE_SHIFT   8
#define IPK_KEY_META_CURVE_MASK    0x0000ff00u
#define IPK_KEY_META_GEN_SHIFT     16
#define IPK_KEY_META_GEN_MASK      0x00ff0000u

/* Ring registers */
#define IPK_RING_BASE              0x1000u
#define IPK_RING_STRIDE            0x40u
#define IPK_RING(r)                (IPK_RING_BASE + IPK_RING_STRIDE * (r))

#define IPK_RING_BASE_LO           0x00u
#define IPK_RING_BASE_HI           0x04u
#define IPK_RING_CQ_BASE_LO        0x08u
#define IPK_RING_CQ_BASE_HI        0x0cu
#define IPK_RING_CFG               0x10u
#define IPK_RING_CTRL              0x14u
#define IPK_RING_STATE             0x18u
#define IPK_RING_TAIL              0x1cu
#define IPK_RING_HEAD              0x20u
#define IPK_RING_CQ_HEAD           0x24u
#define IPK_RING_CQ_TAIL           0x28u

#define IPK_RING_BASE_LO_MASK      0xffffffc0u
#define IPK_RING_CQ_BASE_LO_MASK   0xfffffff0u
#define IPK_ADDR_HI_MASK           0x000000ffu

#define IPK_RING_CFG_SIZE_SHIFT      0
#define IPK_RING_CFG_SIZE_MASK       0x0000000fu
#define IPK_RING_CFG_CONTEXT_SHIFT   8
#define IPK_RING_CFG_CONTEXT_MASK    0x00000f00u
#define IPK_RING_CFG_PRIORITY_SHIFT  16
#define IPK_RING_CFG_PRIORITY_MASK   0x00030000u
#define IPK_RING_CFG_WEIGHT_SHIFT    24
#define IPK_RING_CFG_WEIGHT_MASK     0x0f000000u
#define IPK_RING_CFG_RESET           0x01000002u
#define IPK_RING_SIZE_MIN            2u
#define IPK_RING_SIZE_MAX            12u

#define IPK_RING_CTRL_ENABLE       0x00000001u
#define IPK_RING_CTRL_ABORT        0x00000002u
#define IPK_RING_CTRL_RESET        0x00000004u

#define IPK_RING_STATE_ACTIVE      0x00000001u
#define IPK_RING_STATE_BUSY        0x00000002u
#define IPK_RING_STATE_ABORTING    0x00000004u
#define IPK_RING_STATE_RESETTING   0x00000008u
#define IPK_RING_STATE_ERROR       0x00000010u
#define IPK_RING_STATE_CAUSE_SHIFT 8
#define IPK_RING_STATE_CAUSE_MASK  0x00000f00u
#define IPK_RING_CAUSE_NONE        0u
#define IPK_RING_CAUSE_WINDOW      1u
#define IPK_RING_CAUSE_CQ_WRITE    2u

#define IPK_RING_INDEX_MASK        0x00000fffu

/* Context windows */
#define IPK_CTX_BASE               0x2000u
#define IPK_CTX_STRIDE             0x10u
#define IPK_CTX(c)                 (IPK_CTX_BASE + IPK_CTX_STRIDE * (c))

#define IPK_CTX_BASE_LO            0x0u
#define IPK_CTX_BASE_HI            0x4u
#define IPK_CTX_LIMIT_LO           0x8u
#define IPK_CTX_LIMIT_HI           0xcu
#define IPK_CTX_LO_MASK            0xffffffc0u

/* Opcodes */
#define IPK_OP_NOP                 0x00u
#define IPK_OP_ECDSA_SIGN          0x01u
#define IPK_OP_ECDSA_VERIFY        0x02u
#define IPK_OP_ECDH                0x03u
#define IPK_OP_KEY_GEN             0x04u
#define IPK_OP_KEY_LOAD            0x05u
#define IPK_OP_POINT_MUL           0x06u
#define IPK_OP_EDDSA_VERIFY        0x07u

/* Curve IDs */
#define IPK_CURVE_LOADED           0x00u
#define IPK_CURVE_P256             0x01u
#define IPK_CURVE_P224             0x02u
#define IPK_CURVE_B233             0x03u
#define IPK_CURVE_B283             0x04u
#define IPK_CURVE_ED25519          0x05u

/* Completion status */
#define IPK_STATUS_OK              0x00u
#define IPK_STATUS_SIG_INVALID     0x01u
#define IPK_STATUS_BAD_DESCRIPTOR  0x02u
#define IPK_STATUS_CURVE_INVALID   0x03u
#define IPK_STATUS_BOUNDS          0x04u
#define IPK_STATUS_BUS_ERROR       0x05u
#define IPK_STATUS_KEY_POLICY      0x06u
#define IPK_STATUS_POINT_INVALID   0x07u
#define IPK_STATUS_SCALAR_INVALID  0x08u
#define IPK_STATUS_ENTROPY_FAIL    0x09u
#define IPK_STATUS_FAULT           0x0au
#define IPK_STATUS_ABORTED         0x0bu

/* Descriptor, 64 bytes, byte offsets */
#define IPK_DESC_BYTES             64u
#define IPK_DESC_OPCODE            0u
#define IPK_DESC_CURVE             1u
#define IPK_DESC_FLAGS             2u
#define IPK_DESC_SLOT              3u
#define IPK_DESC_DIGEST_BITS       4u
#define IPK_DESC_TAG               8u
#define IPK_DESC_OPERAND_ADDR      16u
#define IPK_DESC_RESULT_ADDR       24u
#define IPK_DESC_CURVE_ADDR        32u

#define IPK_DESC_FLAG_KEY_IN_SLOT  0x01u
#define IPK_DESC_FLAG_USAGE_SIGN   0x02u
#define IPK_DESC_FLAG_USAGE_ECDH   0x04u
#define IPK_DESC_FLAG_COFACTORED   0x08u
#define IPK_DESC_SLOT_MASK         0x1fu
#define IPK_DESC_DIGEST_BITS_MAX   576u
#define IPK_DESC_ADDR_MASK         0x000000ffffffffffull

typedef struct __attribute__((packed)) {
  uint8_t  opcode;
  uint8_t  curve;
  uint8_t  flags;
  uint8_t  slot;
  uint16_t digest_bits;
  uint16_t reserved0;
  uint32_t tag;
  uint32_t reserved1;
  uint64_t operand_addr;
  uint64_t result_addr;
  uint64_t curve_addr;
  uint64_t reserved2[3];
} ipk_desc_t;

/* Completion record, 16 bytes, byte offsets */
#define IPK_CPL_BYTES              16u
#define IPK_CPL_TAG                0u
#define IPK_CPL_INDEX              4u
#define IPK_CPL_STATUS             6u
#define IPK_CPL_PHASE_BYTE         7u
#define IPK_CPL_PHASE              0x80u
#define IPK_CPL_RESULT_WORDS       8u

typedef struct __attribute__((packed)) {
  uint32_t tag;
  uint16_t index;
  uint8_t  status;
  uint8_t  phase;
  uint16_t result_words;
  uint8_t  reserved[6];
} ipk_cpl_t;

/* Curve table header word */
#define IPK_CURVE_FIELD_SHIFT      0
#define IPK_CURVE_FIELD_MASK       0x000000000000000full
#define IPK_CURVE_PENTA            0x0000000000000010ull
#define IPK_CURVE_WP_SHIFT         8
#define IPK_CURVE_WP_MASK          0x0000000000000f00ull
#define IPK_CURVE_WN_SHIFT         12
#define IPK_CURVE_WN_MASK          0x000000000000f000ull
#define IPK_CURVE_M_SHIFT          16
#define IPK_CURVE_M_MASK           0x000000000fff0000ull
#define IPK_CURVE_K1_SHIFT         28
#define IPK_CURVE_K1_MASK          0x000000fff0000000ull
#define IPK_CURVE_K2_SHIFT         40
#define IPK_CURVE_K2_MASK          0x000fff0000000000ull
#define IPK_CURVE_K3_SHIFT         52
#define IPK_CURVE_K3_MASK          0xfff0000000000000ull
#define IPK_FIELD_PRIME            0u
#define IPK_FIELD_BINARY           1u
#define IPK_FIELD_EDWARDS          2u

/* Curve table length in words */
#define IPK_CURVE_TABLE_WORDS_PRIME(wp, wn)   (2u + 5u * (wp) + (wn))
#define IPK_CURVE_TABLE_WORDS_BINARY(wp, wn)  (2u + 4u * (wp) + (wn))
#define IPK_CURVE_TABLE_WORDS_EDWARDS(wp, wn) (2u + 5u * (wp) + (wn))

/* Operand and result block lengths in words, wd = ceil(digest_bits / 64) */
#define IPK_DIGEST_WORDS(bits)               (((bits) + 63u) / 64u)
#define IPK_SIGN_OPERAND_WORDS(wd, wn, slot) ((wd) + ((slot) ? 0u : (wn)))
#define IPK_SIGN_RESULT_WORDS(wn)            (2u * (wn))
#define IPK_VERIFY_OPERAND_WORDS(wd, wp, wn) ((wd) + 2u * (wn) + 2u * (wp))
#define IPK_ECDH_OPERAND_WORDS(wp, wn, slot) (2u * (wp) + ((slot) ? 0u : (wn)))
#define IPK_ECDH_RESULT_WORDS(wp)            (wp)
#define IPK_KEY_LOAD_OPERAND_WORDS(wn)       (wn)
#define IPK_POINT_RESULT_WORDS(wp)           (2u * (wp))
#define IPK_POINT_MUL_OPERAND_WORDS(wp, wn)  (2u * (wp) + (wn))
#define IPK_EDDSA_VERIFY_OPERAND_WORDS(wp, wn) (2u * (wn) + 4u * (wp))

#endif
