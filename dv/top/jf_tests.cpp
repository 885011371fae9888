// ============================================================================
// jf_tests.cpp : directed, register, reset and random tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "jf_harness.h"
#include "jf_test_steps.h"

namespace jf {

// ============================================================================
// Helpers
// ============================================================================

static uint32_t queues_in_build() { return uint32_t(build_sizes().queues); }

// Lets every queued beat commit before the test changes a register
static void flush_sends(Harness &h) {
  h.run_until([&] { return h.enq_waiting() == 0; }, 2000, "queued beats");
  h.run(COMMIT_DELAY + 2);
}

static uint32_t handle_mask(uint32_t handle) { return handle & 0xFFFF; }

// Cycle of the next pop of a queue
static uint64_t wait_pop_of(Harness &h, uint32_t queue, uint64_t limit) {
  uint64_t before = h.model().queue(queue).pops_decided;
  h.run_until([&] { return h.model().queue(queue).pops_decided != before; }, limit, "a pop");
  return h.model().queue(queue).last_pop_cycle;
}

// ============================================================================
// Corner cases of the requirements
// ============================================================================

// An enqueue of a queue commits in the cycle that pops its last descriptor.
// A lone beat is followed by a second beat of its queue after every gap from
// 0 to 15 cycles, with pops free to run, so the second commit sweeps across
// the pop of the first.
JF_TEST(corner_enq_last_pop) {
  h.reset();
  uint32_t nq = queues_in_build();
  for (int round = 0; round < 6; round++) {
    for (uint32_t gap = 0; gap < 16; gap++) {
      uint32_t q = (gap + uint32_t(round)) % nq;
      h.send(q, 64, 10);
      h.run_until([&] { return h.enq_waiting() == 0; }, 100, "first beat");
      h.run(gap);
      h.send(q, 64, 11);
      if (round % 2) h.send((q + 1) % nq, 64, 5);
      h.settle();
    }
  }
  h.require_cover("enq_meets_last_pop", 4);
}

// Entries that the flip-flop levels of the tree hold, 2 + 4 in the small
// build and 4 + 16 + 64 at full size
static size_t flop_level_entries() { return SMALL_BUILD ? 6 : 84; }

// Pushes and replaces back to back at full rate with keys near the minimum,
// so pushes descend through nodes that a replace is refilling. With
// ram_levels set, the tree must hold more entries than its flip-flop levels
// at some point, so pushes reach the RAM levels.
static void push_replace_traffic(Harness &h, uint32_t queues, uint64_t beats, bool ram_levels) {
  h.reset();
  uint32_t center = 1000;
  size_t   peak   = 0;
  for (uint64_t i = 0; i < beats; i++) {
    uint32_t q = uint32_t(h.pick(0, queues - 1));
    for (int tries = 0; tries < 8 && h.chance(0.5); tries++) {
      uint32_t fresh = uint32_t(h.pick(0, queues - 1));
      if (h.model().queue(fresh).fifo.empty()) {
        q = fresh;
        break;
      }
    }
    uint32_t rank = center + uint32_t(h.pick(0, 40));
    if (h.chance(0.3)) rank = center - uint32_t(h.pick(0, 20));
    h.send(q, uint32_t(h.pick(0, 300)), rank);
    if (i % 8 == 0) center += 3;
    while (h.enq_waiting() > 8) {
      h.tick();
      peak = std::max(peak, h.model().tree_size());
    }
  }
  h.settle();
  if (ram_levels && peak <= flop_level_entries())
    h.fail("the tree held at most %zu entries, so no push reached the RAM levels", peak);
  h.require_cover("op_push_after_replace", 20);
  h.require_cover("op_replace_after_push", 20);
  h.require_cover("op_replace_arrival", 10);
}

JF_TEST(corner_push_replace) { push_replace_traffic(h, queues_in_build(), 6000, false); }

JF_TEST(corner_push_replace_full) { push_replace_traffic(h, 3000, 30000, true); }

// Keys on both sides of the 2^16 wrap, at and past the window edges
JF_TEST(corner_key_wrap) {
  h.reset();
  const uint32_t base = 0xFFF0;
  std::vector<uint32_t> ranks = {base,          base + 1,      base + 15,   base + 16,
                                 base + 100,    base + 32767,  base + 32768, base + 40000,
                                 base - 32767,  base - 40000,  base + 20,   base - 1};
  uint32_t nq = queues_in_build();
  for (int round = 0; round < 3; round++) {
    exhaust_credits(h, nq - 1);
    for (size_t i = 0; i < ranks.size(); i++) {
      uint32_t q = uint32_t(i % (nq - 1));
      h.send(q, 64, (ranks[(i + round) % ranks.size()]) & 0xFFFF);
    }
    h.run_until([&] { return h.enq_waiting() == 0; }, 400, "beats");
    h.run(40);
    h.read(REG_WINDOW_BASE);
    h.read(REG_TREE_COUNT);
    restore_credits(h);
    h.settle();
  }

  // EDF keys around the wrap of time_ns[21:6]
  uint64_t host_wraps = h.model().cover_count("key_wrap");
  h.set_policy(POL_EDF);
  h.time_base = (uint64_t(0xFFF0) << 6) - h.time_ns() + h.time_base;
  for (uint32_t q = 0; q < nq; q++) h.qwrite(q, REG_QBUDGET, q * 7);
  for (int i = 0; i < 400; i++) {
    h.send(uint32_t(h.pick(0, nq - 1)), uint32_t(h.pick(0, 1500)));
    h.run(uint64_t(h.pick(0, 6)));
  }
  h.settle();
  h.read(REG_CNT_CLAMPS);
  expect(h, h.model().cover_count("key_wrap") > host_wraps, "no EDF key entered across the wrap");
  h.require_cover("key_wrap");
  h.require_cover("clamp_low");
  h.require_cover("clamp_high");
}

// Disable of the queue at the root, committed around the cycle of its pop
JF_TEST(corner_flush_root) {
  h.reset();
  const uint32_t filler = 0;
  const uint32_t target = 1;
  int64_t pop_offset    = 0;
  int64_t commit_delay  = 0;
  for (int round = 0; round < 12; round++) {
    exhaust_credits(h, filler);
    for (int i = 0; i < 3; i++) h.send(target, 64, 5);
    h.send(2, 64, 900);
    h.run_until([&] { return h.enq_waiting() == 0; }, 200, "beats");
    h.write(REG_QSEL, target);
    h.run(20);
    if (round == 0) {
      uint64_t release = h.cycle;
      h.mac_return(1);
      pop_offset      = int64_t(wait_pop_of(h, target, 400)) - int64_t(release);
      uint64_t issued = h.cycle;
      AxiHandle op    = h.axi_write(REG_QCTRL, 0, 0xF, true);
      h.run_until([&] { return op->done; }, 400, "disable");
      commit_delay = int64_t(h.model().queue(target).disable_cycle) - int64_t(issued);
    } else {
      int delta        = (round % 6) - 2;
      int64_t release  = int64_t(h.cycle) + 30;
      int64_t issue_at = release + pop_offset + delta - commit_delay;
      AxiHandle op;
      for (int64_t c = int64_t(h.cycle); c < release + 60; c = int64_t(h.cycle)) {
        if (c == release) h.mac_return(1);
        if (c == issue_at) op = h.axi_write(REG_QCTRL, 0, 0xF, true);
        h.tick();
      }
      if (op) h.run_until([&] { return op->done; }, 400, "disable");
    }
    restore_credits(h);
    h.settle();
    enable_queue(h, target);
    h.read(REG_FREE_COUNT);
  }
  h.read(REG_CNT_STALE);
  h.read(REG_CNT_FLUSHED);
  h.require_cover("disable_root");
  h.require_cover("disable_pop_in_flight");
  h.require_cover("pop_in_disable_cycle");
}

// ============================================================================
// Design review findings
// ============================================================================

// After reset the first EDF key sets the window, so a late clock is not
// clamped. After an SRPT queue drains, small jobs keep their own order.
JF_TEST(dr03_window_restart) {
  h.time_base = uint64_t(40000) << 6;
  h.reset(4, false);
  h.set_policy(POL_EDF);
  uint32_t nq = queues_in_build();
  for (uint32_t q = 0; q < nq; q++) h.qwrite(q, REG_QBUDGET, 10 * q);
  for (int i = 0; i < 64; i++) h.send(uint32_t(i % nq), 64);
  h.settle();
  uint32_t clamps = h.read(REG_CNT_CLAMPS);
  expect(h, clamps == 0, "EDF keys after reset were clamped");

  h.set_policy(POL_SRPT);
  exhaust_credits(h, 0);
  for (int i = 0; i < 12; i++) h.send(1, 16383);
  h.run(60);
  restore_credits(h);
  h.settle();
  exhaust_credits(h, 0);
  uint32_t sizes[] = {1000, 64, 600, 200};
  for (int i = 0; i < 4; i++) h.send(uint32_t(2 + i), sizes[i]);
  h.run(60);
  h.model().record_pops = true;
  h.model().pop_log.clear();
  restore_credits(h);
  h.settle();
  std::vector<uint32_t> order;
  for (auto &p : h.model().pop_log)
    if (p.queue >= 2 && p.queue < 6) order.push_back(p.queue);
  expect(h, order == std::vector<uint32_t>({3, 5, 4, 2}),
         "small SRPT jobs after a drain did not leave in size order");
}

// Pops that skip a young smaller entry, mixed with keys at the top edge of
// the window, so the base must include young entries
JF_TEST(dr04_young_skip) {
  h.reset();
  uint32_t nq   = queues_in_build();
  uint32_t base = 100;
  for (int i = 0; i < 6000; i++) {
    uint32_t q = uint32_t(h.pick(0, nq - 1));
    uint32_t rank;
    switch (h.pick(0, 5)) {
      case 0: rank = base - uint32_t(h.pick(1, 50)); break;
      case 1: rank = base + 32766 - uint32_t(h.pick(0, 2)); break;
      case 2: rank = base + 32767 + uint32_t(h.pick(0, 5)); break;
      default: rank = base + uint32_t(h.pick(0, 200)); break;
    }
    h.send(q, 64, rank & 0xFFFF);
    if (i % 16 == 0) base += 7;
    while (h.enq_waiting() > 2) h.tick();
    if (h.chance(0.3)) h.tick();
  }
  h.settle();
  h.read(REG_CNT_CLAMPS);
  h.require_cover("pop_skips_young", 50);
  h.require_cover("clamp_high");
}

// Pops drawn from one queue while the others hold entries, so allocation
// follows the freed entries of one region
JF_TEST(dr05_store_full_skew) {
  h.reset();
  uint32_t descs = uint32_t(build_sizes().descs);
  uint32_t nq    = queues_in_build();
  exhaust_credits(h, 0);
  for (uint32_t i = 0; i < descs + 8; i++) h.send(1 + (i % (nq - 1)), 64, 100 + i);
  h.run_until([&] { return h.enq_waiting() == 0; }, 4 * descs + 400, "fill");
  h.run(20);
  h.read(REG_FREE_COUNT);
  h.read(REG_CNT_SFULL);
  for (int burst = 0; burst < 20; burst++) {
    h.mac_return(uint32_t(h.pick(1, 4)));
    for (int i = 0; i < 6; i++) h.send(1 + uint32_t(h.pick(0, nq - 2)), 64, 100);
    h.run(uint64_t(h.pick(1, 12)));
  }
  restore_credits(h);
  h.settle();
  h.read(REG_FREE_COUNT);
  h.require_cover("status_store_full", 8);
}

// Disables, re-enables and cancels under traffic, then every entry must
// come back and every walk must end
JF_TEST(dr06_disable_race) {
  h.reset();
  uint32_t nq = queues_in_build();
  h.knobs.deq_ready = 0.7;
  for (int i = 0; i < 3000; i++) {
    if (h.enq_waiting() < 4) h.send(uint32_t(h.pick(0, nq - 1)), uint32_t(h.pick(0, 2000)),
                                    uint32_t(h.pick(0, 500)) + uint32_t(i / 4));
    if (h.axi_idle() && h.chance(0.05)) {
      uint32_t q = uint32_t(h.pick(0, nq - 1));
      h.axi_write(REG_QSEL, q);
      h.axi_write(REG_QCTRL, h.chance(0.5) ? 1 : 0);
      if (h.chance(0.3)) h.axi_write(REG_QCTRL, h.chance(0.5) ? 1 : 0);
    }
    h.tick();
  }
  h.settle();
  for (uint32_t q = 0; q < nq; q++) enable_queue(h, q);
  h.settle();
  uint32_t free_count = h.read(REG_FREE_COUNT);
  expect(h, free_count == uint32_t(build_sizes().descs), "store entries leaked after disables");
  h.require_cover("disable_flush", 5);
  h.require_cover("enable_held");
}

// A push followed at once by a pop, with head arrivals and pops interleaved
JF_TEST(dr07_push_then_pop) {
  h.reset();
  uint32_t nq = queues_in_build();
  for (int i = 0; i < 4000; i++) {
    uint32_t q = uint32_t(h.pick(0, nq - 1));
    for (int tries = 0; tries < 8 && !h.model().queue(q).fifo.empty(); tries++)
      q = uint32_t(h.pick(0, nq - 1));
    h.send(q, 64, uint32_t(i));
    while (h.enq_waiting() > 1) h.tick();
    h.run(h.pick(0, 2));
  }
  h.settle();
  h.require_cover("op_pop_after_push", 100);
}

// The walker keeps going while pops run at full rate
JF_TEST(dr08_walker_progress) {
  h.reset();
  uint32_t nq     = queues_in_build();
  uint32_t victim = nq - 1;
  uint32_t depth  = SMALL_BUILD ? 12 : 2000;
  uint32_t busy   = SMALL_BUILD ? 12 : 400;
  h.set_policy(POL_SP);
  h.qwrite(victim, REG_QCTRL, 1 | (7 << 8));
  h.knobs.deq_ready = 0.0;
  for (uint32_t i = 0; i < depth; i++) h.send(victim, 64);
  h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 200, "victim backlog");

