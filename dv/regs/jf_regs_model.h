// ============================================================================
// jf_regs_model.h : reference model of the register map
// ============================================================================

#ifndef JF_REGS_MODEL_H
#define JF_REGS_MODEL_H

#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "jf_pifo_regs.h"

namespace jf_regs_model {

// ============================================================================
// Build sizes
// ============================================================================

#ifdef JF_CFG_SMALL
constexpr uint32_t kQueues = 8;
constexpr uint32_t kDescriptors = 32;
constexpr uint32_t kQueueBits = 3;
constexpr uint32_t kIndexBits = 5;
#else
constexpr uint32_t kQueues = JF_PIFO_QUEUES;
constexpr uint32_t kDescriptors = JF_PIFO_DESCRIPTORS;
constexpr uint32_t kQueueBits = 14;
constexpr uint32_t kIndexBits = 15;
#endif
constexpr uint32_t kEntryKeyLsb = kIndexBits + 2 + kQueueBits;

constexpr uint64_t kForever = UINT64_MAX;

// ============================================================================
// Value history of one register field
// ============================================================================

// A field holds each value over an interval of cycles. An event presented at
// a port in cycle p is held from cycle p + 1. A register write may take
// effect anywhere between the handshake that completes it and its write
// response, so while it is open the old and the new value overlap.
class History {
 public:
  void reset(uint64_t cycle, uint32_t value) {
    items_.clear();
    items_.push_back({cycle, kForever, value});
    open_ = false;
    open_changed_ = false;
  }

  uint32_t current() const { return items_.back().value; }
  bool is_open() const { return open_; }

  // Change that is certain from this cycle on
  bool set(uint64_t cycle, uint32_t value) {
    if (open_) return false;
    if (value == current()) return true;
    if (items_.back().from >= cycle) {
      items_.back().value = value;
      return true;
    }
    items_.back().until = cycle - 1;
    items_.push_back({cycle, kForever, value});
    return true;
  }

  // Change that may be seen from `cycle` until close() fixes the old value's end
  bool open(uint64_t cycle, uint32_t value) {
    if (open_) return false;
    open_ = true;
    open_changed_ = value != current();
    if (open_changed_) items_.push_back({cycle, kForever, value});
    return true;
  }

  void close(uint64_t cycle) {
    if (open_ && open_changed_) items_[items_.size() - 2].until = cycle;
    open_ = false;
    open_changed_ = false;
  }

  // True when the field held `value` in some cycle of [first, last]
  bool held(uint64_t first, uint64_t last, uint32_t value) const {
    for (const Item& item : items_) {
      if (item.from <= last && item.until >= first && item.value == value) return true;
    }
    return false;
  }

  // Every value held in some cycle of [first, last]
  std::vector<uint32_t> values(uint64_t first, uint64_t last) const {
    std::vector<uint32_t> out;
    for (const Item& item : items_) {
      if (item.from <= last && item.until >= first) out.push_back(item.value);
    }
    return out;
  }

  void prune(uint64_t before) {
    while (items_.size() > 1 && items_.front().until < before && !(open_ && items_.size() <= 2)) {
      items_.pop_front();
    }
  }

 private:
  struct Item {
    uint64_t from;
    uint64_t until;
    uint32_t value;
  };
  std::deque<Item> items_;
  bool open_ = false;
  bool open_changed_ = false;
};

// ============================================================================
// Register map
// ============================================================================

enum Counter {
  kCntAccepted,
  kCntQfull,
  kCntSfull,
  kCntBadq,
  kCntDisabled,
  kCntPops,
  kCntStale,
  kCntClamps,
  kCntFlushed,
  kCounters
};

inline bool is_queue_reg(uint32_t addr) {
  return addr >= JF_PIFO_REG_QCTRL && addr <= JF_PIFO_REG_QPOPS && (addr & 3u) == 0;
}

// Registers reached through a slot of the enqueue pipeline
inline bool is_qop_reg(uint32_t addr) {
  return addr >= JF_PIFO_REG_QCTRL && addr <= JF_PIFO_REG_QDEPTH && (addr & 3u) == 0;
}

inline bool is_qop_writable(uint32_t addr) {
  return is_qop_reg(addr) && addr != JF_PIFO_REG_QDEPTH;
}

// Operation field codes of the queue manager port
constexpr uint32_t kFieldCtrl = 0;
constexpr uint32_t kFieldCost = 1;
constexpr uint32_t kFieldBudget = 2;
constexpr uint32_t kFieldCap = 3;
constexpr uint32_t kFieldDepth = 4;
constexpr uint32_t kFieldRecheck = 7;

inline uint32_t qop_field(uint32_t addr) {
  switch (addr) {
    case JF_PIFO_REG_QCOST:
      return kFieldCost;
    case JF_PIFO_REG_QBUDGET:
      return kFieldBudget;
    case JF_PIFO_REG_QCAP:
      return kFieldCap;
    case JF_PIFO_REG_QDEPTH:
      return kFieldDepth;
    default:
      return kFieldCtrl;
  }
}

inline bool is_counter_reg(uint32_t addr) {
  return addr >= JF_PIFO_REG_CNT_ACCEPTED && addr <= JF_PIFO_REG_CNT_FLUSHED && (addr & 3u) == 0;
}

inline bool is_global_reg(uint32_t addr) {
  if ((addr & 3u) != 0) return false;
  if (addr <= JF_PIFO_REG_TREE_COUNT) return true;
  return is_counter_reg(addr) || addr == JF_PIFO_REG_QSEL;
}

inline bool is_global_writable(uint32_t addr) {
  switch (addr) {
    case JF_PIFO_REG_CONTROL:
    case JF_PIFO_REG_POLICY:
    case JF_PIFO_REG_QUEUE_COUNT:
    case JF_PIFO_REG_CREDIT_LIMIT:
    case JF_PIFO_REG_WFQ_SHIFT:
    case JF_PIFO_REG_ERROR:
    case JF_PIFO_REG_QSEL:
      return true;
    default:
      return false;
  }
}

inline bool is_mapped(uint32_t addr) { return is_global_reg(addr) || is_queue_reg(addr); }

struct Model {
  // Written through the bus
  History drain;
  History policy;
  History queue_count;
  History credit_limit;
  History wfq_shift;
  History qsel;
  History error_policy;
  History error_enable;

