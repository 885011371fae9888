// ============================================================================
// jf_shp_tests_corner.cpp : directed corner-case tests of the shaper
// ============================================================================

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "../pieo/jf_shp_pieo_model.h"
#include "jf_shp_harness.h"

namespace jf_shp {
namespace {

// ============================================================================
// Build figures
// ============================================================================

constexpr uint32_t QUEUES       = SMALL_BUILD ? 8 : 4096;
constexpr uint32_t ROW_ENTRIES  = SMALL_BUILD ? 4 : 64;
constexpr uint32_t GAP_ONE_NS   = 1u << 12;
constexpr uint32_t FAR_GAP      = 0x100000;
constexpr uint32_t FAR_LENGTH   = 16000;
constexpr uint64_t QUIET_CYCLES = 64;

const char *build_name() { return SMALL_BUILD ? "small" : "full"; }

void cover(Harness &h, const std::string &name, uint64_t count) {
  h.model.cover[name] += count;
}

void metric(Harness &h, const char *format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  h.metric(std::string(text) + " build=" + build_name());
}

uint32_t beat_queue(const Harness::DeqBeat &beat) { return uint32_t(beat.data & 0x3FFF); }

// Select cycle of a beat, from its decision time
int64_t select_of(Harness &h, const Harness::DeqBeat &beat) {
  int64_t before = h.timeline.cycle_of(beat.user);
  return before < 0 ? -1 : before + 1;
}

// ============================================================================
// Register helpers
// ============================================================================

void pause(Harness &h, bool on) { h.write(JF_SHP_REG_CONTROL, on ? JF_SHP_CONTROL_PAUSE : 0); }

void enable(Harness &h, uint32_t queue) { h.qwrite(queue, JF_SHP_REG_QCTRL, 1); }

void disable(Harness &h, uint32_t queue) { h.qwrite(queue, JF_SHP_REG_QCTRL, 0); }

// Queues the writes back to back and waits for the last response
void enable_all(Harness &h, uint32_t count) {
  for (uint32_t q = 0; q < count; q++) {
    h.axi_write(JF_SHP_REG_QSEL, q);
    h.axi_write(JF_SHP_REG_QCTRL, 1);
  }
  h.run_until([&] { return h.axi_idle(); }, 40 * uint64_t(count) + 1000, "queue enables");
}

void set_rate(Harness &h, uint32_t queue, uint32_t gap, uint32_t tau) {
  h.qwrite(queue, JF_SHP_REG_QGAP, gap);
  h.write(JF_SHP_REG_QTAU, tau);
}

// Polls QCTRL until the queue is no longer flushing and returns the number
// of reads that still showed it flushing. The model checks every read
// against the flush bound of section 7.
uint64_t wait_flush(Harness &h, uint32_t queue, uint64_t limit = 400000) {
  uint64_t start = h.cycle, reads = 0;
  h.write(JF_SHP_REG_QSEL, queue);
  while (h.cycle - start < limit) {
    if (!(h.read(JF_SHP_REG_QCTRL) & JF_SHP_QCTRL_FLUSHING)) return reads;
    reads++;
  }
  h.fail("queue %u still flushing after %llu cycles", queue, (unsigned long long)limit);
  return reads;
}

void wait_no_flush(Harness &h, uint64_t limit = 400000) {
  uint64_t start = h.cycle;
  while (h.cycle - start < limit)
    if (!(h.read(JF_SHP_REG_STATUS) & JF_SHP_STATUS_FLUSHING)) return;
  h.fail("STATUS.FLUSHING still set after %llu cycles", (unsigned long long)limit);
}

// ============================================================================
// Time helpers
// ============================================================================

// Advances time_ns by about ns, in steps of the largest size
void jump_time(Harness &h, uint64_t ns) {
  uint64_t target = h.time_now + ns;
  int mode        = h.knobs.time_mode;
  h.knobs.time_mode = TIME_STEP;
  while (h.time_now < target) {
    uint64_t step = std::min<uint64_t>(TIME_STEP_MAX, target - h.time_now);
    h.knobs.time_step_min = h.knobs.time_step_max = std::max<uint64_t>(step, 1);
    h.tick();
  }
  h.knobs.time_mode     = mode;
  h.knobs.time_step_min = 1;
  h.knobs.time_step_max = TIME_STEP_MAX;
}

// Drains the block with time_ns in large steps, so entries paced far ahead
// become eligible
void drain_fast(Harness &h, uint64_t limit = 400000) {
  int mode              = h.knobs.time_mode;
  h.knobs.time_mode     = TIME_STEP;
  h.knobs.time_step_min = TIME_STEP_MAX / 2;
  h.settle(limit);
  h.knobs.time_mode     = mode;
  h.knobs.time_step_min = 1;
}

// ============================================================================
// Pacing helpers
// ============================================================================

// TAT in ns with 12 fraction bits, kept by the test from the sends it sees
struct Pacer {
  uint64_t tat   = 0;
  bool     valid = false;

  void send(uint64_t t, uint32_t length, uint32_t gap) {
    uint64_t arrival = t << 12;
    uint64_t base    = (!valid || arrival >= tat) ? arrival : tat;
    tat              = base + uint64_t(length) * gap;
    valid            = true;
  }
  uint64_t whole() const { return tat >> 12; }
};

// Waits for the next beat of a queue and returns it
bool next_beat(Harness &h, uint32_t queue, size_t &cursor, Harness::DeqBeat &beat,
               uint64_t limit = 20000) {
  uint64_t start = h.cycle;
  while (h.cycle - start < limit) {
    for (; cursor < h.deq_log.size(); cursor++) {
      if (beat_queue(h.deq_log[cursor]) == queue) {
        beat = h.deq_log[cursor++];
        return true;
      }
    }
    h.tick();
  }
  h.fail("no beat of queue %u within %llu cycles", queue, (unsigned long long)limit);
  return false;
}

// Sends one descriptor through a queue whose TAT is invalid and returns the
// queue's TAT after it, so later entries of the queue are paced from there
Pacer prime(Harness &h, uint32_t queue, uint32_t gap, uint32_t length) {
  set_rate(h, queue, gap, 0);
  size_t cursor = h.deq_log.size();
  h.send(queue, length, 0);
  Pacer pacer;
  Harness::DeqBeat beat;
  if (next_beat(h, queue, cursor, beat)) {
    int64_t s = select_of(h, beat);
    if (s > 0) pacer.send(h.timeline.at(uint64_t(s) - 1), length, gap);
  }
  return pacer;
}

// Head arrival whose eligibility time is target, through the queue's tau
void place(Harness &h, uint32_t queue, const Pacer &pacer, uint64_t target, uint32_t rank,
           uint32_t length = 64) {
  uint64_t tau = pacer.whole() - target;
  if (target > pacer.whole() || tau >= (1u << 24)) {
    h.fail("eligibility %llu cannot be set from TAT %llu", (unsigned long long)target,
           (unsigned long long)pacer.whole());
    return;
  }
  h.qwrite(queue, JF_SHP_REG_QTAU, uint32_t(tau));
  h.send(queue, length, rank);
}

// ============================================================================
// End checks
// ============================================================================

// Access rules of section 8.1 on an idle block: a write to a read-only
// register is answered OKAY and changes nothing, an unaligned access gets
// SLVERR, and a cap above 16,384 reads back as written. The model gives the
// expected responses and values.
void check_access_rules(Harness &h) {
  h.write(JF_SHP_REG_CNT_STALE, 0);
  h.read(JF_SHP_REG_CNT_STALE);
  h.write(JF_SHP_REG_CONTROL + 2, JF_SHP_CONTROL_PAUSE);
  h.read(JF_SHP_REG_CONTROL);
  h.read(JF_SHP_REG_ID + 1);
  h.qwrite(0, JF_SHP_REG_QCAP, 0x7FFF);
  h.read(JF_SHP_REG_QCAP);
  cover(h, "access_rules_checked", 1);
}

// With no queue flushing and the block drained, the list is empty, and
// every entry made stale by a disable was counted once, by CNT_STALE or by
// CNT_SCRUBBED (sections 7 and 8.2)
void check_quiet(Harness &h) {
  wait_no_flush(h);
  drain_fast(h);
  h.run(QUIET_CYCLES);
  uint32_t list = h.read(JF_SHP_REG_LIST_COUNT);
  if (list != 0)
    h.fail("LIST_COUNT reads %u with the block drained and no queue flushing (section 7)", list);
  uint32_t stale    = h.read(JF_SHP_REG_CNT_STALE);
  uint32_t scrubbed = h.read(JF_SHP_REG_CNT_SCRUBBED);
  if (uint64_t(stale) + scrubbed != h.model.stale_made())
    h.fail("CNT_STALE %u plus CNT_SCRUBBED %u, expected %llu stale entries from the disables "
           "(section 8.2)",
           stale, scrubbed, (unsigned long long)h.model.stale_made());
  check_access_rules(h);
  cover(h, "quiet_checked", 1);
}

// ============================================================================
// Shadow list
// ============================================================================

// The list organization of the plan, fed with the ops of a test that keeps
// INSERTs and EXTRACTs in separate phases, so their order inside the block
// is known. It shows which list case a stimulus reached and gives the order
// of extraction independently of the top-level model.
struct Shadow {
  PieoModel list;
  int64_t   select = 0;
  std::map<std::string, uint64_t> seen;

  Shadow() { list.reset(); }

  void insert(uint32_t queue, uint32_t rank, bool eligible = true) {
    PieoEntry entry;
    entry.queue = queue;
    entry.rank  = rank;
    entry.elig  = eligible ? 0 : 0x40000000;
    PieoCover before = list.cover;
    select += 100;
    list.insert(entry, select, 1);
    const PieoCover &after = list.cover;
    bool head = after.full_head > before.full_head;
    bool tail = after.full_tail > before.full_tail;
    if (head && !tail) seen["full_head_only"]++;
    if (tail && !head) seen["full_tail_only"]++;
    if (head && tail) seen["full_single"]++;
    if (after.pass_on_next > before.pass_on_next) seen["pass_on"]++;
    if (after.new_row_middle > before.new_row_middle) seen["new_row_middle"]++;
    if (after.new_row_tail > before.new_row_tail) seen["new_row_tail"]++;
    if (after.equal_rank_passed > before.equal_rank_passed) seen["equal_rank_passed"]++;
    seen["rows_max"] = std::max<uint64_t>(seen["rows_max"], list.sublists().size());
  }

  int extract() {
    PieoCover before = list.cover;
    size_t rows      = list.sublists().size();
    select += 100;
    OpResult result = list.extract(select, 1);
    const PieoCover &after = list.cover;
    if (after.merge_next > before.merge_next || after.merge_prev > before.merge_prev) seen["merge"]++;
    if (after.dropped > before.dropped && rows > 1) seen["emptied_inner"]++;
    return result.found ? int(result.entry.queue) : -1;
  }

