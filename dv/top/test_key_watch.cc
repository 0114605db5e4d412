// Secret scalars and keys against every register of the block, in every cycle of their jobs
#ifdef IPK_TRACE_BUILD
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <unordered_map>
#include <vector>

#include "activity_trace.h"
#include "bench.h"

namespace ipk {

std::string path_option(int argc, char** argv, const char* prefix);

namespace {

// A word with fewer than 16 ones or fewer than 16 zeros is not watched, because counters, masks,
// sign fills and small constants give such words by chance and would match without any leak.
constexpr int kMinimumBits = 16;

// The SRAM macros behind the RAM wrapper hold staged operands and key slots by design, so they
// are not registers in the sense of this watch. Each path must match, so a rename cannot widen it.
const char* const kMacros[] = {"u_proto.u_stage.u_ram.", "u_keys.u_ram."};

bool meaningful(uint64_t word) {
  int ones = __builtin_popcountll(word);
  return ones >= kMinimumBits && 64 - ones >= kMinimumBits;
}

// One aligned 32-bit piece of a register element. A 64-bit word at any bit offset b holds the
// piece that starts at the first multiple of 32 at or above b, so the watch finds every word
// from one piece. Its offset in the word is o = 32 * index - b, from 0 to 31.
struct Piece {
  const uint8_t* element;
  uint32_t variable;
  uint32_t element_index;
  uint32_t bits;
  uint32_t index;
};

// Bits o to o + 31 of a watched word
struct Window {
  uint32_t value;
  uint32_t entry;
  uint32_t offset;
  bool operator<(const Window& other) const { return value < other.value; }
};

// A watched value: the secret of one or more jobs, or a public word that must be seen
struct Watched {
  std::string what;
  std::vector<int> jobs;
  bool secret = true;
};

struct WatchedWord {
  uint64_t value;
  uint32_t watched;
  int index;
  const char* form;
};

// Cycles [first, last] in which the word found from one piece held one watched word
struct Holding {
  uint32_t piece;
  uint32_t window;
  uint64_t first;
  uint64_t last;
};

uint64_t word_at(const uint8_t* element, uint32_t bit) {
  uint64_t word;
  std::memcpy(&word, element + bit / 8, 8);
  uint32_t shift = bit % 8;
  return shift ? word >> shift | uint64_t(element[bit / 8 + 8]) << (64 - shift) : word;
}

uint32_t mix(uint32_t piece) { return (piece * 0x9e3779b1u) >> 14; }

class RegisterWatch {
 public:
  std::vector<Watched> watched;
  std::vector<WatchedWord> entries;
  std::vector<Window> windows;
  std::vector<Holding> holdings;

  bool bind(VerilatedContext& context, const ActivityTrace& trace, std::string& error) {
    int macro_hits[2] = {};
    for (uint32_t index = 0; index < trace.variables().size(); ++index) {
      const TracedVariable& variable = trace.variables()[index];
      bool macro = false;
      for (int m = 0; m < 2; ++m) {
        if (variable.name.find(kMacros[m]) != std::string::npos) macro = true, ++macro_hits[m];
      }
      if (macro || variable.kind == "latch") continue;

      size_t dot = variable.name.rfind('.');
      PublicVariable layout = find_variable(context, variable.name.substr(0, dot), variable.name.substr(dot + 1));
      if (!layout.found()) {
        error = "register " + variable.name + " has no layout";
        return false;
      }
      if (layout.bits < 64) continue;
      for (uint32_t element = 0; element < layout.elements; ++element) {
        const uint8_t* base = layout.data + element * layout.element_bytes;
        for (uint32_t piece = 0; 32 * (piece + 1) <= layout.bits; ++piece) {
          pieces_.push_back({base, index, element, layout.bits, piece});
        }
      }
    }

    // In address order, so that the scan walks the model's memory forward
    std::sort(pieces_.begin(), pieces_.end(), [](const Piece& a, const Piece& b) {
      return a.element + 4 * a.index < b.element + 4 * b.index;
    });

    // Staging RAM and its read register in each core, the key RAM and its read register
    if (macro_hits[0] != 2 * kCores || macro_hits[1] != 2) {
      error = "SRAM macro paths matched " + std::to_string(macro_hits[0]) + " and " + std::to_string(macro_hits[1]) +
              " registers, expected " + std::to_string(2 * kCores) + " and 2";
      return false;
    }
    open_.assign(pieces_.size(), kNone);
    start_.assign(pieces_.size(), 0);
    return true;
  }

