// ============================================================================
// jf_shp_pieo_tb.cpp : PIEO list testbench against the list model
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjf_shp_pieo.h"
#include "jf_shp_pieo_model.h"
#include "verilated.h"

// ============================================================================
// Random numbers
// ============================================================================

class Random {
 public:
  // The seed is mixed first, because SplitMix64 states a few increments
  // apart give the same sequence shifted by a few draws.
  void seed(uint64_t value) { state_ = mix(value ^ 0x2545F4914F6CDD1Dull); }

  uint64_t next() { return mix(state_ += 0x9E3779B97F4A7C15ull); }

  static uint64_t mix(uint64_t z) {
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  uint64_t below(uint64_t bound) { return bound == 0 ? 0 : next() % bound; }
  int64_t range(int64_t low, int64_t high) { return low + static_cast<int64_t>(below(high - low + 1)); }
  bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }

 private:
  uint64_t state_ = 1;
};

// ============================================================================
// Port access
// ============================================================================

inline EntryBits low_mask(int width) { return width >= 128 ? ~EntryBits{0} : (EntryBits{1} << width) - 1; }

template <typename T>
void put_port(T &port, EntryBits value, int width) {
  port = static_cast<T>(value & low_mask(width));
}

template <std::size_t N>
void put_port(VlWide<N> &port, EntryBits value, int width) {
  value &= low_mask(width);
  for (std::size_t word = 0; word < N; word++) {
    port[word] = word < 4 ? static_cast<uint32_t>(value >> (32 * word)) : 0;
  }
}

template <typename T>
EntryBits get_port(const T &port) {
  return static_cast<EntryBits>(port);
}

template <std::size_t N>
EntryBits get_port(const VlWide<N> &port) {
  EntryBits value = 0;
  for (std::size_t word = 0; word < N && word < 4; word++) value |= EntryBits{port[word]} << (32 * word);
  return value;
}

static PieoEntry decode_entry(EntryBits bits) {
  PieoEntry entry;
  entry.queue       = field(bits, kQueueLsb, kQueueBits);
  entry.gen         = field(bits, kGenLsb, kGenBits);
  entry.rank        = field(bits, kRankLsb, kRankBits);
  entry.elig        = field(bits, kEligLsb, kTimeBits);
  entry.index       = field(bits, kIndexLsb, kIndexBits);
  entry.elig_latest = entry.elig;
  return entry;
}

// ============================================================================
// Text
// ============================================================================

static const char *kind_name(int kind) {
  switch (kind) {
    case kOpInsert: return "INSERT";
    case kOpExtract: return "EXTRACT";
    case kOpScrub: return "SCRUB";
    default: return "NONE";
  }
}

static std::string entry_text(const PieoEntry &entry) {
  char text[96];
  std::snprintf(text, sizeof text, "{rank %u elig 0x%08x q %u g %u i %u}", entry.rank, entry.elig, entry.queue,
                entry.gen, entry.index);
  return text;
}

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// ============================================================================
// Bench
// ============================================================================

// Interface rule of the extract, from the list content at the select: the
// result must be eligible at t, and must not come after the first entry
// that was eligible 7 cycles before the select.
struct ExtractRule {
  std::vector<PieoEntry> allowed;
  bool certain = false;
};

struct InFlight {
  OpResult result;
  ExtractRule rule;
};

class PieoBench {
 public:
  PieoBench(VerilatedContext *context, Vjf_shp_pieo *top) : context_(context), top_(top) {}

  // Streams
  // --------------------------------------------------------------------------

  void start(const std::string &name, uint64_t seed, uint64_t time_base) {
    name_   = name;
    seed_   = seed;
    failed_ = false;
    history_.clear();
    random_.seed(seed);
    noise_.seed(seed ^ 0x5EED5EEDull);
    time_ = time_base & kTimeMask;
    for (uint64_t &slot : times_) slot = time_;
    step_min_  = 0;
    step_max_  = 0;
    model_.cover = PieoCover();
    ops_         = 0;
    reset(4);
  }

