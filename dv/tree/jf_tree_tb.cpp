// ============================================================================
// jf_tree_tb.cpp : PIFO tree testbench against an ideal PIFO
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjf_tree.h"
#include "Vjf_tree__Dpi.h"
#include "jf_tree_model.h"
#include "svdpi.h"
#include "verilated.h"

// ============================================================================
// Random numbers
// ============================================================================

class Random {
 public:
  void seed(uint64_t value) { state_ = value * 0x9E3779B97F4A7C15ull + 1; }

  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  uint64_t below(uint64_t bound) { return bound == 0 ? 0 : next() % bound; }
  int64_t range(int64_t low, int64_t high) { return low + static_cast<int64_t>(below(high - low + 1)); }
  bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }

 private:
  uint64_t state_ = 1;
};

// ============================================================================
// Forwarding cover points
// ============================================================================

// The bound tree checker counts the head-forwarding chains and the bypasses
// of writes in flight, and jf_tree_cover_count reads them.
#if defined(JF_CFG_SMALL) && defined(JF_CFG_SMALL_DEEP)
constexpr int kRamLevels = 2;
#elif defined(JF_CFG_SMALL)
constexpr int kRamLevels = 1;
#else
constexpr int kRamLevels = 4;
#endif

constexpr int kTopPop     = 0;
constexpr int kTopReplace = 1;
constexpr int kBottomPush = 0;

static const char *const kBypassNames[4] = {"node_write_stage", "node_previous_write", "head_write_stage",
                                            "head_previous_write"};

struct CoverCounts {
  int64_t chain[kRamLevels + 1][2][3] = {};
  int64_t bypass[kRamLevels][4]       = {};

  // A missing checker or a point it does not know ends the run, so the
  // cover checks never pass on counts that were not read.
  static int64_t point(int index) {
    static const svScope scope = svGetScopeFromName("TOP.jf_tree.u_tree_chk");
    if (scope == nullptr) {
      std::printf("FAIL tree checker u_tree_chk not found, forwarding cover cannot be read\n");
      std::exit(1);
    }
    svSetScope(scope);
    const int64_t count = jf_tree_cover_count(index);
    if (count < 0) {
      std::printf("FAIL tree checker has no cover point %d\n", index);
      std::exit(1);
    }
    return count;
  }

  static CoverCounts read() {
    CoverCounts counts;
    for (int depth = 1; depth <= kRamLevels; depth++) {
      for (int top = 0; top < 2; top++) {
        for (int bottom = 0; bottom < 3; bottom++) {
          counts.chain[depth][top][bottom] = point((depth - 1) * 6 + top * 3 + bottom);
        }
      }
    }
    for (int level = 0; level < kRamLevels; level++) {
      for (int kind = 0; kind < 4; kind++) counts.bypass[level][kind] = point(100 + 4 * level + kind);
    }
    return counts;
  }

  CoverCounts since(const CoverCounts &base) const {
    CoverCounts delta;
    for (int depth = 1; depth <= kRamLevels; depth++) {
      for (int top = 0; top < 2; top++) {
        for (int bottom = 0; bottom < 3; bottom++) {
          delta.chain[depth][top][bottom] = chain[depth][top][bottom] - base.chain[depth][top][bottom];
        }
      }
    }
    for (int level = 0; level < kRamLevels; level++) {
      for (int kind = 0; kind < 4; kind++) delta.bypass[level][kind] = bypass[level][kind] - base.bypass[level][kind];
    }
    return delta;
  }

  // Chains of one depth, with top or bottom -1 for any
  int64_t depth(int depth, int top = -1, int bottom = -1) const {
    int64_t total = 0;
    for (int t = 0; t < 2; t++) {
      for (int b = 0; b < 3; b++) {
        if ((top < 0 || t == top) && (bottom < 0 || b == bottom)) total += chain[depth][t][b];
      }
    }
    return total;
  }

  std::string depth_line() const {
    std::string line;
    char text[64];
    for (int d = 1; d <= kRamLevels; d++) {
      std::snprintf(text, sizeof text, "%sdepth %d: %" PRId64, d == 1 ? "" : ", ", d, depth(d));
      line += text;
    }
    return line;
  }
};

// ============================================================================
// Preorder fill plan
// ============================================================================

// Keys for a fill of the empty tree such that every node holds, in slot s,
// a key below the whole subtree of child s and above the subtree of child
// s - 1. Pops then walk the tree in preorder, so consecutive pops share their
// path down to the leaf level. The plan follows the push rule of the tree
// specification (a node with a free slot takes the entry, a full node passes
// it to the child with the smallest counter, ties to the lowest child), and
// each key is above every key on its path, so it lands where planned and the
// slots keep the child of their own index.
#if defined(JF_CFG_SMALL) && defined(JF_CFG_SMALL_DEEP)
constexpr int kWays   = 2;
constexpr int kLevels = 4;
#elif defined(JF_CFG_SMALL)
constexpr int kWays   = 2;
constexpr int kLevels = 3;
#else
constexpr int kWays   = 4;
constexpr int kLevels = 7;
#endif

static std::vector<int> preorder_fill_ranks() {
  std::vector<std::vector<int>> used(kLevels);
  std::vector<std::vector<int>> below(kLevels);
  for (int level = 0, nodes = 1; level < kLevels; level++, nodes *= kWays) {
    used[level].assign(nodes, 0);
    below[level].assign(nodes, 0);
  }

  // Slot of every push in order, as (level, node, slot)
  std::vector<std::array<int, 3>> landing;
  for (int push = 0; push < kCapacity; push++) {
    int level = 0;
    int node  = 0;
    while (used[level][node] == kWays) {
      below[level][node]++;
      int best = 0;
      for (int child = 1; child < kWays; child++) {
        if (below[level + 1][node * kWays + child] < below[level + 1][node * kWays + best]) best = child;
      }
      node = node * kWays + best;
      level++;
    }
    below[level][node]++;
    landing.push_back({level, node, used[level][node]++});
  }

  // Preorder rank of every slot
  std::vector<std::vector<int>> rank(kLevels);
  for (int level = 0, nodes = 1; level < kLevels; level++, nodes *= kWays) rank[level].assign(nodes * kWays, 0);
  int next = 0;
  std::vector<std::array<int, 3>> stack{{0, 0, 0}};
  while (!stack.empty()) {
    auto [level, node, slot] = stack.back();
    stack.pop_back();
    if (slot + 1 < kWays) stack.push_back({level, node, slot + 1});
    rank[level][node * kWays + slot] = next++;
    if (level + 1 < kLevels) stack.push_back({level + 1, node * kWays + slot, 0});
  }

  std::vector<int> ranks;
  for (const auto &place : landing) ranks.push_back(rank[place[0]][place[1] * kWays + place[2]]);
  return ranks;
}

// ============================================================================
// Stimulus types
// ============================================================================

enum class KeyStyle { kUniform, kNearMin, kNewMin, kAboveMax, kEdge, kMixed };