  size_t size() const { return list.size(); }
};

// Queues of the beats from a point of the log
std::vector<uint32_t> beats_from(Harness &h, size_t from) {
  std::vector<uint32_t> queues;
  for (size_t i = from; i < h.deq_log.size(); i++) queues.push_back(beat_queue(h.deq_log[i]));
  return queues;
}

// Sends one beat per (queue, rank) pair into queues that hold nothing, and
// waits until every entry is certainly visible (section 6.2)
void fill(Harness &h, Shadow &shadow, const std::vector<std::pair<uint32_t, uint32_t>> &entries,
          bool eligible = true) {
  for (const auto &entry : entries) {
    h.send(entry.first, uint32_t(h.pick(64, 1518)), entry.second);
    shadow.insert(entry.first, entry.second, eligible);
  }
  h.run_until([&] { return h.enq_idle() && h.model.responses_seen() == h.model.accepted_beats(); },
              20000, "the fill beats");
  h.run(HEAD_VISIBLE_MAX + 16);
}

// Clears PAUSE until count more beats have left, sets it again, and checks
// every beat against the shadow list
std::vector<uint32_t> release(Harness &h, Shadow &shadow, size_t count) {
  size_t from = h.deq_log.size();
  pause(h, false);
  h.run_until([&] { return h.deq_log.size() >= from + count; }, 40000, "released beats");
  pause(h, true);
  h.run(QUIET_CYCLES);
  std::vector<uint32_t> sent = beats_from(h, from);
  for (uint32_t queue : sent) {
    int expected = shadow.extract();
    if (expected != int(queue)) {
      h.fail("queue %u sent where the list order of the plan gives queue %d (section 6.3)",
             queue, expected);
      break;
    }
  }
  return sent;
}

void report_shadow(Harness &h, const Shadow &shadow) {
  for (const auto &item : shadow.seen) cover(h, "list_" + item.first, item.second);
}

// ============================================================================
// Port-level helpers for the flush cases
// ============================================================================

struct WriteTiming {
  uint64_t request  = 0;
  uint64_t response = 0;
};

// QCTRL write to the queue already in QSEL, driven without delay
WriteTiming qctrl_now(Harness &h, uint32_t value) {
  AxiHandle op = h.axi_write(JF_SHP_REG_QCTRL, value, true);
  h.run_until([&] { return op->done; }, 20000, "QCTRL write");
  return WriteTiming{op->request_cycle, op->response_cycle};
}

// Waits until a held or written enable has taken effect
void wait_enabled(Harness &h, uint32_t queue) {
  h.write(JF_SHP_REG_QSEL, queue);
  uint64_t start = h.cycle;
  while (h.cycle - start < 400000)
    if (h.read(JF_SHP_REG_QCTRL) & JF_SHP_QCTRL_ENABLE) return;
  h.fail("queue %u not enabled after 400000 cycles", queue);
}

// Descriptors of each queue sent by the test and not yet seen on the dequeue
// stream, for keeping queues backlogged
struct Backlog {
  std::map<uint32_t, int64_t> waiting;
  size_t cursor;

  explicit Backlog(Harness &h) : cursor(h.deq_log.size()) {}

  // Beats of queues the backlog did not feed are left out
  void update(Harness &h) {
    for (; cursor < h.deq_log.size(); cursor++) {
      int64_t &count = waiting[beat_queue(h.deq_log[cursor])];
      if (count > 0) count--;
    }
  }

  void feed(Harness &h, const std::vector<uint32_t> &queues, int64_t depth, uint32_t rank_low,
            uint32_t rank_high) {
    update(h);
    for (uint32_t q : queues) {
      while (waiting[q] < depth) {
        h.send(q, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(rank_low, rank_high)));
        waiting[q]++;
      }
    }
  }

  void forget(uint32_t queue) { waiting[queue] = 0; }
};

// Decision cycles of the beats from a point of the log
std::vector<uint64_t> decisions_from(Harness &h, size_t from) {
  std::vector<uint64_t> cycles;
  for (size_t i = from; i < h.deq_log.size(); i++) {
    int64_t s = select_of(h, h.deq_log[i]);
    if (s >= 0) cycles.push_back(uint64_t(s));
  }
  return cycles;
}

// Section 6.4: while eligible entries wait, at least one descriptor every 9
// cycles over every window of 256 cycles, and decisions at most 12 apart
void check_rate(Harness &h, const std::vector<uint64_t> &decisions, const char *what,
                bool enforce = true) {
  if (decisions.size() < 64) {
    h.fail("%s: %zu decisions, too few to measure the rate", what, decisions.size());
    return;
  }
  // Windows that start just after a decision hold the fewest
  uint64_t worst_gap = 0, worst_window = UINT64_MAX;
  size_t k = 0;
  for (size_t j = 0; j + 1 < decisions.size(); j++) {
    worst_gap = std::max(worst_gap, decisions[j + 1] - decisions[j]);
    if (decisions[j] + 256 > decisions.back()) continue;
    k = std::max(k, j + 1);
    while (k < decisions.size() && decisions[k] <= decisions[j] + 256) k++;
    worst_window = std::min<uint64_t>(worst_window, k - j - 1);
  }
  metric(h, "%s decisions=%zu gap_max=%llu window256_min=%llu target_gap=12 target_window=28", what,
         decisions.size(), (unsigned long long)worst_gap, (unsigned long long)worst_window);
  if (!enforce) return;
  if (worst_gap > 12)
    h.fail("%s: decisions %llu cycles apart, above 12 (section 6.4)", what,
           (unsigned long long)worst_gap);
  if (worst_window < 28)
    h.fail("%s: %llu decisions in a window of 256 cycles, below 256 / 9 (section 6.4)", what,
           (unsigned long long)worst_window);
}

}  // namespace

// ============================================================================
// List organization
// ============================================================================

// Fill and release phases with the shadow list, keeping which queues own an
// entry
struct ListRun {
  Shadow shadow;
  std::vector<bool> owned = std::vector<bool>(QUEUES, false);

  void fill(Harness &h, const std::vector<std::pair<uint32_t, uint32_t>> &entries) {
    for (const auto &entry : entries) owned[entry.first] = true;
    jf_shp::fill(h, shadow, entries);
  }

  void release(Harness &h, size_t count) {
    for (uint32_t q : jf_shp::release(h, shadow, count)) owned[q] = false;
  }

  std::vector<uint32_t> idle_queues(Harness &h) {
    std::vector<uint32_t> queues;
    for (uint32_t q = 0; q < QUEUES; q++)
      if (!owned[q]) queues.push_back(q);
    std::shuffle(queues.begin(), queues.end(), h.rng);
    return queues;
  }

  // Random rounds. Ranks come from a few values, so ties meet the sublist
  // boundaries, and releases are partial, so EXTRACTs meet every count.
  void rounds(Harness &h, int count, uint32_t rank_values) {
    for (int r = 0; r < count; r++) {
      std::vector<uint32_t> queues = idle_queues(h);
      size_t take = size_t(h.pick(queues.empty() ? 0 : 1, queues.size()));
      std::vector<std::pair<uint32_t, uint32_t>> entries;
      for (size_t i = 0; i < take; i++)
        entries.push_back({queues[i], uint32_t(h.pick(0, rank_values - 1) * 100)});
      if (!entries.empty()) fill(h, entries);
      if (shadow.size()) release(h, size_t(h.pick(1, shadow.size())));
    }
    if (shadow.size()) release(h, shadow.size());
  }
};

void list_start(Harness &h) {
  h.reset();
  enable_all(h, QUEUES);
  pause(h, true);
}

// Ascending ranks up to count entries, then one more of the given rank
void ascending_then(Harness &h, ListRun &run, uint32_t count, uint32_t last_rank) {
  if (count >= QUEUES) {
    h.fail("the case needs %u queues, the build has %u", count + 1, QUEUES);
    return;
  }
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (uint32_t q = 0; q < count; q++) entries.push_back({q, 1000 + q * 10});
  run.fill(h, entries);
  run.fill(h, {{count, last_rank}});
  uint32_t listed = h.read(JF_SHP_REG_LIST_COUNT);
  if (listed != count + 1)
    h.fail("LIST_COUNT reads %u with %u entries waiting under PAUSE (section 8.2)", listed,
           count + 1);
  run.release(h, run.shadow.size());
}

// A full first sublist with room in the next: its last entry moves on
SHP_TEST(cc_full_head) {
  list_start(h);
  ListRun run;
  uint32_t r = ROW_ENTRIES;
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (uint32_t q = 0; q <= r; q++) entries.push_back({q, 100 + 10 * q});
  run.fill(h, entries);
  run.fill(h, {{r + 1, 5}});
  run.release(h, run.shadow.size());
  if (SMALL_BUILD) run.rounds(h, 40, 12);
  report_shadow(h, run.shadow);
  h.require_cover("list_full_head_only");
  h.require_cover("list_pass_on");
  pause(h, false);
  h.settle();
}

// A full last sublist behind another one takes a new row at the tail
SHP_TEST(cc_full_tail) {
  list_start(h);
  ListRun run;
  ascending_then(h, run, 2 * ROW_ENTRIES, 60000);
  report_shadow(h, run.shadow);
  h.require_cover("list_full_tail_only");
  h.require_cover("list_new_row_tail", 2);
  pause(h, false);
  h.settle();
}

// A full target whose next sublist is full too takes a new row between them
SHP_TEST(cc_full_next_full) {
  list_start(h);
  ListRun run;
  ascending_then(h, run, 2 * ROW_ENTRIES, 1005);
  report_shadow(h, run.shadow);
  h.require_cover("list_new_row_middle");
  pause(h, false);
  h.settle();
}

// EXTRACTs that merge two sublists and that empty a sublist ahead of another
SHP_TEST(cc_extract_merge) {
  list_start(h);
  ListRun run;
  uint32_t r = ROW_ENTRIES;
  for (int pass = 0; pass < 4; pass++) {
    std::vector<std::pair<uint32_t, uint32_t>> entries;
    for (uint32_t q = 0; q <= r; q++) entries.push_back({q, 100 + 10 * q});
    run.fill(h, entries);
    run.release(h, 1);
    run.release(h, run.shadow.size());
  }
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (uint32_t q = 0; q < std::min<uint32_t>(2 * r, QUEUES); q++) entries.push_back({q, 100 + q});
  run.fill(h, entries);
  run.release(h, run.shadow.size());
  if (SMALL_BUILD) run.rounds(h, 40, 20);
  report_shadow(h, run.shadow);
  h.require_cover("list_merge");
  h.require_cover("list_emptied_inner");
  pause(h, false);
  h.settle();
}

// Equal ranks split across a boundary and merged back leave in insertion
// order, which the shadow list checks beat by beat
SHP_TEST(cc_equal_ranks) {
  list_start(h);
  ListRun run;
  uint32_t r = ROW_ENTRIES;
  for (int pass = 0; pass < 6; pass++) {
    uint32_t rank = uint32_t(h.pick(0, 0xFFFF));
    std::vector<std::pair<uint32_t, uint32_t>> entries;
    std::vector<uint32_t> queues = run.idle_queues(h);
    for (uint32_t i = 0; i <= r && i < queues.size(); i++) entries.push_back({queues[i], rank});
    run.fill(h, entries);
    run.release(h, 1);
    entries.clear();
    queues = run.idle_queues(h);
    for (uint32_t i = 0; i < 2 && i < queues.size(); i++) entries.push_back({queues[i], rank});
    run.fill(h, entries);
    run.release(h, 2);
    run.release(h, run.shadow.size());
  }
  if (SMALL_BUILD) run.rounds(h, 30, 2);
  report_shadow(h, run.shadow);
  h.require_cover("list_equal_rank_passed", 3);
  h.require_cover("list_merge", 3);
  pause(h, false);
  h.settle();
}

// Review S1: 64 / 1 / 64 / 1 ... up to 4,096 entries needs 125 rows, which
// the overflow rule must find in the pool
SHP_TEST(dr_s1_pool_pattern) {
  list_start(h);
  ListRun run;
  uint32_t full_rows = (QUEUES + 1) / (ROW_ENTRIES + 1);
  uint32_t q         = 0;
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (; q < full_rows * ROW_ENTRIES; q++) entries.push_back({q, 2 * q + 2});
  run.fill(h, entries);

  // One entry into every full sublist but the last, whose next is full
  entries.clear();
  for (uint32_t row = 0; row + 1 < full_rows && q < QUEUES; row++, q++)
    entries.push_back({q, row * ROW_ENTRIES * 2 + 3});
  run.fill(h, entries);
  entries.clear();
  for (; q < QUEUES; q++) entries.push_back({q, 0xFFF0});
  run.fill(h, entries);

  uint32_t listed = h.read(JF_SHP_REG_LIST_COUNT);
  if (listed != QUEUES)
    h.fail("LIST_COUNT reads %u with every queue waiting under PAUSE, expected %u", listed, QUEUES);
  report_shadow(h, run.shadow);
  metric(h, "dr_s1_pool_pattern entries=%u rows=%llu", QUEUES,
         (unsigned long long)run.shadow.seen["rows_max"]);
  h.require_cover("list_new_row_middle", full_rows - 1);
  run.release(h, run.shadow.size());
  pause(h, false);
  h.settle();
}

// ============================================================================
// Eligibility and time
// ============================================================================

