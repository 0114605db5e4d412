// Readers of a slot staged behind a key generation whose write of Q fails after its commit
#include <string>
#include <vector>

#include "bench.h"
#include "slot_watch.h"

namespace ipk {

namespace {

constexpr uint8_t kCurve = kCurveB233;
constexpr uint8_t kUsage = IPK_DESC_FLAG_USAGE_SIGN | IPK_DESC_FLAG_USAGE_ECDH;
constexpr uint8_t kSlverr = 2;
constexpr int kFirstSlot = 6;

// Busy spans of ipk_proto in each core, end 0 while a span is open
struct BusySpan {
  int core;
  uint64_t start;
  uint64_t end;
};

class SpanWatch {
 public:
  SpanWatch(Harness<Top>& h, const ModelAccess& access) {
    for (int core = 0; core < kCores; ++core) {
      busy_[core] = access.find(core_scope(core, "u_proto"), "busy_o");
      h.checker.check(bool(busy_[core]), "core " + std::to_string(core) + ": busy_o of ipk_proto is public");
    }
    h.after_edge.push_back([this](const Top&, uint64_t cycle) {
      for (int core = 0; core < kCores; ++core) {
        bool now = busy_[core] && busy_[core].bit(0, 0);
        if (now && open_[core] < 0) {
          open_[core] = static_cast<int>(spans.size());
          spans.push_back({core, cycle, 0});
        }
        if (!now && open_[core] >= 0) {
          spans[open_[core]].end = cycle;
          open_[core] = -1;
        }
      }
    });
  }

  std::vector<BusySpan> spans;

