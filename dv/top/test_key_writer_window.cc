// Readers and second writers of a slot staged behind a key generation whose write of Q fails after its commit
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

// A second writer of the slot from the same context, staged behind the KEY_GEN in ring 0 or
// fetched from ring 1 once the KEY_GEN holds the slot
struct WriterCase {
  uint8_t second;
  bool other_ring;
  bool q_fails;
  bool slow_response;
  bool one_core;
  const char* name;
};

const WriterCase kWriterCases[] = {
    {IPK_OP_KEY_LOAD, false, true, false, false, "KEY_LOAD behind KEY_GEN in ring 0, Q write SLVERR"},
    {IPK_OP_KEY_LOAD, false, true, true, false, "KEY_LOAD behind KEY_GEN in ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_KEY_LOAD, true, true, false, false, "KEY_LOAD in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR"},
    {IPK_OP_KEY_LOAD, true, true, true, false,
     "KEY_LOAD in ring 1 while KEY_GEN runs from ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_KEY_GEN, false, true, true, false, "KEY_GEN behind KEY_GEN in ring 0, Q write SLVERR after 600 cycles"},
    {IPK_OP_KEY_LOAD, false, true, true, true,
     "KEY_LOAD behind KEY_GEN in ring 0 on one core, Q write SLVERR after 600 cycles"},
    {IPK_OP_KEY_LOAD, false, false, false, false, "control: KEY_LOAD behind KEY_GEN in ring 0"},
    {IPK_OP_KEY_LOAD, true, false, true, false,
     "control: KEY_LOAD in ring 1 while KEY_GEN runs from ring 0, Q write answered after 600 cycles"},
    {IPK_OP_KEY_GEN, false, false, true, false,
     "control: KEY_GEN behind KEY_GEN in ring 0, Q write answered after 600 cycles"},
    {IPK_OP_KEY_LOAD, false, false, true, true,
     "control: KEY_LOAD behind KEY_GEN in ring 0 on one core, Q write answered after 600 cycles"},
};

// Two writers of one slot in ring 0, then a signature and an ECDH on the slot that the model
// predicts once both records have been read
struct OrderCase {
  uint8_t first;
  uint8_t second;
  const char* name;
};

const OrderCase kOrderCases[] = {
    {IPK_OP_KEY_GEN, IPK_OP_KEY_LOAD, "KEY_LOAD behind KEY_GEN in ring 0, then a signature and an ECDH on the slot"},
    {IPK_OP_KEY_LOAD, IPK_OP_KEY_GEN, "KEY_GEN behind KEY_LOAD in ring 0, then a signature and an ECDH on the slot"},
};

// The second writer gets other usage bits than the first, so KEY_META shows whose reservation it holds
constexpr uint8_t kSecondUsage = IPK_DESC_FLAG_USAGE_ECDH;

// Point multiplications that fill the other cores come from their own ring
constexpr int kBusyRing = 2;
constexpr uint8_t kShortCurve = kCurveB233;
constexpr uint8_t kLongCurve = kCurveP256;

std::string relative(uint64_t cycle, uint64_t origin) {
  if (!cycle) return "none";
  int64_t offset = int64_t(cycle) - int64_t(origin);
  return std::to_string(cycle) + " (commit" + (offset < 0 ? "" : "+") + std::to_string(offset) + ")";
}

// Q of a refused write, from the data beats seen on the bus
Affine refused_q(const AxiMemory<Top>& bus, uint64_t address, uint64_t from, int wp) {
  Words words(2 * wp, 0);
  for (const WriteBeat& beat : bus.beats) {
    if (beat.cycle >= from && beat.address >= address && beat.address < address + 16 * uint64_t(wp)) {
      words[(beat.address - address) / 8] = beat.data;
    }
  }
  Affine q;
  q.x = Bn::from_words(Words(words.begin(), words.begin() + wp));
  q.y = Bn::from_words(Words(words.begin() + wp, words.end()));
  return q;
}

Affine stored_q(const SparseMemory& memory, uint64_t address, int wp) {
  std::vector<uint64_t> words = memory.get(address, 2 * wp);
  Affine q;
  q.x = Bn::from_words(Words(words.begin(), words.begin() + wp));
  q.y = Bn::from_words(Words(words.begin() + wp, words.end()));
  return q;
}

// Slot changes for the log, with GEN counted from gen
std::string slot_trail(const std::vector<SlotChange>& history, uint8_t gen) {
  std::string trail;
  for (const SlotChange& change : history) {
    trail += " " + std::to_string(change.cycle) + (change.after.valid ? " VALID" : "") +
             (change.after.pending ? " PENDING" : "") + (!change.after.valid && !change.after.pending ? " empty" : "") +
             " GEN g+" + std::to_string(uint8_t(change.after.gen - gen));
  }
  return trail;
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
  void open_busy_ring();
  void run_writers(const WriterCase& c, int slot);
  void run_order(const OrderCase& c, int slot);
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
  uint8_t gen = history.empty() ? 0 : history[0].after.gen;
  for (const SlotChange& change : history) {
    if (change.after.pending && !pending) pending = change.cycle;
    if (change.after.valid && !commit) commit = change.cycle;
    if (commit && !change.after.valid && !change.after.pending && !wipe) wipe = change.cycle;
  }
  checker.note(what + ": slot went" + slot_trail(history, gen));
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
      Affine q = refused_q(h.bus, writer.result_addr, from, wp);
      bool same = curve.on_curve(q) && Bn::from_words(Words(area.begin(), area.end())) == curve.mul(t, q).x;
      checker.note(what + (same ? ": the ECDH result is x(t Q) for the Q of the refused burst, so it used the wiped key"
                                : ": the ECDH result is not x(t Q) for the Q of the refused burst"));
    }
    return;
  }

  // Control: the reader's result against the Q that the KEY_GEN wrote
  checker.check((meta & IPK_KEY_META_VALID) && !(meta & IPK_KEY_META_PENDING), what + ": slot VALID afterwards");
  Affine q = stored_q(h.memory, writer.result_addr, wp);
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

void WindowBench::open_busy_ring() {
  RingConfig config;
  config.context = 0;
  config.size_log2 = 6;
  config.base = engine.allocate(0, 8 * (1u << config.size_log2));
  config.cq_base = engine.allocate(0, 2 * (1u << config.size_log2));
  engine.configure_ring(kBusyRing, config);
  engine.enable_ring(kBusyRing);
}

void WindowBench::run_writers(const WriterCase& c, int slot) {
  Checker& checker = h.checker;
  const Curve& curve = bench.curve(kCurve);
  int wp = bench.words_p(kCurve);
  uint64_t q_words = 2 * uint64_t(wp);
  std::string what = c.name;
  const char* second_name = c.second == IPK_OP_KEY_LOAD ? "KEY_LOAD" : "second KEY_GEN";
  std::printf("  %s, slot %d\n", c.name, slot);
  uint64_t from = h.cycle();

  // One core: eight point multiplications from ring 2 take all eight staging banks, one on
  // each core first, because a core with both banks free is preferred, and then one more on
  // each. The first is a short B-233 job, the other three of that round are long P-256 jobs
  // and the second round is short, so the first job's core drains both banks long before the
  // others free one. Both writers are staged after that and find free banks only on that core.
  if (c.one_core) {
    std::vector<int> busy_jobs;
    for (int i = 0; i < 2 * kCores; ++i) {
      uint8_t id = i == 0 || i >= kCores ? kShortCurve : kLongCurve;
      const Curve& busy_curve = bench.curve(id);
      Affine point = busy_curve.mul_generator(bench.random.nonzero_below(busy_curve.order()));
      busy_jobs.push_back(
          engine.submit(kBusyRing, bench.point_mul(0, id, point, bench.random.nonzero_below(busy_curve.order()))));
    }
    engine.doorbell(kBusyRing);
    auto drained = [&] {
      int done = 0;
      for (int job : busy_jobs) done += engine.jobs[job].done;
      return done;
    };
    uint64_t start = h.cycle();
    while (drained() < 2 && h.cycle() - start < 200000) {
      h.idle(256);
      engine.collect(kBusyRing);
    }
    checker.check(drained() == 2 && engine.jobs[busy_jobs[0]].done,
                  what + ": the first B-233 job and one more have ended while the P-256 jobs still run (" +
                      std::to_string(drained()) + " ended)");
  }
  size_t first_span = spans.spans.size();

  // First writer, then the second, predicted by the model in that order
  Descriptor first = bench.key_gen(0, kCurve, slot, kUsage);
  if (c.q_fails) h.memory.add_error({first.result_addr, first.result_addr + 8 * q_words, kSlverr, false, true});
  int first_job = engine.submit(0, first);

  int ring = c.other_ring ? 1 : 0;
  Bn loaded(0);
  Descriptor second;
  if (c.second == IPK_OP_KEY_LOAD) {
    loaded = bench.random.nonzero_below(curve.order());
    second = bench.key_load(0, kCurve, slot, loaded, kSecondUsage);
  } else {
    second = bench.key_gen(0, kCurve, slot, kSecondUsage);
  }
  int second_job = engine.submit(ring, second);

  Status first_expected = c.q_fails ? Status::kBusError : Status::kOk;
  checker.check(engine.jobs[first_job].prediction.status == first_expected,
                what + ": model predicts " + status_name(first_expected) + " for the KEY_GEN");
  checker.check(engine.jobs[second_job].prediction.status == Status::kOk,
                what + ": model predicts OK for the " + second_name);
  uint32_t model_meta = engine.slots[slot].meta();

  if (c.slow_response) {
    h.bus.timing.write_latency_min = kSlowResponse;
    h.bus.timing.write_latency_max = kSlowResponse;
  }

  // The second ring is rung once the KEY_GEN holds the slot
  engine.doorbell(0);
  if (c.other_ring) {
    h.wait_until([&] { return !slots.since(slot, from).empty(); }, 100000, what + ": slot PENDING for the KEY_GEN");
    engine.doorbell(1);
  }
  engine.wait_all(400000, 64);

  // One record per descriptor: nothing more arrives later
  h.idle(2000);
  int extra = engine.collect(0) + engine.collect(1) + engine.collect(kBusyRing);
  checker.check(extra == 0, what + ": no record beyond one per descriptor (" + std::to_string(extra) + " more)");
  if (c.q_fails) h.memory.clear_errors();
  h.bus.timing = MemoryTiming();

  const JobEntry& w1 = engine.jobs[first_job];
  const JobEntry& w2 = engine.jobs[second_job];

  // Slot history: the first writer's reservation, commit and wipe, then the second's
  // reservation and commit, with GEN counted from its value before the first reservation
  std::vector<SlotChange> history = slots.since(slot, from);
  uint8_t gen = history.empty() ? 0 : history[0].before.gen;
  checker.note(what + ": slot went" + slot_trail(history, gen));

  struct Step {
    bool valid;
    bool pending;
  };
  std::vector<Step> expected_path = {{false, true}, {true, false}};
  if (c.q_fails) expected_path.push_back({false, false});
  expected_path.push_back({false, true});
  expected_path.push_back({true, false});
  bool path = history.size() == expected_path.size();
  for (size_t i = 0; path && i < history.size(); ++i) {
    path = history[i].after.valid == expected_path[i].valid && history[i].after.pending == expected_path[i].pending &&
           history[i].after.gen == uint8_t(gen + i + 1);
  }
  checker.check(path, what + (c.q_fails ? ": slot PENDING, VALID, wiped, PENDING again and VALID, GEN up by one each"
                                        : ": slot PENDING, VALID, PENDING again and VALID, GEN up by one each"));
  size_t second_step = c.q_fails ? 3 : 2;
  uint64_t commit = history.size() > 1 ? history[1].cycle : 0;
  uint64_t wipe = c.q_fails && history.size() > 2 ? history[2].cycle : 0;
  uint64_t second_pending = history.size() > second_step ? history[second_step].cycle : 0;
  uint64_t second_commit = history.size() > second_step + 1 ? history[second_step + 1].cycle : 0;

  uint64_t first_fetch = 0;
  uint64_t first_record = 0;
  uint64_t second_fetch = 0;
  uint64_t second_record = 0;
  bool first_span_found = engine.job_span(w1, first_fetch, first_record);
  bool second_span_found = engine.job_span(w2, second_fetch, second_record);
  checker.check(first_span_found && second_span_found, what + ": descriptor reads and records of both writers seen");

  // Busy spans that hold each writer's commit, among those that started after the doorbell
  const BusySpan* first_busy = nullptr;
  const BusySpan* second_busy = nullptr;
  std::string listed;
  for (size_t i = first_span; i < spans.spans.size(); ++i) {
    const BusySpan& span = spans.spans[i];
    listed += " core " + std::to_string(span.core) + " [" + std::to_string(span.start) + ", " +
              std::to_string(span.end) + ")";
    if (commit && span.start < commit && commit <= span.end) first_busy = &span;
    if (second_commit && span.start < second_commit && second_commit <= span.end) second_busy = &span;
  }
  checker.note(what + ": busy spans" + listed);
  checker.check(first_busy != nullptr, what + ": a busy span holds the KEY_GEN's commit");
  checker.check(second_busy != nullptr, what + ": a busy span holds the " + second_name + "'s commit");

  uint64_t first_pending = history.empty() ? 0 : history[0].cycle;
  checker.note(what + ": KEY_GEN fetched " + relative(first_fetch, commit) + ", PENDING " +
               relative(first_pending, commit) + ", wipe " + relative(wipe, commit) + ", record answered " +
               relative(first_record, commit));
  auto after_record = [&](uint64_t cycle) {
    if (!cycle || !first_record) return std::string("none");
    int64_t offset = int64_t(cycle) - int64_t(first_record);
    return std::to_string(cycle) + " (record" + (offset < 0 ? "" : "+") + std::to_string(offset) + ")";
  };
  checker.note(what + ": " + second_name + " fetched " + after_record(second_fetch) + ", PENDING " +
               after_record(second_pending) + ", core busy from " + after_record(second_busy ? second_busy->start : 0) +
               ", VALID " + after_record(second_commit) + ", record answered " + after_record(second_record));
  bool shared = first_busy && second_busy && first_busy->core == second_busy->core;
  if (first_busy && second_busy) {
    checker.note(what + ": KEY_GEN on core " + std::to_string(first_busy->core) + ", " + second_name + " on core " +
                 std::to_string(second_busy->core) + (shared ? ", one core" : ", two cores"));
  }

  // The second writer reached dispatch while the first held the slot
  checker.check(second_fetch && commit && second_fetch < commit,
                what + ": " + second_name + " fetched before the KEY_GEN's commit");

  // It reserves the slot and starts on a core only once the first writer's record is answered
  checker.check(first_record && second_pending > first_record,
                what + ": " + second_name + " reserves the slot after the KEY_GEN's record is answered (record " +
                    std::to_string(first_record) + ", PENDING " + std::to_string(second_pending) + ")");
  checker.check(first_record && second_busy && second_busy->start > first_record,
                what + ": " + second_name + " starts on its core after the KEY_GEN's record is answered (record " +
                    std::to_string(first_record) + ", busy from " +
                    std::to_string(second_busy ? second_busy->start : 0) + ")");
  if (c.q_fails) {
    checker.check(wipe && first_record && wipe < first_record,
                  what + ": the KEY_GEN's slot is wiped before its record");
  }

  // Statuses the specification gives
  checker.check(w1.done && w1.record.status == static_cast<uint8_t>(first_expected),
                what + ": KEY_GEN ends " + status_name(first_expected) + " (observed " +
                    status_name(static_cast<Status>(w1.record.status)) + ")");
  checker.check(w2.done && w2.record.status == IPK_STATUS_OK,
                what + ": " + second_name + " ends OK (observed " + status_name(static_cast<Status>(w2.record.status)) +
                    ")");

  // Metadata of the second writer's key
  uint32_t meta = h.read(IPK_KEY_META(slot));
  checker.check(meta == engine.slots[slot].meta() && meta == model_meta, what + ": KEY_META against the model");
  uint32_t expected_fields =
      IPK_KEY_META_VALID | IPK_KEY_META_USAGE_ECDH | uint32_t(kCurve) << IPK_KEY_META_CURVE_SHIFT;
  checker.check((meta & ~IPK_KEY_META_GEN_MASK) == expected_fields,
                what + ": slot VALID with the second writer's usage, curve and context");

  // Public keys of both writers, the first from its result area or from the refused burst
  Affine q1 = c.q_fails ? refused_q(h.bus, first.result_addr, from, wp) : stored_q(h.memory, first.result_addr, wp);
  Affine q2 = stored_q(h.memory, second.result_addr, wp);
  checker.check(public_key_valid(curve, q1), what + ": KEY_GEN's Q lies on the curve with order n");
  if (c.second == IPK_OP_KEY_LOAD) {
    Affine expected_q2 = curve.mul_generator(loaded);
    checker.check(q2.x == expected_q2.x && q2.y == expected_q2.y, what + ": KEY_LOAD returns d G for its d");
    q2 = expected_q2;
  } else {
    checker.check(public_key_valid(curve, q2), what + ": second KEY_GEN's Q lies on the curve with order n");
  }
  checker.check(!(q1.x == q2.x && q1.y == q2.y), what + ": the two writers' keys differ");

  // An ECDH reader of the slot shows which key it holds
  Bn t = bench.random.nonzero_below(curve.order());
  Affine peer = curve.mul_generator(t);
  engine.peer_logs[peer.x.hex()] = t;
  Descriptor reader = bench.ecdh(0, kCurve, peer, Bn(0), slot);
  int reader_job = engine.submit(0, reader);
  checker.check(engine.jobs[reader_job].prediction.status == Status::kOk, what + ": model predicts OK for the ECDH");
  engine.doorbell(0);
  engine.wait_all(200000, 64);
  const JobEntry& r = engine.jobs[reader_job];
  checker.check(r.done && r.record.status == IPK_STATUS_OK,
                what + ": ECDH on the slot ends OK (observed " + status_name(static_cast<Status>(r.record.status)) +
                    ")");
  std::vector<uint64_t> area = h.memory.get(reader.result_addr, wp);
  Bn shared_x = Bn::from_words(Words(area.begin(), area.end()));
  Affine with_second = curve.mul(t, q2);
  Affine with_first = curve.mul(t, q1);
  checker.check(!with_second.infinity && shared_x == with_second.x,
                what + ": ECDH gives x(t Q2) for the peer t G, so the slot holds the " + second_name + "'s key");
  checker.check(!(shared_x == with_first.x), what + ": ECDH result differs from x(t Q1) of the KEY_GEN's key");
  checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(), what + ": KEY_META after the ECDH");
}