  // Class 0 keeps the port busy at full rate through the walk
  auto feed = [&] {
    uint64_t others = h.model().queued() - h.model().queue(victim).fifo.size();
    if (h.enq_waiting() < 2 && others < busy) h.send(uint32_t(h.pick(0, nq - 2)), 64);
  };
  h.knobs.deq_ready = 1.0;
  for (int i = 0; i < 100; i++) {
    feed();
    h.tick();
  }
  h.write(REG_QSEL, victim);
  uint32_t snapshot = uint32_t(h.model().queue(victim).fifo.size());
  AxiHandle off     = h.axi_write(REG_QCTRL, 7 << 8);
  uint64_t pops     = h.model().live_pops_total;
  uint64_t start    = h.cycle;
  for (uint64_t i = 0; i < 400000 && (!off->done || h.model().queue(victim).flushing); i++) {
    feed();
    h.tick();
  }
  double rate = double(h.model().live_pops_total - pops) / double(h.cycle - start);
  h.settle();
  char line[200];
  snprintf(line, sizeof(line), "walk_wait test=%s entries=%u cycles=%llu pops_per_cycle=%.3f",
           h.test_name.c_str(), snapshot, (unsigned long long)h.model().max_walk_wait, rate);
  h.metric(line);
  expect(h, snapshot * 2 >= depth, "the victim drained before its disable, so the test lost its point");
  h.require_cover("recheck");
}

// Keys of a deep SRPT queue saturate below half the window
JF_TEST(dr11_srpt_saturation) {
  h.reset();
  h.set_policy(POL_SRPT);
  exhaust_credits(h, 0);
  uint32_t depth = SMALL_BUILD ? 30 : 200;
  for (uint32_t i = 0; i < depth; i++) h.send(1, 16383);
  h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 200, "deep queue");
  h.mac_return(2);
  h.run(40);
  h.send(2, 64);
  h.send(3, 640);
  h.run(40);
  h.model().record_pops = true;
  h.model().pop_log.clear();
  restore_credits(h);
  h.settle();
  std::vector<uint32_t> order;
  for (auto &p : h.model().pop_log) order.push_back(p.queue);
  expect(h, order.size() >= 2 && order[0] == 2 && order[1] == 3,
         "small SRPT jobs did not overtake a deep queue");
}

// A WFQ queue idle while the others moved its old tag far behind starts
// at the base when it returns
JF_TEST(dr12_wfq_idle_return) {
  h.reset();
  h.set_policy(POL_WFQ);
  for (uint32_t q = 2; q < 5; q++) h.qwrite(q, REG_QCOST, 64);
  for (int i = 0; i < 20; i++) h.send(1, 64);
  h.settle();
  for (int i = 0; i < 3000; i++) {
    h.send(2 + uint32_t(i % 3), 64);
    while (h.enq_waiting() > 4) h.tick();
  }
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.send(1, 64);
  for (int i = 0; i < 40; i++) h.send(2 + uint32_t(i % 3), 64);
  h.settle();
  auto &log        = h.model().pop_log;
  int32_t distance = 0x10000;
  for (auto &p : log) {
    if (p.queue == 1) {
      distance = sdiff16(p.key, log.front().key);
      break;
    }
  }
  expect(h, distance <= 3 * 4096, "a WFQ queue returning from idle waited behind the others");
}

// Beats to a disabled queue and to a full queue never stall the stream
JF_TEST(enq_reject_flow) {
  h.reset();
  disable_queue(h, 1);
  h.qwrite(2, REG_QCAP, 0);
  uint64_t accepted = 0;
  uint64_t start    = h.cycle;
  for (int i = 0; i < 900; i++) {
    uint32_t q = uint32_t(i % 3) + 1;
    h.send(q == 3 ? 3 : q, 64);
    while (h.enq_waiting() > 2) {
      h.tick();
      if (h.enq_fired_now) accepted++;
    }
  }
  double rate = double(accepted) / double(h.cycle - start);
  h.settle();
  char line[128];
  snprintf(line, sizeof(line), "enqueue_rate pattern=rejects_mixed beats_per_cycle=%.3f", rate);
  h.metric(line);

  // Responses are always taken and at most every third beat can become a head
  // arrival, so the handshake leaves no reason to drop s_enq_tready here
  expect(h, rate >= 1.0, "beats to a disabled or full queue slowed the enqueue stream");
}

