// ============================================================================
// jf_qm_tb.cpp : queue manager unit testbench with behavioural neighbours
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjf_qm.h"
#include "jf_qm_model.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

// ============================================================================
// Build sizes
// ============================================================================

#ifdef JF_CFG_SMALL
static const int kQueues     = 8;
static const int kDescs      = 32;
static const int kStaleLimit = 14 - 8;
#else
static const int kQueues     = 16384;
static const int kDescs      = 32768;
static const int kStaleLimit = 21844 - 16384;
#endif

static const int kCommitDelay = 5;
static const int kRspDepth    = 16;
static const int kPushDepth   = 16;
static const int kPushFree    = 8;

// Allocation bounds from the free strobe: a pop's index is freed one cycle
// after its decision and is free for allocation 4 cycles after the decision,
// a walker index 4 cycles after the walker returns it
static const int kPopFreeBound  = 3;
static const int kWalkFreeBound = 4;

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
  bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }

 private:
  uint64_t state_ = 1;
};

static uint64_t mix(uint64_t x) {
  x = (x ^ (x >> 33)) * 0xFF51AFD7ED558CCDull;
  x = (x ^ (x >> 33)) * 0xC4CEB9FE1A85EC53ull;
  return x ^ (x >> 33);
}

// Wide rank that the stand-in rank engine returns for a beat
static uint32_t wkey_of(uint64_t id, bool head_pre) {
  return static_cast<uint32_t>(mix(id)) ^ (head_pre ? 0x5A5A5A5Au : 0u);
}

// ============================================================================
// Testbench
// ============================================================================

struct Knobs {
  double beat      = 0.8;   // s_enq_tvalid when no beat is held
  double rsp_ready = 0.9;   // m_rsp_tready
  double pop       = 0.7;   // a pop is decided for a candidate
  double push      = 0.5;   // a waiting push enters the tree
  double target    = 0.3;   // candidate of a queue whose beat commits next
  double qop       = 0.02;  // a register operation is issued
  double disable   = 0.3;   // share of QCTRL writes with ENABLE 0
  double enable    = 0.4;   // share of QCTRL writes with ENABLE 1
  double bad       = 0.02;  // reserved bits or a queue beyond the count
  double small_cap = 0.2;   // share of QCAP writes with a small cap
  double ctrl      = 0.4;   // share of operations on QCTRL
  int active       = 16;    // queues in use
};

struct Slot {
  enum Kind { kBeat, kOp, kRecheck } kind = kBeat;
  uint64_t take = 0;
  qm::Beat beat;
  qm::Op op;
  int recheck_count = 0;
  bool e2_seen      = false;
  int e2_class = 0, e2_cost = 0, e2_budget = 0;
};

struct TreeEntry {
  int queue         = 0;
  int gen           = 0;
  int index         = 0;
  uint64_t inserted = 0;
};

struct PushExpect {
  bool valid  = false;
  int queue   = 0;
  int gen     = 0;
  int32_t idx = -1;
  uint32_t wkey = 0;
  uint32_t mark = 0;
  uint64_t id   = 0;
};

struct Walk {
  int queue = 0;
  std::deque<qm::Desc> list;
  uint64_t start = 0;
  size_t returned = 0;
  bool have_cur = false;
  bool awaiting = false;
  int cur = 0;
};

struct Response {
  int status = 0;
  uint32_t queue = 0;
  uint16_t handle = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t cycles, int resets, int phase_len)
      : seed_(seed), cycles_(cycles), resets_(resets), phase_len_(phase_len), model_(kQueues, kStaleLimit) {
    rng_.seed(seed);
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    dut_ = std::make_unique<Vjf_qm>(ctx_.get());
  }

  int run();
  void set_trace(int queue) { trace_ = queue; }
#if VM_TRACE
  void set_vcd(uint64_t from, uint64_t to) {
    Verilated::traceEverOn(true);
    vcd_      = std::make_unique<VerilatedVcdC>();
    vcd_from_ = from;
    vcd_to_   = to;
    dut_->trace(vcd_.get(), 99);
    vcd_->open("jf_qm_tb.vcd");
  }
#endif

 private:
  // Cycle steps
  void drive_early();
  void decide();
  void check_and_apply();
  void edge();
  void do_reset(int cycles);
  void new_phase();
  void fill_phase();

  // Pieces
  void choose_candidate();
  void issue_pop();
  void evaluate_commit();
  void apply_commit();
  void record_handshakes();
  void check_e0();
  void final_drain();
  bool drained() const;
  int64_t free_any(uint64_t c) const;
  int64_t free_sure(uint64_t c) const;
  int random_queue();
  uint64_t make_beat_data(qm::Beat &b);
  void fail(const char *fmt, ...);

  uint64_t seed_, cycles_;
  int resets_, phase_len_;
  Random rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vjf_qm> dut_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> vcd_;
  uint64_t vcd_from_ = 0, vcd_to_ = 0;
#endif
  qm::Model model_;
  Knobs k_;
  std::vector<int> active_;

  uint64_t fill_at_  = 0;
  uint64_t fill_end_ = 0;
  uint64_t fill_full_ = 0;
  uint64_t now_      = 0;
  bool failed_       = false;
  int errors_        = 0;
  uint64_t next_id_  = 1;
  bool init_seen_    = false;
  int init_delay_    = 0;
  bool regs_init_    = false;
  bool quiet_        = false;
  uint64_t quiet_end_ = 0;
  std::vector<uint64_t> reset_at_;

  // Enqueue stream
  bool beat_held_ = false;
  qm::Beat beat_;
  uint64_t beat_data_ = 0;
  std::deque<Slot> slots_;
  std::deque<Response> rsp_expect_;
  int rsp_owed_ = 0;
  int rsp_level_ = 0;
  bool expect_ready_ = false;

  // Commit of this cycle, between its evaluation and its update
  struct CommitWork {
    bool valid = false;
    Slot slot;
    qm::BeatResult beat;
    int status = 0;
    qm::OpResult op;
    qm::Desc desc;
  } cw_;

  // Registers
  bool op_valid_ = false;
  bool op_outstanding_ = false;
  qm::Op op_;
  uint64_t op_since_ = 0;
  int queue_count_ = kQueues;
  bool drain_ = false;
  int trace_ = -1;

  // Tracker stand-in
  std::vector<TreeEntry> tree_;
  std::vector<std::array<int, 4>> gen_count_;  // entries per queue and generation, tree and push FIFO
  std::deque<std::pair<TreeEntry, uint64_t>> push_fifo_;
  bool cand_valid_ = false;
  TreeEntry cand_;
  bool prev_cmt_valid_ = false;
  int prev_cmt_queue_ = 0;
  bool prev_link_valid_ = false;
  int prev_link_index_ = 0;
  uint64_t prev_link_next_ = 0;
  bool free_valid_ = false;
  int free_index_ = 0;
  bool dec_valid_ = false, dec_stale_ = false, dec_last_ = false;
  int dec_queue_ = 0;
  uint64_t dec_deq_ = 0;
  qm::PopResult pop_;
  bool pop_live_ = false;
  int pop_index_ = 0;
  std::vector<uint64_t> replica_;
  std::vector<uint64_t> enq_replica_;
  std::deque<std::pair<uint64_t, std::pair<int, uint64_t>>> replica_writes_;
  int replica_delay_ = 0;
  uint64_t rep_out_ = 0;
  int live_pop_prev_ = 0;
  PushExpect push_expect_;
  bool disable_now_ = false;
  int disable_queue_ = 0;

  // Walker stand-in
  std::deque<Walk> walks_;
  std::deque<std::pair<int, uint64_t>> walker_free_;
  bool rcl_valid_ = false;
  bool back_pending_ = false;
  int back_expect_   = 0;
  int back_at_       = 0;
  int rcl_queue_ = 0, rcl_count_ = 0;
  int held_ = 0;

  // Free-entry accounting of the model
  uint64_t allocs_ = 0;
  std::deque<std::pair<uint64_t, int>> returns_;  // cycle, 0 pop or 1 walker
  uint64_t returns_old_ = 0;
  std::vector<char> live_index_;

  // Outcome counts
  uint64_t n_beats_[5] = {0, 0, 0, 0, 0};
  uint64_t n_pops_ = 0, n_stale_ = 0, n_last_ = 0, n_push_ = 0, n_fixup_ = 0, n_meet_ = 0;
  uint64_t n_ops_ = 0, n_disable_ = 0, n_flush_ = 0, n_held_ = 0, n_refused_ = 0, n_recheck_ = 0;
  uint64_t n_walked_ = 0, n_either_ = 0, n_rsp_ = 0, n_fwd_link_ = 0, n_fwd_enq_ = 0;
  uint64_t n_stall_afull_ = 0, n_resets_ = 0;
};