  // Holds rst_n low for the given cycles. An op on the bus stays offered.
  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; i++) step();
    in_reset_ = false;
    release_  = cycle_;
    model_.reset();
    model_.slots() = FlushSlots();
    for (int &state : watch_) state = kWatchOff;
    inflight_.clear();
    count_log_.clear();
    settled_count_ = 0;
    last_select_   = kLongAgo;
    ready_started_ = false;
    free_index_.clear();
    for (uint32_t index = 0; index < (1u << kIndexBits); index++) {
      if (bus_kind_ != kOpInsert || index != bus_entry_.index) free_index_.push_back(index);
    }
    note("reset released");
  }

  void set_verbose(bool verbose) { verbose_ = verbose; }
  bool ok() const { return !failed_; }
  int failures() const { return failures_; }
  int64_t now() const { return cycle_; }
  uint64_t time() const { return time_; }
  int64_t last_select() const { return last_select_; }
  uint64_t ops() const { return ops_; }
  Random &random() { return random_; }
  const PieoModel &model() const { return model_; }
  const PieoCover &cover() const { return model_.cover; }
  size_t size() const { return model_.size(); }
  bool can_insert() const { return static_cast<int>(model_.size()) < kCapacity; }

  // Flush slots whose first pass after the set has ended clean
  uint32_t clean_slots() const {
    uint32_t clean = 0;
    for (int slot = 0; slot < kFlushSlots; slot++) {
      if (watch_[slot] == kWatchClean) clean |= 1u << slot;
    }
    return clean;
  }

  // Nanoseconds added to time_ns in every cycle, drawn from [low, high]
  void set_step(int low, int high) {
    step_min_ = low;
    step_max_ = high;
  }

  // Entries
  // --------------------------------------------------------------------------

  PieoEntry entry(uint32_t rank, uint32_t elig, uint32_t queue = 0, uint32_t gen = 0) {
    PieoEntry made;
    made.rank  = rank & 0xFFFF;
    made.elig  = elig;
    made.queue = queue & ((1u << kQueueBits) - 1);
    made.gen   = gen & 3;
    if (free_index_.empty()) {
      fail("testbench index pool", "a free entry index", "none left");
      return made;
    }
    made.index = free_index_.front();
    free_index_.pop_front();
    return made;
  }

  // Eligibility times relative to the time now
  uint32_t now32() const { return static_cast<uint32_t>(time_); }
  uint32_t ago(uint32_t ns) const { return now32() - ns; }
  uint32_t ahead(uint32_t ns) const { return now32() + ns; }

  // Ops
  // --------------------------------------------------------------------------

  // Offers an op and holds it until the list takes it. Returns the model
  // result, which the outputs are checked against four cycles later.
  OpResult issue(int kind, const PieoEntry &entry = PieoEntry()) {
    bus_kind_  = kind;
    bus_entry_ = entry;
    for (int guard = 0; ok() && bus_kind_ != kOpNone; guard++) {
      if (guard > 64) {
        fail("op taken", "pieo_op_ready within 64 cycles of an offer", "the op was never taken");
        bus_kind_ = kOpNone;
      }
      step();
    }
    return last_result_;
  }

  // Offers an op without waiting for it
  void post(int kind, const PieoEntry &entry = PieoEntry()) {
    bus_kind_  = kind;
    bus_entry_ = entry;
  }

  OpResult insert(const PieoEntry &entry) { return issue(kOpInsert, entry); }
  OpResult extract() { return issue(kOpExtract); }
  OpResult scrub() { return issue(kOpScrub); }

  // Offers the next op at least gap cycles after the last select
  void wait_gap(int gap) {
    while (ok() && cycle_ < last_select_ + gap) step();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles && ok(); i++) step();
  }

  // Waits until every op has left the pipeline and its rows have landed
  void quiesce() {
    while (ok() && (!inflight_.empty() || cycle_ < last_select_ + kLandStage + 4)) step();
  }

  // Flush slots change only while no op is in flight, because the
  // specification leaves open in which stage the list samples them.
  void set_slots(const FlushSlots &slots) {
    quiesce();
    const FlushSlots &old = model_.slots();
    for (int slot = 0; slot < kFlushSlots; slot++) {
      const bool valid   = slots.valid >> slot & 1;
      const bool changed = !(old.valid >> slot & 1) || old.queue[slot] != slots.queue[slot] ||
                           old.gen[slot] != slots.gen[slot];
      if (!valid) watch_[slot] = kWatchOff;
      if (valid && changed) watch_[slot] = kWatchArmed;
    }
    model_.slots() = slots;
    std::string line = "flush slots";
    for (int slot = 0; slot < kFlushSlots; slot++) {
      if (slots.valid >> slot & 1) {
        line += " " + std::to_string(slot) + ":q" + std::to_string(slots.queue[slot]) + "g" +
                std::to_string(slots.gen[slot]);
      }
    }
    note(line);
    idle(2);
  }

  void set_slot(int slot, uint32_t queue, uint32_t gen) {
    FlushSlots slots   = model_.slots();
    slots.valid       |= 1u << slot;
    slots.queue[slot]  = queue;
    slots.gen[slot]    = gen;
    set_slots(slots);
  }

  void clear_slots() { set_slots(FlushSlots()); }

  // Advances time_ns by ns while idle, at most 4,096 ns per cycle
  void advance(uint64_t ns) {
    const int low  = step_min_;
    const int high = step_max_;
    while (ok() && ns > 0) {
      const uint64_t part = std::min<uint64_t>(ns, kMaxStep);
      step_min_ = step_max_ = static_cast<int>(part);
      step();
      ns -= part;
    }
    step_min_ = low;
    step_max_ = high;
  }

  // Extracts until the list is empty, with time moving on so that every
  // entry becomes eligible, then checks that one more EXTRACT is empty.
  void drain() {
    const int low  = step_min_;
    const int high = step_max_;
    set_step(64, 256);
    uint64_t guard = 0;
    while (ok() && !model_.empty()) {
      const OpResult result = extract();
      if (!result.found) set_step(kMaxStep, kMaxStep);
      if (++guard > 8ull * kCapacity + 4096) {
        fail("drain progress", "the list empties", std::to_string(model_.size()) + " entries left");
      }
    }
    set_step(low, high);
    quiesce();
    const OpResult last = extract();
    if (ok() && last.found) fail("drain", "an empty model after the drain", entry_text(last.entry));
    quiesce();
  }

  // Directed setup checks, which fail the stream when a scenario did not
  // build the structure it was written for
  void expect_layout(const std::string &layout) {
    if (ok() && model_.layout() != layout) fail("scenario layout", layout, model_.layout());
  }

  void expect(bool condition, const std::string &what) {
    if (ok() && !condition) fail("scenario", what, "not met in the model");
  }

  void fail(const std::string &check, const std::string &expected, const std::string &seen) {
    if (failed_) return;
    failed_ = true;
    failures_++;
    std::printf("FAIL stream %s seed %" PRIu64 " cycle %" PRId64 " (%s build): %s\n", name_.c_str(), seed_, cycle_,
                kBuildName, check.c_str());
    std::printf("  expected: %s\n", expected.c_str());
    std::printf("  seen:     %s\n", seen.c_str());
    std::printf("  layout (row:count) %s, scrub row %d, slots 0x%02x\n", model_.layout().c_str(),
                model_.scrub_row(), model_.slots().valid);
    std::printf("  ops, most recent last:\n");
    for (const std::string &line : history_) std::printf("    %s\n", line.c_str());
  }

 private:
  static constexpr int64_t kLongAgo      = -1000;
  static constexpr uint64_t kTimeMask    = (uint64_t{1} << 48) - 1;
  static constexpr uint64_t kMaxStep     = 4096;
  static constexpr int kReadyLimit       = 16;
  static constexpr int kQuietCycles      = 10;
  static constexpr int kHistory          = 14;
  static constexpr int kTimeRing         = 16;

  // Flush slot watch: set, its first pass running, that pass ended
  static constexpr int kWatchOff         = 0;
  static constexpr int kWatchArmed       = 1;
  static constexpr int kWatchPass        = 2;
  static constexpr int kWatchClean       = 3;

  // One cycle
  // --------------------------------------------------------------------------

  void step() {
    // Verilator sees no reset edge if rst_n starts low, so the first cycle
    // begins with rst_n high
    if (cycle_ == 0) {
      top_->rst_n = 1;
      top_->clk   = 0;
      top_->eval();
    }
    if (cycle_ > 0) time_ = (time_ + static_cast<uint64_t>(random_.range(step_min_, step_max_))) & kTimeMask;
    times_[cycle_ % kTimeRing] = time_;
    drive();
    top_->clk = 0;
    top_->eval();
    if (!failed_) check_outputs();
    if (!in_reset_ && bus_kind_ != kOpNone && top_->pieo_op_ready) select();
    tick();
    cycle_++;
  }

  void tick() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
  }

  uint32_t time_at(int64_t cycle) const {
    return static_cast<uint32_t>(times_[((cycle % kTimeRing) + kTimeRing) % kTimeRing]);
  }

  void drive() {
    const bool valid     = bus_kind_ != kOpNone;
    top_->rst_n          = !in_reset_;
    top_->time_ns        = time_;
    top_->sched_op_valid = valid;
    top_->sched_op_kind  = valid ? bus_kind_ : static_cast<int>(noise_.below(4));

    // Fields that the list must ignore carry noise
    const EntryBits noise = (EntryBits{noise_.next()} << 64) | noise_.next();
    put_port(top_->sched_op_entry, valid && bus_kind_ == kOpInsert ? bus_entry_.bits() : noise, kEntryBits);

    const FlushSlots &slots = model_.slots();
    EntryBits queues        = 0;
    uint32_t gens           = 0;
    for (int slot = 0; slot < kFlushSlots; slot++) {
      queues |= EntryBits{slots.queue[slot]} << (slot * kQueueBits);
      gens |= slots.gen[slot] << (slot * kGenBits);
    }
    top_->flush_slot_valid = slots.valid;
    put_port(top_->flush_slot_queue, queues, kFlushSlots * kQueueBits);
    put_port(top_->flush_slot_gen, gens, kFlushSlots * kGenBits);
  }

  void note(const std::string &line) {
    char prefix[48];
    std::snprintf(prefix, sizeof prefix, "cycle %" PRId64 ": ", cycle_);
    history_.push_back(prefix + line);
    if (verbose_) std::printf("  %s%s\n", prefix, line.c_str());
    if (history_.size() > kHistory) history_.pop_front();
  }

  // Select
  // --------------------------------------------------------------------------

  void select() {
    const uint32_t decision = time_at(cycle_ - 1);
    InFlight op;

    // An entry of a slot inserted after the set may be seen in any pass
    if (bus_kind_ == kOpInsert) {
      const uint32_t match = model_.slots().match(bus_entry_);
      for (int slot = 0; slot < kFlushSlots; slot++) {
        if (match >> slot & 1) watch_[slot] = kWatchOff;
      }
    }
    if (bus_kind_ == kOpExtract) op.rule = extract_rule(time_at(cycle_ - kLagCycles));

    switch (bus_kind_) {
      case kOpInsert: op.result = model_.insert(bus_entry_, cycle_, decision); break;
      case kOpExtract: op.result = model_.extract(cycle_, decision); break;
      default: op.result = model_.scrub(cycle_, decision); break;
    }
    if ((op.result.found || op.result.removed)) free_index_.push_back(op.result.entry.index);

    std::string line = std::string(kind_name(bus_kind_)) + " t " + hex(decision);
    if (bus_kind_ == kOpInsert) line += " " + entry_text(bus_entry_);
    if (op.result.found) line += " -> " + entry_text(op.result.entry);
    if (bus_kind_ == kOpExtract && !op.result.found) line += " -> empty";
    if (op.result.removed) line += " removes " + entry_text(op.result.entry);
    if (op.result.pass_start) line += " pass start";
    if (op.result.pass_end) line += " pass end";
    line += ", count " + std::to_string(op.result.count) + ", layout " + model_.layout();
    note(line);

    if (!op.result.model_error.empty()) fail("model", "a consistent model", op.result.model_error);
    const std::string broken = model_.check();
    if (!broken.empty()) fail("model structure", "the organization rules hold in the model", broken);

    last_result_ = op.result;
    inflight_.push_back(op);
    count_log_.push_back({cycle_, op.result.count});
    last_select_ = cycle_;
    bus_kind_    = kOpNone;
    ops_++;
  }

  ExtractRule extract_rule(uint32_t certain_time) const {
    ExtractRule rule;
    for (const Sublist &sub : model_.sublists()) {
      for (const PieoEntry &entry : sub.entries) {
        if (rule.certain) return rule;
        rule.allowed.push_back(entry);
        rule.certain = not_after(entry.elig, certain_time);
      }
    }
    return rule;
  }

  // Checks
  // --------------------------------------------------------------------------

  void check_outputs() {
    const bool ready     = top_->pieo_op_ready;
    const bool ext_valid = top_->pieo_ext_valid;
    const bool ev_valid  = top_->pieo_ev_valid;
    const bool warn      = top_->pieo_pop_warn;

    if (in_reset_) {
      if (ready || ext_valid || ev_valid || warn) {
        fail("outputs in reset", "pieo_op_ready, pieo_ext_valid, pieo_ev_valid and pieo_pop_warn low",
             std::string("ready ") + std::to_string(ready) + " ext_valid " + std::to_string(ext_valid) +
                 " ev_valid " + std::to_string(ev_valid) + " pop_warn " + std::to_string(warn));
      }
      return;
    }

    // Op interval: never ready within 4 cycles of a select, and an offered
    // op is taken as soon as 4 cycles have passed
    if (ready && cycle_ < last_select_ + kOpInterval) {
      fail("op interval", "pieo_op_ready low for " + std::to_string(kOpInterval - 1) + " cycles after a select",
           "high " + std::to_string(cycle_ - last_select_) + " cycles after the select");
      return;
    }
    if (ready) ready_started_ = true;
    if (!ready_started_ && cycle_ > release_ + kReadyLimit) {
      fail("ready after reset", "pieo_op_ready high within " + std::to_string(kReadyLimit) + " cycles of reset",
           "still low");
      return;
    }
    if (ready_started_ && !ready && bus_kind_ != kOpNone && cycle_ >= last_select_ + kOpInterval) {
      fail("op rate", "an offered op taken " + std::to_string(kOpInterval) + " cycles after the select before it",
           "pieo_op_ready low " + std::to_string(cycle_ - last_select_) + " cycles after it");
      return;
    }

    // Pop warning two cycles after an EXTRACT select. A warning for an
    // EXTRACT that finds nothing is accepted, see the case notes.
    bool warn_found = false;
    bool warn_empty = false;
    for (const InFlight &op : inflight_) {
      if (op.result.kind == kOpExtract && op.result.select + kWarnStage == cycle_) {
        (op.result.found ? warn_found : warn_empty) = true;
      }
    }
    if (warn != warn_found && !(warn && warn_empty)) {
      fail("pieo_pop_warn", warn_found ? "high for an EXTRACT in S2 that finds an entry" : "low with no EXTRACT in S2",
           warn ? "high" : "low");
      return;
    }

    // Result and event four cycles after the select
    const InFlight *due = nullptr;
    if (!inflight_.empty() && inflight_.front().result.select + kResultStage == cycle_) due = &inflight_.front();
    const bool expect_ext = due != nullptr && due->result.kind == kOpExtract;
    if (ext_valid != expect_ext) {
      fail("pieo_ext_valid", expect_ext ? "high in S4 of an EXTRACT" : "low without an EXTRACT in S4",
           ext_valid ? "high" : "low");
      return;
    }
    if (ev_valid != (due != nullptr)) {
      fail("pieo_ev_valid", due != nullptr ? std::string("high in S4 of the ") + kind_name(due->result.kind)
                                           : "low without an op in S4",
           ev_valid ? "high" : "low");
      return;
    }
    if (due != nullptr) {
      if (expect_ext) check_extract(*due);
      if (ok()) check_event(due->result);
      inflight_.pop_front();
    }
    if (failed_) return;

    check_count();
    if (failed_) return;
    check_any_elig();
  }

  void check_extract(const InFlight &op) {
    const OpResult &want = op.result;
    const bool found     = top_->pieo_ext_found;
    const PieoEntry seen = decode_entry(get_port(top_->pieo_ext_entry));
    const uint32_t time  = static_cast<uint32_t>(top_->pieo_ext_time);
    const std::string expected = want.found ? entry_text(want.entry) : "an empty result";
    std::string seen_text      = found ? entry_text(seen) : "an empty result";

    // The returned time is clamped at this op's t. The stored time may also
    // carry the clamp of a neighbour row that an earlier op read.
    const auto clamp = [&](uint32_t elig) { return lags(elig, want.time) ? want.time - kLagLimit : elig; };
    bool same = found == want.found;
    if (same && found) {
      same = seen.queue == want.entry.queue && seen.gen == want.entry.gen && seen.rank == want.entry.rank &&
             seen.index == want.entry.index &&
             (seen.elig == clamp(want.entry.elig) || seen.elig == clamp(want.entry.elig_latest));
    }
    if (!same) {
      seen_text += interface_verdict(op, found, seen);
      fail("EXTRACT result (microarchitecture 5.2, 5.3)", expected + " at t " + hex(want.time), seen_text);
      return;
    }
    if (found && time != want.time) {
      fail("pieo_ext_time", "decision time " + hex(want.time), hex(time));
      return;
    }
    const uint32_t match = found ? model_.slots().match(seen) & clean_slots() : 0;
    if (match != 0) {
      fail("EXTRACT after a clean pass (microarchitecture 5.2)", "no entry of flush slots " + hex(match),
           entry_text(seen));
    }
  }

  // Whether a result that differs from the model still meets the extract
  // rule and lag of the interface specification
  std::string interface_verdict(const InFlight &op, bool found, const PieoEntry &seen) const {
    if (!found) return op.rule.certain ? "; an entry eligible 7 cycles before was passed over (interface 6.3)"
                                       : "; meets the interface rule (6.3)";
    if (!not_after(seen.elig, op.result.time)) return "; not eligible at t (interface 6.3)";
    for (const PieoEntry &entry : op.rule.allowed) {
      if (entry.index == seen.index) return "; meets the interface rule (6.3)";
    }
    if (!op.rule.certain) return "; meets the interface rule if the entry was held (6.3)";
    return "; passes over an entry eligible 7 cycles before, or was not in the list (interface 6.3)";
  }

  void check_event(const OpResult &want) {
    const uint32_t seen     = top_->pieo_ev_seen;
    const bool pass_start   = top_->pieo_ev_pass_start;
    const bool pass_end     = top_->pieo_ev_pass_end;
    const bool removed      = top_->pieo_ev_removed;
    const std::string which = std::string(kind_name(want.kind)) + " of cycle " + std::to_string(want.select);

    if ((seen & want.seen_min) != want.seen_min || (seen & ~want.seen_max) != 0) {
      fail("pieo_ev_seen of the " + which + " (microarchitecture 5.2)",
           "slots " + hex(want.seen_min) + " set, none outside " + hex(want.seen_max), hex(seen));
      return;
    }
    if (pass_start != want.pass_start || pass_end != want.pass_end || removed != want.removed) {
      char expected[80];
      char shown[80];
      std::snprintf(expected, sizeof expected, "pass_start %d pass_end %d removed %d", want.pass_start,
                    want.pass_end, want.removed);
      std::snprintf(shown, sizeof shown, "pass_start %d pass_end %d removed %d", pass_start, pass_end, removed);
      fail("op event of the " + which + " (microarchitecture 5.3)", expected, shown);
      return;
    }
    watch_event(seen, pass_start, pass_end, which);
  }

  // A pass that starts after a slot was set removes every entry of the
  // slot and never reports it, and nor does any op after that pass.
  void watch_event(uint32_t seen, bool pass_start, bool pass_end, const std::string &which) {
    for (int slot = 0; slot < kFlushSlots && ok(); slot++) {
      int &state = watch_[slot];
      if (state == kWatchArmed && pass_start) state = kWatchPass;
      if ((state == kWatchPass || state == kWatchClean) && (seen >> slot & 1)) {
        fail("pieo_ev_seen of the " + which + " (microarchitecture 5.2)",
             "slot " + std::to_string(slot) + " clear in and after the first pass started after its set",
             hex(seen));
        return;
      }
      if (state != kWatchPass || !pass_end) continue;
      state = kWatchClean;
      model_.cover.clean_passes++;
      for (const PieoEntry &entry : model_.in_order()) {
        if (model_.slots().match(entry) >> slot & 1) {
          fail("model after a clean pass", "no entry of slot " + std::to_string(slot), entry_text(entry));
          return;
        }
      }
    }
  }

  // pieo_count includes an op from its S4 on
  void check_count() {
    while (!count_log_.empty() && count_log_.front().first + kResultStage <= cycle_) {
      settled_count_ = count_log_.front().second;
      count_log_.pop_front();
    }
    const size_t count = top_->pieo_count;
    if (count != settled_count_) {
      fail("pieo_count (microarchitecture 5.3)", std::to_string(settled_count_) + " from S4 of each op",
           std::to_string(count));
    }
  }

  // With no op for 10 cycles, pieo_any_elig must be high when an entry was
  // eligible 7 cycles ago and low when none is eligible now.
  void check_any_elig() {
    if (cycle_ < last_select_ + kQuietCycles || cycle_ < release_ + kQuietCycles) return;
    const bool any_elig = top_->pieo_any_elig;
    bool now            = false;
    bool before         = false;
    for (const Sublist &sub : model_.sublists()) {
      for (const PieoEntry &entry : sub.entries) {
        now |= not_after(entry.elig, time_at(cycle_));
        before |= not_after(entry.elig, time_at(cycle_ - kLagCycles));
      }
    }
    if (any_elig && !now) fail("pieo_any_elig", "low while no entry is eligible", "high");
    if (!any_elig && before) fail("pieo_any_elig", "high while an entry has been eligible for 7 cycles", "low");
  }

  VerilatedContext *context_;
  Vjf_shp_pieo *top_;
  PieoModel model_;
  Random random_;
  Random noise_;

  std::string name_;
  uint64_t seed_ = 0;
  bool failed_   = false;
  bool verbose_  = false;
  int failures_  = 0;
  std::deque<std::string> history_;

  int64_t cycle_  = 0;
  uint64_t time_  = 0;
  uint64_t times_[kTimeRing] = {};
  int step_min_   = 0;
  int step_max_   = 0;

  bool in_reset_      = false;
  int64_t release_    = 0;
  bool ready_started_ = false;

  int bus_kind_ = kOpNone;
  PieoEntry bus_entry_;
  int64_t last_select_ = kLongAgo;
  OpResult last_result_;
  std::deque<InFlight> inflight_;
  std::deque<std::pair<int64_t, size_t>> count_log_;
  size_t settled_count_ = 0;
  std::deque<uint32_t> free_index_;
  uint64_t ops_ = 0;
  int watch_[kFlushSlots] = {};
};