struct Offer {
  int kind = kOpNone;
  TreeEntry entry;
  uint16_t raw_key = 0;
  int clamp        = kClampNone;
};

struct ClampMix {
  double low  = 0.05;
  double high = 0.05;
};

static const char *kind_name(int kind) {
  switch (kind) {
    case kOpPush: return "PUSH";
    case kOpPop: return "POP";
    case kOpReplace: return "REPLACE";
    default: return "NONE";
  }
}

static const char *clamp_name(int clamp) {
  switch (clamp) {
    case kClampLow: return "LOW";
    case kClampHigh: return "HIGH";
    default: return "NONE";
  }
}

static std::string format_entry(uint64_t bits) {
  char text[96];
  std::snprintf(text, sizeof text, "{key 0x%04x q %u g %u i %u}", entry_key(bits),
                static_cast<unsigned>((bits >> kQueueLsb) & field_mask(kQueueBits)),
                static_cast<unsigned>((bits >> kGenLsb) & field_mask(kGenBits)), entry_index(bits));
  return text;
}

// ============================================================================
// Bench
// ============================================================================

class TreeBench {
 public:
  TreeBench(VerilatedContext *context, Vjf_tree *top) : context_(context), top_(top) {}

  // Stream control
  // --------------------------------------------------------------------------

  void start(const std::string &name, uint64_t seed, bool sp_mode) {
    name_     = name;
    seed_     = seed;
    sp_mode_  = sp_mode;
    failed_   = false;
    offered_     = 0;
    accepted_    = 0;
    peak_        = 0;
    young_skips_ = 0;
    meets_young_ = 0;
    history_.clear();
    cover_start_ = CoverCounts::read();
    random_.seed(seed);
    cursor_ = (int64_t{1} << 32) + static_cast<int64_t>(random_.below(65536));
    for (int klass = 0; klass < 8; klass++) {
      class_cursor_[klass] = (int64_t{1} << 30) + static_cast<int64_t>(random_.below(8192));
    }
    occupancy_cap_ = kCapacity;
    near_span_     = 16;
    class_first_   = 0;
    class_count_   = 8;
    clamp_mix_     = ClampMix();
    reset(4);
  }

