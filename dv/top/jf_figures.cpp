// ============================================================================
// jf_figures.cpp : decision rate, latency and fidelity measurements
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <queue>
#include <sstream>
#include <string>
#include <vector>

#include "jf_harness.h"

namespace jf {

static const char *policy_name(uint32_t policy) {
  static const char *names[] = {"HOST", "SP", "WFQ", "EDF", "SRPT"};
  return policy < 5 ? names[policy] : "?";
}

// One pop per cycle means a pop in every cycle of the window, and a window
// holds at most one pop per cycle
constexpr double EVERY_CYCLE = 1.0;

// A MAC transmit FIFO of 4 KB, so the wire order follows the block's order
constexpr uint32_t FIDELITY_CREDITS = 64;

// Pops over the `window` cycles that follow the first pop after the dequeue
// stream is released, with the tree's refill paths over them
static uint64_t release_and_measure(Harness &h, uint64_t window,
                                    Harness::TreePath *paths = nullptr) {
  h.knobs.deq_ready = 1.0;
  uint64_t before   = h.model().live_pops_total;
  h.run_until([&] { return h.model().live_pops_total > before; }, 2000, "first pop");
  uint64_t start             = h.model().live_pops_total;
  Harness::TreePath at_start = h.tree_path;
  h.run(window);
  if (paths) {
    paths->pops = h.tree_path.pops - at_start.pops;
    paths->same = h.tree_path.same - at_start.same;
  }
  return h.model().live_pops_total - start;
}

static void report_rate(Harness &h, const char *pattern, uint32_t policy, uint64_t queues,
                        uint64_t pops, uint64_t cycles, double target) {
  double rate = cycles == 0 ? 0.0 : double(pops) / double(cycles);
  char line[240];
  snprintf(line, sizeof(line),
           "decision_rate pattern=%s policy=%s queues=%llu pops=%llu cycles=%llu "
           "pops_per_cycle=%.3f",
           pattern, policy_name(policy), (unsigned long long)queues, (unsigned long long)pops,
           (unsigned long long)cycles, rate);
  h.metric(line);
  if (cycles == 0 || double(pops) < target * double(cycles) - 1e-9)
    h.fail("%llu pops in %llu cycles on %s under %s with %llu queues, below %.3f per cycle",
           (unsigned long long)pops, (unsigned long long)cycles, pattern, policy_name(policy),
           (unsigned long long)queues, target);
}

// Queues spread over the whole queue space
static uint32_t spread_queue(uint32_t i, uint32_t count) {
  uint32_t nq = uint32_t(build_sizes().queues);
  if (count >= nq) return i;
  return uint32_t((uint64_t(i) * 2741u) % nq);
}

// Fills the queues behind a held dequeue stream
static void preload_backlog(Harness &h, uint32_t queues, uint32_t per_queue) {
  h.knobs.deq_ready = 0.0;
  for (uint32_t j = 0; j < per_queue; j++) {
    for (uint32_t i = 0; i < queues; i++) {
      h.send(spread_queue(i, queues), 64, (j * queues + i) & 0xFFFF);
      while (h.enq_waiting() > 16) h.tick();
    }
  }
  h.run_until([&] { return h.enq_waiting() == 0; }, uint64_t(queues) * per_queue * 4 + 1000,
              "preload");
  h.run(32);
  if (queues == uint32_t(build_sizes().queues)) {
    uint32_t entries = h.read(REG_TREE_COUNT);
    if (entries < queues) h.fail("TREE_COUNT %u with every queue backlogged", entries);
  }
}

// Fills queue 3 alone behind a held dequeue stream
static void preload_lone(Harness &h, uint32_t depth) {
  h.knobs.deq_ready = 0.0;
  for (uint32_t j = 0; j < depth; j++) {
    h.send(3, 64, j);
    while (h.enq_waiting() > 16) h.tick();
  }
  h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 400, "preload");
  h.run(32);
}

static void backlogged_rate(Harness &h, uint32_t queues, uint32_t per_queue, uint64_t window,
                            const char *pattern) {
  h.reset();
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    preload_backlog(h, queues, per_queue);
    uint64_t pops = release_and_measure(h, window);
    report_rate(h, pattern, policy, queues, pops, window, EVERY_CYCLE);
    h.settle(800000);
  }
}

JF_TEST(rate_q4) { backlogged_rate(h, 4, 600, 2000, "backlogged"); }
JF_TEST(rate_q64) { backlogged_rate(h, 64, 40, 2000, "backlogged"); }

// Every queue backlogged at once, which is also a corner case of its own
JF_TEST(corner_all_queues) {
  uint32_t nq = uint32_t(build_sizes().queues);
  backlogged_rate(h, nq, uint32_t(build_sizes().descs) / nq, SMALL_BUILD ? 12 : 16000,
                  "backlogged");
}

// Every beat opens a newly active queue
JF_TEST(rate_new_queue) {
  h.reset();
  uint32_t nq = uint32_t(build_sizes().queues);
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    uint64_t total = 12000, warm = 2000, sent = 0;
    uint64_t start_cycle = 0, start_pops = 0, end_cycle = 0, end_pops = 0;
    uint32_t next = 0;
    uint64_t accepted = 0;
    while (accepted < total) {
      while (h.enq_waiting() < 4 && sent < total) {
        h.send(next, 64, uint32_t(sent) & 0xFFFF);
        next = (next + 1) % nq;
        sent++;
      }
      h.tick();
      if (h.enq_fired_now) accepted++;
      if (accepted == warm && start_cycle == 0) {
        start_cycle = h.cycle;
        start_pops  = h.model().live_pops_total;
      }
      if (accepted == total - 200 && end_cycle == 0) {
        end_cycle = h.cycle;
        end_pops  = h.model().live_pops_total;
      }
    }
    report_rate(h, "new_queue", policy, nq, end_pops - start_pops, end_cycle - start_cycle, 0.5);
    h.settle(400000);
  }
}