// A paced entry becomes eligible about 11 cycles after four paced entries of
// larger rank, so their EXTRACTs are in flight when time_ns reaches it. A
// far-future entry of smaller rank sits ahead of all of them.
SHP_TEST(cc_elig_in_flight) {
  h.reset();
  enable_all(h, QUEUES);
  const uint32_t paced  = 0;
  const uint32_t far    = QUEUES - 1;
  const uint32_t length = 64;
  std::vector<uint32_t> early = {1, 2, 3, 4};
  prime(h, far, FAR_GAP, FAR_LENGTH);
  h.send(far, 64, 100);
  std::map<uint32_t, Pacer> pacers;
  pacers[paced] = prime(h, paced, FAR_GAP, FAR_LENGTH);
  for (uint32_t q : early) pacers[q] = prime(h, q, FAR_GAP, FAR_LENGTH);

  uint64_t reached = 0, worst = 0;
  for (int trial = 0; trial < 12; trial++) {
    // Eligible only after the entries are certainly visible in either build
    uint64_t elig = h.time_now + 8000;
    size_t from   = h.deq_log.size();
    for (uint32_t q : early) place(h, q, pacers[q], elig - 30, 65000 + q, length);
    place(h, paced, pacers[paced], elig, 60000, length);
    size_t cursor = from;
    Harness::DeqBeat beat{};
    if (!next_beat(h, paced, cursor, beat)) break;
    h.run(QUIET_CYCLES);
    uint64_t crossed = 0;
    while (h.timeline.at(crossed) < elig) crossed++;
    int64_t s = select_of(h, beat);
    worst = std::max<uint64_t>(worst, uint64_t(s) - crossed);

    // An EXTRACT selected up to 6 cycles before the crossing is in flight
    bool in_flight = false;
    for (size_t i = from; i < h.deq_log.size(); i++) {
      uint32_t q     = beat_queue(h.deq_log[i]);
      int64_t select = select_of(h, h.deq_log[i]);
      if (pacers.count(q)) pacers[q].send(h.timeline.at(uint64_t(select) - 1), length, FAR_GAP);
      if (q != paced && select + 6 >= int64_t(crossed) && select <= int64_t(crossed)) in_flight = true;
    }
    if (in_flight) reached++;
  }
  metric(h, "cc_elig_in_flight trials=12 extract_in_flight_at_crossing=%llu "
         "crossing_to_decision_max=%llu",
         (unsigned long long)reached, (unsigned long long)worst);
  cover(h, "extract_in_flight_at_crossing", reached);
  h.require_cover("extract_in_flight_at_crossing", 2);
  h.require_cover("order_lag_edge", 2);
  drain_fast(h);
}

// Paced entries whose eligibility times lie on both sides of a wrap of
// time_ns[31:0], with unpaced traffic around them
SHP_TEST(cc_time_wrap) {
  const uint64_t wrap = uint64_t(9) << 32;
  h.set_start_time(wrap - 150000);
  h.reset();
  enable_all(h, QUEUES);
  const int64_t offsets[6] = {-2000, -30, -1, 0, 1, 2500};
  for (uint32_t q = 0; q < 6; q++) {
    Pacer pacer = prime(h, q, 0x40000, FAR_LENGTH);
    place(h, q, pacer, uint64_t(int64_t(wrap) + offsets[q]), 100 + q);
  }
  if (h.time_now + 4000 > wrap) h.fail("setup ran past the wrap");
  size_t from = h.deq_log.size();
  Backlog backlog(h);
  while (h.time_now < wrap + 20000) {
    backlog.feed(h, {6, 7}, 1, 60000, 65000);
    h.tick();
  }
  h.settle();

  // Entries still waiting at the wrap, and sends across it
  uint64_t wrap_cycle = 0;
  while (h.timeline.at(wrap_cycle) < wrap) wrap_cycle++;
  uint64_t waiting = 0, across = 0;
  for (size_t i = from; i < h.deq_log.size(); i++) {
    uint32_t q = beat_queue(h.deq_log[i]);
    if (q >= 6) continue;
    int64_t s = select_of(h, h.deq_log[i]);
    if (uint64_t(s) >= wrap_cycle) {
      waiting++;
      if (offsets[q] < 0) across++;
    }
  }
  metric(h, "cc_time_wrap waiting_at_wrap=%llu eligible_before_sent_after=%llu",
         (unsigned long long)waiting, (unsigned long long)across);
  cover(h, "entries_waiting_at_wrap", waiting);
  h.require_cover("entries_waiting_at_wrap", 3);
}

// Entries held under PAUSE while time_ns moves on by more than 2^31 ns, half
// of them inserted 2^30 ns after the others
SHP_TEST(cc_long_eligible) {
  h.reset();
  enable_all(h, QUEUES);
  h.knobs.watchdog = 4000000;
  pause(h, true);
  ListRun run;
  uint64_t first_time = h.time_now;
  const uint64_t half = (uint64_t(1) << 30) + (uint64_t(1) << 27);
  std::vector<uint32_t> queues = run.idle_queues(h);
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (uint32_t i = 0; i < QUEUES / 2; i++) entries.push_back({queues[i], uint32_t(h.pick(0, 9)) * 7});
  run.fill(h, entries);
  jump_time(h, half);
  entries.clear();
  for (uint32_t i = QUEUES / 2; i < QUEUES; i++) entries.push_back({queues[i], uint32_t(h.pick(0, 9)) * 7});
  run.fill(h, entries);
  jump_time(h, half);
  size_t from = h.deq_log.size();
  run.release(h, run.shadow.size());
  uint64_t longest = 0;
  for (size_t i = from; i < h.deq_log.size(); i++)
    longest = std::max(longest, h.timeline.at(uint64_t(select_of(h, h.deq_log[i])) - 1) - first_time);
  metric(h, "cc_long_eligible longest_wait_ns=%llu", (unsigned long long)longest);
  if (longest > (uint64_t(1) << 31)) cover(h, "eligible_past_2e31", 1);
  h.require_cover("eligible_past_2e31");
  pause(h, false);
  h.settle();
}

