// ============================================================================
// jf_tree_model.h : ideal PIFO with two-cycle visibility
// ============================================================================

#ifndef JF_TREE_MODEL_H
#define JF_TREE_MODEL_H

#include <cstdint>
#include <set>
#include <unordered_map>
#include <utility>

// ============================================================================
// Sizes and entry layout
// ============================================================================

// clang-format off
#if defined(JF_CFG_SMALL) && defined(JF_CFG_SMALL_DEEP)
constexpr const char *kBuildName   = "small4";
constexpr int         kQueueBits   = 3;
constexpr int         kIndexBits   = 5;
constexpr int         kCapacity    = 30;
#elif defined(JF_CFG_SMALL)
constexpr const char *kBuildName   = "small";
constexpr int         kQueueBits   = 3;
constexpr int         kIndexBits   = 5;
constexpr int         kCapacity    = 14;
#else
constexpr const char *kBuildName   = "full";
constexpr int         kQueueBits   = 14;
constexpr int         kIndexBits   = 15;
constexpr int         kCapacity    = 21844;
#endif
constexpr int         kGenBits     = 2;
constexpr int         kKeyBits     = 16;
constexpr int         kIndexLsb    = 0;
constexpr int         kGenLsb      = kIndexBits;
constexpr int         kQueueLsb    = kIndexBits + kGenBits;
constexpr int         kKeyLsb      = kQueueLsb + kQueueBits;
constexpr int         kEntryBits   = kKeyLsb + kKeyBits;

constexpr int         kOpNone      = 0;
constexpr int         kOpPush      = 1;
constexpr int         kOpPop       = 2;
constexpr int         kOpReplace   = 3;

constexpr int         kClampNone   = 0;
constexpr int         kClampLow    = 1;
constexpr int         kClampHigh   = 2;

constexpr int64_t     kWindowSpan  = 32767;
constexpr int64_t     kSpSpan      = 4095;
constexpr int         kRoundBits   = 13;
constexpr int         kClassShift  = 40;
// clang-format on

inline uint64_t field_mask(int bits) { return (uint64_t{1} << bits) - 1; }

struct TreeEntry {
  uint16_t key   = 0;
  uint32_t queue = 0;
  uint32_t gen   = 0;
  uint32_t index = 0;

  // Unwrapped key used for ordering: the wide key, or class * 2^40 plus the
  // wide round under SP. Live entries stay inside one window, so this order
  // equals the modular order of the 16-bit keys.
  int64_t order = 0;

  uint64_t cycle = 0;

  uint64_t bits() const {
    return (uint64_t{key} << kKeyLsb) | (uint64_t{queue} << kQueueLsb) |
           (uint64_t{gen} << kGenLsb) | (uint64_t{index} << kIndexLsb);
  }
};

inline uint32_t entry_index(uint64_t bits) {
  return static_cast<uint32_t>((bits >> kIndexLsb) & field_mask(kIndexBits));
}

inline uint16_t entry_key(uint64_t bits) {
  return static_cast<uint16_t>((bits >> kKeyLsb) & field_mask(kKeyBits));
}

// ============================================================================
// Key comparison
// ============================================================================

// Negative when a is smaller, zero when equal, positive when larger.
inline int compare_keys(uint16_t a, uint16_t b, bool sp_mode) {
  if (sp_mode) {
    const int class_a = a >> kRoundBits;
    const int class_b = b >> kRoundBits;
    if (class_a != class_b) return class_a < class_b ? -1 : 1;
    int diff = (a - b) & 0x1FFF;
    if (diff & 0x1000) diff -= 0x2000;
    return diff;
  }
  return static_cast<int16_t>(static_cast<uint16_t>(a - b));
}

// ============================================================================
// Ideal PIFO
// ============================================================================

class IdealPifo {
 public:
  void clear() {
    order_.clear();
    entries_.clear();
  }

  size_t size() const { return entries_.size(); }
  bool empty() const { return entries_.empty(); }
  bool contains(uint32_t index) const { return entries_.count(index) != 0; }
  const TreeEntry &lookup(uint32_t index) const { return entries_.at(index); }

  void insert(const TreeEntry &entry) {
    entries_[entry.index] = entry;
    order_.insert({entry.order, entry.index});
  }

  void remove(uint32_t index) {
    const auto found = entries_.find(index);
    order_.erase({found->second.order, index});
    entries_.erase(found);
  }

  // Young during the cycle after its insertion, visible from the next one
  static bool young(const TreeEntry &entry, uint64_t cycle) { return entry.cycle + 1 == cycle; }
  static bool visible(const TreeEntry &entry, uint64_t cycle) { return entry.cycle + 2 <= cycle; }

  const TreeEntry *nth(size_t rank) const {
    auto it = order_.begin();
    for (size_t i = 0; i < rank && it != order_.end(); i++) ++it;
    return it == order_.end() ? nullptr : &entries_.at(it->second);
  }

  const TreeEntry *first() const { return nth(0); }
  const TreeEntry *second() const { return nth(1); }

  // At most one entry is young, so the smallest visible one is among the
  // first two.
  const TreeEntry *min_visible(uint64_t cycle) const {
    const TreeEntry *head = first();
    if (head == nullptr || !young(*head, cycle)) return head;
    return second();
  }

  int64_t min_order() const { return order_.begin()->first; }
  int64_t max_order() const { return order_.rbegin()->first; }

  // Order range of one SP class, false when the class holds no entry
  bool class_range(int klass, int64_t &low, int64_t &high) const {
    const int64_t start = int64_t{klass} << kClassShift;
    const int64_t end   = int64_t{klass + 1} << kClassShift;
    auto lower          = order_.lower_bound({start, 0});
    if (lower == order_.end() || lower->first >= end) return false;
    auto upper = order_.lower_bound({end, 0});
    --upper;
    low  = lower->first - start;
    high = upper->first - start;
    return true;
  }

 private:
  std::set<std::pair<int64_t, uint32_t>> order_;
  std::unordered_map<uint32_t, TreeEntry> entries_;
};

#endif
