// ============================================================================
// jf_model.cpp : transaction-level reference model of jf_pifo_top
// ============================================================================

#include "jf_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

namespace jf {

// ============================================================================
// Sizes, fields and modular order
// ============================================================================

Sizes full_sizes() { return Sizes{16384, 14, 32768, 15, 21844, 16384}; }
Sizes small_sizes() { return Sizes{8, 3, 32, 5, 14, 8}; }

EnqFields decode_enq(uint64_t data) {
  EnqFields f;
  f.queue     = data & 0x3FFF;
  f.length    = (data >> 14) & 0x3FFF;
  f.handle    = (data >> 28) & 0xFFFF;
  f.host_rank = (data >> 44) & 0xFFFF;
  f.reserved  = (data >> 60) & 0xF;
  return f;
}

uint64_t encode_enq(uint32_t queue, uint32_t length, uint32_t handle, uint32_t host_rank,
                    uint32_t reserved) {
  return (uint64_t(queue & 0x3FFF)) | (uint64_t(length & 0x3FFF) << 14) |
         (uint64_t(handle & 0xFFFF) << 28) | (uint64_t(host_rank & 0xFFFF) << 44) |
         (uint64_t(reserved & 0xF) << 60);
}

uint32_t units_of(uint32_t length) { return (length + 63) >> 6; }

DeqFields decode_deq(uint64_t data) {
  DeqFields f;
  f.queue    = data & 0x3FFF;
  f.length   = (data >> 14) & 0x3FFF;
  f.handle   = (data >> 28) & 0xFFFF;
  f.key      = (data >> 44) & 0xFFFF;
  f.reserved = (data >> 60) & 0xF;
  return f;
}

RspFields decode_rsp(uint64_t data) {
  RspFields f;
  f.handle   = data & 0xFFFF;
  f.queue    = (data >> 16) & 0x3FFF;
  f.status   = (data >> 30) & 0x7;
  f.reserved = (data >> 33) & 0x7F;
  return f;
}

int32_t sdiff16(uint32_t a, uint32_t b) { return int16_t(uint16_t(a - b)); }

int32_t sdiff13(uint32_t a, uint32_t b) {
  int32_t d = (a - b) & 0x1FFF;
  return d >= 0x1000 ? d - 0x2000 : d;
}

int32_t sdiff29(uint32_t a, uint32_t b) {
  int32_t d = (a - b) & ROUND_MASK;
  return d >= (1 << 28) ? d - (1 << 29) : d;
}

int32_t sdiff32(uint32_t a, uint32_t b) { return int32_t(a - b); }

bool key_less(uint32_t a, uint32_t b, bool sp) {
  if (!sp) return sdiff16(a, b) < 0;
  uint32_t class_a = (a >> 13) & 7;
  uint32_t class_b = (b >> 13) & 7;
  if (class_a != class_b) return class_a < class_b;
  return sdiff13(a & 0x1FFF, b & 0x1FFF) < 0;
}

static uint32_t max32(uint32_t a, uint32_t b) { return sdiff32(a, b) > 0 ? a : b; }
static uint32_t min32(uint32_t a, uint32_t b) { return sdiff32(a, b) < 0 ? a : b; }
static uint32_t max29(uint32_t a, uint32_t b) { return sdiff29(a, b) > 0 ? a : b; }
static uint32_t min29(uint32_t a, uint32_t b) { return sdiff29(a, b) < 0 ? a : b; }

// ============================================================================
// Construction and reset
// ============================================================================

Model::Model(const Sizes &sizes) : sizes_(sizes) {
  trace = getenv("JF_MODEL_TRACE") != nullptr;
  entries_by_gen_.assign(size_t(sizes_.queues) * 4, 0);
  arrivals_by_gen_.assign(size_t(sizes_.queues) * 4, 0);
  reset(0);
}

void Model::reset(uint64_t cycle) {
  cycle_         = cycle;
  init_done_     = false;
  policy_        = POL_HOST;
  drain_         = false;
  queue_count_   = sizes_.queues;
  credit_limit_  = DEFAULT_CREDITS;
  wfq_shift_     = 0;
  qsel_          = 0;
  error_         = 0;
  global_writes_.clear();
  pending_global_.clear();
  queues_.assign(sizes_.queues, QueueState());
  queued_ = 0;
  tree_.clear();
  entry_index_.map.clear();
  entry_index_.valid = true;
  last_insert_cycle_ = UINT64_MAX;
  turn_pop_cycle_    = UINT64_MAX;
  order_ref_ = 0;
  order_ref_sp_.fill(int64_t(1) << 39);
  window_ = Window();
  force_  = Window();
  window_op_ = WindowOp();
  window_history_.fill(Window());
  arrivals_.clear();
  pipeline_.clear();
  arrivals_entered_.fill({UINT64_MAX, 0});
  walks_.clear();
  walker_free_at_ = 0;
  recent_frees_.clear();
  recent_walk_returns_.clear();
  walk_held_ = 0;
  index_owner_.clear();
  std::fill(entries_by_gen_.begin(), entries_by_gen_.end(), 0);
  std::fill(arrivals_by_gen_.begin(), arrivals_by_gen_.end(), 0);
  have_tree_op_ = false;
  have_qop_     = false;
  credit_in_    = 0;
  last_op_kind_ = 0;
  qop_requests_.clear();
  qop_results_.clear();
  expected_rsp.clear();
  expected_deq.clear();
  counters = Counters();
  history_.clear();
  count_log_.clear();
  open_beats.clear();
  known_status.clear();
  units_sent       = 0;
  credits_returned = 0;
  credit_base      = DEFAULT_CREDITS;
  credit_reset(DEFAULT_CREDITS);
  credit_failed_ = false;
  touched_.clear();
  note("reset");
}

void Model::set_init_done(uint64_t cycle) {
  init_done_ = true;
  (void)cycle;
}

void Model::fail(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  errors++;
  if (messages.size() < 40) {
    char line[600];
    snprintf(line, sizeof(line), "cycle %llu: %s", (unsigned long long)cycle_, text);
    messages.push_back(line);
  }
}

// ============================================================================
// Entry fields
// ============================================================================

uint32_t Model::decode_index(uint64_t entry) const {
  return entry & ((1u << sizes_.index_w) - 1);
}

uint32_t Model::decode_gen(uint64_t entry) const { return (entry >> sizes_.index_w) & 3; }

uint32_t Model::decode_queue(uint64_t entry) const {
  return (entry >> (sizes_.index_w + 2)) & ((1u << sizes_.queue_aw) - 1);
}

uint32_t Model::decode_key(uint64_t entry) const {
  return (entry >> (sizes_.index_w + 2 + sizes_.queue_aw)) & 0xFFFF;
}

// Entries are kept in an unwrapped order of their wide ranks. Every live
// rank lies within half the window of the smallest, so unwrapping against the
// smallest live entry gives one consistent line.
int64_t Model::order_of(uint32_t wide, bool sp) {
  if (!sp) {
    int64_t ref   = tree_.empty() ? order_ref_ : tree_.begin()->first;
    int64_t value = ref + sdiff32(wide, uint32_t(ref));
    order_ref_    = value;
    return value;
  }
  uint32_t cls   = (wide >> 29) & 7;
  uint32_t round = wide & ROUND_MASK;
  int64_t  ref   = order_ref_sp_[cls];
  auto     first = tree_.lower_bound(int64_t(cls) << 40);
  if (first != tree_.end() && (first->first >> 40) == int64_t(cls))
    ref = first->first - (int64_t(cls) << 40);
  int64_t value = ref + sdiff29(round, uint32_t(ref) & ROUND_MASK);
  order_ref_sp_[cls] = value;
  return (int64_t(cls) << 40) + value;
}

Model::TreeMap::iterator Model::find_entry(uint32_t key, uint32_t queue, uint32_t gen,
                                           uint32_t index) {
  ensure_index();
  auto found = entry_index_.map.find(pack(key, queue, gen, index));
  return found == entry_index_.map.end() ? tree_.end() : found->second;
}

void Model::ensure_index() const {
  if (entry_index_.valid) return;
  entry_index_.map.clear();
  TreeMap &tree = const_cast<TreeMap &>(tree_);
  for (auto it = tree.begin(); it != tree.end(); ++it)
    entry_index_.map[pack(it->second.key, it->second.queue, it->second.gen, it->second.index)] = it;
  entry_index_.valid = true;
}

void Model::tree_insert(const TreeEntry &entry) {
  ensure_index();
  uint64_t id = pack(entry.key, entry.queue, entry.gen, entry.index);
  if (entry_index_.map.count(id)) fail("tree holds two entries key %04x queue %u gen %u index %u",
                                   entry.key, entry.queue, entry.gen, entry.index);
  entry_index_.map[id] = tree_.insert({entry.order, entry});
  last_insert_cycle_ = cycle_;
  last_insert_pack_  = id;
}

void Model::tree_erase(TreeMap::iterator it) {
  ensure_index();
  const TreeEntry &e = it->second;
  entry_index_.map.erase(pack(e.key, e.queue, e.gen, e.index));
  tree_.erase(it);
}

const TreeEntry *Model::young_entry() const {
  if (last_insert_cycle_ + 1 != cycle_) return nullptr;
  ensure_index();
  auto found = entry_index_.map.find(last_insert_pack_);
  return found == entry_index_.map.end() ? nullptr : &found->second->second;
}

uint32_t Model::root_key() const { return tree_.empty() ? 0 : tree_.begin()->second.key; }

uint32_t Model::unwrap_base(uint32_t key, uint32_t base) const {
  return base + uint32_t(sdiff16(key, base & 0xFFFF));
}

const Window &Model::window_during(uint64_t cycle) const {
  return window_history_[cycle % window_history_.size()];
}

uint32_t Model::stale_total() const {
  uint32_t total = 0;
  for (const QueueState &q : queues_) total += (q.stale_made - q.stale_dropped) & 3;
  return total;
}

uint32_t Model::occupancy(uint32_t q) const {
  return uint32_t(queues_[q].fifo.size()) + queues_[q].popped_now;
}

// ============================================================================
// Cycle events
// ============================================================================

void Model::begin_cycle(uint64_t cycle) {
  cycle_                                           = cycle;
  window_history_[cycle % window_history_.size()] = force_;
  have_tree_op_                                    = false;
  have_qop_                                        = false;
  credit_in_                                       = 0;
  pop_now_                                         = false;
  live_units_now_                                  = 0;
  speculated                                       = false;
}

void Model::enq_accept(uint64_t data, uint64_t time_ns) {
  if (!init_done_) fail("enqueue beat accepted before initialization ended");
  pipeline_.push_back(PendingBeat{data, time_ns, cycle_});
}

void Model::tree_op(int kind, uint64_t entry, int clamp, uint64_t pop_entry) {
  if (have_tree_op_) fail("two tree operations reported in one cycle");
  have_tree_op_ = true;
  op_kind_      = kind;
  op_entry_     = entry;
  op_clamp_     = clamp;
  op_pop_entry_ = pop_entry;
}

void Model::qop_commit(uint32_t queue, int field, bool write, uint32_t wdata, int status) {
  if (have_qop_) fail("two per-queue commits reported in one cycle");
  have_qop_   = true;
  qop_queue_  = queue;
  qop_field_  = field;
  qop_write_  = write;
  qop_wdata_  = wdata;
  qop_status_ = status;
}

void Model::credit_return(uint32_t count) { credit_in_ = count; }

bool Model::commit_may_be_open() const {
  if (pipeline_.empty() || pipeline_.front().accept_cycle + COMMIT_DELAY != cycle_) return false;
  return sure_free() <= 2;
}

void Model::end_cycle() {
  apply_global_writes();
  process_qop();
  process_tree_op();
  process_commit();
  credit_step();

  for (PendingWalk &walk : walks_) {
    if (cycle_ > walk.deadline) {
      fail("walk of queue %u (%u entries, disabled in cycle %llu) has not ended", walk.queue,
           walk.snapshot, (unsigned long long)walk.commit_cycle);
      walk.deadline = UINT64_MAX;
    }
  }
  if (!arrivals_.empty() && cycle_ > arrivals_.front().commit_cycle + ARRIVAL_WAIT_MAX) {
    fail("head arrival of queue %u committed in cycle %llu is still not in the tree",
         arrivals_.front().queue, (unsigned long long)arrivals_.front().commit_cycle);
    arrivals_.front().commit_cycle = cycle_;
  }
  while (!recent_frees_.empty() && recent_frees_.front().first + FREE_DELAY <= cycle_)
    recent_frees_.pop_front();
  while (!recent_walk_returns_.empty() && recent_walk_returns_.front().first + FREE_DELAY <= cycle_)
    recent_walk_returns_.pop_front();

  for (uint32_t q : touched_) check_invariants(q);
  for (uint32_t q : touched_) queues_[q].popped_now = 0;
  touched_.clear();

  history_.push_back(snapshot_now());
  if (history_.size() > HISTORY_DEPTH) history_.pop_front();
  while (!count_log_.empty() && count_log_.front().cycle + HISTORY_DEPTH < cycle_)
    count_log_.pop_front();
}

// ============================================================================
// Global register writes
// ============================================================================

void Model::apply_global_writes() {
  for (auto it = global_writes_.begin(); it != global_writes_.end();) {
    if (it->effect_cycle > cycle_) {
      ++it;
      continue;
    }
    uint32_t data = it->data;
    if (trace) printf("MODEL %llu global %03x <= %08x\n", (unsigned long long)cycle_, it->addr, data);
    switch (it->addr) {
      case REG_CONTROL:
        drain_ = data & 1;
        break;
      case REG_POLICY: {
        uint32_t value = data & 7;
        bool drained_all = true;
        bool drained_none = true;
        size_t look = std::min<size_t>(history_.size(), POLICY_SETTLE);
        for (size_t i = history_.size() - look; i < history_.size(); i++) {
          drained_all = drained_all && history_[i].drained;
          drained_none = drained_none && !history_[i].drained;
        }
        if (value > POL_SRPT) {
          error_ |= 1;
          note("policy_refused_value");
        } else if (drained_none) {
          error_ |= 1;
          note("policy_refused_busy");
        } else if (drained_all) {
          if (!tree_.empty()) fail("policy change with a non-empty tree");
          policy_ = value;
          note("policy_change");
        } else {
          fail("testbench wrote POLICY while DRAINED was changing");
        }
        break;
      }
      case REG_QUEUE_COUNT:
        queue_count_ = std::min<uint32_t>(data & 0x7FFF, sizes_.queues);
        break;
      case REG_CREDIT_LIMIT:
        credit_limit_ = data & 0xFFFFF;
        credit_reset(credit_limit_);
        units_sent       = 0;
        credits_returned = 0;
        credit_base      = credit_limit_;
        break;
      case REG_WFQ_SHIFT:
        wfq_shift_ = data & 0xF;
        break;
      case REG_QSEL:
        qsel_ = data;
        break;
      case REG_ERROR:
        error_ &= ~(data & 3);
        break;
      default:
        break;
    }
    it = global_writes_.erase(it);
  }
}

// ============================================================================
// Per-queue register operations and rechecks
// ============================================================================

uint32_t Model::read_qop_value(uint32_t q, int field) const {
  const QueueState &s = queues_[q];
  switch (field) {
    case QF_CTRL:
      return (s.enabled ? 1u : 0u) | (s.held_enable ? 2u : 0u) | (s.flushing ? 4u : 0u) |
             (((s.stale_made - s.stale_dropped) & 3) << 4) | (s.cls << 8);
    case QF_COST: return s.cost;
    case QF_BUDGET: return s.budget;
    case QF_CAP: return s.cap;
    case QF_DEPTH: return uint32_t(s.fifo.size()) & 0xFFFF;
    default: return 0;
  }
}

void Model::flush_queue(uint32_t q, uint32_t snapshot) {
  QueueState &s = queues_[q];
  while (!s.fifo.empty()) {
    if (s.fifo.front().index >= 0) index_owner_.erase(uint32_t(s.fifo.front().index));
    s.fifo.pop_front();
  }
  s.backlog_units = 0;
  queued_ -= snapshot;
  walk_held_ += snapshot;
  uint64_t start  = std::max(cycle_, walker_free_at_);
  walker_free_at_ = start + snapshot;
  walks_.push_back(PendingWalk{q, snapshot, cycle_, walker_free_at_ + WALK_SLACK});
}

bool Model::enable_refused(uint32_t q) const {
  const QueueState &s = queues_[q];
  return ((s.stale_made - s.stale_dropped) & 3) == 3 || stale_total() >= uint32_t(sizes_.stale_limit());
}

void Model::process_qop() {
  if (!have_qop_) return;
  uint32_t q = qop_queue_;
  if (q >= uint32_t(sizes_.queues)) {
    fail("per-queue commit for queue %u beyond the block's queues", q);
    return;
  }
  QueueState &s = queues_[q];
  touched_.push_back(q);
  int expected_status = QOP_OK;
  if (trace)
    printf("MODEL %llu qop q%u field %d write %d wdata %08x status %d | en %d fifo %zu gen %u "
           "stale %u/%u flushing %d\n",
           (unsigned long long)cycle_, q, qop_field_, qop_write_, qop_wdata_, qop_status_, s.enabled,
           s.fifo.size(), s.gen, s.stale_made, s.stale_dropped, s.flushing);

  if (qop_field_ == QF_RECHECK) {
    auto walk = std::find_if(walks_.begin(), walks_.end(),
                             [&](const PendingWalk &w) { return w.queue == q; });
    if (walk == walks_.end()) {
      fail("recheck of queue %u with no walk pending", q);
      return;
    }
    uint32_t snapshot = walk->snapshot;
    max_walk_wait     = std::max<uint64_t>(max_walk_wait, cycle_ - walk->commit_cycle);
    walks_.erase(walk);
    walk_held_ -= snapshot;
    recent_walk_returns_.push_back({cycle_, snapshot});
    s.flushing = false;
    s.drops += snapshot;
    counters.flushed += snapshot;
    count_log_.push_back(CountChange{cycle_, q, snapshot, 0, 0});
    note("recheck");
    if (s.held_enable) {
      s.held_enable = false;
      if (enable_refused(q)) {
        error_ |= 2;
        expected_status = QOP_REFUSED;
        note("enable_refused_after_walk");
      } else {
        s.enabled = true;
        note("enable_after_walk");
      }
    }
    if (qop_status_ != expected_status)
      fail("recheck of queue %u reported status %d, expected %d", q, qop_status_, expected_status);
    return;
  }

  if (qop_requests_.empty()) {
    fail("per-queue commit (queue %u field %d) with no register access outstanding", q, qop_field_);
    return;
  }
  auto match = std::find_if(qop_requests_.begin(), qop_requests_.end(),
                            [&](const std::pair<uint64_t, QopRequest> &r) {
                              return r.second.write == qop_write_;
                            });
  if (match == qop_requests_.end()) {
    fail("per-queue commit of a %s with none outstanding", qop_write_ ? "write" : "read");
    return;
  }
  uint64_t   token   = match->first;
  QopRequest request = match->second;
  qop_requests_.erase(match);
  if (request.queue != q || request.field != qop_field_ ||
      (request.write && request.wdata != qop_wdata_)) {
    fail("per-queue commit queue %u field %d wdata %08x does not match the access "
         "(queue %u field %d wdata %08x)",
         q, qop_field_, qop_wdata_, request.queue, request.field, request.wdata);
  }

  if (request.write) {
    uint32_t data = request.wdata;
    switch (request.field) {
      case QF_CTRL: {
        bool enable = data & 1;
        s.cls       = (data >> 8) & 7;
        if (s.enabled && !enable) {
          uint32_t snapshot = uint32_t(s.fifo.size());
          if (!tree_.empty() && tree_.begin()->second.queue == q) note("disable_root");
          if (s.last_pop_live && s.last_pop_cycle + 3 >= cycle_) note("disable_pop_in_flight");
          if (snapshot > 0) {
            s.gen = (s.gen + 1) & 3;
            s.stale_made++;
            s.flushing = true;
            flush_queue(q, snapshot);
            note("disable_flush");
          } else {
            note("disable_empty");
          }
          s.enabled       = false;
          s.disable_cycle = cycle_;
        } else if (!s.enabled && enable) {
          if (s.flushing) {
            s.held_enable   = true;
            expected_status = QOP_PENDING;
            note("enable_held");
          } else if (enable_refused(q)) {
            error_ |= 2;
            expected_status = QOP_REFUSED;
            note("enable_refused");
          } else {
            s.enabled = true;
            note("enable");
          }
        } else if (!s.enabled && !enable) {
          if (s.held_enable) note("enable_cancelled");
          s.held_enable = false;
        }
        break;
      }
      case QF_COST: s.cost = data & 0xFFFF; break;
      case QF_BUDGET: s.budget = data & 0xFFFF; break;
      case QF_CAP: s.cap = data & 0xFFFF; break;
      default: break;
    }
  }
  if (qop_status_ != expected_status)
    fail("per-queue %s of queue %u field %d reported status %d, expected %d",
         request.write ? "write" : "read", q, request.field, qop_status_, expected_status);

  QopResult &result = qop_results_[token];
  result.done       = true;
  result.rdata      = read_qop_value(q, request.field);
  result.status     = expected_status;
  result.cycle      = cycle_;
}

// ============================================================================
// Clamp and rank
// ============================================================================

void Model::clamp_entry(uint32_t wide, uint32_t &wide_out, uint32_t &key_out,
                        int &clamp_out) const {
  clamp_against(force_, wide, wide_out, key_out, clamp_out);
}

void Model::clamp_against(const Window &w, uint32_t wide, uint32_t &wide_out, uint32_t &key_out,
                          int &clamp_out) const {
  clamp_out = CLAMP_NONE;
  if (policy_ == POL_SP) {
    uint32_t cls   = (wide >> 29) & 7;
    uint32_t round = wide & ROUND_MASK;
    if (w.n[cls] != 0) {
      uint32_t low  = (w.rh[cls] - SP_WINDOW_SPAN) & ROUND_MASK;
      uint32_t high = (w.rb[cls] + SP_WINDOW_SPAN) & ROUND_MASK;
      if (sdiff29(round, low) < 0) {
        round     = low;
        clamp_out = CLAMP_LOW;
      } else if (sdiff29(round, high) > 0) {
        round     = high;
        clamp_out = CLAMP_HIGH;
      }
    }
    wide_out = (cls << 29) | round;
    key_out  = (cls << 13) | (round & 0x1FFF);
    return;
  }
  wide_out = wide;
  if (size_at_start_ != 0) {
    uint32_t low  = w.high - WINDOW_SPAN;
    uint32_t high = w.base + WINDOW_SPAN;
    if (sdiff32(wide, low) < 0) {
      wide_out  = low;
      clamp_out = CLAMP_LOW;
    } else if (sdiff32(wide, high) > 0) {
      wide_out  = high;
      clamp_out = CLAMP_HIGH;
    }
  }
  key_out = wide_out & 0xFFFF;
}

uint32_t Model::rank_of(const EnqFields &beat, uint64_t time_ns, bool head_pre, uint32_t q,
                        const Window &w) {
  QueueState &s = queues_[q];
  switch (policy_) {
    case POL_SP: {
      uint32_t base  = w.rb[s.cls];
      uint32_t round = head_pre ? base + 1 : max29(base, s.last_round) + 1;
      round &= ROUND_MASK;
      s.last_round = round;
      return (s.cls << 29) | round;
    }
    case POL_WFQ: {
      uint32_t start  = head_pre ? w.base : max32(w.base, s.last_finish);
      uint32_t amount = uint32_t((uint64_t(beat.length) * s.cost) >> wfq_shift_);
      uint32_t rank   = start + amount;
      s.last_finish   = rank;
      return rank;
    }
    case POL_EDF: return uint32_t(time_ns >> 6) + s.budget;
    case POL_SRPT: return units_of(beat.length);
    default: {
      // An empty window in force carries no frame. The oldest head arrival
      // that had not entered the tree by cycle c - 2 opens the next window,
      // so it stands in.
      uint32_t ref = w.base;
      if (w.empty) {
        bool found = false;
        for (const auto &entered : arrivals_entered_) {
          if (entered.first != UINT64_MAX && entered.first + 1 >= cycle_) {
            ref   = entered.second;
            found = true;
            break;
          }
        }
        if (!found && !arrivals_.empty()) ref = arrivals_.front().wide;
      }
      return ref + uint32_t(sdiff16(beat.host_rank, ref & 0xFFFF));
    }
  }
}

// ============================================================================
// Tree operations
// ============================================================================

void Model::process_tree_op() {
  size_at_start_ = tree_.size();
  bool sp        = policy_ == POL_SP;
  bool have_root = !tree_.empty();
  TreeEntry root;
  if (have_root) root = tree_.begin()->second;
  bool young_present = false;
  TreeEntry young;
  if (const TreeEntry *entry = young_entry()) {
    young_present = true;
    young         = *entry;
  }

  WindowOp window_op;
  window_op.sp          = sp;
  window_op.empty_start = size_at_start_ == 0;
  window_op.have_root   = have_root;
  if (have_root) window_op.root = root;
  window_op.have_young = young_present;
  if (young_present) window_op.young = young;

  if (!have_tree_op_) {
    end_window_cycle(window_op);
    last_op_kind_ = 0;
    return;
  }
  ops_total++;
  int kind = op_kind_;
  if (kind < OP_PUSH || kind > OP_REPLACE) {
    fail("tree operation of kind %d", kind);
    return;
  }
  note(kind == OP_PUSH ? "op_push" : kind == OP_POP ? "op_pop" : "op_replace");
  if (kind == OP_PUSH && last_op_kind_ == OP_REPLACE) note("op_push_after_replace");
  if (kind == OP_REPLACE && last_op_kind_ == OP_PUSH) note("op_replace_after_push");
  if (kind != OP_PUSH && last_op_kind_ == OP_PUSH) note("op_pop_after_push");
  last_op_kind_ = kind;

  bool is_pop    = kind != OP_PUSH;
  bool is_insert = kind != OP_POP;
  bool arrival_waiting = !arrivals_.empty() && arrivals_.front().commit_cycle + 2 <= cycle_;
  bool took_arrival    = false;
  bool live      = false;
  bool stale     = false;
  bool took_last = false;
  bool popped    = false;
  TreeEntry taken;
  uint32_t pop_queue = 0;

  // Pop part
  if (is_pop) {
    pop_now_      = true;
    uint32_t key  = decode_key(op_pop_entry_);
    uint32_t q    = decode_queue(op_pop_entry_);
    uint32_t gen  = decode_gen(op_pop_entry_);
    uint32_t idx  = decode_index(op_pop_entry_);
    auto     it   = find_entry(key, q, gen, idx);
    if (it == tree_.end()) {
      fail("pop takes entry key %04x queue %u gen %u index %u, which is not in the tree", key, q,
           gen, idx);
    } else {
      taken  = it->second;
      popped = true;
      if (taken.inserted + 2 > cycle_)
        fail("pop takes queue %u key %04x inserted in cycle %llu, which is not yet visible", q, key,
             (unsigned long long)taken.inserted);
      const TreeEntry *minimum = nullptr;
      for (auto &item : tree_) {
        if (item.second.inserted + 2 <= cycle_) {
          minimum = &item.second;
          break;
        }
      }
      if (minimum && minimum->key != key)
        fail("pop takes key %04x of queue %u but the smallest visible key is %04x (queue %u)", key,
             q, minimum->key, minimum->queue);
      if (young_present && key_less(young.key, key, sp)) note("pop_skips_young");

      // Entry taken in the first cycle it is visible, below every other
      // visible key, so a later visibility would have failed the check above
      if (taken.inserted + 2 == cycle_) {
        for (auto &item : tree_) {
          const TreeEntry &other = item.second;
          if (other.seq == taken.seq || other.inserted + 2 > cycle_) continue;
          if (key_less(taken.key, other.key, sp)) note("pop_at_visibility");
          break;
        }
      }
      int      best_class = record_pops ? best_visible_class() : 8;
      uint32_t classes    = record_pops ? visible_classes() : 0;
      tree_erase(it);
      entries_by_gen_[q * 4 + gen]--;

      QueueState &s = queues_[q];
      pop_queue     = q;
      touched_.push_back(q);
      if (gen != s.gen) {
        stale = true;
        counters.stale++;
        stale_pops_total++;
        s.stale_dropped++;
        note(kind == OP_REPLACE ? "stale_pop_replace" : "stale_pop");
        if (s.disable_cycle == cycle_) note("pop_in_disable_cycle");
      } else if (s.fifo.empty()) {
        fail("live pop of queue %u, which holds no descriptor", q);
      } else {
        live         = true;
        Descriptor d = s.fifo.front();
        s.fifo.pop_front();
        s.backlog_units -= d.units;
        queued_--;
        s.popped_now++;
        if (taken.has_desc && taken.desc_id != d.id)
          fail("pop of queue %u takes an entry that does not belong to its head descriptor", q);
        if (d.index >= 0 && uint32_t(d.index) != idx)
          fail("pop of queue %u index %u, head descriptor holds index %lld", q, idx,
               (long long)d.index);
        index_owner_.erase(idx);
        ExpectedBeat beat;
        beat.queue        = q;
        beat.length       = d.length;
        beat.handle       = d.handle;
        beat.key          = key;
        beat.units        = d.units;
        beat.cls          = s.cls;
        beat.accept_cycle = d.accept_cycle;
        beat.pop_cycle    = cycle_;
        expected_deq.push_back(beat);
        counters.pops++;
        s.pops_decided++;
        count_log_.push_back(CountChange{cycle_, q, 0, 1, 0});
        live_units_now_ += d.units;
        live_pops_total++;
        last_pop_cycle   = cycle_;
        s.last_pop_cycle = cycle_;
        s.last_pop_live  = true;
        recent_frees_.push_back({cycle_, 1});
        took_last = s.fifo.empty();
        if (record_pops) pop_log.push_back(PopRecord{cycle_, q, d.handle, key, best_class, taken.inserted, classes});
      }
    }
    bool waiting = !arrivals_.empty() && arrivals_.front().commit_cycle + 2 <= cycle_;
    if (live && !took_last && kind != OP_REPLACE)
      fail("pop of queue %u leaves descriptors behind but is not a REPLACE", pop_queue);
    if (kind == OP_POP && (stale || took_last) && waiting)
      fail("pop of queue %u %s while a head arrival waited, but no REPLACE took it", pop_queue,
           stale ? "was stale" : "emptied its queue");
    if (took_last) note("pop_last");
  }

  // Insert part
  TreeEntry entered;
  bool inserted = false;
  if (is_insert) {
    uint32_t key = decode_key(op_entry_);
    uint32_t q   = decode_queue(op_entry_);
    uint32_t gen = decode_gen(op_entry_);
    uint32_t idx = decode_index(op_entry_);

    bool same_queue = kind == OP_REPLACE && live && !took_last;
    uint32_t expect_queue = 0;
    uint32_t expect_gen   = 0;
    uint32_t wide         = 0;
    uint64_t desc_id      = 0;
    bool     have_expect  = false;
    Descriptor *desc      = nullptr;
    if (same_queue) {
      QueueState &s = queues_[pop_queue];
      desc          = &s.fifo.front();
      expect_queue  = pop_queue;
      expect_gen    = s.gen;
      desc_id       = desc->id;
      wide = policy_ == POL_SRPT ? uint32_t(std::min<uint64_t>(s.backlog_units, SRPT_MAX))
                                 : desc->wide;
      have_expect = true;
      note("op_replace_same_queue");
    } else if (!arrivals_.empty() && arrivals_.front().commit_cycle < cycle_) {
      HeadArrival &arrival = arrivals_.front();
      expect_queue         = arrival.queue;
      expect_gen           = arrival.gen;
      wide                 = arrival.wide;
      desc_id              = arrival.desc_id;
      have_expect          = true;
      QueueState &s        = queues_[arrival.queue];
      for (size_t i = 0; i < s.fifo.size(); i++) {
        if (s.fifo[i].id == desc_id) {
          desc = const_cast<Descriptor *>(&s.fifo[i]);
          break;
        }
      }
      arrivals_by_gen_[arrival.queue * 4 + arrival.gen]--;
      touched_.push_back(arrival.queue);
      arrivals_entered_[0] = arrivals_entered_[1];
      arrivals_entered_[1] = {cycle_, arrival.wide};
      arrivals_.pop_front();
      took_arrival = true;
      if (kind == OP_REPLACE) note("op_replace_arrival");
    } else {
      fail("%s inserts queue %u but no head arrival is waiting",
           kind == OP_PUSH ? "PUSH" : "REPLACE", q);
    }

    uint32_t wide_out = wide;
    uint32_t key_out  = 0;
    int      clamp    = CLAMP_NONE;
    if (have_expect) {
      clamp_entry(wide, wide_out, key_out, clamp);
      if (q != expect_queue || gen != expect_gen)
        fail("tree insert carries queue %u gen %u, expected queue %u gen %u", q, gen, expect_queue,
             expect_gen);
      if (key != key_out || op_clamp_ != clamp)
        fail("tree insert of queue %u: key %04x clamp %d, expected key %04x clamp %d (wide %08x)",
             q, key, op_clamp_, key_out, clamp, wide);
      if (record_inserts)
        insert_log.push_back(InsertRecord{cycle_, kind, expect_queue, wide, wide_out, key_out,
                                          clamp, size_at_start_ == 0, stale, took_last,
                                          force_.base, force_.high});
      if (clamp != CLAMP_NONE) {
        counters.clamps++;
        note(sp ? (clamp == CLAMP_LOW ? "sp_clamp_low" : "sp_clamp_high")
                : (clamp == CLAMP_LOW ? "clamp_low" : "clamp_high"));
      }
      note_window_lag(wide, clamp);
      if (!sp && size_at_start_ != 0 && (wide_out >> 16) != (force_.base >> 16))
        note("key_wrap");
    }
    if (desc) {
      if (desc->index < 0) {
        auto owner = index_owner_.find(idx);
        if (owner != index_owner_.end() && owner->second != desc->id)
          fail("store index %u given to queue %u while another queued descriptor holds it", idx, q);
        desc->index       = idx;
        index_owner_[idx] = desc->id;
      } else if (uint32_t(desc->index) != idx) {
        fail("entry of queue %u carries index %u, its descriptor has index %lld", q, idx,
             (long long)desc->index);
      }
    }

    entered.key      = key;
    entered.queue    = q;
    entered.gen      = gen;
    entered.index    = idx;
    entered.wide     = (have_expect && key == key_out)
                           ? wide_out
                           : (sp ? (((key >> 13) & 7) << 29) | (key & 0x1FFF)
                                 : unwrap_base(key, force_.base));
    entered.inserted = cycle_;
    entered.seq      = next_seq_++;
    entered.has_desc = desc != nullptr;
    entered.desc_id  = desc_id;
    entered.order    = order_of(entered.wide, sp);
    tree_insert(entered);
    if (q < uint32_t(sizes_.queues)) entries_by_gen_[q * 4 + gen]++;
    inserted = true;
    touched_.push_back(q < uint32_t(sizes_.queues) ? q : 0);

    if (tree_.size() > size_t(sizes_.tree_entries))
      fail("tree holds %zu entries, above its %d", tree_.size(), sizes_.tree_entries);
    check_span();
  }

  // Pushes and pops take turns while both wait. A head arrival counts as
  // waiting from two cycles after its commit, as for the REPLACE rule.
  if (is_pop && !took_arrival && arrival_waiting) {
    if (turn_pop_cycle_ != UINT64_MAX)
      fail("pop takes no waiting head arrival, and neither did the pop of cycle %llu",
           (unsigned long long)turn_pop_cycle_);
    turn_pop_cycle_ = cycle_;
  } else {
    if (took_arrival && turn_pop_cycle_ != UINT64_MAX) note("push_after_pop_turn");
    turn_pop_cycle_ = UINT64_MAX;
  }

  window_op.inserted = inserted;
  if (inserted) window_op.entered = entered;
  window_op.popped = popped;
  if (popped) window_op.taken = taken;
  end_window_cycle(window_op);
  if (trace)
    printf("MODEL %llu op %d pop q%u k%04x ins q%u k%04x w%08x | base %08x high %08x size %zu root %04x\n",
           (unsigned long long)cycle_, kind, popped ? taken.queue : 0, popped ? taken.key : 0,
           inserted ? entered.queue : 0, inserted ? entered.key : 0, inserted ? entered.wide : 0,
           force_.base, force_.high, tree_.size(), root_key());
}

// Live keys must stay inside the window the modular compare can order
void Model::check_span() {
  if (tree_.size() < 2) return;
  if (policy_ != POL_SP) {
    int64_t span = tree_.rbegin()->first - tree_.begin()->first;
    if (span > WINDOW_SPAN) fail("live keys span %lld, beyond the window", (long long)span);
    return;
  }
  for (int cls = 0; cls < 8; cls++) {
    auto first = tree_.lower_bound(int64_t(cls) << 40 | 0);
    if (first == tree_.end() || (first->first >> 40) != cls) continue;
    auto last = tree_.lower_bound(int64_t(cls + 1) << 40);
    --last;
    if (last->first - first->first > SP_WINDOW_SPAN)
      fail("live rounds of class %d span %lld, beyond the class window", cls,
           (long long)(last->first - first->first));
  }
}

int Model::best_visible_class() const {
  int best = 8;
  for (auto &item : tree_) {
    if (item.second.inserted + 2 > cycle_) continue;
    if (queues_[item.second.queue].gen != item.second.gen) continue;
    best = std::min<int>(best, (item.second.key >> 13) & 7);
  }
  return best;
}

// Classes of the visible live entries, one bit each
uint32_t Model::visible_classes() const {
  uint32_t classes = 0;
  for (auto &item : tree_) {
    if (item.second.inserted + 2 > cycle_) continue;
    if (queues_[item.second.queue].gen != item.second.gen) continue;
    classes |= 1u << ((item.second.key >> 13) & 7);
  }
  return classes;
}

// The registers take in the op of the previous cycle, and the window in
// force then adds this cycle's entry
void Model::end_window_cycle(const WindowOp &op) {
  update_window(window_op_);
  window_op_ = op;
  window_in_force();
}

void Model::window_in_force() {
  const WindowOp &op = window_op_;
  force_             = window_;
  force_.count       = uint32_t(tree_.size());
  force_.empty       = op.empty_start && !op.inserted;
  if (!op.inserted) return;
  if (!op.sp) {
    if (op.empty_start) {
      force_.base = op.entered.wide;
      force_.high = op.entered.wide;
    } else {
      force_.base = min32(window_.base, op.entered.wide);
      force_.high = max32(window_.high, op.entered.wide);
    }
    return;
  }
  uint32_t cls   = (op.entered.wide >> 29) & 7;
  uint32_t round = op.entered.wide & ROUND_MASK;
  if (window_.n[cls] == 0) {
    force_.rb[cls] = round;
    force_.rh[cls] = round;
  } else {
    force_.rb[cls] = min29(window_.rb[cls], round);
    force_.rh[cls] = max29(window_.rh[cls], round);
  }
  force_.n[cls]++;
}

// Cases where the window in force clamps other than a window that had
// already taken in the op of the cycle before
void Model::note_window_lag(uint32_t wide, int clamp) {
  Window current = window_;
  std::swap(current, window_);
  update_window(window_op_);
  std::swap(current, window_);
  uint32_t wide_now = 0;
  uint32_t key_now  = 0;
  int      clamp_now = CLAMP_NONE;
  clamp_against(current, wide, wide_now, key_now, clamp_now);
  bool sp = policy_ == POL_SP;
  if (clamp_now != clamp) note(sp ? "sp_clamp_by_lag" : "clamp_by_lag");
  uint32_t cls = (wide >> 29) & 7;
  if (sp && clamp != CLAMP_NONE && current.n[cls] == 0) note("sp_clamp_emptied_class");
}

void Model::update_window(const WindowOp &op) {
  const TreeEntry *entered      = op.inserted ? &op.entered : nullptr;
  const TreeEntry *taken        = op.popped ? &op.taken : nullptr;
  const TreeEntry *root_before  = op.have_root ? &op.root : nullptr;
  const TreeEntry *young_before = op.have_young ? &op.young : nullptr;
  bool inserted                 = op.inserted;
  bool popped                   = op.popped;
  bool empty_start              = op.empty_start;

  if (!op.sp) {
    if (inserted) {
      if (empty_start) {
        window_.base = entered->wide;
        window_.high = entered->wide;
      } else {
        window_.high = max32(window_.high, entered->wide);
        window_.base = min32(unwrap_base(root_before->key, window_.base), entered->wide);
      }
    } else if (!empty_start) {
      window_.base = unwrap_base(root_before->key, window_.base);
    }
  } else {
    std::array<uint32_t, 8> rb = window_.rb;
    std::array<uint32_t, 8> n  = window_.n;
    uint32_t insert_class      = 0;
    uint32_t insert_round      = 0;
    if (inserted) {
      insert_class = (entered->wide >> 29) & 7;
      insert_round = entered->wide & ROUND_MASK;
      if (window_.n[insert_class] == 0) {
        rb[insert_class]         = insert_round;
        window_.rh[insert_class] = insert_round;
      } else {
        rb[insert_class]         = min29(rb[insert_class], insert_round);
        window_.rh[insert_class] = max29(window_.rh[insert_class], insert_round);
      }
      n[insert_class]++;
    }
    if (popped) {
      uint32_t cls   = (taken->key >> 13) & 7;
      uint32_t round = (window_.rb[cls] +
                        uint32_t(sdiff13(taken->key & 0x1FFF, window_.rb[cls] & 0x1FFF))) &
                       ROUND_MASK;
      if (young_before && young_before->seq != taken->seq &&
          ((young_before->key >> 13) & 7) == cls) {
        uint32_t young_round = (window_.rb[cls] + uint32_t(sdiff13(young_before->key & 0x1FFF,
                                                                   window_.rb[cls] & 0x1FFF))) &
                               ROUND_MASK;
        if (sdiff29(young_round, round) < 0) round = young_round;
      }
      rb[cls] = (inserted && insert_class == cls) ? min29(round, insert_round) : round;
      n[cls]--;
    }
    window_.rb = rb;
    window_.n  = n;
  }
  window_.count = uint32_t(tree_.size());
}

// ============================================================================
// Enqueue commit
// ============================================================================

int64_t Model::sure_free() const {
  int64_t value = int64_t(sizes_.descs) - int64_t(queued_) - int64_t(walk_held_);
  for (auto &item : recent_frees_) value -= item.second;
  for (auto &item : recent_walk_returns_) value -= item.second;
  return value;
}

int64_t Model::maybe_free() const { return int64_t(sizes_.descs) - int64_t(queued_); }

void Model::process_commit() {
  while (!pipeline_.empty() && pipeline_.front().accept_cycle + COMMIT_DELAY < cycle_) {
    fail("beat accepted in cycle %llu missed its commit",
         (unsigned long long)pipeline_.front().accept_cycle);
    pipeline_.pop_front();
  }
  if (pipeline_.empty() || pipeline_.front().accept_cycle + COMMIT_DELAY != cycle_) return;
  PendingBeat beat = pipeline_.front();
  pipeline_.pop_front();
  if (have_qop_) fail("a beat and a per-queue operation commit in one cycle");

  EnqFields f = decode_enq(beat.data);
  uint32_t status;
  bool in_block = f.queue < uint32_t(sizes_.queues);
  bool speculative = false;
  if (f.reserved != 0 || f.queue >= queue_count_ || !in_block) {
    status = ST_BAD_QUEUE;
  } else if (!queues_[f.queue].enabled || drain_) {
    status = ST_DISABLED;
  } else if (occupancy(f.queue) >= queues_[f.queue].cap) {
    status = ST_QUEUE_FULL;
  } else if (maybe_free() - queues_[f.queue].popped_now <= 0 && sure_free() <= 0) {
    status = ST_STORE_FULL;
  } else if (sure_free() > 0) {
    status = ST_ACCEPT;
  } else {
    auto known = known_status.find(beat.accept_cycle);
    if (known != known_status.end()) {
      status = known->second;
    } else {
      status      = ST_ACCEPT;
      speculative = true;
      speculated  = true;
      open_beats.insert(beat.accept_cycle);
    }
    note("store_free_open");
  }

  expected_rsp.push_back(ExpectedResponse{f.handle, f.queue, status, beat.accept_cycle, cycle_,
                                          speculative});
  switch (status) {
    case ST_ACCEPT: counters.accepted++; break;
    case ST_QUEUE_FULL: counters.qfull++; note("status_queue_full"); break;
    case ST_STORE_FULL: counters.sfull++; note("status_store_full"); break;
    case ST_BAD_QUEUE: counters.badq++; note("status_bad_queue"); break;
    default: counters.disabled++; note("status_disabled"); break;
  }
  if (status != ST_ACCEPT) {
    if (in_block) {
      queues_[f.queue].drops++;
      count_log_.push_back(CountChange{cycle_, f.queue, 1, 0, 0});
    }
    return;
  }

  uint32_t q    = f.queue;
  QueueState &s = queues_[q];
  touched_.push_back(q);
  bool head_pre = occupancy(q) == 0;
  Descriptor d;
  d.id           = next_desc_id_++;
  d.queue        = q;
  d.handle       = f.handle;
  d.length       = f.length;
  d.units        = units_of(f.length);
  d.host_rank    = f.host_rank;
  d.accept_cycle = beat.accept_cycle;
  d.commit_cycle = cycle_;
  d.index        = -1;
  d.wide         = rank_of(f, beat.time_ns, head_pre, q, window_during(cycle_ - 1));
  bool head_arrival = s.fifo.empty();
  s.fifo.push_back(d);
  s.backlog_units += d.units;
  queued_++;
  note(head_arrival ? "enq_head_arrival" : "enq_linked");
  if (head_arrival && !head_pre) note("enq_meets_last_pop");
  if (head_arrival) {
    arrivals_.push_back(HeadArrival{q, s.gen, d.id, d.wide, cycle_});
    arrivals_by_gen_[q * 4 + s.gen]++;
  }
}

// ============================================================================
// Invariants
// ============================================================================

void Model::check_invariants(uint32_t q) {
  if (q >= uint32_t(sizes_.queues)) return;
  const QueueState &s = queues_[q];
  int live = entries_by_gen_[q * 4 + s.gen] + arrivals_by_gen_[q * 4 + s.gen];
  bool backlogged = !s.fifo.empty();
  if (backlogged && live != 1)
    fail("backlogged queue %u owns %d live entries", q, live);
  if (!backlogged && live != 0)
    fail("empty queue %u owns %d live entries", q, live);
  if (((s.stale_made - s.stale_dropped) & 3) != s.stale_made - s.stale_dropped)
    fail("queue %u has more than 3 stale entries", q);
}

// ============================================================================
// Credits
// ============================================================================

void Model::credit_reset(uint32_t limit) {
  credit_variants_.clear();
  for (int delay = 0; delay <= 2; delay++) {
    CreditVariant v;
    v.balance = int64_t(limit);
    v.delay   = delay;
    v.ok      = true;
    credit_variants_.push_back(v);
  }
  debit_history_.assign(3, 0);
  credit_failed_ = false;
}

void Model::credit_step() {
  int64_t returned = init_done_ ? int64_t(credit_in_) : 0;
  credits_returned += returned;
  debit_history_.push_front(live_units_now_);
  debit_history_.resize(3);
  bool any_ok = false;
  for (CreditVariant &v : credit_variants_) {
    if (!v.ok) continue;
    v.history.push_back(v.balance);
    if (v.history.size() > HISTORY_DEPTH) v.history.pop_front();
    if (pop_now_ && !credit_grants(v.balance)) v.ok = false;
    int64_t debit = debit_history_[v.delay];
    v.balance     = credit_next(v.balance, returned, credit_limit_, debit);
    if (v.balance < CREDIT_FLOOR) v.ok = false;
    any_ok = any_ok || v.ok;
  }
  if (pop_now_) {
    bool low = true;
    for (CreditVariant &v : credit_variants_) low = low && v.history.back() <= 64;
    if (low) note("pop_at_low_balance");
  }
  if (!any_ok && !credit_failed_) {
    credit_failed_ = true;
    fail("a pop was granted with no credit under every debit timing the rules allow");
  }
}

// ============================================================================
// Port output checks
// ============================================================================

void Model::check_response(uint64_t data, uint64_t cycle) {
  RspFields f = decode_rsp(data);
  if (expected_rsp.empty()) {
    fail("response beat (queue %u handle %04x status %u) with no committed beat", f.queue, f.handle,
         f.status);
    return;
  }
  ExpectedResponse e = expected_rsp.front();
  if (trace)
    printf("MODEL %llu response q%u h%04x st%u expected st%u%s\n", (unsigned long long)cycle,
           f.queue, f.handle, f.status, e.status, e.speculative ? " open" : "");
  if (e.speculative && f.status != e.status && f.status == ST_STORE_FULL &&
      f.handle == e.handle && f.queue == e.queue) {
    rollback_wanted       = true;
    rollback_accept_cycle = e.accept_cycle;
    rollback_status       = f.status;
    return;
  }
  expected_rsp.pop_front();
  open_beats.erase(e.accept_cycle);
  if (f.handle != e.handle || f.queue != e.queue || f.status != e.status || f.reserved != 0)
    fail("response queue %u handle %04x status %u, expected queue %u handle %04x status %u "
         "(beat accepted in cycle %llu)",
         f.queue, f.handle, f.status, e.queue, e.handle, e.status,
         (unsigned long long)e.accept_cycle);
  if (cycle <= e.commit_cycle) fail("response given before its commit");
}

void Model::deq_valid_seen(uint64_t data, uint64_t cycle) {
  (void)data;
  if (expected_deq.empty()) {
    fail("dequeue stream valid with no pop decided");
    return;
  }
  ExpectedBeat &e = expected_deq.front();
  if (!e.seen_valid) {
    e.seen_valid  = true;
    e.first_valid = cycle;
    max_latency   = std::max<uint64_t>(max_latency, cycle - e.accept_cycle);
  }
}

void Model::check_deq(uint64_t data, uint64_t cycle) {
  (void)cycle;
  DeqFields f = decode_deq(data);
  if (expected_deq.empty()) {
    fail("dequeue beat queue %u handle %04x with no pop decided", f.queue, f.handle);
    return;
  }
  ExpectedBeat e = expected_deq.front();
  expected_deq.pop_front();
  if (f.queue != e.queue || f.length != e.length || f.handle != e.handle || f.key != e.key ||
      f.reserved != 0)
    fail("dequeue beat queue %u length %u handle %04x key %04x, expected queue %u length %u "
         "handle %04x key %04x",
         f.queue, f.length, f.handle, f.key, e.queue, e.length, e.handle, e.key);
  counters.sent++;
  queues_[e.queue].pops_sent++;
  count_log_.push_back(CountChange{cycle_, e.queue, 0, 0, 1});
  units_sent += e.units;
  if (units_sent > credit_base + credits_returned - CREDIT_FLOOR)
    fail("credits overspent: %lld units sent against %lld initial and %lld returned",
         (long long)units_sent, (long long)credit_base, (long long)credits_returned);
  if (record_pops) sent_log.push_back(SentRecord{cycle, e.queue, e.handle, e.length, e.accept_cycle});
}

// ============================================================================
// Registers
// ============================================================================

static bool global_offset(uint32_t addr) {
  return addr <= REG_TREE_COUNT || (addr >= REG_CNT_ACCEPTED && addr <= REG_CNT_FLUSHED) ||
         addr == REG_QSEL;
}

static bool queue_offset(uint32_t addr) { return addr >= REG_QCTRL && addr <= REG_QPOPS; }

static int field_of(uint32_t addr) {
  switch (addr) {
    case REG_QCTRL: return QF_CTRL;
    case REG_QCOST: return QF_COST;
    case REG_QBUDGET: return QF_BUDGET;
    case REG_QCAP: return QF_CAP;
    case REG_QDEPTH: return QF_DEPTH;
    default: return -1;
  }
}

Model::WriteOutcome Model::reg_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle) {
  WriteOutcome out{0, false, 0};
  if (trace) printf("MODEL %llu write %03x %08x qsel %u\n", (unsigned long long)cycle, addr, data, qsel_);
  bool mapped = (addr & 3) == 0 && (global_offset(addr) || queue_offset(addr));
  if (strb != 0xF || !mapped) {
    out.bresp = 2;
    note("reg_slverr_write");
    return out;
  }
  if (queue_offset(addr)) {
    if (qsel_ >= uint32_t(sizes_.queues)) {
      out.bresp = 2;
      note("reg_slverr_qsel");
      return out;
    }
    int field = field_of(addr);
    if (field < 0 || field == QF_DEPTH) return out;
    out.per_queue = true;
    out.token     = next_token_++;
    qop_requests_.push_back({out.token, QopRequest{qsel_, field, true, data, cycle}});
    return out;
  }
  switch (addr) {
    case REG_CONTROL:
    case REG_POLICY:
    case REG_QUEUE_COUNT:
    case REG_CREDIT_LIMIT:
    case REG_WFQ_SHIFT:
    case REG_QSEL:
    case REG_ERROR:
      out.token = next_token_++;
      pending_global_.push_back(GlobalWrite{addr, data, 0, out.token});
      break;
    default:
      break;
  }
  return out;
}