// Free entries plus queued descriptors account for the whole store
JF_TEST(dr13_free_accounting) {
  h.reset();
  uint32_t nq = queues_in_build();
  exhaust_credits(h, 0);
  uint32_t sent = 0;
  for (uint32_t q = 1; q < nq; q++) {
    for (int i = 0; i < 3; i++, sent++) h.send(q, 64);
  }
  h.run_until([&] { return h.enq_waiting() == 0; }, 400, "beats");
  h.run(20);
  uint32_t free_count = h.read(REG_FREE_COUNT);
  expect(h, free_count + sent == uint32_t(build_sizes().descs), "FREE_COUNT plus queued is not the store size");
  disable_queue(h, 1);
  h.run(100);
  h.read(REG_FREE_COUNT);
  restore_credits(h);
  h.settle();
  enable_queue(h, 1);
  free_count = h.read(REG_FREE_COUNT);
  expect(h, free_count == uint32_t(build_sizes().descs), "FREE_COUNT did not return to the store size");
}

// Per-queue register accesses keep a bounded latency under full traffic
JF_TEST(dr14_reg_under_traffic) {
  h.reset();
  uint32_t nq = queues_in_build();
  uint64_t worst = 0;
  for (int i = 0; i < 200; i++) {
    for (int k = 0; k < 30; k++) h.send(uint32_t(h.pick(0, nq - 1)), 64, uint32_t(i));
    uint32_t q = uint32_t(h.pick(0, nq - 1));
    h.write(REG_QSEL, q);
    uint64_t start = h.cycle;
    AxiHandle op   = h.chance(0.5) ? h.axi_read(REG_QDEPTH) : h.axi_write(REG_QCAP, 0xFFFF);
    h.run_until([&] { return op->done; }, 400, "per-queue access");
    worst = std::max<uint64_t>(worst, op->response_cycle - start);
  }
  h.settle();
  char line[128];
  snprintf(line, sizeof(line), "register_latency_max test=%s cycles=%llu", h.test_name.c_str(),
           (unsigned long long)worst);
  h.metric(line);
  expect(h, worst <= 24, "a per-queue access under full traffic took more than 24 cycles");
}

// ============================================================================
// Second review cases
// ============================================================================

JF_TEST(sr1_host_order) {
  h.reset();
  exhaust_credits(h, 0);
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.send(1, 64, 100);
  h.send(2, 64, 50);
  h.send(3, 64, 20);
  h.run(40);
  restore_credits(h);
  h.settle();
  std::vector<uint32_t> order;
  for (auto &p : h.model().pop_log) order.push_back(p.queue);
  expect(h, order == std::vector<uint32_t>({3, 2, 1}), "host ranks 100, 50, 20 did not leave as C, B, A");
}

JF_TEST(sr2_wfq_alternate) {
  h.reset();
  h.set_policy(POL_WFQ);
  exhaust_credits(h, 0);
  uint32_t depth = SMALL_BUILD ? 24 : 1000;
  for (uint32_t i = 0; i < depth; i++) h.send(1, 64);
  h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 200, "backlog of A");
  h.run(20);
  h.model().record_pops = true;
  h.model().pop_log.clear();
  restore_credits(h);
  for (uint32_t i = 0; i < depth; i++) {
    h.send(2, 64);
    while (h.enq_waiting() > 4) h.tick();
  }
  h.settle();
  size_t first_b = 0;
  auto &log      = h.model().pop_log;
  while (first_b < log.size() && log[first_b].queue != 2) first_b++;
  size_t run = 0, worst = 0;
  for (size_t i = first_b; i < log.size(); i++) {
    if (log[i].queue == 1 && i + 1 < log.size()) {
      run++;
      worst = std::max(worst, run);
    } else {
      run = 0;
    }
    if (i > first_b + depth / 2) break;
  }

  // A run of A can only be seen while A is backlogged
  bool a_after = false;
  for (size_t i = first_b + depth / 2 + 1; i < log.size(); i++) a_after = a_after || log[i].queue == 1;
  char line[128];
  snprintf(line, sizeof(line), "wfq_longest_run test=%s pops=%zu", h.test_name.c_str(), worst);
  h.metric(line);
  expect(h, a_after, "A ran dry before the window after the first pop of B ended, so the test lost its point");
  expect(h, worst <= 3, "WFQ queue A won a long run of pops against B at equal weight");
}

JF_TEST(sr3_sp_idle_return) {
  h.reset();
  h.set_policy(POL_SP);
  uint32_t nq = queues_in_build();
  for (uint32_t q = 0; q < nq; q++) h.qwrite(q, REG_QCTRL, 1 | (2 << 8));
  h.send(1, 64);
  h.settle();
  for (int i = 0; i < 6000; i++) {
    h.send(2 + uint32_t(i % 3), 64);
    while (h.enq_waiting() > 4) h.tick();
  }
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.send(1, 64);
  for (int i = 0; i < 60; i++) h.send(2 + uint32_t(i % 3), 64);
  h.settle();
  // Rounds already queued in the other queues are served first, thousands of
  // rounds behind would show as a large distance
  auto &log = h.model().pop_log;
  int32_t distance = 0x1000;
  for (auto &p : log) {
    if (p.queue == 1) {
      distance = sdiff13(p.key & 0x1FFF, log.front().key & 0x1FFF);
      break;
    }
  }
  char line[128];
  snprintf(line, sizeof(line), "sp_return_rounds test=%s rounds=%d", h.test_name.c_str(), distance);
  h.metric(line);
  expect(h, distance >= 0 && distance <= 8, "an SP queue back from idle was not served in the next round");
}

JF_TEST(sr4_srpt_remaining) {
  h.reset();
  h.set_policy(POL_SRPT);
  exhaust_credits(h, 0);
  for (int i = 0; i < 10; i++) h.send(1, 64);
  for (int i = 0; i < 5; i++) h.send(2, 64);
  h.run(60);
  h.model().record_pops = true;
  h.model().pop_log.clear();
  restore_credits(h);
  h.settle();
  size_t last_a = 0, last_b = 0;
  auto &log     = h.model().pop_log;
  for (size_t i = 0; i < log.size(); i++) {
    if (log[i].queue == 1) last_a = i;
    if (log[i].queue == 2) last_b = i;
  }
  expect(h, last_b < last_a, "SRPT queue B with less remaining work did not finish first");
}

// Store entries of a disabled low-priority queue come back while higher
// classes keep the port busy, and its re-enable completes at once
JF_TEST(sr6_sp_disable_reclaim) {
  h.reset();
  h.set_policy(POL_SP);
  uint32_t nq     = queues_in_build();
  uint32_t victim = nq - 1;
  uint32_t depth  = SMALL_BUILD ? 14 : 1500;
  uint32_t busy   = SMALL_BUILD ? 10 : 200;
  h.qwrite(victim, REG_QCTRL, 1 | (7 << 8));

  // Class 0 queues stay backlogged from here on
  auto feed = [&] {
    uint64_t others = h.model().queued() - h.model().queue(victim).fifo.size();
    if (h.enq_waiting() < 2 && others < busy)
      h.send(uint32_t(h.pick(0, nq - 2)), 64);
  };
  auto run_fed = [&](const std::function<bool()> &done, uint64_t limit, const char *what) {
    for (uint64_t i = 0; i < limit && !done(); i++) {
      feed();
      h.tick();
    }
    if (!done()) h.fail("timed out waiting for %s", what);
  };
  h.knobs.deq_ready = 0.0;
  for (uint32_t i = 0; i < busy; i++) h.send(i % (nq - 1), 64);
  for (uint32_t i = 0; i < depth; i++) h.send(victim, 64);
  h.run_until([&] { return h.enq_waiting() == 0; }, (busy + depth) * 4 + 200, "backlog");
  h.run(20);
  h.knobs.deq_ready = 1.0;
  for (int i = 0; i < 200; i++) {
    feed();
    h.tick();
  }
  h.write(REG_QSEL, victim);
  uint32_t queued_before = uint32_t(h.model().queue(victim).fifo.size());
  uint32_t before        = h.read(REG_FREE_COUNT);
  AxiHandle off          = h.axi_write(REG_QCTRL, 7 << 8);
  run_fed([&] { return off->done; }, 200, "disable");
  uint64_t issued = h.cycle;
  AxiHandle on    = h.axi_write(REG_QCTRL, 1 | (7 << 8));
  run_fed([&] { return on->done; }, 200, "re-enable");
  char line[160];
  snprintf(line, sizeof(line), "reenable_response test=%s cycles=%llu queued=%u",
           h.test_name.c_str(), (unsigned long long)(on->response_cycle - issued), queued_before);
  h.metric(line);
  expect(h, queued_before * 2 >= depth, "the victim queue drained before its disable, so the test lost its point");
  expect(h, on->response_cycle - issued <= 24, "re-enable during the walk did not complete at once");
  AxiHandle ctrl = h.axi_read(REG_QCTRL);
  run_fed([&] { return ctrl->done; }, 200, "QCTRL read");
  // The walks of the small build end before this read returns
  if (!SMALL_BUILD)
    expect(h, (ctrl->rdata & 2) != 0, "QCTRL.PENDING not set while the enable is held");
  run_fed([&] { return h.model().queue(victim).enabled; }, depth + 400, "held enable");
  AxiHandle free_read = h.axi_read(REG_FREE_COUNT);
  run_fed([&] { return free_read->done; }, 200, "FREE_COUNT read");
  expect(h, free_read->rdata + 4 >= before + queued_before,
         "FREE_COUNT did not recover after the disable");
  for (int i = 0; i < 4; i++) h.send(victim, 64);
  h.settle();
  h.require_cover("enable_held");
  h.require_cover("enable_after_walk");
}

