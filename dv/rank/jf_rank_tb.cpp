// ============================================================================
// jf_rank_tb.cpp : rank engine and key clamp against a reference model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjf_rank_tb.h"
#include "verilated.h"

// ============================================================================
// Configuration
// ============================================================================

#ifdef JF_CFG_SMALL
static const int kQueues = 8;
static const int kIndexBits = 5;
static const int kQueueBits = 3;
static const int kTreeCap = 14;
#else
static const int kQueues = 16384;
static const int kIndexBits = 15;
static const int kQueueBits = 14;
static const int kTreeCap = 96;
#endif

static const int kKeyLsb = kIndexBits + 2 + kQueueBits;

enum Policy { kHost = 0, kSp = 1, kWfq = 2, kEdf = 3, kSrpt = 4 };
enum Op { kNone = 0, kPush = 1, kPop = 2, kReplace = 3 };
enum Clamp { kClampNone = 0, kClampLow = 1, kClampHigh = 2 };

static const char *kPolicyName[] = {"HOST", "SP", "WFQ", "EDF", "SRPT"};

static const uint32_t kSpan = 32767;
static const uint32_t kSpSpan = 4095;
static const uint32_t kRoundMask = 0x1FFFFFFF;

// ============================================================================
// Modular arithmetic
// ============================================================================

static bool before32(uint32_t a, uint32_t b) { return static_cast<int32_t>(a - b) < 0; }

static int32_t signed29(uint32_t x) {
  x &= kRoundMask;
  return (x & 0x10000000u) ? static_cast<int32_t>(x) - 0x20000000 : static_cast<int32_t>(x);
}

static bool before29(uint32_t a, uint32_t b) { return signed29(a - b) < 0; }

static int32_t signed16(uint32_t x) { return static_cast<int16_t>(x & 0xFFFF); }

static int32_t signed13(uint32_t x) {
  x &= 0x1FFF;
  return (x & 0x1000) ? static_cast<int32_t>(x) - 0x2000 : static_cast<int32_t>(x);
}

// ============================================================================
// Reference model: windows, clamp and rank functions
// ============================================================================

struct Window {
  uint32_t base = 0;
  uint32_t high = 0;
  uint32_t rb[8] = {};
  uint32_t rh[8] = {};
  uint32_t n[8] = {};
};

struct ClampResult {
  uint32_t key;
  uint32_t raw;
  int outcome;
  uint32_t wide;
};

static ClampResult clamp_model(int policy, uint32_t w, bool tree_empty, uint32_t base, uint32_t high,
                               const uint32_t *rb, const uint32_t *rh, const bool *class_empty) {
  ClampResult r;
  if (policy == kSp) {
    uint32_t k = w >> 29;
    uint32_t round = w & kRoundMask;
    uint32_t out = round;
    r.outcome = kClampNone;
    if (!class_empty[k]) {
      uint32_t lo = (rh[k] - kSpSpan) & kRoundMask;
      uint32_t hi = (rb[k] + kSpSpan) & kRoundMask;
      if (before29(round, lo)) {
        out = lo;
        r.outcome = kClampLow;
      } else if (before29(hi, round)) {
        out = hi;
        r.outcome = kClampHigh;
      }
    }
    r.wide = (k << 29) | out;
    r.key = (k << 13) | (out & 0x1FFF);
    r.raw = (k << 13) | (round & 0x1FFF);
    return r;
  }
  uint32_t out = w;
  r.outcome = kClampNone;
  if (!tree_empty) {
    uint32_t lo = high - kSpan;
    uint32_t hi = base + kSpan;
    if (before32(w, lo)) {
      out = lo;
      r.outcome = kClampLow;
    } else if (before32(hi, w)) {
      out = hi;
      r.outcome = kClampHigh;
    }
  }
  r.wide = out;
  r.key = out & 0xFFFF;
  r.raw = w & 0xFFFF;
  return r;
}

static ClampResult clamp_window(int policy, uint32_t w, bool tree_empty, const Window &win) {
  bool class_empty[8];
  for (int k = 0; k < 8; k++) class_empty[k] = (win.n[k] == 0);
  return clamp_model(policy, w, tree_empty, win.base, win.high, win.rb, win.rh, class_empty);
}

static uint32_t unwrap_key(uint32_t base, uint32_t key) {
  return base + static_cast<uint32_t>(signed16(key - base));
}

static uint32_t unwrap_round(uint32_t round_base, uint32_t round) {
  return (round_base + static_cast<uint32_t>(signed13(round - round_base))) & kRoundMask;
}

// One cycle of the tree as seen by the window rules
struct Observation {
  int policy;
  bool enter;
  bool take;
  bool tree_empty;
  uint32_t root_key;
  bool root_young;
  bool pop_skipped_root;
  uint32_t pop_key;
  uint32_t enter_wide;
};

static uint64_t young_lowers = 0;

// Window in force: the registers widened by the entry of the previous cycle,
// which they take in only at the end of this one. Class counts here stand
// for emptiness only.
static Window window_in_force(const Window &win, const Observation &o) {
  Window f = win;
  if (!o.enter) return f;
  if (o.policy != kSp) {
    if (o.tree_empty) {
      f.base = o.enter_wide;
      f.high = o.enter_wide;
    } else {
      if (before32(o.enter_wide, win.base)) f.base = o.enter_wide;
      if (before32(win.high, o.enter_wide)) f.high = o.enter_wide;
    }
    return f;
  }
  uint32_t k = o.enter_wide >> 29;
  uint32_t r = o.enter_wide & kRoundMask;
  if (win.n[k] == 0) {
    f.rb[k] = r;
    f.rh[k] = r;
  } else {
    if (before29(r, win.rb[k])) f.rb[k] = r;
    if (before29(win.rh[k], r)) f.rh[k] = r;
  }
  f.n[k]++;
  return f;
}

static void window_update(Window &win, const Observation &o, bool count = true) {
  if (o.policy != kSp) {
    if (o.enter && o.tree_empty) {
      win.base = o.enter_wide;
      win.high = o.enter_wide;
    } else if (o.enter) {
      uint32_t root = unwrap_key(win.base, o.root_key);
      if (before32(win.high, o.enter_wide)) win.high = o.enter_wide;
      win.base = before32(o.enter_wide, root) ? o.enter_wide : root;
    } else if (!o.tree_empty) {
      win.base = unwrap_key(win.base, o.root_key);
    }
    return;
  }

  uint32_t k = o.enter_wide >> 29;
  uint32_t r = o.enter_wide & kRoundMask;
  uint32_t j = o.pop_key >> 13;
  uint32_t taken = 0;
  if (o.take) {
    uint32_t p = o.pop_key & 0x1FFF;
    uint32_t y = o.root_key & 0x1FFF;
    if (o.root_young && o.pop_skipped_root && (o.root_key >> 13) == j && signed13(y - p) < 0) {
      p = y;
      if (count) young_lowers++;
    }
    taken = unwrap_round(win.rb[j], p);
  }
  Window next = win;
  if (o.enter) {
    if (win.n[k] == 0) {
      next.rb[k] = r;
      next.rh[k] = r;
    } else {
      if (before29(win.rh[k], r)) next.rh[k] = r;
      if (o.take && j == k) {
        next.rb[k] = before29(r, taken) ? r : taken;
      } else if (before29(r, win.rb[k])) {
        next.rb[k] = r;
      }
    }
    next.n[k]++;
  }
  if (o.take) {
    if (!(o.enter && j == k)) next.rb[j] = taken;
    next.n[j]--;
  }
  win = next;
}