// ============================================================================
// Reporting
// ============================================================================

static void report(PieoBench &bench, const std::string &name, uint64_t seed) {
  const PieoCover &cover = bench.cover();
  std::printf("%s stream %s seed %" PRIu64 ": %" PRIu64 " ops, %" PRId64 " cycles, peak %" PRId64
              " entries in %" PRId64 " sublists\n",
              bench.ok() ? "done" : "failed", name.c_str(), seed, bench.ops(), bench.now(), cover.max_count,
              cover.max_rows);
}

struct CoverNeed {
  const char *name;
  int64_t PieoCover::*count;
  int64_t least;
};

// A stream that did not reach the cases it was written for fails.
static void need_cover(PieoBench &bench, const std::vector<CoverNeed> &needs) {
  for (const CoverNeed &need : needs) {
    const int64_t count = bench.cover().*(need.count);
    std::printf("COVER %s %s %" PRId64 "\n", kBuildName, need.name, count);
    if (bench.ok() && count < need.least) {
      bench.fail("cover " + std::string(need.name), "at least " + std::to_string(need.least),
                 std::to_string(count));
    }
  }
}

static const CoverNeed kCoverFields[] = {
    {"pass_on_next", &PieoCover::pass_on_next, 0},     {"new_row_tail", &PieoCover::new_row_tail, 0},
    {"new_row_middle", &PieoCover::new_row_middle, 0}, {"merge_next", &PieoCover::merge_next, 0},
    {"merge_prev", &PieoCover::merge_prev, 0},         {"dropped_beside", &PieoCover::dropped_beside, 0},
    {"pending_changed", &PieoCover::pending_changed, 0}, {"scrub_removed", &PieoCover::scrub_removed, 0},
    {"moved_flushed", &PieoCover::moved_flushed, 0},   {"seen_events", &PieoCover::seen_events, 0},
    {"clamps", &PieoCover::clamps, 0},                 {"equal_rank_passed", &PieoCover::equal_rank_passed, 0},
    {"scrub_repeats", &PieoCover::scrub_repeats, 0},   {"insert_drops", &PieoCover::insert_drops, 0},
    {"clean_passes", &PieoCover::clean_passes, 0}};