  size_t pieces() const { return pieces_.size(); }
  const Piece& piece(uint32_t index) const { return pieces_[index]; }
  uint32_t bit_of(const Holding& holding) const {
    return 32 * pieces_[holding.piece].index - windows[holding.window].offset;
  }

  uint32_t add(const std::string& what, bool secret, std::vector<int> jobs) {
    watched.push_back({what, std::move(jobs), secret});
    return static_cast<uint32_t>(watched.size() - 1);
  }

  // Each meaningful word of a scalar, in plain and in Montgomery form mod n
  void add_scalar(uint32_t target, const Bn& value, const Curve& curve) {
    int wn = curve.order_words();
    Words plain = value.words(wn);
    Words converted = montgomery_form(value, curve.order(), wn).words(wn);
    for (int i = 0; i < wn; ++i) insert(plain[i], target, i, "plain");
    for (int i = 0; i < wn; ++i) insert(converted[i], target, i, "Montgomery");
  }

  void add_coordinate(uint32_t target, const Bn& value, const Curve& curve) {
    Words plain = value.words(curve.field_words());
    for (size_t i = 0; i < plain.size(); ++i) insert(plain[i], target, static_cast<int>(i), "plain");
  }

  size_t words_of(uint32_t target) const {
    size_t count = 0;
    for (const WatchedWord& entry : entries) count += entry.watched == target;
    return count;
  }

  // Called once every word has been added
  void seal() { std::stable_sort(windows.begin(), windows.end()); }

  void sample(uint64_t cycle) {
    for (uint32_t p = 0; p < pieces_.size(); ++p) {
      const Piece& piece = pieces_[p];
      uint32_t value;
      std::memcpy(&value, piece.element + 4 * piece.index, 4);
      uint32_t found = kNone;
      uint32_t key = mix(value);
      if (filter_[key >> 6] >> (key & 63) & 1) found = confirm(piece, value);
      if (found == open_[p]) continue;
      if (open_[p] != kNone) holdings.push_back({p, open_[p], start_[p], cycle - 1});
      open_[p] = found;
      start_[p] = cycle;
    }
    last_cycle_ = cycle;
  }

  void close() {
    for (uint32_t p = 0; p < pieces_.size(); ++p) {
      if (open_[p] != kNone) holdings.push_back({p, open_[p], start_[p], last_cycle_});
      open_[p] = kNone;
    }
  }

 private:
  static constexpr uint32_t kNone = UINT32_MAX;

  // A value shared by two watched items keeps the first, which is always a secret
  void insert(uint64_t value, uint32_t target, int index, const char* form) {
    if (!meaningful(value) || lookup_.count(value)) return;
    uint32_t entry = static_cast<uint32_t>(entries.size());
    lookup_[value] = entry;
    entries.push_back({value, target, index, form});
    for (uint32_t offset = 0; offset < 32; ++offset) {
      uint32_t piece = static_cast<uint32_t>(value >> offset);
      windows.push_back({piece, entry, offset});
      uint32_t key = mix(piece);
      filter_[key >> 6] |= uint64_t(1) << (key & 63);
    }
  }

  uint32_t confirm(const Piece& piece, uint32_t value) const {
    auto range = std::equal_range(windows.begin(), windows.end(), Window{value, 0, 0});
    for (auto window = range.first; window != range.second; ++window) {
      if (32 * piece.index < window->offset) continue;
      uint32_t bit = 32 * piece.index - window->offset;
      if (bit + 64 > piece.bits) continue;
      if (word_at(piece.element, bit) == entries[window->entry].value) {
        return static_cast<uint32_t>(window - windows.begin());
      }
    }
    return kNone;
  }