// A queue moved to another SP class carries its last round, which lands far
// above the new class window and is clamped to its ceiling
JF_TEST(sp_class_change) {
  h.reset();
  h.set_policy(POL_SP);
  h.qwrite(1, REG_QCTRL, 1 | (1 << 8));
  h.qwrite(2, REG_QCTRL, 1 | (1 << 8));
  h.qwrite(3, REG_QCTRL, 1 | (2 << 8));
  for (int i = 0; i < 12000; i++) {
    h.send(1 + uint32_t(i % 2), 64);
    while (h.enq_waiting() > 4) h.tick();
  }
  h.settle();
  exhaust_credits(h, 0);
  h.qwrite(4, REG_QCTRL, 1 | (2 << 8));
  for (int i = 0; i < 4; i++) {
    h.send(3, 64);
    h.send(4, 64);
  }
  h.send(1, 64);
  h.send(1, 64);
  flush_sends(h);
  h.qwrite(1, REG_QCTRL, 1 | (2 << 8));
  for (int i = 0; i < 3; i++) h.send(1, 64);
  flush_sends(h);
  restore_credits(h);
  h.settle();
  h.read(REG_CNT_CLAMPS);
  h.require_cover("sp_clamp_high");
}

// ============================================================================
// Key window moved in the previous cycle
// ============================================================================

constexpr uint32_t HALF_RING = 0x80000000u;

// Clamp rule of the global key window, for a window the test built
static int window_clamp(uint32_t base, uint32_t high, uint32_t wide) {
  uint32_t low_edge  = high - uint32_t(WINDOW_SPAN);
  uint32_t high_edge = base + uint32_t(WINDOW_SPAN);
  if (sdiff32(wide, low_edge) < 0) return CLAMP_LOW;
  if (sdiff32(wide, high_edge) > 0) return CLAMP_HIGH;
  return CLAMP_NONE;
}

struct RankedBeat {
  uint32_t queue;
  uint32_t rank;
};

// Sends beats back to back under EDF with zero budgets, each accepted with
// time_ns[37:6] equal to its rank. time_ns only moves forward, jumping up to
// 2^38 ns between beats, so a rank below the last one wraps bits 37:6.
static void send_edf_ranks(Harness &h, const std::vector<RankedBeat> &beats) {
  h.run_until([&] { return h.enq_waiting() == 0; }, 400, "earlier beats");
  for (const RankedBeat &beat : beats) h.send(beat.queue, 64);
  size_t next  = 0;
  size_t timed = beats.size();
  for (int i = 0; i < 400 && next < beats.size(); i++) {
    if (timed != next) {
      uint64_t now    = h.time_ns();
      uint64_t tick   = (now >> 6) + 1;
      uint64_t target = (tick + ((uint64_t(beats[next].rank) - tick) & 0xFFFFFFFFu)) << 6;
      h.time_base += target - now;
      timed = next;
    }
    h.tick();
    if (h.enq_fired_now) next++;
  }
  if (next < beats.size()) h.fail("ranked beats were not accepted");
}

// Last insert of a queue logged at or after position from
static const Model::InsertRecord *insert_of(Harness &h, uint32_t queue, size_t from) {
  const auto &log = h.model().insert_log;
  for (size_t i = log.size(); i > from; i--)
    if (log[i - 1].queue == queue) return &log[i - 1];
  return nullptr;
}

// Clamp outcome in the window the test built, against the model's record
static void expect_insert(Harness &h, const Model::InsertRecord &record, uint32_t base,
                          uint32_t high, uint32_t wide) {
  if (record.wide != wide)
    h.fail("queue %u entered with wide rank %08x, the stimulus meant %08x", record.queue,
           record.wide, wide);
  if (record.base != base || record.high != high)
    h.fail("window before the insert of queue %u is %08x..%08x, the test built %08x..%08x",
           record.queue, record.base, record.high, base, high);
  if (record.clamp != window_clamp(base, high, wide))
    h.fail("model clamps %08x in window %08x..%08x as %d, the specification gives %d", wide, base,
           high, record.clamp, window_clamp(base, high, wide));
}

// The tree holds the anchor alone. The mover enters and moves the window, and
// the entering key enters in the next cycle, both as PUSHes of head arrivals.
// Returns false when the two pushes did not fall in consecutive cycles.
static bool far_key_case(Harness &h, uint32_t anchor, uint32_t mover, uint32_t entering) {
  size_t from = h.model().insert_log.size();
  send_edf_ranks(h, {{1, anchor}});
  h.run(12);
  send_edf_ranks(h, {{2, mover}, {3, entering}});
  h.run(16);
  h.read(REG_CNT_CLAMPS);
  const Model::InsertRecord *moved = insert_of(h, 2, from);
  const Model::InsertRecord *enter = insert_of(h, 3, from);
  bool consecutive = moved && enter && moved->kind == OP_PUSH && enter->kind == OP_PUSH &&
                     enter->cycle == moved->cycle + 1;
  if (moved && enter) {
    uint32_t base = sdiff32(mover, anchor) < 0 ? mover : anchor;
    uint32_t high = sdiff32(mover, anchor) > 0 ? mover : anchor;
    expect_insert(h, *enter, base, high, entering);
  } else {
    h.fail("inserts of the window case %08x %08x %08x not seen", anchor, mover, entering);
  }
  h.mac_return(3);
  h.settle(4000);
  return consecutive;
}

// WFQ version of the far key. Queue 3 holds five finish tags. The second to
// fourth enter clamped HIGH, one window span above the one before, so the
// fourth sits at X. The mover (queue 2) then raises high to X + raise, and in
// the next cycle the pop of X is the REPLACE that inserts the fifth tag at
// X + 2^31 + offset. The costs make every product exact with WFQ_SHIFT at 0.
struct FinishChain {
  uint32_t length4;
  uint32_t length5;
};

static FinishChain finish_chain(int32_t offset) {
  const uint32_t tags = 2u * 16383u * 65535u;
  int64_t need  = int64_t(HALF_RING - tags) + 3 * int64_t(WINDOW_SPAN) + offset;
  int64_t fifth = 32 * ((need - 16383 + 31) / 32);
  FinishChain chain;
  chain.length5 = uint32_t(fifth / 32);
  chain.length4 = uint32_t(need - fifth);
  return chain;
}

static bool wfq_far_case(Harness &h, uint32_t raise, int32_t offset, uint64_t delay) {
  const uint32_t chain_queue = 3;
  const uint32_t mover_queue = 2;
  FinishChain chain = finish_chain(offset);
  size_t from = h.model().insert_log.size();

  h.qwrite(chain_queue, REG_QCOST, 1);
  h.send(chain_queue, 64);
  flush_sends(h);
  h.qwrite(chain_queue, REG_QCOST, 65535);
  h.send(chain_queue, 16383);
  h.send(chain_queue, 16383);
  flush_sends(h);
  h.qwrite(chain_queue, REG_QCOST, 1);
  h.send(chain_queue, chain.length4);
  flush_sends(h);
  h.qwrite(chain_queue, REG_QCOST, 32);
  h.send(chain_queue, chain.length5);
  flush_sends(h);
  h.run(12);

  // Pops of the first three tags
  const uint32_t steps[] = {1, 1, 256};
  for (uint32_t units : steps) {
    h.mac_return(units);
    wait_pop_of(h, chain_queue, 400);
    h.run(10);
  }
  const Model::InsertRecord *fourth = insert_of(h, chain_queue, from);
  uint32_t summit = fourth ? fourth->clamped : 0;

  h.send(mover_queue, raise);
  h.run_until([&] { return h.enq_fired_now; }, 400, "mover beat");
  h.run(delay);
  h.mac_return(256);
  h.run(40);
  h.read(REG_CNT_CLAMPS);

  const Model::InsertRecord *moved = insert_of(h, mover_queue, from);
  const Model::InsertRecord *enter = insert_of(h, chain_queue, from);
  bool hit = moved && enter && fourth && enter != fourth && moved->kind == OP_PUSH &&
             enter->kind == OP_REPLACE && !enter->last_pop && enter->cycle == moved->cycle + 1;
  if (hit) expect_insert(h, *enter, summit, summit + raise, summit + HALF_RING + uint32_t(offset));

  uint32_t owed = 1 + 256 + 256 + units_of(chain.length4) + units_of(chain.length5) +
                  units_of(raise) - (1 + 1 + 256 + 256);
  h.mac_return(owed);
  h.settle(4000);
  return hit;
}