static void add_cover(PieoCover &total, const PieoCover &part) {
  for (const CoverNeed &field : kCoverFields) total.*(field.count) += part.*(field.count);
  total.max_rows  = std::max(total.max_rows, part.max_rows);
  total.max_count = std::max(total.max_count, part.max_count);
}

// Cover summed over the random streams of a test
static bool need_total(const PieoCover &total, const std::vector<CoverNeed> &needs) {
  bool met = true;
  for (const CoverNeed &need : needs) {
    const int64_t count = total.*(need.count);
    std::printf("COVER %s total %s %" PRId64 "\n", kBuildName, need.name, count);
    if (count < need.least) {
      std::printf("FAIL random streams reached %s %" PRId64 " times, at least %" PRId64 " needed\n", need.name,
                  count, need.least);
      met = false;
    }
  }
  return met;
}

// ============================================================================
// Directed streams
// ============================================================================

constexpr uint32_t kR = kRowEntries;

static std::string layout_of(std::initializer_list<std::pair<int, int>> sublists) {
  std::string text;
  for (const auto &sub : sublists) {
    if (!text.empty()) text += ' ';
    text += std::to_string(sub.first) + ':' + std::to_string(sub.second);
  }
  return text;
}

// Inserts count entries of ranks first, first + stride, ... eligible now
static void fill_ranks(PieoBench &bench, uint32_t first, uint32_t stride, uint32_t count, uint32_t queue = 0) {
  for (uint32_t i = 0; i < count && bench.ok(); i++) {
    bench.insert(bench.entry(first + i * stride, bench.ago(1), queue + i, 0));
  }
}

// Extracts count entries and checks that the model returns the given
// ranks in order, which keeps each scenario honest about its structure
static void extract_ranks(PieoBench &bench, std::initializer_list<uint32_t> ranks) {
  for (uint32_t rank : ranks) {
    const OpResult result = bench.extract();
    bench.expect(result.found && result.entry.rank == rank, "EXTRACT of rank " + std::to_string(rank));
  }
}

// Every op kind on a short list, the empty list and a SCRUB pass
static void basic_ops(PieoBench &bench, uint64_t seed) {
  bench.start("basic_ops", seed, 1000);
  bench.set_step(1, 3);

  bench.expect(!bench.extract().found, "EXTRACT of the empty list is empty");
  bench.insert(bench.entry(30, bench.ago(5), 1, 0));
  bench.insert(bench.entry(10, bench.ago(5), 2, 1));
  bench.insert(bench.entry(20, bench.ago(5), 3, 2));
  bench.insert(bench.entry(20, bench.ago(5), 4, 3));
  bench.idle(12);
  for (int i = 0; i < kRows + 1 && bench.ok(); i++) bench.scrub();
  extract_ranks(bench, {10, 20, 20, 30});
  bench.expect(!bench.extract().found, "EXTRACT of the emptied list is empty");
  bench.insert(bench.entry(0, bench.ago(1), 5, 0));
  bench.insert(bench.entry(0xFFFF, bench.ago(1), 6, 0));
  bench.insert(bench.entry(0, bench.ago(1), 7, 0));
  extract_ranks(bench, {0, 0, 0xFFFF});
  bench.quiesce();
  report(bench, "basic_ops", seed);
}

// A full sublist takes an INSERT at the tail of the pointer array (new
// row) and at its head (pass-on into the next sublist). The full build
// also makes a new row between two full sublists.
static void full_sublists(PieoBench &bench, uint64_t seed) {
  bench.start("full_sublists", seed, 50000);
  bench.set_step(0, 2);

  fill_ranks(bench, 100, 16, kR);
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}}));
  bench.insert(bench.entry(100 + 16 * kR, bench.ago(1), 1, 1));
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, 1}}));
  bench.insert(bench.entry(50, bench.ago(1), 2, 1));
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, 2}}));

  if (2 * kR + 1 <= static_cast<uint32_t>(kCapacity)) {
    fill_ranks(bench, 100 + 16 * kR + 1, 1, kR - 2, 3);
    bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, static_cast<int>(kR)}}));
    bench.insert(bench.entry(99 + 16 * kR - 16, bench.ago(1), 4, 2));
    bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {2, 1}, {1, static_cast<int>(kR)}}));
  }
  bench.drain();
  need_cover(bench, {{"full_head", &PieoCover::full_head, 1},
                     {"full_tail", &PieoCover::full_tail, 1},
                     {"pass_on_next", &PieoCover::pass_on_next, 1},
                     {"new_row_tail", &PieoCover::new_row_tail, 1},
                     {"new_row_middle", &PieoCover::new_row_middle, kR < 8 ? 0 : 1}});
  report(bench, "full_sublists", seed);
}

// Equal ranks across a sublist boundary, moved by pass-on and by merge,
// leave in insertion order.
static void equal_ranks(PieoBench &bench, uint64_t seed) {
  bench.start("equal_ranks", seed, 7777);
  bench.set_step(0, 1);
  const uint32_t tail = std::min<uint32_t>(kR - 1, static_cast<uint32_t>(kCapacity) - kR - 1);

  // R + tail entries of rank 100, then one of rank 50 that pushes the
  // youngest of the first sublist in front of the second
  for (uint32_t i = 0; i < kR + tail && bench.ok(); i++) bench.insert(bench.entry(100, bench.ago(1), i, i));
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, static_cast<int>(tail)}}));
  bench.insert(bench.entry(50, bench.ago(1), 7, 3));
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, static_cast<int>(tail) + 1}}));
  bench.expect(bench.cover().equal_rank_passed >= 2, "equal ranks passed on");

  // Another rank 100 goes behind every rank 100
  extract_ranks(bench, {50});
  bench.insert(bench.entry(100, bench.ago(1), 9, 1));
  bench.drain();

  // R + 1 equal ranks, then removals that merge the second sublist back
  for (uint32_t i = 0; i < kR + 1 && bench.ok(); i++) bench.insert(bench.entry(200, bench.ago(1), i, 0));
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, 1}}));
  bench.extract();
  bench.expect_layout(layout_of({{1, static_cast<int>(kR)}}));
  bench.insert(bench.entry(200, bench.ago(1), 1, 1));
  bench.drain();
  need_cover(bench, {{"equal_rank_passed", &PieoCover::equal_rank_passed, 2},
                     {"merge_next", &PieoCover::merge_next, 1}});
  report(bench, "equal_ranks", seed);
}