void Model::reg_write_response(uint32_t addr, uint64_t bvalid_cycle, const WriteOutcome &outcome) {
  if (outcome.per_queue) {
    auto result = qop_results_.find(outcome.token);
    if (result == qop_results_.end() || !result->second.done) {
      fail("write response of offset %03x before its per-queue commit", addr);
    } else if (bvalid_cycle > result->second.cycle + QOP_RESPONSE_MAX) {
      fail("write response of offset %03x came %llu cycles after its commit", addr,
           (unsigned long long)(bvalid_cycle - result->second.cycle));
    }
    return;
  }
  for (auto it = pending_global_.begin(); it != pending_global_.end(); ++it) {
    if (it->token == outcome.token) {
      it->effect_cycle = bvalid_cycle + 1;
      global_writes_.push_back(*it);
      pending_global_.erase(it);
      break;
    }
  }
}

Model::ReadOutcome Model::reg_read_request(uint32_t addr, uint64_t cycle) {
  ReadOutcome out{0, false, 0};
  if (trace) printf("MODEL %llu read %03x qsel %u\n", (unsigned long long)cycle, addr, qsel_);
  bool mapped = (addr & 3) == 0 && (global_offset(addr) || queue_offset(addr));
  if (!mapped) {
    out.rresp = 2;
    note("reg_slverr_read");
    return out;
  }
  if (queue_offset(addr)) {
    if (qsel_ >= uint32_t(sizes_.queues)) {
      out.rresp = 2;
      note("reg_slverr_qsel");
      return out;
    }
    int field = field_of(addr);
    if (field < 0) {
      out.token = qsel_;
      return out;
    }
    out.per_queue = true;
    out.token     = next_token_++;
    qop_requests_.push_back({out.token, QopRequest{qsel_, field, false, 0, cycle}});
  }
  return out;
}