 private:
  ModelVariable busy_[kCores];
  int open_[kCores] = {-1, -1, -1, -1};
};

struct Case {
  uint8_t reader;
  bool other_ring;
  bool q_fails;
  bool slow_response;
  const char* name;
};

// A slow write response holds the writer between its commit and its end for longer than the
// reader needs to read the key at its start
constexpr uint32_t kSlowResponse = 600;

const Case kCases[] = {
    {IPK_OP_ECDH, false, true, false, "ECDH behind KEY_GEN in ring 0, Q write SLVERR"},
    {IPK_OP_ECDSA_SIGN, false, true, false, "ECDSA_SIGN behind KEY_GEN in ring 0, Q write SLVERR"},
    {IPK_OP_ECDH, true, true, false, "ECDH in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR"},
    {IPK_OP_ECDSA_SIGN, true, true, false, "ECDSA_SIGN in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR"},
    {IPK_OP_ECDH, false, true, true, "ECDH behind KEY_GEN in ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_ECDSA_SIGN, false, true, true, "ECDSA_SIGN behind KEY_GEN in ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_ECDH, true, true, true, "ECDH in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_ECDSA_SIGN, true, true, true,
     "ECDSA_SIGN in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_ECDH, false, false, false, "control: ECDH behind KEY_GEN in ring 0"},
    {IPK_OP_ECDSA_SIGN, false, false, false, "control: ECDSA_SIGN behind KEY_GEN in ring 0"},
    {IPK_OP_ECDH, true, false, false, "control: ECDH in ring 1 while KEY_GEN runs from ring 0"},
    {IPK_OP_ECDSA_SIGN, true, false, false, "control: ECDSA_SIGN in ring 1 while KEY_GEN runs from ring 0"},
    {IPK_OP_ECDH, false, false, true, "control: ECDH behind KEY_GEN in ring 0, Q write answered after 600 cycles"},
    {IPK_OP_ECDH, true, false, true, "control: ECDH in ring 1 while KEY_GEN runs from ring 0, Q write answered after 600 cycles"},
};

std::string relative(uint64_t cycle, uint64_t origin) {
  if (!cycle) return "none";
  int64_t offset = int64_t(cycle) - int64_t(origin);
  return std::to_string(cycle) + " (commit" + (offset < 0 ? "" : "+") + std::to_string(offset) + ")";
}

class WindowBench {
 public:
  WindowBench(int argc, char** argv, uint64_t seed)
      : bench(argc, argv, seed), h(bench.h), engine(bench.engine), access(h.context()), slots(h, access),
        spans(h, access) {}

  TopBench bench;
  Harness<Top>& h;
  Engine<Top>& engine;
  ModelAccess access;
  SlotWatch slots;
  SpanWatch spans;

  // First read burst accepted from a cycle on that covers an address
  uint64_t first_read(uint64_t address, uint64_t from) const {
    for (const ReadBurst& burst : h.bus.reads) {
      if (burst.accept_cycle >= from && burst.address <= address && address < burst.address + 8 * burst.beats) {
        return burst.accept_cycle;
      }
    }
    return 0;
  }

  void run(const Case& c, int slot);
};

void WindowBench::run(const Case& c, int slot) {
  Checker& checker = h.checker;
  const Curve& curve = bench.curve(kCurve);
  int wp = bench.words_p(kCurve);
  int wn = bench.words_n(kCurve);
  int bits = bench.digest_bits(kCurve);
  std::string what = c.name;
  std::printf("  %s, slot %d\n", c.name, slot);
  uint64_t from = h.cycle();
  size_t first_span = spans.spans.size();

  // Writer, then the reader with the slot, both predicted by the model in that order
  Descriptor writer = bench.key_gen(0, kCurve, slot, kUsage);
  uint64_t q_words = 2 * uint64_t(wp);
  if (c.q_fails) h.memory.add_error({writer.result_addr, writer.result_addr + 8 * q_words, kSlverr, false, true});
  int writer_job = engine.submit(0, writer);

  int ring = c.other_ring ? 1 : 0;
  Bn t = bench.random.nonzero_below(curve.order());
  Affine peer = curve.mul_generator(t);
  engine.peer_logs[peer.x.hex()] = t;
  Bn digest = bench.random.bits(bits);
  Descriptor reader = c.reader == IPK_OP_ECDH ? bench.ecdh(0, kCurve, peer, Bn(0), slot)
                                              : bench.sign(0, kCurve, digest, bits, Bn(0), slot);
  int reader_job = engine.submit(ring, reader);

  Status writer_expected = c.q_fails ? Status::kBusError : Status::kOk;
  Status reader_expected = c.q_fails ? Status::kKeyPolicy : Status::kOk;
  checker.check(engine.jobs[writer_job].prediction.status == writer_expected,
                what + ": model predicts " + status_name(writer_expected) + " for the KEY_GEN");
  checker.check(engine.jobs[reader_job].prediction.status == reader_expected,
                what + ": model predicts " + status_name(reader_expected) + " for the reader");

  if (c.slow_response) {
    h.bus.timing.write_latency_min = kSlowResponse;
    h.bus.timing.write_latency_max = kSlowResponse;
  }

  // The second ring is rung once the writer holds the slot, so its reader comes to dispatch after it
  engine.doorbell(0);
  if (c.other_ring) {
    h.wait_until([&] { return !slots.since(slot, from).empty(); }, 100000, what + ": slot PENDING for the KEY_GEN");
    engine.doorbell(1);
  }
  engine.wait_all(400000, 64);

  // One record per descriptor: nothing more arrives later
  h.idle(2000);
  int extra = engine.collect(0) + engine.collect(1);
  checker.check(extra == 0, what + ": no record beyond one per descriptor (" + std::to_string(extra) + " more)");
  if (c.q_fails) h.memory.clear_errors();
  h.bus.timing = MemoryTiming();

  const JobEntry& w = engine.jobs[writer_job];
  const JobEntry& r = engine.jobs[reader_job];

  // Slot history from the writer's reservation
  std::vector<SlotChange> history = slots.since(slot, from);
  uint64_t pending = 0;
  uint64_t commit = 0;
  uint64_t wipe = 0;
  std::string trail;
  uint8_t gen = history.empty() ? 0 : history[0].after.gen;
  for (const SlotChange& change : history) {
    if (change.after.pending && !pending) pending = change.cycle;
    if (change.after.valid && !commit) commit = change.cycle;
    if (commit && !change.after.valid && !change.after.pending && !wipe) wipe = change.cycle;
    trail += " " + std::to_string(change.cycle) + (change.after.valid ? " VALID" : "") +
             (change.after.pending ? " PENDING" : "") + (!change.after.valid && !change.after.pending ? " empty" : "") +
             " GEN g+" + std::to_string(uint8_t(change.after.gen - gen));
  }
  checker.note(what + ": slot went" + trail);
  bool path = history.size() == (c.q_fails ? 3u : 2u) && history[0].after.pending && !history[0].after.valid &&
              history[1].after.valid && !history[1].after.pending && history[1].after.gen == uint8_t(gen + 1);
  if (c.q_fails && path) {
    path = !history[2].after.valid && !history[2].after.pending && history[2].after.gen == uint8_t(gen + 2);
  }
  checker.check(path, what + (c.q_fails ? ": slot PENDING, VALID at the commit, then wiped" : ": slot PENDING, then VALID"));

  // Writer's Q bursts and both records
  uint64_t q_accept = 0;
  uint64_t q_response = 0;
  bool q_failed = false;
  for (const WriteBurst& burst : h.bus.writes) {
    if (burst.accept_cycle >= from && burst.address >= writer.result_addr &&
        burst.address < writer.result_addr + 8 * q_words) {
      if (!q_accept) q_accept = burst.accept_cycle;
      q_response = burst.response_cycle;
      q_failed |= burst.failed;
    }
  }
  uint64_t writer_fetch = 0;
  uint64_t writer_record = 0;
  uint64_t reader_fetch = 0;
  uint64_t reader_record = 0;
  engine.job_span(w, writer_fetch, writer_record);
  engine.job_span(r, reader_fetch, reader_record);
  uint64_t reader_operands = first_read(reader.operand_addr, reader_fetch);

  // The writer's span is the first after the doorbell, the reader's the next to start
  const BusySpan* writer_span = nullptr;
  const BusySpan* reader_span = nullptr;
  std::string listed;
  for (size_t i = first_span; i < spans.spans.size(); ++i) {
    const BusySpan& span = spans.spans[i];
    listed += " core " + std::to_string(span.core) + " [" + std::to_string(span.start) + ", " +
              std::to_string(span.end) + ")";
    if (!writer_span) {
      writer_span = &span;
    } else if (!reader_span) {
      reader_span = &span;
    }
  }
  checker.note(what + ": busy spans" + listed);
  checker.note(what + ": KEY_GEN fetched " + relative(writer_fetch, commit) + ", PENDING " + relative(pending, commit) +
               ", core busy until " + relative(writer_span ? writer_span->end : 0, commit) + ", Q burst accepted " +
               relative(q_accept, commit) + " and answered " + relative(q_response, commit) + (q_failed ? " SLVERR" : " OKAY") +
               ", wipe " + relative(wipe, commit) + ", record answered " + relative(writer_record, commit));
  checker.note(what + ": reader fetched " + relative(reader_fetch, commit) + ", operands read " + relative(reader_operands, commit) +
               ", core busy from " + relative(reader_span ? reader_span->start : 0, commit) + " to " +
               relative(reader_span ? reader_span->end : 0, commit) + ", record answered " + relative(reader_record, commit));
  if (reader_span && commit) {
    bool inside = reader_span->start >= commit && (c.q_fails ? reader_span->start < wipe : reader_span->start < q_response);
    checker.note(what + (inside ? ": the reader started on a core inside the window" :
                                  ": the reader did not start on a core between the commit and the writer's end"));
  }

  // The window is reached only if the reader was fetched while the writer ran
  checker.check(w.done && r.done && reader_fetch && commit && reader_fetch < commit,
                what + ": reader fetched before the writer's commit");

  // Outcomes the specification gives
  checker.check(w.done && w.record.status == static_cast<uint8_t>(writer_expected),
                what + ": KEY_GEN ends " + status_name(writer_expected) + " (observed " +
                    status_name(static_cast<Status>(w.record.status)) + ")");
  checker.check(!c.q_fails || q_failed, what + ": the Q burst was answered SLVERR");
  checker.check(r.done && r.record.status == static_cast<uint8_t>(reader_expected),
                what + ": reader ends " + status_name(reader_expected) + " (observed " +
                    status_name(static_cast<Status>(r.record.status)) + ")");

  uint32_t meta = h.read(IPK_KEY_META(slot));
  checker.check(meta == engine.slots[slot].meta(), what + ": KEY_META against the model");
  uint64_t reader_words = engine.result_length(reader);
  std::vector<uint64_t> area = h.memory.get(reader.result_addr, reader_words);
  if (c.q_fails) {
    checker.check((meta & ~IPK_KEY_META_GEN_MASK) == 0, what + ": slot empty afterwards");
    bool untouched = true;
    for (uint64_t word : area) untouched &= word == r.sentinel;
    checker.check(untouched && r.record.result_words == 0, what + ": reader wrote no result");

    // Which key a reader that ended OK used, from the data beats of the refused Q burst
    if (r.record.status == IPK_STATUS_OK && c.reader == IPK_OP_ECDH) {
      Words refused(q_words, 0);
      for (const WriteBeat& beat : h.bus.beats) {
        if (beat.cycle >= from && beat.address >= writer.result_addr && beat.address < writer.result_addr + 8 * q_words) {
          refused[(beat.address - writer.result_addr) / 8] = beat.data;
        }
      }
      Affine q;
      q.x = Bn::from_words(Words(refused.begin(), refused.begin() + wp));
      q.y = Bn::from_words(Words(refused.begin() + wp, refused.end()));
      bool same = curve.on_curve(q) && Bn::from_words(Words(area.begin(), area.end())) == curve.mul(t, q).x;
      checker.note(what + (same ? ": the ECDH result is x(t Q) for the Q of the refused burst, so it used the wiped key"
                                : ": the ECDH result is not x(t Q) for the Q of the refused burst"));
    }
    return;
  }

  // Control: the reader's result against the Q that the KEY_GEN wrote
  checker.check((meta & IPK_KEY_META_VALID) && !(meta & IPK_KEY_META_PENDING), what + ": slot VALID afterwards");
  std::vector<uint64_t> q_area = h.memory.get(writer.result_addr, q_words);
  Affine q;
  q.x = Bn::from_words(Words(q_area.begin(), q_area.begin() + wp));
  q.y = Bn::from_words(Words(q_area.begin() + wp, q_area.end()));
  checker.check(public_key_valid(curve, q), what + ": generated Q lies on the curve with order n");
  if (c.reader == IPK_OP_ECDH) {
    Affine shared = curve.mul(t, q);
    checker.check(!shared.infinity && Bn::from_words(Words(area.begin(), area.end())) == shared.x,
                  what + ": ECDH gives x(t Q) for the peer t G");
  } else {
    Bn sig_r = Bn::from_words(Words(area.begin(), area.begin() + wn));
    Bn sig_s = Bn::from_words(Words(area.begin() + wn, area.end()));
    checker.check(openssl_verify(curve, digest, bits, sig_r, sig_s, q) == 1,
                  what + ": OpenSSL accepts the signature against Q");
  }
}

}  // namespace

// A KEY_GEN whose write of Q gets SLVERR commits its key, then wipes it. A reader of its slot
// that was staged while it ran, in its ring or in another ring of its context, must wait for
// it to end and then finds the slot empty. Each case runs alone on an idle engine, and each
// has a control in which the write of Q succeeds.
int test_key_writer_window(int argc, char** argv, const Options& options) {
  WindowBench wb(argc, argv, options.seed);
  TopBench& bench = wb.bench;
  auto& h = wb.h;
  h.reset();
  bench.standard_setup(1, 2);
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, "reset sweep ends");
  int slot = kFirstSlot;
  for (const Case& c : kCases) wb.run(c, slot++);
  return bench.finish();
}

}  // namespace ipk