void Bench::fail(const char *fmt, ...) {
  if (errors_ < 10) {
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("ERROR cycle %" PRIu64 ": %s\n", now_, text);
  }
  errors_++;
  failed_ = true;
}

int Bench::random_queue() { return active_[rng_.below(active_.size())]; }

// ============================================================================
// Phases
// ============================================================================

void Bench::new_phase() {
  static const int kActive[]  = {1, 2, 4, 8, 64, 1024, 16384};
  static const double kPush[] = {0.05, 0.3, 0.7, 1.0};
  int choice   = static_cast<int>(rng_.below(7));
  k_.active    = std::min(kActive[choice], kQueues);
  k_.beat      = 0.3 + 0.7 * (rng_.below(8) / 7.0);
  k_.rsp_ready = rng_.chance(0.2) ? 0.1 + 0.3 * (rng_.below(4) / 3.0) : 0.9;
  k_.pop       = rng_.chance(0.15) ? 0.0 : 0.3 + 0.7 * (rng_.below(8) / 7.0);
  k_.push      = kPush[rng_.below(4)];
  k_.target    = rng_.chance(0.5) ? 0.6 : 0.1;
  k_.qop       = rng_.chance(0.3) ? 0.1 : 0.01;
  k_.disable   = 0.1 + 0.4 * (rng_.below(4) / 3.0);
  k_.enable    = 0.5;
  k_.bad       = rng_.chance(0.3) ? 0.05 : 0.005;
  k_.small_cap = rng_.chance(0.5) ? 0.5 : 0.1;

  // Flush storm: few pops, so stale entries pile up and enables get refused
  k_.ctrl = 0.375;
  if (rng_.chance(0.3)) {
    k_.active  = std::min(kActive[rng_.below(4)], kQueues);
    k_.pop     = 0.02;
    k_.qop     = 0.3;
    k_.disable = 0.5;
    k_.beat    = 0.8;
    k_.ctrl    = 0.8;
  }
  active_.clear();
  int base = static_cast<int>(rng_.below(kQueues));
  int step = k_.active == kQueues ? 1 : 1 + static_cast<int>(rng_.below(3));
  for (int i = 0; i < k_.active; i++) active_.push_back((base + i * step) % kQueues);
}

// Pops stop until the store runs out, on enabled queues with no cap
void Bench::fill_phase() {
  k_.beat      = 1.0;
  k_.rsp_ready = 1.0;
  k_.pop       = 0.0;
  k_.push      = 1.0;
  k_.target    = 0.0;
  k_.qop       = 0.0;
  k_.bad       = 0.0;
  active_.clear();
  for (int i = 0; i < kQueues && static_cast<int>(active_.size()) < 1024; i++) {
    const qm::Queue &x = model_.queue(i);
    if (x.enable && x.cap > kDescs / 4 && i < queue_count_) active_.push_back(i);
  }
  if (active_.empty()) active_.push_back(0);
}

// ============================================================================
// Beats
// ============================================================================

uint64_t Bench::make_beat_data(qm::Beat &b) {
  b.id = next_id_++;
  b.queue = static_cast<uint32_t>(random_queue());
  if (rng_.chance(k_.bad)) {
    int kind = static_cast<int>(rng_.below(3));
    if (kind == 0) b.reserved = true;
    if (kind == 1) b.queue = static_cast<uint32_t>(rng_.below(1 << 14));
    if (kind == 2 && queue_count_ < kQueues) b.queue = static_cast<uint32_t>(queue_count_ + rng_.below(kQueues - queue_count_));
  }
  int lk = static_cast<int>(rng_.below(6));
  b.length = lk == 0 ? 0 : lk == 1 ? 16383 : lk == 2 ? 64 * rng_.below(4) : static_cast<uint16_t>(rng_.below(16384));
  b.handle = static_cast<uint16_t>(b.id);
  b.hrank  = static_cast<uint16_t>(rng_.next());
  uint64_t data = (static_cast<uint64_t>(b.queue) & 0x3FFF) | (static_cast<uint64_t>(b.length) << 14) |
                  (static_cast<uint64_t>(b.handle) << 28) | (static_cast<uint64_t>(b.hrank) << 44);
  if (b.reserved) data |= static_cast<uint64_t>(1 + rng_.below(15)) << 60;
  return data;
}

// ============================================================================
// Inputs that depend on no output of this cycle
// ============================================================================