const QopResult *Model::qop_result(uint64_t token) const {
  auto it = qop_results_.find(token);
  return it == qop_results_.end() ? nullptr : &it->second;
}

uint32_t Model::count_at(uint32_t q, uint64_t cycle, int which, uint32_t now) const {
  uint32_t value = now;
  for (auto it = count_log_.rbegin(); it != count_log_.rend() && it->cycle > cycle; ++it) {
    if (it->queue != q) continue;
    value -= which == 0 ? it->drops : which == 1 ? it->decided : it->sent;
  }
  return value;
}

Snapshot Model::snapshot_now() const {
  Snapshot s;
  s.cycle         = cycle_;
  s.counters      = counters;
  s.tree_count    = uint32_t(tree_.size());
  s.root          = root_key();
  s.tree_nonempty = !tree_.empty();
  int64_t low     = sure_free();
  s.free_low      = uint32_t(std::max<int64_t>(low, 0));
  s.free_high     = uint32_t(maybe_free());
  s.drained       = drained_now();
  return s;
}

bool Model::drained_now() const {
  return drain_ && pipeline_.empty() && queued_ == 0 && tree_.empty() && walks_.empty() &&
         arrivals_.empty() && expected_deq.empty() && expected_rsp.empty();
}

bool Model::idle() const {
  return pipeline_.empty() && queued_ == 0 && tree_.empty() && walks_.empty() &&
         arrivals_.empty() && expected_deq.empty() && expected_rsp.empty();
}