// One backlogged queue
JF_TEST(rate_lone) {
  h.reset();
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    preload_lone(h, SMALL_BUILD ? 30 : 2000);
    uint64_t window = SMALL_BUILD ? 40 : 1500;
    uint64_t pops   = release_and_measure(h, window);
    report_rate(h, "lone", policy, 1, pops, window, 1.0 / 3.0);
    h.settle(400000);
  }
}

// Single-descriptor queues whose small keys enter at every 64th push behind
// larger filler keys. With pushes placed into the least occupied subtree, the
// small keys gather below one path, so each pop refills from that path.
static uint64_t same_path_pops(Harness &h, uint32_t policy, uint32_t hot_count, uint32_t hot_depth,
                             uint32_t period, uint32_t filler_class, uint64_t window,
                             Harness::TreePath &paths) {
  uint32_t nq   = uint32_t(build_sizes().queues);
  uint32_t hot  = 0;
  uint32_t fill = 0;
  h.knobs.deq_ready = 0.0;
  std::vector<uint32_t> hot_queues;
  for (uint32_t i = 0; hot < hot_count; i++) {
    if (i % period == period - 1) {
      uint32_t q = nq - 1 - hot;
      hot_queues.push_back(q);
      h.send(q, 64, 1000 + hot);
      hot++;
    } else {
      uint32_t q = fill++;
      if (policy == POL_SP && filler_class) h.qwrite(q, REG_QCTRL, 1 | (filler_class << 8));
      h.send(q, 64, 20000 + fill);
    }
    while (h.enq_waiting() > 8) h.tick();
  }
  for (uint32_t j = 1; j < hot_depth; j++) {
    for (uint32_t q : hot_queues) h.send(q, 64, 1000 + hot_count * j + (nq - 1 - q));
    while (h.enq_waiting() > 8) h.tick();
  }
  h.run_until([&] { return h.enq_waiting() == 0; }, 400000, "preload");
  h.run(40);
  uint64_t pops = release_and_measure(h, window, &paths);
  h.settle(800000);
  return pops;
}

// The pattern counts as reached when at least nine in ten pops of the
// window refill from the node of the first RAM level that the pop before
// them refilled from, as the tree monitor reports.
constexpr double SAME_PATH_SHARE = 0.9;

static void report_paths(Harness &h, const char *pattern, uint32_t policy,
                         const Harness::TreePath &paths, double limit) {
  double share = paths.pops == 0 ? 0.0 : double(paths.same) / double(paths.pops);
  char line[200];
  snprintf(line, sizeof(line),
           "same_path_share pattern=%s policy=%s pops=%llu same_path_pops=%llu share=%.3f", pattern,
           policy_name(policy), (unsigned long long)paths.pops, (unsigned long long)paths.same,
           share);
  h.metric(line);
  if (share < limit)
    h.fail("%llu of %llu pops on %s refilled from the path of the pop before, under %.0f%%",
           (unsigned long long)paths.same, (unsigned long long)paths.pops, pattern, limit * 100);
}

// In the small build four hot queues of 7 descriptors take turns, and the
// window ends before they run out, counting the pops that fill the output
// FIFO while the dequeue stream is held. Its flip-flop levels hold 6 of its
// 8 queues, so pops refill from the RAM level only now and then, and the
// share is required in the full build alone.
JF_TEST(rate_same_path) {
  h.reset();
  uint32_t period = SMALL_BUILD ? 2 : 64;
  uint32_t count  = SMALL_BUILD ? 4 : 200;
  uint32_t depth  = SMALL_BUILD ? 7 : 1;
  uint64_t window = SMALL_BUILD ? count * depth - DEQ_FIFO_BEATS - 2 : 150;
  Harness::TreePath paths;
  uint64_t pops = same_path_pops(h, POL_HOST, count, depth, period, 0, window, paths);
  report_paths(h, "same_path", POL_HOST, paths, SMALL_BUILD ? 0.0 : SAME_PATH_SHARE);
  report_rate(h, "same_path", POL_HOST, count, pops, window, EVERY_CYCLE);
}

// Second review case 5: top-class queues placed under one subtree
JF_TEST(sr5_sp_subtree_rate) {
  h.reset();
  h.set_policy(POL_SP);
  uint32_t period = SMALL_BUILD ? 2 : 64;
  uint32_t hot    = SMALL_BUILD ? 4 : 8;
  uint32_t depth  = SMALL_BUILD ? 4 : 100;
  Harness::TreePath paths;
  uint64_t window = uint64_t(hot) * depth * 3 / 4;
  uint64_t pops   = same_path_pops(h, POL_SP, hot, depth, period, 5, window, paths);
  report_paths(h, "sp_subtree", POL_SP, paths, SAME_PATH_SHARE);
  report_rate(h, "sp_subtree", POL_SP, hot, pops, window, EVERY_CYCLE);
}

// ============================================================================
// Pop spacing
// ============================================================================

// Pops over a window of cycles, and the longest spacing between two pop
// decisions (1 when a pop is decided in every cycle)
struct PopWindow {
  uint64_t cycles      = 0;
  uint64_t pops        = 0;
  uint64_t longest_gap = 0;
};

struct PopCounter {
  PopWindow window;
  uint64_t  seen  = 0;
  uint64_t  since = 0;

  explicit PopCounter(Harness &h) : seen(h.model().live_pops_total) {}

  // Called once after every tick of the window
  void step(Harness &h) {
    window.cycles++;
    since++;
    uint64_t now = h.model().live_pops_total;
    if (now != seen) {
      window.pops += now - seen;
      window.longest_gap = std::max(window.longest_gap, since);
      since = 0;
      seen  = now;
    }
  }

  // Cycles after the last pop count as a gap of at least that length
  PopWindow close() {
    window.longest_gap = std::max(window.longest_gap, since);
    return window;
  }
};