void WindowBench::run_order(const OrderCase& c, int slot) {
  Checker& checker = h.checker;
  const Curve& curve = bench.curve(kCurve);
  int wp = bench.words_p(kCurve);
  int wn = bench.words_n(kCurve);
  int bits = bench.digest_bits(kCurve);
  std::string what = c.name;
  std::printf("  %s, slot %d\n", c.name, slot);

  // Both writers, predicted by the model in ring order
  Bn loaded = bench.random.nonzero_below(curve.order());
  auto writer = [&](uint8_t opcode) {
    return opcode == IPK_OP_KEY_LOAD ? bench.key_load(0, kCurve, slot, loaded, kUsage)
                                     : bench.key_gen(0, kCurve, slot, kUsage);
  };
  Descriptor first = writer(c.first);
  Descriptor second = writer(c.second);
  int first_job = engine.submit(0, first);
  int second_job = engine.submit(0, second);
  checker.check(engine.jobs[first_job].prediction.status == Status::kOk &&
                    engine.jobs[second_job].prediction.status == Status::kOk,
                what + ": model predicts OK for both writers");
  engine.doorbell(0);
  engine.wait_all(400000, 64);

  const JobEntry& w1 = engine.jobs[first_job];
  const JobEntry& w2 = engine.jobs[second_job];
  checker.check(w1.done && w1.record.status == IPK_STATUS_OK && w2.done && w2.record.status == IPK_STATUS_OK,
                what + ": both writers end OK (observed " + status_name(static_cast<Status>(w1.record.status)) +
                    " and " + status_name(static_cast<Status>(w2.record.status)) + ")");

  // The slot holds the second writer's key, whose Q the KEY_LOAD gives as d G
  Affine q1 = stored_q(h.memory, first.result_addr, wp);
  Affine q2 = stored_q(h.memory, second.result_addr, wp);
  Affine load_q = curve.mul_generator(loaded);
  const Affine& returned_load_q = c.first == IPK_OP_KEY_LOAD ? q1 : q2;
  const Affine& generated_q = c.first == IPK_OP_KEY_GEN ? q1 : q2;
  checker.check(returned_load_q.x == load_q.x && returned_load_q.y == load_q.y, what + ": KEY_LOAD returns d G for its d");
  checker.check(public_key_valid(curve, generated_q), what + ": KEY_GEN's Q lies on the curve with order n");
  checker.check(!(q1.x == q2.x && q1.y == q2.y), what + ": the two writers' keys differ");
  const KeySlot& model = engine.slots[slot];
  checker.check(model.q_known && model.q.x == q2.x && model.q.y == q2.y,
                what + ": the model's slot holds the second writer's Q");
  checker.check(h.read(IPK_KEY_META(slot)) == model.meta(), what + ": KEY_META against the model");

  // Readers predicted from the slot as the model now holds it
  Bn t = bench.random.nonzero_below(curve.order());
  Affine peer = curve.mul_generator(t);
  engine.peer_logs[peer.x.hex()] = t;
  Bn digest = bench.random.bits(bits);
  Descriptor signing = bench.sign(0, kCurve, digest, bits, Bn(0), slot);
  Descriptor exchange = bench.ecdh(0, kCurve, peer, Bn(0), slot);
  int sign_job = engine.submit(0, signing);
  int ecdh_job = engine.submit(0, exchange);
  const Prediction& sign_prediction = engine.jobs[sign_job].prediction;
  checker.check(sign_prediction.status == Status::kOk && sign_prediction.check == ResultCheck::kSignature,
                what + ": model predicts OK for the signature and checks it against the slot's Q");
  checker.check(engine.jobs[ecdh_job].prediction.status == Status::kOk &&
                    engine.jobs[ecdh_job].prediction.check == ResultCheck::kExact,
                what + ": model predicts the ECDH result exactly");
  engine.doorbell(0);
  engine.wait_all(400000, 64);

  const JobEntry& sign_entry = engine.jobs[sign_job];
  const JobEntry& ecdh_entry = engine.jobs[ecdh_job];
  checker.check(sign_entry.done && sign_entry.record.status == IPK_STATUS_OK && ecdh_entry.done &&
                    ecdh_entry.record.status == IPK_STATUS_OK,
                what + ": signature and ECDH end OK (observed " +
                    status_name(static_cast<Status>(sign_entry.record.status)) + " and " +
                    status_name(static_cast<Status>(ecdh_entry.record.status)) + ")");

  // Results against the second writer's key, the loaded one through its d
  std::vector<uint64_t> signature = h.memory.get(signing.result_addr, 2 * uint64_t(wn));
  Bn sig_r = Bn::from_words(Words(signature.begin(), signature.begin() + wn));
  Bn sig_s = Bn::from_words(Words(signature.begin() + wn, signature.end()));
  checker.check(openssl_verify(curve, digest, bits, sig_r, sig_s, q2) == 1,
                what + ": OpenSSL accepts the signature against the second writer's Q");
  std::vector<uint64_t> area = h.memory.get(exchange.result_addr, wp);
  Bn shared_x = Bn::from_words(Words(area.begin(), area.end()));
  Affine with_second = c.second == IPK_OP_KEY_LOAD ? curve.mul(loaded, peer) : curve.mul(t, q2);
  checker.check(!with_second.infinity && shared_x == with_second.x,
                what + (c.second == IPK_OP_KEY_LOAD ? ": ECDH gives x(d P) for the loaded d and the peer P"
                                                    : ": ECDH gives x(t Q2) for the peer t G"));
  checker.check(!(shared_x == curve.mul(t, q1).x), what + ": ECDH result differs from x(t Q1) of the first writer's key");
  checker.check(h.read(IPK_KEY_META(slot)) == engine.slots[slot].meta(), what + ": KEY_META after the readers");
}

}  // namespace