  void reset(int cycles) {
    top_->clk           = 0;
    top_->rst_n         = 0;
    top_->tree_op_valid = 0;
    top_->tree_sp_mode  = sp_mode_;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      tick();
      cycle_++;
    }
    top_->rst_n = 1;
    top_->eval();
    model_.clear();
    free_index_.clear();
    for (uint32_t index = 0; index < (1u << kIndexBits); index++) free_index_.push_back(index);
    have_candidate_ = false;
    young_present_  = false;
    since_reset_    = 0;
    note("reset");
  }

  // Policy change without a reset, allowed only on an empty tree
  void set_mode(bool sp_mode) {
    if (!model_.empty()) {
      fail("testbench mode change", "an empty tree", std::to_string(model_.size()) + " entries");
      return;
    }
    sp_mode_ = sp_mode;
    note(sp_mode ? "mode SP" : "mode modular");
  }

  bool ok() const { return !failed_; }
  bool sp_mode() const { return sp_mode_; }
  size_t size() const { return model_.size(); }
  uint64_t now() const { return cycle_; }
  uint64_t offered() const { return offered_; }
  uint64_t accepted() const { return accepted_; }
  size_t peak() const { return peak_; }
  uint64_t young_skips() const { return young_skips_; }
  uint64_t meets_young() const { return meets_young_; }
  Random &random() { return random_; }
  const IdealPifo &model() const { return model_; }

  void set_cursor(int64_t low16) { cursor_ = (int64_t{1} << 32) + low16; }
  void set_class_cursor(int klass, int64_t round) { class_cursor_[klass] = (int64_t{1} << 30) + round; }
  void set_occupancy_cap(int cap) { occupancy_cap_ = std::min(cap, kCapacity); }
  void set_near_span(int64_t span) { near_span_ = span; }
  void set_clamp_mix(const ClampMix &mix) { clamp_mix_ = mix; }
  void set_classes(int first, int count) {
    class_first_ = first;
    class_count_ = count;
  }

  // Legal offers
  // --------------------------------------------------------------------------

  bool can_push() const { return static_cast<int>(model_.size()) < occupancy_cap_; }
  bool can_pop() const { return model_.min_visible(cycle_) != nullptr; }

  Offer push_offer(KeyStyle style) {
    Offer offer;
    offer.kind = kOpPush;
    fill_entry(offer, style);
    return offer;
  }

  // Push or replace with a given unwrapped key, which must lie in the window
  Offer push_at(int64_t order) { return explicit_offer(kOpPush, order); }
  Offer replace_at(int64_t order) { return explicit_offer(kOpReplace, order); }

  Offer pop_offer() {
    Offer offer;
    offer.kind = kOpPop;
    return offer;
  }

  Offer replace_offer(KeyStyle style) {
    Offer offer;
    offer.kind = kOpReplace;
    fill_entry(offer, style);
    return offer;
  }

  // One clock cycle
  // --------------------------------------------------------------------------

  // Drives the offer (or nothing), checks the outputs against the model and
  // returns true when the tree accepted the offer.
  bool cycle(const Offer *offer) {
    const bool valid = offer != nullptr && offer->kind != kOpNone && !failed_;
    const int kind   = valid ? offer->kind : kOpNone;
    const bool takes = kind == kOpPop || kind == kOpReplace;
    const bool puts  = kind == kOpPush || kind == kOpReplace;

    // Don't-care inputs get random values so that the tree must ignore them.
    top_->clk             = 0;
    top_->tree_sp_mode    = sp_mode_;
    top_->tree_op_valid   = valid;
    top_->tree_op_kind    = valid ? kind : static_cast<int>(random_.below(4));
    top_->tree_op_entry   = puts ? offer->entry.bits() : random_.next() & field_mask(kEntryBits);
    top_->tree_op_clamp   = puts ? offer->clamp : static_cast<int>(random_.below(3));

    // A PUSH compares the push key. A POP or REPLACE compares one of the two
    // keys, named by tree_op_refill, and the other side carries noise.
    const bool refill              = kind != kOpPush && random_.chance(0.5);
    const uint16_t noise_key       = static_cast<uint16_t>(random_.next());
    const int noise_clamp          = static_cast<int>(random_.below(3));
    const uint16_t key             = puts ? offer->raw_key : static_cast<uint16_t>(random_.next());
    const int clamp                = puts ? offer->clamp : static_cast<int>(random_.below(3));
    top_->tree_op_refill           = refill;
    top_->tree_op_push_key         = refill ? noise_key : key;
    top_->tree_op_push_clamp       = refill ? noise_clamp : clamp;
    top_->tree_op_refill_key       = refill ? key : noise_key;
    top_->tree_op_refill_clamp     = refill ? clamp : noise_clamp;
    top_->eval();

    char text[200];
    std::snprintf(text, sizeof text, "cycle %" PRIu64 " count %zu %s%s %s raw 0x%04x clamp %s", cycle_,
                  model_.size(), kind_name(kind), valid ? (top_->tree_op_ready ? "" : " (not ready)") : "",
                  puts ? format_entry(offer->entry.bits()).c_str() : "", puts ? offer->raw_key : 0,
                  puts ? clamp_name(offer->clamp) : "-");
    current_ = text;

    // Ready in every cycle but the first after a reset
    if (bool(top_->tree_op_ready) != (since_reset_ > 0) && !failed_) {
      fail("op ready", "tree_op_ready low in the first cycle after a reset and high from then on",
           std::string(top_->tree_op_ready ? "high" : "low") + " in cycle " + std::to_string(since_reset_ + 1) +
               " after the reset");
    }
    since_reset_++;

    // Outputs against the state at the start of the cycle
    const bool first_valid   = top_->tree_first_valid;
    const uint64_t first     = top_->tree_first_entry;
    const bool first_young   = top_->tree_first_young;
    const bool second_valid  = top_->tree_second_valid;
    const uint64_t second    = top_->tree_second_entry;
    check_state(first_valid, first, first_young, second_valid, second);

    const bool issued = valid && top_->tree_op_ready;
    if (valid) offered_++;
    if (issued) accepted_++;

    if (issued && takes && !failed_) check_pop(first_young, first, second);
    if (issued && takes && first_young) young_skips_++;
    if (issued && young_present_) meets_young_++;
    young_present_ = issued && puts;
    if (issued && puts && !failed_) insert(*offer);
    peak_ = std::max(peak_, model_.size());

    // Look-ahead candidate of the tracker for the next cycle
    if (issued && takes && !first_young) {
      have_candidate_ = second_valid;
      candidate_      = second;
    } else {
      have_candidate_ = first_valid;
      candidate_      = first;
    }

    note(issued && takes ? current_ + " took " + format_entry(last_taken_) : current_);

    tick();
    cycle_++;
    return issued;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles && ok(); i++) cycle(nullptr);
  }

  // Offers pops until the tree is empty, then idles settle cycles.
  void drain(int settle = 3) {
    uint64_t guard = 0;
    while (ok() && !model_.empty()) {
      if (!can_pop()) {
        cycle(nullptr);
      } else {
        Offer offer = pop_offer();
        while (ok() && !cycle(&offer)) {
          if (++guard > 64 * kCapacity + 1000) break;
        }
      }
      if (++guard > 64 * kCapacity + 1000) {
        fail("drain progress", "the tree accepts ops and empties", "the drain made no progress");
        return;
      }
    }
    idle(settle);
  }

  // Fills the empty tree in preorder from the key cursor and returns the
  // first key above the fill. The column of the first preorder keys, one
  // head per level down the leftmost path and the whole leftmost leaf, can
  // be set apart from the rest by a gap, and column_end then gets the first
  // key above the column.
  int64_t fill_preorder(int64_t gap = 0, int64_t *column_end = nullptr) {
    static const std::vector<int> ranks = preorder_fill_ranks();
    const int column   = kLevels - 1 + kWays;
    const int64_t base = cursor_;
    for (size_t i = 0; i < ranks.size() && ok(); i++) {
      Offer offer = push_at(base + ranks[i] + (ranks[i] < column ? 0 : gap));
      while (ok() && !cycle(&offer)) {
      }
    }
    if (column_end != nullptr) *column_end = base + column;
    return base + gap + kCapacity;
  }

  // Pushes until the tree holds target entries.
  void fill(int target, KeyStyle style) {
    uint64_t guard = 0;
    while (ok() && static_cast<int>(model_.size()) < target) {
      Offer offer = push_offer(style);
      while (ok() && !cycle(&offer)) {
        if (++guard > 16 * kCapacity + 1000) break;
      }
      if (++guard > 16 * kCapacity + 1000) {
        fail("fill progress", "the tree accepts pushes", "the fill made no progress");
        return;
      }
    }
  }

  void fail(const char *check, const std::string &expected, const std::string &seen) {
    if (failed_) return;
    failed_ = true;
    failures_++;
    std::printf("FAIL stream %s seed %" PRIu64 " cycle %" PRIu64 " (%s build): %s\n", name_.c_str(), seed_,
                cycle_, kBuildName, check);
    std::printf("  expected: %s\n", expected.c_str());
    std::printf("  seen:     %s\n", seen.c_str());
    std::printf("  stimulus, most recent last:\n");
    for (const std::string &line : history_) std::printf("    %s\n", line.c_str());
    std::printf("    %s  <- checked here\n", current_.c_str());
  }

  int failures() const { return failures_; }

  // Cover counts of the checker since the stream started
  CoverCounts stream_cover() const { return CoverCounts::read().since(cover_start_); }

 private:
  // Clock
  // --------------------------------------------------------------------------

  void tick() {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
  }

  void note(const std::string &line) {
    history_.push_back(line);
    if (history_.size() > 10) history_.pop_front();
    current_.clear();
  }

  // Keys
  // --------------------------------------------------------------------------

  int64_t distance() {
    if (random_.chance(0.7)) return random_.range(1, 16);
    if (random_.chance(0.65)) return random_.range(17, 4096);
    return random_.range(4097, 1 << 20);
  }

  KeyStyle resolve(KeyStyle style) {
    if (style != KeyStyle::kMixed) return style;
    const uint64_t draw = random_.below(100);
    if (draw < 35) return KeyStyle::kUniform;
    if (draw < 55) return KeyStyle::kNearMin;
    if (draw < 70) return KeyStyle::kNewMin;
    if (draw < 85) return KeyStyle::kAboveMax;
    return KeyStyle::kEdge;
  }

  // Picks a value in [low, high] next to the live range [min, max].
  int64_t pick(KeyStyle style, int64_t low, int64_t high, int64_t min, int64_t max) {
    switch (resolve(style)) {
      case KeyStyle::kNearMin: return std::min(high, min + random_.range(0, near_span_));
      case KeyStyle::kNewMin: return std::max(low, min - random_.range(1, 4));
      case KeyStyle::kAboveMax: return std::min(high, max + random_.range(1, 16));
      case KeyStyle::kEdge: {
        const int64_t edges[6] = {low, low + 1, high - 1, high, min, max};
        return std::min(high, std::max(low, edges[random_.below(6)]));
      }
      default: return random_.range(low, high);
    }
  }

  // Draws a stored value inside [low, high] or a clamp outcome at its edge.
  void draw_clamped(KeyStyle style, int64_t low, int64_t high, int64_t min, int64_t max, int64_t &stored,
                    int64_t &raw, int &clamp) {
    const double draw = static_cast<double>(random_.below(1000000)) / 1e6;
    if (draw < clamp_mix_.low) {
      clamp  = kClampLow;
      stored = low;
      raw    = low - distance();
    } else if (draw < clamp_mix_.low + clamp_mix_.high) {
      clamp  = kClampHigh;
      stored = high;
      raw    = high + distance();
    } else {
      clamp  = kClampNone;
      stored = pick(style, low, high, min, max);
      raw    = stored;
    }
  }

  Offer explicit_offer(int kind, int64_t order) {
    Offer offer;
    offer.kind = kind;
    fill_entry(offer, KeyStyle::kUniform);
    if (!model_.empty() && (order < model_.max_order() - kWindowSpan || order > model_.min_order() + kWindowSpan)) {
      fail("testbench window", "an explicit key inside the window", std::to_string(order));
    }
    offer.entry.order = order;
    offer.entry.key   = static_cast<uint16_t>(order);
    offer.raw_key     = offer.entry.key;
    offer.clamp       = kClampNone;
    return offer;
  }

  void fill_entry(Offer &offer, KeyStyle style) {
    TreeEntry &entry = offer.entry;
    const size_t slot = free_index_.size() - 1 - random_.below(std::min<size_t>(free_index_.size(), 64));
    std::swap(free_index_[slot], free_index_.back());
    entry.index = free_index_.back();
    entry.queue = static_cast<uint32_t>(random_.below(uint64_t{1} << kQueueBits));
    entry.gen   = static_cast<uint32_t>(random_.below(4));

    int64_t stored = 0;
    int64_t raw    = 0;
    int clamp      = kClampNone;
    if (!sp_mode_) {
      if (model_.empty()) {
        stored = cursor_ + (random_.chance(0.2) ? static_cast<int64_t>(random_.below(65536)) : random_.range(0, 64));
        raw    = stored;
      } else {
        const int64_t min = model_.min_order();
        const int64_t max = model_.max_order();
        draw_clamped(style, max - kWindowSpan, min + kWindowSpan, min, max, stored, raw, clamp);
      }
      entry.order = stored;
      entry.key   = static_cast<uint16_t>(stored);
      offer.raw_key = static_cast<uint16_t>(raw);
    } else {
      const int klass  = class_first_ + static_cast<int>(random_.below(class_count_));
      int64_t min      = 0;
      int64_t max      = 0;
      if (!model_.class_range(klass, min, max)) {
        stored = class_cursor_[klass] + random_.range(0, 8);
        raw    = stored;
      } else {
        draw_clamped(style, max - kSpSpan, min + kSpSpan, min, max, stored, raw, clamp);
      }
      const uint16_t class_bits = static_cast<uint16_t>(klass << kRoundBits);
      entry.order   = (int64_t{klass} << kClassShift) + stored;
      entry.key     = class_bits | static_cast<uint16_t>(stored & 0x1FFF);
      offer.raw_key = class_bits | static_cast<uint16_t>(raw & 0x1FFF);
    }
    offer.clamp = clamp;
  }

  // Checks
  // --------------------------------------------------------------------------

  bool known_entry(const char *what, uint64_t bits) {
    const uint32_t index = entry_index(bits);
    if (!model_.contains(index)) {
      fail(what, "an entry held by the tree", format_entry(bits) + ", never pushed or already taken");
      return false;
    }
    if (model_.lookup(index).bits() != bits) {
      fail(what, format_entry(model_.lookup(index).bits()), format_entry(bits) + ", fields differ");
      return false;
    }
    return true;
  }

  void check_state(bool first_valid, uint64_t first, bool first_young, bool second_valid, uint64_t second) {
    if (failed_) return;
    const size_t size = model_.size();
    char expected[96];
    char seen[96];

    if (top_->tree_count != size || top_->tree_empty != (size == 0)) {
      std::snprintf(expected, sizeof expected, "tree_count %zu tree_empty %d", size, size == 0);
      std::snprintf(seen, sizeof seen, "tree_count %u tree_empty %u", static_cast<unsigned>(top_->tree_count),
                    static_cast<unsigned>(top_->tree_empty));
      fail("entry count", expected, seen);
      return;
    }
    if (first_valid != (size >= 1) || second_valid != (size >= 2)) {
      std::snprintf(expected, sizeof expected, "first_valid %d second_valid %d", size >= 1, size >= 2);
      std::snprintf(seen, sizeof seen, "first_valid %d second_valid %d", first_valid, second_valid);
      fail("first and second valid", expected, seen);
      return;
    }
    if (size == 0) return;

    const TreeEntry *head = model_.first();
    if (!known_entry("tree_first_entry", first)) return;
    const TreeEntry &shown = model_.lookup(entry_index(first));
    if (shown.order != head->order) {
      fail("tree_first_entry is not the smallest entry", format_entry(head->bits()), format_entry(first));
      return;
    }
    if (first_young != IdealPifo::young(shown, cycle_)) {
      std::snprintf(expected, sizeof expected, "tree_first_young %d", IdealPifo::young(shown, cycle_));
      std::snprintf(seen, sizeof seen, "tree_first_young %d", first_young);
      fail("young flag of the first entry", expected, seen);
      return;
    }
    if (size < 2) return;

    const TreeEntry *next = model_.second();
    if (!known_entry("tree_second_entry", second)) return;
    if (entry_index(second) == entry_index(first)) {
      fail("tree_second_entry repeats the first entry", format_entry(next->bits()), format_entry(second));
      return;
    }
    if (model_.lookup(entry_index(second)).order != next->order) {
      fail("tree_second_entry is not the second smallest entry", format_entry(next->bits()),
           format_entry(second));
    }
  }

  void check_pop(bool first_young, uint64_t first, uint64_t second) {
    const uint64_t taken = top_->tree_pop_entry;
    last_taken_          = taken;

    const uint64_t by_rule = first_young ? second : first;
    if (taken != by_rule) {
      fail("tree_pop_entry differs from (first young ? second : first)", format_entry(by_rule),
           format_entry(taken));
      return;
    }
    if (!have_candidate_) {
      fail("pop with no look-ahead candidate", "a valid candidate in the previous cycle", "none");
      return;
    }
    if (taken != candidate_) {
      fail("tree_pop_entry differs from the look-ahead candidate of the previous cycle",
           format_entry(candidate_), format_entry(taken));
      return;
    }
    if (!known_entry("tree_pop_entry", taken)) return;

    const TreeEntry &entry  = model_.lookup(entry_index(taken));
    const TreeEntry *best   = model_.min_visible(cycle_);
    if (!IdealPifo::visible(entry, cycle_)) {
      fail("pop took a young entry", format_entry(best->bits()), format_entry(taken) + " inserted in the previous cycle");
      return;
    }
    if (entry.order != best->order || compare_keys(entry.key, best->key, sp_mode_) != 0) {
      fail("pop did not take the minimum visible key", format_entry(best->bits()), format_entry(taken));
      return;
    }

    if (sp_mode_) {
      class_cursor_[entry.order >> kClassShift] = entry.order & field_mask(kClassShift);
    } else {
      cursor_ = entry.order;
    }
    free_index_.push_back(entry.index);
    model_.remove(entry.index);
  }

  void insert(const Offer &offer) {
    TreeEntry entry = offer.entry;
    entry.cycle     = cycle_;
    const auto slot = std::find(free_index_.rbegin(), free_index_.rend(), entry.index);
    std::swap(*slot, free_index_.back());
    free_index_.pop_back();
    model_.insert(entry);

    // The stimulus itself must keep every live key inside one window.
    if (!sp_mode_) {
      const int64_t span = model_.max_order() - model_.min_order();
      if (span > kWindowSpan) {
        fail("testbench window", "a key span of 32767 or less", std::to_string(span));
      }
    } else {
      int64_t min = 0;
      int64_t max = 0;
      model_.class_range(static_cast<int>(entry.order >> kClassShift), min, max);
      if (max - min > kSpSpan) fail("testbench class window", "a round span of 4095 or less", std::to_string(max - min));
    }
  }

  // State
  // --------------------------------------------------------------------------

  VerilatedContext *context_;
  Vjf_tree *top_;
  IdealPifo model_;
  Random random_;

  std::string name_;
  uint64_t seed_ = 0;
  bool sp_mode_  = false;
  bool failed_   = false;
  int failures_  = 0;
  uint64_t cycle_ = 0;

  std::vector<uint32_t> free_index_;
  std::deque<std::string> history_;
  std::string current_;

  uint64_t since_reset_ = 0;
  bool have_candidate_  = false;
  uint64_t candidate_   = 0;
  uint64_t last_taken_  = 0;

  int64_t cursor_ = 0;
  int64_t class_cursor_[8] = {};
  int class_first_         = 0;
  int class_count_         = 8;
  int occupancy_cap_       = kCapacity;
  int64_t near_span_       = 16;
  ClampMix clamp_mix_;

  uint64_t offered_     = 0;
  uint64_t accepted_    = 0;
  size_t peak_          = 0;
  uint64_t young_skips_ = 0;
  uint64_t meets_young_ = 0;
  bool young_present_   = false;
  CoverCounts cover_start_;
};