// Window that starts with the first pop after the dequeue stream is released
static PopWindow release_and_count(Harness &h, uint64_t cycles) {
  h.knobs.deq_ready = 1.0;
  uint64_t before   = h.model().live_pops_total;
  h.run_until([&] { return h.model().live_pops_total > before; }, 2000, "first pop");
  PopCounter counter(h);
  for (uint64_t i = 0; i < cycles; i++) {
    h.tick();
    counter.step(h);
  }
  return counter.close();
}

// A refused POLICY write would leave the previous policy measured
static void set_policy_checked(Harness &h, uint32_t policy) {
  h.set_policy(policy);
  uint32_t value = h.read(REG_POLICY) & 7;
  if (value != policy) h.fail("POLICY reads %u after a change to %u", value, policy);
}

// Fails when the window holds fewer pops than `per_cycle` times its cycles,
// or when two pops are further apart than `longest`
static void report_spacing(Harness &h, const char *pattern, uint32_t policy, uint64_t queues,
                           const PopWindow &w, double per_cycle, uint64_t longest) {
  char line[240];
  snprintf(line, sizeof(line),
           "pop_spacing pattern=%s policy=%s queues=%llu cycles=%llu pops=%llu "
           "cycles_without_pop=%llu longest_gap=%llu",
           pattern, policy_name(policy), (unsigned long long)queues,
           (unsigned long long)w.cycles, (unsigned long long)w.pops,
           (unsigned long long)(w.cycles > w.pops ? w.cycles - w.pops : 0),
           (unsigned long long)w.longest_gap);
  h.metric(line);
  if (w.cycles == 0 || double(w.pops) < per_cycle * double(w.cycles) - 1e-9)
    h.fail("%llu pops in %llu cycles on %s under %s with %llu queues, below %.3f per cycle",
           (unsigned long long)w.pops, (unsigned long long)w.cycles, pattern,
           policy_name(policy), (unsigned long long)queues, per_cycle);
  if (w.longest_gap > longest)
    h.fail("pops %llu cycles apart on %s under %s with %llu queues, limit %llu",
           (unsigned long long)w.longest_gap, pattern, policy_name(policy),
           (unsigned long long)queues, (unsigned long long)longest);
}

// A pop in every cycle of the window, with no allowance
static void backlogged_every_cycle(Harness &h, const std::vector<uint32_t> &sizes,
                                   uint32_t per_queue_descs, uint64_t window) {
  h.reset();
  for (uint32_t queues : sizes) {
    uint32_t per_queue = std::max<uint32_t>(1, per_queue_descs / queues);
    for (uint32_t policy = 0; policy < 5; policy++) {
      set_policy_checked(h, policy);
      preload_backlog(h, queues, per_queue);
      PopWindow w = release_and_count(h, window);
      report_spacing(h, "backlogged", policy, queues, w, 1.0, 1);
      h.settle(800000);
    }
  }
}

JF_TEST(rate_every_cycle) { backlogged_every_cycle(h, {4, 64}, 2560, 2000); }

JF_TEST(rate_every_cycle_all) {
  uint32_t nq = uint32_t(build_sizes().queues);
  backlogged_every_cycle(h, {nq}, uint32_t(build_sizes().descs), SMALL_BUILD ? 12 : 16000);
}

// A lone backlogged queue is popped at least every third cycle
JF_TEST(rate_lone_every_third) {
  h.reset();
  uint32_t depth  = SMALL_BUILD ? 30 : 2000;
  uint64_t window = SMALL_BUILD ? 40 : 1500;
  for (uint32_t policy = 0; policy < 5; policy++) {
    set_policy_checked(h, policy);
    preload_lone(h, depth);
    PopWindow w = release_and_count(h, window);
    report_spacing(h, "lone", policy, 1, w, 1.0 / 3.0, 3);
    h.settle(400000);
  }
}

// Every beat opens a newly active queue, and a pop follows at least every
// second cycle over the window that leaves out the first 2,000 and the last
// 200 beats
JF_TEST(rate_new_queue_every_second) {
  h.reset();
  uint32_t nq = uint32_t(build_sizes().queues);
  const uint64_t total = SMALL_BUILD ? 400 : 12000;
  const uint64_t warm  = SMALL_BUILD ? 100 : 2000;
  const uint64_t tail  = SMALL_BUILD ? 50 : 200;
  for (uint32_t policy = 0; policy < 5; policy++) {
    set_policy_checked(h, policy);
    h.knobs.deq_ready = 1.0;
    uint64_t sent = 0, accepted = 0;
    uint32_t next = 0;
    PopCounter counter(h);
    bool measuring = false;
    while (accepted < total) {
      while (h.enq_waiting() < 4 && sent < total) {
        if (SMALL_BUILD && !h.model().queue(next).fifo.empty()) break;
        h.send(next, 64, uint32_t(sent) & 0xFFFF);
        next = (next + 1) % nq;
        sent++;
      }
      h.tick();
      if (h.enq_fired_now) accepted++;
      if (measuring) counter.step(h);
      if (accepted == warm && !measuring) {
        measuring = true;
        counter   = PopCounter(h);
      }
      if (accepted == total - tail) break;
    }
    PopWindow w = counter.close();
    report_spacing(h, "new_queue", policy, nq, w, 0.5, 2);
    h.settle(400000);
  }
}

// ============================================================================
// Visibility of a head arrival under full-rate pops
// ============================================================================

// Four background queues stay backlogged and are popped in every cycle. A
// probe beat to an empty queue carries a key below every background key, so
// the pop two cycles after its insert must take it. The model fails a pop
// that takes a larger key while the probe is visible, and a second pop in a
// row that passes a waiting head arrival.
struct ProbeSetup {
  uint32_t background_length;
  uint32_t background_rank;
  uint32_t probe_rank;
};

