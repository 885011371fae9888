// ============================================================================
// jf_qm_model.h : queue manager reference model at commit and pop level
// ============================================================================

#ifndef JF_QM_MODEL_H
#define JF_QM_MODEL_H

#include <cstdint>
#include <deque>
#include <vector>

namespace qm {

// ============================================================================
// Codes
// ============================================================================

enum Status : int { kAccept = 0, kQueueFull = 1, kStoreFull = 2, kBadQueue = 3, kDisabled = 4 };
enum Field : int { kCtrl = 0, kCost = 1, kBudget = 2, kCap = 3, kDepth = 4, kRecheck = 7 };
enum OpStatus : int { kOk = 0, kPending = 1, kRefused = 2 };

// Whether the free-entry count decides a STORE_FULL, given the allocation bound
enum StoreView : int { kStoreHasEntry, kStoreEmpty, kStoreEither };

// ============================================================================
// Descriptors and queues
// ============================================================================

struct Desc {
  uint64_t id     = 0;
  uint16_t handle = 0;
  uint16_t length = 0;
  uint16_t units  = 0;
  uint32_t wkey   = 0;
  int32_t index   = -1;  // store entry, learned from the design's outputs
};

struct Queue {
  // Configuration
  bool enable   = true;
  bool request  = false;
  bool flushing = false;
  int klass     = 0;
  uint16_t cost = 1, budget = 0, cap = 0xFFFF;

  // Descriptors in arrival order
  std::deque<Desc> fifo;

  // Counts as the tables hold them, modular
  uint16_t enq_count = 0, deq_count = 0;
  uint32_t enq_units = 0, deq_units = 0;
  int gen     = 0;
  int dropped  = 0;            // a bit per generation, toggled by each stale drop
  int stale[4] = {0, 0, 0, 0};  // stale entries of each generation in the tree
};

inline uint16_t units_of(uint16_t length) { return static_cast<uint16_t>((length + 63) >> 6); }

// ============================================================================
// Slots
// ============================================================================

struct Beat {
  uint64_t id    = 0;
  uint32_t queue = 0;  // 14-bit queue field
  uint16_t length = 0, handle = 0, hrank = 0;
  bool reserved = false;
};

struct Op {
  int queue     = 0;
  bool write    = false;
  int field     = kCtrl;
  uint32_t data = 0;
};

struct BeatResult {
  int status       = kAccept;  // status when the store has an entry
  bool needs_entry = false;    // the status depends on a free entry
  bool real        = true;     // queue addresses one of the block's queues
  bool head_pre    = false;
  int32_t tail     = -1;  // entry the beat links behind
};

struct OpResult {
  int status      = kOk;
  uint32_t rdata  = 0;
  bool disable    = false;
  bool flush      = false;
  uint16_t count  = 0;
  bool enq_change = false;
  uint64_t enq    = 0;  // {gen, units, count} after the commit
};

struct PopResult {
  bool stale = false;
  int gen    = 0;
  bool last  = false;
  Desc head;
  Desc next;
  uint64_t deq = 0;  // {dropped, units, count} after the pop
};

// ============================================================================
// Model
// ============================================================================

// Each cycle: evaluate the commit and the pop of the cycle on the state at its
// start, apply the pop, then apply the commit. A pop decided in the commit
// cycle of a disable of its queue is stale.
class Model {
 public:
  Model(int queues, int stale_limit) : queues_(queues), stale_limit_(stale_limit) { reset(); }

  void reset() {
    q_.assign(queues_, Queue());
    stale_total_ = 0;
    queued_      = 0;
    queue_count_ = queues_;
    drain_       = false;
  }

  void set_queue_count(int count) { queue_count_ = count; }
  void set_drain(bool drain) { drain_ = drain; }
  int queue_count() const { return queue_count_; }
  bool drain() const { return drain_; }
  int queues() const { return queues_; }
  Queue &queue(int index) { return q_[index]; }
  const Queue &queue(int index) const { return q_[index]; }
  int queued() const { return queued_; }
  int stale_total() const { return stale_total_; }