// ============================================================================
// Streams
// ============================================================================

struct Totals {
  uint64_t offered  = 0;
  uint64_t accepted = 0;
  void add(const TreeBench &bench) {
    offered += bench.offered();
    accepted += bench.accepted();
  }
  double rate() const { return offered == 0 ? 0.0 : static_cast<double>(accepted) / offered; }
};

// Lengths and counts by build: full size, then small with one or two RAM
// levels
static int scaled(int full, int small) {
#if defined(JF_CFG_SMALL)
  (void)full;
  return small;
#else
  (void)small;
  return full;
#endif
}

// Length of the biased chain stream. The deep small build runs it far
// longer, because chains through both RAM levels are rare at two ways and
// the stream needs 100 of them.
#if defined(JF_CFG_SMALL) && defined(JF_CFG_SMALL_DEEP)
constexpr int kBiasedCycles = 240000;
#elif defined(JF_CFG_SMALL)
constexpr int kBiasedCycles = 8000;
#else
constexpr int kBiasedCycles = 80000;
#endif

static void report(const TreeBench &bench, const char *name, uint64_t seed, uint64_t start) {
  std::printf("stream %-15s seed %3" PRIu64 " cycles %8" PRIu64 " offered %8" PRIu64 " accepted %8" PRIu64
              " peak %5zu young skips %6" PRIu64 " meets %8" PRIu64 " %s\n",
              name, seed, bench.now() - start, bench.offered(), bench.accepted(), bench.peak(),
              bench.young_skips(), bench.meets_young(), bench.ok() ? "ok" : "FAILED");
  std::printf("  %s: forwarding chains, %s\n", name, bench.stream_cover().depth_line().c_str());
}