void Bench::drive_early() {
  Vjf_qm &d = *dut_;

  // Enqueue beat, held until accepted
  bool allow_beats = regs_init_ && !quiet_;
  if (!beat_held_ && allow_beats && rng_.chance(k_.beat)) {
    beat_      = qm::Beat();
    beat_data_ = make_beat_data(beat_);
    beat_held_ = true;
  }
  d.s_enq_tvalid = beat_held_;
  d.s_enq_tdata  = beat_data_;
  d.m_rsp_tready = rng_.chance(k_.rsp_ready);
  d.time_ns      = (now_ * 3 + 17) & 0xFFFFFFFFFFFFull;

  // Registers
  d.regs_init_done   = regs_init_;
  d.regs_queue_count = static_cast<uint16_t>(queue_count_);
  d.regs_drain       = drain_;
  if (!op_valid_ && !op_outstanding_ && regs_init_ && !quiet_ && rng_.chance(k_.qop)) {
    op_       = qm::Op();
    op_.queue = random_queue();
    int field = static_cast<int>(rng_.below(5));
    op_.field = rng_.chance(k_.ctrl) ? qm::kCtrl : field == 1 ? qm::kCost : field == 2 ? qm::kBudget
              : field == 3 ? qm::kCap : qm::kDepth;
    op_.write = op_.field != qm::kDepth && rng_.chance(0.75);
    uint32_t noise = static_cast<uint32_t>(rng_.next()) & 0xFFFF0000u;
    switch (op_.field) {
      case qm::kCtrl: {
        uint32_t bit = rng_.chance(k_.disable / (k_.disable + k_.enable)) ? 0 : 1;
        op_.data     = noise | (static_cast<uint32_t>(rng_.below(8)) << 8) | 0xF6u * rng_.below(2) | bit;
        break;
      }
      case qm::kCap:
        op_.data = noise | (rng_.chance(k_.small_cap) ? static_cast<uint32_t>(rng_.below(5)) : 0xFFFFu);
        break;
      default: op_.data = static_cast<uint32_t>(rng_.next()); break;
    }
    op_valid_ = true;
    op_since_ = now_;
  }
  d.regs_qop_valid = op_valid_;
  d.regs_qop_write = op_.write;
  d.regs_qop_field = static_cast<uint8_t>(op_.field);
  d.regs_qop_queue = static_cast<uint16_t>(op_.queue);
  d.regs_qop_wdata = op_.data;

  // Walker: the front walk reads its next index and returns one entry a cycle
  d.rcl_walk_rd_valid = 0;
  d.rcl_walk_rd_index = 0;
  if (!walks_.empty() && walks_.front().start <= now_) {
    Walk &w = walks_.front();
    if (w.awaiting) {
      w.cur = d.qm_walk_next_index;
      if (w.cur != w.list[w.returned].index) {
        fail("walker copy: queue %d entry %zu next index %d, expected %d", w.queue, w.returned, w.cur,
             w.list[w.returned].index);
      }
      w.awaiting = false;
      w.have_cur = true;
    } else if (!w.have_cur && w.returned == 0) {
      w.cur      = w.list[0].index;
      w.have_cur = true;
    }
    if (w.have_cur && w.returned + 1 < w.list.size()) {
      d.rcl_walk_rd_valid = 1;
      d.rcl_walk_rd_index = static_cast<uint16_t>(w.cur);
    }
  }

  // Previous indices: every entry behind the head of a walk names the entry
  // ahead of it, read once beside the forward walk
  if (back_pending_ && d.qm_walk_prev_index != back_expect_) {
    fail("walker prev copy: entry %d previous index %d, expected %d", back_at_, d.qm_walk_prev_index,
         back_expect_);
  }
  back_pending_       = false;
  d.rcl_back_rd_valid = 0;
  d.rcl_back_rd_index = static_cast<uint16_t>(rng_.below(kDescs));
  if (!walks_.empty() && walks_.front().start <= now_) {
    const Walk &w = walks_.front();
    if (w.returned >= 1 && w.returned < w.list.size()) {
      back_at_            = w.list[w.returned].index;
      back_expect_        = w.list[w.returned - 1].index;
      back_pending_       = true;
      d.rcl_back_rd_valid = 1;
      d.rcl_back_rd_index = static_cast<uint16_t>(back_at_);
    }
  }
  d.rcl_qop_valid = rcl_valid_;
  d.rcl_qop_queue = static_cast<uint16_t>(rcl_queue_);
  d.rcl_qop_count = static_cast<uint16_t>(rcl_count_);
  bool offer = !walker_free_.empty() && walker_free_.front().second < now_;
  d.rcl_alloc_valid = offer;
  d.rcl_alloc_index = offer ? static_cast<uint16_t>(walker_free_.front().first) : 0;

  // Tracker
  int level = static_cast<int>(push_fifo_.size());
  d.aft_push_afull = level > kPushDepth - kPushFree;
  d.aft_free_valid = free_valid_;
  d.aft_free_index = static_cast<uint16_t>(free_index_);
  d.aft_rep_data   = rep_out_;
  d.aft_dec_valid  = 0;
  d.aft_dec_queue  = 0;
  d.aft_dec_stale  = 0;
  d.aft_dec_last   = 0;
  d.aft_dec_deq    = 0;
  d.aft_la_valid   = 0;
  d.rank_wkey_e4   = 0;
  d.eval();
}

// ============================================================================
// Pop decision, look-ahead and rank, from this cycle's register outputs
// ============================================================================

void Bench::decide() {
  Vjf_qm &d = *dut_;

  // Slot committing now
  disable_now_ = false;
  if (!slots_.empty() && slots_.front().take + kCommitDelay == now_) {
    const Slot &s = slots_.front();
    if (s.kind == Slot::kBeat) {
      d.rank_wkey_e4 = wkey_of(s.beat.id, d.qm_head_pre_e4);
    } else if (s.kind == Slot::kOp) {
      qm::OpResult r = model_.evaluate_op(s.op);
      disable_now_   = r.disable;
      disable_queue_ = s.op.queue;
    }
  }
  if (static_cast<bool>(d.qm_disable_e4) != disable_now_ ||
      (disable_now_ && d.qm_disable_queue_e4 != disable_queue_)) {
    fail("qm_disable_e4 %d queue %d, expected %d queue %d", d.qm_disable_e4, d.qm_disable_queue_e4,
         disable_now_, disable_queue_);
  }

  // Pop of the candidate read in the previous cycle
  dec_valid_ = false;
  pop_live_  = false;
  if (cand_valid_) {
    // Stale entries are taken in any order, as the tree takes them by key
    if (rng_.chance(k_.pop)) {
      issue_pop();
    } else {
      tree_.push_back(cand_);
    }
    cand_valid_ = false;
  }
  d.aft_dec_valid = dec_valid_;
  d.aft_dec_queue = static_cast<uint16_t>(dec_queue_);
  d.aft_dec_stale = dec_stale_;
  d.aft_dec_last  = dec_last_;
  d.aft_dec_deq   = dec_deq_;

  // A waiting push enters the tree in a cycle without a pop
  if (!dec_valid_ && !push_fifo_.empty() && rng_.chance(k_.push)) {
    TreeEntry e = push_fifo_.front().first;
    e.inserted  = now_;
    tree_.push_back(e);
    push_fifo_.pop_front();
  }

  choose_candidate();
  d.eval();
}

void Bench::choose_candidate() {
  Vjf_qm &d = *dut_;
  if (tree_.empty() || !regs_init_) return;

  // Prefer a queue whose slot commits in the next cycle, so pops meet commits
  int pick = -1;
  if (rng_.chance(k_.target)) {
    for (const Slot &s : slots_) {
      if (s.take + kCommitDelay != now_ + 1) continue;
      int q = s.kind == Slot::kBeat ? static_cast<int>(s.beat.queue) : s.kind == Slot::kOp ? s.op.queue : -1;
      for (size_t i = 0; i < tree_.size() && q >= 0; i++) {
        if (tree_[i].queue == q && tree_[i].inserted + 2 <= now_ + 1) {
          pick = static_cast<int>(i);
          break;
        }
      }
    }
  }
  if (pick < 0) {
    for (int tries = 0; tries < 4 && pick < 0; tries++) {
      size_t i = rng_.below(tree_.size());
      if (tree_[i].inserted + 2 <= now_ + 1) pick = static_cast<int>(i);
    }
  }
  if (pick < 0) return;
  cand_       = tree_[pick];
  tree_[pick] = tree_.back();
  tree_.pop_back();
  cand_valid_    = true;
  d.aft_la_valid = 1;
  d.aft_la_index = static_cast<uint16_t>(cand_.index);
}