static ProbeSetup probe_setup(Harness &h, uint32_t policy, const std::vector<uint32_t> &background,
                              const std::vector<uint32_t> &probes) {
  ProbeSetup setup{64, 30000, 20000};
  for (uint32_t i = 0; i < background.size(); i++) {
    uint32_t q = background[i];
    h.qwrite(q, REG_QCTRL, 1 | ((policy == POL_SP ? 7u : 0u) << 8));
    h.qwrite(q, REG_QCOST, 4);
    h.qwrite(q, REG_QBUDGET, policy == POL_EDF ? 4000 : 0);
  }
  for (uint32_t q : probes) {
    h.qwrite(q, REG_QCTRL, 1);
    h.qwrite(q, REG_QCOST, 1);
    h.qwrite(q, REG_QBUDGET, 0);
  }
  if (policy == POL_SRPT) setup.background_length = 1500;
  return setup;
}

// Background queues kept backlogged while they are popped in every cycle.
// Each new beat goes to the queue with the fewest descriptors, because SRPT
// pops the shortest, and under WFQ the first lengths keep the tags of the
// four queues apart.
class Background {
public:
  Background(Harness &h, uint32_t policy, const ProbeSetup &setup,
             const std::vector<uint32_t> &queues, uint64_t backlog)
      : h_(h), policy_(policy), setup_(setup), queues_(queues), backlog_(backlog),
        sent_to_(queues.size(), 0), pops_before_(queues.size(), 0) {
    for (size_t i = 0; i < queues_.size(); i++)
      pops_before_[i] = h_.model().queue(queues_[i]).pops_decided;
  }

  void feed() {
    if (h_.enq_waiting() != 0) return;
    uint64_t total = 0;
    size_t   least = 0;
    for (size_t i = 0; i < queues_.size(); i++) {
      total += outstanding(i);
      if (outstanding(i) < outstanding(least)) least = i;
    }
    if (total >= backlog_) return;
    uint32_t length = setup_.background_length;
    if (policy_ == POL_WFQ && sent_to_[least] == 0) length = 16 * uint32_t(least) + 16;
    sent_to_[least]++;
    h_.send(queues_[least], length, setup_.background_rank);
  }

  void run_fed(int cycles) {
    for (int i = 0; i < cycles; i++) {
      feed();
      h_.tick();
    }
  }

  // The background drains as fast as it is fed, so the dequeue stream is
  // held to refill it before every probe
  bool refill() {
    h_.knobs.deq_ready = 0.0;
    bool full = h_.run_until(
        [&] {
          feed();
          return h_.model().queued() + 4 >= backlog_;
        },
        20000, "the background backlog");
    h_.knobs.deq_ready = 1.0;
    run_fed(16);
    return full;
  }

private:
  uint64_t outstanding(size_t i) const {
    return sent_to_[i] - (h_.model().queue(queues_[i]).pops_decided - pops_before_[i]);
  }

  Harness &h_;
  uint32_t policy_;
  ProbeSetup setup_;
  std::vector<uint32_t> queues_;
  uint64_t backlog_;
  std::vector<uint64_t> sent_to_;
  std::vector<uint64_t> pops_before_;
};

// Probes sent one at a time, each to an empty queue. Returns their handles.
static std::vector<uint32_t> send_single_probes(Harness &h, Background &background,
                                                const std::vector<uint32_t> &probes,
                                                uint32_t count, uint32_t rank) {
  std::vector<uint32_t> handles;
  for (uint32_t n = 0; n < count; n++) {
    uint32_t q = probes[n % probes.size()];
    if (!background.refill()) break;
    bool ready = h.run_until(
        [&] {
          return h.enq_waiting() == 0 && h.model().queue(q).fifo.empty() &&
                 h.model().arrivals_waiting() == 0;
        },
        4000, "an empty probe queue");
    if (!ready) break;
    handles.push_back(h.send(q, 0, rank));
    background.run_fed(24);
  }
  return handles;
}

// Bursts of three probes, so that head arrivals wait behind pops and the
// turn rule decides. Their own visibility is not counted, because a push
// may take the cycle in which the probe before it becomes visible. Returns
// the pushes that entered after a pop turn.
static uint64_t send_probe_bursts(Harness &h, Background &background,
                                  const std::vector<uint32_t> &probes, uint32_t count,
                                  uint32_t rank) {
  uint64_t turns_before = h.model().cover_count("push_after_pop_turn");
  for (uint32_t n = 0; n < count; n++) {
    if (!background.refill()) break;
    bool ready = h.run_until(
        [&] {
          bool empty = h.enq_waiting() == 0 && h.model().arrivals_waiting() == 0;
          for (uint32_t i = 0; i < 3; i++)
            empty = empty && h.model().queue(probes[i]).fifo.empty();
          return empty;
        },
        4000, "empty probe queues");
    if (!ready) break;
    for (uint32_t i = 0; i < 3; i++) h.send(probes[i], 0, rank);
    background.run_fed(32);
  }
  return h.model().cover_count("push_after_pop_turn") - turns_before;
}

// Acceptance, insert and pop cycles of the single probes
struct ProbeTiming {
  uint64_t at_visibility = 0;
  uint64_t insert_min    = UINT64_MAX;
  uint64_t insert_max    = 0;
  uint64_t pop_min       = UINT64_MAX;
  uint64_t pop_max       = 0;
};

