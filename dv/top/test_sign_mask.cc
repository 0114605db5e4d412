// The multiplier's operand port inside every core during signing: r never meets an unmasked d
#include <cstring>
#include <string>
#include <vector>

#include "bench.h"
#include "operand_watch.h"

namespace ipk {

namespace {

// The low words of an operand against a value; words above the modulus are ignored by the unit
bool same(const Words& operand, const Words& value) {
  if (operand.size() < value.size()) return false;
  for (size_t i = 0; i < value.size(); ++i) {
    if (operand[i] != value[i]) return false;
  }
  return true;
}

struct Forms {
  Words plain;
  Words montgomery;
  bool match(const Words& operand) const { return same(operand, plain) || same(operand, montgomery); }
};

Forms forms(const Bn& value, const Curve& curve) {
  int wn = curve.order_words();
  return {value.words(wn), montgomery_form(value, curve.order(), wn).words(wn)};
}

}  // namespace

int test_sign_mask(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;

  OperandWatch watch;
  std::string why;
  bool attached = watch.attach(h.context(), why);
  checker.check(attached, "operand watch attached " + why);
  checker.check(watch.ports() == 4, "one multiplier request port in each of the four cores (" +
                                        std::to_string(watch.ports()) + " found)");
  h.after_edge.push_back([&](const Top&, uint64_t) { watch.sample(); });

  h.reset();
  bench.standard_setup(2, 2);

  // Signers with known keys: memory keys on every ROM curve and a loaded slot on P-256
  struct Signer {
    int job;
    uint8_t curve;
    Bn d;
  };
  std::vector<Signer> signers;
  for (uint8_t id : {uint8_t(kCurveP256), uint8_t(kCurveP224), uint8_t(kCurveB233), uint8_t(kCurveB283)}) {
    const Curve& curve = bench.curve(id);
    Bn d = bench.random.nonzero_below(curve.order());
    int bits = bench.digest_bits(id);
    signers.push_back({engine.submit(0, bench.sign(0, id, bench.random.bits(bits), bits, d)), id, d});
  }
  const Curve& p256 = bench.curve(kCurveP256);
  Bn slot_key = bench.random.nonzero_below(p256.order());
  engine.submit(1, bench.key_load(1, kCurveP256, 8, slot_key, IPK_DESC_FLAG_USAGE_SIGN));
  signers.push_back({engine.submit(1, bench.sign(1, kCurveP256, bench.random.bits(256), 256, Bn(0), 8)), kCurveP256, slot_key});

  // A verification shows that the watch sees r where the specification puts it, in u2 = r w
  auto c = bench.signed_case(kCurveP256);
  engine.submit(1, bench.verify(1, kCurveP256, c.digest, c.bits, c.signature.r, c.signature.s, c.q));

  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(4000000, 512);
  std::printf("     %llu operand beats, %zu products watched\n", static_cast<unsigned long long>(watch.beats()),
              watch.products().size());

  Forms verify_r = forms(c.signature.r, p256);
  bool control = false;
  for (const Product& product : watch.products()) {
    control |= product.order && (verify_r.match(product.a) || verify_r.match(product.b));
  }
  checker.check(control, "the verification's r is seen as a mod-n operand");

  for (const Signer& signer : signers) {
    const JobEntry& job = engine.jobs[signer.job];
    const Curve& curve = bench.curve(signer.curve);
    std::string tag = curve.name() + " signer " + std::to_string(signer.job);
    if (!checker.check(job.done && job.record.status == IPK_STATUS_OK, tag + ": signature returned")) continue;
    int wn = curve.order_words();
    Bn r = Bn::from_words(h.memory.get(job.descriptor.result_addr, wn));
    Forms r_forms = forms(r, curve);
    Forms d_forms = forms(signer.d, curve);
    int with_r = 0;
    int with_d = 0;
    int unmasked = 0;
    for (const Product& product : watch.products()) {
      bool a_r = r_forms.match(product.a);
      bool b_r = r_forms.match(product.b);
      bool a_d = d_forms.match(product.a);
      bool b_d = d_forms.match(product.b);
      with_r += product.order && (a_r || b_r);
      with_d += a_d || b_d;
      unmasked += (a_r && b_d) || (a_d && b_r);
    }
    std::printf("     %s: %d products with r, %d with d\n", tag.c_str(), with_r, with_d);
    checker.check(with_r > 0, tag + ": r seen as a mod-n operand, so the watch covers the step");
    checker.check(unmasked == 0, tag + ": no product of r and unmasked d (" + std::to_string(unmasked) + " found)");
  }
  return bench.finish();
}

}  // namespace ipk
