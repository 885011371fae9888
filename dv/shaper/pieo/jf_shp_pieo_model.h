// ============================================================================
// jf_shp_pieo_model.h : PIEO list model with op timing
// ============================================================================

#ifndef JF_SHP_PIEO_MODEL_H
#define JF_SHP_PIEO_MODEL_H

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

// ============================================================================
// Sizes and entry layout
// ============================================================================

// clang-format off
#ifdef JF_SHP_CFG_SMALL
constexpr const char *kBuildName    = "small";
constexpr int         kQueueBits    = 3;
constexpr int         kIndexBits    = 5;
constexpr int         kRows         = 4;
constexpr int         kRowEntries   = 4;
constexpr int         kCapacity     = 8;
#else
constexpr const char *kBuildName    = "full";
constexpr int         kQueueBits    = 12;
constexpr int         kIndexBits    = 14;
constexpr int         kRows         = 128;
constexpr int         kRowEntries   = 64;
constexpr int         kCapacity     = 4096;
#endif
constexpr int         kGenBits      = 2;
constexpr int         kRankBits     = 16;
constexpr int         kTimeBits     = 32;
constexpr int         kFlushSlots   = 8;

constexpr int         kQueueLsb     = 0;
constexpr int         kGenLsb       = kQueueLsb + kQueueBits;
constexpr int         kRankLsb      = kGenLsb + kGenBits;
constexpr int         kEligLsb      = kRankLsb + kRankBits;
constexpr int         kIndexLsb     = kEligLsb + kTimeBits;
constexpr int         kEntryBits    = kIndexLsb + kIndexBits;

constexpr int         kOpNone       = 0;
constexpr int         kOpInsert     = 1;
constexpr int         kOpExtract    = 2;
constexpr int         kOpScrub      = 3;

// Op pipeline, in cycles after the select (S0)
constexpr int         kOpInterval   = 4;
constexpr int         kWarnStage    = 2;
constexpr int         kResultStage  = 4;
constexpr int         kLandStage    = 6;
constexpr int         kLagCycles    = 7;

constexpr uint32_t    kHalfRange    = 1u << 31;
constexpr uint32_t    kLagLimit     = 1u << 29;
// clang-format on

using EntryBits = unsigned __int128;

inline uint32_t field(EntryBits bits, int lsb, int width) {
  return static_cast<uint32_t>((bits >> lsb) & ((EntryBits{1} << width) - 1));
}

// ============================================================================
// Time compares
// ============================================================================

inline bool not_after(uint32_t a, uint32_t b) { return static_cast<uint32_t>(b - a) < kHalfRange; }

inline bool lags(uint32_t elig, uint32_t time) {
  const uint32_t behind = time - elig;
  return behind < kHalfRange && behind >= kLagLimit;
}

// ============================================================================
// Entries and flush slots
// ============================================================================

struct PieoEntry {
  uint32_t queue = 0;
  uint32_t gen   = 0;
  uint32_t rank  = 0;
  uint32_t elig  = 0;
  uint32_t index = 0;

  // A row that may or may not have been written by an op could have clamped
  // the stored time up to this value. It equals elig unless such a row held
  // the entry while it lagged.
  uint32_t elig_latest = 0;

  uint64_t serial = 0;

  EntryBits bits() const {
    return (EntryBits{index} << kIndexLsb) | (EntryBits{elig} << kEligLsb) | (EntryBits{rank} << kRankLsb) |
           (EntryBits{gen} << kGenLsb) | (EntryBits{queue} << kQueueLsb);
  }
};

struct FlushSlots {
  uint32_t valid = 0;
  uint32_t queue[kFlushSlots] = {};
  uint32_t gen[kFlushSlots]   = {};

  uint32_t match(const PieoEntry &entry) const {
    uint32_t seen = 0;
    for (int slot = 0; slot < kFlushSlots; slot++) {
      if ((valid >> slot & 1) && queue[slot] == entry.queue && gen[slot] == entry.gen) seen |= 1u << slot;
    }
    return seen;
  }
};

// ============================================================================
// Op results and cover counts
// ============================================================================