static ProbeTiming time_probes(Harness &h, uint32_t policy, const std::vector<uint32_t> &handles) {
  std::map<uint32_t, uint64_t> accepted;
  for (const Model::SentRecord &s : h.model().sent_log) accepted[s.handle] = s.accept_cycle;
  std::map<uint32_t, const Model::PopRecord *> popped;
  for (const Model::PopRecord &p : h.model().pop_log) popped[p.handle] = &p;
  ProbeTiming t;
  for (uint32_t handle : handles) {
    auto a = accepted.find(handle);
    auto p = popped.find(handle);
    if (a == accepted.end() || p == popped.end()) {
      h.fail("probe handle %04x under %s was not accepted and popped", handle,
             policy_name(policy));
      continue;
    }
    const Model::PopRecord &pop = *p->second;
    if (pop.cycle == pop.inserted + 2) t.at_visibility++;
    t.insert_min = std::min(t.insert_min, pop.inserted - a->second);
    t.insert_max = std::max(t.insert_max, pop.inserted - a->second);
    t.pop_min    = std::min(t.pop_min, pop.cycle - a->second);
    t.pop_max    = std::max(t.pop_max, pop.cycle - a->second);
  }
  return t;
}

// Fails when a probe was not sent, was not taken two cycles after its
// insert or was not counted by the model, or when a burst saw no pop turn
static void report_visibility(Harness &h, uint32_t policy, size_t probes, uint32_t probe_count,
                              const ProbeTiming &t, uint64_t visible_pops, uint32_t burst_count,
                              uint64_t turns) {
  char line[300];
  snprintf(line, sizeof(line),
           "visibility policy=%s probes=%zu taken_two_cycles_after_insert=%llu "
           "accept_to_insert=%llu..%llu accept_to_pop=%llu..%llu bursts=%u pushes_after_a_pop_turn=%llu",
           policy_name(policy), probes, (unsigned long long)t.at_visibility,
           (unsigned long long)(probes == 0 ? 0 : t.insert_min), (unsigned long long)t.insert_max,
           (unsigned long long)(probes == 0 ? 0 : t.pop_min), (unsigned long long)t.pop_max,
           burst_count, (unsigned long long)turns);
  h.metric(line);
  if (probes != probe_count)
    h.fail("%zu of %u probes sent under %s", probes, probe_count, policy_name(policy));
  if (t.at_visibility != probes)
    h.fail("%llu of %zu probes under %s taken in the first cycle they were visible",
           (unsigned long long)t.at_visibility, probes, policy_name(policy));
  if (visible_pops < probes)
    h.fail("%llu pops under %s took the only smallest visible key in its first visible cycle, "
           "fewer than the %zu probes", (unsigned long long)visible_pops, policy_name(policy),
           probes);
  if (turns < burst_count)
    h.fail("%llu pushes under %s waited for a pop turn in %u bursts", (unsigned long long)turns,
           policy_name(policy), burst_count);
}

static void visibility_probes(Harness &h, uint32_t policy, uint32_t probe_count,
                              uint32_t burst_count) {
  uint32_t nq = uint32_t(build_sizes().queues);
  std::vector<uint32_t> background_queues = {0, 1, 2, 3};
  std::vector<uint32_t> probes;
  for (uint32_t q = 4; q < std::min<uint32_t>(nq, 12); q++) probes.push_back(q);
  set_policy_checked(h, policy);
  ProbeSetup setup = probe_setup(h, policy, background_queues, probes);

  h.knobs.deq_ready     = 1.0;
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.model().sent_log.clear();
  uint64_t visible_before = h.model().cover_count("pop_at_visibility");
  Background background(h, policy, setup, background_queues, SMALL_BUILD ? 24 : 64);

  std::vector<uint32_t> handles =
      send_single_probes(h, background, probes, probe_count, setup.probe_rank);
  uint64_t turns = send_probe_bursts(h, background, probes, burst_count, setup.probe_rank);
  h.settle(400000);

  ProbeTiming timing    = time_probes(h, policy, handles);
  uint64_t visible_pops = h.model().cover_count("pop_at_visibility") - visible_before;
  h.model().record_pops = false;
  report_visibility(h, policy, handles.size(), probe_count, timing, visible_pops, burst_count,
                    turns);
}

JF_TEST(visibility_two_cycles) {
  h.reset();
  for (uint32_t policy = 0; policy < 5; policy++) visibility_probes(h, policy, 40, 10);
}

// ============================================================================
// Latency on an idle port
// ============================================================================

JF_TEST(latency_idle) {
  h.reset();
  uint64_t worst = 0;
  uint32_t nq    = uint32_t(build_sizes().queues);
  uint64_t popped = 0;
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    for (int i = 0; i < 20; i++) {
      h.settle();
      h.run(20);
      uint64_t pops   = h.model().live_pops_total;
      uint64_t before = h.model().max_latency;
      h.model().max_latency = 0;
      h.send(uint32_t(h.pick(0, nq - 1)), uint32_t(h.pick(0, 1500)), uint32_t(h.pick(0, 65535)));
      h.settle();
      popped += h.model().live_pops_total - pops;
      worst = std::max(worst, h.model().max_latency);
      h.model().max_latency = std::max(before, h.model().max_latency);
    }
  }
  char line[128];
  snprintf(line, sizeof(line), "latency_idle cycles=%llu", (unsigned long long)worst);
  h.metric(line);
  if (worst > 16) h.fail("idle-port latency %llu cycles misses 16", (unsigned long long)worst);

  // A beat refused or lost would leave no latency behind
  if (popped != 100) h.fail("%llu of 100 idle-port beats were popped", (unsigned long long)popped);
}

// ============================================================================
// Fidelity workload
// ============================================================================

struct FidelityPacket {
  uint64_t arrival;
  uint32_t queue;
  uint32_t length;
};

struct FidelityWorkload {
  std::vector<uint32_t> cls;
  std::vector<uint32_t> budget;
  std::vector<FidelityPacket> packets;
};