// Keys near 2^31 away from a window that moved in the previous cycle, swept
// across the edges of the far band, under EDF with time_ns jumps
JF_TEST(tr1_window_far_key) {
  h.reset();
  h.set_policy(POL_EDF);
  exhaust_credits(h, 0);
  h.model().record_inserts = true;
  uint32_t cases  = 0;
  uint32_t missed = 0;
  auto run_case   = [&](uint32_t anchor, uint32_t mover, uint32_t entering) {
    cases++;
    if (!far_key_case(h, anchor, mover, entering)) missed++;
  };

  // Just inside the far band above the moved window, clamped HIGH to 0x87FF
  run_case(0x1000, 0x0800, 0x7FFF8801);

  const uint32_t anchors[] = {0x00001000u, 0xFFFFC000u, 0x7FFF9000u};
  for (uint32_t anchor : anchors) {
    for (int raise = 0; raise < 2; raise++) {
      uint32_t mover = raise ? anchor + 0x7000 : anchor - 0x800;
      uint32_t base  = raise ? anchor : mover;
      uint32_t high  = raise ? mover : anchor;
      uint32_t span  = high - base;
      uint32_t lo    = high - uint32_t(WINDOW_SPAN);
      uint32_t hi    = base + uint32_t(WINDOW_SPAN);

      // Edges of the far band, and the edges that a window missing the last
      // move, or pairing base with high the wrong way, would give
      std::vector<uint32_t> points;
      const uint32_t edges[] = {lo, hi, base, high, base - uint32_t(WINDOW_SPAN),
                                high + uint32_t(WINDOW_SPAN), anchor - uint32_t(WINDOW_SPAN),
                                anchor + uint32_t(WINDOW_SPAN)};
      for (uint32_t edge : edges)
        for (int delta = -2; delta <= 2; delta++)
          points.push_back(edge + HALF_RING + uint32_t(delta));
      points.push_back(lo + HALF_RING - span / 2);
      points.push_back(base + HALF_RING + span / 2);
      points.push_back(hi + HALF_RING + span / 2);

      // Near edges
      for (int delta = -1; delta <= 1; delta++) {
        points.push_back(lo + uint32_t(delta));
        points.push_back(hi + uint32_t(delta));
      }
      std::sort(points.begin(), points.end());
      points.erase(std::unique(points.begin(), points.end()), points.end());
      for (uint32_t entering : points) run_case(anchor, mover, entering);
    }
  }
  h.read(REG_CNT_CLAMPS);
  restore_credits(h);
  h.settle();
  char line[160];
  snprintf(line, sizeof(line), "window_cases test=%s policy=edf cases=%u pushes_not_consecutive=%u",
           h.test_name.c_str(), cases, missed);
  h.metric(line);
  expect(h, missed == 0, "the mover and the entering key were not pushed in consecutive cycles");

  // WFQ finish tags. The credit that releases the pop of the fourth tag is
  // moved until that pop follows the mover's push.
  h.set_policy(POL_WFQ);
  exhaust_credits(h, 0);
  const uint32_t raise = 0x3000;
  const int32_t span   = WINDOW_SPAN;
  const int32_t wfq_edges[] = {int32_t(raise) - span, -span, 0, int32_t(raise), span,
                               int32_t(raise) + span};
  uint32_t wfq_cases = 0;
  uint32_t wfq_hits  = 0;
  uint64_t delay     = 0;
  for (int32_t edge : wfq_edges) {
    for (int32_t delta = -1; delta <= 1; delta++) {
      wfq_cases++;
      bool hit = wfq_far_case(h, raise, edge + delta, delay);
      for (uint64_t other = 0; other < 16 && !hit; other++)
        if (other != delay && wfq_far_case(h, raise, edge + delta, other)) {
          hit   = true;
          delay = other;
        }
      if (hit) wfq_hits++;
    }
  }
  h.read(REG_CNT_CLAMPS);
  restore_credits(h);
  h.settle();
  snprintf(line, sizeof(line), "window_cases test=%s policy=wfq cases=%u hits=%u",
           h.test_name.c_str(), wfq_cases, wfq_hits);
  h.metric(line);
  expect(h, wfq_hits == wfq_cases, "a WFQ far tag did not enter in the cycle after the mover");
  h.require_cover("clamp_low", 20);
  h.require_cover("clamp_high", 20);
}

// A window move in the previous cycle by a PUSH, then the next head arrival
// enters by a PUSH, as the replacement of a stale pop, or as the replacement
// of a pop of the last descriptor of its queue
enum EntryPath {
  PATH_PUSH,
  PATH_STALE,
  PATH_LAST
};

static bool move_push_case(Harness &h, int path, bool raise, uint32_t entering,
                           uint64_t credit_delay) {
  const uint32_t anchor   = 0x1000;
  const uint32_t mover    = raise ? 0x8FFF : 0x0800;
  const uint32_t holder   = path == PATH_PUSH ? 1 : 4;
  size_t before           = h.model().insert_log.size();
  h.send(holder, 64, anchor);
  h.run_until([&] { return h.enq_waiting() == 0; }, 400, "anchor beat");
  h.run(12);

  // The anchor enters an empty tree and unwraps against the newest committed
  // rank, so its wide rank can lie in another 2^16 frame. The window is
  // planned in the anchor's frame.
  const Model::InsertRecord *anchored = insert_of(h, holder, before);
  uint32_t frame = anchored ? anchored->wide - anchor : 0;
  if (path == PATH_STALE) {
    disable_queue(h, holder);
    h.run_until([&] { return !h.model().queue(holder).flushing; }, 400, "walk");
  }

  size_t from = h.model().insert_log.size();
  h.send(2, 64, mover);
  h.send(3, 64, entering);
  uint32_t owed = path == PATH_STALE ? 2 : 3;
  if (path != PATH_PUSH) {
    h.run_until([&] { return h.enq_fired_now; }, 400, "mover beat");
    h.run(credit_delay);
    h.mac_return(1);
    owed--;
  }
  h.run(30);
  h.read(REG_CNT_CLAMPS);

  const Model::InsertRecord *moved = insert_of(h, 2, from);
  const Model::InsertRecord *enter = insert_of(h, 3, from);
  bool hit = false;
  if (!moved || !enter) {
    h.fail("inserts of the moved-window case not seen");
  } else {
    int kind = path == PATH_PUSH ? OP_PUSH : OP_REPLACE;
    hit = moved->kind == OP_PUSH && enter->kind == kind && enter->cycle == moved->cycle + 1 &&
          (path != PATH_STALE || enter->stale_pop) && (path != PATH_LAST || enter->last_pop);
    if (hit)
      expect_insert(h, *enter, frame + (raise ? anchor : mover), frame + (raise ? mover : anchor),
                    frame + entering);
  }
  h.mac_return(owed);
  h.settle(4000);
  if (path == PATH_STALE) enable_queue(h, holder);
  return hit;
}

JF_TEST(tr2_window_move_push) {
  h.reset();
  exhaust_credits(h, 0);
  h.model().record_inserts = true;
  const char *names[] = {"push", "stale_replace", "last_replace"};
  for (int path = PATH_PUSH; path <= PATH_LAST; path++) {
    for (int raise = 1; raise >= 0; raise--) {
      // Keys far past and on both sides of the moved edge
      std::vector<uint32_t> entering;
      if (raise)
        entering = {0x0100, 0x0FFF, 0x1000, 0x1001};
      else
        entering = {0x8FFF, 0x8800, 0x87FF, 0x87FE};
      uint32_t hits   = 0;
      uint64_t delays = path == PATH_PUSH ? 1 : 16;
      uint64_t delay  = 0;
      for (uint32_t key : entering) {
        bool hit = move_push_case(h, path, raise != 0, key, delay);
        for (uint64_t other = 0; other < delays && !hit; other++)
          if (other != delay && move_push_case(h, path, raise != 0, key, other)) {
            hit   = true;
            delay = other;
          }
        if (hit) hits++;
      }
      char line[160];
      snprintf(line, sizeof(line), "window_move test=%s path=%s edge=%s hits=%u of=%zu",
               h.test_name.c_str(), names[path], raise ? "high" : "base", hits, entering.size());
      h.metric(line);
      if (hits != entering.size())
        h.fail("a %s entry did not follow a window move in the previous cycle", names[path]);
    }
  }
  h.read(REG_CNT_CLAMPS);
  restore_credits(h);
  h.settle();
}

// Live keys straddle 0x8000 and a key far outside the window enters. A key
// clamped LOW pops first, one clamped HIGH pops last, with equal keys in
// either order.
static void straddle_case(Harness &h, uint32_t base, uint32_t high, uint32_t entering) {
  size_t from = h.model().insert_log.size();
  send_edf_ranks(h, {{1, base}});
  h.run(12);
  send_edf_ranks(h, {{2, high}});
  h.run(12);
  send_edf_ranks(h, {{3, entering}});
  h.run(12);
  h.read(REG_CNT_CLAMPS);
  const Model::InsertRecord *enter = insert_of(h, 3, from);
  int clamp = window_clamp(base, high, entering);
  if (!enter) {
    h.fail("insert of the straddle case not seen");
  } else {
    expect_insert(h, *enter, base, high, entering);
    expect(h, clamp != CLAMP_NONE, "the straddle case entered inside the window");
  }
  h.model().record_pops = true;
  h.model().pop_log.clear();
  h.mac_return(3);
  h.settle(4000);
  h.model().record_pops = false;
  std::vector<uint32_t> order;
  for (auto &p : h.model().pop_log) order.push_back(p.queue);
  bool tie_low  = (high - uint32_t(WINDOW_SPAN)) == base;
  bool tie_high = (base + uint32_t(WINDOW_SPAN)) == high;
  bool ok;
  if (clamp == CLAMP_LOW)
    ok = order == std::vector<uint32_t>({3, 1, 2}) ||
         (tie_low && order == std::vector<uint32_t>({1, 3, 2}));
  else
    ok = order == std::vector<uint32_t>({1, 2, 3}) ||
         (tie_high && order == std::vector<uint32_t>({1, 3, 2}));
  if (!ok)
    h.fail("window %08x..%08x, key %08x clamped %s left in queue order %u %u %u", base, high,
           entering, clamp == CLAMP_LOW ? "LOW" : "HIGH", order.size() > 0 ? order[0] : 99,
           order.size() > 1 ? order[1] : 99, order.size() > 2 ? order[2] : 99);
}