  uint64_t enq_word(int index) const {
    const Queue &x = q_[index];
    return (static_cast<uint64_t>(x.gen & 3) << 40) | (static_cast<uint64_t>(x.enq_units & 0xFFFFFF) << 16) |
           x.enq_count;
  }

  uint64_t deq_word(int index) const {
    const Queue &x = q_[index];
    return (static_cast<uint64_t>(x.dropped & 15) << 40) | (static_cast<uint64_t>(x.deq_units & 0xFFFFFF) << 16) |
           x.deq_count;
  }

  // Checks in the order of the specification
  BeatResult evaluate_beat(const Beat &b) const {
    BeatResult r;
    r.real = b.queue < static_cast<uint32_t>(queues_);
    if (b.reserved || !r.real || b.queue >= static_cast<uint32_t>(queue_count_)) {
      r.status = kBadQueue;
      return r;
    }
    const Queue &x = q_[b.queue];
    r.head_pre     = x.fifo.empty();
    r.tail         = r.head_pre ? -1 : x.fifo.back().index;
    if (!x.enable || drain_) {
      r.status = kDisabled;
    } else if (x.fifo.size() >= x.cap) {
      r.status = kQueueFull;
    } else {
      r.status      = kAccept;
      r.needs_entry = true;
    }
    return r;
  }

  // Returns true when the beat is a head arrival after the pops of this cycle
  bool apply_beat(const Beat &b, const Desc &d) {
    Queue &x    = q_[b.queue];
    bool push   = x.fifo.empty();
    x.fifo.push_back(d);
    x.enq_count = static_cast<uint16_t>(x.enq_count + 1);
    x.enq_units = (x.enq_units + d.units) & 0xFFFFFF;
    queued_++;
    return push;
  }

  OpResult evaluate_op(const Op &op) const {
    OpResult r;
    const Queue &x = q_[op.queue];
    Queue after    = x;
    int status     = kOk;
    if (op.write) {
      switch (op.field) {
        case kCtrl: {
          after.klass = (op.data >> 8) & 7;
          bool bit    = op.data & 1;
          if (x.enable && !bit) {
            r.disable     = true;
            r.count       = static_cast<uint16_t>(x.fifo.size());
            r.flush       = !x.fifo.empty();
            after.enable  = false;
            after.request = false;
            if (r.flush) {
              after.gen       = (x.gen + 1) & 3;
              after.stale[x.gen]++;
              after.flushing  = true;
              after.enq_count = x.deq_count;
              after.enq_units = x.deq_units;
              r.enq_change    = true;
            }
          } else if (!x.enable && !bit) {
            after.request = false;
          } else if (!x.enable && bit) {
            if (x.flushing) {
              after.request = true;
              status        = kPending;
            } else if (!can_enable(x)) {
              status = kRefused;
            } else {
              after.enable = true;
            }
          }
          break;
        }
        case kCost: after.cost = op.data & 0xFFFF; break;
        case kBudget: after.budget = op.data & 0xFFFF; break;
        case kCap: after.cap = op.data & 0xFFFF; break;
        default: break;
      }
    }
    r.status = status;
    r.rdata  = view(after, op.field, x);
    r.enq    = (static_cast<uint64_t>(after.gen & 3) << 40) |
            (static_cast<uint64_t>(after.enq_units & 0xFFFFFF) << 16) | after.enq_count;
    return r;
  }

  // Returns the flushed descriptors of a disable, oldest first
  std::deque<Desc> apply_op(const Op &op, const OpResult &r) {
    Queue &x = q_[op.queue];
    std::deque<Desc> flushed;
    if (!op.write) return flushed;
    switch (op.field) {
      case kCtrl: {
        x.klass  = (op.data >> 8) & 7;
        bool bit = op.data & 1;
        if (r.disable) {
          x.enable  = false;
          x.request = false;
          if (r.flush) {
            flushed.swap(x.fifo);
            queued_ -= static_cast<int>(flushed.size());
            x.stale[x.gen]++;
            x.gen       = (x.gen + 1) & 3;
            x.flushing  = true;
            x.enq_count = x.deq_count;
            x.enq_units = x.deq_units;
            stale_total_++;
          }
        } else if (!x.enable && !bit) {
          x.request = false;
        } else if (!x.enable && bit) {
          if (x.flushing) {
            x.request = true;
          } else if (r.status == kOk) {
            x.enable = true;
          }
        }
        break;
      }
      case kCost: x.cost = op.data & 0xFFFF; break;
      case kBudget: x.budget = op.data & 0xFFFF; break;
      case kCap: x.cap = op.data & 0xFFFF; break;
      default: break;
    }
    return flushed;
  }