static bool load_workload(Harness &h, FidelityWorkload &w) {
  std::string path = h.workload_arg.empty() ? "dv/tests/cases/fidelity_10q_1000p.txt"
                                            : h.workload_arg;
  std::ifstream in(path);
  if (!in) {
    h.fail("cannot read %s", path.c_str());
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "queue") {
      uint32_t q, c, b;
      fields >> q >> c >> b;
      if (w.cls.size() <= q) {
        w.cls.resize(q + 1);
        w.budget.resize(q + 1);
      }
      w.cls[q]    = c;
      w.budget[q] = b;
    } else if (kind == "packet") {
      FidelityPacket p;
      fields >> p.arrival >> p.queue >> p.length;
      w.packets.push_back(p);
    }
  }
  if (w.cls.size() != 10 || w.packets.size() != 1000) {
    h.fail("fidelity workload holds %zu queues and %zu packets", w.cls.size(), w.packets.size());
    return false;
  }
  return true;
}

// Runs the workload against a MAC that drains 25 bytes per nanosecond and
// returns credits as each packet leaves the wire
static void run_workload(Harness &h, const FidelityWorkload &w, uint32_t policy) {
  h.reset();
  h.set_policy(policy);
  for (uint32_t q = 0; q < w.cls.size(); q++) {
    h.qwrite(q, REG_QCTRL, 1 | (w.cls[q] << 8));
    h.qwrite(q, REG_QBUDGET, w.budget[q]);
  }
  h.write_quiet(REG_CREDIT_LIMIT, FIDELITY_CREDITS);
  h.knobs.mac_mode      = MAC_RATE;
  h.record_departures   = true;
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.model().sent_log.clear();
  uint64_t start = h.cycle;
  size_t next    = 0;
  while (next < w.packets.size()) {
    while (next < w.packets.size() && w.packets[next].arrival + start <= h.cycle) {
      h.send_handle(w.packets[next].queue, w.packets[next].length, uint32_t(next), 0);
      next++;
    }
    h.tick();
  }
  h.settle(400000);
  h.run_until([&] { return h.departures.size() >= w.packets.size(); }, 200000, "the wire");
}

// Time of a cycle in nanoseconds, as the harness drives time_ns
static uint64_t ns_at(const Harness &h, uint64_t cycle) { return h.time_base + cycle * 2778 / 1000; }

JF_TEST(fidelity_sp) {
  FidelityWorkload w;
  if (!load_workload(h, w)) return;
  run_workload(h, w, POL_SP);
  uint64_t inversions = 0;
  uint64_t contested  = 0;
  for (auto &p : h.model().pop_log) {
    if (int(w.cls[p.queue]) > p.best_class) inversions++;
    if (p.classes & ~(1u << w.cls[p.queue])) contested++;
  }
  char line[160];
  snprintf(line, sizeof(line),
           "sp_priority_inversions workload=fidelity count=%llu pops=%zu pops_with_other_classes=%llu",
           (unsigned long long)inversions, h.model().pop_log.size(), (unsigned long long)contested);
  h.metric(line);
  if (inversions != 0) h.fail("SP priority inversions on the fidelity workload");

  // Without a pop that chooses between classes there is nothing to invert
  if (contested == 0) h.fail("no pop of the fidelity workload had another class visible");
}

// ============================================================================
// EDF fidelity
// ============================================================================

// One accepted packet of the block's run. The deadline is exact, and the tick
// key is the block's EDF key before it is cut to 16 bits.
struct EdfPacket {
  uint64_t accept_cycle;
  uint32_t queue;
  uint32_t length;
  uint64_t deadline_ns;
  uint64_t tick_key;
};

// A scheduler that takes the place of the block in the replay. The ideal-EDF
// model is the first row of edf_schedulers().
struct EdfScheduler {
  const char *name;
  bool        ticks;        // orders by the tick key, not the exact deadline
  uint32_t    visible;      // cycles from acceptance until a pop can take the packet
  bool        heads;        // only the oldest packet of each queue can be taken
  uint32_t    refill;       // cycles until the next packet of a popped queue can be taken
  bool        later_ties;   // equal keys go to the later arrival
  uint32_t    debit_delay;  // cycles from the pop decision to the debit
  uint32_t    wire_delay;   // cycles from the pop decision to the transmit FIFO
};

// Replays the accepted packets through the harness's MAC model and credit
// rule with the scheduler in place of the block. Returns the cycle in which
// each packet left the wire, or nothing when the wire did not drain.
static std::vector<uint64_t> replay_edf(const std::vector<EdfPacket> &packets,
                                        const EdfScheduler &s, uint32_t queues, int64_t limit,
                                        double bytes_per_cycle) {
  std::vector<uint64_t> done(packets.size(), 0);
  std::vector<std::deque<size_t>> backlog(queues);
  std::vector<uint64_t> refilled(queues, 0);
  std::deque<std::pair<uint64_t, size_t>> to_wire;
  std::deque<std::pair<uint64_t, int64_t>> debits;
  std::vector<Departure> left;
  MacWire wire;
  uint64_t pool    = 0;
  int64_t  balance = limit;
  size_t   next = 0, finished = 0;

  auto before = [&](size_t a, size_t b) {
    uint64_t key_a = s.ticks ? packets[a].tick_key : packets[a].deadline_ns;
    uint64_t key_b = s.ticks ? packets[b].tick_key : packets[b].deadline_ns;
    if (key_a != key_b) return key_a < key_b;
    return s.later_ties ? packets[a].accept_cycle > packets[b].accept_cycle
                        : packets[a].accept_cycle < packets[b].accept_cycle;
  };

  uint64_t cycle = packets.front().accept_cycle;
  uint64_t stop  = cycle + 10000000;
  for (; finished < packets.size() && cycle < stop; cycle++) {
    // Wire and credit strobe
    left.clear();
    pool += wire.drain(bytes_per_cycle, cycle, &left);
    int64_t returned = mac_credit_strobe(pool);
    for (const Departure &d : left) {
      done[d.handle] = d.done_cycle;
      finished++;
    }

    // Acceptance
    while (next < packets.size() && packets[next].accept_cycle <= cycle) {
      backlog[packets[next].queue].push_back(next);
      next++;
    }

    // Pop decision
    if (credit_grants(balance)) {
      size_t best = packets.size();
      for (uint32_t q = 0; q < queues; q++) {
        if (s.heads && refilled[q] > cycle) continue;
        for (size_t i : backlog[q]) {
          if (packets[i].accept_cycle + s.visible > cycle) break;
          if (best == packets.size() || before(i, best)) best = i;
          if (s.heads) break;
        }
      }
      if (best < packets.size()) {
        std::deque<size_t> &list = backlog[packets[best].queue];
        list.erase(std::find(list.begin(), list.end(), best));
        refilled[packets[best].queue] = cycle + s.refill;
        debits.push_back({cycle + s.debit_delay, units_of(packets[best].length)});
        to_wire.push_back({cycle + s.wire_delay, best});
      }
    }

    // Transmit FIFO and debit
    while (!to_wire.empty() && to_wire.front().first <= cycle) {
      const EdfPacket &p = packets[to_wire.front().second];
      wire.push(mac_packet(p.queue, uint32_t(to_wire.front().second), p.length, p.accept_cycle));
      to_wire.pop_front();
    }
    int64_t debit = 0;
    while (!debits.empty() && debits.front().first <= cycle) {
      debit += debits.front().second;
      debits.pop_front();
    }
    balance = credit_next(balance, returned, limit, debit);
  }
  if (finished < packets.size()) done.clear();
  return done;
}