// EXTRACTs that merge a sublist with the next and with the previous one,
// and that empty a sublist beside a full one or alone. SCRUBs of flushed
// entries show which row holds the sublist left behind.
static void extract_merges(PieoBench &bench, uint64_t seed) {
  bench.start("extract_merges", seed, 123456);
  bench.set_step(0, 1);
  const int full = static_cast<int>(kR);

  // Merge with the next sublist, kept in the higher row 1
  fill_ranks(bench, 10, 10, kR + 1);
  bench.expect_layout(layout_of({{0, full}, {1, 1}}));
  bench.extract();
  bench.expect_layout(layout_of({{1, full}}));
  const PieoEntry merged = bench.model().sublists()[0].entries.back();
  bench.set_slot(7, merged.queue, merged.gen);
  while (bench.ok() && bench.model().scrub_row() != 2) bench.scrub();
  bench.expect(bench.cover().scrub_removed == 1, "SCRUB of row 1 removes the merged entry");
  bench.clear_slots();
  bench.drain();

  // A first sublist emptied beside a full second one is dropped, and the
  // second one stays in row 1
  const uint32_t second = std::min<uint32_t>(kR, static_cast<uint32_t>(kCapacity) - kR);
  fill_ranks(bench, 10, 10, kR + second);
  bench.expect_layout(layout_of({{0, full}, {1, static_cast<int>(second)}}));
  for (uint32_t i = 0; i + 1 < kR && bench.ok(); i++) bench.extract();
  bench.expect_layout(layout_of({{0, 1}, {1, static_cast<int>(second)}}));
  bench.extract();
  bench.expect_layout(layout_of({{1, static_cast<int>(second)}}));
  const PieoEntry kept = bench.model().sublists()[0].entries[1];
  bench.set_slot(6, kept.queue, kept.gen);
  for (int i = 0; i < kRows && bench.ok(); i++) bench.scrub();
  bench.expect(bench.cover().scrub_removed == 2, "SCRUB of row 1 removes the flushed entry");
  bench.clear_slots();
  bench.drain();

  // Merge with the previous sublist: a first sublist of future entries, one
  // of them removed by SCRUB, and two eligible entries behind it. The merge
  // keeps row 1, which the pass has visited, and the second entry is
  // flushed, so the EXTRACT reports it.
  bench.quiesce();
  while (bench.ok() && bench.model().scrub_row() != 0) bench.scrub();
  for (uint32_t i = 0; i < kR && bench.ok(); i++) {
    bench.insert(bench.entry(10 + i, bench.ahead(1000000), i == 1 ? 1 : 0, i == 1 ? 1 : 0));
  }
  bench.insert(bench.entry(500, bench.ago(1), 2, 0));
  bench.insert(bench.entry(501, bench.ago(1), 3, 2));
  bench.expect_layout(layout_of({{0, full}, {1, 2}}));
  bench.set_slot(0, 1, 1);
  bench.scrub();
  bench.scrub();
  bench.set_slot(1, 3, 2);
  bench.expect_layout(layout_of({{0, full - 1}, {1, 2}}));
  const OpResult backwards = bench.extract();
  bench.expect(backwards.found && backwards.entry.rank == 500, "EXTRACT of rank 500 from the second sublist");
  bench.expect(backwards.seen_min == 2 && backwards.seen_max == 2, "the EXTRACT reports slot 1 in row 1");
  bench.expect_layout(layout_of({{1, full}}));
  bench.clear_slots();

  // The first sublist of future entries stays, the emptied one beside it
  // is dropped
  extract_ranks(bench, {501});
  bench.insert(bench.entry(14, bench.ahead(1000000), 5, 0));
  bench.insert(bench.entry(600, bench.ago(1), 4, 0));
  bench.expect_layout(layout_of({{1, full}, {0, 1}}));
  bench.idle(10);
  extract_ranks(bench, {600});
  bench.expect_layout(layout_of({{1, full}}));
  bench.expect(!bench.extract().found, "no eligible entry left");

  // A sole sublist emptied by EXTRACT is dropped
  bench.drain();
  bench.insert(bench.entry(1, bench.ago(1), 1, 0));
  bench.extract();
  bench.expect_layout("");
  bench.quiesce();
  need_cover(bench, {{"merge_next", &PieoCover::merge_next, 1},
                     {"merge_prev", &PieoCover::merge_prev, 1},
                     {"dropped_beside", &PieoCover::dropped_beside, 2},
                     {"dropped", &PieoCover::dropped, 3},
                     {"empty_extracts", &PieoCover::empty_extracts, 1}});
  report(bench, "extract_merges", seed);
}

// Rows in use up to the most that the capacity allows. The small build
// reaches 3 of its 4 rows and the full build 127 of its 128, with the
// pattern 1, 64, 1, ..., 64, 1. Everything then leaves in rank order.
static void last_row(PieoBench &bench, uint64_t seed) {
  bench.start("last_row", seed, 99);
  bench.set_step(0, 1);
  const int rows_max = kRows - 1;

  if (kR == 4) {
    fill_ranks(bench, 100, 100, 2 * kR);
    for (int i = 0; i < 2 && bench.ok(); i++) bench.extract();
    bench.insert(bench.entry(5000, bench.ago(1), 1, 0));
    bench.expect_layout("0:2 1:4 2:1");
  } else {
    // 64 full sublists, then the first drained to one entry, then one
    // INSERT at the tail of each full sublist with a full next one, then
    // one at the end
    const uint32_t stride = 8;
    for (uint32_t i = 0; i < 64 * kR && bench.ok(); i++) {
      bench.insert(bench.entry(stride * (i + 1), bench.ago(1), i, 0));
    }
    for (uint32_t i = 0; i + 1 < kR && bench.ok(); i++) bench.extract();
    for (uint32_t sub = 1; sub + 1 < 64 && bench.ok(); sub++) {
      bench.insert(bench.entry(stride * (sub * kR + kR) + 1, bench.ago(1), sub, 1));
    }
    bench.insert(bench.entry(0xFFFF, bench.ago(1), 0, 2));
  }
  bench.expect(static_cast<int>(bench.model().sublists().size()) == rows_max,
               std::to_string(rows_max) + " rows in use");
  bench.idle(10);
  bench.drain();
  need_cover(bench, {{"max_rows", &PieoCover::max_rows, rows_max}});
  report(bench, "last_row", seed);
}

// SCRUB passes: pass events, removal of one matching entry per SCRUB, no
// match on another generation or an unused slot, and the seen flags
static void flush_matches(PieoBench &bench, uint64_t seed) {
  bench.start("flush_matches", seed, 3000);
  bench.set_step(0, 3);

  // Entries of queue 1 in generations 0 and 1, and of queue 2
  for (uint32_t i = 0; i < std::min<uint32_t>(kR, 4) && bench.ok(); i++) {
    bench.insert(bench.entry(100 + i, bench.ago(1), 1, i & 1));
  }
  bench.insert(bench.entry(50, bench.ago(1), 2, 3));

  // Slot 2 names queue 1 generation 0, slot 5 is unused but matches queue 2
  FlushSlots slots;
  slots.valid    = 1u << 2;
  slots.queue[2] = 1;
  slots.gen[2]   = 0;
  slots.queue[5] = 2;
  slots.gen[5]   = 3;
  bench.set_slots(slots);

  // Two passes. Each SCRUB of a row removes one match.
  for (int i = 0; i < 2 * kRows + 8 && bench.ok() && bench.cover().pass_ends < 2; i++) bench.scrub();
  bench.expect(bench.cover().scrub_removed == 2, "two entries of queue 1 generation 0 removed");
  bench.expect(bench.cover().pass_ends == 2, "two passes");

  // Once the pass has visited the row of queue 2, an INSERT into that row
  // reports it, and an EXTRACT that takes the entry reports nothing
  const int row = bench.model().sublists()[0].row;
  while (bench.ok() && bench.model().scrub_row() <= row) bench.scrub();
  bench.set_slot(6, 2, 3);
  const OpResult inserted = bench.insert(bench.entry(60, bench.ago(1), 3, 0));
  bench.expect(inserted.seen_min == (1u << 6), "the INSERT into the visited row reports slot 6");
  const OpResult taken = bench.extract();
  bench.expect(taken.found && taken.entry.queue == 2, "the EXTRACT takes the entry of slot 6");
  bench.expect(taken.seen_max == 0, "the EXTRACT reports nothing");
  bench.drain();
  need_cover(bench, {{"scrub_removed", &PieoCover::scrub_removed, 2},
                     {"seen_events", &PieoCover::seen_events, 1},
                     {"scrub_unused_row", &PieoCover::scrub_unused_row, 1}});
  report(bench, "flush_matches", seed);
}