  // Recheck at the end of a walk
  OpResult evaluate_recheck(int queue) const {
    OpResult r;
    const Queue &x = q_[queue];
    Queue after    = x;
    after.flushing = false;
    after.request  = false;
    if (x.request) {
      if (can_enable(x)) {
        after.enable = true;
      } else {
        r.status = kRefused;
      }
    }
    r.rdata = view(after, kCtrl, x);
    return r;
  }

  void apply_recheck(int queue, const OpResult &r) {
    Queue &x = q_[queue];
    if (x.request && r.status == kOk) x.enable = true;
    x.request  = false;
    x.flushing = false;
  }

  // Pop of an entry of generation gen; disable_now when a disable of the
  // queue commits in the same cycle
  PopResult evaluate_pop(int queue, int gen, bool disable_now) const {
    PopResult r;
    const Queue &x = q_[queue];
    r.stale        = (gen != x.gen) || disable_now;
    r.gen          = gen;
    Queue after    = x;
    if (r.stale) {
      after.dropped = x.dropped ^ (1 << gen);
    } else if (!x.fifo.empty()) {
      r.head = x.fifo.front();
      r.last = x.fifo.size() == 1;
      if (!r.last) r.next = x.fifo[1];
      after.deq_count = static_cast<uint16_t>(x.deq_count + 1);
      after.deq_units = (x.deq_units + r.head.units) & 0xFFFFFF;
    }
    r.deq = (static_cast<uint64_t>(after.dropped & 15) << 40) |
            (static_cast<uint64_t>(after.deq_units & 0xFFFFFF) << 16) | after.deq_count;
    return r;
  }

  uint64_t apply_pop(int queue, const PopResult &r) {
    Queue &x = q_[queue];
    if (r.stale) {
      x.stale[r.gen]--;
      stale_total_--;
      x.dropped = x.dropped ^ (1 << r.gen);
    } else {
      x.fifo.pop_front();
      x.deq_count = static_cast<uint16_t>(x.deq_count + 1);
      x.deq_units = (x.deq_units + r.head.units) & 0xFFFFFF;
      queued_--;
    }
    return deq_word(queue);
  }

  bool live_ok(int queue) const { return !q_[queue].fifo.empty(); }

 private:
  // The generation that the next disable moves to must hold no stale entry
  bool can_enable(const Queue &x) const { return x.stale[(x.gen + 1) & 3] == 0 && stale_total_ < stale_limit_; }

  static int stale_generations(const Queue &x) {
    int n = 0;
    for (int g = 0; g < 4; ++g) n += x.stale[g] > 0 ? 1 : 0;
    return n;
  }

  // Register value after the operation; QDEPTH counts the pops before the commit
  static uint32_t view(const Queue &a, int field, const Queue &before) {
    switch (field) {
      case kCtrl:
      case kRecheck:
        return (static_cast<uint32_t>(a.klass) << 8) | (static_cast<uint32_t>(stale_generations(a) & 3) << 4) |
               (a.flushing ? 4u : 0u) | (a.request ? 2u : 0u) | (a.enable ? 1u : 0u);
      case kCost: return a.cost;
      case kBudget: return a.budget;
      case kCap: return a.cap;
      case kDepth: return static_cast<uint32_t>(before.fifo.size());
      default: return 0;
    }
  }

  int queues_;
  int stale_limit_;
  std::vector<Queue> q_;
  int stale_total_ = 0;
  int queued_      = 0;
  int queue_count_ = 0;
  bool drain_      = false;
};

}  // namespace qm

#endif