struct OpResult {
  int kind        = kOpNone;
  int64_t select  = 0;
  uint32_t time   = 0;
  bool found      = false;
  PieoEntry entry;

  // Seen flags: every slot in seen_min must be set, none outside seen_max
  uint32_t seen_min = 0;
  uint32_t seen_max = 0;
  bool pass_start   = false;
  bool pass_end     = false;
  bool removed      = false;
  size_t count      = 0;

  // The EXTRACT would have taken another entry had no row been pending
  bool pending_changed = false;
  std::string model_error;
};

struct PieoCover {
  int64_t inserts            = 0;
  int64_t extracts           = 0;
  int64_t scrubs             = 0;
  int64_t full_head          = 0;
  int64_t full_tail          = 0;
  int64_t pass_on_next       = 0;
  int64_t new_row_tail       = 0;
  int64_t new_row_middle     = 0;
  int64_t equal_rank_passed  = 0;
  int64_t merge_next         = 0;
  int64_t merge_prev         = 0;
  int64_t dropped            = 0;
  int64_t dropped_beside     = 0;
  int64_t empty_extracts     = 0;
  int64_t pending_changed    = 0;
  int64_t scrub_removed      = 0;
  int64_t scrub_repeats      = 0;
  int64_t scrub_unused_row   = 0;
  int64_t insert_drops       = 0;
  int64_t pass_ends          = 0;
  int64_t clean_passes       = 0;
  int64_t clamps             = 0;
  int64_t moved_flushed      = 0;
  int64_t seen_events        = 0;
  int64_t max_rows           = 0;
  int64_t max_count          = 0;
};

// ============================================================================
// List model
// ============================================================================

struct Sublist {
  int row = 0;
  std::vector<PieoEntry> entries;

  // Select cycle of the last op that wrote the row, and whether an entry
  // was eligible at that op's decision time when it left
  int64_t written = -1000;
  bool elig_left  = false;
};

class PieoModel {
 public:
  void reset() {
    subs_.clear();
    row_used_.assign(kRows, false);
    scrub_row_    = 0;
    scrub_repeat_ = false;
    serial_       = 0;
  }

  size_t size() const {
    size_t total = 0;
    for (const Sublist &sub : subs_) total += sub.entries.size();
    return total;
  }

  bool empty() const { return subs_.empty(); }
  int scrub_row() const { return scrub_row_; }
  const std::vector<Sublist> &sublists() const { return subs_; }
  FlushSlots &slots() { return slots_; }
  const FlushSlots &slots() const { return slots_; }

  std::vector<PieoEntry> in_order() const {
    std::vector<PieoEntry> all;
    for (const Sublist &sub : subs_) all.insert(all.end(), sub.entries.begin(), sub.entries.end());
    return all;
  }

  // "row:count row:count ..." in position order
  std::string layout() const {
    std::string text;
    for (const Sublist &sub : subs_) {
      if (!text.empty()) text += ' ';
      text += std::to_string(sub.row) + ':' + std::to_string(sub.entries.size());
    }
    return text;
  }

  // Operations
  // --------------------------------------------------------------------------