void Model::check_read(uint32_t addr, uint32_t data, int rresp, const ReadOutcome &outcome,
                       uint64_t request_cycle, uint64_t response_cycle) {
  if (rresp != outcome.rresp) {
    fail("read of offset %03x answered %d, expected %d", addr, rresp, outcome.rresp);
    return;
  }
  if (outcome.rresp != 0) {
    bool unmapped = !((addr & 3) == 0 && (global_offset(addr) || queue_offset(addr)));
    if (unmapped && data != 0) fail("unmapped read of offset %03x returned %08x", addr, data);
    return;
  }
  if (outcome.per_queue) {
    const QopResult *result = qop_result(outcome.token);
    if (!result || !result->done) {
      fail("read of offset %03x answered before its per-queue commit", addr);
      return;
    }
    if (data != result->rdata)
      fail("read of offset %03x returned %08x, expected %08x", addr, data, result->rdata);
    if (response_cycle > result->cycle + QOP_RESPONSE_MAX)
      fail("read response of offset %03x came %llu cycles after its commit", addr,
           (unsigned long long)(response_cycle - result->cycle));
    return;
  }

  // A counter read includes every event before its address handshake. Status
  // values have no stated sampling cycle, so they may lag by a few cycles.
  uint64_t from         = request_cycle > READ_SLACK ? request_cycle - READ_SLACK : 0;
  uint64_t counter_from = request_cycle > 0 ? request_cycle - 1 : 0;
  auto in_range = [&](uint64_t first, auto predicate) {
    for (const Snapshot &s : history_) {
      if (s.cycle < first || s.cycle > response_cycle) continue;
      if (predicate(s)) return true;
    }
    return false;
  };
  auto in_window = [&](auto predicate) { return in_range(from, predicate); };
  auto counter_check = [&](const char *name, uint32_t Counters::*field) {
    if (!in_range(counter_from, [&](const Snapshot &s) { return s.counters.*field == data; }))
      fail("%s read %u, the model held %u at the request and %u now", name, data,
           history_.empty() ? 0 : history_.back().counters.*field, counters.*field);
  };

  switch (addr) {
    case REG_ID:
      if (data != ID_VALUE) fail("ID read %08x", data);
      break;
    case REG_STATUS: {
      if ((data & 1) == 0) fail("STATUS.INIT_DONE read 0 after initialization");
      if (((data >> 2) & 1) != (drain_ ? 1u : 0u)) fail("STATUS.DRAIN_REQ read %u", (data >> 2) & 1);
      if (data & ~7u) fail("STATUS reserved bits read %08x", data);
      bool drained = (data >> 1) & 1;
      if (!in_window([&](const Snapshot &s) { return s.drained == drained; }))
        fail("STATUS.DRAINED read %d, the model %s drained throughout the read", drained,
             drained ? "was never" : "was");
      break;
    }
    case REG_CONTROL:
      if (data != (drain_ ? 1u : 0u)) fail("CONTROL read %08x", data);
      break;
    case REG_POLICY:
      if (data != policy_) fail("POLICY read %u, expected %u", data, policy_);
      break;
    case REG_QUEUE_COUNT:
      if (data != queue_count_) fail("QUEUE_COUNT read %u, expected %u", data, queue_count_);
      break;
    case REG_CREDIT_LIMIT:
      if (data != credit_limit_) fail("CREDIT_LIMIT read %u, expected %u", data, credit_limit_);
      break;
    case REG_CREDIT_BAL: {
      int64_t value = int64_t(int32_t(data << 12) >> 12);
      if (data >> 20) fail("CREDIT_BAL reserved bits read %08x", data);
      bool found = credit_failed_;
      size_t span = size_t(cycle_ - from + 2);
      for (const CreditVariant &v : credit_variants_) {
        if (!v.ok) continue;
        size_t n = v.history.size();
        for (size_t i = n > span ? n - span : 0; i < n && !found; i++)
          found = v.history[i] == value;
        found = found || v.balance == value;
      }
      if (!found) fail("CREDIT_BAL read %lld, which no allowed debit timing gives", (long long)value);
      break;
    }
    case REG_WFQ_SHIFT:
      if (data != wfq_shift_) fail("WFQ_SHIFT read %u, expected %u", data, wfq_shift_);
      break;
    case REG_WINDOW_BASE: {
      bool nonempty = (data >> 16) & 1;
      if (data >> 17) fail("WINDOW_BASE reserved bits read %08x", data);
      if (!in_window([&](const Snapshot &s) {
            return s.tree_nonempty == nonempty && (nonempty ? s.root : 0) == (data & 0xFFFF);
          }))
        fail("WINDOW_BASE read %05x, model root %04x (tree %s)", data, root_key(),
             tree_.empty() ? "empty" : "not empty");
      break;
    }
    case REG_ERROR:
      if (data != error_) fail("ERROR read %x, expected %x", data, error_);
      break;
    case REG_FREE_COUNT:
      if (!in_window([&](const Snapshot &s) { return data >= s.free_low && data <= s.free_high; }))
        fail("FREE_COUNT read %u, the model allows %u to %u", data, snapshot_now().free_low,
             snapshot_now().free_high);
      break;
    case REG_TREE_COUNT:
      if (!in_window([&](const Snapshot &s) { return s.tree_count == data; }))
        fail("TREE_COUNT read %u, model %zu", data, tree_.size());
      break;
    case REG_CNT_ACCEPTED: counter_check("CNT_ACCEPTED", &Counters::accepted); break;
    case REG_CNT_QFULL: counter_check("CNT_QFULL", &Counters::qfull); break;
    case REG_CNT_SFULL: counter_check("CNT_SFULL", &Counters::sfull); break;
    case REG_CNT_BADQ: counter_check("CNT_BADQ", &Counters::badq); break;
    case REG_CNT_DISABLED: counter_check("CNT_DISABLED", &Counters::disabled); break;
    case REG_CNT_STALE: counter_check("CNT_STALE", &Counters::stale); break;
    case REG_CNT_CLAMPS: counter_check("CNT_CLAMPS", &Counters::clamps); break;
    case REG_CNT_FLUSHED: counter_check("CNT_FLUSHED", &Counters::flushed); break;
    case REG_CNT_POPS:
      if (!in_range(counter_from, [&](const Snapshot &s) {
            return s.counters.pops == data;
          }))
        fail("CNT_POPS read %u, the model decided %u", data, counters.pops);
      break;
    case REG_QSEL:
      if (data != qsel_) fail("QSEL read %u, expected %u", data, qsel_);
      break;
    case REG_QDROPS:
    case REG_QPOPS: {
      uint32_t q = uint32_t(outcome.token);
      const QueueState &s = queues_[q];
      bool ok = false;
      for (uint64_t c = counter_from; c <= response_cycle && !ok; c++) {
        if (addr == REG_QDROPS) ok = count_at(q, c, 0, s.drops) == data;
        else ok = count_at(q, c, 1, s.pops_decided) == data;
      }
      if (!ok)
        fail("%s of queue %u read %u, model %u", addr == REG_QDROPS ? "QDROPS" : "QPOPS", q, data,
             addr == REG_QDROPS ? s.drops : s.pops_decided);
      break;
    }
    default:
      if (data != 0) fail("offset %03x read %08x", addr, data);
      break;
  }
}

}  // namespace jf
