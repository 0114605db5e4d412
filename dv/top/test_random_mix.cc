// Random job mixes over all sixteen rings and two contexts, checked against the model
#include "bench.h"

namespace ipk {

int test_random_mix(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  bench.h.reset();
  bench.standard_setup(2, 16);
  Random& random = bench.random;
  int total = options.jobs ? options.jobs : 48;

  // Random priorities and weights while the rings are idle
  for (int ring = 0; ring < 16; ++ring) {
    RingConfig config = bench.engine.ring_config(ring);
    config.priority = static_cast<int>(random.below(2));
    config.weight = 1 + static_cast<int>(random.below(4));
    bench.engine.enable_ring(ring, false);
    bench.engine.configure_ring(ring, config);
    bench.engine.enable_ring(ring);
  }

  // A loaded copy of a binary curve for a share of the verifications, and loaded prime and
  // binary curves for every other operation
  const Curve loaded = Curve::named("sect233k1");
  std::vector<uint64_t> table = encode_curve_table(loaded, loaded.field_words(), loaded.order_words());
  uint64_t table_at[2];
  for (int c = 0; c < 2; ++c) {
    table_at[c] = bench.engine.allocate(c, table.size());
    bench.h.memory.put(table_at[c], table);
  }
  const Curve extra[2] = {Curve::named("secp384r1"), Curve::named("sect163k1")};
  uint64_t extra_at[2][2];
  for (int e = 0; e < 2; ++e) {
    for (int c = 0; c < 2; ++c) extra_at[e][c] = bench.place_table(c, extra[e]);
  }

  const uint8_t curves[] = {kCurveP256, kCurveP224, kCurveB233, kCurveB283};
  for (int i = 0; i < total; ++i) {
    // A ring holds at most E - 1 descriptors
    int ring = static_cast<int>(random.below(16));
    while (bench.engine.pending(ring) + 1 >= bench.engine.entries(ring)) ring = (ring + 1) % 16;
    int context = ring % 2;
    uint8_t id = curves[random.below(4)];
    const Curve& curve = bench.curve(id);
    Descriptor d;
    switch (random.below(11)) {
      case 0:
      case 1: {
        auto c = bench.signed_case(id);
        Bn s = random.chance(0.3) ? bn_mod(bn_add(c.signature.s, Bn(1)), curve.order()) : c.signature.s;
        d = bench.verify(context, id, c.digest, c.bits, c.signature.r, s, c.q);
        break;
      }
      case 2: {
        Affine p = curve.mul_generator(random.nonzero_below(curve.order()));
        Bn k = random.chance(0.2) ? random.bits(40) : random.nonzero_below(curve.order());
        d = bench.point_mul(context, id, p, k);
        break;
      }
      case 3: {
        Affine peer = curve.mul_generator(random.nonzero_below(curve.order()));
        d = bench.ecdh(context, id, peer, random.nonzero_below(curve.order()));
        break;
      }
      case 4: {
        int bits = bench.digest_bits(id);
        d = bench.sign(context, id, random.bits(bits), bits, random.nonzero_below(curve.order()));
        break;
      }
      case 5: {
        // Loaded-curve verification of an OpenSSL signature
        Bn key = random.nonzero_below(loaded.order());
        int bits = ((loaded.order_bits() + 7) / 8) * 8;
        Bn digest = random.bits(bits);
        Signature signature = openssl_sign(loaded, key, random.nonzero_below(loaded.order()), digest, bits);
        int wd = (bits + 63) / 64;
        int wp = loaded.field_words();
        int wn = loaded.order_words();
        uint64_t at = bench.engine.allocate(context, wd + 2 * wn + 2 * wp);
        Affine q = loaded.mul_generator(key);
        bench.put_wide(at, digest, wd);
        bench.put_wide(at + 8 * wd, signature.r, wn);
        bench.put_wide(at + 8 * (wd + wn), signature.s, wn);
        bench.put_wide(at + 8 * (wd + 2 * wn), q.x, wp);
        bench.put_wide(at + 8 * (wd + 2 * wn + wp), q.y, wp);
        d.opcode = IPK_OP_ECDSA_VERIFY;
        d.curve = kCurveLoaded;
        d.curve_addr = table_at[context];
        d.digest_bits = static_cast<uint16_t>(bits);
        d.operand_addr = at;
        d.tag = bench.next_tag++;
        break;
      }
      case 6:
        d = bench.nop();
        break;
      case 8: {
        // Loaded prime or binary curve: point multiplication, ECDH or signing with a memory key
        const Curve& other = extra[random.below(2)];
        uint64_t at = extra_at[&other - extra][context];
        Bn key = random.nonzero_below(other.order());
        Affine p = other.mul_generator(random.nonzero_below(other.order()));
        int bits = ((other.order_bits() + 7) / 8) * 8;
        uint32_t pick = random.below(3);
        d = pick == 0   ? bench.point_mul_loaded(context, other, at, p, key)
            : pick == 1 ? bench.ecdh_loaded(context, other, at, p, key)
                        : bench.sign_loaded(context, other, at, random.bits(bits), bits, key);
        break;
      }
      case 9: {
        // Loaded verification on the prime curve
        const Curve& other = extra[0];
        Bn key = random.nonzero_below(other.order());
        int bits = 384;
        Bn digest = random.bits(bits);
        Signature signature = openssl_sign(other, key, random.nonzero_below(other.order()), digest, bits);
        d = bench.verify_loaded(context, other, extra_at[0][context], digest, bits, signature.r, signature.s,
                                other.mul_generator(key));
        break;
      }
      case 10: {
        // Key load then a signature with the slot, in one ring so dispatch keeps their order.
        // Each ring has its own slot, so rings never race on one.
        int slot = ring * 2;
        Bn key = random.nonzero_below(curve.order());
        bench.engine.submit(ring, bench.key_load(context, id, slot, key, IPK_DESC_FLAG_USAGE_SIGN));
        bench.engine.slots[slot].q = curve.mul_generator(key);
        bench.engine.slots[slot].q_known = true;
        int bits = bench.digest_bits(id);
        d = bench.sign(context, id, random.bits(bits), bits, Bn(0), slot);
        break;
      }
      default: {
        // A descriptor fault or a scalar fault, both cheap
        auto c = bench.signed_case(id);
        d = bench.verify(context, id, c.digest, c.bits, c.signature.r, c.signature.s, c.q);
        if (random.chance(0.5)) {
          d.reserved_words[0] = 1;
        } else {
          d = bench.point_mul(context, id, c.q, curve.order());
        }
        break;
      }
    }
    bench.engine.submit(ring, d);
  }
  for (int ring = 0; ring < 16; ++ring) bench.engine.doorbell(ring);

  uint32_t busy = 0;
  bench.wait_all_busy(8000000, busy);
  bench.h.checker.check(busy == 0xf, "all four cores seen busy");

  // Quiet engine at the end
  bench.h.idle(64);
  uint32_t status = bench.h.read(IPK_STATUS);
  bench.h.checker.check(status & IPK_STATUS_IDLE, "STATUS.IDLE after the mix");
  for (int ring = 0; ring < 16; ++ring) {
    uint32_t head = bench.h.read(IPK_RING(ring) + IPK_RING_HEAD);
    uint32_t state = bench.h.read(IPK_RING(ring) + IPK_RING_STATE);
    bench.h.checker.check(head == bench.engine.software_tail(ring), "ring " + std::to_string(ring) + ": RING_HEAD reached RING_TAIL");
    bench.h.checker.check((state & (IPK_RING_STATE_BUSY | IPK_RING_STATE_ERROR)) == 0,
                          "ring " + std::to_string(ring) + ": not busy and no error");
  }
  return bench.finish();
}

}  // namespace ipk
