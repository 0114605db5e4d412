/* Curve ROM generator: curve_rom OUTPUT.sv, parameters from OpenSSL's built-in curves and, for
   edwards25519, from its defining formulas */
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/objects.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_WORDS 9

/* A curve without an OpenSSL name is a twisted Edwards curve built by edwards25519() */
struct rom_curve {
  const char *id;
  const char *name;
};

static const struct rom_curve curves[] = {
    {"CurveP256", "prime256v1"}, {"CurveP224", "secp224r1"}, {"CurveB233", "sect233r1"},
    {"CurveB283", "sect283r1"},  {"CurveEd25519", NULL},
};

enum { ItemCount = 18 };

static const char *item_names[ItemCount] = {
    "CurveItemP",      "CurveItemN",      "CurveItemA",      "CurveItemB",
    "CurveItemGx",     "CurveItemGy",     "CurveItemCofactor", "CurveItemOneP",
    "CurveItemR2P",    "CurveItemR2N",    "CurveItemAMont",  "CurveItemBMont",
    "CurveItemB3Mont", "CurveItemGxMont", "CurveItemGyMont", "CurveItemPInv",
    "CurveItemNInv",   "CurveItemOneN",
};

static void fail(const char *what) {
  fprintf(stderr, "curve_rom: %s\n", what);
  exit(1);
}

static BIGNUM *fresh(void) {
  BIGNUM *value = BN_new();
  if (!value) fail("out of memory");
  return value;
}

/* R mod m for R = 2^(64 words) */
static BIGNUM *power_mod(int words, const BIGNUM *m, BN_CTX *ctx) {
  BIGNUM *r = fresh();
  BN_zero(r);
  BN_set_bit(r, 64 * words);
  BN_mod(r, r, m, ctx);
  return r;
}

static BIGNUM *mont(const BIGNUM *x, const BIGNUM *r, const BIGNUM *m, BN_CTX *ctx) {
  BIGNUM *out = fresh();
  BN_mod_mul(out, x, r, m, ctx);
  return out;
}

/* -m^-1 mod 2^64 */
static BIGNUM *neg_inverse(const BIGNUM *m, BN_CTX *ctx) {
  BIGNUM *base = fresh();
  BIGNUM *out = fresh();
  BN_zero(base);
  BN_set_bit(base, 64);
  if (!BN_mod_inverse(out, m, base, ctx)) fail("modulus not invertible mod 2^64");
  BN_sub(out, base, out);
  BN_free(base);
  return out;
}

/* edwards25519 of RFC 8032, section 5.1: p = 2^255 - 19, a = -1, d = -121665 / 121666,
   the base point with y = 4 / 5 and x even, n = 2^252 + 27742317777372353535851937790883648493
   and h = 8 */
static void edwards25519(BIGNUM *p, BIGNUM *a, BIGNUM *d, BIGNUM *gx, BIGNUM *gy, BIGNUM *n,
                         BIGNUM *h, BN_CTX *ctx) {
  BIGNUM *t = fresh();
  BIGNUM *u = fresh();
  BIGNUM *one = fresh();
  BN_one(one);

  BN_zero(p);
  BN_set_bit(p, 255);
  BN_sub_word(p, 19);
  BN_sub(a, p, one);

  BN_set_word(t, 121666);
  if (!BN_mod_inverse(t, t, p, ctx)) fail("121666 not invertible");
  BN_set_word(u, 121665);
  BN_mod_mul(d, u, t, p, ctx);
  BN_sub(d, p, d);

  BN_set_word(t, 5);
  if (!BN_mod_inverse(t, t, p, ctx)) fail("5 not invertible");
  BN_set_word(u, 4);
  BN_mod_mul(gy, u, t, p, ctx);

  /* x^2 = (y^2 - 1) / (d y^2 + 1) on a x^2 + y^2 = 1 + d x^2 y^2 with a = -1 */
  BN_mod_sqr(t, gy, p, ctx);
  BN_mod_mul(u, d, t, p, ctx);
  BN_mod_add(u, u, one, p, ctx);
  BN_mod_sub(t, t, one, p, ctx);
  if (!BN_mod_inverse(u, u, p, ctx)) fail("d y^2 + 1 not invertible");
  BN_mod_mul(t, t, u, p, ctx);
  if (!BN_mod_sqrt(gx, t, p, ctx)) fail("no x for the base point");
  BN_mod_sqr(u, gx, p, ctx);
  if (BN_cmp(u, t) != 0) fail("square root check failed");
  if (BN_is_odd(gx)) BN_sub(gx, p, gx);

  BN_zero(n);
  BN_set_bit(n, 252);
  if (!BN_dec2bn(&t, "27742317777372353535851937790883648493")) fail("bad order constant");
  BN_add(n, n, t);
  BN_set_word(h, 8);

  BN_free(t);
  BN_free(u);
  BN_free(one);
}