  OpResult insert(PieoEntry entry, int64_t select, uint32_t time) {
    OpResult result = begin(kOpInsert, select, time);
    cover.inserts++;
    entry.serial      = serial_++;
    entry.elig_latest = entry.elig;

    if (subs_.empty()) {
      Sublist sub;
      sub.row = allocate_row();
      sub.entries.push_back(entry);
      subs_.push_back(sub);
      write_row(0);
      return finish(result);
    }

    // Target is the last sublist whose smallest rank is at most the new rank
    size_t position = 0;
    for (size_t i = 0; i < subs_.size(); i++) {
      if (subs_[i].entries.front().rank <= entry.rank) position = i;
    }
    if (position + 1 < subs_.size()) touch_row(position + 1);

    std::vector<PieoEntry> &list = subs_[position].entries;
    size_t at = 0;
    while (at < list.size() && list[at].rank <= entry.rank) at++;
    list.insert(list.begin() + static_cast<long>(at), entry);

    if (static_cast<int>(list.size()) > kRowEntries) {
      if (position == 0) cover.full_head++;
      if (position + 1 == subs_.size()) cover.full_tail++;
      const PieoEntry last = list.back();
      list.pop_back();

      // A flushed entry of the target is dropped rather than passed on, so
      // it never moves into a row that the running pass has visited. The
      // new entry itself is passed on as usual.
      if (slots_.match(last) != 0 && last.serial != entry.serial) {
        cover.insert_drops++;
        result.removed = true;
        result.entry   = last;
        write_row(position);
        return finish(result);
      }
      if (last.rank == list.back().rank) cover.equal_rank_passed++;

      if (position + 1 < subs_.size() && static_cast<int>(subs_[position + 1].entries.size()) < kRowEntries) {
        cover.pass_on_next++;
        subs_[position + 1].entries.insert(subs_[position + 1].entries.begin(), last);
      } else {
        if (position + 1 < subs_.size()) {
          cover.new_row_middle++;
        } else {
          cover.new_row_tail++;
        }
        Sublist sub;
        sub.row = allocate_row();
        sub.entries.push_back(last);
        subs_.insert(subs_.begin() + static_cast<long>(position) + 1, sub);
      }
      write_row(position + 1);
    }
    write_row(position);
    return finish(result);
  }

  OpResult extract(int64_t select, uint32_t time) {
    OpResult result = begin(kOpExtract, select, time);
    cover.extracts++;

    // First sublist that counts as eligible, and the one that would if no
    // row were pending
    const size_t none = subs_.size();
    size_t position   = none;
    size_t landed     = none;
    for (size_t i = 0; i < subs_.size(); i++) {
      if (position == none && counted_eligible(subs_[i], select, time)) position = i;
      if (landed == none && any_eligible(subs_[i], time)) landed = i;
    }

    if (position == none) {
      cover.empty_extracts++;
      if (landed != none) result.pending_changed = true;
      return finish(result);
    }

    const std::vector<PieoEntry> &list = subs_[position].entries;
    size_t slot = list.size();
    for (size_t i = 0; i < list.size() && slot == list.size(); i++) {
      if (not_after(list[i].elig, time)) slot = i;
    }
    if (slot == list.size()) {
      result.model_error = "a sublist counted as eligible holds no eligible entry";
      return finish(result);
    }
    if (landed != position) result.pending_changed = true;

    result.found = true;
    result.entry = list[slot];
    if (position > 0) touch_row(position - 1);
    if (position + 1 < subs_.size()) touch_row(position + 1);
    remove_entry(position, slot, merge_side(position));
    return finish(result);
  }

  OpResult scrub(int64_t select, uint32_t time) {
    OpResult result = begin(kOpScrub, select, time);
    cover.scrubs++;
    const int row     = scrub_row_;
    result.pass_start = row == 0 && !scrub_repeat_;

    size_t position = subs_.size();
    for (size_t i = 0; i < subs_.size(); i++) {
      if (subs_[i].row == row) position = i;
    }
    if (position == subs_.size()) {
      cover.scrub_unused_row++;
      advance_scrub(result, row);
      return finish(result);
    }

    if (position > 0) touch_row(position - 1);
    if (position + 1 < subs_.size()) touch_row(position + 1);
    const std::vector<PieoEntry> &list = subs_[position].entries;
    size_t slot = list.size();
    for (size_t i = 0; i < list.size() && slot == list.size(); i++) {
      if (slots_.match(list[i]) != 0) slot = i;
    }
    if (slot == list.size()) {
      write_row(position);
    } else {
      result.removed = true;
      result.entry   = list[slot];
      cover.scrub_removed++;
      remove_entry(position, slot, merge_side(position));
    }

    // The pointer stays while a flushed entry is left in the row, which a
    // merge into the row can also bring in
    bool left = false;
    for (const Sublist &sub : subs_) {
      if (sub.row != row) continue;
      for (const PieoEntry &entry : sub.entries) left |= slots_.match(entry) != 0;
    }
    if (left) {
      cover.scrub_repeats++;
      scrub_repeat_ = true;
      return finish(result);
    }
    advance_scrub(result, row);
    return finish(result);
  }