  // Sampled from the other units
  History init_done;
  History drained;
  History free_count;
  History tree_count;
  History credit_bal;
  History window_base;

  History counter[kCounters];
  std::vector<History> queue_drops;
  std::vector<History> queue_pops;

  void reset(uint64_t cycle) {
    drain.reset(cycle, JF_PIFO_RESET_CONTROL);
    policy.reset(cycle, JF_PIFO_RESET_POLICY);
    queue_count.reset(cycle, kQueues < JF_PIFO_RESET_QUEUE_COUNT ? kQueues
                                                                  : JF_PIFO_RESET_QUEUE_COUNT);
    credit_limit.reset(cycle, JF_PIFO_RESET_CREDIT_LIMIT);
    wfq_shift.reset(cycle, JF_PIFO_RESET_WFQ_SHIFT);
    qsel.reset(cycle, JF_PIFO_RESET_QSEL);
    error_policy.reset(cycle, 0);
    error_enable.reset(cycle, 0);
    init_done.reset(cycle, 0);
    drained.reset(cycle, 0);
    free_count.reset(cycle, kDescriptors);
    tree_count.reset(cycle, JF_PIFO_RESET_TREE_COUNT);
    credit_bal.reset(cycle, JF_PIFO_RESET_CREDIT_BAL);
    window_base.reset(cycle, JF_PIFO_RESET_WINDOW_BASE);
    for (History& item : counter) item.reset(cycle, 0);
    queue_drops.assign(kQueues, History());
    queue_pops.assign(kQueues, History());
    for (uint32_t queue = 0; queue < kQueues; ++queue) {
      queue_drops[queue].reset(cycle, JF_PIFO_RESET_QDROPS);
      queue_pops[queue].reset(cycle, JF_PIFO_RESET_QPOPS);
    }
  }

  void count(Counter which, uint64_t event_cycle, uint32_t amount) {
    History& item = counter[which];
    item.set(event_cycle + 1, item.current() + amount);
  }

  void count_queue(std::vector<History>& table, uint32_t queue, uint64_t event_cycle,
                   uint32_t amount) {
    History& item = table[queue];
    item.set(event_cycle + 1, item.current() + amount);
    item.prune(event_cycle > 4096 ? event_cycle - 4096 : 0);
  }

  void prune(uint64_t now) {
    const uint64_t before = now > 4096 ? now - 4096 : 0;
    History* all[] = {&drain,      &policy,     &queue_count,  &credit_limit, &wfq_shift,
                      &qsel,       &error_policy, &error_enable, &init_done,  &drained,
                      &free_count, &tree_count, &credit_bal,   &window_base};
    for (History* item : all) item->prune(before);
    for (History& item : counter) item.prune(before);
  }