// Random mix of push, pop and replace in segments of varying weights and
// occupancy caps. With idle_share zero an op is offered in every cycle.
static void random_stream(TreeBench &bench, const char *name, uint64_t seed, bool sp_mode, int cycles,
                          double idle_share, double redraw_share, int reset_every, Totals *totals) {
  bench.start(name, seed, sp_mode);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  static const int caps[] = {2, 8, 64, 600, 5000, kCapacity};

  int left   = 0;
  int weight[3] = {1, 1, 1};
  KeyStyle style = KeyStyle::kMixed;
  bool holding = false;
  Offer offer;
  int until_reset = reset_every > 0 ? static_cast<int>(random.range(reset_every / 4, reset_every)) : -1;
  int reset_pushes = 0;

  for (int i = 0; i < cycles && bench.ok(); i++) {
    if (left-- <= 0) {
      left = static_cast<int>(random.range(100, 2500));
      for (int &w : weight) w = static_cast<int>(random.range(0, 10));
      weight[random.below(3)] += 2;
      bench.set_occupancy_cap(caps[random.below(sizeof caps / sizeof caps[0])]);
      style = static_cast<KeyStyle>(random.below(6));
      bench.set_near_span(random.chance(0.5) ? 4 : 256);
      ClampMix mix;
      mix.low  = random.chance(0.3) ? 0.0 : 0.06;
      mix.high = random.chance(0.3) ? 0.0 : 0.06;
      bench.set_clamp_mix(mix);
      if (sp_mode) {
        const int count = static_cast<int>(random.range(1, 4));
        bench.set_classes(static_cast<int>(random.range(0, 8 - count)), count);
      }
    }

    if (until_reset >= 0 && until_reset-- == 0) {
      bench.reset(static_cast<int>(random.range(1, 3)));
      until_reset = static_cast<int>(random.range(reset_every / 4, reset_every));
      holding     = false;

      // The push refused in the first cycle after the reset is offered
      // again and must be taken in the second
      offer = bench.push_offer(style);
      bench.cycle(&offer);
      if (bench.cycle(&offer)) {
        reset_pushes++;
      } else if (bench.ok()) {
        bench.fail("push after reset", "taken in the second cycle after the reset", "refused");
      }
      continue;
    }

    if (!holding || random.chance(redraw_share)) {
      holding = false;
      if (!random.chance(idle_share)) {
        const int push_w    = bench.can_push() ? weight[0] : 0;
        const int pop_w     = bench.can_pop() ? weight[1] : 0;
        const int replace_w = bench.can_pop() ? weight[2] : 0;
        const int total     = push_w + pop_w + replace_w;
        if (total > 0) {
          const int draw = static_cast<int>(random.below(total));
          if (draw < push_w) {
            offer = bench.push_offer(style);
          } else if (draw < push_w + pop_w) {
            offer = bench.pop_offer();
          } else {
            offer = bench.replace_offer(style);
          }
          holding = true;
        } else if (bench.can_push()) {
          offer   = bench.push_offer(style);
          holding = true;
        } else if (bench.can_pop()) {
          offer   = bench.pop_offer();
          holding = true;
        }
      }
    }
    if (bench.cycle(holding ? &offer : nullptr)) holding = false;
  }
  bench.drain();
  if (totals != nullptr) totals->add(bench);
  report(bench, name, seed, start);
  if (reset_every > 0) {
    std::printf("  %s: pushes taken in the second cycle after a reset %d\n", name, reset_pushes);
    if (reset_pushes == 0) bench.fail("reset pushes", "at least one", "none");
  }
}