struct QueueState {
  uint32_t last_finish = 0;
  uint32_t last_round = 0;
};

struct Beat {
  bool valid = false;
  uint32_t queue = 0;
  uint32_t len = 0;
  uint32_t hrank = 0;
  uint64_t time = 0;
  uint32_t cls = 0;
  uint32_t cost = 0;
  uint32_t budget = 0;
  bool commit = false;
  bool head = false;
  bool fixup = false;  // directed: becomes a head arrival if a pop meets its commit
  int tag = -1;        // directed: index of the beat in its case
};

// Head arrival, from its commit until the cycle after it enters the tree
struct Arrival {
  uint64_t commit;
  uint32_t wide;
  uint64_t entered;
  bool fixup;
  int tag;
};

static const uint64_t kNotEntered = ~0ull;

// Wide rank of a beat at its commit, window values from the cycle before.
// host_ref is the HOST reference of the interface specification, section 6.
static uint32_t rank_model(int policy, int shift, const Beat &b, const Window &prev,
                           uint32_t host_ref, const QueueState &qs, uint32_t *round_out) {
  switch (policy) {
    case kSp: {
      uint32_t rb = prev.rb[b.cls];
      uint32_t from = b.head ? rb : (before29(rb, qs.last_round) ? qs.last_round : rb);
      uint32_t round = (from + 1) & kRoundMask;
      *round_out = round;
      return (b.cls << 29) | round;
    }
    case kWfq: {
      uint32_t start = b.head ? prev.base
                              : (before32(prev.base, qs.last_finish) ? qs.last_finish : prev.base);
      uint64_t product = static_cast<uint64_t>(b.len) * b.cost;
      return start + static_cast<uint32_t>(product >> shift);
    }
    case kEdf:
      return static_cast<uint32_t>(b.time >> 6) + b.budget;
    case kSrpt:
      return (b.len + 63) >> 6;
    default:
      return host_ref + static_cast<uint32_t>(signed16(b.hrank - host_ref));
  }
}

// ============================================================================
// Tree stand-in: exact PIFO with the young-entry rule
// ============================================================================

struct TreeEntry {
  uint32_t key;
  uint32_t wide;
  uint32_t queue;
  uint32_t gen;
  uint32_t index;
  uint64_t born;
  uint64_t seq;
};

static bool key_before(uint32_t a, uint32_t b, bool sp) {
  if (sp) {
    if ((a >> 13) != (b >> 13)) return (a >> 13) < (b >> 13);
    return signed13(a - b) < 0;
  }
  return signed16(a - b) < 0;
}

static bool entry_before(const TreeEntry &x, const TreeEntry &y, bool sp) {
  if (key_before(x.key, y.key, sp)) return true;
  if (key_before(y.key, x.key, sp)) return false;
  return x.seq < y.seq;
}

static uint64_t pack_entry(const TreeEntry &e) {
  return (static_cast<uint64_t>(e.key) << kKeyLsb) |
         (static_cast<uint64_t>(e.queue) << (kIndexBits + 2)) |
         (static_cast<uint64_t>(e.gen) << kIndexBits) | e.index;
}

// ============================================================================
// Testbench
// ============================================================================

struct Stats {
  uint64_t cycles = 0;
  uint64_t rank_checks = 0;
  uint64_t rank_by_policy[5] = {};
  uint64_t clamp_checks = 0;
  uint64_t probe_checks = 0;
  uint64_t window_checks = 0;
  uint64_t clamps[2][3] = {};  // [sp][outcome]
  uint64_t probe_clamps[2][3] = {};
  uint64_t wrap_straddles = 0;
  uint64_t deep_wfq = 0;
  uint64_t srpt_saturated = 0;
  uint64_t follow[5] = {};  // same queue committed 1..4 slots ahead
  uint64_t young_skips = 0;
  uint64_t sp_young_lowers = 0;
  uint64_t replace_same_class = 0;
  uint64_t empty_enters = 0;
  uint64_t probe_entries = 0;
  uint64_t lag_clamps[2] = {};  // [sp]
  uint64_t emptied_class_clamps = 0;
  uint64_t same_key_clamps[2] = {};  // [sp]
  uint64_t host_empty = 0;      // HOST ranks with the window empty in force
  uint64_t host_from[4] = {};   // reference: push FIFO head, E5, E4, base
  uint64_t host_moved = 0;      // the base would have given another rank
  uint64_t host_from_fixup = 0; // reference became a head arrival in E5
  uint64_t fixups = 0;
  uint64_t empty_holds = 0;
  uint64_t directed_cases = 0;
  uint64_t resets = 0;
  uint64_t errors = 0;
};

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext *ctx) : rng_(seed), top_(new Vjf_rank_tb{ctx}) {}

  ~Bench() { top_->final(); }

  bool run(uint64_t phases);
  Stats stats;

 private:
  uint32_t rnd(uint32_t n) { return n ? static_cast<uint32_t>(rng_() % n) : 0; }
  bool chance(uint32_t percent) { return rnd(100) < percent; }

  void error(const char *what, uint64_t got, uint64_t want) {
    stats.errors++;
    if (stats.errors <= 20) {
      std::printf("ERROR cycle %llu policy %s: %s got 0x%llx expected 0x%llx\n",
                  static_cast<unsigned long long>(cycle_), kPolicyName[policy_], what,
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    }
  }

  void reset_model();
  void do_reset(int cycles, bool under_traffic = true);
  void wait_init();
  void step(bool allow_beats, bool drain);
  void directed_case(const char *name, const std::vector<Beat> &beats,
                     const std::vector<int> &commits, const std::vector<int> &pops, int cycles);
  void host_burst_case(int lag);
  void review_unopened_case();
  void review_fixup_case();
  uint32_t host_reference(bool *found, int *source, bool *fixup);
  Arrival *push_head();
  void drive_beats(bool allow_beats);
  void drive_tree(bool drain);
  void drive_probe();
  void check_registers();
  uint32_t pick_enter_wkey();
  Beat make_beat();
  void tick();

  std::mt19937_64 rng_;
  std::unique_ptr<Vjf_rank_tb> top_;

  int policy_ = kHost;
  int shift_ = 0;
  uint64_t cycle_ = 0;
  uint64_t time_ns_ = 0;
  uint64_t seq_ = 0;

  Window win_;         // window registers
  Window force_;       // window in force this cycle
  Window force_prev_;  // window in force in the cycle before
  bool force_empty_ = true;       // global window empty in force this cycle
  bool force_empty_prev_ = true;  // and in the cycle before
  int empty_hold_ = 0;            // cycles the tree is kept empty

  // Push FIFO of the tracker: head arrivals in commit order, kept until the
  // cycle after they enter the tree
  std::deque<Arrival> arrivals_;
  bool take_head_ = false;

  // Directed stimulus: scripted beats and pops, a PUSH whenever a head
  // arrival waits, nothing random
  bool directed_ = false;
  Beat directed_beat_;
  bool directed_pop_ = false;
  uint32_t directed_ranks_[8] = {};
  uint32_t directed_keys_[8] = {};
  uint32_t directed_clamps_ = 0;
  Observation obs_prev_ = {};
  std::vector<QueueState> queues_;
  std::vector<TreeEntry> tree_;
  std::vector<uint32_t> recent_;
  Beat pipe_[5];  // pipe_[s] is the beat in stage Es this cycle
  uint32_t hot_[4] = {0, 1, 2, 3};
  uint32_t deep_queue_ = 0;
  bool deep_mode_ = false;
  int target_size_ = 8;

  // Commits of recent slots, for the forwarding cover count
  struct Slot {
    bool commit;
    uint32_t queue;
  };
  Slot history_[4] = {};

  // Pending model update for this cycle
  Observation obs_ = {};
  int op_kind_ = kNone;
  bool op_fire_ = false;
  TreeEntry op_entry_ = {};
  size_t pop_slot_ = 0;
};