// Steps from the ideal-EDF model towards the block, each adding one rule of
// the block to the one before, then each rule alone. `visible`, `wire` and
// `debit` are the block's measured values.
static std::vector<EdfScheduler> edf_schedulers(uint32_t visible, uint32_t wire, uint32_t debit) {
  return {
      {"ideal", false, 0, false, 0, false, 0, 0},
      {"step1_ticks", true, 0, false, 0, false, 0, 0},
      {"step2_visible", true, visible, false, 0, false, 0, 0},
      {"step3_queue_fifo", true, visible, true, 1, false, 0, 0},
      {"step4_young_refill", true, visible, true, 2, false, 0, 0},
      {"step5_wire", true, visible, true, 2, false, 0, wire},
      {"step6_debit", true, visible, true, 2, false, debit, wire},
      {"step7_later_ties", true, visible, true, 2, true, debit, wire},
      {"alone_visible", false, visible, false, 0, false, 0, 0},
      {"alone_queue_fifo", false, 0, true, 1, false, 0, 0},
      {"alone_young_refill", false, 0, true, 2, false, 0, 0},
      {"alone_wire", false, 0, false, 0, false, 0, wire},
      {"alone_debit", false, 0, false, 0, false, debit, 0},
      {"ticks_later_ties", true, 0, false, 0, true, 0, 0},
  };
}

// Misses of a departure list against the exact deadlines, or against the
// deadlines of the tick keys
static uint64_t edf_misses(const Harness &h, const std::vector<EdfPacket> &packets,
                           const std::vector<uint64_t> &done, bool ticks = false) {
  uint64_t misses = 0;
  for (size_t i = 0; i < packets.size(); i++) {
    uint64_t deadline = ticks ? packets[i].tick_key << 6 : packets[i].deadline_ns;
    if (ns_at(h, done[i]) > deadline) misses++;
  }
  return misses;
}

// Work-conserving wire that sends the earliest exact deadline the moment it
// frees, with no transmit FIFO and no decision lag
static uint64_t wire_edf_misses(const Harness &h, const std::vector<EdfPacket> &packets) {
  struct Job {
    uint64_t arrival_ns;
    uint64_t deadline_ns;
    double   service_ns;
  };
  std::vector<Job> jobs;
  for (const EdfPacket &p : packets)
    jobs.push_back(
        Job{ns_at(h, p.accept_cycle), p.deadline_ns, std::max<uint32_t>(p.length, 64) / 25.0});
  auto later = [](const Job &a, const Job &b) {
    return a.deadline_ns != b.deadline_ns ? a.deadline_ns > b.deadline_ns
                                          : a.arrival_ns > b.arrival_ns;
  };
  std::priority_queue<Job, std::vector<Job>, decltype(later)> ready(later);
  double   now    = 0;
  size_t   next   = 0;
  uint64_t misses = 0;
  while (next < jobs.size() || !ready.empty()) {
    if (ready.empty() && double(jobs[next].arrival_ns) > now) now = double(jobs[next].arrival_ns);
    while (next < jobs.size() && double(jobs[next].arrival_ns) <= now) ready.push(jobs[next++]);
    Job job = ready.top();
    ready.pop();
    now += job.service_ns;
    if (now > double(job.deadline_ns)) misses++;
  }
  return misses;
}

