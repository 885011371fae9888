// ============================================================================
// jf_shp_tests.cpp : top-level tests of the shaper
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <vector>

#include "jf_shp_harness.h"

namespace jf_shp {

// ============================================================================
// Helpers
// ============================================================================

static void expect(Harness &h, bool condition, const char *what) {
  if (!condition) h.fail("%s", what);
}

static const char *build_name() { return SMALL_BUILD ? "small" : "full"; }

// Gap in ns per byte with 12 fraction bits
static uint32_t gap_of(double ns_per_byte) { return uint32_t(ns_per_byte * 4096.0 + 0.5); }

static void enable(Harness &h, uint32_t queue) { h.qwrite(queue, JF_SHP_REG_QCTRL, 1); }

static void set_rate(Harness &h, uint32_t queue, uint32_t gap, uint32_t tau) {
  h.qwrite(queue, JF_SHP_REG_QGAP, gap);
  h.write(JF_SHP_REG_QTAU, tau);
}

// Queues the stream can reach, spread over the whole queue range
static std::vector<uint32_t> pick_queues(Harness &h, uint32_t count) {
  uint32_t total = build_sizes().queues;
  std::vector<uint32_t> queues;
  if (count >= total) {
    for (uint32_t q = 0; q < total; q++) queues.push_back(q);
    return queues;
  }
  queues.push_back(total - 1);
  while (queues.size() < count) {
    uint32_t q = uint32_t(h.pick(0, total - 1));
    if (std::find(queues.begin(), queues.end(), q) == queues.end()) queues.push_back(q);
  }
  return queues;
}

// ============================================================================
// Main path
// ============================================================================

struct TrafficQueue {
  uint32_t queue;
  bool     paced;
  bool     enabled;
  uint32_t gap;
  uint32_t tau;
};

// Configures the queues of the main path: most enabled, a third of them
// paced, one left disabled and one with a small cap
static std::vector<TrafficQueue> configure(Harness &h, const std::vector<uint32_t> &queues) {
  std::vector<TrafficQueue> config;
  for (size_t i = 0; i < queues.size(); i++) {
    TrafficQueue t{queues[i], i % 3 == 1, i != 2, 0, 0};
    if (t.paced) {
      t.gap = gap_of(0.05 + 0.5 * double(h.pick(0, 1000)) / 1000.0);
      t.tau = uint32_t(h.pick(0, 3000));
      set_rate(h, t.queue, t.gap, t.tau);
    }
    if (t.enabled) enable(h, t.queue);
    if (i == 3) h.qwrite(t.queue, JF_SHP_REG_QCAP, uint32_t(h.pick(1, 4)));
    config.push_back(t);
  }
  return config;
}

// Random beats with random ranks. A few ranks repeat, so ties occur, and a
// few beats carry a bad queue number or reserved bits.
static void traffic(Harness &h, const std::vector<TrafficQueue> &config, uint64_t beats,
                    uint64_t limit_ahead) {
  uint32_t total = build_sizes().queues;
  for (uint64_t i = 0; i < beats; i++) {
    uint32_t length   = uint32_t(h.chance(0.8) ? h.pick(60, 1518) : h.pick(0, 16383));
    uint32_t rank     = uint32_t(h.chance(0.3) ? h.pick(0, 7) * 1000 : h.pick(0, 0xFFFF));
    uint32_t reserved = 0;
    uint32_t queue    = config[h.pick(0, config.size() - 1)].queue;
    if (h.chance(0.01)) queue = uint32_t(h.pick(total, 0x3FFF));
    if (h.chance(0.01)) reserved = uint32_t(h.pick(1, 15));
    h.send(queue, length, rank, reserved);

    // Keep the stream ahead of the block by a bounded amount
    while (h.enq_waiting() > 4 ||
           h.model.accept_responses() > h.model.beats_sent() + h.model.discarded() + limit_ahead)
      h.tick();
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_CNT_ACCEPTED);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_CNT_SENT);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_FREE_COUNT);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_LIST_COUNT);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_QDEPTH);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_QSENT);
    if (h.chance(0.002)) h.axi_read(JF_SHP_REG_QDROPPED);
  }
}

