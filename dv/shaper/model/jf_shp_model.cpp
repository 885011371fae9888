// ============================================================================
// jf_shp_model.cpp : transaction-level reference model of jf_shp_top
// ============================================================================

#include "jf_shp_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdint>
#include <cstdlib>

namespace jf_shp {

// ============================================================================
// Sizes, fields and time
// ============================================================================

Sizes full_sizes() { return Sizes{4096, 16384, 128, 256, 1275}; }
Sizes small_sizes() { return Sizes{8, 32, 4, 64, 2535}; }

EnqFields decode_enq(uint64_t data) {
  EnqFields f;
  f.queue    = data & 0x3FFF;
  f.length   = (data >> 14) & 0x3FFF;
  f.handle   = (data >> 28) & 0xFFFF;
  f.rank     = (data >> 44) & 0xFFFF;
  f.reserved = (data >> 60) & 0xF;
  return f;
}

uint64_t encode_enq(uint32_t queue, uint32_t length, uint32_t handle, uint32_t rank,
                    uint32_t reserved) {
  return uint64_t(queue & 0x3FFF) | (uint64_t(length & 0x3FFF) << 14) |
         (uint64_t(handle & 0xFFFF) << 28) | (uint64_t(rank & 0xFFFF) << 44) |
         (uint64_t(reserved & 0xF) << 60);
}

EnqFields decode_deq(uint64_t data) { return decode_enq(data); }

RspFields decode_rsp(uint64_t data) {
  RspFields f;
  f.handle   = data & 0xFFFF;
  f.queue    = (data >> 16) & 0x3FFF;
  f.status   = (data >> 30) & 0x7;
  f.reserved = (data >> 33) & 0x7F;
  return f;
}

const char *status_name(uint32_t status) {
  switch (status) {
    case ST_ACCEPT: return "ACCEPT";
    case ST_QUEUE_FULL: return "QUEUE_FULL";
    case ST_STORE_FULL: return "STORE_FULL";
    case ST_BAD_QUEUE: return "BAD_QUEUE";
    case ST_DISABLED: return "DISABLED";
    default: return "unknown";
  }
}

void TimeLine::record(uint64_t cycle, uint64_t time_ns) {
  if (cycle != times_.size()) return;
  times_.push_back(time_ns);
}

int64_t TimeLine::cycle_of(uint32_t value) const {
  if (times_.empty()) return -1;
  uint64_t last   = times_.back();
  uint64_t target = (last & ~uint64_t(0xFFFFFFFF)) | value;
  if (target > last) {
    if (target < (uint64_t(1) << 32)) return -1;
    target -= uint64_t(1) << 32;
  }
  auto it = std::lower_bound(times_.begin(), times_.end(), target);
  if (it == times_.end() || *it != target) return -1;
  return int64_t(it - times_.begin());
}

// First recorded cycle whose time is at or after time_ns
uint64_t TimeLine::reaching(uint64_t time_ns) const {
  auto it = std::lower_bound(times_.begin(), times_.end(), time_ns);
  return it == times_.end() ? UINT64_MAX : uint64_t(it - times_.begin());
}

std::vector<uint32_t> Setting::values(uint64_t x) const {
  uint32_t current = base;
  for (const Change &c : changes) {
    if (x >= c.to) {
      current = c.value;
      continue;
    }
    if (x >= c.from && c.value != current) return {current, c.value};
    break;
  }
  return {current};
}

void Setting::settle(uint64_t x) {
  while (!changes.empty() && changes.front().to <= x) {
    base = changes.front().value;
    changes.erase(changes.begin());
  }
}

// ============================================================================
// Construction, reset and errors
// ============================================================================

Model::Model(const Sizes &sizes, const TimeLine &time) : sizes_(sizes), time_(time) {
  trace = getenv("JF_SHP_MODEL_TRACE") != nullptr;
  wipe(0);
}

void Model::fail(const char *format, ...) {
  char text[600];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  errors++;
  if (messages.size() < 40) {
    char line[700];
    snprintf(line, sizeof(line), "model cycle %llu: %s", (unsigned long long)next_, text);
    messages.push_back(line);
  }
  if (trace) printf("MODEL FAIL %s\n", text);
}

void Model::wipe(uint64_t cycle) {
  next_      = cycle;
  init_done_ = false;
  beats_.clear();
  pops_.clear();
  any_pop_ = false;
  last_pop_ = 0;
  accepted_beats_   = 0;
  responses_seen_   = 0;
  accept_responses_ = 0;
  beats_sent_       = 0;
  discarded_        = 0;
  last_decision_    = 0;
  deq_idle_         = cycle;
  queues_.assign(sizes_.queues, QueueState());
  for (QueueState &q : queues_) q.cap = std::min(CAP_MAX, sizes_.descs);
  queued_ = 0;
  for (const auto &item : list_)
    if (item.second.log != SIZE_MAX) entry_log[item.second.log].taken = cycle;
  list_.clear();
  stale_made_ = 0;
  recent_frees_.clear();
  walks_.clear();
  flushing_.clear();
  counters_ = Counters();
  queue_count_.reset(sizes_.queues);
  pause_.reset(0);
  qsel_ = 0;
  ops_.clear();
}

// Everything the ports showed before the reset is checked as far as it can
// be. Beats still in the output FIFO and responses never taken are lost, so
// the statuses of that stretch are taken as seen rather than checked.
void Model::reset(uint64_t cycle) {
  if (init_done_) {
    advance(cycle);
    while (next_ < cycle) {
      step(next_, true);
      next_++;
    }
  }
  wipe(cycle);
}

void Model::init_done(uint64_t cycle) {
  wipe(cycle);
  init_done_  = true;
  init_cycle_ = cycle;
  note("init_done");
}

// ============================================================================
// Port events
// ============================================================================

void Model::enq_accept(uint64_t cycle, uint64_t data) {
  if (!init_done_) {
    fail("enqueue beat accepted before INIT_DONE");
    return;
  }
  beats_.push_back(PendingBeat{data, cycle, false, 0});
  accepted_beats_++;
}

void Model::rsp_seen(uint64_t data, uint64_t first_valid) {
  RspFields r = decode_rsp(data);
  size_t index = size_t(responses_seen_ - (accepted_beats_ - beats_.size()));
  if (responses_seen_ >= accepted_beats_ || index >= beats_.size()) {
    fail("response (handle %04x queue %u status %u) with no accepted beat waiting", r.handle,
         r.queue, r.status);
    return;
  }
  PendingBeat &b = beats_[index];
  EnqFields f    = decode_enq(b.data);
  responses_seen_++;
  if (r.handle != f.handle || r.queue != f.queue)
    fail("response %llu carries handle %04x queue %u, the beat accepted in cycle %llu had "
         "handle %04x queue %u (section 3.3, beat order)",
         (unsigned long long)responses_seen_, r.handle, r.queue, (unsigned long long)b.accept,
         f.handle, f.queue);
  if (r.reserved) fail("response reserved bits 39:33 read %x", r.reserved);
  if (r.status > ST_DISABLED) fail("response status code %u is not defined", r.status);
  if (first_valid < b.accept + RSP_MIN_DELAY)
    fail("response of the beat accepted in cycle %llu valid in cycle %llu, before a + 4",
         (unsigned long long)b.accept, (unsigned long long)first_valid);
  b.rsp_seen = true;
  b.status   = r.status;
  if (r.status == ST_ACCEPT) accept_responses_++;
}

void Model::deq_seen(uint64_t cycle, uint64_t data, uint32_t tuser, uint64_t first_valid) {
  EnqFields f = decode_deq(data);
  if (f.reserved) fail("dequeue beat reserved bits 63:60 read %x", f.reserved);
  int64_t before = time_.cycle_of(tuser);
  if (before < 0) {
    fail("m_deq_tuser %08x of the beat of queue %u handle %04x is no recent time_ns[31:0]", tuser,
         f.queue, f.handle);
    return;
  }
  uint64_t decision = uint64_t(before) + 1;
  uint64_t pop      = decision + POP_DELAY;
  beats_sent_++;
  if (first_valid < decision + DEQ_MIN_DELAY)
    fail("beat of queue %u decided in cycle %llu is valid in cycle %llu, before s + 7 "
         "(section 6.1)",
         f.queue, (unsigned long long)decision, (unsigned long long)first_valid);
  if (any_pop_ && decision < last_decision_ + 4)
    fail("decisions in cycles %llu and %llu, less than 4 cycles apart (section 6.4)",
         (unsigned long long)last_decision_, (unsigned long long)decision);
  if (any_pop_ && pop <= last_pop_) {
    fail("beat decided in cycle %llu leaves after one decided in cycle %llu",
         (unsigned long long)decision, (unsigned long long)last_decision_);
    return;
  }
  if (pop < next_) {
    fail("beat decided in cycle %llu arrived after the model passed its pop cycle",
         (unsigned long long)decision);
    return;
  }
  any_pop_       = true;
  last_pop_      = pop;
  last_decision_ = decision;
  pops_.push_back(PopSeen{data, tuser, decision, pop, cycle});
}

// ============================================================================
// Cycle stepping
// ============================================================================

// A cycle can be checked once its beat has a response, every write that may
// take effect in it has been answered, and no dequeue beat decided before it
// can still appear. Beats leave in decision order, so a later beat already
// seen, or an empty block, rules the last point out.
bool Model::cycle_known(uint64_t x) const {
  if (!beats_.empty() && beats_.front().accept + COMMIT_DELAY == x && !beats_.front().rsp_seen)
    return false;
  for (const RegOp &op : ops_)
    if (op.write && op.end == UINT64_MAX && op.start <= x) return false;
  if (any_pop_ && last_pop_ >= x) return true;

  // A beat enters the output FIFO at the end of p + 1 and is shown from then
  // on (section 6.1), so a stream idle and ready in cycle c rules out every
  // pop up to c - 2
  if (deq_idle_ >= x + 2) return true;
  return queued_ == 0;
}

void Model::advance(uint64_t now) {
  if (!init_done_) return;
  while (next_ < now && cycle_known(next_)) {
    step(next_, false);
    next_++;
  }
}

void Model::step(uint64_t x, bool lenient) {
  // PAUSE is looked up at decision cycles, which lie before the pop cycle
  queue_count_.settle(x);
  pause_.settle(x > 4 * POP_DELAY + PAUSE_SLACK ? x - 4 * POP_DELAY - PAUSE_SLACK : 0);
  track_reads(x, true);
  close_qop(x);
  settle_flushes(x);
  while (!recent_frees_.empty() && recent_frees_.front() + FREE_DELAY <= x) recent_frees_.pop_front();

  bool commit = !beats_.empty() && beats_.front().accept + COMMIT_DELAY == x;
  bool pop    = !pops_.empty() && pops_.front().pop == x;
  if (commit && pop)
    fail("beat accepted in cycle %llu commits in the pop cycle of the decision of cycle %llu "
         "(section 6.1, no beat is accepted in s + 3)",
         (unsigned long long)beats_.front().accept, (unsigned long long)pops_.front().decision);
  if (commit) commit_beat(x, lenient);
  if (pop) {
    PopSeen seen = pops_.front();
    pops_.pop_front();
    pop_beat(x, seen);
  }
  if (!beats_.empty() && beats_.front().accept + COMMIT_DELAY < x + 1 && !lenient)
    fail("beat accepted in cycle %llu was skipped", (unsigned long long)beats_.front().accept);
  track_reads(x, false);
}

// ============================================================================
// Enqueue commit
// ============================================================================

struct QueueFlags {
  bool     enabled;
  bool     pending;
  bool     flushing;
  uint32_t cap;
};

static QueueFlags after_write(QueueFlags f, uint32_t addr, uint32_t data) {
  if (addr == JF_SHP_REG_QCAP) {
    f.cap = data & 0x7FFF;
  } else if (addr == JF_SHP_REG_QCTRL) {
    bool enable = data & JF_SHP_QCTRL_ENABLE;
    if (enable && !f.enabled) {
      if (f.flushing) f.pending = true;
      else f.enabled = true;
    } else if (!enable && f.enabled) {
      f.enabled  = false;
      f.flushing = true;
    } else if (!enable) {
      f.pending = false;
    }
  }
  return f;
}

static QueueFlags after_flush(QueueFlags f) {
  f.flushing = false;
  if (f.pending) {
    f.enabled = true;
    f.pending = false;
  }
  return f;
}

uint32_t Model::status_of(const EnqFields &f, uint32_t queue_count, bool enabled, bool flushing,
                          uint32_t cap, bool store_has_room) const {
  uint32_t limit = std::min(queue_count, sizes_.queues);
  if (f.reserved || f.queue >= limit) return ST_BAD_QUEUE;
  if (!enabled || flushing) return ST_DISABLED;
  if (queues_[f.queue].fifo.size() >= cap) return ST_QUEUE_FULL;
  if (!store_has_room) return ST_STORE_FULL;
  return ST_ACCEPT;
}

// Per-queue register write whose window covers x and that has not taken
// effect yet
RegOp *Model::open_qop(uint64_t x) {
  for (RegOp &op : ops_)
    if (op.write && op.kind == OP_QSLOT && !op.applied && op.start <= x) return &op;
  return nullptr;
}

void Model::commit_beat(uint64_t x, bool lenient) {
  PendingBeat b = beats_.front();
  beats_.pop_front();
  EnqFields f  = decode_enq(b.data);
  bool in_range = f.queue < sizes_.queues;

  // Every combination of the open outcomes
  struct Alt {
    uint32_t status;
    bool     qop;
    bool     flush_end;
    bool     walk;
  };
  std::vector<Alt> alts;
  RegOp *qop = in_range ? open_qop(x) : nullptr;
  if (qop && qop->queue != f.queue) qop = nullptr;
  QueueFlags now{false, false, false, CAP_MAX};
  if (in_range) {
    const QueueState &q = queues_[f.queue];
    now = QueueFlags{q.enabled, q.pending, q.flushing, q.cap};
  }
  int64_t free_count = free_by_count(x);
  bool walk_room     = walk_possible(x) > 0;
  for (uint32_t qc : queue_count_.values(x)) {
    for (int use_qop = 0; use_qop <= (qop ? 1 : 0); use_qop++) {
      for (int end = 0; end <= 1; end++) {
        QueueFlags flags = now;
        if (use_qop) flags = after_write(flags, qop->addr, qop->data);
        if (end) {
          if (!flags.flushing || !flags.pending) continue;
          flags = after_flush(flags);
        }
        bool room = free_count > 0;
        alts.push_back({status_of(f, qc, flags.enabled, flags.flushing, flags.cap, room),
                        use_qop != 0, end != 0, false});
        if (!room && walk_room)
          alts.push_back({status_of(f, qc, flags.enabled, flags.flushing, flags.cap, true),
                          use_qop != 0, end != 0, true});
      }
    }
  }

  // Latest switch that explains the response
  const Alt *chosen = nullptr;
  if (b.rsp_seen) {
    for (const Alt &a : alts) {
      if (a.status != b.status) continue;
      if (!chosen || (a.qop + a.flush_end) < (chosen->qop + chosen->flush_end)) chosen = &a;
    }
    if (!chosen && !lenient) {
      std::string expected;
      for (const Alt &a : alts) {
        if (expected.find(status_name(a.status)) != std::string::npos) continue;
        expected += std::string(expected.empty() ? "" : " or ") + status_name(a.status);
      }
      fail("beat accepted in cycle %llu (queue %u handle %04x rank %u) answered %s, expected %s "
           "(section 3.3)",
           (unsigned long long)b.accept, f.queue, f.handle, f.rank, status_name(b.status),
           expected.c_str());
    }
  } else {
    chosen = &alts.front();
  }
  uint32_t status = chosen ? chosen->status : b.status;
  if (chosen && chosen->qop) apply_qop(*qop, x);
  if (chosen && chosen->flush_end) end_flush(f.queue);
  if (alts.size() > 1) note("commit_outcome_open");

  switch (status) {
    case ST_ACCEPT: counters_.accepted++; break;
    case ST_QUEUE_FULL: counters_.qfull++; break;
    case ST_STORE_FULL: counters_.sfull++; break;
    case ST_BAD_QUEUE: counters_.badq++; break;
    default: counters_.disabled++; break;
  }
  note(std::string("status_") + status_name(status));
  if (status != ST_ACCEPT) {
    if (in_range) queues_[f.queue].dropped++;
    return;
  }
  if (!in_range) return;
  if (chosen && chosen->walk) take_walk_entry(x);
  QueueState &q = queues_[f.queue];
  bool head     = q.fifo.empty();
  q.fifo.push_back(Descriptor{next_desc_id_++, f.queue, f.length, f.handle, f.rank, b.accept});
  queued_++;
  if (head) {
    make_entry(f.queue, ENTRY_HEAD, f.rank, x, b.accept + HEAD_VISIBLE_MIN,
               b.accept + sizes_.head_visible_max);
    note("head_arrival");
  }
}

// ============================================================================
// List entries
// ============================================================================

void Model::make_entry(uint32_t q, int kind, uint32_t rank, uint64_t x, uint64_t lo,
                       uint64_t hi) {
  QueueState &qs = queues_[q];
  Entry e;
  e.seq   = next_seq_++;
  e.queue = q;
  e.gen   = qs.gen;
  e.rank  = rank;
  e.kind  = kind;
  e.made  = x;
  e.lo    = lo;
  e.hi    = hi;
  uint64_t now = time_.at(x);
  for (size_t i = 0; i < qs.tats.size(); i++) {
    const Tat &t = qs.tats[i];
    if (!t.valid) {
      e.eligs.push_back(Elig{true, now, i});
      continue;
    }

    // A TAT near the lag limit may or may not have been scrubbed
    int64_t whole = int64_t(t.value >> TAT_FRAC_BITS);
    if (int64_t(now) - whole >= int64_t(TAT_LAG) - (int64_t(1) << 26))
      e.eligs.push_back(Elig{true, now, i});
    for (uint32_t tau : qs.tau.values(x)) {
      int64_t elig = whole - int64_t(tau);
      e.eligs.push_back(Elig{false, uint64_t(std::max<int64_t>(elig, 0)), i});
    }
  }
  e.log = SIZE_MAX;
  if (log_entries) {
    EntryRecord r{q, hi, false, false, !qs.tat_lost && !e.eligs.empty(), 0, UINT64_MAX};
    for (const Elig &elig : e.eligs) {
      if (elig.immediate) {
        r.immediate = true;
      } else {
        r.timed     = true;
        r.elig_time = std::max(r.elig_time, elig.time);
      }
    }
    e.log = entry_log.size();
    entry_log.push_back(r);
  }
  list_[e.seq] = e;
  qs.entry     = e.seq;
}

// First select cycle in which the entry is both certainly visible and
// certainly eligible, by the rules that surely_eligible applies
uint64_t Model::waits_from(const EntryRecord &r) const {
  if (!r.sure) return UINT64_MAX;
  uint64_t from = r.visible;
  if (r.immediate) from = r.visible + ELIG_LAG;
  if (r.timed) {
    uint64_t reached = time_.reaching(r.elig_time);
    if (reached == UINT64_MAX) return UINT64_MAX;
    from = std::max(from, reached + ELIG_LAG);
  }
  return from;
}

bool Model::surely_eligible(const Entry &e, uint64_t decision) const {
  if (queues_[e.queue].tat_lost || decision < ELIG_LAG) return false;
  uint64_t reference = time_.at(decision - ELIG_LAG);
  for (const Elig &elig : e.eligs) {
    if (elig.immediate) {
      if (e.hi + ELIG_LAG > decision) return false;
    } else if (elig.time > reference) {
      return false;
    }
  }
  return !e.eligs.empty();
}

// A paced entry that became eligible within a few cycles of the lag limit
bool Model::lag_edge(const Entry &e, uint64_t decision) const {
  if (decision < ELIG_LAG + 8) return false;
  uint64_t early = time_.at(decision - ELIG_LAG - 8);
  for (const Elig &elig : e.eligs)
    if (elig.immediate || elig.time <= early) return false;
  return !e.eligs.empty();
}

// Entries of a queue whose disable may already have committed could be stale
bool Model::surely_live(const Entry &e, uint64_t decision) const {
  for (const RegOp &op : ops_)
    if (op.write && op.kind == OP_QSLOT && op.addr == JF_SHP_REG_QCTRL && !op.applied &&
        op.queue == e.queue && op.start <= decision)
      return false;
  return true;
}

void Model::check_order(const Entry &taken, uint64_t decision) {
  bool compared = false;
  for (const auto &item : list_) {
    const Entry &other = item.second;
    if (other.seq == taken.seq) continue;
    if (decision < other.hi || !surely_eligible(other, decision) || !surely_live(other, decision))
      continue;
    compared    = true;
    bool before = other.rank < taken.rank || (other.rank == taken.rank && other.hi < taken.lo);
    if (!before) continue;
    fail("decision of cycle %llu took queue %u rank %u, passing over queue %u rank %u, "
         "visible since cycle %llu at the latest and eligible (section 6.3)",
         (unsigned long long)decision, taken.queue, taken.rank, other.queue, other.rank,
         (unsigned long long)other.hi);
    return;
  }
  note("order_checked");
  if (compared) note("order_compared");
  if (compared && lag_edge(taken, decision)) note("order_lag_edge");
}

// ============================================================================
// Pop
// ============================================================================

void Model::pop_beat(uint64_t x, const PopSeen &seen) {
  EnqFields f       = decode_deq(seen.data);
  uint64_t decision = seen.decision;
  uint64_t t        = time_.at(decision - 1);
  decisions++;
  if (f.queue >= sizes_.queues) {
    fail("beat of queue %u, outside the build", f.queue);
    return;
  }
  QueueState &q = queues_[f.queue];
  // An EXTRACT already on its way may still be selected a few cycles after
  // PAUSE is written
  if (decision > PAUSE_SLACK && pause_.sure(decision, 1) && pause_.sure(decision - PAUSE_SLACK, 1))
    fail("decision in cycle %llu while CONTROL.PAUSE is set", (unsigned long long)decision);

  // The entry that the EXTRACT took
  auto it = q.entry ? list_.find(q.entry) : list_.end();
  if (it == list_.end()) {
    fail("beat of queue %u decided in cycle %llu, the queue has no entry in the list",
         f.queue, (unsigned long long)decision);
  } else {
    Entry &e = it->second;
    if (decision < e.lo)
      fail("queue %u extracted in cycle %llu, its entry made in cycle %llu is not visible "
           "before cycle %llu (section 6.2)",
           f.queue, (unsigned long long)decision, (unsigned long long)e.made,
           (unsigned long long)e.lo);
    std::vector<bool> keep(q.tats.size(), false);
    bool any = false;
    uint64_t earliest = UINT64_MAX;
    for (const Elig &elig : e.eligs) {
      if (elig.immediate || elig.time <= t) {
        keep[elig.tat] = true;
        any            = true;
      } else {
        earliest = std::min(earliest, elig.time);
      }
    }
    if (!any && !q.tat_lost) {
      fail("queue %u sent early: decision time %08x (cycle %llu) is before its eligibility "
           "time %08x (section 5.3)",
           f.queue, uint32_t(t), (unsigned long long)decision, uint32_t(earliest));
    } else if (any) {
      std::vector<Tat> kept;
      for (size_t i = 0; i < q.tats.size(); i++)
        if (keep[i]) kept.push_back(q.tats[i]);
      q.tats = kept;
    }
    check_order(e, decision);
    if (e.log != SIZE_MAX) entry_log[e.log].taken = decision;
    list_.erase(it);
  }
  q.entry = 0;

  // Head descriptor
  if (q.fifo.empty()) {
    fail("beat of queue %u handle %04x, the queue holds no descriptor", f.queue, f.handle);
    return;
  }
  Descriptor d = q.fifo.front();
  if (d.length != f.length || d.handle != f.handle || d.rank != f.rank)
    fail("queue %u sent length %u handle %04x rank %u, its head is length %u handle %04x rank %u "
         "accepted in cycle %llu",
         f.queue, f.length, f.handle, f.rank, d.length, d.handle, d.rank,
         (unsigned long long)d.accept_cycle);
  q.fifo.pop_front();
  queued_--;
  q.sent++;
  q.pops++;
  counters_.sent++;
  recent_frees_.push_back(x);
  max_latency = std::max(max_latency, seen.fire - d.accept_cycle);
  sent_log.push_back(SentRecord{decision, d.accept_cycle, seen.fire, f.queue});

  // TAT update with every gap the rules allow
  uint64_t arrival = t << TAT_FRAC_BITS;
  std::vector<Tat> next;
  for (const Tat &tat : q.tats) {
    uint64_t base = (!tat.valid || arrival >= tat.value) ? arrival : tat.value;
    for (uint32_t gap : q.gap.values(x)) {
      Tat updated{base + uint64_t(f.length) * gap, true};
      if (std::find(next.begin(), next.end(), updated) == next.end()) next.push_back(updated);
    }
  }
  if (next.size() > TAT_CANDIDATES_MAX) {
    next.resize(TAT_CANDIDATES_MAX);
    q.tat_lost = true;
    note("tat_candidates_dropped");
  } else if (next.size() == 1) {
    q.tat_lost = false;
  }
  q.tats = next;

  if (!q.fifo.empty()) {
    make_entry(f.queue, ENTRY_REINSERT, q.fifo.front().rank, x, decision + REINSERT_VISIBLE_MIN,
               decision + REINSERT_VISIBLE_MAX);
    note("reinsert");
  }
}

// ============================================================================
// Flush, walker and store accounting
// ============================================================================

void Model::disable_queue(uint32_t q, uint64_t x) {
  QueueState &qs = queues_[q];
  qs.gen      = (qs.gen + 1) & 3;
  qs.enabled  = false;
  qs.pending  = false;
  qs.flushing = true;
  if (qs.entry) {
    list_.erase(qs.entry);
    qs.entry = 0;
    stale_made_++;
  }
  uint32_t count = uint32_t(qs.fifo.size());
  qs.dropped += count;
  queued_ -= count;
  discarded_ += count;
  qs.fifo.clear();

  // Walks run one at a time, each returning at least 3 entries in 4 cycles
  uint64_t start = x + WALK_START;
  uint64_t from  = start;
  for (const Walk &w : walks_) from = std::max(from, w.done);
  uint64_t done = from + (4 * uint64_t(count) + 2) / 3 + 4;
  if (count) walks_.push_back(Walk{start, count, done, 0});

  // A queue that held descriptors at the disable waits for two SCRUB passes
  // of this build's rows and period after its walk. An empty queue has no
  // entry of the old generation left, so its flush ends with the walk.
  qs.flush_until = count ? done + flush_bound() : done;
  flushing_.insert(q);
  note("disable");
}

void Model::end_flush(uint32_t q) {
  QueueState &qs = queues_[q];
  if (!qs.flushing) return;
  qs.flushing = false;
  flushing_.erase(q);
  if (qs.pending) {
    qs.pending = false;
    qs.enabled = true;
    note("held_enable_taken");
  }
}

// A read that shows a flush over ends it here, so that an enable written
// after the read takes effect at once instead of being held (section 7)
void Model::observe_flush_end(const RegOp &op) {
  if (op.addr == JF_SHP_REG_QCTRL && op.queue < sizes_.queues && !(op.rdata & JF_SHP_QCTRL_FLUSHING) &&
      queues_[op.queue].flushing) {
    end_flush(op.queue);
    note("flush_end_read");
  }
  if (op.addr == JF_SHP_REG_STATUS && !(op.rdata & JF_SHP_STATUS_FLUSHING) && !flushing_.empty()) {
    std::vector<uint32_t> ended(flushing_.begin(), flushing_.end());
    for (uint32_t q : ended) end_flush(q);
    note("flush_end_read");
  }
}

void Model::settle_flushes(uint64_t x) {
  while (!walks_.empty() && walks_.front().done <= x) {
    counters_.flushed += walks_.front().count;
    walks_.pop_front();
  }
  std::vector<uint32_t> ended;
  for (uint32_t q : flushing_)
    if (queues_[q].flush_until <= x) ended.push_back(q);
  for (uint32_t q : ended) end_flush(q);
}

int64_t Model::free_by_count(uint64_t x) const {
  int64_t held = 0;
  for (const Walk &w : walks_) held += int64_t(w.count - w.used);
  int64_t recent = 0;
  for (uint64_t p : recent_frees_)
    if (p + FREE_DELAY > x) recent++;
  return int64_t(sizes_.descs) - int64_t(queued_) - recent - held;
}

uint64_t Model::walk_possible(uint64_t x) const {
  uint64_t total = 0;
  for (const Walk &w : walks_)
    if (w.start <= x) total += w.count - w.used;
  return total;
}

void Model::take_walk_entry(uint64_t x) {
  for (Walk &w : walks_) {
    if (w.start <= x && w.used < w.count) {
      w.used++;
      return;
    }
  }
}

// ============================================================================
// Per-queue register operations
// ============================================================================

void Model::apply_qop(RegOp &op, uint64_t x) {
  op.applied = true;
  if (op.queue >= sizes_.queues) return;
  QueueState &q = queues_[op.queue];
  if (op.addr == JF_SHP_REG_QCAP) {
    q.cap = op.data & 0x7FFF;
    return;
  }
  if (op.addr != JF_SHP_REG_QCTRL) return;
  bool enable = op.data & JF_SHP_QCTRL_ENABLE;
  if (enable && !q.enabled) {
    if (q.flushing) {
      q.pending = true;
      note("enable_held");
    } else {
      q.enabled = true;
    }
  } else if (!enable && q.enabled) {
    // The entry stops counting as waiting from the earliest possible commit
    auto listed = q.entry ? list_.find(q.entry) : list_.end();
    if (listed != list_.end() && listed->second.log != SIZE_MAX)
      entry_log[listed->second.log].taken = op.start;
    disable_queue(op.queue, x);
  } else if (!enable && q.pending) {
    q.pending = false;
    note("enable_cancelled");
  }
}

// A write takes effect no later than the cycle before its response
void Model::close_qop(uint64_t x) {
  for (RegOp &op : ops_)
    if (op.write && op.kind == OP_QSLOT && !op.applied && op.end <= x) apply_qop(op, x);
}

uint32_t Model::qctrl_value(uint32_t q) const {
  const QueueState &qs = queues_[q];
  return (qs.enabled ? JF_SHP_QCTRL_ENABLE : 0) | (qs.pending ? JF_SHP_QCTRL_PENDING : 0) |
         (qs.flushing ? JF_SHP_QCTRL_FLUSHING : 0);
}

// ============================================================================
// Register accesses
// ============================================================================

int Model::classify(uint32_t addr, bool write, uint32_t queue) const {
  if (addr & 3) return OP_UNALIGNED;
  switch (addr) {
    case JF_SHP_REG_CONTROL:
    case JF_SHP_REG_QUEUE_COUNT:
    case JF_SHP_REG_QSEL: return OP_GLOBAL;
    case JF_SHP_REG_ID:
    case JF_SHP_REG_STATUS:
    case JF_SHP_REG_LIST_COUNT:
    case JF_SHP_REG_FREE_COUNT:
    case JF_SHP_REG_FLUSH_STATUS:
    case JF_SHP_REG_CNT_ACCEPTED:
    case JF_SHP_REG_CNT_QFULL:
    case JF_SHP_REG_CNT_SFULL:
    case JF_SHP_REG_CNT_BADQ:
    case JF_SHP_REG_CNT_DISABLED:
    case JF_SHP_REG_CNT_SENT:
    case JF_SHP_REG_CNT_STALE:
    case JF_SHP_REG_CNT_SCRUBBED:
    case JF_SHP_REG_CNT_FLUSHED: return write ? OP_READONLY : OP_GLOBAL;
    default: break;
  }
  bool per_queue = addr >= JF_SHP_REG_QCTRL && addr <= JF_SHP_REG_QDROPPED;
  if (!per_queue) return OP_ERROR;
  if (queue >= sizes_.queues) return OP_ERROR;
  switch (addr) {
    case JF_SHP_REG_QCTRL:
    case JF_SHP_REG_QCAP: return OP_QSLOT;
    case JF_SHP_REG_QDEPTH: return write ? OP_READONLY : OP_QSLOT;
    case JF_SHP_REG_QGAP:
    case JF_SHP_REG_QTAU: return OP_QPACE;
    default: return write ? OP_READONLY : OP_QCOUNTER;
  }
}

static int allowed_codes(int kind) {
  const int okay = 1, slverr = 4;
  switch (kind) {
    case OP_ERROR:
    case OP_UNALIGNED: return slverr;
    default: return okay;
  }
}

uint64_t Model::write_request(uint32_t addr, uint32_t data, uint64_t cycle, int *allowed) {
  RegOp op;
  op.id    = next_op_id_++;
  op.write = true;
  op.addr  = addr;
  op.data  = data;
  op.queue = qsel_;
  op.kind  = classify(addr, true, qsel_);
  op.start = cycle;
  *allowed = allowed_codes(op.kind);
  if (op.kind == OP_GLOBAL && addr == JF_SHP_REG_QSEL) qsel_ = data & 0x3FFF;
  if (op.kind != OP_QSLOT && op.kind != OP_QPACE && !(op.kind == OP_GLOBAL && addr != JF_SHP_REG_QSEL))
    op.end = cycle;
  if (op.kind == OP_UNALIGNED) note("unaligned_write");
  ops_.push_back(op);
  return op.id;
}

RegOp *Model::find_op(uint64_t id) {
  for (RegOp &op : ops_)
    if (op.id == id) return &op;
  return nullptr;
}

void Model::write_response(uint64_t id, uint64_t cycle, int bresp) {
  RegOp *op = find_op(id);
  if (!op) return;
  op->answered = true;
  if (op->end != UINT64_MAX) return;
  op->end = cycle;
  if (bresp != 0) {
    op->applied = true;
    return;
  }
  if (op->kind == OP_GLOBAL && op->addr == JF_SHP_REG_CONTROL)
    pause_.change(op->data & JF_SHP_CONTROL_PAUSE, op->start, cycle);
  if (op->kind == OP_GLOBAL && op->addr == JF_SHP_REG_QUEUE_COUNT)
    queue_count_.change(op->data & 0x1FFF, op->start, cycle);
  if (op->kind == OP_QPACE && op->queue < sizes_.queues) {
    QueueState &q = queues_[op->queue];
    Setting &s    = op->addr == JF_SHP_REG_QGAP ? q.gap : q.tau;
    s.change(op->data & 0xFFFFFF, op->start, cycle);
  }
}

uint64_t Model::read_request(uint32_t addr, uint64_t cycle, int *allowed) {
  RegOp op;
  op.id    = next_op_id_++;
  op.write = false;
  op.addr  = addr;
  op.queue = qsel_;
  op.kind  = classify(addr, false, qsel_);
  op.start = cycle;
  *allowed = allowed_codes(op.kind);
  op.interval = read_interval(addr, op.queue, op.low, op.high);
  op.level    = addr == JF_SHP_REG_LIST_COUNT || addr == JF_SHP_REG_FREE_COUNT;
  if (op.kind == OP_UNALIGNED || op.kind == OP_ERROR) op.loose = true;
  if (addr == JF_SHP_REG_QSEL) op.values.insert(qsel_);
  ops_.push_back(op);
  return op.id;
}

void Model::read_response(uint64_t id, uint64_t cycle, uint32_t data, int rresp) {
  RegOp *op = find_op(id);
  if (!op) return;
  op->end      = cycle;
  op->answered = true;
  op->rdata    = data;
  if (rresp != 0) op->loose = true;
}

// Counter-like registers: the value must lie between the count before the
// read was accepted and the count at its response
bool Model::read_interval(uint32_t addr, uint32_t q, uint64_t &low, uint64_t &high) const {
  low = high = 0;
  const Counters &c = counters_;
  uint64_t flushed_high = c.flushed;
  for (const Walk &w : walks_)
    if (w.start <= next_) flushed_high += w.count;
  switch (addr) {
    case JF_SHP_REG_CNT_ACCEPTED: low = high = c.accepted; return true;
    case JF_SHP_REG_CNT_QFULL: low = high = c.qfull; return true;
    case JF_SHP_REG_CNT_SFULL: low = high = c.sfull; return true;
    case JF_SHP_REG_CNT_BADQ: low = high = c.badq; return true;
    case JF_SHP_REG_CNT_DISABLED: low = high = c.disabled; return true;
    case JF_SHP_REG_CNT_SENT: low = high = c.sent; return true;
    case JF_SHP_REG_CNT_STALE:
    case JF_SHP_REG_CNT_SCRUBBED: low = 0; high = stale_made_; return true;
    case JF_SHP_REG_CNT_FLUSHED: low = c.flushed; high = flushed_high; return true;
    case JF_SHP_REG_LIST_COUNT: {
      uint64_t sure = 0;
      for (const auto &item : list_)
        if (item.second.hi <= next_) sure++;
      low  = sure >= 2 ? sure - 2 : 0;
      high = list_.size() + stale_made_;
      return true;
    }
    case JF_SHP_REG_FREE_COUNT: {
      int64_t sure = free_by_count(next_);
      low  = uint64_t(std::max<int64_t>(sure, 0));
      high = uint64_t(int64_t(sizes_.descs) - int64_t(queued_));
      return true;
    }
    default: break;
  }
  if (q >= sizes_.queues) return false;
  if (addr == JF_SHP_REG_QSENT) {
    low = high = queues_[q].sent;
    return true;
  }
  if (addr == JF_SHP_REG_QDROPPED) {
    low = high = queues_[q].dropped;
    return true;
  }
  return false;
}

std::set<uint32_t> Model::read_values(uint32_t addr, uint32_t q, uint64_t x) const {
  std::set<uint32_t> values;
  switch (addr) {
    case JF_SHP_REG_ID: values.insert(JF_SHP_ID_VALUE); break;
    case JF_SHP_REG_STATUS:
      values.insert(JF_SHP_STATUS_INIT_DONE);
      if (!flushing_.empty()) {
        values.insert(JF_SHP_STATUS_INIT_DONE | JF_SHP_STATUS_FLUSHING);
        if (flushing_.size() >= FLUSH_SLOTS)
          values.insert(JF_SHP_STATUS_INIT_DONE | JF_SHP_STATUS_FLUSHING |
                        JF_SHP_STATUS_FLUSH_FULL);
      }
      break;
    case JF_SHP_REG_CONTROL:
      for (uint32_t v : pause_.values(x)) values.insert(v);
      break;
    case JF_SHP_REG_QUEUE_COUNT:
      for (uint32_t v : queue_count_.values(x)) {
        values.insert(std::min(v, sizes_.queues));
        values.insert(std::min(v, 4096u));
      }
      break;
    case JF_SHP_REG_FLUSH_STATUS:
      if (flushing_.empty()) values.insert(0);
      break;
    default: break;
  }
  if (q >= sizes_.queues) return values;
  const QueueState &qs = queues_[q];
  switch (addr) {
    case JF_SHP_REG_QCTRL: {
      values.insert(qctrl_value(q));
      if (qs.flushing) {
        QueueFlags ended = after_flush(QueueFlags{qs.enabled, qs.pending, qs.flushing, qs.cap});
        values.insert((ended.enabled ? JF_SHP_QCTRL_ENABLE : 0) |
                      (ended.pending ? JF_SHP_QCTRL_PENDING : 0));
      }
      break;
    }
    case JF_SHP_REG_QGAP:
      for (uint32_t v : qs.gap.values(x)) values.insert(v);
      break;
    case JF_SHP_REG_QTAU:
      for (uint32_t v : qs.tau.values(x)) values.insert(v);
      break;
    case JF_SHP_REG_QCAP:
      values.insert(qs.cap);
      break;
    case JF_SHP_REG_QDEPTH: values.insert(uint32_t(qs.fifo.size())); break;
    default: break;
  }
  return values;
}

void Model::track_reads(uint64_t x, bool before_events) {
  if (!before_events) {
    Level level;
    read_interval(JF_SHP_REG_FREE_COUNT, 0, level.free_low, level.free_high);
    read_interval(JF_SHP_REG_LIST_COUNT, 0, level.list_low, level.list_high);
    levels_.push_back(level);
    if (levels_.size() > LEVEL_SLACK) levels_.pop_front();
  }
  for (RegOp &op : ops_) {
    if (op.write || op.checked || op.start > x) continue;
    uint64_t close = op.end == UINT64_MAX ? UINT64_MAX : op.end + (op.level ? LEVEL_SLACK : 0);
    if (!op.loose && x <= close) {
      if (op.interval) {
        uint64_t low, high;
        read_interval(op.addr, op.queue, low, high);
        if (before_events && x == op.start) {
          op.low = low;
          for (const Level &l : levels_)
            if (op.level) {
              bool free = op.addr == JF_SHP_REG_FREE_COUNT;
              op.low    = std::min(op.low, free ? l.free_low : l.list_low);
              op.high   = std::max(op.high, free ? l.free_high : l.list_high);
            }
        }
        op.high = std::max(op.high, high);
        if (op.level) op.low = std::min(op.low, low);
      } else {
        for (uint32_t v : read_values(op.addr, op.queue, x)) op.values.insert(v);
      }
    }
    if (before_events || !op.answered || close > x) continue;
    op.checked = true;
    if (op.loose || (!op.interval && op.values.empty())) continue;
    bool ok = op.interval ? (op.rdata >= op.low && op.rdata <= op.high)
                          : op.values.count(op.rdata) > 0;
    note("read_checked");
    if (ok) {
      observe_flush_end(op);
      continue;
    }
    if (op.interval)
      fail("read of offset %03x (QSEL %u) in cycles %llu to %llu returned %u, expected %llu to "
           "%llu",
           op.addr, op.queue, (unsigned long long)op.start, (unsigned long long)op.end, op.rdata,
           (unsigned long long)op.low, (unsigned long long)op.high);
    else
      fail("read of offset %03x (QSEL %u) in cycles %llu to %llu returned %08x, expected %08x%s",
           op.addr, op.queue, (unsigned long long)op.start, (unsigned long long)op.end, op.rdata,
           *op.values.begin(), op.values.size() > 1 ? " or another allowed value" : "");
  }
  while (!before_events && !ops_.empty()) {
    const RegOp &op = ops_.front();
    bool finished   = op.write ? (op.end <= x && (op.kind != OP_QSLOT || op.applied)) : op.checked;
    if (!finished) break;
    ops_.pop_front();
  }
}

}  // namespace jf_shp