void Bench::issue_pop() {
  Vjf_qm &d = *dut_;
  const TreeEntry &e = cand_;

  // What the tracker sees: its enqueue replica, kept from the commit bus, and
  // the next word with the previous cycle's link forwarded
  uint64_t enq = enq_replica_[e.queue];
  if (prev_cmt_valid_ && prev_cmt_queue_ == e.queue) n_fwd_enq_++;
  uint64_t next = d.qm_la_next;
  if (prev_link_valid_ && prev_link_index_ == e.index) {
    next = prev_link_next_;
    n_fwd_link_++;
  }
  int dut_gen = static_cast<int>((enq >> 40) & 3);
  bool dut_stale = (e.gen != dut_gen) || (d.qm_disable_e4 && d.qm_disable_queue_e4 == e.queue);

  pop_ = model_.evaluate_pop(e.queue, e.gen, disable_now_ && disable_queue_ == e.queue);
  if (dut_stale != pop_.stale) {
    fail("pop of queue %d gen %d: stale %d from look-ahead, model %d", e.queue, e.gen, dut_stale, pop_.stale);
  }
  if (!pop_.stale) {
    // One live entry per queue: a second entry of the current generation is
    // a stale entry whose generation has come round again
    int same = gen_count_[e.queue][e.gen];
    if (same > 1) {
      fail("queue %d has %d entries of its current generation %d, a stale one reads as live", e.queue, same, e.gen);
      return;
    }
    if (!model_.live_ok(e.queue)) {
      fail("entry of queue %d generation %d reads as live, but the queue holds no descriptor", e.queue, e.gen);
      return;
    }
    uint64_t want_enq = model_.enq_word(e.queue);
    if (enq != want_enq) {
      fail("enqueue replica of queue %d from the commit bus: %011" PRIx64 ", expected %011" PRIx64, e.queue, enq,
           want_enq);
    }
    if (pop_.head.index != e.index) {
      fail("tree entry of queue %d holds index %d, head descriptor is at %d", e.queue, e.index, pop_.head.index);
    }
    uint32_t payload = d.qm_la_payload;
    uint32_t want_payload = (static_cast<uint32_t>(pop_.head.length) << 16) | pop_.head.handle;
    if (payload != want_payload) {
      fail("payload of index %d: %08x, expected %08x", e.index, payload, want_payload);
    }
    if (!pop_.last) {
      const int iw = kDescs == 32 ? 5 : 15;
      uint64_t want_next = (static_cast<uint64_t>(pop_.next.units) << (iw + 32)) |
                           (static_cast<uint64_t>(pop_.next.wkey) << iw) | static_cast<uint32_t>(pop_.next.index);
      if (next != want_next) {
        fail("next word of index %d: %014" PRIx64 ", expected %014" PRIx64, e.index, next, want_next);
      }
    }
  }

  if (e.queue == trace_) {
    printf("%" PRIu64 " pop q%d gen %d idx %d stale %d last %d fifo %zu\n", now_, e.queue, e.gen, e.index, pop_.stale,
           pop_.last, model_.queue(e.queue).fifo.size());
  }
  gen_count_[e.queue][e.gen]--;
  dec_valid_ = true;
  dec_queue_ = e.queue;
  dec_stale_ = pop_.stale;
  dec_last_  = !pop_.stale && pop_.last;
  dec_deq_   = pop_.deq;
  pop_live_  = !pop_.stale;
  pop_index_ = e.index;
  if (!pop_.stale && !pop_.last) {
    TreeEntry r;
    r.queue    = e.queue;
    r.gen      = e.gen;
    r.index    = pop_.next.index;
    r.inserted = now_;
    tree_.push_back(r);
    gen_count_[r.queue][r.gen]++;
  }
  n_pops_++;
  if (pop_.stale) n_stale_++;
  if (dec_last_) n_last_++;
}

// ============================================================================
// Output checks and model updates
// ============================================================================

void Bench::check_e0() {
  Vjf_qm &d = *dut_;
  // The slot taken in the previous cycle is in E0
  for (const Slot &s : slots_) {
    if (s.take + 1 != now_) continue;
    bool beat = s.kind == Slot::kBeat;
    if (static_cast<bool>(d.qm_valid_e0) != beat) fail("qm_valid_e0 %d for slot kind %d", d.qm_valid_e0, s.kind);
    if (beat) {
      uint64_t t = (s.take * 3 + 17) & 0xFFFFFFFFFFFFull;
      if (d.qm_queue_e0 != (s.beat.queue & (kQueues - 1)) || d.qm_len_e0 != s.beat.length ||
          d.qm_hrank_e0 != s.beat.hrank || d.qm_time_e0 != t) {
        fail("E0 fields of beat %" PRIu64, s.beat.id);
      }
    }
    return;
  }
  if (d.qm_valid_e0) fail("qm_valid_e0 with no slot");
}

// Free entries at a commit in cycle c, counting every return before c, and
// counting only returns that are past the allocation bound. Allocations may
// have used entries that the second count leaves out, so it can go negative.
int64_t Bench::free_any(uint64_t c) const {
  int64_t n = static_cast<int64_t>(returns_old_);
  for (const auto &r : returns_) n += r.first + 1 <= c;
  return kDescs + n - static_cast<int64_t>(allocs_);
}

int64_t Bench::free_sure(uint64_t c) const {
  int64_t n = static_cast<int64_t>(returns_old_);
  for (const auto &r : returns_) n += r.first + static_cast<uint64_t>(r.second ? kWalkFreeBound : kPopFreeBound) <= c;
  return kDescs + n - static_cast<int64_t>(allocs_);
}

// ============================================================================
// Commit: evaluation on the state at the start of the cycle
// ============================================================================