void Bench::reset_model() {
  win_ = Window();
  force_ = Window();
  force_prev_ = Window();
  force_empty_ = true;
  force_empty_prev_ = true;
  empty_hold_ = 0;
  arrivals_.clear();
  obs_prev_ = Observation{};
  obs_prev_.tree_empty = true;
  queues_.assign(kQueues, QueueState());
  tree_.clear();
  recent_.clear();
  for (auto &b : pipe_) b = Beat();
  for (auto &h : history_) h = Slot{false, 0};
}

void Bench::tick() {
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  cycle_++;
  stats.cycles++;
  time_ns_ += 2 + rnd(3);
}

void Bench::do_reset(int cycles, bool under_traffic) {
  top_->rst_n = 0;
  top_->qm_valid_e0 = 0;
  top_->qm_valid_e4 = 0;
  top_->tree_op_valid = 0;
  top_->tree_empty = 1;
  top_->tree_first_valid = 0;
  top_->eval();
  for (int i = 0; i < cycles; i++) tick();
  top_->rst_n = 1;
  top_->eval();
  reset_model();
  if (under_traffic) stats.resets++;
}

// The sweep must visit every queue before rank_init_done rises
void Bench::wait_init() {
  int waited = 0;
  while (!top_->rank_init_done) {
    tick();
    waited++;
    if (waited > kQueues + 8) {
      error("rank_init_done late, cycles", waited, kQueues);
      return;
    }
  }
  if (waited < kQueues) error("rank_init_done early, cycles", waited, kQueues);
}

Beat Bench::make_beat() {
  Beat b;
  b.valid = true;
  if (deep_mode_ && chance(60)) {
    b.queue = deep_queue_;
  } else if (chance(60)) {
    b.queue = hot_[rnd(4)];
  } else {
    b.queue = rnd(kQueues);
  }
  static const uint32_t kLens[] = {0, 1, 63, 64, 65, 127, 128, 1500, 9000, 16383};
  b.len = chance(30) ? kLens[rnd(10)] : rnd(16384);
  if (chance(50)) {
    // Host ranks at the window edges and across the 16-bit wrap
    static const int32_t kEdges[] = {-32768, -32767, -32766, -1, 0, 1, 32766, 32767};
    uint32_t anchor = force_.base;
    if (!arrivals_.empty() && chance(50)) anchor = arrivals_[rnd(arrivals_.size())].wide;
    b.hrank = (anchor + kEdges[rnd(8)] + static_cast<int32_t>(rnd(3)) - 1) & 0xFFFF;
  } else {
    b.hrank = rnd(65536);
  }
  b.time = time_ns_;
  b.cls = (b.queue * 5 + rnd(2)) & 7;
  b.cost = chance(50) ? 1 + rnd(16) : rnd(65536);
  if (deep_mode_ && b.queue == deep_queue_) b.cost = 40000 + rnd(25536);
  b.budget = chance(20) ? 0xFFFF - rnd(4) : rnd(65536);
  b.commit = chance(85);
  if (deep_mode_ && b.queue == deep_queue_) {
    b.head = chance(2);
  } else {
    b.head = chance(30);
  }
  return b;
}

void Bench::drive_beats(bool allow_beats) {
  // Shift the stage array: the beat of E3 last cycle is in E4 now
  for (int s = 4; s > 0; s--) pipe_[s] = pipe_[s - 1];
  if (directed_) {
    pipe_[0] = directed_beat_;
  } else {
    pipe_[0] = (allow_beats && chance(75)) ? make_beat() : Beat();
  }

  const Beat &b0 = pipe_[0];
  top_->qm_valid_e0 = b0.valid;
  top_->qm_queue_e0 = b0.valid ? b0.queue : rnd(kQueues);
  top_->qm_len_e0 = b0.len;
  top_->qm_hrank_e0 = b0.hrank;
  top_->qm_time_e0 = b0.time & 0xFFFFFFFFFFFFull;

  const Beat &b2 = pipe_[2];
  top_->qm_class_e2 = b2.valid ? b2.cls : rnd(8);
  top_->qm_cost_e2 = b2.valid ? b2.cost : rnd(65536);
  top_->qm_budget_e2 = b2.valid ? b2.budget : rnd(65536);

  const Beat &b4 = pipe_[4];
  top_->qm_valid_e4 = b4.valid;
  top_->qm_commit_e4 = b4.valid && b4.commit;
  top_->qm_head_pre_e4 = b4.valid ? b4.head : chance(50);
}

uint32_t Bench::pick_enter_wkey() {
  if (!recent_.empty() && chance(45)) return recent_[rnd(recent_.size())];
  if (policy_ == kSp) {
    uint32_t k = chance(70) ? rnd(3) : rnd(8);
    static const int32_t kEdges[] = {-4097, -4096, -4095, -4094, 0, 4094, 4095, 4096, 4097};
    int32_t offset;
    if (chance(40)) {
      offset = kEdges[rnd(9)] + (chance(50) ? static_cast<int32_t>(force_.rh[k] - force_.rb[k]) : 0);
    } else {
      offset = static_cast<int32_t>(rnd(12000)) - 6000;
    }
    uint32_t round = (force_.rb[k] + static_cast<uint32_t>(offset)) & kRoundMask;
    if (chance(2)) round = static_cast<uint32_t>(rng_()) & kRoundMask;
    return (k << 29) | round;
  }
  if (policy_ == kSrpt) {
    uint32_t r = rnd(10);
    if (r < 3) return 32767;
    if (r < 6) return rnd(300);
    return rnd(32768);
  }
  uint32_t r = rnd(100);
  if (r < 3) return static_cast<uint32_t>(rng_());
  if (r < 40) {
    uint32_t lo = force_.high - kSpan;
    uint32_t hi = force_.base + kSpan;
    static const int32_t kNear[] = {-2, -1, 0, 1, 2};
    uint32_t edge = chance(50) ? lo : hi;
    if (chance(20)) edge = force_.high;
    return edge + kNear[rnd(5)];
  }
  return force_.base + static_cast<uint32_t>(static_cast<int32_t>(rnd(110000)) - 40000);
}