  // Structure check
  // --------------------------------------------------------------------------

  // Returns an empty string when every rule of the organization holds.
  std::string check() const {
    std::vector<bool> used(kRows, false);
    const PieoEntry *previous = nullptr;
    for (size_t i = 0; i < subs_.size(); i++) {
      const Sublist &sub = subs_[i];
      const int count    = static_cast<int>(sub.entries.size());
      if (count == 0 || count > kRowEntries) return "sublist " + std::to_string(i) + " holds " + std::to_string(count);
      if (i > 0 && static_cast<int>(subs_[i - 1].entries.size()) + count <= kRowEntries) {
        return "sublists " + std::to_string(i - 1) + " and " + std::to_string(i) + " hold " +
               std::to_string(kRowEntries) + " or fewer together";
      }
      if (sub.row < 0 || sub.row >= kRows || used[sub.row] || !row_used_[sub.row]) {
        return "row " + std::to_string(sub.row) + " of sublist " + std::to_string(i) + " is not owned alone";
      }
      used[sub.row] = true;
      for (const PieoEntry &entry : sub.entries) {
        if (previous != nullptr &&
            (entry.rank < previous->rank || (entry.rank == previous->rank && entry.serial < previous->serial))) {
          return "entries out of rank and insertion order in sublist " + std::to_string(i);
        }
        previous = &entry;
      }
    }
    for (int row = 0; row < kRows; row++) {
      if (used[row] != row_used_[row]) return "row " + std::to_string(row) + " in the pool and in use";
    }
    if (static_cast<int>(size()) > kCapacity) return "more than the capacity";
    return "";
  }

  PieoCover cover;

 private:
  OpResult begin(int kind, int64_t select, uint32_t time) {
    OpResult result;
    result.kind   = kind;
    result.select = select;
    result.time   = time;
    op_select_    = select;
    op_time_      = time;
    op_pointer_   = scrub_row_;
    op_advanced_  = false;
    written_rows_.clear();
    touched_rows_.clear();
    return result;
  }

  void advance_scrub(OpResult &result, int row) {
    scrub_row_      = (row + 1) % kRows;
    scrub_repeat_   = false;
    op_advanced_    = true;
    result.pass_end = row == kRows - 1;
    if (result.pass_end) cover.pass_ends++;
  }

  // Rows that the current SCRUB pass has visited, as seen by the op
  bool visited(int row, int kind) const {
    return row < op_pointer_ || (kind == kOpScrub && op_advanced_ && row == op_pointer_);
  }

  // Seen flags from the visited rows the op wrote, and the visited rows it
  // may have rewritten unchanged
  OpResult &finish(OpResult &result) {
    for (const Sublist &sub : subs_) {
      if (!visited(sub.row, result.kind)) continue;
      bool written = false;
      bool touched = false;
      for (int row : written_rows_) written |= row == sub.row;
      for (int row : touched_rows_) touched |= row == sub.row;
      for (const PieoEntry &entry : sub.entries) {
        if (written) result.seen_min |= slots_.match(entry);
        if (written || touched) result.seen_max |= slots_.match(entry);
      }
    }
    result.seen_max |= result.seen_min;
    if (result.seen_min != 0) cover.seen_events++;
    if (result.pending_changed) cover.pending_changed++;
    result.count = size();
    cover.max_count = std::max<int64_t>(cover.max_count, static_cast<int64_t>(result.count));
    cover.max_rows  = std::max<int64_t>(cover.max_rows, static_cast<int64_t>(subs_.size()));
    return result;
  }

  static bool any_eligible(const Sublist &sub, uint32_t time) {
    for (const PieoEntry &entry : sub.entries) {
      if (not_after(entry.elig, time)) return true;
    }
    return false;
  }

  // A row written by an op selected up to kLandStage cycles before counts as
  // eligible by that op's eligible-left bit alone.
  static bool counted_eligible(const Sublist &sub, int64_t select, uint32_t time) {
    if (select <= sub.written + kLandStage) return sub.elig_left;
    return any_eligible(sub, time);
  }