// Flushed entries moved by merge and dropped by an INSERT that would pass
// them on. Neither ever lands in a row that the running pass has visited.
static void scrub_moved(PieoBench &bench, uint64_t seed) {
  bench.start("scrub_moved", seed, 20000);
  bench.set_step(0, 2);
  const uint32_t flushed_queue = 5;
  const int full               = static_cast<int>(kR);

  // Merge: the flushed entry sits alone in row 1 behind a full row 0 that
  // the pass has visited. The merge keeps row 1, and the SCRUB of row 1
  // removes the entry in the same pass.
  fill_ranks(bench, 10, 10, kR);
  bench.insert(bench.entry(1000, bench.ago(1), flushed_queue, 2));
  bench.expect_layout(layout_of({{0, full}, {1, 1}}));
  bench.set_slot(0, flushed_queue, 2);
  while (bench.ok() && bench.model().scrub_row() != 0) bench.scrub();
  bench.scrub();
  const OpResult merge = bench.extract();
  bench.expect(merge.seen_max == 0, "the merge into row 1 reports nothing");
  bench.expect_layout(layout_of({{1, full}}));
  const OpResult removed = bench.scrub();
  bench.expect(removed.removed && removed.entry.queue == flushed_queue, "the SCRUB of row 1 removes the entry");
  bench.clear_slots();
  bench.drain();

  // Pass-on: the flushed entry is last in a full row 0 and would move to
  // the front of row 1. The INSERT drops it, row 0 stays full and the
  // count stays.
  fill_ranks(bench, 10, 10, kR - 1);
  bench.insert(bench.entry(900, bench.ago(1), flushed_queue, 3));
  bench.insert(bench.entry(1000, bench.ago(1), 6, 0));
  bench.expect_layout(layout_of({{0, full}, {1, 1}}));
  while (bench.ok() && bench.model().scrub_row() != 1) bench.scrub();
  bench.set_slot(3, flushed_queue, 3);
  const OpResult dropped = bench.insert(bench.entry(5, bench.ago(1), 7, 0));
  bench.expect(dropped.removed && dropped.entry.rank == 900, "the INSERT drops the flushed rank 900");
  bench.expect(dropped.seen_max == 0, "the INSERT reports nothing");
  bench.expect(dropped.count == kR + 1, "the count is unchanged");
  bench.expect_layout(layout_of({{0, full}, {1, 1}}));
  const OpResult next = bench.scrub();
  bench.expect(!next.removed, "the SCRUB of row 1 finds nothing");
  bench.clear_slots();
  bench.drain();

  // The INSERT's own entry goes last and is passed on like any new entry,
  // here to the lowest free row, which the pass has visited
  fill_ranks(bench, 10, 10, kR);
  while (bench.ok() && bench.model().scrub_row() != 2) bench.scrub();
  bench.set_slot(5, 3, 1);
  const OpResult own = bench.insert(bench.entry(60000, bench.ago(1), 3, 1));
  bench.expect(!own.removed && own.seen_min == (1u << 5), "the INSERT passes its own entry on and reports it");
  bench.expect_layout(layout_of({{0, full}, {1, 1}}));
  bench.clear_slots();
  bench.drain();
  need_cover(bench, {{"insert_drops", &PieoCover::insert_drops, 1},
                     {"moved_flushed", &PieoCover::moved_flushed, 1},
                     {"scrub_removed", &PieoCover::scrub_removed, 1}});
  report(bench, "scrub_moved", seed);
}

// A full row below an unused row that the pass has visited: the INSERT
// drops the flushed last entry instead of taking the lowest free row,
// which lies behind the SCRUB pointer. Full build only.
static void scrub_passed_row(PieoBench &bench, uint64_t seed) {
  bench.start("scrub_passed_row", seed, 70000);
  bench.set_step(0, 2);
  const uint32_t flushed_queue = 9;
  const int full               = static_cast<int>(kR);

  // Rows 0, 1 and 2 full by ascending ranks with the flushed entry last in
  // row 2, then row 0 drained and dropped
  for (uint32_t i = 0; i < 3 * kR - 1 && bench.ok(); i++) {
    bench.insert(bench.entry(16 * (i + 1), bench.ago(1), 100 + i % 50, 0));
  }
  bench.insert(bench.entry(16 * 3 * kR, bench.ago(1), flushed_queue, 2));
  for (uint32_t i = 0; i < kR && bench.ok(); i++) bench.extract();
  bench.expect_layout(layout_of({{1, full}, {2, full}}));

  // A pass starts after the slot is set and scrubs rows 0 and 1
  bench.set_slot(4, flushed_queue, 2);
  while (bench.ok() && bench.model().scrub_row() != 0) bench.scrub();
  bench.scrub();
  bench.scrub();

  const OpResult dropped = bench.insert(bench.entry(16 * 3 * kR - 1, bench.ago(1), 1, 0));
  bench.expect(dropped.removed && dropped.entry.queue == flushed_queue, "the INSERT drops the flushed entry");
  bench.expect(dropped.seen_max == 0, "the INSERT reports nothing");
  bench.expect_layout(layout_of({{1, full}, {2, full}}));
  while (bench.ok() && bench.model().scrub_row() != 0) bench.scrub();
  bench.expect(bench.cover().scrub_removed == 0, "no SCRUB finds the entry");
  bench.quiesce();
  bench.expect((bench.clean_slots() >> 4 & 1) != 0, "the pass ends clean for slot 4");
  bench.clear_slots();
  bench.drain();
  report(bench, "scrub_passed_row", seed);
}

// A SCRUB that leaves a flushed entry in its row keeps the pointer, so a
// row with n flushed entries takes n SCRUBs and the pass end moves out by
// the repeats. Pass start comes with the first SCRUB of row 0 only.
static void scrub_repeat(PieoBench &bench, uint64_t seed) {
  bench.start("scrub_repeat", seed, 40000);
  bench.set_step(0, 2);
  const uint32_t rank_step = 10;

  // Two flushed entries in each of rows 0 and 1. The second removal from
  // row 0 merges it into row 1, which then holds all of the rest.
  while (bench.ok() && bench.model().scrub_row() != 0) bench.scrub();
  for (uint32_t i = 0; i < kR + 2 && bench.ok(); i++) {
    const bool flushed = i == 1 || i == 3 || i >= kR;
    const uint32_t queue = i >= kR ? 5 : (flushed ? 1 : 2);
    const uint32_t gen   = flushed ? (i >= kR ? 2 : 1) : 0;
    bench.insert(bench.entry(rank_step * (i + 1), bench.ahead(1000000), queue, gen));
  }
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, 2}}));
  FlushSlots slots;
  slots.valid    = 1u << 0 | 1u << 3;
  slots.queue[0] = 1;
  slots.gen[0]   = 1;
  slots.queue[3] = 5;
  slots.gen[3]   = 2;
  bench.set_slots(slots);

  struct Step {
    int row;
    bool removed;
    bool start;
  };
  const Step merge_steps[] = {{0, true, true}, {0, true, false}, {1, true, false}, {1, true, false}};
  for (const Step &want : merge_steps) {
    const int row         = bench.model().scrub_row();
    const OpResult result = bench.scrub();
    bench.expect(row == want.row && result.removed == want.removed && result.pass_start == want.start &&
                     !result.pass_end,
                 "SCRUB of row " + std::to_string(want.row) + (want.removed ? " removes" : " finds nothing"));
  }
  bench.expect(bench.cover().merge_next == 1 && bench.cover().scrub_repeats == 2, "one merge and two repeats");
  bench.expect_layout(layout_of({{1, static_cast<int>(kR - 2)}}));
  for (int row = 2; row < kRows && bench.ok(); row++) {
    const OpResult result = bench.scrub();
    bench.expect(result.pass_end == (row == kRows - 1),
                 "pass end at the SCRUB of row " + std::to_string(kRows - 1));
  }
  bench.quiesce();
  bench.expect(bench.clean_slots() == slots.valid, "the pass ends clean for both slots");
  bench.clear_slots();
  bench.drain();

  // Three flushed entries in row 0 beside a full row 1: row 0 three times
  for (uint32_t i = 0; i < 2 * kR && bench.ok(); i++) {
    const bool flushed = i >= 1 && i <= 3;
    bench.insert(bench.entry(rank_step * (i + 1), bench.ahead(1000000), flushed ? 4 : 6, flushed ? 3 : 0));
  }
  bench.expect_layout(layout_of({{0, static_cast<int>(kR)}, {1, static_cast<int>(kR)}}));
  bench.set_slot(2, 4, 3);
  int scrubs = 0;
  int starts = 0;
  int ends   = 0;
  int first_end = 0;
  while (bench.ok() && ends == 0 && scrubs < 2 * kRows) {
    const OpResult result = bench.scrub();
    scrubs++;
    starts += result.pass_start;
    ends += result.pass_end;
    if (result.pass_end) first_end = scrubs;
    bench.expect(result.removed == (scrubs <= 3), "SCRUB " + std::to_string(scrubs) + " of the pass");
  }
  bench.expect(starts == 1 && first_end == kRows + 2,
               "one pass start and the pass end at SCRUB " + std::to_string(kRows + 2));
  bench.quiesce();
  bench.expect(bench.clean_slots() == (1u << 2), "the pass ends clean for slot 2");
  bench.clear_slots();
  bench.drain();
  need_cover(bench, {{"scrub_repeats", &PieoCover::scrub_repeats, 4},
                     {"merge_next", &PieoCover::merge_next, 1},
                     {"clean_passes", &PieoCover::clean_passes, 3}});
  report(bench, "scrub_repeat", seed);
}

