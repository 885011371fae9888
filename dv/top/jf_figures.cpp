// ============================================================================
// jf_figures.cpp : decision rate, latency and fidelity measurements
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>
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

// The target is one pop per cycle. Over a window of a few thousand cycles a
// rate of 0.995 or more is reported as meeting it.
constexpr double FULL_RATE = 0.995;

// A MAC transmit FIFO of 4 KB, so the wire order follows the block's order
constexpr uint32_t FIDELITY_CREDITS = 64;

// Pops per cycle over the `window` cycles that follow the first pop after
// the dequeue stream is released, with the tree's refill paths over them
static double release_and_measure(Harness &h, uint64_t window, Harness::TreePath *paths = nullptr) {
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
  return double(h.model().live_pops_total - start) / double(window);
}

static void report_rate(Harness &h, const char *pattern, uint32_t policy, uint64_t queues,
                        double rate, double target) {
  char line[200];
  snprintf(line, sizeof(line), "decision_rate pattern=%s policy=%s queues=%llu pops_per_cycle=%.3f",
           pattern, policy_name(policy), (unsigned long long)queues, rate);
  h.metric(line);
  if (target > 0 && rate < target)
    h.fail("decision rate %.3f on %s under %s with %llu queues misses %.3f", rate, pattern,
           policy_name(policy), (unsigned long long)queues, target);
}

// Queues spread over the whole queue space
static uint32_t spread_queue(uint32_t i, uint32_t count) {
  uint32_t nq = uint32_t(build_sizes().queues);
  if (count >= nq) return i;
  return uint32_t((uint64_t(i) * 2741u) % nq);
}

static void backlogged_rate(Harness &h, uint32_t queues, uint32_t per_queue, uint64_t window,
                            const char *pattern) {
  h.reset();
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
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
    double rate = release_and_measure(h, window);
    report_rate(h, pattern, policy, queues, rate, FULL_RATE);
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
    double rate = double(end_pops - start_pops) / double(end_cycle - start_cycle);
    report_rate(h, "new_queue", policy, nq, rate, 0.5);
    h.settle(400000);
  }
}

// One backlogged queue
JF_TEST(rate_lone) {
  h.reset();
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    h.knobs.deq_ready = 0.0;
    uint32_t depth    = SMALL_BUILD ? 30 : 2000;
    for (uint32_t j = 0; j < depth; j++) {
      h.send(3, 64, j);
      while (h.enq_waiting() > 16) h.tick();
    }
    h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 400, "preload");
    h.run(32);
    double rate = release_and_measure(h, SMALL_BUILD ? 40 : 1500);
    report_rate(h, "lone", policy, 1, rate, 1.0 / 3.0);
    h.settle(400000);
  }
}

// Single-descriptor queues whose small keys enter at every 64th push behind
// larger filler keys. With pushes placed into the least occupied subtree, the
// small keys gather below one path, so each pop refills from that path.
static double same_path_rate(Harness &h, uint32_t policy, uint32_t hot_count, uint32_t hot_depth,
                             uint32_t period, uint32_t filler_class, Harness::TreePath &paths) {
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
  uint64_t window = uint64_t(hot_count) * hot_depth * 3 / 4;
  double rate     = release_and_measure(h, window, &paths);
  h.settle(800000);
  return rate;
}

// The pattern counts as reached when at least nine in ten pops of the
// window refill from the node of the first RAM level that the pop before
// them refilled from, as the tree monitor reports.
constexpr double SAME_PATH_SHARE = 0.9;

static void report_paths(Harness &h, const char *pattern, uint32_t policy,
                         const Harness::TreePath &paths) {
  double share = paths.pops == 0 ? 0.0 : double(paths.same) / double(paths.pops);
  char line[200];
  snprintf(line, sizeof(line),
           "same_path_share pattern=%s policy=%s pops=%llu same_path_pops=%llu share=%.3f", pattern,
           policy_name(policy), (unsigned long long)paths.pops, (unsigned long long)paths.same,
           share);
  h.metric(line);
  if (share < SAME_PATH_SHARE)
    h.fail("%llu of %llu pops on %s refilled from the path of the pop before, under %.0f%%",
           (unsigned long long)paths.same, (unsigned long long)paths.pops, pattern,
           SAME_PATH_SHARE * 100);
}

JF_TEST(rate_same_path) {
  h.reset();
  uint32_t period = SMALL_BUILD ? 4 : 64;
  uint32_t count  = SMALL_BUILD ? 2 : 200;
  Harness::TreePath paths;
  double rate = same_path_rate(h, POL_HOST, count, 1, period, 0, paths);
  report_paths(h, "same_path", POL_HOST, paths);
  report_rate(h, "same_path", POL_HOST, count, rate, FULL_RATE);
}