JF_TEST(tr3_clamp_low_other_bits) {
  h.reset();
  h.set_policy(POL_EDF);
  exhaust_credits(h, 0);
  h.model().record_inserts = true;
  struct KeyPair {
    uint32_t base;
    uint32_t high;
  };
  const KeyPair windows[] = {{0x00007F00u, 0x00008100u},
                             {0x00007F00u, 0x00007F00u + uint32_t(WINDOW_SPAN)},
                             {0x7FFFFF00u, 0x80000100u},
                             {0xFFFF7F00u, 0xFFFF8100u}};
  for (const KeyPair &w : windows) {
    uint32_t lo = w.high - uint32_t(WINDOW_SPAN);
    uint32_t hi = w.base + uint32_t(WINDOW_SPAN);
    const uint32_t below[] = {lo - 1, w.base - 0x9000, w.base - 0x8000, w.base - 0x40000000u,
                              lo + HALF_RING};
    const uint32_t above[] = {hi + 1, w.high + 0x9000, w.high + 0x8000, w.high + 0x40000000u,
                              lo + HALF_RING - 1};
    for (uint32_t entering : below) straddle_case(h, w.base, w.high, entering);
    for (uint32_t entering : above) straddle_case(h, w.base, w.high, entering);
  }
  h.read(REG_CNT_CLAMPS);
  restore_credits(h);
  h.settle();
  h.require_cover("clamp_low", 20);
  h.require_cover("clamp_high", 20);
}

// ============================================================================
// Registers
// ============================================================================

JF_TEST(reg_reset_values) {
  h.reset(4, false);
  const uint32_t globals[] = {REG_ID,         REG_STATUS,       REG_CONTROL,      REG_POLICY,
                              REG_QUEUE_COUNT, REG_CREDIT_LIMIT, REG_CREDIT_BAL,   REG_WFQ_SHIFT,
                              REG_WINDOW_BASE, REG_ERROR,        REG_FREE_COUNT,   REG_TREE_COUNT,
                              REG_CNT_ACCEPTED, REG_CNT_QFULL,   REG_CNT_SFULL,    REG_CNT_BADQ,
                              REG_CNT_DISABLED, REG_CNT_POPS,    REG_CNT_STALE,    REG_CNT_CLAMPS,
                              REG_CNT_FLUSHED, REG_QSEL};
  for (uint32_t addr : globals) h.read(addr);
  expect(h, h.read(REG_ID) == ID_VALUE, "ID");
  expect(h, h.read(REG_STATUS) == 1, "STATUS reset value");
  expect(h, h.read(REG_CREDIT_LIMIT) == 1024, "CREDIT_LIMIT reset value");
  expect(h, h.read(REG_CREDIT_BAL) == 1024, "CREDIT_BAL reset value");
  expect(h, h.read(REG_FREE_COUNT) == uint32_t(build_sizes().descs), "FREE_COUNT reset value");
  std::vector<uint32_t> queues;
  uint32_t nq = queues_in_build();
  if (SMALL_BUILD) {
    for (uint32_t q = 0; q < nq; q++) queues.push_back(q);
  } else {
    queues = {0, 1, 2, 4095, 8191, 12000, 16382, 16383};
  }
  for (uint32_t q : queues) {
    h.write(REG_QSEL, q);
    expect(h, h.read(REG_QCTRL) == 0x001, "QCTRL reset value");
    expect(h, h.read(REG_QCOST) == 1, "QCOST reset value");
    expect(h, h.read(REG_QBUDGET) == 0, "QBUDGET reset value");
    expect(h, h.read(REG_QCAP) == 0xFFFF, "QCAP reset value");
    expect(h, h.read(REG_QDEPTH) == 0, "QDEPTH reset value");
    expect(h, h.read(REG_QDROPS) == 0, "QDROPS reset value");
    expect(h, h.read(REG_QPOPS) == 0, "QPOPS reset value");
  }
}

JF_TEST(reg_read_write) {
  h.reset();
  h.write(REG_CONTROL, 0xFFFFFFFE);
  h.read(REG_CONTROL);
  h.write(REG_WFQ_SHIFT, 0x1F);
  h.read(REG_WFQ_SHIFT);
  h.write(REG_WFQ_SHIFT, 3);
  h.read(REG_WFQ_SHIFT);
  h.write_quiet(REG_QUEUE_COUNT, 5);
  h.read(REG_QUEUE_COUNT);
  h.write_quiet(REG_QUEUE_COUNT, 0x7FFF);
  h.read(REG_QUEUE_COUNT);
  h.write_quiet(REG_QUEUE_COUNT, 0xFFFF8003);
  h.read(REG_QUEUE_COUNT);
  h.write_quiet(REG_QUEUE_COUNT, 16384);
  h.read(REG_QUEUE_COUNT);
  h.write(REG_CREDIT_LIMIT, 0x7FFFF);
  h.read(REG_CREDIT_LIMIT);
  h.read(REG_CREDIT_BAL);
  h.write(REG_CREDIT_LIMIT, 1024);
  h.read(REG_CREDIT_BAL);
  h.write(REG_QSEL, 0xFFFFC003);
  h.read(REG_QSEL);
  uint32_t nq = queues_in_build();
  for (uint32_t q : {uint32_t(0), nq - 1, nq / 2}) {
    h.write(REG_QSEL, q);
    h.write(REG_QCOST, 0xFFFFFFFF);
    h.read(REG_QCOST);
    h.write(REG_QBUDGET, 0x12345678);
    h.read(REG_QBUDGET);
    h.write(REG_QCAP, 0xABCD0007);
    h.read(REG_QCAP);
    h.write(REG_QCTRL, 0xFFFFFFFF);
    h.read(REG_QCTRL);
    h.write(REG_QCTRL, 0x301);
    h.read(REG_QCTRL);
    h.write(REG_QDEPTH, 55);
    h.read(REG_QDEPTH);
    h.write(REG_QDROPS, 55);
    h.read(REG_QDROPS);
    h.write(REG_QPOPS, 55);
    h.read(REG_QPOPS);
  }
  const uint32_t read_only[] = {REG_ID,         REG_STATUS,       REG_CREDIT_BAL,
                                REG_WINDOW_BASE, REG_FREE_COUNT,  REG_TREE_COUNT,
                                REG_CNT_ACCEPTED, REG_CNT_POPS,   REG_CNT_FLUSHED};
  for (uint32_t addr : read_only) {
    expect(h, h.write(addr, 0x5A5A5A5A) == 0, "write to a read-only register not answered OKAY");
    h.read(addr);
  }
  for (int i = 0; i < 50; i++) h.send(uint32_t(h.pick(0, 15)), 100);
  h.settle();
}

JF_TEST(reg_slverr) {
  h.reset();
  for (uint32_t strb : {0x0u, 0x1u, 0x3u, 0x7u, 0xEu, 0x8u}) {
    expect(h, h.write(REG_WFQ_SHIFT, 5, strb) == 2, "partial strobe not answered SLVERR");
    h.read(REG_WFQ_SHIFT);
    h.write(REG_QSEL, 1);
    expect(h, h.write(REG_QCOST, 9, strb) == 2, "partial strobe not answered SLVERR");
    h.read(REG_QCOST);
  }
  const uint32_t unmapped[] = {0x030, 0x034, 0x038, 0x03C, 0x064, 0x070, 0x07C,
                               0x0A0, 0x0FC, 0x100, 0x800, 0xFFC};
  for (uint32_t addr : unmapped) {
    int resp = 0;
    uint32_t data = h.read(addr, &resp);
    expect(h, resp == 2 && data == 0, "unmapped read not answered zero with SLVERR");
    expect(h, h.write(addr, 0xFFFFFFFF) == 2, "unmapped write not answered SLVERR");
  }
  for (uint32_t qsel : {queues_in_build(), 16384u, 0xFFFFFFFFu}) {
    h.write(REG_QSEL, qsel);
    for (uint32_t addr = REG_QCTRL; addr <= REG_QPOPS; addr += 4) {
      int resp = 0;
      h.read(addr, &resp);
      expect(h, resp == 2, "per-queue read beyond the queues not answered SLVERR");
      expect(h, h.write(addr, 1) == 2, "per-queue write beyond the queues not answered SLVERR");
    }
  }
  for (int i = 0; i < 30; i++) h.send(uint32_t(h.pick(0, 7)), 100);
  h.settle();
}