// Slots set on entries of a busy list, with INSERTs of other entries,
// EXTRACTs and SCRUBs in a random mix. The first pass that starts after
// each set ends clean, whatever pass-ons and merges happen on the way.
static void flush_clean(PieoBench &bench, uint64_t seed) {
  bench.start("flush_clean", seed, 900000);
  bench.set_step(0, 3);
  Random &random = bench.random();
  const uint32_t queues = 1u << kQueueBits;
  int64_t rounds        = 0;
  const auto elig       = [&] {
    return random.chance(0.5) ? bench.ago(1) : bench.ahead(static_cast<uint32_t>(random.range(100, 4000)));
  };

  for (int round = 0; round < 12 && bench.ok(); round++) {
    while (bench.ok() && static_cast<int>(bench.size()) < kCapacity * 3 / 4) {
      bench.insert(bench.entry(static_cast<uint32_t>(random.below(64)), elig(),
                               static_cast<uint32_t>(random.below(queues)), static_cast<uint32_t>(random.below(4))));
    }
    const int skip = static_cast<int>(random.below(kRows));
    for (int i = 0; i < skip && bench.ok(); i++) bench.scrub();

    // Up to three slots, each on the queue and generation of a live entry
    const std::vector<PieoEntry> live = bench.model().in_order();
    FlushSlots slots;
    const int used = static_cast<int>(random.range(1, 3));
    for (int i = 0; i < used && !live.empty(); i++) {
      const int slot        = static_cast<int>(random.below(kFlushSlots));
      const PieoEntry &pick = live[random.below(live.size())];
      slots.valid |= 1u << slot;
      slots.queue[slot] = pick.queue;
      slots.gen[slot]   = pick.gen;
    }
    bench.set_slots(slots);

    for (int guard = 0; bench.ok() && bench.clean_slots() != slots.valid; guard++) {
      if (guard > 8 * kRows + 200) {
        bench.fail("flush_clean progress", "every slot clean within two passes", hex(bench.clean_slots()));
        break;
      }
      bench.wait_gap(static_cast<int>(random.range(kOpInterval, 6)));
      const int draw = static_cast<int>(random.below(100));
      if (draw < 35 && bench.can_insert()) {
        PieoEntry entry;
        do {
          entry.queue = static_cast<uint32_t>(random.below(queues));
          entry.gen   = static_cast<uint32_t>(random.below(4));
        } while (slots.match(entry) != 0);
        bench.insert(bench.entry(static_cast<uint32_t>(random.below(64)), elig(), entry.queue, entry.gen));
      } else if (draw < 60) {
        bench.extract();
      } else {
        bench.scrub();
      }
    }
    rounds++;
  }
  bench.clear_slots();
  bench.drain();
  need_cover(bench, {{"clean_passes", &PieoCover::clean_passes, rounds}});
  report(bench, "flush_clean", seed);
}

// No entry eligible, then time reaching the eligibility time while ops are
// in flight. An INSERT, a SCRUB or an EXTRACT writes the row with t just
// before the entries become eligible, and an EXTRACT follows 4 to 8 cycles
// later. Up to 6 cycles the row is still pending and counts as not
// eligible.
static void elig_in_flight(PieoBench &bench, uint64_t seed) {
  bench.start("elig_in_flight", seed, 0xFFFF0000ull);

  for (int gap = kOpInterval; gap <= kLagCycles + 1 && bench.ok(); gap++) {
    for (int kind = 0; kind < 3 && bench.ok(); kind++) {
      bench.set_step(0, 0);
      bench.quiesce();
      const uint32_t due = bench.ahead(100);
      for (uint32_t i = 0; i < 3 && bench.ok(); i++) bench.insert(bench.entry(20 + 20 * i, due + i, i, 0));
      if (kind == 2) bench.insert(bench.entry(10, bench.ago(1), 3, 0));
      while (kind == 1 && bench.ok() && bench.model().scrub_row() != bench.model().sublists()[0].row) {
        bench.scrub();
      }
      bench.quiesce();
      if (kind != 2) bench.expect(!bench.extract().found, "nothing eligible yet");
      bench.quiesce();

      // Time moves 1 ns per cycle, so the writing op has t = due - 3
      bench.set_step(1, 1);
      while (bench.ok() && static_cast<int32_t>(due - bench.now32()) > 3) bench.idle(1);
      if (kind == 0) bench.insert(bench.entry(80, bench.ahead(1000), 4, 0));
      if (kind == 1) bench.scrub();
      if (kind == 2) bench.expect(bench.extract().found, "the writing EXTRACT takes the eligible entry");
      bench.wait_gap(gap);
      const OpResult late = bench.extract();
      bench.expect(late.found == (gap >= kLagCycles),
                   "EXTRACT " + std::to_string(gap) + " cycles behind the write finds " +
                       (gap >= kLagCycles ? "an entry" : "nothing"));
      bench.wait_gap(kOpInterval);
      bench.extract();
      bench.drain();
    }
  }

  // EXTRACTs back to back while the time passes the eligibility times, with
  // INSERTs in between
  bench.quiesce();
  bench.set_step(0, 0);
  for (uint32_t i = 0; i < std::min<uint32_t>(6, kCapacity); i++) {
    bench.insert(bench.entry(10 * i, bench.ahead(40 + 3 * i), i, 0));
  }
  bench.set_step(1, 1);
  for (int i = 0; i < 30 && bench.ok(); i++) {
    if (i % 3 == 2 && bench.can_insert()) {
      bench.insert(bench.entry(5, bench.ahead(2), 7, 1));
    } else {
      bench.extract();
    }
  }
  bench.drain();
  need_cover(bench, {{"pending_changed", &PieoCover::pending_changed, 9},
                     {"empty_extracts", &PieoCover::empty_extracts, 9}});
  report(bench, "elig_in_flight", seed);
}

// time_ns bits 31:0 wrap with entries waiting on both sides
static void time_wrap(PieoBench &bench, uint64_t seed) {
  const uint64_t base = (uint64_t{0x1234} << 32) | 0xFFFFF000ull;
  bench.start("time_wrap", seed, base);
  bench.set_step(0, 0);
  const uint32_t count = std::min<uint32_t>(kCapacity, 8);
  for (uint32_t i = 0; i < count && bench.ok(); i++) {
    const uint32_t elig = static_cast<uint32_t>(bench.now32() + 0x800 + 0x300 * (i % 4) - 0x100 * (i / 4));
    bench.insert(bench.entry(i & 1 ? 100 - i : 200 + i, elig, i, 0));
  }
  bench.set_step(40, 60);
  for (int i = 0; i < 200 && bench.ok() && !bench.model().empty(); i++) {
    bench.extract();
    if (i % 4 == 0) bench.scrub();
  }
  bench.drain();
  bench.expect((bench.time() >> 32) == 0x1235, "time_ns passed a wrap of bits 31:0");
  report(bench, "time_wrap", seed);
}

// Entries left eligible for more than 2^31 ns: every write of their row
// pulls a time lagging by 2^29 ns or more forward to t - 2^29. Without
// that an entry would look 2^32 - 2^31 ns ahead and stop being eligible.
// SCRUBs run back to back, so every row is written every kRows ops. An
// entry lagging by 2^29 at its INSERT is clamped at once, and one 2^29 +
// 16 ns ahead is not clamped.
static void time_clamp(PieoBench &bench, uint64_t seed) {
  bench.start("time_clamp", seed, 0x7FFFFFF0ull);
  bench.set_step(0, 0);
  const uint32_t count = std::min<uint32_t>(kCapacity - 2, 6);
  for (uint32_t i = 0; i < count && bench.ok(); i++) {
    bench.insert(bench.entry(1000 + i, bench.ago(10 * i), i, 0));
  }
  bench.insert(bench.entry(999, bench.ago(kLagLimit + 5), 6, 0));
  bench.insert(bench.entry(1, bench.ahead(kLagLimit + 16), 7, 0));
  bench.expect(bench.cover().clamps >= 1, "the INSERT clamps a time lagging 2^29 ns");

  const uint64_t start = bench.time();
  bench.set_step(kLagLimit >> 17, kLagLimit >> 17);
  while (bench.ok() && bench.time() - start < (uint64_t{1} << 31) + (uint64_t{1} << 28)) bench.scrub();
  bench.set_step(0, 1);
  bench.drain();
  need_cover(bench, {{"clamps", &PieoCover::clamps, 2 * static_cast<int64_t>(count)}});
  report(bench, "time_clamp", seed);
}

// Reset with ops in flight and an op on the bus, then an op offered in the
// first cycle after the reset
static void reset_traffic(PieoBench &bench, uint64_t seed) {
  bench.start("reset_traffic", seed, 5000);
  bench.set_step(1, 4);
  Random &random = bench.random();
  for (int round = 0; round < 20 && bench.ok(); round++) {
    const int ops = static_cast<int>(random.range(1, 3 * kR));
    for (int i = 0; i < ops && bench.ok(); i++) {
      if (bench.can_insert() && random.chance(0.7)) {
        bench.insert(bench.entry(static_cast<uint32_t>(random.below(64)), bench.ago(2), i, 0));
      } else {
        bench.extract();
      }
    }
    if (round > 0) bench.idle(static_cast<int>(random.below(4)));

    // The op on the bus during the reset is taken after it
    const PieoEntry posted = bench.entry(7, bench.ago(1), 1, 0);
    bench.post(kOpInsert, posted);
    bench.reset(round == 0 ? 1 : static_cast<int>(random.range(1, 3)));
    const OpResult first = bench.issue(kOpInsert, posted);
    bench.expect(first.count == 1, "the list is empty after the reset");
    if (round % 2 == 0) extract_ranks(bench, {7});
  }
  bench.drain();
  report(bench, "reset_traffic", seed);
}

// ============================================================================
// Random streams
// ============================================================================