void Bench::evaluate_commit() {
  Vjf_qm &d = *dut_;
  const int iw = kDescs == 32 ? 5 : 15;
  cw_.valid = false;
  if (slots_.empty() || slots_.front().take + kCommitDelay != now_) {
    if (d.qm_valid_e4 || d.qm_status_valid || d.qm_qop_commit || d.qm_drop_valid || d.qm_flush_valid ||
        d.qm_cmt_valid || d.qm_cmt_link_valid) {
      fail("commit outputs with no slot in E4");
    }
    return;
  }
  cw_.valid = true;
  cw_.slot  = slots_.front();
  slots_.pop_front();
  const Slot &s = cw_.slot;

  if (s.kind == Slot::kBeat) {
    const qm::Beat &b = s.beat;
    qm::BeatResult r  = model_.evaluate_beat(b);
    int status        = r.status;
    if (r.needs_entry) {
      int64_t any = free_any(now_), sure = free_sure(now_);
      if (any <= 0) {
        status = qm::kStoreFull;
      } else if (sure <= 0) {
        n_either_++;
        if (d.qm_status_code == qm::kStoreFull) status = qm::kStoreFull;
      }
    }
    cw_.beat   = r;
    cw_.status = status;
    if (static_cast<int>(b.queue) == trace_) {
      printf("%" PRIu64 " commit beat %" PRIu64 " status %d head_pre %d fifo %zu gen %d\n", now_, b.id, status,
             r.head_pre, model_.queue(b.queue).fifo.size(), model_.queue(b.queue).gen);
    }
    if (!d.qm_valid_e4 || !d.qm_status_valid || d.qm_status_code != status) {
      fail("beat %" PRIu64 " queue %u: status %d valid %d, expected %d", b.id, b.queue, d.qm_status_code,
           d.qm_status_valid, status);
      if (getenv("QM_DEBUG")) {
        printf("  allocs %" PRIu64 " old returns %" PRIu64 " any %" PRId64 " sure %" PRId64 "\n", allocs_, returns_old_,
               free_any(now_), free_sure(now_));
        for (const auto &r : returns_) printf("  return at %" PRIu64 " kind %d\n", r.first, r.second);
      }
    }
    if (static_cast<bool>(d.qm_commit_e4) != (status == qm::kAccept)) fail("qm_commit_e4 %d", d.qm_commit_e4);
    if (r.status != qm::kBadQueue && static_cast<bool>(d.qm_head_pre_e4) != r.head_pre) {
      fail("beat %" PRIu64 " queue %u: head_pre %d, expected %d", b.id, b.queue, d.qm_head_pre_e4, r.head_pre);
    }
    n_beats_[status]++;

    // Configuration in force, sampled in E2
    if (r.status != qm::kBadQueue) {
      const qm::Queue &x = model_.queue(b.queue);
      if (!s.e2_seen || s.e2_class != x.klass || s.e2_cost != x.cost || s.e2_budget != x.budget) {
        fail("E2 configuration of beat %" PRIu64 ": %d %d %d, expected %d %d %d", b.id, s.e2_class, s.e2_cost,
             s.e2_budget, x.klass, x.cost, x.budget);
      }
    }

    // Drop counter
    bool drop = status != qm::kAccept && r.real;
    if (static_cast<bool>(d.qm_drop_valid) != drop ||
        (drop && (d.qm_drop_queue != b.queue || d.qm_drop_amount != 1))) {
      fail("beat %" PRIu64 ": drop %d queue %d amount %d, expected %d", b.id, d.qm_drop_valid, d.qm_drop_queue,
           d.qm_drop_amount, drop);
    }
    if (d.qm_qop_commit || d.qm_flush_valid) fail("operation outputs with a beat");
    rsp_expect_.push_back(Response{status, b.queue, b.handle});

    if (status != qm::kAccept) {
      if (d.qm_cmt_valid || d.qm_cmt_link_valid) fail("commit bus for a rejected beat");
      return;
    }

    // Link behind the tail as it stood before this cycle's pop
    qm::Desc &desc = cw_.desc;
    desc        = qm::Desc();
    desc.id     = b.id;
    desc.handle = b.handle;
    desc.length = b.length;
    desc.units  = qm::units_of(b.length);
    desc.wkey   = wkey_of(b.id, r.head_pre);
    if (r.head_pre) {
      if (d.qm_cmt_link_valid) fail("link written for a head arrival");
    } else {
      uint64_t want_hi = (static_cast<uint64_t>(desc.units) << (iw + 32)) | (static_cast<uint64_t>(desc.wkey) << iw);
      uint64_t mask    = (1ull << iw) - 1;
      if (!d.qm_cmt_link_valid || d.qm_cmt_link_index != static_cast<uint32_t>(r.tail) ||
          (d.qm_cmt_link_next & ~mask) != want_hi) {
        fail("link of beat %" PRIu64 ": valid %d index %d next %014" PRIx64 ", expected tail %d", b.id,
             d.qm_cmt_link_valid, d.qm_cmt_link_index, static_cast<uint64_t>(d.qm_cmt_link_next), r.tail);
      }
      desc.index = static_cast<int32_t>(d.qm_cmt_link_next & mask);
      if (live_index_[desc.index]) fail("index %d allocated while live", desc.index);
      live_index_[desc.index] = 1;
    }
    return;
  }

  // Register operation or recheck
  if (d.qm_status_valid || d.qm_valid_e4) fail("beat outputs with an operation");
  qm::OpResult r;
  int queue  = s.op.queue;
  int field  = qm::kRecheck;
  bool write = false;
  uint32_t wdata = 0;
  if (s.kind == Slot::kOp) {
    r     = model_.evaluate_op(s.op);
    field = s.op.field;
    write = s.op.write;
    wdata = s.op.data;
  } else {
    r     = model_.evaluate_recheck(queue);
    wdata = static_cast<uint32_t>(s.recheck_count);
  }
  cw_.op = r;
  if (queue == trace_) {
    printf("%" PRIu64 " commit op field %d write %d data %08x status %d disable %d flush %d\n", now_, field, write,
           wdata, r.status, r.disable, r.flush);
  }
  if (!d.qm_qop_commit || d.qm_qop_commit_queue != queue || d.qm_qop_commit_field != field ||
      static_cast<bool>(d.qm_qop_commit_write) != write || d.qm_qop_commit_wdata != wdata ||
      d.qm_qop_commit_status != r.status || d.qm_qop_rdata != r.rdata) {
    fail("operation queue %d field %d write %d data %08x: commit %d status %d rdata %08x, expected status %d "
         "rdata %08x",
         queue, field, write, wdata, d.qm_qop_commit, d.qm_qop_commit_status, d.qm_qop_rdata, r.status, r.rdata);
  }
  n_ops_++;
  if (r.status == qm::kPending) n_held_++;
  if (r.status == qm::kRefused) n_refused_++;

  bool drop = s.kind == Slot::kRecheck;
  if (static_cast<bool>(d.qm_drop_valid) != drop ||
      (drop && (d.qm_drop_queue != queue || d.qm_drop_amount != s.recheck_count))) {
    fail("operation drop %d queue %d amount %d", d.qm_drop_valid, d.qm_drop_queue, d.qm_drop_amount);
  }
  if (static_cast<bool>(d.qm_flush_valid) != r.flush ||
      (r.flush && (d.qm_flush_queue != queue || d.qm_flush_count != r.count))) {
    fail("flush record %d queue %d count %d, expected %d count %d", d.qm_flush_valid, d.qm_flush_queue,
         d.qm_flush_count, r.flush, r.count);
  }
  if (static_cast<bool>(d.qm_cmt_valid) != r.enq_change ||
      (r.enq_change && (d.qm_cmt_queue != queue || d.qm_cmt_enq != r.enq))) {
    fail("commit bus of a disable: valid %d enq %011" PRIx64 ", expected %011" PRIx64, d.qm_cmt_valid,
         static_cast<uint64_t>(d.qm_cmt_enq), r.enq);
  }
  if (d.qm_cmt_link_valid) fail("link written by an operation");
}

// ============================================================================
// Commit: model update after the pop of the cycle
// ============================================================================