// Rates of the paced queues and the small cap change under traffic
static void change_rates(Harness &h, std::vector<TrafficQueue> &config) {
  h.axi_write(JF_SHP_REG_QSEL, config[3].queue);
  h.axi_write(JF_SHP_REG_QCAP, uint32_t(h.pick(1, 6)));
  h.axi_read(JF_SHP_REG_QCAP);
  for (TrafficQueue &t : config) {
    if (!t.paced || !t.enabled) continue;
    t.gap = gap_of(0.05 + 0.3 * double(h.pick(0, 1000)) / 1000.0);
    t.tau = uint32_t(h.pick(0, 5000));
    h.axi_write(JF_SHP_REG_QSEL, t.queue);
    h.axi_write(JF_SHP_REG_QGAP, t.gap);
    h.axi_write(JF_SHP_REG_QTAU, t.tau);
    h.axi_read(JF_SHP_REG_QGAP);
  }
}

static void final_reads(Harness &h, const std::vector<TrafficQueue> &config) {
  h.run(64);
  h.read(JF_SHP_REG_CNT_ACCEPTED);
  h.read(JF_SHP_REG_CNT_QFULL);
  h.read(JF_SHP_REG_CNT_SFULL);
  h.read(JF_SHP_REG_CNT_BADQ);
  h.read(JF_SHP_REG_CNT_DISABLED);
  h.read(JF_SHP_REG_CNT_SENT);
  h.read(JF_SHP_REG_CNT_STALE);
  h.read(JF_SHP_REG_LIST_COUNT);
  h.read(JF_SHP_REG_FREE_COUNT);
  h.read(JF_SHP_REG_ID);
  h.read(JF_SHP_REG_STATUS);
  for (const TrafficQueue &t : config) {
    h.write(JF_SHP_REG_QSEL, t.queue);
    h.read(JF_SHP_REG_QDEPTH);
    h.read(JF_SHP_REG_QSENT);
    h.read(JF_SHP_REG_QDROPPED);
    h.read(JF_SHP_REG_QCTRL);
    h.read(JF_SHP_REG_QGAP);
  }
}

// Entries pile up while no EXTRACT can be selected, then drain with every
// queue visible and eligible, so each decision is compared with the others
static void hold_phase(Harness &h, std::vector<TrafficQueue> &config, uint64_t ahead, bool pause) {
  if (pause) h.write(JF_SHP_REG_CONTROL, JF_SHP_CONTROL_PAUSE);
  else h.knobs.deq_ready = 0.0;
  traffic(h, config, SMALL_BUILD ? 60 : ahead / 2, UINT64_MAX / 2);
  h.run(HEAD_VISIBLE_MAX + 100);
  if (pause) h.write(JF_SHP_REG_CONTROL, 0);
  h.knobs.deq_ready = 0.8;
}

static void main_phase(Harness &h, std::vector<TrafficQueue> &config, uint64_t beats,
                       uint64_t ahead) {
  h.knobs.enq_valid = 0.7;
  h.knobs.rsp_ready = 0.6;
  h.knobs.deq_ready = 0.5;
  h.knobs.axi_valid = 0.5;
  h.knobs.axi_ready = 0.5;
  traffic(h, config, beats / 4, ahead);
  hold_phase(h, config, ahead, true);
  traffic(h, config, beats / 4, ahead);
  hold_phase(h, config, ahead, false);
  change_rates(h, config);
  h.knobs.deq_ready = 0.9;
  h.knobs.rsp_ready = 0.9;
  traffic(h, config, beats / 2, ahead);
  h.knobs.deq_ready = 0.7;
  h.settle();
}