// Head register of the push FIFO: the oldest head arrival not yet in the
// tree, which waits from two cycles after its commit
Arrival *Bench::push_head() {
  for (auto &a : arrivals_) {
    if (a.entered != kNotEntered) continue;
    return (a.commit + 2 <= cycle_) ? &a : nullptr;
  }
  return nullptr;
}

// HOST reference of a beat committing now, with the global window empty in
// force in the cycle before: the oldest head arrival committed before now
// that had not entered the tree before that cycle. source tells where the
// rank engine finds it in that cycle: push FIFO head, E5, E4, or none.
uint32_t Bench::host_reference(bool *found, int *source, bool *fixup) {
  *found = false;
  *source = 3;
  *fixup = false;
  for (const auto &a : arrivals_) {
    if (a.commit >= cycle_) break;
    if (a.entered != kNotEntered && a.entered + 1 < cycle_) continue;
    uint64_t before = cycle_ - 1;
    *found = true;
    *source = (a.commit + 2 <= before) ? 0 : (a.commit + 1 == before) ? 1 : 2;
    *fixup = a.fixup;
    return a.wide;
  }
  return force_prev_.base;
}

void Bench::drive_tree(bool drain) {
  bool sp = (policy_ == kSp);
  bool empty = tree_.empty();
  size_t root = 0;
  for (size_t i = 1; i < tree_.size(); i++) {
    if (entry_before(tree_[i], tree_[root], sp)) root = i;
  }
  bool root_young = !empty && tree_[root].born + 1 == cycle_;
  bool have_visible = false;
  size_t visible = 0;
  for (size_t i = 0; i < tree_.size(); i++) {
    if (tree_[i].born + 2 > cycle_) continue;
    if (!have_visible || entry_before(tree_[i], tree_[visible], sp)) visible = i;
    have_visible = true;
  }

  if (chance(2)) target_size_ = 1 + rnd(kTreeCap);

  // Stretches with the tree empty, so that beats meet an empty window in force
  if (empty && !drain && empty_hold_ == 0 && chance(40)) {
    empty_hold_ = 1 + rnd(12);
    stats.empty_holds++;
  }

  Arrival *head = push_head();
  bool room = static_cast<int>(tree_.size()) < kTreeCap;

  op_kind_ = kNone;
  if (directed_) {
    op_kind_ = directed_pop_ ? kPop : head ? kPush : kNone;
    if (directed_pop_ && !have_visible) error("directed pop without a visible entry", 0, 1);
  } else if (empty_hold_ > 0) {
    empty_hold_--;
  } else if (drain) {
    if (head && room) {
      op_kind_ = kPush;
    } else if (have_visible) {
      op_kind_ = kPop;
    }
  } else {
    bool grow = static_cast<int>(tree_.size()) < target_size_;
    uint32_t r = rnd(100);
    if (!have_visible) {
      op_kind_ = (room && r < 70) ? kPush : kNone;
    } else if (r < 10) {
      op_kind_ = kNone;
    } else if (r < 50) {
      op_kind_ = kReplace;
    } else if (r < 75) {
      op_kind_ = (grow && room) ? kPush : kPop;
    } else {
      op_kind_ = grow ? kReplace : kPop;
    }
  }
  bool valid = op_kind_ != kNone || (!drain && !directed_ && chance(10));
  bool ready = directed_ || chance(90);
  if (op_kind_ == kNone) op_kind_ = rnd(4);  // offered but not taken, or ignored
  bool legal = (op_kind_ == kPush) || ((op_kind_ == kPop || op_kind_ == kReplace) && have_visible);
  op_fire_ = valid && ready && legal && op_kind_ != kNone;
  if (!legal) valid = false;

  bool enters = (op_kind_ == kPush || op_kind_ == kReplace);
  bool takes = (op_kind_ == kPop || op_kind_ == kReplace);

  // A PUSH takes the waiting head arrival, and so does a REPLACE whose pop
  // found the queue's last descriptor. Entries without one stand for others.
  take_head_ = head && enters && (op_kind_ == kPush || directed_ || chance(35));
  uint32_t wkey = take_head_ ? head->wide : pick_enter_wkey();
  top_->push_head_valid = head != nullptr;
  top_->push_head_wkey = head ? head->wide : static_cast<uint32_t>(rng_());
  op_entry_ = TreeEntry{0, 0, rnd(kQueues), rnd(4), rnd(1u << kIndexBits), cycle_, seq_++};

  top_->tree_op_valid = valid;
  top_->tree_op_ready = ready;
  top_->tree_op_kind = op_kind_;
  top_->enter_wkey = wkey;
  top_->tree_empty = empty;
  top_->tree_first_valid = !empty;
  top_->tree_first_young = root_young;
  top_->tree_first_entry = empty ? (rng_() & ((1ull << (kKeyLsb + 16)) - 1)) : pack_entry(tree_[root]);
  pop_slot_ = visible;
  top_->tree_pop_entry = (takes && have_visible) ? pack_entry(tree_[visible])
                                                 : (rng_() & ((1ull << (kKeyLsb + 16)) - 1));
  top_->eval();

  // Clamp of the entering rank, checked whenever an entry is offered
  ClampResult want = clamp_window(policy_, wkey, empty, force_);
  if (valid && enters) {
    stats.clamp_checks++;
    if (directed_ && top_->enter_clamp != kClampNone) directed_clamps_++;
    if (top_->enter_key != want.key) error("clamp key", top_->enter_key, want.key);
    if (top_->enter_raw_key != want.raw) error("clamp raw key", top_->enter_raw_key, want.raw);
    if (top_->enter_clamp != static_cast<uint32_t>(want.outcome)) {
      error("clamp outcome", top_->enter_clamp, want.outcome);
    }
    if (top_->enter_wkey_clamped != want.wide) {
      error("clamp wide rank", top_->enter_wkey_clamped, want.wide);
    }
  }

  // Entries that a window which had already taken in the op of the cycle
  // before would clamp otherwise
  if (valid && enters && op_fire_) {
    Window caught_up = win_;
    window_update(caught_up, obs_prev_, false);
    ClampResult caught = clamp_window(policy_, wkey, empty, caught_up);
    if (caught.outcome != want.outcome) stats.lag_clamps[sp]++;
    if (sp && want.outcome != kClampNone && caught_up.n[wkey >> 29] == 0) {
      stats.emptied_class_clamps++;
    }
  }

  obs_ = Observation{};
  obs_.policy = policy_;
  obs_.enter = op_fire_ && enters;
  obs_.take = op_fire_ && takes;
  obs_.tree_empty = empty;
  obs_.root_key = empty ? 0 : tree_[root].key;
  obs_.root_young = root_young;
  obs_.pop_skipped_root = takes && have_visible && visible != root;
  obs_.pop_key = (takes && have_visible) ? tree_[visible].key : 0;
  obs_.enter_wide = want.wide;
  op_entry_.key = want.key;
  op_entry_.wide = want.wide;

  if (op_fire_ && take_head_) {
    head->entered = cycle_;
    if (directed_ && head->tag >= 0) directed_keys_[head->tag] = want.key;
  }

  if (obs_.enter) {
    stats.clamps[sp][want.outcome]++;
    if (empty) stats.empty_enters++;
    if (!sp && !empty) {
      uint32_t lo = force_.high - kSpan;
      uint32_t hi = force_.base + kSpan;
      if ((lo >> 16) != (hi >> 16) && ((want.wide >> 16) != (force_.base >> 16))) {
        stats.wrap_straddles++;
      }
    }
    if (policy_ == kSrpt && wkey == 32767) stats.srpt_saturated++;
  }
  if (obs_.take && obs_.pop_skipped_root && root_young) stats.young_skips++;
  if (obs_.take && obs_.enter && sp && (want.wide >> 29) == (obs_.pop_key >> 13)) {
    stats.replace_same_class++;
  }
}