struct StreamMix {
  int ops            = 3000;
  int insert         = 45;
  int extract        = 40;
  int scrub          = 15;
  int low            = 0;
  int high           = kCapacity;
  uint32_t rank_span = 32;
  int past           = 30;
  int soon           = 30;
  int later          = 40;
  uint32_t soon_span = 40;
  uint32_t later_max = 20000;
  int step_max       = 6;
  int gap_max        = 8;
  int queues         = std::min(1 << kQueueBits, 256);
  double flush_rate  = 0.01;
  double reset_rate  = 0.0;
};

// Slots name entries of the list, half of them in rows that the next few
// SCRUBs reach, or a random queue and generation
static void random_slots(PieoBench &bench, const StreamMix &mix) {
  Random &random = bench.random();
  const PieoModel &model = bench.model();
  std::vector<PieoEntry> all;
  std::vector<PieoEntry> ahead;
  for (const Sublist &sub : model.sublists()) {
    const bool soon = (sub.row - model.scrub_row() + kRows) % kRows < 8;
    for (const PieoEntry &entry : sub.entries) (soon ? ahead : all).push_back(entry);
  }
  all.insert(all.end(), ahead.begin(), ahead.end());

  FlushSlots slots;
  const int used = static_cast<int>(random.below(4));
  for (int i = 0; i < used; i++) {
    const int slot = static_cast<int>(random.below(kFlushSlots));
    slots.valid |= 1u << slot;
    if (!ahead.empty() && random.chance(0.5)) {
      const PieoEntry &pick = ahead[random.below(ahead.size())];
      slots.queue[slot]     = pick.queue;
      slots.gen[slot]       = pick.gen;
    } else if (!all.empty() && random.chance(0.6)) {
      const PieoEntry &pick = all[random.below(all.size())];
      slots.queue[slot]     = pick.queue;
      slots.gen[slot]       = pick.gen;
    } else {
      slots.queue[slot] = static_cast<uint32_t>(random.below(mix.queues));
      slots.gen[slot]   = static_cast<uint32_t>(random.below(4));
    }
  }
  bench.set_slots(slots);
}

static void random_stream(PieoBench &bench, const std::string &name, uint64_t seed, const StreamMix &mix,
                          PieoCover *total = nullptr) {
  Random setup;
  setup.seed(seed * 7 + 3);
  bench.start(name, seed, setup.next() & ((uint64_t{1} << 48) - 1));
  bench.set_step(0, mix.step_max);
  Random &random       = bench.random();
  uint32_t rank_base   = static_cast<uint32_t>(random.below(65536 - mix.rank_span));

  for (int op = 0; op < mix.ops && bench.ok(); op++) {
    if (random.chance(mix.flush_rate)) random_slots(bench, mix);
    if (random.chance(mix.reset_rate)) bench.reset(static_cast<int>(random.range(1, 3)));
    if (random.chance(0.002)) rank_base = static_cast<uint32_t>(random.below(65536 - mix.rank_span));
    bench.wait_gap(static_cast<int>(random.range(kOpInterval, mix.gap_max)));

    const int size  = static_cast<int>(bench.size());
    int insert      = bench.can_insert() && size < mix.high ? mix.insert : 0;
    if (size < mix.low && insert > 0) insert *= 4;
    const int total = insert + mix.extract + mix.scrub;
    const int draw  = static_cast<int>(random.below(total));

    if (draw < insert) {
      uint32_t rank = rank_base + static_cast<uint32_t>(random.below(mix.rank_span));
      if (random.chance(0.02)) rank = random.chance(0.5) ? 0 : 0xFFFF;
      const int when = static_cast<int>(random.below(mix.past + mix.soon + mix.later));
      uint32_t elig  = 0;
      if (when < mix.past) {
        elig = random.chance(0.02) ? bench.ago(kLagLimit + static_cast<uint32_t>(random.below(kLagLimit / 2)))
                                   : bench.ago(static_cast<uint32_t>(random.below(2000)));
      } else if (when < mix.past + mix.soon) {
        elig = bench.ahead(static_cast<uint32_t>(random.below(mix.soon_span)));
      } else {
        elig = bench.ahead(static_cast<uint32_t>(random.range(100, mix.later_max)));
      }
      const uint32_t queue = static_cast<uint32_t>(random.below(mix.queues));
      bench.insert(bench.entry(rank, elig, queue, static_cast<uint32_t>(random.below(4))));
    } else if (draw < insert + mix.extract) {
      bench.extract();
    } else {
      bench.scrub();
    }
  }
  bench.drain();
  need_cover(bench, {{"pass_on_next", &PieoCover::pass_on_next, 1},
                     {"merge_next", &PieoCover::merge_next, 1},
                     {"empty_extracts", &PieoCover::empty_extracts, 1},
                     {"scrub_removed", &PieoCover::scrub_removed, 1},
                     {"seen_events", &PieoCover::seen_events, 1},
                     {"pass_ends", &PieoCover::pass_ends, 1}});
  if (total != nullptr) add_cover(*total, bench.cover());
  report(bench, name, seed);
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vjf_shp_pieo>(context.get());

  uint64_t seed = 1;
  int seeds     = 1;
  bool verbose  = false;
  std::string test;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+seeds=", 7) == 0) seeds = std::atoi(argv[i] + 7);
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strcmp(argv[i], "+verbose") == 0) verbose = true;
  }

  PieoBench bench(context.get(), top.get());
  bench.set_verbose(verbose);
  bool known = false;

  if (test == "directed") {
    known = true;
    basic_ops(bench, seed);
    full_sublists(bench, seed + 1);
    equal_ranks(bench, seed + 2);
    extract_merges(bench, seed + 3);
    last_row(bench, seed + 4);
    flush_matches(bench, seed + 5);
    scrub_moved(bench, seed + 6);
    if (kR >= 8) scrub_passed_row(bench, seed + 7);
    elig_in_flight(bench, seed + 8);
    scrub_repeat(bench, seed + 9);
    flush_clean(bench, seed + 10);
  }
  if (test == "reset") {
    known = true;
    reset_traffic(bench, seed);
    StreamMix mix;
    mix.ops        = kR == 4 ? 4000 : 2000;
    mix.low        = std::min(kCapacity / 2, 256);
    mix.scrub      = 30;
    mix.reset_rate = kR == 4 ? 0.003 : 0.0004;
    random_stream(bench, "random_reset", seed + 1, mix);
  }
  if (test == "time") {
    known = true;
    time_wrap(bench, seed);
    time_clamp(bench, seed + 1);
  }
  bool total_met = true;
  if (test == "random") {
    known = true;
    PieoCover total;
    for (int i = 0; i < seeds; i++) {
      StreamMix mix;
      mix.ops = kR == 4 ? 4000 : 3000;
      random_stream(bench, "random", seed + 10 * i, mix, &total);

      // Tight ranks, times close to now, many flush slot changes
      StreamMix tight = mix;
      tight.rank_span  = 3;
      tight.soon       = 60;
      tight.soon_span  = 12;
      tight.flush_rate = 0.05;
      tight.scrub      = 25;
      random_stream(bench, "random_tight", seed + 10 * i + 1, tight, &total);

      // Occupancy held near the top
      StreamMix dense = mix;
      dense.low       = kCapacity * 3 / 4;
      dense.high      = kCapacity;
      dense.rank_span = 4096;
      dense.scrub     = 20;
      random_stream(bench, "random_dense", seed + 10 * i + 2, dense, &total);
    }
    total_met = need_total(total, {{"new_row_tail", &PieoCover::new_row_tail, 1},
                                   {"new_row_middle", &PieoCover::new_row_middle, kR < 8 ? 0 : 1},
                                   {"merge_prev", &PieoCover::merge_prev, 1},
                                   {"dropped_beside", &PieoCover::dropped_beside, 1},
                                   {"moved_flushed", &PieoCover::moved_flushed, 1},
                                   {"pending_changed", &PieoCover::pending_changed, 1},
                                   {"equal_rank_passed", &PieoCover::equal_rank_passed, 1},
                                   {"clamps", &PieoCover::clamps, 1},
                                   {"scrub_repeats", &PieoCover::scrub_repeats, 1},
                                   {"insert_drops", &PieoCover::insert_drops, 1},
                                   {"clean_passes", &PieoCover::clean_passes, kR < 8 ? 1 : 0}});
  }
  if (test == "fill") {
    // Full list held and drained, full build
    known = true;
    StreamMix fill;
    fill.ops       = 9000;
    fill.insert    = 90;
    fill.extract   = 8;
    fill.scrub     = 2;
    fill.low       = kCapacity;
    fill.rank_span = 65000;
    fill.gap_max   = 5;
    random_stream(bench, "fill_random", seed, fill);
  }

  top->final();
  if (!known) {
    std::printf("FAIL unknown test '%s' (directed, reset, time, random or fill)\n", test.c_str());
    return 1;
  }
  if (bench.failures() != 0) {
    std::printf("FAIL pieo %s %s: %d stream(s) failed\n", kBuildName, test.c_str(), bench.failures());
    return 1;
  }
  if (!total_met) return 1;
  std::printf("PASS pieo %s %s\n", kBuildName, test.c_str());
  return 0;
}