// Three stale entries on one queue, then the block-wide stale limit
JF_TEST(reg_w1c_enable_refused) {
  h.reset();
  h.write(REG_POLICY, 7);
  expect(h, (h.read(REG_ERROR) & 1) == 1, "ERROR.POLICY not set by a refused POLICY write");
  h.write(REG_ERROR, 2);
  expect(h, (h.read(REG_ERROR) & 1) == 1, "ERROR.POLICY cleared by a write of the other bit");
  h.write(REG_ERROR, 0);
  h.write(REG_ERROR, 1);
  expect(h, h.read(REG_ERROR) == 0, "ERROR.POLICY not cleared by writing one");

  exhaust_credits(h, 0);
  // Twelve descriptors per round make the walk long enough for the enable
  // to be held, so the last one is refused when the walk ends
  auto make_stale = [&](uint32_t q, int count) {
    for (int k = 0; k < count; k++) {
      for (int i = 0; i < 12; i++) h.send(q, 64);
      h.run(60);
      disable_queue(h, q);
      h.write(REG_QCTRL, 1);
      h.run_until([&] { return !h.model().queue(q).flushing; }, 400, "walk");
      h.run(10);
    }
  };
  make_stale(1, 3);
  h.send(1, 64);
  h.run(30);
  disable_queue(h, 1);
  h.run_until([&] { return !h.model().queue(1).flushing; }, 400, "walk");
  h.qwrite(1, REG_QCTRL, 1);
  expect(h, (h.read(REG_QCTRL) & 1) == 0, "enable with three stale entries took effect");
  expect(h, (h.read(REG_ERROR) & 2) == 2, "ERROR.ENABLE not set by a refused enable");
  h.write(REG_ERROR, 2);
  expect(h, (h.read(REG_ERROR) & 2) == 0, "ERROR.ENABLE not cleared by writing one");

  uint32_t limit = uint32_t(build_sizes().stale_limit());
  if (SMALL_BUILD) {
    make_stale(2, 3);
    uint32_t q = 3;
    h.send(q, 64);
    h.run(30);
    disable_queue(h, q);
    h.run_until([&] { return !h.model().queue(q).flushing; }, 400, "walk");
    h.read(REG_QCTRL);
    expect(h, h.model().stale_total() >= limit,
           "stale entries stayed below the block limit, so the test lost its point");
    h.qwrite(q, REG_QCTRL, 1);
    expect(h, (h.read(REG_QCTRL) & 1) == 0, "enable at the block stale limit took effect");
  }
  h.require_cover("enable_refused");
  h.require_cover("enable_refused_after_walk");
  restore_credits(h);
  h.settle();
  h.read(REG_CNT_STALE);
  for (uint32_t q = 1; q < 4; q++) enable_queue(h, q);
  h.settle();
}

// A held enable is cancelled by writing ENABLE as 0 before the walk ends
JF_TEST(reg_enable_cancel) {
  h.reset();
  uint32_t nq    = queues_in_build();
  uint32_t q     = nq - 1;
  uint32_t depth = SMALL_BUILD ? 24 : 3000;
  h.knobs.deq_ready = 0.0;
  for (uint32_t i = 0; i < depth; i++) h.send(q, 64);
  h.run_until([&] { return h.enq_waiting() == 0; }, depth * 4 + 200, "backlog");
  h.run(20);
  h.write(REG_QSEL, q);
  h.parallel_axi = false;
  AxiHandle off    = h.axi_write(REG_QCTRL, 0);
  AxiHandle on     = h.axi_write(REG_QCTRL, 1);
  AxiHandle cancel = h.axi_write(REG_QCTRL, 0);
  AxiHandle ctrl   = h.axi_read(REG_QCTRL);
  h.run_until([&] { return off->done && on->done && cancel->done && ctrl->done; }, 400,
              "register accesses");
  h.knobs.deq_ready = 1.0;
  h.settle();
  expect(h, (h.read(REG_QCTRL) & 7) == 0, "a cancelled enable took effect at the end of the walk");
  // The walks of the small build end before this read returns
  if (!SMALL_BUILD) expect(h, (ctrl->rdata & 6) == 4, "QCTRL after a cancelled enable during the walk");
  h.require_cover("enable_cancelled");
  enable_queue(h, q);
  for (int i = 0; i < 8; i++) h.send(q, 64);
  h.settle();
}

JF_TEST(reg_drain_policy) {
  h.reset();
  for (int i = 0; i < 40; i++) h.send(uint32_t(i % 4), 1500, uint32_t(i));
  h.knobs.deq_ready = 0.2;
  h.run(30);
  h.write(REG_POLICY, POL_WFQ);
  expect(h, h.read(REG_POLICY) == POL_HOST, "POLICY changed without a drain");
  h.write_quiet(REG_CONTROL, 1);
  expect(h, (h.read(REG_STATUS) & 6) == 4, "STATUS with DRAIN set and traffic queued");
  for (int i = 0; i < 10; i++) h.send(uint32_t(i % 4), 64);
  h.run(20);
  h.write(REG_POLICY, POL_WFQ);
  h.knobs.deq_ready = 1.0;
  h.run_until([&] { return h.model().drained_now() && h.enq_waiting() == 0; }, 20000, "drain");
  h.run(20);
  expect(h, (h.read(REG_STATUS) & 6) == 6, "STATUS.DRAINED not set");
  h.write(REG_POLICY, 5);
  expect(h, h.read(REG_POLICY) == POL_HOST, "POLICY took a value outside the five");
  h.write(REG_ERROR, 3);
  h.write(REG_POLICY, POL_WFQ);
  expect(h, h.read(REG_POLICY) == POL_WFQ, "POLICY write refused while drained");
  expect(h, h.read(REG_ERROR) == 0, "ERROR set by an accepted POLICY write");
  h.write_quiet(REG_CONTROL, 0);
  for (int i = 0; i < 40; i++) h.send(uint32_t(i % 4), 500);
  h.settle();
  for (uint32_t policy : {POL_SP, POL_EDF, POL_SRPT, POL_HOST}) {
    h.set_policy(policy);
    for (int i = 0; i < 40; i++) h.send(uint32_t(i % 4), 500, uint32_t(h.pick(0, 9999)));
    h.settle();
  }
}

JF_TEST(reg_drained_response_held) {
  h.reset();
  h.write_quiet(REG_CONTROL, 1);
  h.run_until([&] { return h.model().drained_now() && h.enq_waiting() == 0; }, 20000, "drain");
  h.run(20);
  expect(h, (h.read(REG_STATUS) & 6) == 6, "STATUS.DRAINED not set on an idle block");

  // A DISABLED response held by m_rsp_tready keeps DRAINED at 0
  h.knobs.rsp_ready = 0.0;
  h.send(1, 64);
  h.run(20);
  expect(h, (h.read(REG_STATUS) & 6) == 4, "STATUS.DRAINED set while a response waits");
  h.knobs.rsp_ready = 1.0;
  h.run(20);
  expect(h, (h.read(REG_STATUS) & 6) == 6, "STATUS.DRAINED not set after the response left");
  h.write_quiet(REG_CONTROL, 0);
  h.settle();
}

JF_TEST(reg_counters) {
  h.reset(4, false);
  uint32_t nq = queues_in_build();
  for (int i = 0; i < 10; i++) h.send(0, 64);
  h.qwrite(1, REG_QCAP, 2);
  exhaust_credits(h, 2);
  for (int i = 0; i < 5; i++) h.send(1, 64);
  h.send(nq, 64);
  h.send(3, 64, 0, 1);
  flush_sends(h);
  disable_queue(h, 4);
  h.send(4, 64);
  flush_sends(h);
  h.write_quiet(REG_QUEUE_COUNT, 2);
  h.send(3, 64);
  flush_sends(h);
  h.write_quiet(REG_QUEUE_COUNT, 16384);
  h.run(40);
  for (uint32_t addr = REG_CNT_ACCEPTED; addr <= REG_CNT_FLUSHED; addr += 4) h.read(addr);
  expect(h, h.read(REG_CNT_QFULL) == 3, "CNT_QFULL after three beats over the cap");
  expect(h, h.read(REG_CNT_BADQ) == 3, "CNT_BADQ after three bad beats");
  expect(h, h.read(REG_CNT_DISABLED) == 1, "CNT_DISABLED after one beat to a disabled queue");
  for (uint32_t q = 0; q < std::min<uint32_t>(nq, 5); q++) {
    h.write(REG_QSEL, q);
    h.read(REG_QDROPS);
    h.read(REG_QPOPS);
    h.read(REG_QDEPTH);
  }
  disable_queue(h, 1);
  h.run(60);
  restore_credits(h);
  h.settle();
  for (uint32_t addr = REG_CNT_ACCEPTED; addr <= REG_CNT_FLUSHED; addr += 4) h.read(addr);
  expect(h, h.read(REG_CNT_FLUSHED) == 2, "CNT_FLUSHED after flushing two descriptors");
  h.write(REG_QSEL, 1);
  expect(h, h.read(REG_QDROPS) == 5, "QDROPS of a queue with three rejects and two flushed");
  h.write(REG_QSEL, 0);
  expect(h, h.read(REG_QPOPS) == 10, "QPOPS after ten descriptors");
}

// Pops decided while the dequeue stream is held are not yet sent
JF_TEST(reg_pop_counters) {
  h.reset(4, false);
  h.knobs.deq_ready = 0.0;
  for (int i = 0; i < 20; i++) h.send(uint32_t(i % 2), 64);
  h.run_until([&] { return h.enq_waiting() == 0; }, 400, "beats");
  h.run(40);
  h.read(REG_CNT_POPS);
  h.write(REG_QSEL, 0);
  h.read(REG_QPOPS);
  h.knobs.deq_ready = 0.5;
  for (int i = 0; i < 30; i++) {
    h.read(REG_CNT_POPS);
    h.read(REG_QPOPS);
  }
  h.knobs.deq_ready = 1.0;
  h.settle();
  expect(h, h.read(REG_CNT_POPS) == 20, "CNT_POPS after twenty descriptors were sent");
}