void Bench::apply_commit() {
  Vjf_qm &d = *dut_;
  if (!cw_.valid) return;
  const Slot &s = cw_.slot;

  if (s.kind == Slot::kBeat) {
    rsp_level_++;
    if (cw_.status != qm::kAccept) return;
    const qm::Beat &b = s.beat;
    allocs_++;
    bool push = model_.apply_beat(b, cw_.desc);
    if (push && !cw_.beat.head_pre) {
      n_fixup_++;
      if (pop_.last && dec_valid_ && dec_queue_ == static_cast<int>(b.queue)) n_meet_++;
    }
    uint64_t want_enq = model_.enq_word(b.queue);
    if (!d.qm_cmt_valid || d.qm_cmt_queue != b.queue || d.qm_cmt_enq != want_enq) {
      fail("commit bus of beat %" PRIu64 ": valid %d queue %d enq %011" PRIx64 ", expected %011" PRIx64, b.id,
           d.qm_cmt_valid, d.qm_cmt_queue, static_cast<uint64_t>(d.qm_cmt_enq), want_enq);
    }
    if (push) {
      push_expect_.valid = true;
      push_expect_.queue = static_cast<int>(b.queue);
      push_expect_.gen   = model_.queue(b.queue).gen;
      push_expect_.idx   = cw_.desc.index;
      push_expect_.wkey  = cw_.desc.wkey;
      push_expect_.mark  = model_.queue(b.queue).enq_units;
      push_expect_.id    = b.id;
    }
    return;
  }

  if (s.kind == Slot::kRecheck) {
    model_.apply_recheck(s.op.queue, cw_.op);
    n_recheck_++;
    return;
  }
  op_outstanding_ = false;
  if (cw_.op.disable) n_disable_++;
  std::deque<qm::Desc> flushed = model_.apply_op(s.op, cw_.op);
  if (cw_.op.flush) {
    n_flush_++;
    if (flushed.empty() || d.qm_flush_tail != flushed.back().index) {
      fail("flush record of queue %d: tail %d, expected %d", s.op.queue, d.qm_flush_tail,
           flushed.empty() ? -1 : flushed.back().index);
    }
    held_ += static_cast<int>(flushed.size());
    Walk w;
    w.queue = s.op.queue;
    w.list  = flushed;
    w.start = now_ + 1 + rng_.below(24);
    walks_.push_back(w);
  }
}

// ============================================================================
// Checks of the cycle
// ============================================================================

void Bench::check_and_apply() {
  Vjf_qm &d = *dut_;

  if (regs_init_) {
    // Entry accounting at the start of the cycle
    if (static_cast<int>(d.qm_dbg_queued) != model_.queued()) {
      fail("qm_dbg_queued %d, expected %d", d.qm_dbg_queued, model_.queued());
    }
    int total = d.qm_free_count + d.qm_dbg_queued + live_pop_prev_ + held_;
    if (total != kDescs) {
      fail("free %d + queued %d + popped %d + held %d != %d", d.qm_free_count, d.qm_dbg_queued, live_pop_prev_,
           held_, kDescs);
    }

    // Idle
    bool busy = push_expect_.valid;
    for (const Slot &s : slots_) busy |= s.take + kCommitDelay >= now_;
    bool idle = !busy && rsp_level_ == 0 && model_.queued() == 0;
    if (static_cast<bool>(d.qm_idle) != idle) fail("qm_idle %d, expected %d", d.qm_idle, idle);

    // Response valid and enqueue ready
    if (static_cast<bool>(d.m_rsp_tvalid) != (rsp_level_ > 0)) {
      fail("m_rsp_tvalid %d with %d responses written", d.m_rsp_tvalid, rsp_level_);
    }
    bool ready = expect_ready_ && rsp_owed_ < kRspDepth && !d.qm_qop_ready && !d.qm_rcl_qop_ready;
    if (static_cast<bool>(d.s_enq_tready) != ready) fail("s_enq_tready %d, expected %d", d.s_enq_tready, ready);
  } else if (d.s_enq_tready || d.m_rsp_tvalid || d.qm_qop_ready || d.qm_rcl_qop_ready) {
    fail("handshake before initialization");
  }

  // Head arrival pushed from E5, from the commit of the previous cycle
  if (push_expect_.valid) {
    if (!d.qm_push_valid || d.qm_push_queue != push_expect_.queue || d.qm_push_gen != push_expect_.gen ||
        d.qm_push_wkey != push_expect_.wkey || d.qm_push_mark != push_expect_.mark ||
        (push_expect_.idx >= 0 && static_cast<int>(d.qm_push_index) != push_expect_.idx)) {
      fail("push of beat %" PRIu64 ": valid %d queue %d gen %d index %d wkey %08x mark %06x, expected queue %d gen %d "
           "index %d wkey %08x mark %06x",
           push_expect_.id, d.qm_push_valid, d.qm_push_queue, d.qm_push_gen, d.qm_push_index, d.qm_push_wkey,
           d.qm_push_mark, push_expect_.queue, push_expect_.gen, push_expect_.idx, push_expect_.wkey,
           push_expect_.mark);
    }
    if (push_expect_.idx < 0) {
      int idx = d.qm_push_index;
      if (live_index_[idx]) fail("index %d allocated while live", idx);
      live_index_[idx] = 1;
      for (qm::Desc &desc : model_.queue(push_expect_.queue).fifo) {
        if (desc.id == push_expect_.id) desc.index = idx;
      }
      for (Walk &w : walks_) {
        for (qm::Desc &desc : w.list) {
          if (desc.id == push_expect_.id) desc.index = idx;
        }
      }
    }
    TreeEntry e;
    e.queue = d.qm_push_queue;
    e.gen   = d.qm_push_gen;
    e.index = d.qm_push_index;
    push_fifo_.push_back({e, now_});
    gen_count_[e.queue][e.gen]++;
    if (e.queue == trace_) printf("%" PRIu64 " push q%d gen %d idx %d\n", now_, e.queue, e.gen, e.index);
    if (static_cast<int>(push_fifo_.size()) > kPushDepth) fail("push FIFO overflow");
    n_push_++;
    push_expect_.valid = false;
  } else if (d.qm_push_valid) {
    fail("unexpected push of queue %d", d.qm_push_queue);
  }

  check_e0();

  // E2 configuration of the beat taken three cycles ago
  for (Slot &s : slots_) {
    if (s.take + 3 == now_ && s.kind == Slot::kBeat) {
      s.e2_seen   = true;
      s.e2_class  = d.qm_class_e2;
      s.e2_cost   = d.qm_cost_e2;
      s.e2_budget = d.qm_budget_e2;
    }
  }

  // Both events see the state at the start of the cycle, then the pop
  // is applied ahead of the commit
  evaluate_commit();
  if (dec_valid_) model_.apply_pop(dec_queue_, pop_);
  apply_commit();
}

// ============================================================================
// Handshakes and stand-in state after the cycle's outputs settle
// ============================================================================