  std::vector<Piece> pieces_;
  std::vector<uint32_t> open_;
  std::vector<uint64_t> start_;
  std::unordered_map<uint64_t, uint32_t> lookup_;
  uint64_t filter_[4096] = {};
  uint64_t last_cycle_ = 0;
};

// A random scalar in [1, n - 1] of bitlen(n) - 1 bits or more. The B-233 order lies just above
// 2^232, so a scalar of its full bit length is almost never drawn.
Bn full_length(Random& random, const Curve& curve) {
  for (;;) {
    Bn value = random.nonzero_below(curve.order());
    if (value.bits() >= curve.order().bits() - 1) return value;
  }
}

std::string short_name(const std::string& model_name) {
  const std::string prefix = "TOP.ipk_top.";
  return model_name.compare(0, prefix.size(), prefix) ? model_name : model_name.substr(prefix.size());
}

// First sight of secret words in one register, and how much of them it held
struct Finding {
  uint64_t cycle = UINT64_MAX;
  int job = 0;
  const Holding* holding = nullptr;
  uint64_t holdings = 0;
  uint64_t word_cycles = 0;
};

}  // namespace

int test_key_watch(int argc, char** argv, const Options& options) {
  TopBench bench(argc, argv, options.seed);
  auto& h = bench.h;
  Checker& checker = h.checker;
  Engine<Top>& engine = bench.engine;

  ActivityTrace trace;
  bool loaded = trace.load(h.context(), path_option(argc, argv, "+registers="));
  if (!checker.check(loaded, "register list bound to the model: " + trace.error())) return bench.finish();
  RegisterWatch watch;
  std::string error;
  if (!checker.check(watch.bind(h.context(), trace, error), "register pieces laid out: " + error)) return bench.finish();

  PublicVariable busy[kCores];
  bool seen_busy[kCores] = {};
  for (int core = 0; core < kCores; ++core) {
    busy[core] = find_variable(h.context(), model_scope("ipk_top", core_scope(core, "u_proto")), "busy_o");
    if (!checker.check(busy[core].found(), "busy_o of core " + std::to_string(core) + " is public")) return bench.finish();
  }

  h.reset();
  bench.standard_setup(2, 2);
  const Curve& p256 = bench.curve(kCurveP256);
  const Curve& b233 = bench.curve(kCurveB233);
  struct Plan {
    int ring;
    const Curve* curve;
    uint8_t id;
  };

  // Point multiplications, the P-256 ones first so that they start on two cores at once
  const Plan multiplications[] = {{0, &p256, kCurveP256}, {1, &p256, kCurveP256}, {0, &b233, kCurveB233}, {1, &b233, kCurveB233}};
  for (const Plan& plan : multiplications) {
    Bn k = full_length(bench.random, *plan.curve);
    Affine p = plan.curve->mul_generator(bench.random.nonzero_below(plan.curve->order()));
    int job = engine.submit(plan.ring, bench.point_mul(plan.ring, plan.id, p, k));
    std::string name = plan.curve->name() + " job " + std::to_string(job);
    watch.add_scalar(watch.add("k of " + name, true, {job}), k, *plan.curve);
    watch.add_coordinate(watch.add("Px of " + name, false, {job}), p.x, *plan.curve);
  }

  // Key loads, each followed by ECDH with its slot on the same ring. They run on B-233 only,
  // because a P-256 key load and ECDH in a row would take the test past 400,000 cycles.
  int slot = 6;
  for (int ring = 0; ring < 2; ++ring, ++slot) {
    Bn d = full_length(bench.random, b233);
    int load = engine.submit(ring, bench.key_load(ring, kCurveB233, slot, d, IPK_DESC_FLAG_USAGE_ECDH));
    Affine peer = b233.mul_generator(bench.random.nonzero_below(b233.order()));
    int shared = engine.submit(ring, bench.ecdh(ring, kCurveB233, peer, Bn(0), slot));
    checker.check(engine.jobs[shared].prediction.check == ResultCheck::kExact, "slot ECDH predicted exactly");
    std::string jobs = " jobs " + std::to_string(load) + " and " + std::to_string(shared);
    watch.add_scalar(watch.add(b233.name() + " d of slot " + std::to_string(slot) + "," + jobs, true, {load, shared}), d, b233);
    watch.add_coordinate(watch.add("peer x of " + b233.name() + " job " + std::to_string(shared), false, {shared}), peer.x, b233);
  }
  watch.seal();

  size_t secret_words = 0;
  for (uint32_t w = 0; w < watch.watched.size(); ++w) secret_words += watch.watched[w].secret ? watch.words_of(w) : 0;
  std::printf("     %zu register pieces, %zu secret words and %zu public words watched\n", watch.pieces(), secret_words,
              watch.entries.size() - secret_words);

  h.after_edge.push_back([&](const Top&, uint64_t cycle) {
    watch.sample(cycle);
    for (int core = 0; core < kCores; ++core) seen_busy[core] |= busy[core].field(0, 1);
  });
  engine.doorbell(0);
  engine.doorbell(1);
  engine.wait_all(1000000, 512);
  watch.close();
  h.after_edge.clear();
  for (int core = 0; core < kCores; ++core) {
    checker.check(seen_busy[core], "core " + std::to_string(core) + " ran a job");
  }

  // Window of each job, from the first read of its descriptor to the write response of its record
  std::map<int, std::pair<uint64_t, uint64_t>> windows;
  for (const Watched& item : watch.watched) {
    for (int job : item.jobs) {
      uint64_t first = 0, last = 0;
      bool found = engine.job_span(engine.jobs[job], first, last);
      if (checker.check(found, "descriptor read and record of job " + std::to_string(job) + " found on the bus")) {
        windows[job] = {first, last};
      }
    }
  }

  // Holdings inside the windows of their jobs. Two windows of one key can overlap, so a cycle
  // already counted for the earlier job is not counted again.
  std::map<uint32_t, Finding> findings;
  std::map<uint32_t, uint64_t> public_seen;
  for (const Holding& holding : watch.holdings) {
    const WatchedWord& entry = watch.entries[watch.windows[holding.window].entry];
    const Watched& item = watch.watched[entry.watched];
    uint32_t variable = watch.piece(holding.piece).variable;
    uint64_t counted = 0;
    for (int job : item.jobs) {
      auto window = windows.find(job);
      if (window == windows.end()) continue;
      uint64_t from = std::max({holding.first, window->second.first, counted});
      uint64_t to = std::min(holding.last, window->second.second);
      if (from > to) continue;
      counted = to + 1;
      if (!item.secret) {
        if (!trace.variables()[variable].block.compare(0, 7, "g_core[")) public_seen[entry.watched] += to - from + 1;
        continue;
      }
      Finding& finding = findings[variable];
      ++finding.holdings;
      finding.word_cycles += to - from + 1;
      if (from < finding.cycle) finding.cycle = from, finding.job = job, finding.holding = &holding;
    }
  }

  // The watch sees each job's public x coordinate in a core, so it reads live register words
  int public_items = 0;
  for (uint32_t w = 0; w < watch.watched.size(); ++w) {
    if (watch.watched[w].secret) continue;
    ++public_items;
    checker.check(public_seen.count(w) > 0, watch.watched[w].what + " seen in a core register during its job");
  }
  std::printf("     public x coordinates seen in core registers for %zu of %d jobs\n", public_seen.size(), public_items);

  // One failure for each register that held a secret word, and one verdict for each clean unit.
  // The checker stops at 200 failures, so registers past the first 150 are only counted.
  constexpr size_t kNamed = 150;
  std::map<std::string, int> findings_of_block;
  for (const TracedVariable& variable : trace.variables()) findings_of_block[variable.block];
  size_t named = 0;
  for (const auto& [variable, finding] : findings) {
    const TracedVariable& traced = trace.variables()[variable];
    const Piece& piece = watch.piece(finding.holding->piece);
    const WatchedWord& entry = watch.entries[watch.windows[finding.holding->window].entry];
    ++findings_of_block[traced.block];
    if (++named > kNamed) continue;
    uint32_t bit = watch.bit_of(*finding.holding);
    char bits[64];
    std::snprintf(bits, sizeof(bits), "[%u] bits [%u:%u]", piece.element_index, bit + 63, bit);
    std::string detail = std::string(entry.form) + " word " + std::to_string(entry.index) + " of " +
                         watch.watched[entry.watched].what + " in " + bits + " in cycle " + std::to_string(finding.cycle) +
                         " of job " + std::to_string(finding.job) + ", " + std::to_string(finding.holdings) + " holdings, " +
                         std::to_string(finding.word_cycles) + " word-cycles in job windows";
    // The known issues name a failure by the text ahead of the parentheses, so the figures,
    // which move with the schedule, stay inside them
    checker.check(false, short_name(traced.name) + " holds a secret word (" + detail + ")");
  }
  if (named > kNamed) checker.check(false, std::to_string(named - kNamed) + " more registers held a secret word");
  int blocks_failing = 0;
  for (const auto& [block, count] : findings_of_block) {
    if (!count) checker.check(true, block + ": no register holds a secret word");
    blocks_failing += count > 0;
  }
  std::printf("     %zu registers in %d units held a secret word in the clear\n", findings.size(), blocks_failing);
  return bench.finish();
}

}  // namespace ipk
#endif