JF_TEST(reg_concurrent) {
  h.reset();
  h.parallel_axi = true;
  uint32_t nq = queues_in_build();
  for (int i = 0; i < 200; i++) {
    if (h.enq_waiting() < 3) h.send(uint32_t(h.pick(0, nq - 1)), 64, uint32_t(i));
    const uint32_t reads[] = {REG_ID, REG_STATUS, REG_CNT_ACCEPTED, REG_TREE_COUNT, REG_QSEL,
                              REG_CREDIT_BAL, REG_WFQ_SHIFT, REG_FREE_COUNT};
    AxiHandle w = h.axi_write(REG_WFQ_SHIFT, uint32_t(h.pick(0, 15)), 0xF, true);
    AxiHandle r = h.axi_read(reads[h.pick(0, 7)], true);
    h.run_until([&] { return w->done && r->done; }, 200, "concurrent accesses");
  }
  h.settle();
}

// ============================================================================
// Reset
// ============================================================================

JF_TEST(reset_first_cycle) {
  h.strict_first_cycle = true;
  h.probe_qsel         = 5 % queues_in_build();
  h.reset(4, true);
  expect(h, h.read(REG_QSEL) == h.probe_qsel, "write in the first cycle after INIT_DONE was lost");
  h.settle();
  h.reset(1, true);
  h.settle();
  h.reset(9, true);
  h.settle();
}

JF_TEST(reset_mid_traffic) {
  h.strict_first_cycle = true;
  h.reset();
  uint32_t nq = queues_in_build();
  h.knobs.deq_ready = 0.6;
  h.knobs.rsp_ready = 0.8;
  for (int episode = 0; episode < 8; episode++) {
    uint64_t length = h.pick(50, 900);
    for (uint64_t i = 0; i < length; i++) {
      if (h.enq_waiting() < 4) h.send(uint32_t(h.pick(0, nq - 1)), uint32_t(h.pick(0, 3000)),
                                      uint32_t(h.pick(0, 3000)));
      if (h.axi_idle() && h.chance(0.02)) {
        h.axi_write(REG_QSEL, uint32_t(h.pick(0, nq - 1)));
        h.axi_write(REG_QCTRL, h.chance(0.7) ? 1 : 0);
        h.axi_read(REG_CNT_ACCEPTED);
      }
      h.tick();
    }
    h.probe_qsel = uint32_t(h.pick(0, nq - 1));
    h.reset(int(h.pick(1, 6)), true);
    expect(h, h.read(REG_QSEL) == h.probe_qsel, "write in the first cycle after INIT_DONE was lost");
  }
  h.settle();
  expect(h, h.read(REG_FREE_COUNT) == uint32_t(build_sizes().descs), "store entries lost across resets");
}

// ============================================================================
// Random regressions
// ============================================================================

struct RandomPlan {
  int      policy      = POL_HOST;
  uint64_t cycles      = 150000;
  bool     resets      = true;
  bool     policy_mix  = false;
  uint32_t queues      = 0;
};

static void configure_policy(Harness &h, const RandomPlan &plan, int policy) {
  h.set_policy(uint32_t(policy));
  uint32_t nq = plan.queues;
  for (uint32_t q = 0; q < std::min<uint32_t>(nq, 16); q++) {
    if (policy == POL_SP) h.qwrite(q, REG_QCTRL, 1 | (uint32_t(h.pick(0, 7)) << 8));
    if (policy == POL_WFQ) h.qwrite(q, REG_QCOST, uint32_t(h.chance(0.1) ? h.pick(1, 65535) : h.pick(1, 64)));
    if (policy == POL_EDF) h.qwrite(q, REG_QBUDGET, uint32_t(h.pick(0, 3000)));
  }
  if (policy == POL_WFQ) h.write_quiet(REG_WFQ_SHIFT, uint32_t(h.pick(0, 6)));
}

static void random_run(Harness &h, RandomPlan plan) {
  if (plan.queues == 0) plan.queues = queues_in_build();
  if (h.cycles_arg) plan.cycles = h.cycles_arg;
  if (plan.policy == POL_EDF) h.time_base = (uint64_t(0xFF00) << 6) + (uint64_t(h.pick(0, 3)) << 38);
  h.reset();
  int policy = plan.policy;
  configure_policy(h, plan, policy);
  uint64_t resets_seen = h.resets;
  uint32_t center      = uint32_t(h.pick(0, 65535));
  double   load        = 0.8;
  for (uint64_t i = 0; i < plan.cycles; i++) {
    // Phases of backpressure and credit starvation
    if (i % 500 == 0) {
      h.knobs.enq_valid = h.chance(0.5) ? 1.0 : 0.5;
      h.knobs.rsp_ready = h.chance(0.5) ? 1.0 : 0.4 + 0.6 * h.chance(0.5);
      h.knobs.deq_ready = h.chance(0.4) ? 1.0 : (h.chance(0.5) ? 0.6 : 0.15);
      h.knobs.axi_valid = h.chance(0.5) ? 1.0 : 0.5;
      h.knobs.axi_ready = h.chance(0.5) ? 1.0 : 0.5;
      h.knobs.mac_mode  = h.chance(0.15) ? MAC_NONE : MAC_DELAY;
      load              = h.chance(0.3) ? 1.0 : 0.5;
    }
    if (h.enq_waiting() < 3 && h.chance(load)) {
      uint32_t q = uint32_t(h.chance(0.6) ? h.pick(0, 2) : h.pick(0, plan.queues - 1));
      if (h.chance(0.01)) q = uint32_t(h.pick(plan.queues, 16383));
      uint32_t length = uint32_t(h.chance(0.7) ? h.pick(0, 256) : h.pick(0, 16383));
      uint32_t spread = h.chance(0.05) ? 60000 : 600;
      uint32_t rank   = center + uint32_t(h.pick(0, spread));
      h.send(q, length, rank & 0xFFFF, h.chance(0.005) ? uint32_t(h.pick(1, 15)) : 0);
      if (h.chance(0.2)) center += uint32_t(h.pick(0, 40));
    }
    if (h.axi_idle() && h.chance(0.01)) {
      uint32_t q = uint32_t(h.pick(0, plan.queues - 1));
      uint32_t action = uint32_t(h.pick(0, 9));
      h.axi_write(REG_QSEL, q);
      uint32_t cls = uint32_t(h.pick(0, 7));
      switch (action) {
        case 0: h.axi_write(REG_QCTRL, cls << 8); break;
        case 1: h.axi_write(REG_QCTRL, 1 | (cls << 8)); break;
        case 2: h.axi_write(REG_QCAP, uint32_t(h.pick(0, 12))); break;
        case 3: h.axi_write(REG_QCAP, 0xFFFF); break;
        case 4: h.axi_write(REG_QCOST, uint32_t(h.pick(1, 200))); break;
        case 5: h.axi_write(REG_QBUDGET, uint32_t(h.pick(0, 5000))); break;
        case 6: h.axi_read(REG_QCTRL); h.axi_read(REG_QDEPTH); break;
        case 7: h.axi_read(REG_QDROPS); h.axi_read(REG_QPOPS); break;
        default: {
          const uint32_t globals[] = {REG_STATUS,     REG_CREDIT_BAL,  REG_WINDOW_BASE,
                                      REG_FREE_COUNT, REG_TREE_COUNT,  REG_CNT_ACCEPTED,
                                      REG_CNT_POPS,   REG_CNT_STALE,   REG_CNT_CLAMPS,
                                      REG_CNT_SFULL,  REG_CNT_FLUSHED, REG_ERROR};
          h.axi_read(globals[h.pick(0, 11)]);
          break;
        }
      }
    }
    if (h.axi_idle() && h.chance(0.0003)) {
      h.write_quiet(REG_QUEUE_COUNT, uint32_t(h.pick(1, plan.queues)));
      h.write_quiet(REG_QUEUE_COUNT, 16384);
    }
    if (plan.policy_mix && h.axi_idle() && h.chance(0.0002)) {
      policy = int(h.pick(0, 4));
      configure_policy(h, plan, policy);
    }
    if (plan.resets && h.chance(0.0002)) {
      h.reset(int(h.pick(1, 8)), true);
    }
    if (h.resets != resets_seen) {
      resets_seen = h.resets;
      configure_policy(h, plan, policy);
    }
    h.tick();
  }
  h.knobs      = Knobs();
  h.settle(400000);
  h.read(REG_FREE_COUNT);
  h.read(REG_CNT_ACCEPTED);
  h.read(REG_CNT_POPS);
}

JF_TEST(rand_host) { random_run(h, RandomPlan{POL_HOST}); }
JF_TEST(rand_sp) { random_run(h, RandomPlan{POL_SP}); }
JF_TEST(rand_wfq) { random_run(h, RandomPlan{POL_WFQ}); }
JF_TEST(rand_edf) { random_run(h, RandomPlan{POL_EDF}); }
JF_TEST(rand_srpt) { random_run(h, RandomPlan{POL_SRPT}); }
JF_TEST(rand_mix) {
  RandomPlan plan;
  plan.policy_mix = true;
  plan.cycles     = 300000;
  random_run(h, plan);
}
JF_TEST(rand_full) {
  RandomPlan plan;
  plan.policy     = int(h.seed % 5);
  plan.cycles     = 200000;
  plan.queues     = h.seed % 2 ? 64 : 4000;
  random_run(h, plan);
}

}  // namespace jf