// Keys at the window edges and clamps, with the base carried across the 2^16
// wrap many times.
static void wrap_stream(TreeBench &bench, uint64_t seed, bool sp_mode, int cycles) {
  const char *name = sp_mode ? "sp_wrap" : "wrap";
  bench.start(name, seed, sp_mode);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  bench.set_cursor(65536 - 700);
  for (int klass = 0; klass < 8; klass++) bench.set_class_cursor(klass, 8192 - 300);
  bench.set_classes(0, sp_mode ? 3 : 1);
  bench.set_clamp_mix({0.12, 0.12});
  bench.set_occupancy_cap(scaled(48, kCapacity));

  uint64_t crossings = 0;
  int last_field[8];
  std::fill(last_field, last_field + 8, -1);
  for (int i = 0; i < cycles && bench.ok(); i++) {
    Offer offer;
    const uint64_t draw = random.below(100);
    if (bench.can_pop() && (draw < 35 || !bench.can_push())) {
      offer = draw < 15 ? bench.pop_offer() : bench.replace_offer(KeyStyle::kEdge);
    } else if (bench.can_push()) {
      offer = bench.push_offer(random.chance(0.7) ? KeyStyle::kEdge : KeyStyle::kMixed);
    }
    const TreeEntry *best = bench.model().min_visible(bench.now());
    const uint16_t key    = best != nullptr ? best->key : 0;
    const bool took       = bench.cycle(offer.kind != kOpNone ? &offer : nullptr) &&
                      (offer.kind == kOpPop || offer.kind == kOpReplace);

    // A pop key in the lowest quarter after one in the highest is a crossing.
    if (took) {
      const int klass = sp_mode ? key >> kRoundBits : 0;
      const int field = sp_mode ? key & 0x1FFF : key;
      const int top   = sp_mode ? 0x2000 : 0x10000;
      if (last_field[klass] >= top - top / 4 && field < top / 4) crossings++;
      last_field[klass] = field;
    }
  }
  bench.drain();
  report(bench, name, seed, start);
  std::printf("  %s: %" PRIu64 " pops crossed the key wrap\n", name, crossings);
  if (bench.ok() && crossings < 3) {
    bench.fail("wrap coverage", "at least 3 crossings of the key wrap", std::to_string(crossings));
  }
}

// Fills the tree to capacity, replaces at capacity, then drains it.
static void fill_drain_stream(TreeBench &bench, const char *name, uint64_t seed, bool sp_mode, KeyStyle style) {
  bench.start(name, seed, sp_mode);
  const uint64_t start = bench.now();
  bench.set_clamp_mix({0.02, 0.02});
  bench.set_near_span(2000);
  if (sp_mode) bench.set_classes(0, 8);
  for (int round = 0; round < scaled(1, 200) && bench.ok(); round++) {
    bench.fill(kCapacity, style);
    for (int i = 0; i < scaled(300, 20) && bench.ok(); i++) {
      Offer offer = bench.replace_offer(style);
      bench.cycle(&offer);
    }
    bench.drain();
  }
  report(bench, name, seed, start);
}

// Keeps the tree within a few entries of capacity with keys at the minimum,
// so pushes follow the path that the last pop or replace refilled.
static void near_full_stream(TreeBench &bench, uint64_t seed, int cycles) {
  bench.start("near_full", seed, false);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  bench.set_clamp_mix({0.03, 0.03});
  bench.set_near_span(1000);
  bench.fill(kCapacity, KeyStyle::kNearMin);
  bench.set_near_span(3);
  const int slack = scaled(8, 3);
  bool holding    = false;
  Offer offer;
  for (int i = 0; i < cycles && bench.ok(); i++) {
    if (!holding) {
      const uint64_t draw = random.below(100);
      const bool low      = static_cast<int>(bench.size()) < kCapacity - slack;
      if (bench.can_push() && (low || draw < 40)) {
        offer = bench.push_offer(random.chance(0.6) ? KeyStyle::kNewMin : KeyStyle::kNearMin);
      } else if (draw < 70) {
        offer = bench.replace_offer(random.chance(0.5) ? KeyStyle::kNearMin : KeyStyle::kAboveMax);
      } else {
        offer = bench.pop_offer();
      }
      holding = true;
      if ((offer.kind != kOpPush) && !bench.can_pop()) holding = false;
    }
    if (bench.cycle(holding ? &offer : nullptr)) holding = false;
  }
  bench.drain();
  report(bench, "near_full", seed, start);
}

// Ops that follow an insert by one cycle: a push or replace of a new
// minimum or of a key next to it, then a pop or replace that must skip it.
// Occupancy steps through the flop-level and RAM-level boundaries.
static void young_stream(TreeBench &bench, uint64_t seed, bool sp_mode, int cycles) {
  const char *name = sp_mode ? "sp_young" : "young";
  bench.start(name, seed, sp_mode);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  static const int targets[] = {2, 3, 6, 7, 8, 14, 20, 21, 84, 85, 86, 340, 1000, kCapacity - 1, kCapacity};
  bench.set_clamp_mix({0.05, 0.05});
  if (sp_mode) bench.set_classes(0, 2);

  // The cover counts only the stream's own cycles, without fill and drain
  uint64_t ops   = 0;
  uint64_t meets = 0;
  uint64_t skips = 0;

  int target = 2;
  for (int i = 0; i < cycles && bench.ok(); i++) {
    if (i % 2000 == 0) {
      target = std::min(targets[random.below(sizeof targets / sizeof targets[0])], kCapacity);
      bench.set_near_span(random.chance(0.5) ? 0 : 3);
      bench.fill(target, KeyStyle::kMixed);
    }
    const bool second = (i % 2) == 1;
    const KeyStyle style = random.chance(0.5) ? KeyStyle::kNewMin : KeyStyle::kNearMin;
    Offer offer;
    if (!second && bench.can_push() && (static_cast<int>(bench.size()) < target || !bench.can_pop())) {
      offer = bench.push_offer(style);
    } else if (bench.can_pop()) {
      const uint64_t draw = random.below(3);
      offer = draw == 0 ? bench.pop_offer() : bench.replace_offer(draw == 1 ? style : KeyStyle::kAboveMax);
      if (!second && bench.can_push() && random.chance(0.5)) offer = bench.push_offer(style);
    } else if (bench.can_push()) {
      offer = bench.push_offer(style);
    }
    const uint64_t ops_before   = bench.accepted();
    const uint64_t meets_before = bench.meets_young();
    const uint64_t skips_before = bench.young_skips();
    bench.cycle(offer.kind != kOpNone ? &offer : nullptr);
    ops += bench.accepted() - ops_before;
    meets += bench.meets_young() - meets_before;
    skips += bench.young_skips() - skips_before;
  }
  bench.drain();

  // About three in four ops follow an insert of the cycle before. Half is the
  // floor, so a stream that stops meeting young entries fails.
  if (bench.ok() && (meets * 2 < ops || skips == 0)) {
    bench.fail("young cover", "half the ops issued in the cycle after an insert, and a pop that skips a young head",
               std::to_string(meets) + " of " + std::to_string(ops) + " ops, " + std::to_string(skips) + " skips");
  }
  report(bench, name, seed, start);
}