// First sends after a reset taken with time_ns bit 31 set: the TATs are
// invalid, so both an unpaced and a paced queue go at once
void first_sends(Harness &h, uint32_t round) {
  enable_all(h, 4);
  set_rate(h, 1, 0x2000, 500);
  for (uint32_t q = 0; q < 2; q++) {
    h.settle();
    h.run(h.pick(20, 80));
    size_t before = h.model.sent_log.size();
    h.send(q, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
    h.settle();
    if (h.model.sent_log.size() != before + 1) {
      h.fail("first beat of queue %u after reset %u not sent", q, round);
      continue;
    }
    const Model::SentRecord &r = h.model.sent_log.back();
    uint64_t cycles            = r.first_valid - r.accept;
    metric(h, "reset_bit31 round=%u queue=%u paced=%u latency=%llu target=24", round, q, q,
           (unsigned long long)cycles);
    if (cycles > 24)
      h.fail("first beat of queue %u after reset took %llu cycles, above 24 (sections 5.3 and 6.4)",
             q, (unsigned long long)cycles);
  }
  h.send(1, 1000, 7);
  h.send(1, 1000, 7);
  h.settle();
}

SHP_TEST(cc_reset_bit31) {
  h.set_start_time((uint64_t(3) << 32) + 0x90000000ull - 30000);
  h.reset();
  uint64_t low = h.time_now & 0xFFFFFFFFull;
  if (low & 0x80000000ull) cover(h, "reset_with_bit31", 1);
  first_sends(h, 0);

  // Second reset under traffic near the top of the 32-bit range
  jump_time(h, 0x30000000ull);
  Backlog backlog(h);
  for (int i = 0; i < 200; i++) {
    backlog.feed(h, {0, 1, 2, 3}, 2, 0, 0xFFFF);
    h.tick();
  }
  h.reset();
  low = h.time_now & 0xFFFFFFFFull;
  if (low & 0x80000000ull) cover(h, "reset_with_bit31", 1);
  first_sends(h, 1);
  metric(h, "cc_reset_bit31 time_low_at_second_reset=%08llx", (unsigned long long)low);
  h.require_cover("reset_with_bit31", 2);
}

// Review S4 and section 5.5: a TAT left lagging by more than 2^31 ns must
// count as invalid, so the next beat of the queue goes at once
SHP_TEST(dr_s4_tat_scrub) {
  h.reset();
  enable_all(h, 4);
  h.knobs.watchdog = 4000000;
  for (uint32_t q = 0; q < 3; q++) set_rate(h, q, 0x4000 << q, q == 2 ? 1000 : 0);
  for (uint32_t q = 0; q < 3; q++) h.send(q, 1500, 100);
  h.settle();
  jump_time(h, (uint64_t(1) << 31) + (uint64_t(1) << 28));
  for (uint32_t q = 0; q < 3; q++) {
    size_t before = h.model.sent_log.size();
    h.send(q, 1500, 100);
    h.settle();
    if (h.model.sent_log.size() != before + 1) continue;
    const Model::SentRecord &r = h.model.sent_log.back();
    uint64_t cycles            = r.first_valid - r.accept;
    metric(h, "dr_s4_tat_scrub queue=%u latency=%llu target=24", q, (unsigned long long)cycles);
    if (cycles > 24)
      h.fail("queue %u idle for 2^31 ns sent %llu cycles after its beat, above 24 (section 5.5)",
             q, (unsigned long long)cycles);
    else
      cover(h, "stale_tat_ignored", 1);
  }

  // The next beats are paced from the new TAT
  for (uint32_t q = 0; q < 3; q++) h.send(q, 1500, 100);
  h.settle();
  h.require_cover("stale_tat_ignored", 3);
}

// Review S17: a sublist of large ranks that no INSERT or EXTRACT writes while
// smaller ranks cycle for more than 2^31 ns
SHP_TEST(dr_s17_starved_row) {
  h.reset();
  enable_all(h, QUEUES);
  h.knobs.watchdog = 4000000;
  std::vector<uint32_t> low, high;
  for (uint32_t q = 0; q < QUEUES; q++) (q < QUEUES / 2 ? low : high).push_back(q);
  pause(h, true);
  Shadow shadow;
  std::vector<std::pair<uint32_t, uint32_t>> entries;
  for (uint32_t q : low) entries.push_back({q, 100 + q});
  for (uint32_t q : high) entries.push_back({q, 60000 + q});
  fill(h, shadow, entries);
  uint64_t start_time = h.time_now;
  pause(h, false);

  Backlog backlog(h);
  for (uint32_t q : low) backlog.waiting[q] = 1;
  size_t from                = h.deq_log.size();
  h.knobs.time_mode          = TIME_STEP;
  h.knobs.time_step_min      = TIME_STEP_MAX;
  const uint64_t starve_time = (uint64_t(1) << 31) + (uint64_t(1) << 28);
  while (h.time_now < start_time + starve_time) {
    backlog.feed(h, low, 3, 100, 400);
    h.run(8);
  }
  uint64_t starved_sends = 0;
  for (size_t i = from; i < h.deq_log.size(); i++)
    if (beat_queue(h.deq_log[i]) >= QUEUES / 2) starved_sends++;
  metric(h, "dr_s17_starved_row low_sends=%zu high_sends_while_starved=%llu",
         h.deq_log.size() - from, (unsigned long long)starved_sends);
  if (starved_sends == 0) cover(h, "row_starved_past_2e31", 1);
  h.settle(200000);
  h.require_cover("row_starved_past_2e31");
}

// ============================================================================
// Flush
// ============================================================================

// The entry of a disabled queue is moved while its flush is open: passed on
// by an INSERT into its full sublist, or carried by a merge with the next
// sublist (review S10). The delay between the disable and the move is swept
// over a whole SCRUB pass. Its eligibility is far ahead, so only a SCRUB can
// remove it.
void flush_move_trials(Harness &h, bool merge) {
  h.reset();
  enable_all(h, QUEUES);
  const uint32_t stale = 3;
  prime(h, stale, FAR_GAP, FAR_LENGTH);
  pause(h, true);
  uint64_t pass   = uint64_t(SMALL_BUILD ? 4 : 128) * (SMALL_BUILD ? 16 : 256);
  uint64_t during = 0;
  int trials      = 16;
  for (int trial = 0; trial < trials; trial++) {
    std::vector<std::pair<uint32_t, uint32_t>> entries = {{0, 10}, {1, 20}, {2, 30}};
    if (merge) entries.push_back({4, 35});
    entries.push_back({stale, 40});
    if (!merge) entries.push_back({4, 50});
    Shadow shadow;
    fill(h, shadow, entries);
    size_t from = h.deq_log.size();
    disable(h, stale);
    h.run(uint64_t(trial) * pass / uint64_t(trials));
    if (merge) {
      pause(h, false);
      h.run_until([&] { return h.deq_log.size() > from; }, 4000, "the merging EXTRACT");
      pause(h, true);
    } else {
      h.send(5, 64, 5);
    }
    h.write(JF_SHP_REG_QCTRL, 1);
    if (wait_flush(h, stale) > 0) during++;
    wait_enabled(h, stale);

    size_t left = entries.size() - 1 + (merge ? 0 : 1);
    pause(h, false);
    h.run_until([&] { return h.deq_log.size() >= from + left; }, 8000, "the other entries");
    pause(h, true);
    h.run(QUIET_CYCLES);
  }
  pause(h, false);
  metric(h, "%s trials=%d moves_while_flushing=%llu", merge ? "dr_s10_merge" : "cc_flush_moved",
         trials, (unsigned long long)during);
  cover(h, "flushed_entry_moved", during);
  h.require_cover("flushed_entry_moved", uint64_t(trials) / 2);
  check_quiet(h);
}

SHP_TEST(cc_flush_moved) { flush_move_trials(h, false); }

SHP_TEST(dr_s10_merge) { flush_move_trials(h, true); }

// A lone backlogged queue is disabled just after the pop of a decision,
// before its reinsert can be visible (s + 16, section 6.2). The decision is
// predicted from the lone-queue loop and read back from m_deq_tuser. With
// wrap, the enable is written at once and held, and the queue is refilled,
// so its generation wraps several times (review S3).
void reinsert_trials(Harness &h, bool wrap) {
  h.reset();
  const uint32_t target = 0;
  enable(h, target);
  Backlog backlog(h);
  h.write(JF_SHP_REG_QSEL, target);
  uint64_t reached = 0;
  int trials       = wrap ? 16 : 12;
  for (int trial = 0; trial < trials; trial++) {
    backlog.feed(h, {target}, 4, 0, 0xFFFF);
    size_t cursor = h.deq_log.size();
    Harness::DeqBeat beat{};
    if (!next_beat(h, target, cursor, beat)) break;
    uint64_t issue = uint64_t(select_of(h, beat)) + 16 + 4 + uint64_t(trial % 4);
    while (h.cycle < issue) h.tick();
    WriteTiming time = qctrl_now(h, 0);
    h.run(QUIET_CYCLES);
    for (; cursor < h.deq_log.size(); cursor++) {
      if (beat_queue(h.deq_log[cursor]) != target) continue;
      int64_t s = select_of(h, h.deq_log[cursor]);
      if (int64_t(time.request) >= s + int64_t(POP_DELAY) && int64_t(time.response) <= s + 16)
        reached++;
    }
    backlog.update(h);
    backlog.forget(target);
    if (wrap) {
      qctrl_now(h, 1);
      h.send(target, 64, 5);
      h.run(h.pick(0, 40));
      wait_enabled(h, target);
    } else {
      wait_flush(h, target);
      qctrl_now(h, 1);
    }
    h.run(QUIET_CYCLES);
    backlog.update(h);
    backlog.forget(target);
  }
  metric(h, "%s trials=%d disable_before_reinsert=%llu", wrap ? "dr_s3_reinsert_wrap" : "cc_disable_reinsert",
         trials, (unsigned long long)reached);
  cover(h, "disable_before_reinsert", reached);
  h.require_cover("disable_before_reinsert", 3);
  h.require_cover("disable", uint64_t(trials));
  check_quiet(h);
}

SHP_TEST(cc_disable_reinsert) { reinsert_trials(h, false); }

SHP_TEST(dr_s3_reinsert_wrap) { reinsert_trials(h, true); }

// Idle cycles from a head arrival's beat to its decision
uint64_t calibrate(Harness &h, uint32_t queue) {
  uint64_t best = UINT64_MAX;
  for (int i = 0; i < 4; i++) {
    h.settle();
    h.run(h.pick(20, 60));
    size_t cursor = h.deq_log.size();
    h.send(queue, 64, 1);
    h.run_until([&] { return h.enq_fired; }, 1000, "the calibration beat");
    uint64_t accept = h.cycle - 1;
    Harness::DeqBeat beat{};
    if (next_beat(h, queue, cursor, beat)) best = std::min(best, uint64_t(select_of(h, beat)) - accept);
  }
  return best;
}

// Disable timed against the decision of the queue's only descriptor
SHP_TEST(cc_flush_in_flight) {
  h.reset();
  const uint32_t target = 0;
  enable(h, target);
  uint64_t k = calibrate(h, target);
  metric(h, "cc_flush_in_flight idle_beat_to_decision=%llu", (unsigned long long)k);
  h.write(JF_SHP_REG_QSEL, target);
  uint64_t reached = 0, sent = 0;
  uint32_t stale_before = h.read(JF_SHP_REG_CNT_STALE);
  for (int trial = 0; trial < 30; trial++) {
    int64_t offset = int64_t(trial % 15) - 4;
    h.settle();
    h.run(h.pick(20, 40));
    size_t cursor = h.deq_log.size();
    h.send(target, 64, 1);
    h.run_until([&] { return h.enq_fired; }, 1000, "the beat");
    uint64_t accept = h.cycle - 1;
    while (int64_t(h.cycle) < int64_t(accept + k) + offset - 1) h.tick();
    WriteTiming time = qctrl_now(h, 0);
    h.run(QUIET_CYCLES);
    bool beat_seen = false;
    for (; cursor < h.deq_log.size(); cursor++) {
      if (beat_queue(h.deq_log[cursor]) != target) continue;
      beat_seen = true;
      int64_t s = select_of(h, h.deq_log[cursor]);
      if (int64_t(time.response) <= s + int64_t(POP_DELAY))
        h.fail("beat decided in cycle %lld sent, the disable was answered in cycle %llu, before "
               "its pop (section 7)",
               (long long)s, (unsigned long long)time.response);
    }
    wait_flush(h, target);
    uint32_t stale_now = h.read(JF_SHP_REG_CNT_STALE);
    if (beat_seen) sent++;
    // The commit lies somewhere in [request, response), so a stale pop with
    // that window overlapping [s, s + 6) had its EXTRACT in flight at the
    // commit or just before it
    uint64_t select = accept + k;
    if (!beat_seen && stale_now == stale_before + 1 && time.request < select + POP_DELAY &&
        time.response > select)
      reached++;
    stale_before = stale_now;
    qctrl_now(h, 1);
  }
  metric(h, "cc_flush_in_flight trials=30 stale_pop_window_on_decision=%llu sent=%llu",
         (unsigned long long)reached, (unsigned long long)sent);
  cover(h, "disable_with_extract_in_flight", reached);
  h.require_cover("disable_with_extract_in_flight", 2);
  check_quiet(h);
}

// Flushes under load, with held enables, stale entries that cannot become
// eligible and ranks that keep splitting and merging sublists (review S7)
SHP_TEST(dr_s7_flush_churn) {
  h.reset();
  enable_all(h, QUEUES);
  const std::vector<uint32_t> far = {QUEUES - 2, QUEUES - 1};
  for (uint32_t q : far) prime(h, q, FAR_GAP, FAR_LENGTH);
  std::vector<uint32_t> busy;
  for (uint32_t q = 0; q + 2 < QUEUES; q++) busy.push_back(q);
  Backlog backlog(h);
  h.knobs.deq_ready = 0.7;
  for (int round = 0; round < 40; round++) {
    backlog.feed(h, busy, 2, 0, 6 * 100);
    for (uint32_t q : far) backlog.feed(h, {q}, 1, 250, 350);
    h.run(h.pick(0, 60));
    uint32_t q = round % 3 == 2 ? far[round % 2] : busy[h.pick(0, busy.size() - 1)];
    disable(h, q);
    backlog.update(h);
    backlog.forget(q);
    if (h.chance(0.5)) {
      h.write(JF_SHP_REG_QCTRL, 1);
    } else {
      backlog.feed(h, busy, 2, 0, 600);
      wait_flush(h, q);
      h.write(JF_SHP_REG_QCTRL, 1);
    }
    wait_enabled(h, q);
    backlog.update(h);
    backlog.forget(q);
  }
  h.knobs.deq_ready = 1.0;
  h.require_cover("disable", 40);
  h.require_cover("enable_held", 5);
  check_quiet(h);
}

// Review S12: flushes of an empty queue while seven queues keep the list
// at full op rate
SHP_TEST(dr_s12_empty_flush) {
  h.reset();
  enable_all(h, QUEUES);
  const uint32_t target = QUEUES - 1;
  std::vector<uint32_t> busy;
  for (uint32_t q = 0; q < target; q++) busy.push_back(q);
  Backlog backlog(h);
  uint64_t worst = 0;
  for (int trial = 0; trial < 10; trial++) {
    backlog.feed(h, busy, 3, 0, 0xFFFF);
    h.run(h.pick(0, 40));
    h.write(JF_SHP_REG_QSEL, target);
    WriteTiming time = qctrl_now(h, 0);
    uint64_t start   = time.response;
    while (true) {
      backlog.feed(h, busy, 3, 0, 0xFFFF);
      AxiHandle read = h.axi_read(JF_SHP_REG_QCTRL, true);
      h.run_until([&] { return read->done; }, 2000, "QCTRL read");
      if (!(read->rdata & JF_SHP_QCTRL_FLUSHING)) break;
      if (h.cycle - start > 200000) break;
    }
    worst = std::max(worst, h.cycle - start);
    qctrl_now(h, 1);
  }
  metric(h, "dr_s12_empty_flush flush_cycles_max=%llu bound=%llu", (unsigned long long)worst,
         (unsigned long long)h.model.flush_bound());
  h.require_cover("disable", 10);
  check_quiet(h);
}

// Review S13: the flushed entry sits in a sublist that other queues keep
// writing while the flush waits for its pass
SHP_TEST(dr_s13_busy_row) {
  h.reset();
  enable_all(h, QUEUES);
  const uint32_t target = QUEUES - 1;
  prime(h, target, FAR_GAP, FAR_LENGTH);
  std::vector<uint32_t> busy;
  for (uint32_t q = 0; q < target; q++) busy.push_back(q);
  Backlog backlog(h);
  for (int trial = 0; trial < 10; trial++) {
    h.send(target, 64, 500);
    for (int i = 0; i < 50; i++) {
      backlog.feed(h, busy, 2, 400, 600);
      h.run(16);
    }
    disable(h, target);
    h.write(JF_SHP_REG_QCTRL, 1);
    uint64_t start = h.cycle;
    while (h.cycle - start < 100000) {
      backlog.feed(h, busy, 2, 400, 600);
      if (h.read(JF_SHP_REG_QCTRL) & JF_SHP_QCTRL_ENABLE) break;
    }
  }
  h.require_cover("enable_held", 5);
  check_quiet(h);
}

// Review S14: every flush slot taken by queues whose entries share rows
SHP_TEST(dr_s14_shared_row) {
  h.reset();
  enable_all(h, QUEUES);
  uint32_t count = std::min<uint32_t>(QUEUES, FLUSH_SLOTS);
  for (uint32_t q = 0; q < count; q++) prime(h, q, FAR_GAP, FAR_LENGTH);
  for (int trial = 0; trial < 4; trial++) {
    for (uint32_t q = 0; q < count; q++) h.send(q, 64, 10 + q);
    h.run(HEAD_VISIBLE_MAX + 16);
    for (uint32_t q = 0; q < count; q++) {
      h.write(JF_SHP_REG_QSEL, q);
      h.axi_write(JF_SHP_REG_QCTRL, 0);
      h.axi_write(JF_SHP_REG_QCTRL, 1);
    }
    h.run_until([&] { return h.axi_idle(); }, 400000, "the disables");
    for (uint32_t q = 0; q < count; q++) wait_enabled(h, q);
  }
  h.require_cover("enable_held", 4 * count);
  check_quiet(h);
}

// Review S15: the flushed entry is passed on into a new row and merged back
// with every send of a queue of smaller rank, two moves per send
SHP_TEST(dr_s15_flush_pattern) {
  h.reset();
  enable_all(h, QUEUES);
  const uint32_t stale = ROW_ENTRIES - 1, mover = QUEUES - 1;
  for (uint32_t q = 0; q <= stale; q++) prime(h, q, FAR_GAP, FAR_LENGTH);
  uint64_t moves = 0;
  for (int trial = 0; trial < 4; trial++) {
    for (uint32_t q = 0; q <= stale; q++) h.send(q, 64, 10 * (q + 1));
    h.run(HEAD_VISIBLE_MAX + 16);
    disable(h, stale);
    h.write(JF_SHP_REG_QCTRL, 1);
    size_t from    = h.deq_log.size();
    uint64_t start = h.cycle;
    Backlog backlog(h);
    bool enabled = false;
    while (!enabled && h.cycle - start < 200000) {
      backlog.feed(h, {mover}, 1, 5, 5);
      AxiHandle read = h.axi_read(JF_SHP_REG_QCTRL, true);
      h.run_until([&] { return read->done; }, 2000, "QCTRL read");
      enabled = read->rdata & JF_SHP_QCTRL_ENABLE;
    }
    moves += h.deq_log.size() - from;
    h.knobs.time_mode = TIME_STEP;
    h.knobs.time_step_min = TIME_STEP_MAX;
    h.settle();
    h.knobs.time_mode = TIME_CLOCK;
    h.knobs.time_step_min = 1;
    for (uint32_t q = 0; q <= stale; q++) prime(h, q, FAR_GAP, FAR_LENGTH);
  }
  metric(h, "dr_s15_flush_pattern mover_sends_while_flushing=%llu", (unsigned long long)moves);
  cover(h, "flushed_entry_moved_by_sends", moves);
  h.require_cover("flushed_entry_moved_by_sends", 8);
  check_quiet(h);
}

// An empty walk is done at d + 4 (section 7), and d lies before the B response
constexpr uint64_t EMPTY_FLUSH_CYCLES  = 8;
constexpr uint64_t ENABLE_READ_DELAY   = 120;
constexpr uint64_t SENT_BEFORE_DISABLE = 2000;
constexpr uint64_t EMPTY_BEAT_LIMIT    = 400;

struct DisableTiming {
  uint64_t issue    = 0;
  uint64_t response = 0;
};

// QCTRL write to the queue in QSEL, timed from the cycle it is presented.
// A disable that waits for a flush slot may wait for a whole flush.
DisableTiming timed_qctrl(Harness &h, uint32_t value) {
  DisableTiming timing;
  timing.issue = h.cycle;
  AxiHandle op = h.axi_write(JF_SHP_REG_QCTRL, value, true);
  h.run_until([&] { return op->done; }, 2 * h.model.flush_bound(), "QCTRL write");
  timing.response = op->done ? op->response_cycle : h.cycle;
  return timing;
}

// Polls QCTRL until the flush is over and returns the cycle in which the
// first read showing it over was accepted
uint64_t poll_flush_end(Harness &h, uint64_t limit) {
  uint64_t start = h.cycle;
  while (h.cycle - start < limit) {
    AxiHandle read = h.axi_read(JF_SHP_REG_QCTRL, true);
    h.run_until([&] { return read->done; }, 2000, "QCTRL read");
    if (!(read->rdata & JF_SHP_QCTRL_FLUSHING)) return read->request_cycle;
  }
  h.fail("flush still reported after %llu cycles of polling", (unsigned long long)limit);
  return h.cycle;
}

// Disable of a queue that owns no entry, its enable written at once, QCTRL
// read 120 cycles after the enable and a beat that must then be sent
void empty_flush_trial(Harness &h, uint32_t queue, bool sent_before) {
  const char *what = sent_before ? "sent_2000_before" : "never_used";
  h.write(JF_SHP_REG_QSEL, queue);
  if (sent_before) {
    size_t cursor = h.deq_log.size();
    h.send(queue, 1000, 77);
    Harness::DeqBeat beat{};
    if (next_beat(h, queue, cursor, beat)) {
      int64_t s = select_of(h, beat);
      while (int64_t(h.cycle) < s + int64_t(SENT_BEFORE_DISABLE)) h.tick();
    }
  }

  DisableTiming off = timed_qctrl(h, 0);
  WriteTiming on    = qctrl_now(h, JF_SHP_QCTRL_ENABLE);
  while (h.cycle < on.response + ENABLE_READ_DELAY) h.tick();
  AxiHandle read = h.axi_read(JF_SHP_REG_QCTRL, true);
  h.run_until([&] { return read->done; }, 2000, "QCTRL read");
  uint32_t value = read->rdata;
  if (value != JF_SHP_QCTRL_ENABLE)
    h.fail("%s: QCTRL of queue %u reads %x %llu cycles after the enable, expected 1 with the "
           "empty walk over by d + 4 (section 7)",
           what, queue, value, (unsigned long long)ENABLE_READ_DELAY);
  else
    cover(h, "enable_read_after_empty_flush", 1);

  // A beat of the queue is accepted and sent
  size_t cursor = h.deq_log.size();
  h.send(queue, 64, 5);
  Harness::DeqBeat beat{};
  if (next_beat(h, queue, cursor, beat, EMPTY_BEAT_LIMIT)) cover(h, "beat_after_empty_flush", 1);

  uint64_t over = value & JF_SHP_QCTRL_FLUSHING ? poll_flush_end(h, 2 * h.model.flush_bound())
                                                 : read->request_cycle;
  metric(h, "cc_empty_flush_end trial=%s qctrl_at_120=%x flushing_cycles_at_most=%llu bound=%llu",
         what, value, (unsigned long long)(over - off.response),
         (unsigned long long)EMPTY_FLUSH_CYCLES);
  h.settle();
}

// Eight disables of empty queues back to back, each read EMPTY_FLUSH_CYCLES
// after its response, then a ninth disable that must find a free flush slot
void eight_then_ninth(Harness &h) {
  std::vector<uint32_t> eight;
  for (uint32_t q = QUEUES - FLUSH_SLOTS; q < QUEUES; q++) eight.push_back(q);
  const uint32_t ninth = 0;
  bool reused          = std::find(eight.begin(), eight.end(), ninth) != eight.end();

  uint64_t slowest = 0, late_reads = 0;
  for (uint32_t q : eight) {
    h.write(JF_SHP_REG_QSEL, q);
    DisableTiming off = timed_qctrl(h, 0);
    slowest           = std::max(slowest, off.response - off.issue);
    while (h.cycle < off.response + EMPTY_FLUSH_CYCLES) h.tick();
    AxiHandle read = h.axi_read(JF_SHP_REG_QCTRL, true);
    h.run_until([&] { return read->done; }, 2000, "QCTRL read");
    if (read->rdata & JF_SHP_QCTRL_FLUSHING) late_reads++;
  }
  if (late_reads)
    h.fail("%llu of 8 empty queues still flushing %llu cycles after their disables (section 7)",
           (unsigned long long)late_reads, (unsigned long long)EMPTY_FLUSH_CYCLES);

  // The ninth queue is enabled again first when the build has only 8
  h.write(JF_SHP_REG_QSEL, ninth);
  if (reused) {
    h.write(JF_SHP_REG_QCTRL, JF_SHP_QCTRL_ENABLE);
    uint32_t value = h.read(JF_SHP_REG_QCTRL);
    if (value != JF_SHP_QCTRL_ENABLE)
      h.fail("QCTRL of queue %u reads %x before the ninth disable, expected 1", ninth, value);
  }
  h.read(JF_SHP_REG_STATUS);
  DisableTiming off = timed_qctrl(h, 0);
  uint64_t cycles   = off.response - off.issue;
  metric(h, "cc_empty_flush_end ninth_disable_response=%llu first_eight_max=%llu bound=%llu "
         "late_reads=%llu",
         (unsigned long long)cycles, (unsigned long long)slowest,
         (unsigned long long)(slowest + EMPTY_FLUSH_CYCLES), (unsigned long long)late_reads);

  // The ninth may wait only for the flush of the eighth, which ends within
  // EMPTY_FLUSH_CYCLES of its response
  if (cycles > slowest + EMPTY_FLUSH_CYCLES)
    h.fail("ninth disable answered %llu cycles after it was issued, the eight before it in at "
           "most %llu, and their empty flushes end within %llu cycles (section 7)",
           (unsigned long long)cycles, (unsigned long long)slowest,
           (unsigned long long)EMPTY_FLUSH_CYCLES);
  else
    cover(h, "ninth_disable_prompt", 1);

  for (uint32_t q : eight) {
    h.write(JF_SHP_REG_QSEL, q);
    h.write(JF_SHP_REG_QCTRL, JF_SHP_QCTRL_ENABLE);
  }
  for (uint32_t q : eight) wait_enabled(h, q);
}

// Flushes of queues that own no list entry: one never used, one whose only
// descriptor left 2,000 cycles before the disable, and eight back to back
// ahead of a ninth. Each ends with its empty walk, and a held enable takes
// effect then (section 7).
SHP_TEST(cc_empty_flush_end) {
  h.reset();
  std::vector<uint32_t> used = {1, 2, 0};
  for (uint32_t q = QUEUES - FLUSH_SLOTS; q < QUEUES; q++)
    if (std::find(used.begin(), used.end(), q) == used.end()) used.push_back(q);
  for (uint32_t q : used) {
    h.axi_write(JF_SHP_REG_QSEL, q);
    h.axi_write(JF_SHP_REG_QCTRL, JF_SHP_QCTRL_ENABLE);
  }
  h.run_until([&] { return h.axi_idle(); }, 2000, "queue enables");

  empty_flush_trial(h, 1, false);
  empty_flush_trial(h, 2, true);
  eight_then_ninth(h);
  h.require_cover("enable_read_after_empty_flush", 2);
  h.require_cover("beat_after_empty_flush", 2);
  h.require_cover("ninth_disable_prompt");
  check_quiet(h);
}

// ============================================================================
// Enqueue against the pop, and rates
// ============================================================================

// A second beat of a queue presented around the decision that takes its only
// descriptor. Beats accepted up to s + 2 are linked behind the head, later
// ones are head arrivals after the pop, and none is accepted in s + 3
// (section 6.1). When paced, the head arrival must see the TAT of the send
// that emptied the queue (review S5).
void near_pop_trials(Harness &h, bool paced) {
  h.reset();
  const uint32_t target = 0;
  const uint32_t gap    = 0x4000;
  enable(h, target);
  uint64_t k = calibrate(h, target);
  if (paced) set_rate(h, target, gap, 0);
  std::map<int64_t, uint64_t> offsets;
  for (int trial = 0; trial < 32; trial++) {
    h.settle();
    h.run(paced ? 1600 : h.pick(20, 40));
    size_t cursor = h.deq_log.size();
    h.send(target, 1000, 1);
    h.run_until([&] { return h.enq_fired; }, 1000, "the first beat");
    uint64_t accept = h.cycle - 1;
    int64_t shift   = int64_t(trial % 16) - 2;
    h.pause_enqueue(true);
    h.send(target, 1000, 2);
    while (int64_t(h.cycle) < int64_t(accept + k) + shift) h.tick();
    h.pause_enqueue(false);
    h.run_until([&] { return h.enq_fired; }, 1000, "the second beat");
    uint64_t second = h.cycle - 1;
    Harness::DeqBeat beat{};
    if (!next_beat(h, target, cursor, beat)) break;
    offsets[int64_t(second) - select_of(h, beat)]++;
  }
  h.settle();
  std::string histogram;
  uint64_t linked = 0, after = 0, forwarded = 0;
  for (const auto &item : offsets) {
    histogram += " " + std::to_string(item.first) + ":" + std::to_string(item.second);
    if (item.first >= 1 && item.first <= 2) linked += item.second;
    if (item.first >= 4 && item.first <= 5) after += item.second;
    if (item.first >= 4 && item.first <= 12) forwarded += item.second;
  }
  metric(h, "%s accept_minus_select%s", paced ? "dr_s5_tat_forward" : "cc_enq_last_extract",
         histogram.c_str());
  if (paced) {
    cover(h, "head_arrival_before_tat_write", forwarded);
    h.require_cover("head_arrival_before_tat_write", 4);
  } else {
    cover(h, "beat_linked_before_pop", linked);
    cover(h, "beat_after_last_pop", after);
    h.require_cover("beat_linked_before_pop");
    h.require_cover("beat_after_last_pop");
  }
}

SHP_TEST(cc_enq_last_extract) { near_pop_trials(h, false); }

SHP_TEST(dr_s5_tat_forward) { near_pop_trials(h, true); }

uint32_t beat_length(const Harness::DeqBeat &beat) { return uint32_t((beat.data >> 14) & 0x3FFF); }

// Relative error of the mean rate of a backlogged paced queue over beats
// first to last of the log, all of one queue. The decision times follow the
// TAT, which grows by length x gap per send.
double rate_error(Harness &h, size_t first, size_t last, uint32_t gap) {
  double bytes = 0;
  for (size_t i = first; i < last; i++) bytes += beat_length(h.deq_log[i]);
  double expected = bytes * gap / 4096.0;
  double measured = double(h.timeline.at(uint64_t(select_of(h, h.deq_log[last])) - 1)) -
                    double(h.timeline.at(uint64_t(select_of(h, h.deq_log[first])) - 1));
  return (measured - expected) / expected;
}

void run_paced(Harness &h, Backlog &backlog, uint32_t queue, size_t beats) {
  size_t target = h.deq_log.size() + beats;
  uint64_t start = h.cycle;
  while (h.deq_log.size() < target && h.cycle - start < 2000000) {
    backlog.feed(h, {queue}, 6, 0, 0xFFFF);
    h.run(8);
  }
}

// Rate and burst tolerance rewritten while the queue is backlogged. The rate
// of each phase, measured after a few sends, must follow the new gap.
SHP_TEST(cc_rate_write) {
  h.reset();
  const uint32_t target = 0;
  enable(h, target);
  Backlog backlog(h);
  const double rates[4]  = {0.1, 0.3, 0.15, 0.2};
  const uint32_t taus[4] = {100, 300, 150, 200};
  double worst           = 0;
  for (int phase = 0; phase < 4; phase++) {
    h.run(64);
    backlog.feed(h, {target}, 12, 0, 0xFFFF);
    uint32_t gap = uint32_t(rates[phase] * 4096 + 0.5);
    h.write(JF_SHP_REG_QSEL, target);
    h.write(JF_SHP_REG_QGAP, gap);
    h.write(JF_SHP_REG_QTAU, taus[phase]);
    backlog.update(h);
    if (backlog.waiting[target] >= 2) cover(h, "rate_written_backlogged", 1);
    size_t from = h.deq_log.size();
    run_paced(h, backlog, target, 80);
    double error = rate_error(h, from + 16, from + 76, gap);
    worst        = std::max(worst, error < 0 ? -error : error);
    metric(h, "cc_rate_write phase=%d ns_per_byte=%.2f tau=%u rate_error=%.4f", phase, rates[phase],
           taus[phase], error);
    if (error > 0.03 || error < -0.03)
      h.fail("phase %d: mean rate off by %.2f %% from the gap written (section 5.4)", phase,
             100 * error);
  }
  h.settle();
  h.require_cover("rate_written_backlogged", 4);
}

// Review S6: pacing accuracy of a lone queue with time_ns advancing with the
// clock, over 1,000 descriptors
SHP_TEST(dr_s6_pace_accuracy) {
  h.reset();
  const uint32_t target = 0;
  enable(h, target);
  const uint32_t gap = uint32_t(0.2 * 4096);
  set_rate(h, target, gap, 1000);
  Backlog backlog(h);
  size_t from = h.deq_log.size();
  run_paced(h, backlog, target, 1030);
  double error = rate_error(h, from + 20, from + 1020, gap);
  metric(h, "dr_s6_pace_accuracy descriptors=1000 rate_error=%.5f target=0.001", error);
  if (error > 0.001 || error < -0.001)
    h.fail("mean rate off by %.3f %% over 1,000 descriptors, above 0.1 %%", 100 * error);
  else
    cover(h, "pace_measured", 1);
  h.settle();
  h.require_cover("pace_measured");
}

// Review S2: rate windows with eight backlogged queues, then paced entries of
// small rank becoming eligible among waiting unpaced ones, which checks the
// eligibility lag of section 6.3 at its edge
SHP_TEST(dr_s2_rate_lag) {
  h.reset();
  enable_all(h, QUEUES);
  std::vector<uint32_t> all, unpaced, paced;
  for (uint32_t q = 0; q < QUEUES; q++) {
    all.push_back(q);
    (q % 2 ? paced : unpaced).push_back(q);
  }
  Backlog backlog(h);
  size_t from = h.deq_log.size();
  for (int i = 0; i < 1500; i++) {
    backlog.feed(h, all, 3, 0, 0xFFFF);
    h.run(8);
  }
  check_rate(h, decisions_from(h, from + 16), "dr_s2_saturation");

  for (uint32_t q : paced) set_rate(h, q, 0x400, 0);
  from = h.deq_log.size();
  for (int i = 0; i < 1500; i++) {
    backlog.feed(h, unpaced, 3, 60000, 0xFFFF);
    backlog.feed(h, paced, 2, 0, 999);
    h.run(8);
  }
  // Eligible entries may all be in flight here, so the figures are reported
  check_rate(h, decisions_from(h, from + 16), "dr_s2_paced_mix", false);
  h.settle();
  h.require_cover("order_lag_edge", 20);
}

// Review S11: the SCRUB slot against the lone-queue loop, the idle latency
// and the interval between decisions at saturation
SHP_TEST(dr_s11_scrub_slot) {
  h.reset();
  enable_all(h, QUEUES);
  Backlog backlog(h);

  // Lone queue
  size_t from = h.deq_log.size();
  for (int i = 0; i < 1200; i++) {
    backlog.feed(h, {0}, 6, 0, 0xFFFF);
    h.run(8);
  }
  std::vector<uint64_t> lone = decisions_from(h, from + 16);
  uint64_t lone_worst = 0;
  for (size_t i = 1; i < lone.size(); i++) lone_worst = std::max(lone_worst, lone[i] - lone[i - 1]);
  metric(h, "dr_s11_lone_queue decisions=%zu gap_max=%llu target=16", lone.size(),
         (unsigned long long)lone_worst);
  if (lone_worst > 16)
    h.fail("lone queue sent %llu cycles after its previous send, above 16 (section 6.4)",
           (unsigned long long)lone_worst);
  h.settle();

  // Idle latency at every alignment of the SCRUB grid
  uint64_t latency_worst = 0;
  for (int i = 0; i < 48; i++) {
    h.run(h.pick(20, 60));
    size_t before = h.model.sent_log.size();
    h.send(1, 64, 9);
    h.settle();
    if (h.model.sent_log.size() != before + 1) continue;
    const Model::SentRecord &r = h.model.sent_log.back();
    latency_worst              = std::max(latency_worst, r.first_valid - r.accept);
  }
  metric(h, "dr_s11_idle_latency trials=48 cycles_max=%llu target=24", (unsigned long long)latency_worst);
  if (latency_worst > 24)
    h.fail("idle latency of %llu cycles, above 24 (section 6.4)", (unsigned long long)latency_worst);

  // Saturation
  std::vector<uint32_t> all;
  for (uint32_t q = 0; q < QUEUES; q++) all.push_back(q);
  from = h.deq_log.size();
  for (int i = 0; i < 1500; i++) {
    backlog.feed(h, all, 3, 0, 0xFFFF);
    h.run(8);
  }
  check_rate(h, decisions_from(h, from + 16), "dr_s11_saturation");
  h.settle();
  cover(h, "scrub_alignments", 1);
}

// Review S18: a lone queue paced at 1,024 ns per descriptor, sent one beat
// just after each send, so each beat's INSERT is followed by an empty
// EXTRACT (section 6.3). Every beat must still be sent once its TAT is
// passed. The bound adds the eligibility lag and one lone-queue loop
// (section 6.4) to the cycle in which time_ns reaches the TAT.
SHP_TEST(dr_s18_empty_extract) {
  h.reset();
  const uint32_t queue  = QUEUES - 1;
  const uint32_t length = 64;
  const uint32_t gap    = 16u << 12;
  const int      beats  = 24;
  enable(h, queue);
  set_rate(h, queue, gap, 0);
  h.settle();

  size_t cursor = h.deq_log.size();
  Pacer pacer;
  uint64_t worst = 0;
  int sent       = 0;
  for (int i = 0; i < beats; i++) {
    h.send(queue, length, uint32_t(h.pick(0, 0xFFFF)));
    Harness::DeqBeat beat;
    if (!next_beat(h, queue, cursor, beat, 4000)) break;
    int64_t select = select_of(h, beat);
    if (select < 0) {
      h.fail("beat %d carries a decision time outside the run", i);
      break;
    }
    if (pacer.valid) {
      int64_t due   = int64_t(h.timeline.reaching(pacer.whole()));
      uint64_t late = uint64_t(std::max<int64_t>(select - due, 0));
      worst         = std::max(worst, late);
      if (late > ELIG_LAG + 16)
        h.fail("beat %d selected %llu cycles after time_ns reached its TAT, above %llu", i,
               (unsigned long long)late, (unsigned long long)(ELIG_LAG + 16));
    }
    pacer.send(h.timeline.at(uint64_t(select) - 1), length, gap);
    sent++;
  }
  h.settle();
  metric(h, "dr_s18_empty_extract beats=%d sent=%d late_max=%llu target=%llu", beats, sent,
         (unsigned long long)worst, (unsigned long long)(ELIG_LAG + 16));
  if (sent == beats) cover(h, "paced_beats_after_empty_extracts", uint64_t(sent));
  h.require_cover("paced_beats_after_empty_extracts", beats);
}

// Review S19: the lone-queue loop and the idle latency at every phase of
// the SCRUB grid. The grid runs from reset, so starting each probe at every
// cycle offset modulo the period reaches every alignment.
SHP_TEST(dr_s19_scrub_phase) {
  h.reset();
  const uint32_t period = build_sizes().scrub_period;
  const uint32_t lone   = 0;
  const uint32_t idle   = 1;
  const int      depth  = 20;
  enable(h, lone);
  enable(h, idle);
  h.settle();

  auto align = [&](uint32_t phase) {
    while (h.cycle % period != phase) h.tick();
  };

  // Lone queue
  uint64_t lone_worst = 0, lone_gaps = 0;
  for (uint32_t phase = 0; phase < period; phase++) {
    h.settle();
    align(phase);
    size_t before = h.model.sent_log.size();
    for (int i = 0; i < depth; i++) h.send(lone, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
    h.settle();
    const auto &log = h.model.sent_log;
    if (log.size() != before + depth) {
      h.fail("phase %u: %zu of %d lone-queue beats sent", phase, log.size() - before, depth);
      continue;
    }
    for (size_t i = before + 1; i < log.size(); i++) {
      uint64_t gap = log[i].decision - log[i - 1].decision;
      lone_gaps++;
      if (gap > lone_worst) lone_worst = gap;
      if (gap > 16)
        h.fail("phase %u: lone queue sent %llu cycles after its previous send, above 16 "
               "(section 6.4)",
               phase, (unsigned long long)gap);
    }
  }
  metric(h, "dr_s19_lone_queue phases=%u gaps=%llu gap_max=%llu target=16", period,
         (unsigned long long)lone_gaps, (unsigned long long)lone_worst);

  // Idle latency
  uint64_t latency_worst = 0;
  for (uint32_t phase = 0; phase < period; phase++) {
    h.settle();
    h.run(QUIET_CYCLES);
    align(phase);
    size_t before = h.model.sent_log.size();
    h.send(idle, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
    h.settle();
    if (h.model.sent_log.size() != before + 1) {
      h.fail("phase %u: the idle beat was not sent", phase);
      continue;
    }
    const Model::SentRecord &r = h.model.sent_log.back();
    uint64_t cycles            = r.first_valid - r.accept;
    latency_worst              = std::max(latency_worst, cycles);
    if (cycles > 24)
      h.fail("phase %u: idle latency of %llu cycles, above 24 (section 6.4)", phase,
             (unsigned long long)cycles);
  }
  metric(h, "dr_s19_idle_latency phases=%u cycles_max=%llu target=24", period,
         (unsigned long long)latency_worst);
  cover(h, "scrub_phases", period);
  h.require_cover("scrub_phases", period);
}

// Review S20: EXTRACTs back to back with no INSERT. Half the queues hold one
// unpaced descriptor each, loaded under PAUSE. The list makes one op every 4
// cycles, and a SCRUB is owed every period on a fixed grid and taken at most
// 44 cycles after its grid point (section 6.4), so two SCRUBs are at most
// one period plus 44 cycles apart and no run of decisions 4 cycles apart
// lasts longer than that.
SHP_TEST(dr_s20_scrub_no_insert) {
  h.reset();
  const uint32_t count  = QUEUES / 2;
  const uint64_t period = build_sizes().scrub_period;
  const uint64_t span   = period + 44;
  enable_all(h, count);
  pause(h, true);
  for (uint32_t q = 0; q < count; q++) h.send(q, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
  h.run_until([&] { return h.enq_idle() && h.model.responses_seen() == h.model.accepted_beats(); },
              200000, "the beats");
  h.run(build_sizes().head_visible_max + 16);

  size_t from = h.deq_log.size();
  pause(h, false);
  h.run_until([&] { return h.deq_log.size() >= from + count; }, 200000, "the sends");
  std::vector<uint64_t> decisions = decisions_from(h, from);

  // Runs of decisions 4 cycles apart, from the first to the last decision
  uint64_t run_worst = 0, run_start = 0, slots = 0;
  for (size_t i = 1; i < decisions.size(); i++) {
    uint64_t gap = decisions[i] - decisions[i - 1];
    if (gap <= 4) {
      run_worst = std::max(run_worst, decisions[i] - decisions[run_start]);
    } else {
      run_start = i;
      slots++;
    }
  }
  metric(h, "dr_s20_scrub_no_insert decisions=%zu run_max=%llu open_slots=%llu target=%llu",
         decisions.size(), (unsigned long long)run_worst, (unsigned long long)slots,
         (unsigned long long)span);
  if (decisions.size() != count)
    h.fail("%zu of %u descriptors sent", decisions.size(), count);
  if (run_worst > span)
    h.fail("EXTRACTs back to back for %llu cycles with no slot for a SCRUB, above %llu "
           "(section 6.4)",
           (unsigned long long)run_worst, (unsigned long long)span);
  check_rate(h, decisions, "dr_s20_scrub_no_insert");
  h.settle();
  cover(h, "scrub_slots_without_insert", slots);
  h.require_cover("scrub_slots_without_insert", decisions.size() * 4 / (period + 44));
}

// Review S8: bursts of head arrivals against reinserts while the dequeue
// stream stalls and resumes
SHP_TEST(dr_s8_ha_burst) {
  h.reset();
  enable_all(h, QUEUES);
  std::vector<uint32_t> deep, single;
  for (uint32_t q = 0; q < QUEUES; q++) (q < QUEUES / 2 ? deep : single).push_back(q);
  Backlog backlog(h);
  for (int burst = 0; burst < 120; burst++) {
    h.knobs.deq_ready = burst % 2 ? 1.0 : 0.0;
    for (int i = 0; i < 40; i++) {
      backlog.feed(h, deep, 4, 0, 0xFFFF);
      backlog.feed(h, single, 1, 0, 0xFFFF);
      h.run(4);
    }
  }
  h.knobs.deq_ready = 1.0;
  h.settle();
  h.require_cover("head_arrival", 500);
  h.require_cover("reinsert", 500);
}

// Review S16: QUEUE_COUNT lowered below backlogged queues. Their descriptors
// are still sent and their new beats get BAD_QUEUE (section 3.3).
SHP_TEST(dr_s16_queue_count) {
  h.reset();
  enable_all(h, QUEUES);
  std::vector<uint32_t> all;
  for (uint32_t q = 0; q < QUEUES; q++) all.push_back(q);
  Backlog backlog(h);
  for (int i = 0; i < 100; i++) {
    backlog.feed(h, all, 3, 0, 0xFFFF);
    h.run(8);
  }
  h.knobs.deq_ready = 0.2;
  h.run(64);
  h.write(JF_SHP_REG_QUEUE_COUNT, QUEUES / 2);
  uint64_t written = h.cycle;
  for (uint32_t q = QUEUES / 2; q < QUEUES; q++) h.send(q, 64, 1);
  h.knobs.deq_ready = 1.0;
  h.run(2000);
  uint64_t late = 0;
  for (const auto &beat : h.deq_log)
    if (beat.cycle > written && beat_queue(beat) >= QUEUES / 2) late++;
  metric(h, "dr_s16_queue_count sent_above_count_after_write=%llu", (unsigned long long)late);
  cover(h, "sent_above_queue_count", late);
  h.write(JF_SHP_REG_QSEL, QUEUES - 1);
  h.read(JF_SHP_REG_QDROPPED);
  h.read(JF_SHP_REG_QUEUE_COUNT);
  h.write(JF_SHP_REG_QUEUE_COUNT, QUEUES);
  h.settle();
  h.require_cover("sent_above_queue_count");
  h.require_cover("status_BAD_QUEUE", QUEUES / 2);
}

// Access rules of section 8.1 while QSEL is at or above the queue limit:
// every per-queue access, read or write, returns SLVERR and has no effect,
// and every global register is still read and written as usual. The
// expected response of each access is taken from the rule itself and also
// checked by the harness against the model, which gives the read values.
// The out-of-range values include ones whose low bits name a queue in use,
// so an access that reached a queue would change one the test watches.
const uint32_t PER_QUEUE_REGS[] = {JF_SHP_REG_QCTRL, JF_SHP_REG_QGAP,  JF_SHP_REG_QTAU,
                                   JF_SHP_REG_QCAP,  JF_SHP_REG_QDEPTH, JF_SHP_REG_QSENT,
                                   JF_SHP_REG_QDROPPED};
const uint32_t GLOBAL_READS[]   = {JF_SHP_REG_ID,           JF_SHP_REG_STATUS,
                                   JF_SHP_REG_CONTROL,      JF_SHP_REG_QUEUE_COUNT,
                                   JF_SHP_REG_LIST_COUNT,   JF_SHP_REG_FREE_COUNT,
                                   JF_SHP_REG_FLUSH_STATUS, JF_SHP_REG_CNT_ACCEPTED,
                                   JF_SHP_REG_CNT_QFULL,    JF_SHP_REG_CNT_SFULL,
                                   JF_SHP_REG_CNT_BADQ,     JF_SHP_REG_CNT_DISABLED,
                                   JF_SHP_REG_CNT_SENT,     JF_SHP_REG_CNT_STALE,
                                   JF_SHP_REG_CNT_SCRUBBED, JF_SHP_REG_CNT_FLUSHED,
                                   JF_SHP_REG_QSEL};
constexpr int RESP_OKAY   = 0;
constexpr int RESP_SLVERR = 2;

void expect_resp(Harness &h, const char *what, uint32_t addr, uint32_t qsel, int seen,
                 int expected) {
  if (seen == expected) {
    cover(h, expected == RESP_SLVERR ? "bad_qsel_slverr" : "bad_qsel_okay", 1);
    return;
  }
  h.fail("%s of offset %03x with QSEL %u (queue limit %u) answered %d, expected %s (section 8.1)",
         what, addr, qsel, QUEUES, seen, expected == RESP_SLVERR ? "SLVERR" : "OKAY");
}

// One round of accesses with QSEL at value, which must be out of range
void bad_qsel_round(Harness &h, uint32_t value) {
  const uint32_t field = value & 0x3FFF;
  expect_resp(h, "write", JF_SHP_REG_QSEL, field, h.write(JF_SHP_REG_QSEL, value), RESP_OKAY);
  int resp      = -1;
  uint32_t back = h.read(JF_SHP_REG_QSEL, &resp);
  expect_resp(h, "read", JF_SHP_REG_QSEL, field, resp, RESP_OKAY);
  if (back != field)
    h.fail("QSEL reads %u after a write of %08x, expected %u (section 8.3)", back, value, field);

  // Per-queue registers: reads first, then writes of values that would show
  // on the aliased queue (enable, pace, a cap of 1), then reads again
  for (uint32_t addr : PER_QUEUE_REGS) {
    h.read(addr, &resp);
    expect_resp(h, "read", addr, field, resp, RESP_SLVERR);
  }
  const uint32_t data[] = {JF_SHP_QCTRL_ENABLE, 0x123456, 0x654321, 1, 5, 7, 9};
  for (size_t i = 0; i < sizeof(data) / sizeof(data[0]); i++)
    expect_resp(h, "write", PER_QUEUE_REGS[i], field, h.write(PER_QUEUE_REGS[i], data[i]),
                RESP_SLVERR);
  expect_resp(h, "write", JF_SHP_REG_QCTRL, field, h.write(JF_SHP_REG_QCTRL, 0), RESP_SLVERR);
  for (uint32_t addr : PER_QUEUE_REGS) {
    h.read(addr, &resp);
    expect_resp(h, "read", addr, field, resp, RESP_SLVERR);
  }

  // Global registers: every read, a writable register written and read
  // back, a read-only one written, an offset not listed
  for (uint32_t addr : GLOBAL_READS) {
    h.read(addr, &resp);
    expect_resp(h, "read", addr, field, resp, RESP_OKAY);
  }
  expect_resp(h, "write", JF_SHP_REG_QUEUE_COUNT, field,
              h.write(JF_SHP_REG_QUEUE_COUNT, QUEUES - 1), RESP_OKAY);
  uint32_t count = h.read(JF_SHP_REG_QUEUE_COUNT, &resp);
  expect_resp(h, "read", JF_SHP_REG_QUEUE_COUNT, field, resp, RESP_OKAY);
  if (count != QUEUES - 1)
    h.fail("QUEUE_COUNT reads %u after a write of %u with QSEL %u", count, QUEUES - 1, field);
  expect_resp(h, "write", JF_SHP_REG_QUEUE_COUNT, field, h.write(JF_SHP_REG_QUEUE_COUNT, QUEUES),
              RESP_OKAY);
  expect_resp(h, "write", JF_SHP_REG_CNT_SENT, field, h.write(JF_SHP_REG_CNT_SENT, 0), RESP_OKAY);
  h.read(JF_SHP_REG_QSEL + 0x20, &resp);
  expect_resp(h, "read", JF_SHP_REG_QSEL + 0x20, field, resp, RESP_SLVERR);
}

SHP_TEST(cc_bad_qsel) {
  h.reset();
  // Queue 0 backlogged under PAUSE, queue 1 enabled and empty, queue
  // QUEUES - 1 left disabled
  const uint32_t held = 0, open = 1, off = QUEUES - 1;
  enable(h, held);
  enable(h, open);
  pause(h, true);
  for (int i = 0; i < 3; i++) h.send(held, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
  h.run_until([&] { return h.enq_idle() && h.model.responses_seen() == h.model.accepted_beats(); },
              20000, "the backlog beats");

  // Out of range: the limit plus queue 0 and plus queue 1, 0x2000 plus the
  // last queue, the top of the field, and the limit plus queue 0 written
  // with bits above the field set
  const uint32_t values[] = {QUEUES + held, QUEUES + open, 0x2000 + off, 0x3FFF,
                             0xFFFF0000u | (QUEUES + held)};
  for (uint32_t value : values) bad_qsel_round(h, value);

  // PAUSE written and cleared with QSEL out of range: the backlog is sent
  int resp = -1;
  h.write(JF_SHP_REG_QSEL, QUEUES);
  size_t from = h.deq_log.size();
  expect_resp(h, "write", JF_SHP_REG_CONTROL, QUEUES, h.write(JF_SHP_REG_CONTROL, 0), RESP_OKAY);
  h.run_until([&] { return h.deq_log.size() >= from + 3; }, 20000,
              "the backlog after PAUSE cleared");

  // The queues the rounds aliased kept their state: queue 0 still enabled
  // and sending, queue 1 enabled, queue QUEUES - 1 disabled, caps and pacing
  // unchanged. The model gives every value read here.
  for (uint32_t q : {held, open, off}) {
    h.write(JF_SHP_REG_QSEL, q);
    for (uint32_t addr : PER_QUEUE_REGS) {
      h.read(addr, &resp);
      expect_resp(h, "read", addr, q, resp, RESP_OKAY);
    }
  }
  h.send(held, 64, 10);
  h.send(open, 64, 20);
  h.send(off, 64, 30);
  h.settle();
  h.require_cover("bad_qsel_slverr", 5 * (2 * 7 + 8 + 1));
  h.require_cover("bad_qsel_okay", 5 * 23 + 1 + 21);
  h.require_cover("status_DISABLED", 1);
  h.require_cover("read_checked", 100);
}

// All 4,096 queues backlogged, two descriptors each: the list full, then the
// rate of section 6.4 while it drains
SHP_TEST(cc_all_queues) {
  h.reset();
  enable_all(h, QUEUES);
  pause(h, true);
  for (uint32_t round = 0; round < 2; round++)
    for (uint32_t q = 0; q < QUEUES; q++) h.send(q, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
  h.run_until([&] { return h.enq_idle() && h.model.responses_seen() == h.model.accepted_beats(); },
              200000, "the beats");
  h.run(HEAD_VISIBLE_MAX + 16);
  uint32_t listed = h.read(JF_SHP_REG_LIST_COUNT);
  metric(h, "cc_all_queues list_count=%u", listed);
  if (listed != QUEUES)
    h.fail("LIST_COUNT reads %u with every queue backlogged under PAUSE, expected %u", listed, QUEUES);
  else
    cover(h, "all_queues_listed", 1);
  size_t from = h.deq_log.size();
  pause(h, false);
  h.run_until([&] { return h.deq_log.size() >= from + QUEUES; }, 200000, "the first sends");
  check_rate(h, decisions_from(h, from + 16), "cc_all_queues");
  h.settle();
  h.require_cover("all_queues_listed");
}

// Section 6.4 figures and the stimulus of the competing-insert case
constexpr uint64_t RATE_GAP_MAX      = 12;
constexpr uint64_t RATE_WINDOW       = 256;
constexpr uint64_t RATE_WINDOW_MIN   = 28;
constexpr uint32_t COMPETING_QUEUES  = 1024;
constexpr uint32_t COMPETING_GROUP   = 16;
constexpr uint64_t COMPETING_CYCLES  = 70000;
constexpr uint64_t COMPETING_WINDOWS = 20000;

// Cycles of m_deq_tready high before a cycle counts. The stream must also
// have been idle and ready once in the stretch, so the output FIFO has
// drained whatever its depth.
constexpr uint64_t READY_HISTORY = 64;

struct RateFigures {
  uint64_t gaps        = 0;
  uint64_t gap_max     = 0;
  uint64_t gap_before  = 0;
  uint64_t gap_from    = 0;
  uint64_t gap_to      = 0;
  uint64_t windows     = 0;
  uint64_t window_min  = UINT64_MAX;
  uint64_t window_from = 0;
};

// Decisions of cycles start to end, checked where the block may not idle:
// some entry is certainly visible and certainly eligible (sections 6.2 and
// 6.3) in every cycle of the span, and the stream has drained and stayed
// ready. Ready and idle hold the stream's state of each cycle from start.
RateFigures waiting_rate(Harness &h, const std::vector<uint64_t> &decisions, uint64_t start,
                         uint64_t end, const std::vector<uint8_t> &ready,
                         const std::vector<uint8_t> &idle) {
  uint64_t span = end - start;
  std::vector<int64_t> change(span + 1, 0);
  for (const Model::EntryRecord &r : h.model.entry_log) {
    uint64_t from = std::max(h.model.waits_from(r), start);
    uint64_t to   = std::min(r.taken, end);
    if (from >= to) continue;
    change[from - start]++;
    change[to - start]--;
  }

  // Prefix counts of cycles that do not qualify and of decisions
  std::vector<uint64_t> unfit(span + 1, 0), decided(span + 1, 0);
  int64_t waiting = 0;
  uint64_t run    = 0;
  bool drained    = false;
  size_t next     = 0;
  for (uint64_t i = 0; i < span; i++) {
    waiting += change[i];
    if (ready[i]) {
      run++;
    } else {
      run     = 0;
      drained = false;
    }
    if (ready[i] && idle[i]) drained = true;
    bool fit     = waiting > 0 && run > READY_HISTORY && drained;
    unfit[i + 1] = unfit[i] + (fit ? 0 : 1);
    uint64_t count = 0;
    while (next < decisions.size() && decisions[next] == start + i) {
      count++;
      next++;
    }
    decided[i + 1] = decided[i] + count;
  }

  RateFigures f;
  for (size_t j = 1; j + 1 < decisions.size(); j++) {
    uint64_t a = decisions[j] - start, b = decisions[j + 1] - start;
    if (unfit[b] - unfit[a + 1] != 0) continue;
    f.gaps++;
    if (b - a > f.gap_max) {
      f.gap_max    = b - a;
      f.gap_before = decisions[j - 1];
      f.gap_from   = decisions[j];
      f.gap_to     = decisions[j + 1];
    }
  }
  for (uint64_t w = 0; w + RATE_WINDOW <= span; w++) {
    if (unfit[w + RATE_WINDOW] - unfit[w] != 0) continue;
    f.windows++;
    uint64_t count = decided[w + RATE_WINDOW] - decided[w];
    if (count < f.window_min) {
      f.window_min  = count;
      f.window_from = start + w;
    }
  }
  return f;
}

// Decision rate with head arrivals and reinserts competing: 1,024 queues, a
// quarter of them paced, random beats at up to one every other cycle with
// 30 % of them on 16 queues, and the dequeue stream ready for long stretches.
// The stalls between them let the list grow to hundreds of entries.
SHP_TEST(cc_rate_competing) {
  h.reset();
  h.model.log_entries = true;
  std::vector<uint32_t> queues;
  for (uint32_t q = 0; q < QUEUES; q++) queues.push_back(q);
  std::shuffle(queues.begin(), queues.end(), h.rng);
  queues.resize(std::min(COMPETING_QUEUES, QUEUES));
  const uint32_t group = std::min<uint32_t>(COMPETING_GROUP, uint32_t(queues.size()));

  // Every fourth queue paced
  for (size_t i = 0; i < queues.size(); i++) {
    h.axi_write(JF_SHP_REG_QSEL, queues[i]);
    if (i % 4 == 0) {
      h.axi_write(JF_SHP_REG_QGAP, uint32_t(h.pick(1, GAP_ONE_NS)));
      h.axi_write(JF_SHP_REG_QTAU, uint32_t(h.pick(0, 19999)));
    }
    h.axi_write(JF_SHP_REG_QCTRL, JF_SHP_QCTRL_ENABLE);
  }
  h.run_until([&] { return h.axi_idle(); }, 200000, "queue setup");

  // Traffic, with no register access until it ends
  uint64_t start = h.cycle, last_accept = 0;
  uint64_t flip  = start + h.pick(2000, 10000);
  bool ready     = true;
  size_t from    = h.deq_log.size();
  std::vector<uint8_t> ready_log, idle_log;
  while (h.cycle < start + COMPETING_CYCLES) {
    if (h.cycle >= flip) {
      ready = !ready;
      flip  = h.cycle + (ready ? h.pick(2000, 10000) : h.pick(500, 4000));
    }
    h.knobs.deq_ready = ready ? 1.0 : 0.0;
    if (h.enq_idle() && h.cycle >= last_accept + 2) {
      uint32_t q = h.chance(0.3) ? queues[h.pick(0, group - 1)] : queues[h.pick(0, queues.size() - 1)];
      h.send(q, uint32_t(h.pick(0, 1999)), uint32_t(h.pick(0, 0xFFFF)));
    }
    h.tick();
    if (h.enq_fired) last_accept = h.cycle - 1;
    ready_log.push_back(h.deq_ready_seen);
    idle_log.push_back(h.deq_idle_seen);
  }
  uint64_t end      = h.cycle;
  h.knobs.deq_ready = 1.0;
  uint32_t listed   = h.read(JF_SHP_REG_LIST_COUNT);
  drain_fast(h, 2000000);

  std::vector<uint64_t> decisions;
  for (size_t i = from; i < h.deq_log.size(); i++) {
    int64_t s = select_of(h, h.deq_log[i]);
    if (s >= int64_t(start) && s < int64_t(end)) decisions.push_back(uint64_t(s));
  }
  RateFigures f = waiting_rate(h, decisions, start, end, ready_log, idle_log);
  metric(h, "cc_rate_competing seed=%llu decisions=%zu list_count=%u gaps_checked=%llu gap_max=%llu "
         "windows_checked=%llu window256_min=%llu target_gap=%llu target_window=%llu",
         (unsigned long long)h.seed, decisions.size(), listed, (unsigned long long)f.gaps,
         (unsigned long long)f.gap_max, (unsigned long long)f.windows,
         (unsigned long long)(f.windows ? f.window_min : 0), (unsigned long long)RATE_GAP_MAX,
         (unsigned long long)RATE_WINDOW_MIN);
  if (f.windows < COMPETING_WINDOWS)
    h.fail("only %llu windows of 256 cycles with eligible entries waiting, the check needs %llu",
           (unsigned long long)f.windows, (unsigned long long)COMPETING_WINDOWS);
  if (f.gap_max > RATE_GAP_MAX)
    h.fail("EXTRACTs selected in cycles %llu, %llu and then %llu, %llu apart while eligible "
           "entries waited (section 6.4)",
           (unsigned long long)f.gap_before, (unsigned long long)f.gap_from,
           (unsigned long long)f.gap_to, (unsigned long long)f.gap_max);
  if (f.windows && f.window_min < RATE_WINDOW_MIN)
    h.fail("%llu decisions in the 256 cycles from cycle %llu while eligible entries waited, "
           "below %llu (section 6.4)",
           (unsigned long long)f.window_min, (unsigned long long)f.window_from,
           (unsigned long long)RATE_WINDOW_MIN);
  h.require_cover("head_arrival", 2000);
  h.require_cover("reinsert", 5000);
  h.require_cover("order_compared", 5000);
}

// ============================================================================
// Reset
// ============================================================================

// Resets under traffic with a flush walking, an enable held and register
// accesses in flight. The model checks the registers read after each one.
SHP_TEST(cc_reset_traffic) {
  h.reset();
  uint64_t busy_resets = 0;
  for (int round = 0; round < 6; round++) {
    enable_all(h, QUEUES);
    set_rate(h, 1, 0x800, 200);
    std::vector<uint32_t> all;
    for (uint32_t q = 0; q < QUEUES; q++) all.push_back(q);
    Backlog backlog(h);
    h.knobs.deq_ready = 0.5;
    for (int i = 0; i < 100; i++) {
      backlog.feed(h, all, 3, 0, 0xFFFF);
      h.run(4);
    }
    uint32_t target = uint32_t(h.pick(0, QUEUES - 1));
    h.write(JF_SHP_REG_QSEL, target);
    h.write(JF_SHP_REG_QCTRL, 0);
    h.axi_write(JF_SHP_REG_QCTRL, 1);
    h.axi_read(JF_SHP_REG_CNT_ACCEPTED);
    backlog.feed(h, all, 3, 0, 0xFFFF);
    h.run(h.pick(0, 30));
    bool busy = h.model.responses_seen() < h.model.accepted_beats() ||
                h.model.accept_responses() > h.model.beats_sent() + h.model.discarded();
    if (busy) busy_resets++;
    h.knobs.deq_ready = 1.0;
    h.reset(int(h.pick(1, 8)));
    h.read(JF_SHP_REG_LIST_COUNT);
    h.read(JF_SHP_REG_FREE_COUNT);
    h.read(JF_SHP_REG_CNT_ACCEPTED);
    h.read(JF_SHP_REG_CNT_STALE);
    h.read(JF_SHP_REG_FLUSH_STATUS);
    h.read(JF_SHP_REG_STATUS);
    h.write(JF_SHP_REG_QSEL, target);
    h.read(JF_SHP_REG_QCTRL);
    h.read(JF_SHP_REG_QDEPTH);
    h.read(JF_SHP_REG_QDROPPED);
  }
  enable_all(h, QUEUES);
  for (uint32_t q = 0; q < QUEUES; q++) h.send(q, 64, q);
  h.settle();
  metric(h, "cc_reset_traffic resets=6 with_work_in_flight=%llu", (unsigned long long)busy_resets);
  cover(h, "reset_with_work_in_flight", busy_resets);
  h.require_cover("reset_with_work_in_flight", 4);
}

}  // namespace jf_shp
