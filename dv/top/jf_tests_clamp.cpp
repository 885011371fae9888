// ============================================================================
// jf_tests_clamp.cpp : key window clamp tests on the refill path
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "Vjf_pifo_top.h"
#include "jf_harness.h"
#include "jf_test_steps.h"

namespace jf {

namespace {

// ============================================================================
// Queues, classes and case names
// ============================================================================

// Queue numbers spread over the tree at full size
uint32_t queue_at(uint32_t slot) { return SMALL_BUILD ? slot : (slot * 4099 + 17) & 0x3FFF; }

uint32_t runner_queue() { return queue_at(0); }
uint32_t target_queue() { return queue_at(1); }
uint32_t resident_queue() { return queue_at(2); }
uint32_t seeder_queue() { return queue_at(3); }

// The runner advances the rounds of HIGH_CLASS past one class window, so a
// queue that commits into HIGH_CLASS carries a round far above every other
// class. LOW_CLASS keeps rounds near zero.
constexpr uint32_t HIGH_CLASS    = 1;
constexpr uint32_t LOW_CLASS     = 2;
constexpr uint32_t SPARE_CLASS   = 5;
constexpr uint32_t RUNNER_ROUNDS = 4400;

// The edge positions put the round exactly on an edge of the class window
// (IN) or one round past it (OUT)
enum Position {
  BELOW,
  INSIDE,
  ABOVE,
  EMPTY,
  HIGH_EDGE_IN,
  HIGH_EDGE_OUT,
  LOW_EDGE_IN,
  LOW_EDGE_OUT
};

// What moved the class window last before the refill
enum Mover {
  STEADY,
  PUSH_BEFORE,
  REPLACE_BEFORE
};

const char *position_name(int position) {
  static const char *names[] = {"below",     "inside",    "above",    "empty",
                                "high_edge", "past_high", "low_edge", "past_low"};
  return names[position];
}

bool edge_position(int position) { return position >= HIGH_EDGE_IN; }
bool high_side(int position) {
  return position == ABOVE || position == EMPTY || position == HIGH_EDGE_IN ||
         position == HIGH_EDGE_OUT;
}
bool low_side(int position) {
  return position == BELOW || position == LOW_EDGE_IN || position == LOW_EDGE_OUT;
}

const char *mover_name(int mover) {
  static const char *names[] = {"steady", "push_before", "replace_before"};
  return names[mover];
}

int planned_clamp(int position) {
  if (position == BELOW || position == LOW_EDGE_OUT) return CLAMP_LOW;
  if (position == ABOVE || position == HIGH_EDGE_OUT) return CLAMP_HIGH;
  return CLAMP_NONE;
}

// ============================================================================
// Common steps
// ============================================================================

void set_class(Harness &h, uint32_t queue, uint32_t cls) {
  h.qwrite(queue, REG_QCTRL, 1 | (cls << 8));
}

// Lets every sent beat commit and its head arrival enter the tree
void commit_sent(Harness &h) {
  h.run_until([&] { return h.enq_waiting() == 0; }, 2000, "queued beats");
  h.run(COMMIT_DELAY + 5);
}

uint32_t handle_fired(Harness &h) { return uint32_t(h.dut()->s_enq_tdata >> 28) & 0xFFFF; }

// Reads CNT_CLAMPS with the block idle, where the model count is exact
void expect_clamp_count(Harness &h, const char *where) {
  uint32_t value = h.read(REG_CNT_CLAMPS);
  if (value != h.model().counters.clamps)
    h.fail("%s: CNT_CLAMPS reads %u, the model counts %u", where, value,
           h.model().counters.clamps);
}

// First insert of a queue at or after position from, of the given kind
const Model::InsertRecord *find_insert(Harness &h, uint32_t queue, int kind, size_t from,
                                       int cls = -1) {
  const auto &log = h.model().insert_log;
  for (size_t i = from; i < log.size(); i++) {
    const Model::InsertRecord &record = log[i];
    if (record.queue != queue || record.kind != kind) continue;
    if (kind == OP_REPLACE && (record.stale_pop || record.last_pop)) continue;
    if (cls >= 0 && int((record.wide >> 29) & 7) != cls) continue;
    return &record;
  }
  return nullptr;
}

// Clamp rule of the global key window
int window_clamp(uint32_t base, uint32_t high, uint32_t wide) {
  if (sdiff32(wide, high - uint32_t(WINDOW_SPAN)) < 0) return CLAMP_LOW;
  if (sdiff32(wide, base + uint32_t(WINDOW_SPAN)) > 0) return CLAMP_HIGH;
  return CLAMP_NONE;
}

uint32_t clamped_rank(uint32_t base, uint32_t high, uint32_t wide) {
  int clamp = window_clamp(base, high, wide);
  if (clamp == CLAMP_LOW) return high - uint32_t(WINDOW_SPAN);
  if (clamp == CLAMP_HIGH) return base + uint32_t(WINDOW_SPAN);
  return wide;
}

// Cycles from a credit return to the pop it releases, and from the
// acceptance of a head arrival to its PUSH
struct Latency {
  int64_t release = 0;
  int64_t push    = 0;
};

// Credits must be exhausted and the tree empty
Latency measure_latency(Harness &h, uint32_t queue) {
  Latency latency;
  size_t from = h.model().insert_log.size();
  h.send(queue, 64);
  uint64_t accept = 0;
  for (int i = 0; i < 400 && accept == 0; i++) {
    h.tick();
    if (h.enq_fired_now) accept = h.cycle - 1;
  }
  h.run(20);
  const Model::InsertRecord *push = find_insert(h, queue, OP_PUSH, from);
  if (!push || accept == 0) {
    h.fail("latency probe beat was not pushed");
    return latency;
  }
  latency.push     = int64_t(push->cycle - accept);
  uint64_t pops    = h.model().live_pops_total;
  uint64_t release = h.cycle;
  h.mac_return(1);
  h.run_until([&] { return h.model().live_pops_total != pops; }, 400, "a released pop");
  latency.release = int64_t(h.model().last_pop_cycle - release);
  h.run(10);
  printf("INFO acceptance to push %lld cycles, credit return to pop %lld cycles\n",
         (long long)latency.push, (long long)latency.release);
  return latency;
}

// ============================================================================
// SP class windows
// ============================================================================

struct SpCase {
  uint32_t cls;
  int      position;
  int      mover;
  int      link;
};

// Classes whose window a case needs untouched since the runner
std::set<uint32_t> classes_needed(const SpCase &c) {
  std::set<uint32_t> needed;
  if (c.position != INSIDE) needed.insert(c.cls);
  if (c.position == ABOVE && c.mover == REPLACE_BEFORE) needed.insert(0);
  return needed;
}

// Reset, SP, the runner, then credits exhausted. Edge cases start the runner
// lower and step it up to the round they need.
void sp_group(Harness &h, uint32_t rounds) {
  h.reset();
  h.knobs.mac_mode = MAC_DELAY;
  h.set_policy(POL_SP);
  h.model().record_inserts = true;
  set_class(h, runner_queue(), HIGH_CLASS);
  for (uint32_t i = 0; i < rounds; i++) {
    h.send(runner_queue(), 64);
    while (h.enq_waiting() > 0 || h.model().queue(runner_queue()).fifo.size() > 6) h.tick();
  }
  h.settle();
  h.model().insert_log.clear();
  exhaust_credits(h, runner_queue());
}

struct SpTally {
  int cases  = 0;
  int missed = 0;
  int clamps[3] = {0, 0, 0};
};

uint32_t round_base(Harness &h, uint32_t cls) { return h.model().window().rb[cls] & ROUND_MASK; }

// Advances the round base of a class by count with beats of the runner, with
// credits still exhausted after. Classes below cls must hold no entry.
void step_class(Harness &h, uint32_t cls, uint32_t count) {
  if (count == 0) return;
  uint32_t runner = runner_queue();
  uint32_t before = round_base(h, cls);
  set_class(h, runner, cls);
  h.mac_return(count);
  for (uint32_t i = 0; i < count; i++) {
    h.send(runner, 64);
    h.run_until(
        [&] { return h.enq_waiting() == 0 && h.model().queue(runner).fifo.size() <= 6; }, 400,
        "class step");
  }
  h.run_until([&] { return h.model().queue(runner).fifo.empty(); }, 400, "class steps");
  h.run(4);
  set_class(h, runner, HIGH_CLASS);
  if (round_base(h, cls) != ((before + count) & ROUND_MASK))
    h.fail("class %u round base stepped from %u to %u, expected %u", cls, before,
           round_base(h, cls), (before + count) & ROUND_MASK);
}

// Moves the round bases so that the next descriptor lands on the planned
// edge, and returns its planned round. High edges: the resident enters at
// rb[B] + 1 and the next descriptor at rb[HIGH] + 2, which must be
// rb[B] + 1 + 4095 (+ 1). Low edges: the seeder's next descriptor enters the
// empty class at rb[HIGH] + 2 and the target's at max(rb[B], rb[LOW] + 1) + 1,
// which must be 4095 (+ 1) below it.
uint32_t place_edge(Harness &h, const SpCase &c) {
  const uint32_t span = SP_WINDOW_SPAN;
  uint32_t out        = (c.position == HIGH_EDGE_OUT || c.position == LOW_EDGE_OUT) ? 1 : 0;
  uint32_t high       = round_base(h, HIGH_CLASS);
  if (high_side(c.position)) {
    uint32_t base   = round_base(h, c.cls);
    uint32_t wanted = base + span - 1 + out;
    if (high <= wanted)
      step_class(h, HIGH_CLASS, wanted - high);
    else
      step_class(h, c.cls, high - wanted);
    return round_base(h, c.cls) + 1 + span + out;
  }
  uint32_t base   = round_base(h, c.cls);
  uint32_t low    = round_base(h, LOW_CLASS);
  uint32_t next   = std::max(base, low + 1) + 1;
  uint32_t wanted = next + span - 2 + out;
  if (high <= wanted) {
    step_class(h, HIGH_CLASS, wanted - high);
  } else {
    uint32_t lifted = high - span - out;
    if (lifted < low || lifted + 1 < base)
      h.fail("low edge of class %u cannot be placed with the runner at %u", c.cls, high);
    step_class(h, LOW_CLASS, lifted - low);
    next = std::max(base, round_base(h, LOW_CLASS) + 1) + 1;
  }
  return next;
}

std::string case_name(const SpCase &c) {
  char text[96];
  snprintf(text, sizeof(text), "class%u_%s_%s_link%d", c.cls, position_name(c.position),
           mover_name(c.mover), c.link);
  return text;
}

// The target holds its head in HIGH_CLASS (far round) or LOW_CLASS, and its
// next descriptor in the class under test. The resident is a lone entry of
// that class, and the seeder a queue whose own refill enters that class.
// With link 0 the next descriptor commits long before the pop and the target
// then moves to SPARE_CLASS with a third descriptor, so the class in the
// register differs from the class of the refill. With link k it commits k
// cycles before the pop.
bool run_sp_case(Harness &h, const Latency &latency, const SpCase &c) {
  Model &m = h.model();
  const uint32_t target   = target_queue();
  const uint32_t resident = resident_queue();
  const uint32_t seeder   = seeder_queue();
  const std::string name  = case_name(c);
  size_t from             = m.insert_log.size();

  uint32_t planned_round = edge_position(c.position) ? place_edge(h, c) : 0;
  bool far_head      = high_side(c.position);
  bool use_resident  = far_head ? c.position != EMPTY : c.position == INSIDE;
  bool use_seeder    = c.mover == REPLACE_BEFORE || low_side(c.position);
  bool late_resident = use_resident && c.mover == PUSH_BEFORE;
  if (c.mover == REPLACE_BEFORE) use_resident = false;

  // Resident
  if (use_resident) set_class(h, resident, c.cls);
  if (use_resident && !late_resident) {
    h.send(resident, 64);
    commit_sent(h);
  }

  // Seeder head and its next descriptor in the class under test
  if (use_seeder) {
    uint32_t head_class = low_side(c.position) ? HIGH_CLASS : far_head ? 0 : LOW_CLASS;
    set_class(h, seeder, head_class);
    h.send(seeder, c.mover == REPLACE_BEFORE ? 0 : 64);
    commit_sent(h);
    set_class(h, seeder, c.cls);
    h.send(seeder, 64);
    commit_sent(h);
  }

  // Target head, class change, next descriptor
  set_class(h, target, far_head ? HIGH_CLASS : LOW_CLASS);
  h.send(target, 64);
  commit_sent(h);
  set_class(h, target, c.cls);
  if (c.link == 0) {
    h.send(target, 64);
    commit_sent(h);
    set_class(h, target, SPARE_CLASS);
    h.send(target, 64);
    commit_sent(h);
  }
  h.run(8);

  // Timed part: the pop of the target's head is planned for cycle pop
  uint64_t pop          = h.cycle + 40;
  uint64_t credit_cycle = pop - uint64_t(latency.release);
  uint64_t early_credit = 0;
  if (c.mover == REPLACE_BEFORE) credit_cycle -= 1;
  if (c.mover == STEADY && low_side(c.position)) early_credit = pop - 16 - uint64_t(latency.release);
  uint64_t resident_send = late_resident ? pop - 1 - uint64_t(latency.push) : 0;
  uint64_t next_send     = c.link > 0 ? pop - uint64_t(c.link) - COMMIT_DELAY : 0;
  uint32_t next_handle   = 0;
  uint64_t next_accept   = 0;
  while (h.cycle < pop + 30) {
    if (h.cycle == credit_cycle) h.mac_return(1);
    if (early_credit && h.cycle == early_credit) h.mac_return(1);
    if (late_resident && h.cycle == resident_send) h.send(resident, 64);
    if (c.link > 0 && h.cycle == next_send) next_handle = h.send(target, 64);
    h.tick();
    if (h.enq_fired_now && next_handle && handle_fired(h) == next_handle)
      next_accept = h.cycle - 1;
  }

  // The planned case
  const Model::InsertRecord *refill = find_insert(h, target, OP_REPLACE, from, int(c.cls));
  bool hit = true;
  if (!refill) {
    h.fail("%s: no refill of the target entered class %u", name.c_str(), c.cls);
    hit = false;
  } else {
    if (refill->clamp != planned_clamp(c.position)) {
      h.fail("%s: refill of round %u entered with clamp %d, the case plans %d", name.c_str(),
             refill->wide & ROUND_MASK, refill->clamp, planned_clamp(c.position));
      hit = false;
    }
    if (late_resident) {
      const Model::InsertRecord *push = find_insert(h, resident, OP_PUSH, from);
      if (!push || push->cycle + 1 != refill->cycle) hit = false;
    }
    if (c.mover == REPLACE_BEFORE) {
      const Model::InsertRecord *seed = find_insert(h, seeder, OP_REPLACE, from, int(c.cls));
      if (!seed || seed->cycle + 1 != refill->cycle) hit = false;
    }
    if (c.link > 0 && next_accept + COMMIT_DELAY + uint64_t(c.link) != refill->cycle) hit = false;
    if (planned_round && (refill->wide & ROUND_MASK) != planned_round) {
      h.fail("%s: refill round %u, the case plans %u", name.c_str(), refill->wide & ROUND_MASK,
             planned_round);
      hit = false;
    }
    if (low_side(c.position)) {
      const Model::InsertRecord *seed = find_insert(h, seeder, OP_REPLACE, from, int(c.cls));
      if (!seed || seed->cycle >= refill->cycle) hit = false;
    }
  }
  if (refill)
    printf("INFO %s: refill round %u clamped to %u (%d) in cycle %llu, next accepted %llu\n",
           name.c_str(), refill->wide & ROUND_MASK, refill->clamped & ROUND_MASK, refill->clamp,
           (unsigned long long)refill->cycle, (unsigned long long)next_accept);

  restore_credits(h);
  h.settle();
  expect_clamp_count(h, name.c_str());
  exhaust_credits(h, runner_queue());
  return hit;
}

void run_sp_cases(Harness &h, const std::vector<SpCase> &cases) {
  std::set<uint32_t> moved;
  bool started    = false;
  bool edge_group = false;
  Latency latency;
  SpTally tally;
  for (const SpCase &c : cases) {
    std::set<uint32_t> needed = classes_needed(c);
    bool clash = edge_position(c.position) != edge_group;
    for (uint32_t cls : needed) clash = clash || moved.count(cls) != 0;
    if (!started || clash) {
      edge_group = edge_position(c.position);
      sp_group(h, edge_group ? RUNNER_ROUNDS - 600 : RUNNER_ROUNDS);
      moved.clear();
      if (!started) latency = measure_latency(h, seeder_queue());
      started = true;
    }
    bool hit = run_sp_case(h, latency, c);
    if (c.position != INSIDE) moved.insert(c.cls);
    tally.cases++;
    if (hit) tally.clamps[planned_clamp(c.position)]++;
    if (!hit) {
      tally.missed++;
      h.fail("%s did not reach its planned case", case_name(c).c_str());
    }
  }
  restore_credits(h);
  h.settle();
  expect_clamp_count(h, "end of test");
  char line[160];
  snprintf(line, sizeof(line), "clamp_sp_cases test=%s cases=%d missed=%d none=%d low=%d high=%d",
           h.test_name.c_str(), tally.cases, tally.missed, tally.clamps[CLAMP_NONE],
           tally.clamps[CLAMP_LOW], tally.clamps[CLAMP_HIGH]);
  h.metric(line);
}

}  // namespace

// A queue changes class while backlogged, so its next descriptor enters
// another class than its head, below, inside or above that class window,
// with the window set long before or moved in the cycle before the refill
JF_TEST(cl1_sp_class_refill) {
  std::vector<SpCase> cases = {
      {3, ABOVE, STEADY, 0},          {7, ABOVE, STEADY, 0},         {0, ABOVE, PUSH_BEFORE, 0},
      {3, INSIDE, STEADY, 0},         {7, INSIDE, STEADY, 0},        {0, INSIDE, PUSH_BEFORE, 0},
      {3, BELOW, STEADY, 0},          {7, BELOW, STEADY, 0},         {0, BELOW, REPLACE_BEFORE, 0},
      {4, EMPTY, STEADY, 0},          {6, EMPTY, STEADY, 0},         {3, ABOVE, PUSH_BEFORE, 0},
      {7, ABOVE, PUSH_BEFORE, 0},     {7, INSIDE, PUSH_BEFORE, 0},   {3, BELOW, REPLACE_BEFORE, 0},
      {7, BELOW, REPLACE_BEFORE, 0},  {0, EMPTY, STEADY, 0}};
  for (int position = HIGH_EDGE_IN; position <= LOW_EDGE_OUT; position++) {
    cases.push_back({3, position, STEADY, 0});
    cases.push_back({7, position, STEADY, 0});
    cases.push_back({0, position, high_side(position) ? PUSH_BEFORE : REPLACE_BEFORE, 0});
  }
  run_sp_cases(h, cases);
}

// The target holds one descriptor and the next one commits one, two or
// three cycles before the pop
JF_TEST(cl2_sp_late_link) {
  std::vector<SpCase> cases;
  for (int link = 1; link <= 3; link++) {
    const SpCase some[] = {{3, ABOVE, STEADY, link},          {7, ABOVE, STEADY, link},
                           {0, ABOVE, REPLACE_BEFORE, link},  {3, INSIDE, STEADY, link},
                           {7, INSIDE, STEADY, link},         {0, INSIDE, REPLACE_BEFORE, link},
                           {0, BELOW, REPLACE_BEFORE, link},  {3, BELOW, REPLACE_BEFORE, link},
                           {7, BELOW, REPLACE_BEFORE, link}};
    cases.insert(cases.end(), std::begin(some), std::end(some));
  }
  for (int link = 1; link <= 3; link++) {
    const SpCase edges[] = {{7, HIGH_EDGE_OUT, STEADY, link},
                            {0, HIGH_EDGE_OUT, REPLACE_BEFORE, link},
                            {3, HIGH_EDGE_IN, STEADY, link},
                            {7, LOW_EDGE_OUT, REPLACE_BEFORE, link},
                            {0, LOW_EDGE_OUT, REPLACE_BEFORE, link},
                            {3, LOW_EDGE_IN, REPLACE_BEFORE, link}};
    cases.insert(cases.end(), std::begin(edges), std::end(edges));
  }
  run_sp_cases(h, cases);
}

// ============================================================================
// Global window on refills
// ============================================================================

namespace {

struct WrapTally {
  int cases  = 0;
  int missed = 0;
  int clamps[3] = {0, 0, 0};
};

// Sends one beat accepted while time_ns[37:6] equals tick. time_ns only moves
// forward, so a tick below the current one wraps bits 37:6.
void send_at_tick(Harness &h, uint32_t queue, uint32_t length, uint32_t tick) {
  h.run_until([&] { return h.enq_waiting() == 0; }, 400, "earlier beats");
  uint64_t now    = h.time_ns();
  uint64_t next   = (now >> 6) + 1;
  uint64_t target = (next + ((uint64_t(tick) - next) & 0xFFFFFFFFu)) << 6;
  h.time_base += target - now;
  h.send(queue, length);
  for (int i = 0; i < 20 && h.enq_waiting() > 0; i++) h.tick();
  if (h.enq_waiting() > 0) h.fail("beat for tick %08x was not accepted within its tick", tick);
}

// The refill of the target must enter with the planned window and the
// outcome of the clamp rule as this test reads it
bool check_refill(Harness &h, const char *what, size_t from, uint32_t base, uint32_t high,
                  uint32_t wide, WrapTally &tally) {
  const Model::InsertRecord *refill = find_insert(h, target_queue(), OP_REPLACE, from);
  tally.cases++;
  if (!refill) {
    h.fail("%s: no refill of the target", what);
    tally.missed++;
    return false;
  }
  int clamp     = window_clamp(base, high, wide);
  uint32_t rank = clamped_rank(base, high, wide);
  bool ok = refill->wide == wide && refill->base == base && refill->high == high &&
            refill->clamp == clamp && refill->clamped == rank && refill->key == (rank & 0xFFFF);
  if (!ok) {
    h.fail("%s: refill %08x in window %08x..%08x entered as %08x key %04x clamp %d, planned "
           "%08x in %08x..%08x to %08x clamp %d",
           what, refill->wide, refill->base, refill->high, refill->clamped, refill->key,
           refill->clamp, wide, base, high, rank, clamp);
    tally.missed++;
    return false;
  }
  tally.clamps[clamp]++;
  return true;
}

// EDF. High edge: the target's head at r0 is the root, an anchor sits just
// below r0 + 32767, and the next descriptor enters around that edge. Low
// edge: the anchor at a sets high, the head at a - 100 is the root, and the
// next descriptor enters around a - 32767. The head carries a budget of
// 65535 ticks there, so the next descriptor is accepted later with a lower
// rank.
void edf_case(Harness &h, bool high_edge, uint32_t edge, int32_t delta, WrapTally &tally) {
  const uint32_t target = target_queue();
  const uint32_t anchor = resident_queue();
  size_t from           = h.model().insert_log.size();
  uint32_t next         = edge + uint32_t(delta);
  uint32_t root         = 0;
  uint32_t high         = 0;
  if (high_edge) {
    root = edge - uint32_t(WINDOW_SPAN);
    high = edge - 5;
    send_at_tick(h, target, 64, root);
    commit_sent(h);
    send_at_tick(h, anchor, 64, high);
    send_at_tick(h, target, 64, next);
  } else {
    high = edge + uint32_t(WINDOW_SPAN);
    root = high - 100;
    h.qwrite(target, REG_QBUDGET, 65535);
    send_at_tick(h, target, 64, root - 65535);
    commit_sent(h);
    h.qwrite(target, REG_QBUDGET, 0);
    send_at_tick(h, target, 64, next);
    send_at_tick(h, anchor, 64, high);
  }
  commit_sent(h);
  h.run(6);
  h.mac_return(1);
  h.run(30);
  char what[96];
  snprintf(what, sizeof(what), "EDF %s edge %08x%+d", high_edge ? "high" : "low", edge, delta);
  check_refill(h, what, from, root, high, next, tally);
  h.mac_return(2);
  h.settle(4000);
  expect_clamp_count(h, what);
}

// WFQ. The window base is moved to T with head arrivals of the seeder, whose
// ranks are base + length x cost, then the target's head enters at T with
// cost 0 and its next descriptor at T + length x cost.
uint32_t wfq_head(Harness &h, uint32_t cost, uint32_t length) {
  const uint32_t seeder = seeder_queue();
  size_t from           = h.model().insert_log.size();
  h.qwrite(seeder, REG_QCOST, cost);
  h.send(seeder, length);
  commit_sent(h);
  h.mac_return(std::max<uint32_t>(1, units_of(length)));
  h.run_until([&] { return h.model().queue(seeder).fifo.empty(); }, 400, "seeder pop");
  h.run(4);
  const Model::InsertRecord *push = find_insert(h, seeder, OP_PUSH, from);
  if (!push) {
    h.fail("seeder head arrival not seen");
    return 0;
  }
  return push->clamped;
}

struct Product {
  uint32_t cost;
  uint32_t length;
};

void wfq_case(Harness &h, uint32_t edge_low, const Product &step, WrapTally &tally) {
  const uint32_t target = target_queue();
  uint32_t base         = wfq_head(h, 0, 64);
  uint32_t distance     = ((edge_low - uint32_t(WINDOW_SPAN)) - base) & 0xFFFF;
  if (distance / 4) base = wfq_head(h, 4, distance / 4);
  if (distance % 4) base = wfq_head(h, 1, distance % 4);

  size_t from = h.model().insert_log.size();
  h.qwrite(target, REG_QCOST, 0);
  h.send(target, 64);
  commit_sent(h);
  h.qwrite(target, REG_QCOST, step.cost);
  h.send(target, step.length);
  commit_sent(h);
  h.run(6);
  h.mac_return(1);
  h.run(30);
  uint32_t delta = step.cost * step.length;
  char what[96];
  snprintf(what, sizeof(what), "WFQ edge %04x step %u", edge_low, delta);
  const Model::InsertRecord *head = find_insert(h, target, OP_PUSH, from);
  if (!head || head->wide != base || ((base + uint32_t(WINDOW_SPAN)) & 0xFFFF) != edge_low)
    h.fail("%s: the target's head did not enter at the planned rank %08x", what, base);
  check_refill(h, what, from, base, base, base + delta, tally);
  h.mac_return(units_of(step.length));
  h.settle(4000);
  expect_clamp_count(h, what);
}

// SRPT. The target's head of one unit is followed by descriptors of 256
// units and a remainder, all committed before the first pop, so the refill
// of every pop carries the units left behind it, saturated at 32,767.
void srpt_case(Harness &h, uint32_t backlog, WrapTally &tally) {
  const uint32_t target = target_queue();
  size_t from           = h.model().insert_log.size();
  std::vector<uint32_t> units = {1};
  for (uint32_t left = backlog; left > 0;) {
    uint32_t piece = std::min<uint32_t>(left, 256);
    units.push_back(piece);
    left -= piece;
  }
  for (uint32_t u : units) {
    h.send(target, u == 256 ? 16383 : u * 64);
    h.run_until([&] { return h.enq_waiting() < 4; }, 400, "deep queue beats");
  }
  commit_sent(h);
  h.run(6);
  h.mac_return(1);
  h.run(30);

  char what[96];
  snprintf(what, sizeof(what), "SRPT backlog %u", backlog);
  const Model::InsertRecord *first = find_insert(h, target, OP_REPLACE, from);
  if (first)
    check_refill(h, what, size_t(first - &h.model().insert_log[0]), first->base, first->high,
                 std::min<uint32_t>(backlog, SRPT_MAX), tally);
  else
    check_refill(h, what, from, 0, 0, 0, tally);
  restore_credits(h);
  h.settle();

  // Every later refill carries the units behind it
  uint32_t left   = backlog;
  size_t   index  = 1;
  size_t   wrong  = 0;
  size_t   seen   = 0;
  const auto &log = h.model().insert_log;
  for (size_t i = from; i < log.size(); i++) {
    const Model::InsertRecord &record = log[i];
    if (record.queue != target || record.kind != OP_REPLACE || record.last_pop) continue;
    if (index >= units.size()) break;
    uint32_t expected = std::min<uint32_t>(left, SRPT_MAX);
    if (record.wide != expected || record.clamp != CLAMP_NONE) wrong++;
    seen++;
    left -= units[index];
    index++;
  }
  if (seen + 1 != units.size() || wrong)
    h.fail("%s: %zu of %zu refills seen, %zu with a wrong key or a clamp", what, seen,
           units.size() - 1, wrong);
  expect_clamp_count(h, what);

  // The returns of the deep queue reach the credit port at 255 units a cycle
  h.run(400);
  exhaust_credits(h, runner_queue());
}

}  // namespace

// Refill keys around the window edges where the key wraps at 2^16, under
// EDF and WFQ, and SRPT refills whose backlog saturates (full build)
JF_TEST(cl3_refill_key_wrap) {
  h.reset();
  h.set_policy(POL_EDF);
  h.model().record_inserts = true;
  exhaust_credits(h, runner_queue());
  WrapTally edf;
  const uint32_t uppers[] = {0x01230000u, 0xFFFF0000u};
  const uint32_t lows[]   = {0xFFFEu, 0xFFFFu, 0x10000u, 0x10001u};
  for (uint32_t upper : uppers) {
    for (uint32_t low : lows) {
      for (int32_t delta : {-1, 0, 1, 2, 0x10000}) edf_case(h, true, upper + low, delta, edf);
      for (int32_t delta : {-2, -1, 0, 1, -30000}) edf_case(h, false, upper + low, delta, edf);
    }
  }

  // A policy change lets the held credit returns through
  h.set_policy(POL_WFQ);
  exhaust_credits(h, runner_queue());
  WrapTally wfq;
  const Product steps[] = {{5, 6553}, {2, 16383}, {7, 4681}, {4, 8192}, {3, 10923}, {5, 13108}};
  for (uint32_t edge_low : {0xFFFEu, 0xFFFFu, 0x0000u, 0x0001u})
    for (const Product &step : steps) wfq_case(h, edge_low, step, wfq);

  WrapTally srpt;
  if (!SMALL_BUILD) {
    h.set_policy(POL_SRPT);
    exhaust_credits(h, runner_queue());
    for (uint32_t backlog : {32766u, 32767u, 32768u, 32769u, 33024u, 40000u})
      srpt_case(h, backlog, srpt);
  } else {
    printf("INFO SRPT saturation needs more than the 32 descriptors of the small build\n");
  }
  restore_credits(h);
  h.settle();
  expect_clamp_count(h, "end of test");

  char line[200];
  for (auto &item : {std::make_pair("edf", &edf), std::make_pair("wfq", &wfq),
                     std::make_pair("srpt", &srpt)}) {
    const WrapTally &t = *item.second;
    snprintf(line, sizeof(line), "clamp_refill_wrap test=%s policy=%s cases=%d missed=%d "
             "none=%d low=%d high=%d",
             h.test_name.c_str(), item.first, t.cases, t.missed, t.clamps[CLAMP_NONE],
             t.clamps[CLAMP_LOW], t.clamps[CLAMP_HIGH]);
    h.metric(line);
  }
  expect(h, edf.clamps[CLAMP_LOW] > 0 && edf.clamps[CLAMP_HIGH] > 0,
         "EDF refills were not clamped at both edges");
  expect(h, wfq.clamps[CLAMP_HIGH] > 0 && wfq.clamps[CLAMP_NONE] > 0,
         "WFQ refills did not fall on both sides of the high edge");
}

// ============================================================================
// Clamp counter
// ============================================================================

namespace {

struct ClampCount {
  uint32_t refill[3] = {0, 0, 0};
  uint32_t other     = 0;
};

ClampCount count_clamps(Harness &h, size_t from) {
  ClampCount count;
  const auto &log = h.model().insert_log;
  for (size_t i = from; i < log.size(); i++) {
    const Model::InsertRecord &record = log[i];
    bool refill = record.kind == OP_REPLACE && !record.stale_pop && !record.last_pop;
    if (refill)
      count.refill[record.clamp]++;
    else if (record.clamp != CLAMP_NONE)
      count.other++;
  }
  return count;
}

// Random beats to the queues of slots first to 6 with dequeue backpressure,
// so queues stay backlogged and most inserts are refills. CNT_CLAMPS is read
// every 40 beats under traffic.
void clamp_traffic(Harness &h, int beats, double deq_ready, uint32_t first,
                   const std::function<void(uint32_t)> &before) {
  h.knobs.deq_ready = deq_ready;
  for (int i = 0; i < beats; i++) {
    uint32_t queue = queue_at(uint32_t(h.pick(first, 6)));
    before(queue);
    h.send(queue, uint32_t(h.pick(0, 4000)));
    while (h.enq_waiting() > 2) h.tick();
    if (i % 40 == 39) h.read(REG_CNT_CLAMPS);
  }
  h.knobs.deq_ready = 1.0;
  h.settle();
}

}  // namespace

// CNT_CLAMPS against the model under traffic and exactly at the end of
// each policy, with refills clamped at both edges
JF_TEST(cl4_clamp_counter) {
  h.reset();
  h.model().record_inserts = true;
  const int beats = 1500;
  char line[200];
  auto report = [&](const char *policy, size_t from) {
    expect_clamp_count(h, policy);
    ClampCount count = count_clamps(h, from);
    snprintf(line, sizeof(line),
             "clamp_counter test=%s policy=%s refills=%u refill_low=%u refill_high=%u "
             "other_clamps=%u counter=%u",
             h.test_name.c_str(), policy,
             count.refill[CLAMP_NONE] + count.refill[CLAMP_LOW] + count.refill[CLAMP_HIGH],
             count.refill[CLAMP_LOW], count.refill[CLAMP_HIGH], count.other,
             h.model().counters.clamps);
    h.metric(line);
    return count;
  };

  // EDF: budgets change under backlog and time_ns jumps past the window
  h.set_policy(POL_EDF);
  size_t from      = h.model().insert_log.size();
  clamp_traffic(h, beats, 0.5, 1, [&](uint32_t queue) {
    if (h.chance(0.15)) h.qwrite(queue, REG_QBUDGET, uint32_t(h.pick(0, 65535)));
    if (h.chance(0.04)) h.time_base += h.pick(30000, 70000) << 6;
  });
  ClampCount edf = report("edf", from);
  expect(h, edf.refill[CLAMP_LOW] >= 3 && edf.refill[CLAMP_HIGH] >= 3,
         "EDF traffic clamped fewer than 3 refills at an edge");

  // WFQ: costs up to 65535
  h.set_policy(POL_WFQ);
  from = h.model().insert_log.size();
  const uint32_t costs[] = {1, 100, 5000, 65535};
  clamp_traffic(h, beats, 0.5, 1, [&](uint32_t queue) {
    if (h.chance(0.15)) h.qwrite(queue, REG_QCOST, costs[h.pick(0, 3)]);
  });
  ClampCount wfq = report("wfq", from);
  expect(h, wfq.refill[CLAMP_HIGH] >= 3, "WFQ traffic clamped fewer than 3 refills");

  // SP: the queues of slots 4 to 6 stay in classes 3 to 5 under random
  // traffic. Every 25 beats a queue of slots 1 to 3 commits three
  // descriptors in the runner's class, then two in one of classes 3 to 5. A
  // class window catches up with the runner after one or two such moves, so
  // the runner is run again before each third of the beats.
  h.set_policy(POL_SP);
  from = h.model().insert_log.size();
  for (int third = 0; third < 3; third++) {
    set_class(h, runner_queue(), HIGH_CLASS);
    for (uint32_t i = 0; i < 2 * RUNNER_ROUNDS; i++) {
      h.send(runner_queue(), 64);
      while (h.enq_waiting() > 0 || h.model().queue(runner_queue()).fifo.size() > 6) h.tick();
    }
    h.settle();
    for (uint32_t slot = 4; slot <= 6; slot++) set_class(h, queue_at(slot), slot - 1);
    int count = 0;
    clamp_traffic(h, beats / 3, 0.15, 4, [&](uint32_t) {
      if (count++ % 25 != 0) return;
      uint32_t mover = queue_at(uint32_t(h.pick(1, 3)));
      set_class(h, mover, HIGH_CLASS);
      for (int i = 0; i < 3; i++) h.send(mover, 64);
      set_class(h, mover, uint32_t(h.pick(3, 5)));
      for (int i = 0; i < 2; i++) h.send(mover, 64);
    });
  }
  ClampCount sp = report("sp", from);
  expect(h, sp.refill[CLAMP_HIGH] >= 10, "SP traffic clamped fewer than 10 refills");

  // SRPT keys never leave the window, so the counter must hold
  uint32_t before = h.read(REG_CNT_CLAMPS);
  h.set_policy(POL_SRPT);
  from = h.model().insert_log.size();
  clamp_traffic(h, beats, 0.5, 1, [](uint32_t) {});
  report("srpt", from);
  expect(h, h.read(REG_CNT_CLAMPS) == before, "CNT_CLAMPS moved under SRPT");
}

// Queues of one lane each hold a head and a second descriptor under EDF, the
// heads 1,000 ticks apart and each second descriptor 500 ticks above the
// ceiling of the head two lanes down. Released together, the heads pop one
// per cycle as REPLACEs, and each refill enters two cycles after the pop
// that moved the root past the base in force. It lies above that ceiling and
// below the ceiling of a window that had already taken in the pop, so it is
// clamped HIGH only because the window in force lags the root by a cycle.
JF_TEST(rv1_window_lag_global) {
  h.reset();
  h.set_policy(POL_EDF);
  h.model().record_inserts = true;
  const uint32_t lanes   = 6;
  const uint32_t spacing = 1000;
  const uint32_t spill   = queue_at(7);
  int            high    = 0;

  for (int round = 0; round < 4; round++) {
    // Round 2 puts the 16-bit wrap of the keys inside the burst
    if (round == 2) h.time_base = (uint64_t(0x1FFFF) << 6) - (uint64_t(3 * spacing) << 6);
    exhaust_credits(h, spill);
    size_t from = h.model().insert_log.size();
    for (uint32_t lane = 0; lane < lanes; lane++) {
      uint32_t queue = queue_at(lane);
      h.qwrite(queue, REG_QBUDGET, lane * spacing);
      h.send(queue, 64);
      h.qwrite(queue, REG_QBUDGET, lane * spacing + uint32_t(WINDOW_SPAN) + 500 - 2 * spacing);
      h.send(queue, 64);
    }
    commit_sent(h);
    h.mac_return(lanes);
    h.run(200);
    for (size_t i = from; i < h.model().insert_log.size(); i++) {
      const Model::InsertRecord &record = h.model().insert_log[i];
      if (record.kind == OP_REPLACE && !record.last_pop && !record.stale_pop &&
          record.clamp == CLAMP_HIGH)
        high++;
    }
    expect_clamp_count(h, "after the burst");
    restore_credits(h);
    h.settle();
  }

  char line[160];
  snprintf(line, sizeof(line), "window_lag test=%s refills_clamped_high=%d", h.test_name.c_str(),
           high);
  h.metric(line);
  h.require_cover("clamp_by_lag", 8);
}

// ============================================================================
// HOST ranks behind an emptied tree
// ============================================================================

namespace {

// Queue 0 spends the only credit at rank 0, so the tree is empty and no head
// arrival waits when the first beat commits. The second beat unwraps to
// 33,000 against the first beat, the oldest head arrival not yet in the tree,
// while the window is empty in force, and against the base set by the first
// PUSH after that. Neither beat is clamped.
constexpr uint32_t EARLY_QUEUE = 1;
constexpr uint32_t LATE_QUEUE  = 2;
constexpr uint32_t EARLY_RANK  = 32000;
constexpr uint32_t LATE_RANK   = 33000;

// Reset under HOST with CREDIT_LIMIT at 1 and the one credit spent on a
// beat of queue 0 at host rank 0, so the tree is empty, pops are held and no
// head arrival waits
void hold_pops(Harness &h, const char *what) {
  h.reset(4, false);
  h.model().record_inserts = true;
  h.knobs.mac_mode         = MAC_NONE;
  h.write_quiet(REG_CREDIT_LIMIT, 1);
  h.send(0, 1, 0);
  h.settle(2000);
  h.run(8);
  if (credit_balance(h) != 0) h.fail("%s: CREDIT_BAL is not 0 after the first pop", what);
  h.dequeued.clear();
  h.record_dequeued = true;
}

uint64_t accept_beat(Harness &h, uint32_t queue, uint32_t length, uint32_t rank) {
  h.send(queue, length, rank);
  for (int i = 0; i < 50; i++) {
    h.tick();
    if (h.enq_fired_now) return h.cycle - 1;
  }
  h.fail("host rank beat of queue %u was not accepted", queue);
  return 0;
}

// The second beat is accepted gap cycles after the first. With empty_window
// the PUSH of the first must come no earlier than the cycle before the
// second beat's commit, so the window is empty in force for that commit.
// Otherwise the PUSH must come earlier.
void host_unwrap_case(Harness &h, int gap, bool empty_window) {
  char what[80];
  snprintf(what, sizeof(what), "second beat %d cycles behind", gap);
  hold_pops(h, what);
  uint32_t clamps   = h.read(REG_CNT_CLAMPS);
  uint32_t accepted = h.read(REG_CNT_ACCEPTED);
  h.run(8);

  // Two beats gap cycles apart, held in the tree
  size_t from       = h.model().insert_log.size();
  uint64_t first    = accept_beat(h, EARLY_QUEUE, 64, EARLY_RANK);
  h.run(uint64_t(gap - 1));
  uint64_t second = accept_beat(h, LATE_QUEUE, 64, LATE_RANK);
  if (first == 0 || second != first + uint64_t(gap))
    h.fail("%s: beats accepted in cycles %llu and %llu", what, (unsigned long long)first,
           (unsigned long long)second);
  commit_sent(h);
  h.run(8);
  if (h.read(REG_CNT_ACCEPTED) != accepted + 2)
    h.fail("%s: CNT_ACCEPTED did not count both beats", what);

  const Model::InsertRecord *push = find_insert(h, EARLY_QUEUE, OP_PUSH, from);
  uint64_t commit = second + COMMIT_DELAY;
  if (!push) {
    h.fail("%s: the first beat was not pushed", what);
  } else {
    bool empty_in_force = push->cycle + 1 >= commit;
    printf("INFO %s: accepted %llu, PUSH %llu, second commit %llu, window %s in force\n", what,
           (unsigned long long)first, (unsigned long long)push->cycle,
           (unsigned long long)commit, empty_in_force ? "empty" : "set");
    if (empty_in_force != empty_window)
      h.fail("%s: the window is %s in force for the second commit, so the case loses its point",
             what, empty_in_force ? "empty" : "set");
  }

  // Release both
  restore_credits(h);
  h.settle(4000);
  h.record_dequeued = false;
  if (h.dequeued.size() != 2) {
    h.fail("%s: %zu beats dequeued, expected 2", what, h.dequeued.size());
  } else {
    const DeqFields &a = h.dequeued[0];
    const DeqFields &b = h.dequeued[1];
    printf("INFO %s: dequeued queue %u key %04x, then queue %u key %04x\n", what, a.queue, a.key,
           b.queue, b.key);
    if (a.queue != EARLY_QUEUE || a.key != EARLY_RANK || b.queue != LATE_QUEUE ||
        b.key != LATE_RANK)
      h.fail("%s: dequeued queue %u key %04x then queue %u key %04x, expected queue %u key %04x "
             "then queue %u key %04x",
             what, a.queue, a.key, b.queue, b.key, EARLY_QUEUE, EARLY_RANK, LATE_QUEUE, LATE_RANK);
  }
  uint32_t clamps_now = h.read(REG_CNT_CLAMPS);
  if (clamps_now != clamps)
    h.fail("%s: CNT_CLAMPS moved from %u to %u", what, clamps, clamps_now);
  expect_clamp_count(h, what);
}

}  // namespace

// Under HOST, a beat committed while the window is empty in force, because
// the head arrival before it has not yet been pushed, unwraps against that
// arrival's wide rank
JF_TEST(rv2_host_empty_window) {
  for (int gap = 1; gap <= 3; gap++) host_unwrap_case(h, gap, true);
}

// The same with the second beat far enough behind that the first beat's
// PUSH has set the window in force
JF_TEST(rv2_host_window_control) { host_unwrap_case(h, 4, false); }

// ============================================================================
// HOST unwrap reference across bursts, refusals and the last pop
// ============================================================================

namespace {

struct HostBeat {
  uint32_t queue;
  uint32_t rank;
};

struct Leaving {
  uint32_t queue;
  uint32_t key;
};

// Beats accepted in consecutive cycles, returning the first acceptance cycle
uint64_t send_burst(Harness &h, const std::vector<HostBeat> &beats, const char *what) {
  std::vector<uint32_t> handles;
  for (const HostBeat &beat : beats) handles.push_back(h.send(beat.queue, 64, beat.rank));
  std::vector<uint64_t> accepts;
  for (int i = 0; i < 100 && accepts.size() < beats.size(); i++) {
    h.tick();
    if (h.enq_fired_now) accepts.push_back(h.cycle - 1);
  }
  bool consecutive = accepts.size() == beats.size();
  for (size_t i = 1; consecutive && i < accepts.size(); i++)
    consecutive = accepts[i] == accepts[0] + i;
  if (!consecutive) {
    h.fail("%s: %zu beats were not accepted in consecutive cycles", what, beats.size());
    return 0;
  }
  return accepts[0];
}

// The window must still be empty in force during the cycle before a commit
void expect_empty_for(Harness &h, uint32_t opener, size_t from, uint64_t commit,
                      const char *what) {
  const Model::InsertRecord *push = find_insert(h, opener, OP_PUSH, from);
  if (!push)
    h.fail("%s: the head arrival of queue %u was not pushed", what, opener);
  else if (push->cycle + 1 < commit)
    h.fail("%s: queue %u was pushed in cycle %llu, so the window is set in force for the "
           "commit in cycle %llu and the case loses its point",
           what, opener, (unsigned long long)push->cycle, (unsigned long long)commit);
}

// Releases the held pops and checks the beats that left since hold_pops and
// the clamps counted since clamps_before
void expect_leaving(Harness &h, const std::vector<Leaving> &expected, uint32_t clamps_before,
                    uint32_t clamps_added, const char *what) {
  restore_credits(h);
  h.settle(8000);
  h.record_dequeued = false;
  bool match        = h.dequeued.size() == expected.size();
  for (size_t i = 0; match && i < expected.size(); i++)
    match = h.dequeued[i].queue == expected[i].queue && h.dequeued[i].key == expected[i].key;
  std::string seen;
  std::string wanted;
  char item[32];
  for (const DeqFields &f : h.dequeued) {
    snprintf(item, sizeof(item), " %u:%04x", f.queue, f.key);
    seen += item;
  }
  for (const Leaving &l : expected) {
    snprintf(item, sizeof(item), " %u:%04x", l.queue, l.key);
    wanted += item;
  }
  printf("INFO %s: dequeued (queue:key)%s\n", what, seen.c_str());
  if (!match) h.fail("%s: dequeued%s, expected%s", what, seen.c_str(), wanted.c_str());

  uint32_t clamps = h.read(REG_CNT_CLAMPS);
  if (clamps != clamps_before + clamps_added)
    h.fail("%s: CNT_CLAMPS moved from %u to %u, expected %u more", what, clamps_before, clamps,
           clamps_added);
  expect_clamp_count(h, what);
}

}  // namespace

// Queue 1 commits host ranks 0x0000, 0x6000 and 0xC000 and queue 2 a head
// arrival at 0x2000 in consecutive cycles, all behind an empty window. Every
// beat unwraps against queue 1's head, so 0xC000 is 0xFFFF_C000 and is
// clamped LOW to 0xFFFF_E001 when it refills behind 0x6000. Then head
// arrivals alone at 0x0000, 0x7000, 0xE000 and 0x1000, where 0xE000 unwraps
// to 0xFFFF_E000 and is clamped LOW to 0xFFFF_F001 behind 0x7000.
JF_TEST(rv3_host_burst_backlog) {
  const char *what = "backlogged burst";
  hold_pops(h, what);
  uint32_t clamps = h.read(REG_CNT_CLAMPS);
  size_t   from   = h.model().insert_log.size();
  uint64_t first  = send_burst(h, {{1, 0x0000}, {1, 0x6000}, {1, 0xC000}, {2, 0x2000}}, what);
  commit_sent(h);
  h.run(8);
  expect_empty_for(h, 1, from, first + 3 + COMMIT_DELAY, what);
  expect_leaving(h, {{1, 0x0000}, {2, 0x2000}, {1, 0x6000}, {1, 0xE001}}, clamps, 1, what);

  what = "head arrivals";
  hold_pops(h, what);
  clamps = h.read(REG_CNT_CLAMPS);
  from   = h.model().insert_log.size();
  first  = send_burst(h, {{1, 0x0000}, {2, 0x7000}, {3, 0xE000}, {4, 0x1000}}, what);
  commit_sent(h);
  h.run(8);
  expect_empty_for(h, 1, from, first + 3 + COMMIT_DELAY, what);
  expect_leaving(h, {{3, 0xF001}, {1, 0x0000}, {4, 0x1000}, {2, 0x7000}}, clamps, 1, what);
}

// With the tree empty, queue 1 is accepted at 0x0000, queue 5 (QCAP 0) is
// refused at 0x9000 and queue 2 follows at 0x7000 in consecutive cycles. The
// refused beat is no reference, so queue 2 unwraps against queue 1 and
// enters unclamped.
JF_TEST(rv4_host_refused_beat) {
  const char *what = "refused beat";
  hold_pops(h, what);
  h.qwrite(5, REG_QCAP, 0);
  uint32_t clamps = h.read(REG_CNT_CLAMPS);
  uint32_t full   = h.read(REG_CNT_QFULL);
  size_t   from   = h.model().insert_log.size();
  uint64_t first  = send_burst(h, {{1, 0x0000}, {5, 0x9000}, {2, 0x7000}}, what);
  commit_sent(h);
  h.run(8);
  expect_empty_for(h, 1, from, first + 2 + COMMIT_DELAY, what);
  if (h.read(REG_CNT_QFULL) != full + 1) h.fail("%s: queue 5 was not refused QUEUE_FULL", what);
  expect_leaving(h, {{1, 0x0000}, {2, 0x7000}}, clamps, 0, what);
}

namespace {

struct LatePhase {
  const char           *name;
  std::vector<HostBeat> beats;
  std::vector<uint64_t> commits;
  std::vector<Leaving>  leaving;
  uint32_t              clamps;
};

// Queue 1 holds the only entry, key 0x0000, and one credit released for it
// lets its pop be decided in cycle p. The beats commit at p plus the offsets
// of the phase.
void last_pop_phase(Harness &h, const LatePhase &phase) {
  const char *what = phase.name;
  hold_pops(h, what);
  Latency latency = measure_latency(h, 0);
  h.send(1, 64, 0x0000);
  commit_sent(h);
  h.run(8);
  uint32_t clamps = h.read(REG_CNT_CLAMPS);
  h.dequeued.clear();

  uint64_t pop          = h.cycle + 40;
  uint64_t credit_cycle = pop - uint64_t(latency.release);
  uint64_t pops         = h.model().live_pops_total;
  std::vector<uint32_t> handles(phase.beats.size(), 0);
  std::vector<uint64_t> accepts(phase.beats.size(), 0);
  while (h.cycle < pop + 30) {
    if (h.cycle == credit_cycle) h.mac_return(1);
    for (size_t i = 0; i < phase.beats.size(); i++)
      if (h.cycle + COMMIT_DELAY == pop + phase.commits[i])
        handles[i] = h.send(phase.beats[i].queue, 64, phase.beats[i].rank);
    h.tick();
    for (size_t i = 0; i < phase.beats.size(); i++)
      if (h.enq_fired_now && handles[i] && handle_fired(h) == handles[i]) accepts[i] = h.cycle - 1;
  }

  if (h.model().live_pops_total != pops + 1 || h.model().last_pop_cycle != pop)
    h.fail("%s: the pop of queue 1 was decided in cycle %llu, planned %llu", what,
           (unsigned long long)h.model().last_pop_cycle, (unsigned long long)pop);
  for (size_t i = 0; i < phase.beats.size(); i++)
    if (accepts[i] + COMMIT_DELAY != pop + phase.commits[i])
      h.fail("%s: the beat of queue %u committed in cycle %llu, planned p + %llu = %llu", what,
             phase.beats[i].queue, (unsigned long long)(accepts[i] + COMMIT_DELAY),
             (unsigned long long)phase.commits[i], (unsigned long long)(pop + phase.commits[i]));
  expect_leaving(h, phase.leaving, clamps, phase.clamps, what);
}

}  // namespace

// Head arrivals behind the pop of the last entry (key 0x0000, decided in
// cycle p). Queue 2 commits 0x7FF0 in p + 1 against base 0. In p + 2 the
// window in force still holds the popped entry, so 0x8010 unwraps against
// base 0 to 0xFFFF_8010 and is clamped LOW to 0xFFFF_FFF1 behind 0x7FF0. From
// p + 3 the window is empty in force and queue 2, which has not yet entered,
// is the reference, so 0x8010 enters unclamped, and so does 0x1000 behind a
// backlogged beat of queue 2 at 0x9000 (0xFFFF_9000 against base 0, clamped
// LOW when it refills). The last two phases keep the head arrival that opens
// the tree as the reference after it is pushed, and take it when it met the
// pop of its queue's last descriptor, where head_pre is false.
JF_TEST(rv5_host_after_last_pop) {
  const std::vector<LatePhase> phases = {
      {"lag in p + 2",
       {{2, 0x7FF0}, {3, 0x8010}},
       {1, 2},
       {{1, 0x0000}, {3, 0xFFF1}, {2, 0x7FF0}},
       1},
      {"waiting head arrival in p + 3",
       {{2, 0x7FF0}, {3, 0x8010}},
       {1, 3},
       {{1, 0x0000}, {2, 0x7FF0}, {3, 0x8010}},
       0},
      {"waiting head arrival behind a backlogged beat",
       {{2, 0x7FF0}, {2, 0x9000}, {3, 0x1000}},
       {1, 2, 3},
       {{1, 0x0000}, {3, 0x1000}, {2, 0x7FF0}, {2, 0xFFF1}},
       1},
      {"opening head arrival pushed in p + 3",
       {{2, 0x0000}, {3, 0x7000}, {4, 0xE000}},
       {1, 3, 4},
       {{1, 0x0000}, {4, 0xF001}, {2, 0x0000}, {3, 0x7000}},
       1},
      {"head arrival meeting the last pop",
       {{1, 0x7000}, {2, 0xE000}},
       {0, 3},
       {{1, 0x0000}, {1, 0x7000}, {2, 0xE000}},
       0}};
  for (const LatePhase &phase : phases) last_pop_phase(h, phase);
}

}  // namespace jf