  // Applies the effect of a global write that starts in `cycle`. Returns the
  // register's response and whether POLICY was refused.
  uint32_t write(uint32_t addr, uint32_t data, uint32_t strobes, uint64_t cycle,
                 bool* policy_refused) {
    *policy_refused = false;
    if (strobes != 0xFu || !is_mapped(addr)) return JF_PIFO_RESP_SLVERR;
    if (is_queue_reg(addr) && qsel.current() >= kQueues) return JF_PIFO_RESP_SLVERR;
    switch (addr) {
      case JF_PIFO_REG_CONTROL:
        drain.open(cycle, data & JF_PIFO_CONTROL_DRAIN);
        break;
      case JF_PIFO_REG_POLICY: {
        const uint32_t value = (data & JF_PIFO_POLICY_MASK) >> JF_PIFO_POLICY_SHIFT;
        if (drained.current() != 0 && value <= JF_PIFO_POLICY_SRPT) {
          policy.open(cycle, value);
        } else {
          *policy_refused = true;
          error_policy.open(cycle, 1);
        }
        break;
      }
      case JF_PIFO_REG_QUEUE_COUNT: {
        uint32_t value = (data & JF_PIFO_QUEUE_COUNT_MASK) >> JF_PIFO_QUEUE_COUNT_SHIFT;
        if (value > kQueues) value = kQueues;
        queue_count.open(cycle, value);
        break;
      }
      case JF_PIFO_REG_CREDIT_LIMIT:
        credit_limit.open(cycle, (data & JF_PIFO_CREDIT_MASK) >> JF_PIFO_CREDIT_SHIFT);
        break;
      case JF_PIFO_REG_WFQ_SHIFT:
        wfq_shift.open(cycle, (data & JF_PIFO_WFQ_SHIFT_MASK) >> JF_PIFO_WFQ_SHIFT_SHIFT);
        break;
      case JF_PIFO_REG_ERROR:
        if (data & JF_PIFO_ERROR_POLICY) error_policy.open(cycle, 0);
        if (data & JF_PIFO_ERROR_ENABLE) error_enable.open(cycle, 0);
        break;
      case JF_PIFO_REG_QSEL:
        qsel.open(cycle, data);
        break;
      default:
        break;
    }
    return JF_PIFO_RESP_OKAY;
  }

  // Ends every write window at the write response
  void write_done(uint64_t cycle) {
    History* writable[] = {&drain,     &policy, &queue_count,  &credit_limit,
                           &wfq_shift, &qsel,   &error_policy, &error_enable};
    for (History* item : writable) item->close(cycle);
  }

  // Queues that QSEL may have named during [first, last]
  std::vector<uint32_t> selected(uint64_t first, uint64_t last) const {
    return qsel.values(first, last);
  }

  // Checks a global register read against every value its fields held in
  // [first, last]. Returns an empty string when the data is possible.
  std::string check_global(uint32_t addr, uint64_t first, uint64_t last, uint32_t data) const {
    struct Field {
      const History* history;
      uint32_t lsb;
      uint32_t width;
    };
    std::vector<Field> fields;
    switch (addr) {
      case JF_PIFO_REG_ID:
        return data == JF_PIFO_ID_VALUE ? "" : "ID value";
      case JF_PIFO_REG_STATUS:
        fields = {{&init_done, 0, 1}, {&drained, 1, 1}, {&drain, 2, 1}};
        break;
      case JF_PIFO_REG_CONTROL:
        fields = {{&drain, 0, 1}};
        break;
      case JF_PIFO_REG_POLICY:
        fields = {{&policy, 0, 3}};
        break;
      case JF_PIFO_REG_QUEUE_COUNT:
        fields = {{&queue_count, 0, 15}};
        break;
      case JF_PIFO_REG_CREDIT_LIMIT:
        fields = {{&credit_limit, 0, 20}};
        break;
      case JF_PIFO_REG_CREDIT_BAL:
        fields = {{&credit_bal, 0, 20}};
        break;
      case JF_PIFO_REG_WFQ_SHIFT:
        fields = {{&wfq_shift, 0, 4}};
        break;
      case JF_PIFO_REG_WINDOW_BASE:
        fields = {{&window_base, 0, 17}};
        break;
      case JF_PIFO_REG_ERROR:
        fields = {{&error_policy, 0, 1}, {&error_enable, 1, 1}};
        break;
      case JF_PIFO_REG_FREE_COUNT:
        fields = {{&free_count, 0, 32}};
        break;
      case JF_PIFO_REG_TREE_COUNT:
        fields = {{&tree_count, 0, 32}};
        break;
      case JF_PIFO_REG_QSEL:
        fields = {{&qsel, 0, 32}};
        break;
      default:
        if (is_counter_reg(addr)) {
          fields = {{&counter[(addr - JF_PIFO_REG_CNT_ACCEPTED) >> 2], 0, 32}};
          break;
        }
        return "not a global register";
    }
    uint32_t covered = 0;
    for (const Field& field : fields) {
      const uint32_t mask = field.width == 32 ? 0xFFFFFFFFu : ((1u << field.width) - 1u);
      covered |= mask << field.lsb;
      const uint32_t value = (data >> field.lsb) & mask;
      if (!field.history->held(first, last, value)) {
        char text[96];
        std::snprintf(text, sizeof text, "field at bit %u read %u, never held", field.lsb, value);
        return text;
      }
    }
    if ((data & ~covered) != 0) return "reserved bits set";
    return "";
  }
};

}  // namespace jf_regs_model

#endif  // JF_REGS_MODEL_H