// Policy changes on a drained tree with no reset, after zero to three idle
// cycles, alternating between modular and SP order.
static void mode_stream(TreeBench &bench, uint64_t seed, int rounds) {
  bench.start("mode_switch", seed, false);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  bench.set_classes(0, 3);
  for (int round = 0; round < rounds && bench.ok(); round++) {
    bench.set_near_span(random.chance(0.5) ? 4 : 300);
    const int target = static_cast<int>(random.range(1, std::min(kCapacity, 200)));
    bench.fill(target, KeyStyle::kMixed);
    for (int i = 0; i < 200 && bench.ok(); i++) {
      Offer offer;
      const uint64_t draw = random.below(3);
      if (bench.can_pop() && (draw != 0 || !bench.can_push())) {
        offer = draw == 1 ? bench.pop_offer() : bench.replace_offer(KeyStyle::kMixed);
      } else if (bench.can_push()) {
        offer = bench.push_offer(KeyStyle::kMixed);
      }
      bench.cycle(offer.kind != kOpNone ? &offer : nullptr);
    }
    bench.drain(static_cast<int>(random.range(0, 3)));
    bench.set_mode(!bench.sp_mode());
  }
  bench.drain();
  report(bench, "mode_switch", seed, start);
}

// Pushes and pops on one path. The tree is filled in preorder with a gap of
// keys above the column of the first ones, and then takes pairs of a pop and
// a push of the next key in the gap. Each pop takes the head of the column
// and leaves its hole in the leaf at the bottom of it, each push follows
// that hole and settles at the bottom of the column, and each pop refills
// the last flip-flop level from the node that the push before it is
// writing. The pattern counts as reached when at least nine in ten pops of
// the measured pairs meet their push in a forwarding chain, which the tree
// checker reports.
static void same_path_stream(TreeBench &bench, uint64_t seed, int pairs, Totals *rate) {
  bench.start("same_path", seed, false);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  bench.set_clamp_mix({0.0, 0.0});
  int64_t next_key = 0;
  bench.fill_preorder(2 * pairs + 1000, &next_key);

  auto run_pair = [&]() {
    Offer pop = bench.pop_offer();
    while (bench.ok() && !bench.cycle(&pop)) {
    }
    Offer push = bench.push_at(next_key++);
    while (bench.ok() && !bench.cycle(&push)) {
    }
  };

  // The rate counts cycles, not offers, so an idle cycle between two pairs
  // lowers it as a refused offer does
  for (int i = 0; i < 8; i++) run_pair();
  const uint64_t first_cycle = bench.now();
  const uint64_t accepted    = bench.accepted();
  const CoverCounts before   = CoverCounts::read();
  for (int i = 0; i < pairs && bench.ok(); i++) run_pair();
  const CoverCounts measured = CoverCounts::read().since(before);
  rate->offered += bench.now() - first_cycle;
  rate->accepted += bench.accepted() - accepted;

  int64_t met = 0;
  for (int depth = 1; depth <= kRamLevels; depth++) met += measured.depth(depth, kTopPop, kBottomPush);
  const double share = pairs == 0 ? 0.0 : static_cast<double>(met) / pairs;
  std::printf("METRIC tree_%s_same_path_share %.4f\n", kBuildName, share);
  if (bench.ok() && share < 0.9) {
    bench.fail("same-path pattern", "at least 9 in 10 pops refilled from the node of the push before",
               std::to_string(met) + " of " + std::to_string(pairs) + " pops");
  }

  // Random ops on the same path stress the bypass of writes in flight.
  for (int i = 0; i < pairs && bench.ok(); i++) {
    const uint64_t draw = random.below(100);
    Offer offer;
    if (bench.can_pop() && (draw < 40 || !bench.can_push())) {
      offer = draw < 25 ? bench.pop_offer() : bench.replace_at(next_key++);
    } else {
      offer = bench.push_at(next_key++);
    }
    bench.cycle(&offer);
  }
  bench.drain();
  report(bench, "same_path", seed, start);
}

// Forwarding chains. The tree is filled in preorder, so consecutive head ops
// follow one path down to the leaf level, and then takes the pattern of the
// stream with new keys above every key in the tree:
//   pop_burst   runs of 5 to 12 pops, each followed by as many pushes
//   replace     runs of REPLACEs with a pop now and then
//   push_first  a push followed by four pops or four replaces, then three
//               pushes, so the push leads the chain
//   biased      random push, pop and replace, all under the path being
//               walked, at up to four ops in a row of one kind
// Every op is issued in the cycle after the one before, so each pair also
// meets in the bypass of the write in flight.
enum class ChainPattern { kPopBurst, kReplace, kPushFirst, kBiased };