static uint32_t wide_field(const VlWide<8> &w, int k) {
  uint32_t got = 0;
  for (int b = 0; b < 29; b++) {
    int bit = k * 29 + b;
    if ((w[bit / 32] >> (bit % 32)) & 1u) got |= 1u << b;
  }
  return got;
}

static void set_wide(VlWide<8> &w, const uint32_t *values) {
  for (int i = 0; i < 8; i++) w[i] = 0;
  for (int k = 0; k < 8; k++) {
    for (int b = 0; b < 29; b++) {
      if ((values[k] >> b) & 1u) {
        int bit = k * 29 + b;
        w[bit / 32] |= 1u << (bit % 32);
      }
    }
  }
}

void Bench::drive_probe() {
  uint32_t policy = chance(40) ? kSp : rnd(5);
  uint32_t base;
  uint32_t high;
  uint32_t rb[8];
  uint32_t rh[8];
  bool class_empty[8];
  uint32_t r = rnd(100);

  // Consistent windows sit across the 16-bit and 32-bit wraps
  static const uint32_t kAnchors[] = {0x00000000u, 0x0000FFF0u, 0x00017FF8u, 0x0001FFFFu,
                                      0x7FFFFFF0u, 0xFFFF8000u, 0xFFFFFFF0u, 0x12340000u};
  bool consistent = r < 70;
  if (consistent) {
    base = kAnchors[rnd(8)] + rnd(64) - 32;
    high = base + (chance(30) ? (chance(50) ? 0 : kSpan) : rnd(kSpan + 1));
  } else {
    base = static_cast<uint32_t>(rng_());
    high = static_cast<uint32_t>(rng_());
  }
  bool class_consistent[8];
  for (int k = 0; k < 8; k++) {
    static const uint32_t kRoundAnchors[] = {0, 0x1FF0, 0x0FFF, 0x1FFFFFF0, 0x0FFFFFF0, 0x00012000};
    class_consistent[k] = chance(80);
    if (class_consistent[k]) {
      rb[k] = (kRoundAnchors[rnd(6)] + rnd(64) - 32) & kRoundMask;
      rh[k] = (rb[k] + (chance(30) ? (chance(50) ? 0 : kSpSpan) : rnd(kSpSpan + 1))) & kRoundMask;
    } else {
      rb[k] = static_cast<uint32_t>(rng_()) & kRoundMask;
      rh[k] = static_cast<uint32_t>(rng_()) & kRoundMask;
    }
    class_empty[k] = chance(15);
  }
  bool tree_empty = chance(10);

  // Entry of the previous cycle, inside the window it was clamped against.
  // Against a window of free values only an entry that opens the window is
  // driven, because the picks compare low bits only.
  Observation entry = {};
  entry.policy = static_cast<int>(policy);
  entry.enter = chance(50);
  entry.tree_empty = !consistent || chance(20);
  if (policy == kSp) {
    uint32_t k = rnd(8);
    if (!class_consistent[k]) class_empty[k] = true;
    uint32_t low = (rh[k] - kSpSpan) & kRoundMask;
    uint32_t span = (rb[k] + kSpSpan - low) & kRoundMask;
    uint32_t round = class_empty[k] ? static_cast<uint32_t>(rng_()) : low + rnd(span + 1);
    entry.enter_wide = (k << 29) | (round & kRoundMask);
  } else {
    uint32_t low = high - kSpan;
    entry.enter_wide = entry.tree_empty ? static_cast<uint32_t>(rng_())
                                        : low + rnd(base + kSpan - low + 1);
  }

  uint32_t w;
  uint32_t pick = rnd(100);
  if (policy == kSp) {
    uint32_t k = rnd(8);
    uint32_t round;
    static const int32_t kEdges[] = {-2, -1, 0, 1, 2};
    if (pick < 25) {
      round = rh[k] - kSpSpan + kEdges[rnd(5)];
    } else if (pick < 30) {
      round = rh[k] - kSpSpan - 0x2000u * (1 + rnd(3));
    } else if (pick < 60) {
      round = rb[k] + kSpSpan + kEdges[rnd(5)];
    } else if (pick < 70) {
      round = rb[k] + 0x10000000u + kEdges[rnd(5)];
    } else if (pick < 90) {
      round = rb[k] + rnd(20000) - 10000;
    } else {
      round = static_cast<uint32_t>(rng_());
    }
    w = (k << 29) | (round & kRoundMask);
  } else {
    static const int32_t kEdges[] = {-2, -1, 0, 1, 2};
    if (pick < 25) {
      w = high - kSpan + kEdges[rnd(5)];
    } else if (pick < 30) {
      w = high - kSpan - 0x10000u * (1 + rnd(3));
    } else if (pick < 60) {
      w = base + kSpan + kEdges[rnd(5)];
    } else if (pick < 70) {
      w = base + 0x80000000u + kEdges[rnd(5)] * 20000;
    } else if (pick < 90) {
      w = base + rnd(140000) - 70000;
    } else {
      w = static_cast<uint32_t>(rng_());
    }
  }

  top_->probe_policy = policy;
  top_->probe_wkey = w;
  top_->probe_tree_empty = tree_empty;
  top_->probe_base_q = base;
  top_->probe_high_q = high;
  set_wide(top_->probe_sp_rb_q, rb);
  set_wide(top_->probe_sp_rh_q, rh);
  uint32_t empty_bits = 0;
  for (int k = 0; k < 8; k++) empty_bits |= class_empty[k] ? (1u << k) : 0;
  top_->probe_sp_empty_q = empty_bits;
  top_->probe_enter_valid = entry.enter;
  top_->probe_enter_fresh = entry.tree_empty;
  top_->probe_enter_wkey = entry.enter_wide;
  top_->eval();

  Window regs;
  regs.base = base;
  regs.high = high;
  for (int k = 0; k < 8; k++) {
    regs.rb[k] = rb[k];
    regs.rh[k] = rh[k];
    regs.n[k] = class_empty[k] ? 0 : 1;
  }
  if (entry.enter) stats.probe_entries++;
  ClampResult want = clamp_window(static_cast<int>(policy), w, tree_empty,
                                  window_in_force(regs, entry));
  stats.probe_checks++;
  stats.probe_clamps[policy == kSp][want.outcome]++;
  if (want.outcome != kClampNone && want.key == want.raw) stats.same_key_clamps[policy == kSp]++;
  if (top_->probe_key != want.key) error("probe key", top_->probe_key, want.key);
  if (top_->probe_raw_key != want.raw) error("probe raw key", top_->probe_raw_key, want.raw);
  if (top_->probe_clamp != static_cast<uint32_t>(want.outcome)) {
    error("probe outcome", top_->probe_clamp, want.outcome);
  }
  if (top_->probe_wkey_clamped != want.wide) {
    error("probe wide rank", top_->probe_wkey_clamped, want.wide);
  }
}

