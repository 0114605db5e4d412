/* Prints the register header's values as "kind name field value" lines */
#include <stddef.h>
#include <stdio.h>

#include "ipk_regs.h"

#define REG(name) printf("reg %s - 0x%x\n", #name, (unsigned)IPK_##name)
#define RING(name) printf("ring RING_%s - 0x%x\n", #name, (unsigned)IPK_RING_##name)
#define CTX(name) printf("ctx CTX_%s - 0x%x\n", #name, (unsigned)IPK_CTX_##name)
#define FIELD(reg, field, mask) printf("field %s %s 0x%llx\n", #reg, #field, (unsigned long long)(mask))
#define CODE(kind, name, value) printf("%s %s - 0x%x\n", kind, name, (unsigned)(value))
#define SHIFT(reg, field, shift) printf("shift %s %s 0x%x\n", #reg, #field, (unsigned)(shift))
#define CONST(name) printf("const %s - 0x%llx\n", #name, (unsigned long long)(IPK_##name))

int main(void) {
  /* Global registers */
  REG(ID);
  REG(VERSION);
  REG(HWCFG);
  REG(CTRL);
  REG(STATUS);
  REG(IRQ_STATUS);
  REG(IRQ_ENABLE);
  REG(ERR_INFO);
  REG(ERR_ADDR_LO);
  REG(ERR_ADDR_HI);
  REG(KEY_CMD);
  printf("reset ID - 0x%x\n", IPK_ID_VALUE);
  printf("reset VERSION - 0x%x\n", IPK_VERSION_VALUE);
  printf("reset HWCFG - 0x%x\n", IPK_HWCFG_VALUE);
  printf("reset STATUS - 0x%x\n", IPK_STATUS_RESET);
  printf("reset RING_CFG - 0x%x\n", IPK_RING_CFG_RESET);

  /* Global fields */
  FIELD(VERSION, MAJOR, IPK_VERSION_MAJOR_MASK);
  FIELD(VERSION, MINOR, IPK_VERSION_MINOR_MASK);
  FIELD(HWCFG, CORES, IPK_HWCFG_CORES_MASK);
  FIELD(HWCFG, RINGS, IPK_HWCFG_RINGS_MASK);
  FIELD(HWCFG, CONTEXTS, IPK_HWCFG_CONTEXTS_MASK);
  FIELD(HWCFG, SLOTS, IPK_HWCFG_SLOTS_MASK);
  FIELD(CTRL, ENABLE, IPK_CTRL_ENABLE);
  FIELD(STATUS, SWEEP, IPK_STATUS_SWEEP);
  FIELD(STATUS, ENT_FAIL, IPK_STATUS_ENT_FAIL);
  FIELD(STATUS, IDLE, IPK_STATUS_IDLE);
  FIELD(STATUS, CORE_BUSY, IPK_STATUS_CORE_BUSY_MASK);
  FIELD(IRQ_STATUS, RING, IPK_IRQ_RING_MASK);
  FIELD(IRQ_ENABLE, RING, IPK_IRQ_RING_MASK);
  FIELD(ERR_INFO, STATUS, IPK_ERR_INFO_STATUS_MASK);
  FIELD(ERR_INFO, RING, IPK_ERR_INFO_RING_MASK);
  FIELD(ERR_INFO, RING_ERROR, IPK_ERR_INFO_RING_ERROR);
  FIELD(ERR_INFO, INDEX, IPK_ERR_INFO_INDEX_MASK);
  FIELD(ERR_INFO, VALID, IPK_ERR_INFO_VALID);
  FIELD(ERR_ADDR_HI, ADDR, IPK_ERR_ADDR_HI_MASK);
  FIELD(KEY_CMD, CMD, IPK_KEY_CMD_CMD_MASK);
  FIELD(KEY_CMD, SLOT, IPK_KEY_CMD_SLOT_MASK);

  /* Key metadata */
  printf("meta base - 0x%x\n", (unsigned)IPK_KEY_META(0));
  printf("meta stride - 0x%x\n", (unsigned)IPK_KEY_META_STRIDE);
  FIELD(KEY_META, VALID, IPK_KEY_META_VALID);
  FIELD(KEY_META, PENDING, IPK_KEY_META_PENDING);
  FIELD(KEY_META, USAGE_SIGN, IPK_KEY_META_USAGE_SIGN);
  FIELD(KEY_META, USAGE_ECDH, IPK_KEY_META_USAGE_ECDH);
  FIELD(KEY_META, OWNER, IPK_KEY_META_OWNER_MASK);
  FIELD(KEY_META, CURVE, IPK_KEY_META_CURVE_MASK);
  FIELD(KEY_META, GEN, IPK_KEY_META_GEN_MASK);

  /* Rings */
  printf("ring base - 0x%x\n", (unsigned)IPK_RING(0));
  printf("ring stride - 0x%x\n", (unsigned)IPK_RING_STRIDE);
  RING(BASE_LO);
  RING(BASE_HI);
  RING(CQ_BASE_LO);
  RING(CQ_BASE_HI);
  RING(CFG);
  RING(CTRL);
  RING(STATE);
  RING(TAIL);
  RING(HEAD);
  RING(CQ_HEAD);
  RING(CQ_TAIL);
  FIELD(RING_BASE_LO, ADDR, IPK_RING_BASE_LO_MASK);
  FIELD(RING_BASE_HI, ADDR, IPK_ADDR_HI_MASK);
  FIELD(RING_CQ_BASE_LO, ADDR, IPK_RING_CQ_BASE_LO_MASK);
  FIELD(RING_CQ_BASE_HI, ADDR, IPK_ADDR_HI_MASK);
  FIELD(RING_CFG, SIZE, IPK_RING_CFG_SIZE_MASK);
  FIELD(RING_CFG, CONTEXT, IPK_RING_CFG_CONTEXT_MASK);
  FIELD(RING_CFG, PRIORITY, IPK_RING_CFG_PRIORITY_MASK);
  FIELD(RING_CFG, WEIGHT, IPK_RING_CFG_WEIGHT_MASK);
  FIELD(RING_CTRL, ENABLE, IPK_RING_CTRL_ENABLE);
  FIELD(RING_CTRL, ABORT, IPK_RING_CTRL_ABORT);
  FIELD(RING_CTRL, RESET, IPK_RING_CTRL_RESET);
  FIELD(RING_STATE, ACTIVE, IPK_RING_STATE_ACTIVE);
  FIELD(RING_STATE, BUSY, IPK_RING_STATE_BUSY);
  FIELD(RING_STATE, ABORTING, IPK_RING_STATE_ABORTING);
  FIELD(RING_STATE, RESETTING, IPK_RING_STATE_RESETTING);
  FIELD(RING_STATE, ERROR, IPK_RING_STATE_ERROR);
  FIELD(RING_STATE, ERR_CAUSE, IPK_RING_STATE_CAUSE_MASK);
  FIELD(RING_TAIL, INDEX, IPK_RING_INDEX_MASK);
  FIELD(RING_HEAD, INDEX, IPK_RING_INDEX_MASK);
  FIELD(RING_CQ_HEAD, INDEX, IPK_RING_INDEX_MASK);
  FIELD(RING_CQ_TAIL, INDEX, IPK_RING_INDEX_MASK);

  /* Contexts */
  printf("ctx base - 0x%x\n", (unsigned)IPK_CTX(0));
  printf("ctx stride - 0x%x\n", (unsigned)IPK_CTX_STRIDE);
  CTX(BASE_LO);
  CTX(BASE_HI);
  CTX(LIMIT_LO);
  CTX(LIMIT_HI);
  FIELD(CTX_BASE_LO, ADDR, IPK_CTX_LO_MASK);
  FIELD(CTX_BASE_HI, ADDR, IPK_ADDR_HI_MASK);
  FIELD(CTX_LIMIT_LO, ADDR, IPK_CTX_LO_MASK);
  FIELD(CTX_LIMIT_HI, ADDR, IPK_ADDR_HI_MASK);

  /* Codes */
  CODE("op", "NOP", IPK_OP_NOP);
  CODE("op", "ECDSA_SIGN", IPK_OP_ECDSA_SIGN);
  CODE("op", "ECDSA_VERIFY", IPK_OP_ECDSA_VERIFY);
  CODE("op", "ECDH", IPK_OP_ECDH);
  CODE("op", "KEY_GEN", IPK_OP_KEY_GEN);
  CODE("op", "KEY_LOAD", IPK_OP_KEY_LOAD);
  CODE("op", "POINT_MUL", IPK_OP_POINT_MUL);
  CODE("op", "EDDSA_VERIFY", IPK_OP_EDDSA_VERIFY);
  CODE("curve", "LOADED", IPK_CURVE_LOADED);
  CODE("curve", "P-256", IPK_CURVE_P256);
  CODE("curve", "P-224", IPK_CURVE_P224);
  CODE("curve", "B-233", IPK_CURVE_B233);
  CODE("curve", "B-283", IPK_CURVE_B283);
  CODE("curve", "ED25519", IPK_CURVE_ED25519);
  CODE("status", "OK", IPK_STATUS_OK);
  CODE("status", "SIG_INVALID", IPK_STATUS_SIG_INVALID);
  CODE("status", "BAD_DESCRIPTOR", IPK_STATUS_BAD_DESCRIPTOR);
  CODE("status", "CURVE_INVALID", IPK_STATUS_CURVE_INVALID);
  CODE("status", "BOUNDS", IPK_STATUS_BOUNDS);
  CODE("status", "BUS_ERROR", IPK_STATUS_BUS_ERROR);
  CODE("status", "KEY_POLICY", IPK_STATUS_KEY_POLICY);
  CODE("status", "POINT_INVALID", IPK_STATUS_POINT_INVALID);
  CODE("status", "SCALAR_INVALID", IPK_STATUS_SCALAR_INVALID);
  CODE("status", "ENTROPY_FAIL", IPK_STATUS_ENTROPY_FAIL);
  CODE("status", "FAULT", IPK_STATUS_FAULT);
  CODE("status", "ABORTED", IPK_STATUS_ABORTED);

  /* Memory layouts, byte offsets of each field's first byte */
  CODE("desc", "OPCODE", IPK_DESC_OPCODE);
  CODE("desc", "CURVE", IPK_DESC_CURVE);
  CODE("desc", "KEY_IN_SLOT", IPK_DESC_FLAGS);
  CODE("desc", "SLOT", IPK_DESC_SLOT);
  CODE("desc", "DIGEST_BITS", IPK_DESC_DIGEST_BITS);
  CODE("desc", "TAG", IPK_DESC_TAG);
  CODE("desc", "OPERAND_ADDR", IPK_DESC_OPERAND_ADDR);
  CODE("desc", "RESULT_ADDR", IPK_DESC_RESULT_ADDR);
  CODE("desc", "CURVE_ADDR", IPK_DESC_CURVE_ADDR);
  CODE("desc", "size", sizeof(ipk_desc_t));
  CODE("desc", "struct:TAG", offsetof(ipk_desc_t, tag));
  CODE("desc", "struct:OPERAND_ADDR", offsetof(ipk_desc_t, operand_addr));
  CODE("desc", "struct:RESULT_ADDR", offsetof(ipk_desc_t, result_addr));
  CODE("desc", "struct:CURVE_ADDR", offsetof(ipk_desc_t, curve_addr));
  CODE("desc", "struct:DIGEST_BITS", offsetof(ipk_desc_t, digest_bits));
  CODE("cpl", "TAG", IPK_CPL_TAG);
  CODE("cpl", "INDEX", IPK_CPL_INDEX);
  CODE("cpl", "STATUS", IPK_CPL_STATUS);
  CODE("cpl", "PHASE", IPK_CPL_PHASE_BYTE);
  CODE("cpl", "RESULT_WORDS", IPK_CPL_RESULT_WORDS);
  CODE("cpl", "size", sizeof(ipk_cpl_t));
  CODE("cpl", "struct:INDEX", offsetof(ipk_cpl_t, index));
  CODE("cpl", "struct:STATUS", offsetof(ipk_cpl_t, status));
  CODE("cpl", "struct:RESULT_WORDS", offsetof(ipk_cpl_t, result_words));
  FIELD(DESC_FLAGS, KEY_IN_SLOT, IPK_DESC_FLAG_KEY_IN_SLOT);
  FIELD(DESC_FLAGS, USAGE_SIGN, IPK_DESC_FLAG_USAGE_SIGN);
  FIELD(DESC_FLAGS, USAGE_ECDH, IPK_DESC_FLAG_USAGE_ECDH);
  FIELD(DESC_FLAGS, COFACTORED, IPK_DESC_FLAG_COFACTORED);
  FIELD(CPL_BYTE7, PHASE, IPK_CPL_PHASE);
  FIELD(CURVE_HEADER, FIELD, IPK_CURVE_FIELD_MASK);
  FIELD(CURVE_HEADER, PENTA, IPK_CURVE_PENTA);
  FIELD(CURVE_HEADER, WP, IPK_CURVE_WP_MASK);
  FIELD(CURVE_HEADER, WN, IPK_CURVE_WN_MASK);
  FIELD(CURVE_HEADER, M, IPK_CURVE_M_MASK);
  FIELD(CURVE_HEADER, K1, IPK_CURVE_K1_MASK);
  FIELD(CURVE_HEADER, K2, IPK_CURVE_K2_MASK);
  FIELD(CURVE_HEADER, K3, IPK_CURVE_K3_MASK);

  /* Shifts, checked against the lowest bit of their field */
  SHIFT(VERSION, MINOR, IPK_VERSION_MINOR_SHIFT);
  SHIFT(VERSION, MAJOR, IPK_VERSION_MAJOR_SHIFT);
  SHIFT(HWCFG, CORES, IPK_HWCFG_CORES_SHIFT);
  SHIFT(HWCFG, RINGS, IPK_HWCFG_RINGS_SHIFT);
  SHIFT(HWCFG, CONTEXTS, IPK_HWCFG_CONTEXTS_SHIFT);
  SHIFT(HWCFG, SLOTS, IPK_HWCFG_SLOTS_SHIFT);
  SHIFT(STATUS, CORE_BUSY, IPK_STATUS_CORE_BUSY_SHIFT);
  SHIFT(ERR_INFO, STATUS, IPK_ERR_INFO_STATUS_SHIFT);
  SHIFT(ERR_INFO, RING, IPK_ERR_INFO_RING_SHIFT);
  SHIFT(ERR_INFO, INDEX, IPK_ERR_INFO_INDEX_SHIFT);
  SHIFT(KEY_CMD, CMD, IPK_KEY_CMD_CMD_SHIFT);
  SHIFT(KEY_CMD, SLOT, IPK_KEY_CMD_SLOT_SHIFT);
  SHIFT(KEY_META, OWNER, IPK_KEY_META_OWNER_SHIFT);
  SHIFT(KEY_META, CURVE, IPK_KEY_META_CURVE_SHIFT);
  SHIFT(KEY_META, GEN, IPK_KEY_META_GEN_SHIFT);
  SHIFT(RING_CFG, SIZE, IPK_RING_CFG_SIZE_SHIFT);
  SHIFT(RING_CFG, CONTEXT, IPK_RING_CFG_CONTEXT_SHIFT);
  SHIFT(RING_CFG, PRIORITY, IPK_RING_CFG_PRIORITY_SHIFT);
  SHIFT(RING_CFG, WEIGHT, IPK_RING_CFG_WEIGHT_SHIFT);
  SHIFT(RING_STATE, ERR_CAUSE, IPK_RING_STATE_CAUSE_SHIFT);
  SHIFT(CURVE_HEADER, FIELD, IPK_CURVE_FIELD_SHIFT);
  SHIFT(CURVE_HEADER, WP, IPK_CURVE_WP_SHIFT);
  SHIFT(CURVE_HEADER, WN, IPK_CURVE_WN_SHIFT);
  SHIFT(CURVE_HEADER, M, IPK_CURVE_M_SHIFT);
  SHIFT(CURVE_HEADER, K1, IPK_CURVE_K1_SHIFT);
  SHIFT(CURVE_HEADER, K2, IPK_CURVE_K2_SHIFT);
  SHIFT(CURVE_HEADER, K3, IPK_CURVE_K3_SHIFT);

  /* Values that the documents give in their text */
  CONST(NUM_CORES);
  CONST(NUM_RINGS);
  CONST(NUM_CONTEXTS);
  CONST(NUM_KEY_SLOTS);
  CONST(MAX_WORDS);
  CONST(KEY_CMD_ZEROIZE_SLOT);
  CONST(KEY_CMD_ZEROIZE_ALL);
  CONST(RING_SIZE_MIN);
  CONST(RING_SIZE_MAX);
  CONST(RING_CAUSE_NONE);
  CONST(RING_CAUSE_WINDOW);
  CONST(RING_CAUSE_CQ_WRITE);
  CONST(FIELD_PRIME);
  CONST(FIELD_BINARY);
  CONST(FIELD_EDWARDS);
  CONST(DESC_BYTES);
  CONST(CPL_BYTES);
  CONST(DESC_SLOT_MASK);
  CONST(DESC_DIGEST_BITS_MAX);
  CONST(DESC_ADDR_MASK);
  CONST(KEY_META_BASE);
  CONST(RING_BASE);
  CONST(CTX_BASE);
  for (unsigned ring = 0; ring < IPK_NUM_RINGS; ring++) {
    printf("irq ring %u 0x%x\n", ring, IPK_IRQ_RING(ring));
  }
  for (unsigned wp = 2; wp <= IPK_MAX_WORDS; wp++) {
    for (unsigned wn = 2; wn <= IPK_MAX_WORDS; wn++) {
      printf("table prime %u,%u 0x%x\n", wp, wn, IPK_CURVE_TABLE_WORDS_PRIME(wp, wn));
      printf("table binary %u,%u 0x%x\n", wp, wn, IPK_CURVE_TABLE_WORDS_BINARY(wp, wn));
      printf("table edwards %u,%u 0x%x\n", wp, wn, IPK_CURVE_TABLE_WORDS_EDWARDS(wp, wn));
    }
  }

  /* Operand and result block lengths for every word count */
  for (unsigned wp = 2; wp <= IPK_MAX_WORDS; wp++) {
    for (unsigned wn = 2; wn <= IPK_MAX_WORDS; wn++) {
      for (unsigned wd = 1; wd <= IPK_MAX_WORDS; wd++) {
        for (unsigned slot = 0; slot <= 1; slot++) {
          printf("block ECDSA_SIGN.operand %u,%u,%u,%u 0x%x\n", wd, wp, wn, slot, IPK_SIGN_OPERAND_WORDS(wd, wn, slot));
          printf("block ECDH.operand %u,%u,%u,%u 0x%x\n", wd, wp, wn, slot, IPK_ECDH_OPERAND_WORDS(wp, wn, slot));
        }
        printf("block ECDSA_VERIFY.operand %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_VERIFY_OPERAND_WORDS(wd, wp, wn));
        printf("block ECDSA_SIGN.result %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_SIGN_RESULT_WORDS(wn));
        printf("block ECDH.result %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_ECDH_RESULT_WORDS(wp));
        printf("block KEY_LOAD.operand %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_KEY_LOAD_OPERAND_WORDS(wn));
        printf("block KEY_LOAD.result %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_POINT_RESULT_WORDS(wp));
        printf("block KEY_GEN.result %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_POINT_RESULT_WORDS(wp));
        printf("block POINT_MUL.operand %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_POINT_MUL_OPERAND_WORDS(wp, wn));
        printf("block POINT_MUL.result %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_POINT_RESULT_WORDS(wp));
        printf("block EDDSA_VERIFY.operand %u,%u,%u,0 0x%x\n", wd, wp, wn, IPK_EDDSA_VERIFY_OPERAND_WORDS(wp, wn));
      }
    }
  }
  for (unsigned bits = 1; bits <= IPK_DESC_DIGEST_BITS_MAX; bits++) {
    printf("digest words %u 0x%x\n", bits, IPK_DIGEST_WORDS(bits));
  }
  return 0;
}