void Bench::record_handshakes() {
  Vjf_qm &d = *dut_;

  // Enqueue beat
  if (d.s_enq_tvalid && d.s_enq_tready) {
    Slot s;
    s.kind = Slot::kBeat;
    s.take = now_;
    s.beat = beat_;
    slots_.push_back(s);
    beat_held_ = false;
    rsp_owed_++;
  }

  // Register operation and recheck
  if (op_valid_ && d.qm_qop_ready) {
    Slot s;
    s.kind = Slot::kOp;
    s.take = now_;
    s.op   = op_;
    slots_.push_back(s);
    op_valid_       = false;
    op_outstanding_ = true;
  } else if (op_valid_ && now_ > op_since_ + 16) {
    fail("register operation waits %" PRIu64 " cycles", now_ - op_since_);
    op_since_ = now_;
  }
  if (rcl_valid_ && d.qm_rcl_qop_ready) {
    Slot s;
    s.kind          = Slot::kRecheck;
    s.take          = now_;
    s.op.queue      = rcl_queue_;
    s.recheck_count = rcl_count_;
    slots_.push_back(s);
    rcl_valid_ = false;
    walks_.pop_front();
  }

  // Response
  if (d.m_rsp_tvalid && d.m_rsp_tready) {
    if (rsp_expect_.empty()) {
      fail("response with none expected");
    } else {
      const Response &r = rsp_expect_.front();
      uint64_t want = (static_cast<uint64_t>(r.status) << 30) | (static_cast<uint64_t>(r.queue & 0x3FFF) << 16) |
                      r.handle;
      if (d.m_rsp_tdata != want) {
        fail("response %010" PRIx64 ", expected %010" PRIx64, static_cast<uint64_t>(d.m_rsp_tdata), want);
      }
      rsp_expect_.pop_front();
    }
    rsp_owed_--;
    rsp_level_--;
    n_rsp_++;
  }

  // Walker returns and reads
  if (!walks_.empty() && walks_.front().start <= now_) {
    Walk &w = walks_.front();
    if (w.have_cur && w.returned < w.list.size()) {
      bool read = d.rcl_walk_rd_valid;
      walker_free_.push_back({w.cur, now_});
      returns_.push_back({now_, 1});
      live_index_[w.cur] = 0;
      w.returned++;
      w.have_cur = false;
      w.awaiting = read;
      n_walked_++;
      if (w.returned == w.list.size()) {
        rcl_valid_ = true;
        rcl_queue_ = w.queue;
        rcl_count_ = static_cast<int>(w.list.size());
      }
    }
  }
  if (d.rcl_alloc_valid && d.qm_rcl_alloc_ready) {
    walker_free_.pop_front();
    held_--;
  }

  // Pop-side index return, one cycle after the decision
  if (free_valid_) {
    returns_.push_back({now_, 0});
    live_index_[free_index_] = 0;
  }
  free_valid_    = pop_live_;
  free_index_    = pop_index_;
  live_pop_prev_ = pop_live_ ? 1 : 0;
  while (!returns_.empty() && returns_.front().first + 8 < now_) {
    returns_old_++;
    returns_.pop_front();
  }

  // Commit bus, registered for the next look-ahead
  prev_cmt_valid_  = d.qm_cmt_valid;
  prev_cmt_queue_  = d.qm_cmt_queue;
  prev_link_valid_ = d.qm_cmt_link_valid;
  prev_link_index_ = d.qm_cmt_link_index;
  prev_link_next_  = d.qm_cmt_link_next;
  if (d.qm_cmt_valid) enq_replica_[d.qm_cmt_queue] = d.qm_cmt_enq;

  // Dequeue replica: read first, then this cycle's writes
  if (d.qm_rep_valid) rep_out_ = replica_[d.qm_rep_queue];
  if (dec_valid_) replica_writes_.push_back({now_ + replica_delay_, {dec_queue_, dec_deq_}});
  while (!replica_writes_.empty() && replica_writes_.front().first <= now_) {
    replica_[replica_writes_.front().second.first] = replica_writes_.front().second.second;
    replica_writes_.pop_front();
  }

  // Enqueue ready follows registered state
  expect_ready_ = regs_init_ && d.qm_init_done && !d.aft_push_afull;
  if (regs_init_ && d.aft_push_afull) n_stall_afull_++;

  // Initialization handshake of the registers
  if (!regs_init_) {
    if (d.qm_init_done) {
      if (!init_seen_) {
        init_seen_  = true;
        init_delay_ = static_cast<int>(rng_.below(4));
      }
      if (init_delay_-- <= 0) regs_init_ = true;
    }
  }
}

void Bench::edge() {
#if VM_TRACE
  if (vcd_ && now_ >= vcd_from_ && now_ <= vcd_to_) vcd_->dump(2 * now_);
#endif
  dut_->clk = 1;
  dut_->eval();
#if VM_TRACE
  if (vcd_ && now_ >= vcd_from_ && now_ <= vcd_to_) vcd_->dump(2 * now_ + 1);
#endif
  dut_->clk = 0;
  dut_->eval();
}

void Bench::do_reset(int cycles) {
  Vjf_qm &d = *dut_;
  d.rst_n = 0;
  d.s_enq_tvalid = 0;
  d.regs_qop_valid = 0;
  d.rcl_qop_valid = 0;
  d.rcl_alloc_valid = 0;
  d.aft_dec_valid = 0;
  d.aft_free_valid = 0;
  d.aft_la_valid = 0;
  d.rcl_walk_rd_valid = 0;
  d.rcl_back_rd_valid = 0;
  d.regs_init_done = 0;
  d.eval();
  for (int i = 0; i < cycles; i++) {
    edge();
    now_++;
  }
  d.rst_n = 1;
  d.eval();

  model_.reset();
  model_.set_queue_count(kQueues);
  queue_count_ = kQueues;
  drain_       = false;
  slots_.clear();
  rsp_expect_.clear();
  rsp_owed_ = rsp_level_ = 0;
  expect_ready_ = false;
  beat_held_ = op_valid_ = op_outstanding_ = false;
  regs_init_ = init_seen_ = false;
  tree_.clear();
  gen_count_.assign(kQueues, std::array<int, 4>{0, 0, 0, 0});
  push_fifo_.clear();
  cand_valid_ = prev_cmt_valid_ = prev_link_valid_ = free_valid_ = dec_valid_ = pop_live_ = false;
  replica_.assign(kQueues, 0);
  enq_replica_.assign(kQueues, 0);
  replica_writes_.clear();
  replica_delay_ = static_cast<int>(rng_.below(3));
  rep_out_       = 0;
  live_pop_prev_ = 0;
  push_expect_   = PushExpect();
  walks_.clear();
  walker_free_.clear();
  rcl_valid_    = false;
  back_pending_ = false;
  held_      = 0;
  allocs_    = 0;
  returns_.clear();
  returns_old_ = 0;
  live_index_.assign(kDescs, 0);
  quiet_ = false;
}

// ============================================================================
// Run
// ============================================================================

bool Bench::drained() const {
  return slots_.empty() && !beat_held_ && !op_valid_ && !op_outstanding_ && model_.queued() == 0 && tree_.empty() &&
         push_fifo_.empty() && !cand_valid_ && walks_.empty() && !rcl_valid_ && rsp_owed_ == 0 &&
         !push_expect_.valid && !free_valid_;
}