void Bench::check_registers() {
  stats.window_checks++;
  if (top_->rank_base_q != win_.base) error("window base register", top_->rank_base_q, win_.base);
  if (top_->rank_high_q != win_.high) error("window high register", top_->rank_high_q, win_.high);
  if (top_->rank_base_w != force_.base) error("window base in force", top_->rank_base_w, force_.base);
  if (top_->rank_high_w != force_.high) error("window high in force", top_->rank_high_w, force_.high);
  for (int k = 0; k < 8; k++) {
    if (wide_field(top_->rank_sp_rb_q, k) != win_.rb[k]) {
      error("class round base register", wide_field(top_->rank_sp_rb_q, k), win_.rb[k]);
    }
    if (wide_field(top_->rank_sp_rh_q, k) != win_.rh[k]) {
      error("class round high register", wide_field(top_->rank_sp_rh_q, k), win_.rh[k]);
    }
    if (wide_field(top_->rank_sp_rb, k) != force_.rb[k]) {
      error("class round base in force", wide_field(top_->rank_sp_rb, k), force_.rb[k]);
    }
    if (wide_field(top_->rank_sp_rh, k) != force_.rh[k]) {
      error("class round high in force", wide_field(top_->rank_sp_rh, k), force_.rh[k]);
    }
  }
  uint32_t empty_bits = 0;
  for (int k = 0; k < 8; k++) empty_bits |= (win_.n[k] == 0) ? (1u << k) : 0;
  if (top_->rank_sp_empty_q != empty_bits) {
    error("class empty flags", top_->rank_sp_empty_q, empty_bits);
  }

  // Every live key stays inside the window in force of its policy
  if (policy_ != kSp && !tree_.empty()) {
    if (force_.high - force_.base > kSpan) error("model span", force_.high - force_.base, kSpan);
    for (const auto &e : tree_) {
      if (e.wide - force_.base > force_.high - force_.base) {
        error("live key outside window", e.wide, force_.base);
      }
    }
  }
  if (policy_ == kSp) {
    for (const auto &e : tree_) {
      uint32_t k = e.wide >> 29;
      uint32_t round = e.wide & kRoundMask;
      uint32_t span = (force_.rh[k] - force_.rb[k]) & kRoundMask;
      if (span > kSpSpan || ((round - force_.rb[k]) & kRoundMask) > span) {
        error("live round outside class window", round, force_.rb[k]);
      }
    }
  }
}

void Bench::step(bool allow_beats, bool drain) {
  drive_beats(allow_beats);
  drive_tree(drain);
  drive_probe();

  // Rank of the beat in E4
  const Beat &b4 = pipe_[4];
  if (b4.valid) {
    QueueState &qs = queues_[b4.queue];
    uint32_t round = 0;
    bool found = false;
    int source = 3;
    bool from_fixup = false;
    uint32_t host_ref = force_prev_.base;
    if (force_empty_prev_) host_ref = host_reference(&found, &source, &from_fixup);
    uint32_t want = rank_model(policy_, shift_, b4, force_prev_, host_ref, qs, &round);
    stats.rank_checks++;
    stats.rank_by_policy[policy_]++;
    if (top_->rank_wkey_e4 != want) error("rank_wkey_e4", top_->rank_wkey_e4, want);
    if (directed_ && b4.tag >= 0) directed_ranks_[b4.tag] = top_->rank_wkey_e4;
    if (policy_ == kWfq && !b4.head && want - force_prev_.base > kSpan &&
        want - force_prev_.base < 0x80000000u) {
      stats.deep_wfq++;
    }
    if (policy_ == kHost && force_empty_prev_) {
      stats.host_empty++;
      stats.host_from[source]++;
      if (from_fixup) stats.host_from_fixup++;
      uint32_t from_base =
          force_prev_.base + static_cast<uint32_t>(signed16(b4.hrank - force_prev_.base));
      if (from_base != want) stats.host_moved++;
    }
    for (int d = 0; d < 4; d++) {
      if (history_[d].commit && history_[d].queue == b4.queue) {
        stats.follow[d + 1]++;
        break;
      }
    }
    if (b4.commit) {
      if (policy_ == kSp) qs.last_round = round;
      if (policy_ == kWfq) qs.last_finish = want;
      recent_.push_back(want);

      // A beat linked behind a descriptor that a pop takes in the same cycle
      // becomes a head arrival in E5
      bool fixup = !b4.head && obs_.take && (directed_ ? b4.fixup : chance(30));
      if (directed_ && b4.fixup && !fixup) error("directed fixup without a pop", 0, 1);
      if (b4.head || fixup) arrivals_.push_back(Arrival{cycle_, want, kNotEntered, fixup, b4.tag});
      if (fixup) stats.fixups++;
      if (recent_.size() > 64) recent_.erase(recent_.begin());
    }
  }
  for (int d = 3; d > 0; d--) history_[d] = history_[d - 1];
  history_[0] = Slot{b4.valid && b4.commit, b4.queue};

  // Window and tree at the end of the cycle. The registers take in the
  // observation of the cycle before.
  window_update(win_, obs_prev_);
  obs_prev_ = obs_;
  force_prev_ = force_;
  force_empty_prev_ = force_empty_;
  force_ = window_in_force(win_, obs_prev_);
  force_empty_ = obs_prev_.tree_empty && !obs_prev_.enter;
  if (obs_.take) tree_.erase(tree_.begin() + static_cast<long>(pop_slot_));
  if (obs_.enter) tree_.push_back(op_entry_);
  while (!arrivals_.empty() && arrivals_.front().entered != kNotEntered &&
         arrivals_.front().entered + 2 < cycle_) {
    arrivals_.pop_front();
  }

  tick();
  check_registers();
}

static Beat host_beat(int tag, uint32_t queue, uint32_t hrank, bool head) {
  Beat b;
  b.valid = true;
  b.queue = queue;
  b.len = 64;
  b.hrank = hrank;
  b.commit = true;
  b.head = head;
  b.tag = tag;
  return b;
}

