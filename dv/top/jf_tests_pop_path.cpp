// ============================================================================
// jf_tests_pop_path.cpp : pop path and SRPT refill key tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vjf_pifo_top.h"
#include "jf_harness.h"
#include "jf_test_steps.h"

namespace jf {

// ============================================================================
// Helpers
// ============================================================================

// Queue numbers spread over the tree at full size
static uint32_t queue_id(uint32_t slot) { return SMALL_BUILD ? slot : (slot * 4099 + 17) & 0x3FFF; }

static std::string histogram_text(const std::map<int, int> &histogram) {
  std::string text;
  for (auto &item : histogram) {
    char cell[32];
    snprintf(cell, sizeof(cell), "%s%d:%d", text.empty() ? "" : ",", item.first, item.second);
    text += cell;
  }
  return text;
}

// ============================================================================
// Tracked traffic
// ============================================================================

namespace {

// Beats sent through a Traffic object get their acceptance cycle from the
// enqueue port and their pop from the model's pop log. Every cycle of a
// tracked phase must run through step().
struct TrackedBeat {
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint64_t accept;
  bool     accepted;
  long     pop;
};

class Traffic {
public:
  explicit Traffic(Harness &h) : h_(h) {
    h_.model().record_pops    = true;
    h_.model().record_inserts = true;
    h_.model().pop_log.clear();
    h_.model().insert_log.clear();
  }

  size_t send(uint32_t queue, uint32_t length, uint32_t rank = 0) {
    uint32_t handle = h_.send(queue, length, rank);
    beats.push_back(TrackedBeat{queue, length, handle, 0, false, -1});
    waiting_[handle]    = beats.size() - 1;
    by_handle_[handle]  = beats.size() - 1;
    outstanding_[queue]++;
    return beats.size() - 1;
  }