static void chain_stream(TreeBench &bench, const char *name, uint64_t seed, ChainPattern pattern, int cycles) {
  bench.start(name, seed, false);
  const uint64_t start = bench.now();
  Random &random       = bench.random();
  bench.set_clamp_mix({0.0, 0.0});
  int64_t next_key = bench.fill_preorder();

  // New keys stay inside the window, so an insert turns into a pop when
  // the next key would leave it.
  auto issue = [&](int kind) {
    if (kind != kOpPop && next_key >= bench.model().min_order() + kWindowSpan) kind = kOpPop;
    if (kind == kOpPush && !bench.can_push()) kind = kOpPop;
    if (kind != kOpPush && !bench.can_pop()) kind = kOpPush;
    Offer offer = kind == kOpPush ? bench.push_at(next_key) : kind == kOpPop ? bench.pop_offer() : bench.replace_at(next_key);
    if (kind != kOpPop) next_key++;
    while (bench.ok() && !bench.cycle(&offer)) {
    }
  };

  const uint64_t end = bench.now() + cycles;
  while (bench.ok() && bench.now() < end) {
    switch (pattern) {
      case ChainPattern::kPopBurst: {
        const int run = static_cast<int>(random.range(5, 12));
        for (int i = 0; i < run; i++) issue(kOpPop);
        for (int i = 0; i < run; i++) issue(kOpPush);
        break;
      }
      case ChainPattern::kReplace: {
        const int run = static_cast<int>(random.range(8, 40));
        for (int i = 0; i < run; i++) issue(kOpReplace);
        const int pops = static_cast<int>(random.range(0, 3));
        for (int i = 0; i < pops; i++) issue(kOpPop);
        for (int i = 0; i < pops; i++) issue(kOpPush);
        break;
      }
      case ChainPattern::kPushFirst: {
        const int kind = random.chance(0.5) ? kOpPop : kOpReplace;
        issue(kOpPush);
        for (int i = 0; i < 4; i++) issue(kind);
        for (int i = 0; i < (kind == kOpPop ? 3 : 0); i++) issue(kOpPush);
        if (kind == kOpReplace) issue(kOpPop);
        break;
      }
      case ChainPattern::kBiased: {
        const uint64_t draw = random.below(100);
        const int kind      = draw < 35 ? kOpPop : draw < 70 ? kOpReplace : kOpPush;
        const int run       = static_cast<int>(random.range(1, 4));
        for (int i = 0; i < run; i++) issue(kind);
        break;
      }
    }
  }
  bench.drain();
  report(bench, name, seed, start);

  // Every depth is needed from each stream: with a POP at the flip-flop level
  // (pop_burst), a REPLACE there (replace), a PUSH at the deepest level of the
  // chain (push_first), or at least 100 times (biased).
  const CoverCounts cover = bench.stream_cover();
  for (int depth = 1; depth <= kRamLevels && bench.ok(); depth++) {
    int64_t count = 0;
    const char *what = "";
    switch (pattern) {
      case ChainPattern::kPopBurst: count = cover.depth(depth, kTopPop); what = "with a POP at the last flip-flop level"; break;
      case ChainPattern::kReplace: count = cover.depth(depth, kTopReplace); what = "with a REPLACE at the last flip-flop level"; break;
      case ChainPattern::kPushFirst: count = cover.depth(depth, -1, kBottomPush); what = "ending at a PUSH"; break;
      case ChainPattern::kBiased: count = cover.depth(depth) >= 100 ? 1 : 0; what = "at least 100 times"; break;
    }
    if (count == 0) {
      bench.fail("forwarding chain cover", "a chain of depth " + std::to_string(depth) + " " + what,
                 cover.depth_line());
    }
  }
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vjf_tree>(context.get());

  uint64_t seed_base = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed_base = std::strtoull(argv[i] + 6, nullptr, 0);
  }

  TreeBench bench(context.get(), top.get());
  Totals random_rate;
  Totals push_pop_rate;

  // clang-format off
  random_stream(bench, "random",        seed_base + 0,  false, 200000, 0.0,  0.5, 0,    &random_rate);
  random_stream(bench, "random",        seed_base + 1,  false, 200000, 0.0,  0.5, 0,    &random_rate);
  random_stream(bench, "random",        seed_base + 2,  false, 200000, 0.0,  0.5, 0,    &random_rate);
  random_stream(bench, "random_gaps",   seed_base + 3,  false, 100000, 0.25, 0.3, 0,    nullptr);
  random_stream(bench, "reset",         seed_base + 4,  false, 100000, 0.1,  0.5, 3000, nullptr);
  wrap_stream(bench,                    seed_base + 5,  false, 100000);
  fill_drain_stream(bench, "fill_drain",      seed_base + 6, false, KeyStyle::kUniform);
  fill_drain_stream(bench, "fill_ascending",  seed_base + 7, false, KeyStyle::kAboveMax);
  fill_drain_stream(bench, "fill_descending", seed_base + 8, false, KeyStyle::kNewMin);
  fill_drain_stream(bench, "fill_mixed",      seed_base + 9, false, KeyStyle::kMixed);
  near_full_stream(bench,               seed_base + 10, 200000);
  same_path_stream(bench,               seed_base + 11, 4000,   &push_pop_rate);
  young_stream(bench,                   seed_base + 17, false, 200000);
  young_stream(bench,                   seed_base + 18, true,  100000);
  mode_stream(bench,                    seed_base + 19, 300);
  random_stream(bench, "sp_random",     seed_base + 12, true,  200000, 0.0,  0.5, 0,    nullptr);
  random_stream(bench, "sp_random",     seed_base + 13, true,  200000, 0.0,  0.5, 0,    nullptr);
  random_stream(bench, "sp_reset",      seed_base + 14, true,  100000, 0.1,  0.5, 2500, nullptr);
  wrap_stream(bench,                    seed_base + 15, true,  100000);
  fill_drain_stream(bench, "sp_fill_drain",   seed_base + 16, true, KeyStyle::kMixed);
  chain_stream(bench, "pop_burst",      seed_base + 21, ChainPattern::kPopBurst,  scaled(40000, 4000));
  chain_stream(bench, "replace",        seed_base + 22, ChainPattern::kReplace,   scaled(40000, 4000));
  chain_stream(bench, "push_first",     seed_base + 23, ChainPattern::kPushFirst, scaled(40000, 4000));
  chain_stream(bench, "biased",         seed_base + 24, ChainPattern::kBiased,    kBiasedCycles);
  // clang-format on

  std::printf("METRIC tree_%s_op_rate_random %.4f\n", kBuildName, random_rate.rate());
  std::printf("METRIC tree_%s_op_rate_same_path %.4f\n", kBuildName, push_pop_rate.rate());
  const bool rate_missed = push_pop_rate.rate() < 1.0;
  if (rate_missed) std::printf("FAIL same-path pairs took %.4f ops per cycle, not one\n", push_pop_rate.rate());

  // Forwarding cover over the whole run. Every depth is needed with a POP
  // and with a REPLACE at the last flip-flop level and with a PUSH at the
  // deepest level, and every bypass at every RAM level that has it.
  static const char *const kTopNames[2]    = {"POP", "REPLACE"};
  static const char *const kBottomNames[3] = {"PUSH", "POP", "REPLACE"};
  const CoverCounts cover = CoverCounts::read();
  int cover_missing       = 0;
  for (int depth = 1; depth <= kRamLevels; depth++) {
    for (int top = 0; top < 2; top++) {
      for (int bottom = 0; bottom < 3; bottom++) {
        std::printf("COVER tree_chain depth=%d top=%s bottom=%s count=%" PRId64 "\n", depth, kTopNames[top],
                    kBottomNames[bottom], cover.chain[depth][top][bottom]);
      }
    }
    const int64_t needed[3] = {cover.depth(depth, kTopPop), cover.depth(depth, kTopReplace),
                               cover.depth(depth, -1, kBottomPush)};
    static const char *const kNeededNames[3] = {"a POP at the top", "a REPLACE at the top", "a PUSH at the bottom"};
    for (int i = 0; i < 3; i++) {
      if (needed[i] == 0) {
        std::printf("FAIL forwarding chain of depth %d with %s not reached\n", depth, kNeededNames[i]);
        cover_missing++;
      }
    }
  }
  for (int level = 0; level < kRamLevels; level++) {
    for (int kind = 0; kind < 4; kind++) {
      const bool has_heads = level + 1 < kRamLevels;
      if (kind >= 2 && !has_heads) continue;
      std::printf("COVER tree_bypass level=%d %s count=%" PRId64 "\n", kLevels - kRamLevels + level,
                  kBypassNames[kind], cover.bypass[level][kind]);
      if (cover.bypass[level][kind] == 0) {
        std::printf("FAIL bypass %s at level %d not reached\n", kBypassNames[kind], kLevels - kRamLevels + level);
        cover_missing++;
      }
    }
  }

  top->final();
  if (bench.failures() != 0) {
    std::printf("FAIL %d stream(s) failed\n", bench.failures());
    return 1;
  }
  if (cover_missing != 0 || rate_missed) return 1;
  std::printf("PASS tree %s build\n", kBuildName);
  return 0;
}