JF_TEST(fidelity_edf) {
  FidelityWorkload w;
  if (!load_workload(h, w)) return;
  run_workload(h, w, POL_EDF);
  const size_t count = w.packets.size();

  // Arrival log of the block's run, in acceptance order
  std::vector<const Model::SentRecord *> sent(count, nullptr);
  for (const Model::SentRecord &s : h.model().sent_log) {
    if (s.handle >= count || sent[s.handle]) {
      h.fail("handle %u sent twice or outside the workload", s.handle);
      return;
    }
    sent[s.handle] = &s;
  }
  std::vector<const Model::PopRecord *> popped(count, nullptr);
  for (const Model::PopRecord &p : h.model().pop_log)
    if (p.handle < count) popped[p.handle] = &p;
  std::vector<uint64_t> block_done(count, 0);
  for (const Departure &d : h.departures)
    if (d.handle < count && !block_done[d.handle]) block_done[d.handle] = d.done_cycle;
  for (size_t i = 0; i < count; i++) {
    if (!sent[i] || !popped[i] || !block_done[i]) {
      h.fail("packet %zu of the workload was not popped, sent and transmitted", i);
      return;
    }
  }
  std::vector<size_t> order(count);
  for (size_t i = 0; i < count; i++) order[i] = i;
  std::sort(order.begin(), order.end(),
            [&](size_t a, size_t b) { return sent[a]->accept_cycle < sent[b]->accept_cycle; });
  std::vector<EdfPacket> packets;
  std::vector<uint64_t>  done;
  for (size_t i : order) {
    const Model::SentRecord &s = *sent[i];
    uint64_t arrival           = ns_at(h, s.accept_cycle);
    uint64_t budget            = w.budget[s.queue];
    packets.push_back(
        EdfPacket{s.accept_cycle, s.queue, s.length, arrival + (budget << 6), (arrival >> 6) + budget});
    done.push_back(block_done[i]);
  }

  // Block timing seen in the run: acceptance to visible for head arrivals,
  // pop decision to dequeue transfer, and the debit delay that matched
  std::vector<uint64_t> head_visible, wire_lag;
  std::vector<uint64_t> last_pop(w.cls.size(), UINT64_MAX);
  std::vector<size_t> by_pop = order;
  std::sort(by_pop.begin(), by_pop.end(),
            [&](size_t a, size_t b) { return popped[a]->cycle < popped[b]->cycle; });
  for (size_t i : by_pop) {
    const Model::PopRecord &p = *popped[i];
    if (p.inserted != last_pop[p.queue]) head_visible.push_back(p.inserted + 2 - sent[i]->accept_cycle);
    last_pop[p.queue] = p.cycle;
    wire_lag.push_back(sent[i]->cycle - p.cycle);
  }
  std::sort(head_visible.begin(), head_visible.end());
  std::sort(wire_lag.begin(), wire_lag.end());
  std::vector<int> delays = h.model().debit_delays();
  uint32_t visible = uint32_t(head_visible.front());
  uint32_t lag     = uint32_t(wire_lag[wire_lag.size() / 2]);
  uint32_t debit   = delays.empty() ? 2 : uint32_t(delays.back());
  std::string delay_list;
  for (int d : delays) delay_list += (delay_list.empty() ? "" : ",") + std::to_string(d);
  uint64_t clamps = 0;
  for (const char *name : {"clamp_low", "clamp_high"})
    clamps += h.model().cover_count(name);
  char line[300];
  snprintf(line, sizeof(line),
           "edf_block_timing workload=fidelity head_visible_cycles=%llu..%llu "
           "pop_to_wire_cycles=%llu..%llu matching_debit_delays=%s clamps=%llu",
           (unsigned long long)head_visible.front(), (unsigned long long)head_visible.back(),
           (unsigned long long)wire_lag.front(), (unsigned long long)wire_lag.back(),
           delay_list.c_str(), (unsigned long long)clamps);
  h.metric(line);

  // Pops of the block that took a packet while one with a smaller key was
  // accepted but not yet visible, and pops with another visible entry of an
  // equal key, accepted earlier or later
  uint64_t smaller_unseen = 0, equal_earlier = 0, equal_later = 0;
  for (size_t a = 0; a < count; a++) {
    uint64_t t = popped[order[a]]->cycle;
    bool unseen = false, earlier = false, later = false;
    for (size_t b = 0; b < count; b++) {
      const Model::PopRecord &f = *popped[order[b]];
      if (b == a || packets[b].accept_cycle > t || f.cycle <= t) continue;
      if (packets[b].tick_key < packets[a].tick_key) unseen = true;
      if (packets[b].tick_key == packets[a].tick_key && f.inserted + 2 <= t)
        (b < a ? earlier : later) = true;
    }
    smaller_unseen += unseen;
    equal_earlier += earlier;
    equal_later += later && !earlier;
  }
  snprintf(line, sizeof(line),
           "edf_block_pops workload=fidelity smaller_key_not_visible=%llu "
           "equal_key_earlier_arrival_waits=%llu equal_key_only_later_arrivals_wait=%llu",
           (unsigned long long)smaller_unseen, (unsigned long long)equal_earlier,
           (unsigned long long)equal_later);
  h.metric(line);

  // Block against the ideal-EDF model and its variants
  auto percent = [&](uint64_t misses) { return 100.0 * double(misses) / double(count); };
  double block = percent(edf_misses(h, packets, done));
  double ideal = 0;
  for (const EdfScheduler &s : edf_schedulers(visible, lag, debit)) {
    std::vector<uint64_t> model_done =
        replay_edf(packets, s, uint32_t(w.cls.size()), FIDELITY_CREDITS, h.knobs.mac_bytes_cycle);
    if (model_done.empty()) {
      h.fail("the %s scheduler did not drain the wire", s.name);
      return;
    }
    double rate = percent(edf_misses(h, packets, model_done));
    if (std::string(s.name) == "ideal") ideal = rate;
    size_t same = 0;
    for (size_t i = 0; i < count; i++) same += model_done[i] == done[i];
    snprintf(line, sizeof(line),
             "edf_model_variant workload=fidelity model=%s miss_percent=%.2f "
             "block_minus_model=%.2f same_departure_cycle=%zu tick_deadline_miss_percent=%.2f",
             s.name, rate, block - rate, same, percent(edf_misses(h, packets, model_done, true)));
    h.metric(line);
  }
  double wire = percent(wire_edf_misses(h, packets));
  snprintf(line, sizeof(line), "edf_block_tick_deadlines workload=fidelity miss_percent=%.2f",
           percent(edf_misses(h, packets, done, true)));
  h.metric(line);
  snprintf(line, sizeof(line),
           "edf_deadline_miss workload=fidelity block_percent=%.2f ideal_model_percent=%.2f "
           "difference_points=%.2f wire_percent=%.2f wire_difference_points=%.2f",
           block, ideal, block - ideal, wire, block - wire);
  h.metric(line);
  if (block - ideal > 0.5)
    h.fail("EDF miss rate %.2f percent, %.2f points above the ideal-EDF model (target 0.5)",
           block, block - ideal);
}

}  // namespace jf