// A KEY_GEN whose write of Q gets SLVERR commits its key, then wipes it. A reader of its slot
// that was staged while it ran, in its ring or in another ring of its context, must wait for
// it to end and then finds the slot empty. A second writer of the slot from the same context
// must likewise wait for the KEY_GEN's record before it reserves the slot, and then fills the
// wiped slot with its own key. Each case starts on an idle engine, and each has a control in
// which the write of Q succeeds. Last, a KEY_GEN and a KEY_LOAD of one slot in either order
// leave the second one's key, which a signature and an ECDH predicted afterwards must use.
int test_key_writer_window(int argc, char** argv, const Options& options) {
  WindowBench wb(argc, argv, options.seed);
  TopBench& bench = wb.bench;
  auto& h = wb.h;
  h.reset();
  bench.standard_setup(1, 2);
  h.wait_until([&] { return !(h.read(IPK_STATUS) & IPK_STATUS_SWEEP); }, 4000, "reset sweep ends");
  int slot = kFirstSlot;
  for (const Case& c : kCases) wb.run(c, slot++);
  wb.open_busy_ring();
  for (const WriterCase& c : kWriterCases) wb.run_writers(c, slot++);
  for (const OrderCase& c : kOrderCases) wb.run_order(c, slot++);
  return bench.finish();
}

}  // namespace ipk