void Bench::final_drain() {
  quiet_       = true;
  k_.pop       = 1.0;
  k_.push      = 1.0;
  k_.rsp_ready = 1.0;
  uint64_t limit = now_ + 200000;
  while (!drained() && now_ < limit && errors_ < 10) {
    // Drain is released once no beat is in flight
    if (drain_ && !beat_held_ && slots_.empty()) {
      drain_ = false;
      model_.set_drain(false);
    }
    drive_early();
    decide();
    check_and_apply();
    record_handshakes();
    edge();
    now_++;
  }
  if (!drained()) {
    fail("drain did not finish: queued %d tree %zu walks %zu", model_.queued(), tree_.size(), walks_.size());
    return;
  }
  // Let the walker list empty into the hold and settle
  for (int i = 0; i < 8; i++) {
    drive_early();
    decide();
    check_and_apply();
    record_handshakes();
    edge();
    now_++;
  }
  Vjf_qm &d = *dut_;
  if (!d.qm_idle) fail("not idle after the drain");
  int expect_free = kDescs - static_cast<int>(walker_free_.size());
  if (d.qm_free_count != expect_free) fail("free count %d after the drain, expected %d", d.qm_free_count, expect_free);
}

int Bench::run() {
  replica_.assign(kQueues, 0);
  enq_replica_.assign(kQueues, 0);
  live_index_.assign(kDescs, 0);
  gen_count_.assign(kQueues, std::array<int, 4>{0, 0, 0, 0});
  dut_->clk = 0;
  new_phase();
  do_reset(3);

  // One phase fills the store
  fill_at_ = cycles_ / 3;

  // Reset points in mid-traffic
  for (int i = 0; i < resets_; i++) reset_at_.push_back(cycles_ * (i + 1) / (resets_ + 1) + rng_.below(997));

  uint64_t next_phase = now_ + phase_len_;
  while (now_ < cycles_ && errors_ < 10) {
    if (!reset_at_.empty() && now_ >= reset_at_.front()) {
      reset_at_.erase(reset_at_.begin());
      n_resets_++;
      do_reset(1 + static_cast<int>(rng_.below(3)));
      continue;
    }
    if (fill_end_ != 0 && (now_ >= fill_end_ || n_beats_[qm::kStoreFull] > fill_full_ + 200)) {
      fill_end_  = 0;
      next_phase = now_;
    }
    if (fill_at_ != 0 && now_ >= fill_at_ && !quiet_ && !drain_) {
      fill_at_    = 0;
      fill_phase();
      fill_end_   = now_ + 20 * static_cast<uint64_t>(kDescs) / 8 + 20000;
      fill_full_  = n_beats_[qm::kStoreFull];
      next_phase  = fill_end_;
    }
    if (now_ >= next_phase && fill_end_ == 0) {
      new_phase();
      next_phase = now_ + phase_len_;
      if (rng_.chance(0.3) && !quiet_) {
        quiet_     = true;
        quiet_end_ = 0;
      }
    }

    // Global registers change only with no slot in flight
    if (quiet_ && !beat_held_ && slots_.empty() && !op_valid_ && !op_outstanding_) {
      if (quiet_end_ == 0) {
        quiet_end_ = now_ + 2 + rng_.below(6);
        drain_ = drain_ ? rng_.chance(0.2) : rng_.chance(0.15);
        if (rng_.chance(0.3)) {
          queue_count_ = rng_.chance(0.5) ? kQueues : 1 + static_cast<int>(rng_.below(kQueues));
        }
        model_.set_drain(drain_);
        model_.set_queue_count(queue_count_);
      } else if (now_ >= quiet_end_) {
        quiet_ = false;
      }
    }

    drive_early();
    decide();
    check_and_apply();
    record_handshakes();
    edge();
    now_++;
  }

  if (errors_ == 0) final_drain();

  printf("seed %" PRIu64 ", %" PRIu64 " cycles, %" PRIu64 " resets, queues %d, entries %d\n", seed_, now_, n_resets_,
         kQueues, kDescs);
  printf("beats: accept %" PRIu64 ", queue full %" PRIu64 ", store full %" PRIu64 " (%" PRIu64
         " inside the bound), bad queue %" PRIu64 ", disabled %" PRIu64 "\n",
         n_beats_[0], n_beats_[1], n_beats_[2], n_either_, n_beats_[3], n_beats_[4]);
  printf("pops %" PRIu64 " (stale %" PRIu64 ", last %" PRIu64 "), pushes %" PRIu64 ", fix-up pushes %" PRIu64
         " (enqueue meets last pop %" PRIu64 "), forwarded links %" PRIu64 ", forwarded replicas %" PRIu64 "\n",
         n_pops_, n_stale_, n_last_, n_push_, n_fixup_, n_meet_, n_fwd_link_, n_fwd_enq_);
  printf("operations %" PRIu64 ": disables %" PRIu64 ", flushes %" PRIu64 ", held %" PRIu64 ", refused %" PRIu64
         ", rechecks %" PRIu64 ", walked entries %" PRIu64 ", responses %" PRIu64 ", push-full stalls %" PRIu64 "\n",
         n_ops_, n_disable_, n_flush_, n_held_, n_refused_, n_recheck_, n_walked_, n_rsp_, n_stall_afull_);

  // Cover points of a full-length run
  if (cycles_ >= 100000) {
    struct Cover {
      const char *name;
      uint64_t count;
    } covers[] = {{"accept", n_beats_[0]},     {"queue full", n_beats_[1]}, {"store full", n_beats_[2]},
                  {"bad queue", n_beats_[3]},  {"disabled", n_beats_[4]},   {"stale pop", n_stale_},
                  {"fix-up push", n_fixup_},   {"meet last pop", n_meet_},  {"forwarded link", n_fwd_link_},
                  {"forwarded replica", n_fwd_enq_}, {"flush", n_flush_}, {"held enable", n_held_},
                  {"refused enable", n_refused_},   {"recheck", n_recheck_}, {"reset", n_resets_}};
    for (const Cover &c : covers) {
      if (c.count == 0) fail("cover point not reached: %s", c.name);
    }
  }

  if (failed_) {
    printf("FAIL qm seed %" PRIu64 " (%d errors)\n", seed_, errors_);
    return 1;
  }
  printf("PASS qm seed %" PRIu64 "\n", seed_);
  return 0;
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t first = 1, last = 1, cycles = 200000;
  int resets = 2, phase = 4000, trace = -1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) first = last = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+seeds=", 7)) {
      char *end = nullptr;
      first = strtoull(argv[i] + 7, &end, 0);
      last  = (end && *end == ':') ? strtoull(end + 1, nullptr, 0) : first;
    }
    if (!strncmp(argv[i], "+cycles=", 8)) cycles = strtoull(argv[i] + 8, nullptr, 0);
    if (!strncmp(argv[i], "+resets=", 8)) resets = atoi(argv[i] + 8);
    if (!strncmp(argv[i], "+phase=", 7)) phase = atoi(argv[i] + 7);
    if (!strncmp(argv[i], "+trace=", 7)) trace = atoi(argv[i] + 7);
  }
  int failed = 0;
  for (uint64_t seed = first; seed <= last; seed++) {
    Bench bench(seed, cycles, resets, phase);
    bench.set_trace(trace);
#if VM_TRACE
    for (int i = 1; i < argc; i++) {
      if (!strncmp(argv[i], "+vcd=", 5)) {
        char *end = nullptr;
        uint64_t from = strtoull(argv[i] + 5, &end, 0);
        bench.set_vcd(from, (end && *end == ':') ? strtoull(end + 1, nullptr, 0) : from + 200);
      }
    }
#endif
    failed += bench.run();
  }
  return failed ? 1 : 0;
}