  void step() {
    const Model &m   = h_.model();
    uint64_t pops    = m.live_pops_total + m.stale_pops_total;
    uint64_t stale   = m.stale_pops_total;
    h_.tick();
    uint64_t cycle = h_.cycle - 1;
    if (h_.enq_fired_now) {
      uint32_t handle = uint32_t(h_.dut()->s_enq_tdata >> 28) & 0xFFFF;
      auto it         = waiting_.find(handle);
      if (it != waiting_.end()) {
        beats[it->second].accept   = cycle;
        beats[it->second].accepted = true;
        waiting_.erase(it);
      }
    }
    if (m.live_pops_total + m.stale_pops_total != pops) pop_cycles.push_back(cycle);
    if (m.stale_pops_total != stale) stale_cycles.push_back(cycle);
    collect();
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  // Runs up to cycle end, calling at() before each cycle
  void until(uint64_t end, const std::function<void(uint64_t)> &at) {
    while (h_.cycle < end) {
      at(h_.cycle);
      step();
    }
  }

  void accept_all(uint64_t limit = 2000) {
    for (uint64_t i = 0; i < limit && !waiting_.empty(); i++) step();
    if (!waiting_.empty()) h_.fail("%zu tracked beats were never accepted", waiting_.size());
  }

  bool drain(uint64_t limit = 20000) {
    for (uint64_t i = 0; i < limit; i++) {
      if (waiting_.empty() && h_.enq_waiting() == 0 && h_.model().idle() && h_.axi_idle()) break;
      step();
    }
    bool done = h_.settle(limit);
    collect();
    return done;
  }

  // Fails for every accepted beat that never reached the dequeue stream
  void expect_all_left() {
    for (const TrackedBeat &b : beats) {
      if (b.accepted && b.pop < 0)
        h_.fail("descriptor of queue %u handle %u was accepted in cycle %llu and never popped",
                b.queue, b.handle, (unsigned long long)b.accept);
    }
  }

  uint64_t commit(size_t beat) const { return beats[beat].accept + COMMIT_DELAY; }
  bool popped(size_t beat) const { return beats[beat].pop >= 0; }
  const Model::PopRecord &pop(size_t beat) const {
    return h_.model().pop_log[size_t(beats[beat].pop)];
  }
  uint64_t pop_cycle(size_t beat) const { return pop(beat).cycle; }
  int outstanding(uint32_t queue) const {
    auto it = outstanding_.find(queue);
    return it == outstanding_.end() ? 0 : it->second;
  }
  bool popped_in(uint64_t cycle) const {
    return std::binary_search(pop_cycles.begin(), pop_cycles.end(), cycle);
  }

  std::vector<TrackedBeat> beats;
  std::vector<uint64_t>    pop_cycles;
  std::vector<uint64_t>    stale_cycles;

private:
  void collect() {
    const auto &log = h_.model().pop_log;
    for (; seen_ < log.size(); seen_++) {
      auto it = by_handle_.find(log[seen_].handle);
      if (it == by_handle_.end()) continue;
      TrackedBeat &b = beats[it->second];
      if (b.queue != log[seen_].queue || b.pop >= 0) continue;
      b.pop = long(seen_);
      outstanding_[b.queue]--;
    }
  }

  Harness &h_;
  std::map<uint32_t, size_t> waiting_;
  std::map<uint32_t, size_t> by_handle_;
  std::map<uint32_t, int>    outstanding_;
  size_t seen_ = 0;
};

struct KeyCheck {
  uint64_t checked = 0;
  uint64_t refills = 0;
};

}  // namespace

// ============================================================================
// SRPT keys
// ============================================================================

// Key of every live pop of one queue under SRPT, worked out from the
// acceptance cycles of its beats and the cycles of its pops. A descriptor
// that committed before the pop of the one ahead of it entered with the
// REPLACE of that pop and carries the backlog left behind. Any other entered
// as a head arrival with its own units. The queue must be empty, and stay
// unflushed, from beat first on.
static KeyCheck check_srpt_keys(Harness &h, const Traffic &traffic, uint32_t queue, size_t first) {
  KeyCheck result;
  std::vector<size_t> list;
  for (size_t i = first; i < traffic.beats.size(); i++)
    if (traffic.beats[i].queue == queue && traffic.beats[i].accepted) list.push_back(i);

  for (size_t n = 0; n < list.size(); n++) {
    size_t beat = list[n];
    if (!traffic.popped(beat)) continue;
    uint32_t expected = units_of(traffic.beats[beat].length);
    bool     refill   = false;
    if (n > 0) {
      if (!traffic.popped(list[n - 1])) continue;
      uint64_t before = traffic.pop_cycle(list[n - 1]);
      if (traffic.commit(beat) < before) {
        uint64_t backlog = 0;
        for (size_t k = n; k < list.size() && traffic.commit(list[k]) < before; k++)
          backlog += units_of(traffic.beats[list[k]].length);
        expected = uint32_t(std::min<uint64_t>(backlog, SRPT_MAX));
        refill   = true;
      }
    }
    uint32_t key = traffic.pop(beat).key & 0xFFFF;
    result.checked++;
    if (refill) result.refills++;
    if (key != expected)
      h.fail("SRPT key of queue %u handle %u popped in cycle %llu is %u, expected %u as %s",
             queue, traffic.beats[beat].handle, (unsigned long long)traffic.pop_cycle(beat), key,
             expected, refill ? "the backlog after the pop ahead" : "a head arrival");
  }
  return result;
}

static KeyCheck check_srpt_queues(Harness &h, const Traffic &traffic) {
  std::set<uint32_t> queues;
  for (const TrackedBeat &b : traffic.beats) queues.insert(b.queue);
  KeyCheck total;
  for (uint32_t q : queues) {
    KeyCheck one = check_srpt_keys(h, traffic, q, 0);
    total.checked += one.checked;
    total.refills += one.refills;
  }
  return total;
}

// Cycles from a credit return that ends a zero balance to the pop it grants
static int64_t release_latency(Harness &h, uint32_t filler, uint32_t queue) {
  exhaust_credits(h, filler);
  Traffic traffic(h);
  traffic.send(queue, 64);
  traffic.accept_all();
  traffic.run(20);
  expect(h, traffic.pop_cycles.empty(), "a pop was granted with a zero credit balance");
  uint64_t release = h.cycle;
  h.mac_return(255);
  while (traffic.pop_cycles.empty() && h.cycle < release + 200) traffic.step();
  traffic.drain();
  if (traffic.pop_cycles.empty()) {
    h.fail("no pop followed a credit return");
    return 4;
  }
  int64_t latency = int64_t(traffic.pop_cycles.front() - release);
  printf("INFO credit return to pop %lld cycles\n", (long long)latency);
  return latency;
}

// ============================================================================
// Link one cycle before the pop of a lone descriptor
// ============================================================================

// The target queue holds only C. D commits around the pop of C, sweeping
// from four cycles before to three after the cycle ahead of the pop, and E
// follows D. Queues A and B hold 12 packets of 12 and 14 units, more than
// the target's backlog and enough to outlast the arrival of E, so SRPT must
// send E before the last packets of A and B. Up to two zero-unit queues pop
// ahead of C, so its pop also falls in a run of back-to-back pops.
JF_TEST(pp1_srpt_link_before_pop) {
  h.reset();
  h.set_policy(POL_SRPT);
  const uint32_t filler   = queue_id(0);
  const uint32_t queue_a  = queue_id(1);
  const uint32_t queue_b  = queue_id(2);
  const uint32_t leads[2] = {queue_id(3), queue_id(4)};
  const uint32_t target   = queue_id(5);
  int64_t latency         = release_latency(h, filler, target);

  std::map<int, int> histogram;
  std::map<int, int> critical;
  uint64_t refills = 0;
  int round        = 0;
  for (int lead = 0; lead <= 2; lead++) {
    for (int gap : {1, 2, 4}) {
      for (int offset = -4; offset <= 3; offset++, round++) {
        exhaust_credits(h, filler);
        Traffic traffic(h);
        for (int i = 0; i < 12; i++) {
          traffic.send(queue_a, 768);
          traffic.send(queue_b, 896 - 20);
        }
        for (int i = 0; i < lead; i++) traffic.send(leads[i], 0);
        size_t beat_c = traffic.send(target, 64);
        traffic.accept_all();
        traffic.run(20);

        uint32_t units_d  = 2 + uint32_t(round % 3);
        uint32_t units_e  = 3 + uint32_t(round % 4);
        uint64_t release  = h.cycle + 16;
        uint64_t pop_c    = release + uint64_t(latency) + uint64_t(lead);
        uint64_t send_d   = pop_c - 1 + uint64_t(int64_t(offset)) - COMMIT_DELAY;
        uint64_t send_e   = send_d + uint64_t(gap);
        size_t   beat_d   = 0;
        size_t   beat_e   = 0;
        traffic.until(release + 120, [&](uint64_t cycle) {
          if (cycle == release) h.mac_return(400);
          if (cycle == send_d) beat_d = traffic.send(target, 64 * units_d - 13);
          if (cycle == send_e) beat_e = traffic.send(target, 64 * units_e - 1);
        });
        traffic.drain();
        traffic.expect_all_left();
        refills += check_srpt_queues(h, traffic).refills;
        if (!traffic.popped(beat_c) || !traffic.popped(beat_d) || !traffic.popped(beat_e)) continue;

        int actual = int(int64_t(traffic.commit(beat_d)) - int64_t(traffic.pop_cycle(beat_c)));
        histogram[actual]++;
        if (actual == -1) critical[lead * 10 + gap]++;

        // Shortest remaining work first: E leaves before the last packets of
        // A and B
        long last_a = -1;
        long last_b = -1;
        for (const TrackedBeat &b : traffic.beats) {
          if (b.queue == queue_a) last_a = std::max(last_a, b.pop);
          if (b.queue == queue_b) last_b = std::max(last_b, b.pop);
        }
        long pop_e = traffic.beats[beat_e].pop;
        if (pop_e > last_a || pop_e > last_b)
          h.fail("round %d: E of the target left after the last packet of A or B, against SRPT",
                 round);
      }
    }
  }
  restore_credits(h);
  h.settle();

  printf("INFO commit of D minus pop of C: %s\n", histogram_text(histogram).c_str());
  char line[160];
  snprintf(line, sizeof(line), "pop_path_link_before_pop test=%s hits=%d refills=%llu",
           h.test_name.c_str(), histogram[-1], (unsigned long long)refills);
  h.metric(line);
  for (int lead = 0; lead <= 2; lead++)
    for (int gap : {1, 2, 4})
      if (critical[lead * 10 + gap] == 0)
        h.fail("D never committed one cycle before the pop of C with %d leading pops and E %d "
               "cycles behind D",
               lead, gap);
}

// ============================================================================
// Enqueue beside the pop of another queue
// ============================================================================

// Per-queue settings and beat of one of four key slots, lowest first: X, Y,
// the target and the background queue
namespace {
struct SlotBeat {
  uint32_t length;
  uint32_t rank;
};
}  // namespace

static void configure_slots(Harness &h, uint32_t policy, const uint32_t *queues) {
  for (uint32_t slot = 0; slot < 4; slot++) {
    uint32_t q = queues[slot];
    if (policy == POL_SP) h.qwrite(q, REG_QCTRL, 1 | (slot << 8));
    if (policy == POL_WFQ) h.qwrite(q, REG_QCOST, slot == 3 ? 10 : slot + 1);
    if (policy == POL_EDF) h.qwrite(q, REG_QBUDGET, slot == 3 ? 100 : 10 * (slot + 1));
  }
}

static SlotBeat slot_beat(uint32_t policy, uint32_t slot) {
  if (policy == POL_SRPT) {
    static const uint32_t lengths[4] = {0, 64, 128, 640};
    return SlotBeat{lengths[slot], 0};
  }
  static const uint32_t ranks[4] = {100, 200, 300, 900};
  return SlotBeat{64, ranks[slot]};
}

// The target holds only C. D of the target commits around the pop of X, so
// that in the hit case the pop in D's commit cycle is of X, Y pops next and C
// pops two cycles after the commit. The pop of C must then refill the target
// with D, and every accepted descriptor must leave.
JF_TEST(pp2_enq_beside_other_pop) {
  h.reset();
  const uint32_t filler    = queue_id(0);
  const uint32_t queues[4] = {queue_id(1), queue_id(2), queue_id(3), queue_id(4)};
  const uint32_t target    = queues[2];
  const uint32_t policies[5] = {POL_HOST, POL_SP, POL_WFQ, POL_EDF, POL_SRPT};
  int64_t latency          = release_latency(h, filler, target);
  const int descs          = build_sizes().descs;

  for (uint32_t policy : policies) {
    h.set_policy(policy);
    configure_slots(h, policy, queues);
    std::map<int, int> histogram;
    int hits = 0;
    for (int round = 0; round < 14; round++) {
      int offset = round % 7 - 3;
      exhaust_credits(h, filler);
      Traffic traffic(h);
      SlotBeat beat[4];
      for (uint32_t slot = 0; slot < 4; slot++) beat[slot] = slot_beat(policy, slot);
      size_t beat_x = traffic.send(queues[0], beat[0].length, beat[0].rank);
      traffic.send(queues[1], beat[1].length, beat[1].rank);
      size_t beat_c = traffic.send(target, beat[2].length, beat[2].rank);
      for (int i = 0; i < 2; i++) traffic.send(queues[3], beat[3].length, beat[3].rank);
      traffic.accept_all();
      traffic.run(20);

      uint64_t release = h.cycle + 16;
      uint64_t pop_x   = release + uint64_t(latency);
      uint64_t send_d  = pop_x + uint64_t(int64_t(offset)) - COMMIT_DELAY;
      uint32_t length_d = round < 7 ? 192 : 1000;
      size_t   beat_d   = 0;
      traffic.until(release + 100, [&](uint64_t cycle) {
        if (cycle == release) h.mac_return(255);
        if (cycle == send_d) beat_d = traffic.send(target, length_d, beat[2].rank + 5);
      });
      traffic.drain();
      traffic.expect_all_left();
      if (policy == POL_SRPT) check_srpt_queues(h, traffic);
      expect(h, h.read(REG_TREE_COUNT) == 0, "TREE_COUNT is not zero after every descriptor left");
      expect(h, h.read(REG_FREE_COUNT) == uint32_t(descs),
             "FREE_COUNT is not the store size after every descriptor left");
      if (!traffic.popped(beat_x) || !traffic.popped(beat_c) || !traffic.popped(beat_d)) continue;

      uint64_t commit_d = traffic.commit(beat_d);
      histogram[int(int64_t(commit_d) - int64_t(traffic.pop_cycle(beat_x)))]++;
      if (commit_d == traffic.pop_cycle(beat_x) && traffic.pop_cycle(beat_c) == commit_d + 2)
        hits++;
    }
    printf("INFO policy %u: commit of D minus pop of X: %s\n", policy,
           histogram_text(histogram).c_str());
    char line[160];
    snprintf(line, sizeof(line), "pop_path_enq_beside_other_pop test=%s policy=%u hits=%d",
             h.test_name.c_str(), policy, hits);
    h.metric(line);
    if (hits == 0)
      h.fail("policy %u: D never committed in the pop cycle of X with C popped two cycles later",
             policy);
  }
  restore_credits(h);
  h.settle();
}

// ============================================================================
// Back-to-back pops of one queue
// ============================================================================

// A hot queue with short descriptors of mixed lengths is kept backlogged
// under SRPT while background queues with larger packets fill the other
// cycles, so the hot queue is popped at t, its refill at t + 2, and so on,
// with enqueue commits of the hot queue landing in every phase of its pops.
// The dequeue stream runs in phases of backpressure to shift the pops. At
// full size 300 background queues keep the tree past its flip-flop levels.
JF_TEST(pp3_srpt_same_queue_pops) {
  h.reset();
  h.set_policy(POL_SRPT);
  const uint32_t hot        = queue_id(1);
  const uint32_t background = SMALL_BUILD ? 5 : 300;
  const uint64_t cycles     = SMALL_BUILD ? 30000 : 40000;
  const int      store_room = SMALL_BUILD ? 24 : 2000;
  std::vector<uint32_t> others;
  for (uint32_t i = 0; i < background; i++) others.push_back(queue_id(2 + i));

  Traffic traffic(h);
  size_t peak = 0;
  const double phases[4] = {1.0, 0.9, 1.0, 0.6};
  for (uint64_t i = 0; i < cycles; i++) {
    h.knobs.deq_ready = phases[(i / 2500) % 4];
    if (h.enq_waiting() == 0) {
      int in_store = traffic.outstanding(hot);
      for (uint32_t q : others) in_store += traffic.outstanding(q);
      if (traffic.outstanding(hot) < 4 && h.chance(0.85))
        traffic.send(hot, uint32_t(h.pick(0, 320)));
      else if (in_store < store_room)
        traffic.send(others[h.pick(0, others.size() - 1)], uint32_t(h.pick(1000, 4000)));
    }
    traffic.step();
    peak = std::max(peak, h.model().tree_size());
  }
  h.knobs.deq_ready = 1.0;
  traffic.drain();
  traffic.expect_all_left();
  KeyCheck keys = check_srpt_queues(h, traffic);

  // Pops of the hot queue two cycles apart, the second taking the refill of
  // the first, with a pop of another queue between them
  std::vector<size_t> list;
  for (size_t i = 0; i < traffic.beats.size(); i++)
    if (traffic.beats[i].queue == hot && traffic.popped(i)) list.push_back(i);
  uint64_t pairs = 0;
  std::set<uint32_t> keys_seen;
  for (size_t n = 1; n < list.size(); n++) {
    uint64_t before = traffic.pop_cycle(list[n - 1]);
    uint64_t after  = traffic.pop_cycle(list[n]);
    if (after != before + 2 || traffic.commit(list[n]) >= before) continue;
    if (!traffic.popped_in(before + 1)) continue;
    pairs++;
    keys_seen.insert(traffic.pop(list[n]).key);
  }
  char line[200];
  snprintf(line, sizeof(line),
           "pop_path_same_queue test=%s pairs=%llu distinct_keys=%zu peak_entries=%zu "
           "keys_checked=%llu refills=%llu",
           h.test_name.c_str(), (unsigned long long)pairs, keys_seen.size(), peak,
           (unsigned long long)keys.checked, (unsigned long long)keys.refills);
  h.metric(line);
  uint64_t needed = SMALL_BUILD ? 300 : 1000;
  if (pairs < needed)
    h.fail("only %llu refills of the hot queue popped two cycles after the pop ahead with another "
           "queue between, the test needs %llu",
           (unsigned long long)pairs, (unsigned long long)needed);
  expect(h, keys_seen.size() >= 4,
         "back-to-back refills of the hot queue carried fewer than 4 keys");

  // At full size the refills must also reach the RAM levels, below the 84
  // entries of the flip-flop levels
  if (!SMALL_BUILD && peak <= 84)
    h.fail("the tree held at most %zu entries, so no refill reached the RAM levels", peak);
}

// ============================================================================
// Stale pop that takes a waiting head arrival
// ============================================================================

// The target's entry sits in the tree with the lowest key while credits are
// held. The target is disabled, walked and re-enabled, so the entry is
// stale. Head arrivals of the target, of another queue or of both then
// commit, and the credit return is swept so that the stale pop falls from
// three cycles before to three after the cycle in which the first arrival
// starts to wait.
JF_TEST(pp4_srpt_stale_replace) {
  h.reset();
  h.set_policy(POL_SRPT);
  const uint32_t filler = queue_id(0);
  const uint32_t target = queue_id(1);
  const uint32_t other  = queue_id(2);
  const uint32_t busy   = queue_id(3);
  int64_t latency       = release_latency(h, filler, target);

  // First arrival per variant: the target with a linked second beat, the
  // other queue, the target then the other queue, the other then the target
  const uint32_t first_queue[4] = {target, other, target, other};
  int hits[4]                   = {};
  std::map<int, int> histogram;
  for (int variant = 0; variant < 4; variant++) {
    for (int offset = -3; offset <= 3; offset++) {
      exhaust_credits(h, filler);
      {
        Traffic setup(h);
        setup.send(target, 64);
        setup.send(target, 600);
        setup.send(busy, 1024);
        setup.send(busy, 1024);
        setup.accept_all();
        setup.run(20);
        expect(h, setup.pop_cycles.empty(), "a pop was granted with a zero credit balance");
      }
      h.qwrite(target, REG_QCTRL, 0);
      enable_queue(h, target);
      h.run(10);

      Traffic traffic(h);
      uint64_t send_at = h.cycle + 8 + uint64_t(latency);
      uint64_t stale   = send_at + COMMIT_DELAY + 2 + uint64_t(int64_t(offset));
      uint64_t release = stale - uint64_t(latency);
      size_t   first   = 0;
      traffic.until(release + 100, [&](uint64_t cycle) {
        if (cycle == release) h.mac_return(255);
        if (cycle != send_at) return;
        switch (variant) {
          case 0:
            first = traffic.send(target, 192);
            traffic.send(target, 250);
            break;
          case 1: first = traffic.send(other, 192); break;
          case 2:
            first = traffic.send(target, 192);
            traffic.send(other, 250);
            break;
          default:
            first = traffic.send(other, 192);
            traffic.send(target, 250);
            break;
        }
      });
      traffic.drain();
      traffic.expect_all_left();
      check_srpt_queues(h, traffic);
      if (traffic.stale_cycles.empty() || !traffic.beats[first].accepted) {
        h.fail("variant %d offset %d: no stale pop of the target", variant, offset);
        continue;
      }
      uint64_t stale_cycle = traffic.stale_cycles.front();
      histogram[int(int64_t(stale_cycle) - int64_t(traffic.commit(first)))]++;
      for (const Model::InsertRecord &r : h.model().insert_log)
        if (r.cycle == stale_cycle && r.kind == OP_REPLACE && r.stale_pop &&
            r.queue == first_queue[variant])
          hits[variant]++;
    }
  }
  restore_credits(h);
  h.settle();
  h.read(REG_CNT_STALE);

  printf("INFO stale pop minus commit of the first arrival: %s\n",
         histogram_text(histogram).c_str());
  char line[160];
  snprintf(line, sizeof(line), "pop_path_stale_replace test=%s hits=%d,%d,%d,%d",
           h.test_name.c_str(), hits[0], hits[1], hits[2], hits[3]);
  h.metric(line);
  for (int variant = 0; variant < 4; variant++)
    if (hits[variant] == 0)
      h.fail("variant %d: no stale pop took the waiting head arrival as a REPLACE", variant);
}

// ============================================================================
// Flush of the queue at the root under SRPT
// ============================================================================

// A disable of the target, whose entry is at the root, commits from three
// cycles before to three after the pop of that entry. The target holds
// descriptors of different lengths, so a live pop is a REPLACE with a
// backlog key. After the walk the target is enabled again and gets new
// beats, whose keys must start from an empty queue.
JF_TEST(pp5_srpt_flush_root) {
  h.reset();
  h.set_policy(POL_SRPT);
  const uint32_t filler = queue_id(0);
  const uint32_t target = queue_id(1);
  const uint32_t other  = queue_id(2);
  int64_t pop_offset    = 0;
  int64_t commit_delay  = 0;
  std::map<int, int> histogram;
  uint64_t in_flight_before = h.model().cover_count("disable_pop_in_flight");
  uint64_t in_cycle_before  = h.model().cover_count("pop_in_disable_cycle");

  for (int round = 0; round < 15; round++) {
    exhaust_credits(h, filler);
    Traffic traffic(h);
    traffic.send(target, 64);
    traffic.send(target, 320 - 30 * uint32_t(round % 3));
    traffic.send(target, 640);
    traffic.send(other, 1024);
    traffic.send(other, 1024);
    traffic.accept_all();
    h.write(REG_QSEL, target);
    traffic.run(20);

    uint64_t release = 0;
    if (round == 0) {
      release = h.cycle;
      h.mac_return(255);
      while (traffic.pop_cycles.empty() && h.cycle < release + 200) traffic.step();
      pop_offset      = int64_t(traffic.pop_cycles.empty() ? 0 : traffic.pop_cycles.front()) -
                        int64_t(release);
      uint64_t issued = h.cycle;
      AxiHandle op    = h.axi_write(REG_QCTRL, 0, 0xF, true);
      while (!op->done && h.cycle < issued + 400) traffic.step();
      commit_delay = int64_t(h.model().queue(target).disable_cycle) - int64_t(issued);
    } else {
      int delta        = (round - 1) % 7 - 3;
      release          = h.cycle + 30;
      int64_t issue_at = int64_t(release) + pop_offset + delta - commit_delay;
      AxiHandle op;
      traffic.until(release + 60, [&](uint64_t cycle) {
        if (cycle == release) h.mac_return(255);
        if (int64_t(cycle) == issue_at) op = h.axi_write(REG_QCTRL, 0, 0xF, true);
      });
      while (op && !op->done && h.cycle < release + 400) traffic.step();
    }
    traffic.drain();
    if (!traffic.pop_cycles.empty()) {
      int actual = int(int64_t(h.model().queue(target).disable_cycle) -
                       int64_t(traffic.pop_cycles.front()));
      histogram[actual]++;
    }
    check_srpt_keys(h, traffic, other, 0);
    check_srpt_keys(h, traffic, target, 0);

    // New beats after the walk start again from an empty queue
    enable_queue(h, target);
    size_t first = traffic.beats.size();
    traffic.send(target, 128);
    traffic.send(target, 900);
    traffic.send(target, 64);
    traffic.drain();
    for (size_t i = first; i < traffic.beats.size(); i++)
      if (!traffic.popped(i)) h.fail("round %d: a beat sent after the re-enable never left", round);
    check_srpt_keys(h, traffic, target, first);
    h.read(REG_FREE_COUNT);
  }
  restore_credits(h);
  h.settle();
  h.read(REG_CNT_STALE);
  h.read(REG_CNT_FLUSHED);

  printf("INFO disable commit minus root pop: %s\n", histogram_text(histogram).c_str());
  uint64_t in_flight = h.model().cover_count("disable_pop_in_flight") - in_flight_before;
  uint64_t in_cycle  = h.model().cover_count("pop_in_disable_cycle") - in_cycle_before;
  char line[160];
  snprintf(line, sizeof(line), "pop_path_flush_root test=%s in_flight=%llu in_cycle=%llu",
           h.test_name.c_str(), (unsigned long long)in_flight, (unsigned long long)in_cycle);
  h.metric(line);
  expect(h, in_flight > 0, "no disable committed while a live pop of the target was in flight");
  expect(h, in_cycle > 0, "no pop of the target fell in the cycle of its disable");
  for (int offset = -1; offset <= 2; offset++)
    if (histogram[offset] == 0)
      h.fail("the disable never committed %d cycles after the root pop", offset);
}

// ============================================================================
// Policy change to and from SRPT
// ============================================================================

// Drain handshake and POLICY write. Clears DRAIN and returns once the write
// response of the clear is valid.
static bool change_policy(Harness &h, uint32_t policy) {
  h.write_quiet(REG_CONTROL, 1);
  bool drained = h.run_until(
      [&] {
        return h.model().drained_now() && h.enq_waiting() == 0 && h.model().expected_rsp.empty();
      },
      100000, "drain before a policy change");
  h.run(16);
  expect(h, (h.read(REG_STATUS) >> 1) & 1, "STATUS.DRAINED reads 0 with the block drained");
  h.write(REG_POLICY, policy);
  expect(h, h.read(REG_POLICY) == policy, "POLICY write after the drain handshake did not take");
  expect(h, h.read(REG_ERROR) == 0, "ERROR set by a POLICY write after the drain handshake");
  AxiHandle clear = h.axi_write(REG_CONTROL, 0);
  h.run_until([&] { return clear->response_seen; }, 400, "write response of the DRAIN clear");
  return drained;
}

// Policy changes through the drain handshake, each followed by a burst
// whose first beat is presented 0 to 6 cycles after the write response that
// clears DRAIN. SRPT sits on one side of every change.
JF_TEST(pp6_srpt_policy_change) {
  h.reset();
  const uint32_t sequence[8] = {POL_SRPT, POL_HOST, POL_SRPT, POL_WFQ,
                                POL_SRPT, POL_EDF,  POL_SRPT, POL_SP};
  const uint32_t hot         = queue_id(1);
  const uint32_t others[3]   = {queue_id(2), queue_id(3), queue_id(4)};
  int changes                = 0;
  int at_once                = 0;
  uint64_t refills           = 0;
  for (int pass = 0; pass < 7; pass++) {
    for (int index = 0; index < 8; index++) {
      uint32_t policy = sequence[index];
      int      delay  = (pass + index) % 7;
      uint32_t clamps = h.read(REG_CNT_CLAMPS);
      change_policy(h, policy);
      Traffic traffic(h);
      traffic.run(uint64_t(delay));
      uint64_t presented = h.cycle;
      uint32_t rank      = 0x9000 + uint32_t(h.pick(0, 400));
      size_t first       = traffic.send(hot, uint32_t(h.pick(0, 900)), rank);
      for (int i = 0; i < 5; i++) traffic.send(hot, uint32_t(h.pick(0, 900)), rank + uint32_t(i));
      for (int i = 0; i < 6; i++)
        traffic.send(others[i % 3], uint32_t(h.pick(200, 3000)), rank + uint32_t(h.pick(0, 300)));
      traffic.accept_all();
      changes++;
      if (traffic.beats[first].accept == presented) at_once++;
      else
        h.fail("the first beat after a change to policy %u was presented in cycle %llu and "
               "accepted in cycle %llu",
               policy, (unsigned long long)presented,
               (unsigned long long)traffic.beats[first].accept);
      traffic.drain();
      traffic.expect_all_left();
      if (policy == POL_SRPT) {
        refills += check_srpt_queues(h, traffic).refills;
        uint32_t now = h.read(REG_CNT_CLAMPS);
        expect(h, now == clamps, "an SRPT key after a policy change was clamped");
      }
    }
  }
  change_policy(h, POL_HOST);
  h.settle();

  char line[160];
  snprintf(line, sizeof(line), "pop_path_policy_change test=%s changes=%d at_once=%d refills=%llu",
           h.test_name.c_str(), changes, at_once, (unsigned long long)refills);
  h.metric(line);
  expect(h, refills > 0, "no SRPT refill was popped after a policy change");
}

}  // namespace jf