  int allocate_row() {
    for (int row = 0; row < kRows; row++) {
      if (!row_used_[row]) {
        row_used_[row] = true;
        return row;
      }
    }
    return -1;
  }

  // Neighbour for a merge, chosen from the counts before the removal
  int merge_side(size_t position) const {
    const size_t count = subs_[position].entries.size();
    const size_t pair  = static_cast<size_t>(kRowEntries) + 1;
    if (position + 1 < subs_.size() && count + subs_[position + 1].entries.size() == pair) return 1;
    if (position > 0 && subs_[position - 1].entries.size() + count == pair) return -1;
    return 0;
  }

  // An emptied sublist is dropped without a merge, even beside a merge
  // neighbour chosen at the select, and no row is written.
  void remove_entry(size_t position, size_t slot, int side) {
    std::vector<PieoEntry> &list = subs_[position].entries;
    list.erase(list.begin() + static_cast<long>(slot));

    if (list.empty()) {
      cover.dropped++;
      if (side != 0) cover.dropped_beside++;
      row_used_[subs_[position].row] = false;
      subs_.erase(subs_.begin() + static_cast<long>(position));
    } else if (side == 1) {
      for (const PieoEntry &entry : subs_[position + 1].entries) {
        if (slots_.match(entry) != 0) cover.moved_flushed++;
      }
      cover.merge_next++;
      list.insert(list.end(), subs_[position + 1].entries.begin(), subs_[position + 1].entries.end());
      keep_higher_row(position, position + 1);
      subs_.erase(subs_.begin() + static_cast<long>(position) + 1);
      write_row(position);
    } else if (side == -1) {
      for (const PieoEntry &entry : list) {
        if (slots_.match(entry) != 0) cover.moved_flushed++;
      }
      cover.merge_prev++;
      std::vector<PieoEntry> &into = subs_[position - 1].entries;
      into.insert(into.end(), list.begin(), list.end());
      keep_higher_row(position - 1, position);
      subs_.erase(subs_.begin() + static_cast<long>(position));
      write_row(position - 1);
    } else {
      write_row(position);
    }
  }

  // The merged sublist at kept takes the higher of the two rows, and the
  // other row returns to the pool
  void keep_higher_row(size_t kept, size_t gone) {
    const int high = std::max(subs_[kept].row, subs_[gone].row);
    const int low  = std::min(subs_[kept].row, subs_[gone].row);
    row_used_[low] = false;
    subs_[kept].row = high;
  }

  // Row write of the current op: time clamp and eligible-left bit
  void write_row(size_t position) {
    Sublist &sub = subs_[position];
    sub.elig_left = false;
    for (PieoEntry &entry : sub.entries) {
      if (lags(entry.elig, op_time_)) {
        entry.elig = op_time_ - kLagLimit;
        cover.clamps++;
      }
      if (lags(entry.elig_latest, op_time_)) entry.elig_latest = op_time_ - kLagLimit;
      if (static_cast<uint32_t>(entry.elig_latest - entry.elig) >= kHalfRange) entry.elig_latest = entry.elig;
      sub.elig_left |= not_after(entry.elig, op_time_);
    }
    sub.written = op_select_;
    written_rows_.push_back(sub.row);
  }

  // A row the op reads as a neighbour and may write back unchanged
  void touch_row(size_t position) {
    for (PieoEntry &entry : subs_[position].entries) {
      if (lags(entry.elig_latest, op_time_)) entry.elig_latest = op_time_ - kLagLimit;
    }
    touched_rows_.push_back(subs_[position].row);
  }

  std::vector<Sublist> subs_;
  std::vector<bool> row_used_ = std::vector<bool>(kRows, false);
  FlushSlots slots_;
  int scrub_row_      = 0;
  bool scrub_repeat_  = false;
  uint64_t serial_    = 0;

  int64_t op_select_  = 0;
  uint32_t op_time_   = 0;
  int op_pointer_     = 0;
  bool op_advanced_   = false;
  std::vector<int> written_rows_;
  std::vector<int> touched_rows_;
};

#endif