static void emit_words(FILE *out, const char *curve, const char *item, const BIGNUM *value) {
  unsigned char bytes[MAX_WORDS * 8];
  if (!value) return;
  if (BN_num_bytes(value) > (int)sizeof bytes) fail("value wider than nine words");
  BN_bn2lebinpad(value, bytes, sizeof bytes);
  for (int w = 0; w < MAX_WORDS; w++) {
    unsigned long long word = 0;
    for (int b = 7; b >= 0; b--) word = word << 8 | bytes[8 * w + b];
    if (word) {
      fprintf(out, "      {%s, %s, 4'd%d}: word_o = 64'h%016llx;\n", curve, item, w, word);
    }
  }
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: curve_rom OUTPUT.sv\n");
    return 2;
  }
  FILE *out = fopen(argv[1], "w");
  if (!out) fail("cannot open output");
  BN_CTX *ctx = BN_CTX_new();
  size_t count = sizeof curves / sizeof curves[0];
  char mode_text[count][512];
  BIGNUM *items[count][ItemCount];
  memset(items, 0, sizeof items);

  for (size_t c = 0; c < count; c++) {
    BIGNUM *p = fresh(), *a = fresh(), *b = fresh(), *gx = fresh(), *gy = fresh();
    BIGNUM *n, *h;
    int binary = 0;
    int edwards = curves[c].name == NULL;
    EC_GROUP *group = NULL;
    if (edwards) {
      /* b holds d, as in the table layout */
      n = fresh();
      h = fresh();
      edwards25519(p, a, b, gx, gy, n, h, ctx);
    } else {
      int nid = OBJ_sn2nid(curves[c].name);
      group = nid == NID_undef ? NULL : EC_GROUP_new_by_curve_name(nid);
      if (!group) fail("curve missing from OpenSSL");
      n = BN_dup(EC_GROUP_get0_order(group));
      h = BN_dup(EC_GROUP_get0_cofactor(group));
      if (!EC_GROUP_get_curve(group, p, a, b, ctx)) fail("no curve parameters");
      if (!EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), gx, gy, ctx)) {
        fail("no generator");
      }
      binary = EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field;
    }
    int words_n = (BN_num_bits(n) + 63) / 64;
    int words_p;
    int m = 0, k1 = 0, k2 = 0, k3 = 0, penta = 0;
    BIGNUM **item = items[c];

    if (binary) {
      int terms[6];
      int used = BN_GF2m_poly2arr(p, terms, 6);
      if (used == 4) {
        m = terms[0];
        k3 = terms[1];
      } else if (used == 6) {
        m = terms[0];
        k3 = terms[1];
        k2 = terms[2];
        k1 = terms[3];
        penta = 1;
      } else {
        fail("polynomial is neither a trinomial nor a pentanomial");
      }
      words_p = (m + 63) / 64;
      if (m - k3 < 64 || 3 * (m - k3) < m - 1) fail("ROM polynomial outside the fast reduction path");
    } else {
      words_p = (BN_num_bits(p) + 63) / 64;
    }

    item[0] = p;
    item[1] = n;
    item[2] = a;
    item[3] = b;
    item[4] = gx;
    item[5] = gy;
    item[6] = h;
    BIGNUM *rn = power_mod(words_n, n, ctx);
    item[9] = mont(rn, rn, n, ctx);
    item[16] = neg_inverse(n, ctx);
    item[17] = rn;
    if (!binary) {
      /* Register r3 holds 3 b R on a short-Weierstrass curve and 2 d R on an Edwards curve */
      BIGNUM *rp = power_mod(words_p, p, ctx);
      BIGNUM *three = fresh();
      BIGNUM *b3 = fresh();
      BN_set_word(three, edwards ? 2 : 3);
      BN_mod_mul(b3, b, three, p, ctx);
      item[7] = rp;
      item[8] = mont(rp, rp, p, ctx);
      item[10] = mont(a, rp, p, ctx);
      item[11] = mont(b, rp, p, ctx);
      item[12] = mont(b3, rp, p, ctx);
      item[13] = mont(gx, rp, p, ctx);
      item[14] = mont(gy, rp, p, ctx);
      item[15] = neg_inverse(p, ctx);
      BN_free(three);
      BN_free(b3);
    } else {
      /* The fast path multiplies without a Montgomery factor, so the field forms are plain */
      item[7] = fresh();
      item[8] = fresh();
      BN_one(item[7]);
      BN_one(item[8]);
      item[10] = BN_dup(a);
      item[11] = BN_dup(b);
      item[13] = BN_dup(gx);
      item[14] = BN_dup(gy);
    }

    unsigned long long field = edwards ? 2 : binary;
    unsigned long long header = field | (unsigned long long)penta << 4 |
                                (unsigned long long)words_p << 8 |
                                (unsigned long long)words_n << 12 |
                                (unsigned long long)m << 16 | (unsigned long long)k1 << 28 |
                                (unsigned long long)k2 << 40 | (unsigned long long)k3 << 52;
    snprintf(mode_text[c], sizeof mode_text[c],
             "      %s: begin\n"
             "        mode_o.field_mode = %s;\n"
             "        mode_o.words_p = 4'd%d;\n"
             "        mode_o.words_n = 4'd%d;\n"
             "        mode_o.m = 10'd%d;\n"
             "        mode_o.k1 = 10'd%d;\n"
             "        mode_o.k2 = 10'd%d;\n"
             "        mode_o.k3 = 10'd%d;\n"
             "        mode_o.pentanomial = 1'b%d;\n"
             "        mode_o.edwards = 1'b%d;\n"
             "        header_o = 64'h%016llx;\n"
             "      end\n",
             curves[c].id, binary ? "FieldBinaryFast" : "FieldPrime", words_p, words_n, m, k1,
             k2, k3, penta, edwards, header);
    EC_GROUP_free(group);
  }

  fprintf(out,
          "// Generated by scripts/curve_rom.c from OpenSSL and the edwards25519 formulas, "
          "do not edit\n");
  fprintf(out, "module ipk_curve_rom\n  import ipk_pkg::*;\n(\n");
  fprintf(out, "    input  curve_id_e   curve_i,\n");
  fprintf(out, "    input  curve_item_e item_i,\n");
  fprintf(out, "    input  word_count_t word_i,\n");
  fprintf(out, "    output word_t       word_o,\n");
  fprintf(out, "    output curve_mode_t mode_o,\n");
  fprintf(out, "    output word_t       header_o,\n");
  fprintf(out, "    output logic        valid_o\n");
  fprintf(out, ");\n\n");
  fprintf(out, "  always_comb begin\n");
  fprintf(out, "    valid_o = 1'b1;\n");
  fprintf(out, "    mode_o = '0;\n");
  fprintf(out, "    header_o = '0;\n");
  fprintf(out, "    unique case (curve_i)\n");
  for (size_t c = 0; c < count; c++) fputs(mode_text[c], out);
  fprintf(out, "      default: valid_o = 1'b0;\n");
  fprintf(out, "    endcase\n");
  fprintf(out, "  end\n\n");
  fprintf(out, "  always_comb begin\n");
  fprintf(out, "    word_o = '0;\n");
  fprintf(out, "    unique case ({curve_i, item_i, word_i})\n");
  for (size_t c = 0; c < count; c++) {
    for (int i = 0; i < ItemCount; i++) emit_words(out, curves[c].id, item_names[i], items[c][i]);
  }
  fprintf(out, "      default: word_o = '0;\n");
  fprintf(out, "    endcase\n");
  fprintf(out, "  end\n\n");
  fprintf(out, "endmodule\n");

  for (size_t c = 0; c < count; c++) {
    for (int i = 0; i < ItemCount; i++) BN_free(items[c][i]);
  }
  BN_CTX_free(ctx);
  if (fclose(out) != 0) fail("write failed");
  return 0;
}