// Runs one HOST case from reset. beats[i] commits in cycle commits[i], and
// a PUSH is issued whenever a head arrival waits, except in the pop cycles.
void Bench::directed_case(const char *name, const std::vector<Beat> &beats,
                          const std::vector<int> &commits, const std::vector<int> &pops,
                          int cycles) {
  policy_ = kHost;
  top_->regs_policy = kHost;
  top_->regs_wfq_shift = 0;
  do_reset(4, false);
  wait_init();

  directed_ = true;
  for (auto &r : directed_ranks_) r = 0;
  for (auto &k : directed_keys_) k = 0;
  directed_clamps_ = 0;
  uint64_t errors = stats.errors;
  for (int c = 0; c < cycles; c++) {
    directed_beat_ = Beat();
    for (size_t i = 0; i < beats.size(); i++) {
      if (commits[i] == c + 4) directed_beat_ = beats[i];
    }
    directed_pop_ = false;
    for (int p : pops) directed_pop_ = directed_pop_ || (p == c);
    step(false, false);
  }
  directed_ = false;
  directed_pop_ = false;
  for (int guard = 0; (!tree_.empty() || !arrivals_.empty()) && guard < 100; guard++) {
    step(false, true);
  }
  if (stats.errors != errors) std::printf("ERROR in directed case: %s\n", name);
  stats.directed_cases++;
}

// Queue 1 opens the empty tree with rank 32,000 and queue 2 follows lag
// cycles later with rank 33,000. Both keep their ranks and enter unclamped.
void Bench::host_burst_case(int lag) {
  const uint32_t rank_first = 32000;
  const uint32_t rank_second = 33000;
  directed_case("burst into an empty tree",
                {host_beat(0, 1, rank_first, true), host_beat(1, 2, rank_second, true)},
                {4, 4 + lag}, {}, lag + 12);
  if (directed_ranks_[0] != rank_first) {
    error("burst case first rank", directed_ranks_[0], rank_first);
  }
  if (directed_ranks_[1] != rank_second) {
    error("burst case second rank", directed_ranks_[1], rank_second);
  }
  if (directed_clamps_ != 0) error("burst case clamps", directed_clamps_, 0);
}

// Queue 1 holds the only entry, key 0x0000, popped in cycle p = 10 with no
// pop after it. Head arrivals of queue 2 at 0x0000, queue 3 at 0x7000 and
// queue 4 at 0xE000 commit in p + 1, p + 3 and p + 4. Queue 2 opens the
// window in p + 3 and is the reference of both later beats, so queue 3 lies
// 0x7000 above it and queue 4 0x2000 below it, clamped LOW to key 0xF001.
void Bench::review_unopened_case() {
  directed_case("head arrival that has not opened the window",
                {host_beat(0, 1, 0x0000, true), host_beat(1, 2, 0x0000, true),
                 host_beat(2, 3, 0x7000, true), host_beat(3, 4, 0xE000, true)},
                {4, 11, 13, 14}, {10}, 24);
  static const uint32_t kRanks[] = {0x00000000u, 0x00000000u, 0x00007000u, 0xFFFFE000u};
  for (int i = 0; i < 4; i++) {
    if (directed_ranks_[i] != kRanks[i]) error("unopened case rank", directed_ranks_[i], kRanks[i]);
  }
  if (directed_keys_[3] != 0xF001u) {
    error("unopened case key of queue 4", directed_keys_[3], 0xF001u);
  }
  if (signed16(directed_keys_[2] - directed_keys_[1]) <= 0) {
    error("unopened case key of queue 3 not above queue 2", directed_keys_[2], directed_keys_[1]);
  }
}

// Queue 1 holds the only entry, key 0x0000, for its only descriptor, popped
// in cycle p = 10. Its next beat, at 0x7000, commits in p and becomes a head
// arrival in E5, which opens the tree in p + 2. A head arrival of queue 2 at
// 0xE000 committing in p + 3 is unwrapped against it to 0x0000_E000 and
// enters unclamped behind it.
void Bench::review_fixup_case() {
  Beat next = host_beat(1, 1, 0x7000, false);
  next.fixup = true;
  directed_case("head arrival made in E5",
                {host_beat(0, 1, 0x0000, true), next, host_beat(2, 2, 0xE000, true)},
                {4, 10, 13}, {10}, 24);
  static const uint32_t kRanks[] = {0x00000000u, 0x00007000u, 0x0000E000u};
  for (int i = 0; i < 3; i++) {
    if (directed_ranks_[i] != kRanks[i]) error("E5 case rank", directed_ranks_[i], kRanks[i]);
  }
  if (directed_keys_[2] != 0xE000u) error("E5 case key of queue 2", directed_keys_[2], 0xE000u);
  if (directed_clamps_ != 0) error("E5 case clamps", directed_clamps_, 0);
}