// Second review case 5: top-class queues placed under one subtree
JF_TEST(sr5_sp_subtree_rate) {
  h.reset();
  h.set_policy(POL_SP);
  uint32_t period = SMALL_BUILD ? 2 : 64;
  uint32_t hot    = SMALL_BUILD ? 4 : 8;
  uint32_t depth  = SMALL_BUILD ? 4 : 100;
  Harness::TreePath paths;
  double rate = same_path_rate(h, POL_SP, hot, depth, period, 5, paths);
  report_paths(h, "sp_subtree", POL_SP, paths);
  report_rate(h, "sp_subtree", POL_SP, hot, rate, FULL_RATE);
}

// ============================================================================
// Latency on an idle port
// ============================================================================

JF_TEST(latency_idle) {
  h.reset();
  uint64_t worst = 0;
  uint32_t nq    = uint32_t(build_sizes().queues);
  for (uint32_t policy = 0; policy < 5; policy++) {
    h.set_policy(policy);
    for (int i = 0; i < 20; i++) {
      h.settle();
      h.run(20);
      uint64_t before = h.model().max_latency;
      h.model().max_latency = 0;
      h.send(uint32_t(h.pick(0, nq - 1)), uint32_t(h.pick(0, 1500)), uint32_t(h.pick(0, 65535)));
      h.settle();
      worst = std::max(worst, h.model().max_latency);
      h.model().max_latency = std::max(before, h.model().max_latency);
    }
  }
  char line[128];
  snprintf(line, sizeof(line), "latency_idle cycles=%llu", (unsigned long long)worst);
  h.metric(line);
  if (worst > 16) h.fail("idle-port latency %llu cycles misses 16", (unsigned long long)worst);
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
  const char *path = "dv/tests/cases/fidelity_10q_1000p.txt";
  std::ifstream in(path);
  if (!in) {
    h.fail("cannot read %s", path);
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
  for (auto &p : h.model().pop_log)
    if (int(w.cls[p.queue]) > p.best_class) inversions++;
  char line[128];
  snprintf(line, sizeof(line), "sp_priority_inversions workload=fidelity count=%llu pops=%zu",
           (unsigned long long)inversions, h.model().pop_log.size());
  h.metric(line);
  if (inversions != 0) h.fail("SP priority inversions on the fidelity workload");
}

JF_TEST(fidelity_edf) {
  FidelityWorkload w;
  if (!load_workload(h, w)) return;
  run_workload(h, w, POL_EDF);

  struct Job {
    uint64_t arrival_ns;
    uint64_t deadline_ns;
    double   service_ns;
    uint32_t handle;
  };
  std::vector<Job> jobs(w.packets.size());
  for (auto &s : h.model().sent_log) {
    if (s.handle >= jobs.size()) continue;
    uint64_t arrival = ns_at(h, s.accept_cycle);
    uint64_t key     = (arrival >> 6) + w.budget[s.queue];
    jobs[s.handle]   = Job{arrival, key << 6, std::max<uint32_t>(s.length, 64) / 25.0, s.handle};
  }
  uint64_t dut_miss = 0;
  for (auto &d : h.departures) {
    if (d.handle >= jobs.size()) continue;
    if (ns_at(h, d.done_cycle) > jobs[d.handle].deadline_ns) dut_miss++;
  }

  // Ideal EDF: a work-conserving wire that always sends the earliest deadline
  std::vector<Job> by_arrival = jobs;
  std::sort(by_arrival.begin(), by_arrival.end(),
            [](const Job &a, const Job &b) { return a.arrival_ns < b.arrival_ns; });
  auto later = [](const Job &a, const Job &b) {
    return a.deadline_ns != b.deadline_ns ? a.deadline_ns > b.deadline_ns : a.arrival_ns > b.arrival_ns;
  };
  std::priority_queue<Job, std::vector<Job>, decltype(later)> ready(later);
  double now = 0;
  size_t next = 0;
  uint64_t ideal_miss = 0;
  while (next < by_arrival.size() || !ready.empty()) {
    if (ready.empty() && double(by_arrival[next].arrival_ns) > now) now = double(by_arrival[next].arrival_ns);
    while (next < by_arrival.size() && double(by_arrival[next].arrival_ns) <= now)
      ready.push(by_arrival[next++]);
    Job job = ready.top();
    ready.pop();
    now += job.service_ns;
    if (now > double(job.deadline_ns)) ideal_miss++;
  }

  double dut_rate   = 100.0 * double(dut_miss) / double(jobs.size());
  double ideal_rate = 100.0 * double(ideal_miss) / double(jobs.size());
  char line[200];
  snprintf(line, sizeof(line),
           "edf_deadline_miss workload=fidelity block_percent=%.2f ideal_percent=%.2f "
           "difference_points=%.2f",
           dut_rate, ideal_rate, dut_rate - ideal_rate);
  h.metric(line);
  if (dut_rate - ideal_rate > 0.5) h.fail("EDF miss rate more than 0.5 points above ideal EDF");
}

}  // namespace jf