// Several queues, some unpaced and some paced, random ranks and ties,
// backpressure on every stream, both time modes, and a reset under traffic
SHP_TEST(main_path) {
  h.reset();
  uint32_t count    = SMALL_BUILD ? 8 : 24;
  uint64_t beats    = h.cycles_arg ? h.cycles_arg / 8 : (SMALL_BUILD ? 6000 : 8000);
  uint64_t ahead    = SMALL_BUILD ? 48 : 400;
  std::vector<uint32_t> queues       = pick_queues(h, count);
  std::vector<TrafficQueue> config   = configure(h, queues);

  h.knobs.time_mode = TIME_CLOCK;
  main_phase(h, config, beats, ahead);
  final_reads(h, config);

  // Reset while beats, pops and a register access are in flight
  h.knobs.time_mode = TIME_STEP;
  h.knobs.deq_ready = 0.3;
  traffic(h, config, 200, ahead);
  h.axi_read(JF_SHP_REG_CNT_ACCEPTED);
  h.run(h.pick(0, 5));
  h.reset();
  config = configure(h, queues);
  main_phase(h, config, beats, ahead);
  final_reads(h, config);

  h.require_cover("status_ACCEPT", 100);
  h.require_cover("status_QUEUE_FULL");
  h.require_cover("status_DISABLED");
  h.require_cover("status_BAD_QUEUE");
  if (SMALL_BUILD) h.require_cover("status_STORE_FULL");
  h.require_cover("head_arrival", 50);
  h.require_cover("reinsert", 50);
  h.require_cover("order_checked", 100);
  h.require_cover("order_compared", 50);
  h.require_cover("read_checked", 20);
}

// ============================================================================
// Figures
// ============================================================================

// Enqueue beat to dequeue beat of an unpaced queue on an idle block
SHP_TEST(latency_idle) {
  h.reset();
  uint32_t queue = uint32_t(h.pick(0, build_sizes().queues - 1));
  enable(h, queue);
  uint64_t worst = 0, best = UINT64_MAX;
  for (int i = 0; i < 32; i++) {
    h.knobs.time_mode = i % 2 ? TIME_STEP : TIME_CLOCK;
    h.settle();
    h.run(h.pick(20, 300));
    size_t before = h.model.sent_log.size();
    h.send(queue, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
    h.settle();
    if (h.model.sent_log.size() != before + 1) {
      h.fail("the idle beat was not sent");
      continue;
    }
    const Model::SentRecord &r = h.model.sent_log.back();
    uint64_t cycles            = r.first_valid - r.accept;
    worst = std::max(worst, cycles);
    best  = std::min(best, cycles);
  }
  char line[160];
  snprintf(line, sizeof(line), "latency_idle build=%s cycles_max=%llu cycles_min=%llu target=24",
           build_name(), (unsigned long long)worst, (unsigned long long)best);
  h.metric(line);
  if (worst > 24) h.fail("idle latency of %llu cycles, above 24 (section 6.4)", (unsigned long long)worst);
}

// One backlogged unpaced queue, decisions counted from m_deq_tuser
SHP_TEST(lone_queue) {
  h.reset();
  uint32_t queue  = uint32_t(h.pick(0, build_sizes().queues - 1));
  uint64_t target = SMALL_BUILD ? 2000 : 4000;
  uint64_t depth  = SMALL_BUILD ? 20 : 64;
  enable(h, queue);
  h.knobs.deq_ready = 1.0;
  h.knobs.rsp_ready = 1.0;
  size_t start = h.model.sent_log.size();
  for (uint64_t i = 0; i < target; i++) {
    h.send(queue, uint32_t(h.pick(64, 1518)), uint32_t(h.pick(0, 0xFFFF)));
    while (h.enq_waiting() > 2 ||
           h.model.accepted_beats() > h.model.beats_sent() + depth)
      h.tick();
  }
  h.settle();

  // Intervals once the queue is backlogged, the first 32 sends left out
  const auto &log = h.model.sent_log;
  uint64_t worst = 0, total = 0, count = 0;
  for (size_t i = start + 33; i + 2 * depth < log.size(); i++) {
    uint64_t gap = log[i].decision - log[i - 1].decision;
    worst = std::max(worst, gap);
    total += gap;
    count++;
  }
  char line[200];
  snprintf(line, sizeof(line),
           "lone_queue build=%s cycles_per_descriptor_mean=%.2f cycles_max=%llu descriptors=%llu "
           "target=16",
           build_name(), count ? double(total) / double(count) : 0.0, (unsigned long long)worst,
           (unsigned long long)count);
  h.metric(line);
  expect(h, count > target / 2, "too few backlogged sends to measure the lone-queue rate");
  if (worst > 16)
    h.fail("a lone backlogged queue waited %llu cycles between sends, above 16 (section 6.4)",
           (unsigned long long)worst);
}

}  // namespace jf_shp