bool Bench::run(uint64_t phases) {
  top_->clk = 0;
  top_->regs_policy = kHost;
  top_->regs_wfq_shift = 0;
  for (int lag = 1; lag <= 4 && stats.errors == 0; lag++) host_burst_case(lag);
  if (stats.errors == 0) review_unopened_case();
  if (stats.errors == 0) review_fixup_case();
  do_reset(4);
  wait_init();

  for (uint64_t phase = 0; phase < phases && stats.errors == 0; phase++) {
    // Policy changes only with the tree and the pipeline empty
    policy_ = static_cast<int>(phase % 5);
    if (phase >= 5) policy_ = rnd(5);
    shift_ = chance(40) ? 0 : rnd(16);
    top_->regs_policy = policy_;
    top_->regs_wfq_shift = shift_;
    deep_mode_ = (policy_ == kWfq) && chance(70);
    deep_queue_ = rnd(kQueues);
    for (auto &h : hot_) h = rnd(kQueues);
    if (chance(50)) time_ns_ = (1ull << 38) - 20000 - rnd(20000);

    uint64_t cycles = 2000 + rnd(3000);
    uint64_t reset_at = (phase == 3) ? 500 + rnd(1000) : ~0ull;
    for (uint64_t c = 0; c < cycles && stats.errors == 0; c++) {
      if (c == reset_at) {
        do_reset(3);
        wait_init();
      }
      // Gaps in which the tree drains and refills from empty
      bool gap = (c % 700) > 640;
      step(!gap, gap);
    }

    // Drain: pipeline first, then the tree
    for (int c = 0; c < 8; c++) step(false, true);
    for (int guard = 0; (!tree_.empty() || !arrivals_.empty()) && guard < 10000; guard++) {
      step(false, true);
    }
    for (int c = 0; c < 4; c++) step(false, true);
  }
  return stats.errors == 0;
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  uint32_t seed = 1;
  uint64_t phases = 20;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    if (arg.rfind("+phases=", 0) == 0) phases = std::stoull(arg.substr(8));
  }

  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(static_cast<int>(seed));
  ctx->commandArgs(argc, argv);

  Stats stats;
  bool ok;
  {
    Bench bench(seed, ctx.get());
    ok = bench.run(phases);
    stats = bench.stats;
  }

  std::printf("seed %u, %llu cycles, %llu resets\n", seed,
              static_cast<unsigned long long>(stats.cycles),
              static_cast<unsigned long long>(stats.resets));
  std::printf("rank checks %llu (HOST %llu, SP %llu, WFQ %llu, EDF %llu, SRPT %llu)\n",
              static_cast<unsigned long long>(stats.rank_checks),
              static_cast<unsigned long long>(stats.rank_by_policy[0]),
              static_cast<unsigned long long>(stats.rank_by_policy[1]),
              static_cast<unsigned long long>(stats.rank_by_policy[2]),
              static_cast<unsigned long long>(stats.rank_by_policy[3]),
              static_cast<unsigned long long>(stats.rank_by_policy[4]));
  std::printf("entering clamp checks %llu, probe checks %llu, window checks %llu\n",
              static_cast<unsigned long long>(stats.clamp_checks),
              static_cast<unsigned long long>(stats.probe_checks),
              static_cast<unsigned long long>(stats.window_checks));
  std::printf("entering clamps global none/low/high %llu/%llu/%llu, SP %llu/%llu/%llu\n",
              static_cast<unsigned long long>(stats.clamps[0][0]),
              static_cast<unsigned long long>(stats.clamps[0][1]),
              static_cast<unsigned long long>(stats.clamps[0][2]),
              static_cast<unsigned long long>(stats.clamps[1][0]),
              static_cast<unsigned long long>(stats.clamps[1][1]),
              static_cast<unsigned long long>(stats.clamps[1][2]));
  std::printf("probe clamps global none/low/high %llu/%llu/%llu, SP %llu/%llu/%llu\n",
              static_cast<unsigned long long>(stats.probe_clamps[0][0]),
              static_cast<unsigned long long>(stats.probe_clamps[0][1]),
              static_cast<unsigned long long>(stats.probe_clamps[0][2]),
              static_cast<unsigned long long>(stats.probe_clamps[1][0]),
              static_cast<unsigned long long>(stats.probe_clamps[1][1]),
              static_cast<unsigned long long>(stats.probe_clamps[1][2]));
  std::printf("16-bit wrap straddles %llu, deep WFQ ranks %llu, SRPT saturated keys %llu\n",
              static_cast<unsigned long long>(stats.wrap_straddles),
              static_cast<unsigned long long>(stats.deep_wfq),
              static_cast<unsigned long long>(stats.srpt_saturated));
  std::printf("same queue committed 1/2/3/4 slots ahead %llu/%llu/%llu/%llu\n",
              static_cast<unsigned long long>(stats.follow[1]),
              static_cast<unsigned long long>(stats.follow[2]),
              static_cast<unsigned long long>(stats.follow[3]),
              static_cast<unsigned long long>(stats.follow[4]));
  stats.sp_young_lowers = young_lowers;
  std::printf("SP round bases lowered by a skipped young entry %llu\n",
              static_cast<unsigned long long>(stats.sp_young_lowers));
  std::printf("clamps by the lag global/SP %llu/%llu, SP clamps against an emptied class %llu\n",
              static_cast<unsigned long long>(stats.lag_clamps[0]),
              static_cast<unsigned long long>(stats.lag_clamps[1]),
              static_cast<unsigned long long>(stats.emptied_class_clamps));
  std::printf("clamps with an unchanged key global/SP %llu/%llu\n",
              static_cast<unsigned long long>(stats.same_key_clamps[0]),
              static_cast<unsigned long long>(stats.same_key_clamps[1]));
  std::printf("HOST ranks with the window empty in force %llu, against the push FIFO head/E5/E4/"
              "base %llu/%llu/%llu/%llu, moved %llu\n",
              static_cast<unsigned long long>(stats.host_empty),
              static_cast<unsigned long long>(stats.host_from[0]),
              static_cast<unsigned long long>(stats.host_from[1]),
              static_cast<unsigned long long>(stats.host_from[2]),
              static_cast<unsigned long long>(stats.host_from[3]),
              static_cast<unsigned long long>(stats.host_moved));
  std::printf("head arrivals made in E5 %llu, HOST references among them %llu\n",
              static_cast<unsigned long long>(stats.fixups),
              static_cast<unsigned long long>(stats.host_from_fixup));
  std::printf("young skips %llu, same-class replaces %llu, entries into an empty tree %llu\n",
              static_cast<unsigned long long>(stats.young_skips),
              static_cast<unsigned long long>(stats.replace_same_class),
              static_cast<unsigned long long>(stats.empty_enters));

  // Cover points that must have been reached for the run to count
  struct Cover {
    const char *name;
    uint64_t count;
  } covers[] = {
      {"global low clamp", stats.clamps[0][1]},
      {"global high clamp", stats.clamps[0][2]},
      {"SP low clamp", stats.clamps[1][1]},
      {"SP high clamp", stats.clamps[1][2]},
      {"16-bit wrap straddle", stats.wrap_straddles},
      {"deep WFQ rank", stats.deep_wfq},
      {"SRPT saturated key", stats.srpt_saturated},
      {"forward from E4", stats.follow[1]},
      {"forward at E2", stats.follow[2]},
      {"forward at E1", stats.follow[3]},
      {"forward at E0", stats.follow[4]},
      {"young skip", stats.young_skips},
      {"SP young skip lowering the round base", stats.sp_young_lowers},
      {"same-class replace", stats.replace_same_class},
      {"reset under traffic", stats.resets > 1 ? 1u : 0u},
      {"probe with an entry of the previous cycle", stats.probe_entries},
      {"global clamp that only the window in force makes", stats.lag_clamps[0]},
      {"SP clamp that only the window in force makes", stats.lag_clamps[1]},
      {"SP clamp against a class emptied by the previous pop", stats.emptied_class_clamps},
      {"global clamp that leaves the 16-bit key unchanged", stats.same_key_clamps[0]},
      {"SP clamp that leaves the 13-bit round unchanged", stats.same_key_clamps[1]},
      {"HOST directed cases, burst lags 1 to 4 and both review cases",
       stats.directed_cases == 6 ? 1u : 0u},
      {"HOST rank against the push FIFO head", stats.host_from[0]},
      {"HOST rank against the head arrival committed in the cycle before", stats.host_from[1]},
      {"HOST rank against the head arrival committing in E4", stats.host_from[2]},
      {"HOST rank against the base with the window empty in force", stats.host_from[3]},
      {"HOST rank that the window base would unwrap otherwise", stats.host_moved},
      {"HOST rank against a head arrival made in E5", stats.host_from_fixup},
  };
  for (const auto &c : covers) {
    if (c.count == 0) {
      std::printf("FAIL cover point not reached: %s\n", c.name);
      ok = false;
    }
  }
  if (stats.errors) std::printf("FAIL %llu mismatches\n", static_cast<unsigned long long>(stats.errors));
  if (ok) std::printf("PASS jf_rank seed %u\n", seed);
  return ok ? 0 : 1;
}
