// ============================================================================
// jf_regs_tb.cpp : unit testbench of the register block
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vjf_regs.h"
#include "jf_pifo_regs.h"
#include "jf_regs_model.h"
#include "verilated.h"

using namespace jf_regs_model;

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr int kMaxReported = 20;
constexpr int kHotQueues = 4;
constexpr int kRecentDrops = 3;
constexpr int kCommitDelay = 5;
constexpr uint64_t kResponseDelay = 4;
constexpr uint64_t kInitSlack = 16;
constexpr uint64_t kWrapCycles = 76000;
constexpr uint64_t kStallCycles = 10000;
constexpr uint32_t kPolicyFreezeDelay = 3;

// Commit status of a per-queue operation
constexpr uint32_t kQopOk = 0;
constexpr uint32_t kQopPending = 1;
constexpr uint32_t kQopRefused = 2;

// ============================================================================
// Random numbers
// ============================================================================

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull) {}

  uint64_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 7;
    state_ ^= state_ << 17;
    return state_;
  }

  uint32_t below(uint32_t limit) { return limit == 0 ? 0 : static_cast<uint32_t>(next() % limit); }
  uint32_t word() { return static_cast<uint32_t>(next() >> 16); }
  bool chance(uint32_t percent) { return below(100) < percent; }

 private:
  uint64_t state_;
};

// ============================================================================
// Transactions
// ============================================================================

struct Write {
  uint32_t id = 0;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strobes = 0xF;
  uint32_t aw_delay = 0;
  uint32_t w_delay = 0;
  bool fixed_timing = false;
  bool wait_reads = false;
  bool presenting = false;
  bool aw_valid = false;
  bool w_valid = false;
  bool aw_done = false;
  bool w_done = false;
  bool started = false;
  uint64_t start = 0;
  uint32_t expect_resp = 0;
  bool expect_op = false;
  bool op_seen = false;
  bool committed = false;
  uint64_t commit_cycle = 0;
  bool bvalid_seen = false;
  uint64_t bvalid_first = 0;
  bool credit_load = false;
  bool policy_refused = false;
};

struct Read {
  uint32_t id = 0;
  uint32_t addr = 0;
  uint32_t delay = 0;
  bool fixed_timing = false;
  bool wait_writes = false;
  bool presenting = false;
  bool ar_valid = false;
  bool accepted = false;
  uint64_t accept_cycle = 0;
  bool op_seen = false;
  bool committed = false;
  uint64_t commit_cycle = 0;
  uint32_t commit_data = 0;
  bool rvalid_seen = false;
  uint64_t rvalid_first = 0;
};

// Operation taken by the queue manager stand-in, committed in order
struct Operation {
  bool write;
  uint32_t owner;
  uint32_t field;
  uint32_t queue;
  uint32_t wdata;
  uint64_t commit_at;
};

// One credit-limit write and the load pulses seen for it
struct CreditCheck {
  bool active = false;
  uint64_t until = 0;
  uint32_t value = 0;
  int pulses = 0;
};

// Drop update of a recent cycle, for the forwarding statistics
struct RecentDrop {
  bool valid = false;
  uint64_t cycle = 0;
  uint32_t queue = 0;
};

struct Stats {
  uint64_t writes = 0;
  uint64_t reads = 0;
  uint64_t write_slverr = 0;
  uint64_t read_slverr = 0;
  uint64_t qsel_slverr = 0;
  uint64_t strobe_slverr = 0;
  uint64_t ro_writes = 0;
  uint64_t qop_writes = 0;
  uint64_t qop_reads = 0;
  uint64_t count_reads = 0;
  uint64_t count_reads_nonzero = 0;
  uint64_t policy_accepted = 0;
  uint64_t policy_refused = 0;
  uint64_t error_clears = 0;
  uint64_t error_reads_set = 0;
  uint64_t credit_loads = 0;
  uint64_t refused_commits = 0;
  uint64_t rechecks = 0;
  uint64_t drop_events = 0;
  uint64_t pop_events = 0;
  uint64_t same_queue_next = 0;
  uint64_t same_word_next = 0;
  uint64_t same_word_after_one = 0;
  uint64_t same_word_after_two = 0;
  uint64_t resets = 0;
  uint64_t first_cycle_checks = 0;
  uint64_t sweep_reads = 0;
  uint64_t wraps = 0;
  uint64_t concurrent_qsel = 0;
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), random_(seed) {
    dut_ = std::make_unique<Vjf_regs>(context_, "jf_regs");
    for (int index = 0; index < kHotQueues; ++index) hot_[index] = random_.below(kQueues);
    clear_inputs();
  }

  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }
  const Stats& stats() const { return stats_; }
  uint64_t cycle() const { return cycle_; }

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Reset with transactions in flight, then initialization with a read and a
  // write already waiting, which must transfer in the first ready cycle
  void reset_episode() {
    dut_->rst_n = 0;
    clear_inputs();
    dut_->eval();
    const uint32_t hold = 1 + random_.below(4);
    for (uint32_t index = 0; index < hold; ++index) tick();
    writes_.clear();
    reads_.clear();
    operations_.clear();
    credit_ = CreditCheck();
    late_credit_ = CreditCheck();
    freeze_until_ = 0;
    error_write_until_ = 0;
    init_seen_ = false;
    first_checked_ = false;
    for (RecentDrop& recent : recent_drops_) recent.valid = false;
    dut_->rst_n = 1;
    ++stats_.resets;
    reset_release_ = cycle_;
    model_.reset(cycle_);
    for (uint64_t& rise : init_rise_) rise = cycle_ + random_.below(kQueues + 64);
    events_on_ = false;

    Read status;
    status.addr = JF_PIFO_REG_STATUS;
    status.fixed_timing = true;
    push_read(status);
    Write select;
    select.addr = JF_PIFO_REG_QSEL;
    select.data = hot_[0];
    select.fixed_timing = true;
    push_write(select);

    const uint64_t deadline = cycle_ + kQueues + 2000;
    while (!init_seen_ && cycle_ < deadline) step();
    if (!init_seen_) fail("regs_init_done never rose");
    events_on_ = true;
  }

  // Reads the drop and pop count of every queue, which the sweep must have
  // cleared whatever the RAMs held before
  void scan_queues(uint32_t first, uint32_t count) {
    for (uint32_t offset = 0; offset < count && errors_ < kMaxReported; ++offset) {
      const uint32_t queue = (first + offset) % kQueues;
      Write select;
      select.addr = JF_PIFO_REG_QSEL;
      select.data = queue;
      select.wait_reads = true;
      queue_write(select);
      for (uint32_t addr : {JF_PIFO_REG_QDROPS, JF_PIFO_REG_QPOPS}) {
        Read read;
        read.addr = addr;
        read.wait_writes = true;
        queue_read(read);
        ++stats_.sweep_reads;
      }
    }
    finish_transactions();
  }

  // Reset values, read-back of every writable register, the drain handshake
  // around POLICY and the write-one-to-clear of ERROR
  void directed() {
    for (uint32_t addr = 0; addr <= JF_PIFO_REG_QSEL; addr += 4) {
      if (!is_global_reg(addr)) continue;
      Read read;
      read.addr = addr;
      queue_read(read);
    }
    finish_transactions();

    const uint32_t writable[] = {JF_PIFO_REG_CONTROL,   JF_PIFO_REG_QUEUE_COUNT,
                                 JF_PIFO_REG_CREDIT_LIMIT, JF_PIFO_REG_WFQ_SHIFT,
                                 JF_PIFO_REG_QSEL};
    for (uint32_t addr : writable) {
      Write write;
      write.addr = addr;
      write.data = random_.word();
      queue_write(write);
      Read read;
      read.addr = addr;
      read.wait_writes = true;
      queue_read(read);
    }
    restore_qsel();

    // Not drained: refused, ERROR.POLICY set and then cleared
    write_register(JF_PIFO_REG_CONTROL, 0);
    write_register(JF_PIFO_REG_POLICY, JF_PIFO_POLICY_WFQ);
    read_register(JF_PIFO_REG_ERROR);
    read_register(JF_PIFO_REG_POLICY);
    write_register(JF_PIFO_REG_ERROR, JF_PIFO_ERROR_POLICY);
    read_register(JF_PIFO_REG_ERROR);
    finish_transactions();

    // Drained: every legal policy is taken, the illegal ones are refused
    quiet_ = true;
    write_register(JF_PIFO_REG_CONTROL, JF_PIFO_CONTROL_DRAIN);
    finish_transactions();
    run(8);
    read_register(JF_PIFO_REG_STATUS);
    for (uint32_t value : {1u, 2u, 3u, 4u, 5u, 7u, 0u, 6u}) {
      write_register(JF_PIFO_REG_POLICY, value);
      read_register(JF_PIFO_REG_POLICY);
      read_register(JF_PIFO_REG_ERROR);
    }
    write_register(JF_PIFO_REG_ERROR, JF_PIFO_ERROR_POLICY | JF_PIFO_ERROR_ENABLE);
    write_register(JF_PIFO_REG_CONTROL, 0);
    write_register(JF_PIFO_REG_POLICY, JF_PIFO_POLICY_SP);
    read_register(JF_PIFO_REG_POLICY);
    write_register(JF_PIFO_REG_ERROR, JF_PIFO_ERROR_POLICY);
    finish_transactions();
    quiet_ = false;

    // Strobes, unmapped offsets and QSEL past the last queue
    Write partial;
    partial.addr = JF_PIFO_REG_WFQ_SHIFT;
    partial.data = 5;
    partial.strobes = 0x7;
    partial.wait_reads = true;
    queue_write(partial);
    read_register(JF_PIFO_REG_WFQ_SHIFT);
    write_register(0x030, 1);
    read_register(0x064);
    read_register(0x0A0);
    read_register(0x005);
    write_register(JF_PIFO_REG_QSEL, kQueues);
    read_register(JF_PIFO_REG_QCTRL);
    read_register(JF_PIFO_REG_QDROPS);
    write_register(JF_PIFO_REG_QCOST, 3);
    write_register(JF_PIFO_REG_QSEL, 0xFFFFFFFFu);
    read_register(JF_PIFO_REG_QPOPS);
    restore_qsel();
    finish_transactions();
  }

  // Random traffic on every port
  void random_phase(uint64_t cycles) {
    const uint64_t end = cycle_ + cycles;
    while (cycle_ < end && errors_ < kMaxReported) {
      if ((cycle_ & 511) == 0) {
        quiet_ = random_.chance(40);
        bready_percent_ = random_.chance(30) ? 100 : 20 + random_.below(70);
        rready_percent_ = random_.chance(30) ? 100 : 20 + random_.below(70);
        qop_ready_percent_ = random_.chance(20) ? 100 : 10 + random_.below(80);
      }
      if (writes_.size() < 2 && random_.chance(25)) push_write(random_write());
      if (reads_.size() < 2 && random_.chance(25)) push_read(random_read());
      step();
    }
  }

  // Flush totals of 65,535 on one queue in almost every cycle, so that its
  // drop count and CNT_FLUSHED wrap
  void wrap_phase() {
    wrap_queue_ = hot_[0];
    wrapping_ = true;
    const uint64_t before = model_.queue_drops[wrap_queue_].current();
    wrap_total_ = 0;
    const uint64_t end = cycle_ + kWrapCycles;
    while (cycle_ < end && errors_ < kMaxReported) {
      if (writes_.empty() && random_.chance(2)) {
        Write select;
        select.addr = JF_PIFO_REG_QSEL;
        select.data = random_.chance(80) ? wrap_queue_ : (wrap_queue_ ^ 1u);
        push_write(select);
      }
      if (reads_.size() < 2 && random_.chance(5)) {
        Read read;
        read.addr = random_.chance(50) ? JF_PIFO_REG_QDROPS : JF_PIFO_REG_CNT_FLUSHED;
        push_read(read);
      }
      step();
    }
    wrapping_ = false;
    if (before + wrap_total_ > 0xFFFFFFFFull) ++stats_.wraps;
    finish_transactions();
  }

  // Lets every queued transaction complete, failing when none completes for
  // a long time
  void finish_transactions() {
    last_progress_ = cycle_;
    while ((!writes_.empty() || !reads_.empty() || !pending_writes_.empty() ||
            !pending_reads_.empty()) &&
           errors_ < kMaxReported) {
      if (cycle_ > last_progress_ + kStallCycles) {
        fail("transactions did not complete");
        return;
      }
      feed();
      step();
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles; ++index) step();
  }

 private:
  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  void clear_inputs() {
    dut_->clk = 0;
    dut_->s_axil_awvalid = 0;
    dut_->s_axil_awaddr = 0;
    dut_->s_axil_awprot = 0;
    dut_->s_axil_wvalid = 0;
    dut_->s_axil_wdata = 0;
    dut_->s_axil_wstrb = 0;
    dut_->s_axil_bready = 0;
    dut_->s_axil_arvalid = 0;
    dut_->s_axil_araddr = 0;
    dut_->s_axil_arprot = 0;
    dut_->s_axil_rready = 0;
    dut_->qm_qop_ready = 0;
    dut_->qm_qop_commit = 0;
    dut_->qm_qop_commit_field = 0;
    dut_->qm_qop_commit_status = 0;
    dut_->qm_qop_rdata = 0;
    dut_->qm_drop_valid = 0;
    dut_->qm_drop_queue = 0;
    dut_->qm_drop_amount = 0;
    dut_->qm_status_valid = 0;
    dut_->qm_status_code = 0;
    dut_->qm_free_count = kDescriptors / 2;
    dut_->qm_idle = 1;
    dut_->qm_init_done = 0;
    dut_->aft_pop_valid = 0;
    dut_->aft_pop_queue = 0;
    dut_->aft_stale_valid = 0;
    dut_->aft_clamp_valid = 0;
    dut_->aft_idle = 1;
    dut_->aft_init_done = 0;
    dut_->rank_init_done = 0;
    dut_->rcl_free_count = kDescriptors / 2;
    dut_->rcl_idle = 1;
    dut_->rcl_init_done = 0;
    dut_->deq_idle = 1;
    dut_->deq_balance = JF_PIFO_RESET_CREDIT_BAL;
    dut_->tree_count = 0;
    dut_->tree_empty = 1;
    dut_->tree_first_valid = 0;
    dut_->tree_first_key = 0;
  }

  void write_register(uint32_t addr, uint32_t data) {
    Write write;
    write.addr = addr;
    write.data = data;
    write.wait_reads = true;
    queue_write(write);
  }

  void read_register(uint32_t addr) {
    Read read;
    read.addr = addr;
    read.wait_writes = true;
    queue_read(read);
  }

  void restore_qsel() { write_register(JF_PIFO_REG_QSEL, hot_[random_.below(kHotQueues)]); }

  // Directed transactions go through a list that is fed in order
  void queue_write(const Write& write) {
    pending_writes_.push_back(write);
    pending_order_.push_back(true);
  }

  void queue_read(const Read& read) {
    pending_reads_.push_back(read);
    pending_order_.push_back(false);
  }

  void feed() {
    while (!pending_order_.empty()) {
      if (pending_order_.front()) {
        if (writes_.size() >= 2) return;
        if (pending_writes_.front().wait_reads && !reads_.empty()) return;
        push_write(pending_writes_.front());
        pending_writes_.pop_front();
      } else {
        if (reads_.size() >= 2) return;
        if (pending_reads_.front().wait_writes && !writes_.empty()) return;
        push_read(pending_reads_.front());
        pending_reads_.pop_front();
      }
      pending_order_.pop_front();
    }
  }

  void push_write(Write write) {
    write.id = ++next_id_;
    if (!write.fixed_timing && random_.chance(60)) {
      write.aw_delay = random_.chance(40) ? 0 : random_.below(5);
      write.w_delay = random_.chance(40) ? 0 : random_.below(5);
    }
    if (write.addr == JF_PIFO_REG_POLICY) {
      write.aw_delay += kPolicyFreezeDelay;
      write.w_delay += kPolicyFreezeDelay;
    }
    writes_.push_back(write);
  }

  void push_read(Read read) {
    read.id = ++next_id_;
    if (!read.fixed_timing && random_.chance(60)) read.delay = random_.below(5);
    reads_.push_back(read);
  }

  uint32_t pick_queue(uint32_t last) {
    const uint32_t draw = random_.below(100);
    if (draw < 30) return last;
    if (draw < 45) return last ^ 1u;
    if (draw < 75) return hot_[random_.below(kHotQueues)];
    return random_.below(kQueues);
  }

  uint32_t pick_qsel() {
    const uint32_t draw = random_.below(100);
    if (draw < 70) return hot_[random_.below(kHotQueues)];
    if (draw < 90) return random_.below(kQueues);
    if (draw < 95) return kQueues + random_.below(16);
    return random_.word() | 0x80000000u;
  }

  uint32_t pick_unmapped() {
    for (;;) {
      const uint32_t addr = random_.below(1u << 12);
      if (!is_mapped(addr)) return addr;
    }
  }

  Write random_write() {
    static const uint32_t read_only[] = {
        JF_PIFO_REG_ID,           JF_PIFO_REG_STATUS,      JF_PIFO_REG_CREDIT_BAL,
        JF_PIFO_REG_WINDOW_BASE,  JF_PIFO_REG_FREE_COUNT,  JF_PIFO_REG_TREE_COUNT,
        JF_PIFO_REG_CNT_ACCEPTED, JF_PIFO_REG_CNT_POPS,    JF_PIFO_REG_CNT_FLUSHED,
        JF_PIFO_REG_QDEPTH,       JF_PIFO_REG_QDROPS,      JF_PIFO_REG_QPOPS};
    Write write;
    write.data = random_.word();
    const uint32_t draw = random_.below(100);
    if (draw < 20) {
      write.addr = JF_PIFO_REG_QSEL;
      write.data = pick_qsel();
    } else if (draw < 28) {
      write.addr = JF_PIFO_REG_CONTROL;
      if (random_.chance(70)) write.data &= JF_PIFO_CONTROL_DRAIN;
    } else if (draw < 36) {
      write.addr = JF_PIFO_REG_POLICY;
      if (random_.chance(80)) write.data = random_.below(5);
    } else if (draw < 41) {
      write.addr = JF_PIFO_REG_QUEUE_COUNT;
      if (random_.chance(50)) write.data = random_.below(2 * kQueues + 2);
    } else if (draw < 46) {
      write.addr = JF_PIFO_REG_CREDIT_LIMIT;
    } else if (draw < 50) {
      write.addr = JF_PIFO_REG_WFQ_SHIFT;
    } else if (draw < 58) {
      write.addr = JF_PIFO_REG_ERROR;
      write.data &= 3u;
    } else if (draw < 80) {
      write.addr = JF_PIFO_REG_QCTRL + 4 * random_.below(4);
      if (write.addr == JF_PIFO_REG_QCTRL && random_.chance(60)) write.data |= JF_PIFO_QCTRL_ENABLE;
    } else if (draw < 88) {
      write.addr = read_only[random_.below(sizeof read_only / sizeof read_only[0])];
    } else if (draw < 94) {
      write.addr = pick_unmapped();
    } else {
      write.addr = random_.chance(50) ? JF_PIFO_REG_QCOST : 4 * random_.below(41);
      write.strobes = random_.below(15);
    }
    return write;
  }

  Read random_read() {
    Read read;
    const uint32_t draw = random_.below(100);
    if (draw < 30) {
      do {
        read.addr = 4 * random_.below(33);
      } while (!is_global_reg(read.addr));
    } else if (draw < 45) {
      read.addr = JF_PIFO_REG_CNT_ACCEPTED + 4 * random_.below(kCounters);
    } else if (draw < 70) {
      read.addr = random_.chance(50) ? JF_PIFO_REG_QDROPS : JF_PIFO_REG_QPOPS;
    } else if (draw < 92) {
      read.addr = JF_PIFO_REG_QCTRL + 4 * random_.below(5);
    } else {
      read.addr = pick_unmapped();
    }
    return read;
  }

  // ==========================================================================
  // Cycle
  // ==========================================================================

  struct Outputs {
    bool awready, wready, bvalid, arready, rvalid;
    uint32_t bresp, rdata, rresp;
    bool init_done, sp_mode, drain, credit_load;
    uint32_t policy, queue_count, wfq_shift, credit_limit;
    bool qop_valid, qop_write;
    uint32_t qop_field, qop_queue, qop_wdata;
  };

  Outputs sample() const {
    Outputs out;
    out.awready = dut_->s_axil_awready;
    out.wready = dut_->s_axil_wready;
    out.bvalid = dut_->s_axil_bvalid;
    out.bresp = dut_->s_axil_bresp;
    out.arready = dut_->s_axil_arready;
    out.rvalid = dut_->s_axil_rvalid;
    out.rdata = dut_->s_axil_rdata;
    out.rresp = dut_->s_axil_rresp;
    out.init_done = dut_->regs_init_done;
    out.sp_mode = dut_->regs_sp_mode;
    out.drain = dut_->regs_drain;
    out.credit_load = dut_->regs_credit_load;
    out.policy = dut_->regs_policy;
    out.queue_count = dut_->regs_queue_count;
    out.wfq_shift = dut_->regs_wfq_shift;
    out.credit_limit = dut_->regs_credit_limit;
    out.qop_valid = dut_->regs_qop_valid;
    out.qop_write = dut_->regs_qop_write;
    out.qop_field = dut_->regs_qop_field;
    out.qop_queue = dut_->regs_qop_queue;
    out.qop_wdata = dut_->regs_qop_wdata;
    return out;
  }

  void step() {
    const Outputs out = sample();
    check_ports(out);
    drive_master();
    drive_queue_manager();
    drive_events();
    drive_status(out);
    transfers(out);
    if ((cycle_ & 1023) == 0) model_.prune(cycle_);
    tick();
  }

  // Inputs settle before the edge, so the checker samples this cycle's values
  void tick() {
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    ++cycle_;
    if (context_->gotError() && !assertion_reported_) {
      assertion_reported_ = true;
      fail("assertion failed in the bound checker");
    }
  }

  void fail(const std::string& text) {
    if (errors_ < kMaxReported) {
      std::printf("error at cycle %" PRIu64 ": %s\n", cycle_, text.c_str());
    }
    ++errors_;
  }

  // ==========================================================================
  // Port checks
  // ==========================================================================

  void check_ports(const Outputs& out) {
    if (!out.init_done) {
      if (init_seen_) fail("regs_init_done fell");
      return;
    }
    if (!init_seen_) {
      uint64_t inputs_high = 0;
      for (uint64_t rise : init_rise_) inputs_high = std::max(inputs_high, rise);
      if (cycle_ <= inputs_high) fail("regs_init_done rose before every unit finished");
      const uint64_t limit = std::max(inputs_high + 1, reset_release_ + kQueues) + kInitSlack;
      if (cycle_ > limit) fail("regs_init_done rose late");
      init_seen_ = true;
      init_cycle_ = cycle_;
      model_.init_done.set(cycle_, 1);
    }

    const uint64_t now = cycle_;
    if (!model_.policy.held(now, now, out.policy)) fail("regs_policy");
    if (out.sp_mode != (out.policy == JF_PIFO_POLICY_SP)) fail("regs_sp_mode");
    if (!model_.queue_count.held(now, now, out.queue_count)) fail("regs_queue_count");
    if (!model_.drain.held(now, now, out.drain)) fail("regs_drain");
    if (!model_.wfq_shift.held(now, now, out.wfq_shift)) fail("regs_wfq_shift");
    if (!model_.credit_limit.held(now, now, out.credit_limit)) fail("regs_credit_limit");

    // Exactly one load pulse per CREDIT_LIMIT write, with the new limit
    if (late_credit_.active && now > late_credit_.until) {
      if (late_credit_.pulses != 1) fail("CREDIT_LIMIT write without exactly one load pulse");
      late_credit_.active = false;
    }
    if (out.credit_load) {
      CreditCheck* check = nullptr;
      if (credit_.active) check = &credit_;
      else if (late_credit_.active) check = &late_credit_;
      if (check == nullptr) {
        fail("regs_credit_load without a CREDIT_LIMIT write");
      } else {
        ++check->pulses;
        if (out.credit_limit != check->value) fail("regs_credit_limit wrong in the load cycle");
      }
    }

    if (out.bvalid && !writes_.empty() && !writes_.front().bvalid_seen) {
      writes_.front().bvalid_seen = true;
      writes_.front().bvalid_first = now;
    }
    if (out.rvalid && !reads_.empty() && !reads_.front().rvalid_seen) {
      reads_.front().rvalid_seen = true;
      reads_.front().rvalid_first = now;
    }
  }

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================

  Write* presenting_write() {
    if (writes_.empty()) return nullptr;
    if (!writes_[0].started) return &writes_[0];
    if (writes_.size() > 1) return &writes_[1];
    return nullptr;
  }

  Read* presenting_read() {
    if (reads_.empty()) return nullptr;
    if (!reads_[0].accepted) return &reads_[0];
    if (reads_.size() > 1) return &reads_[1];
    return nullptr;
  }

  void drive_master() {
    Write* write = presenting_write();
    if (write != nullptr) {
      write->presenting = true;
      if (!write->aw_done && !write->aw_valid) {
        if (write->aw_delay == 0) write->aw_valid = true;
        else --write->aw_delay;
      }
      if (!write->w_done && !write->w_valid) {
        if (write->w_delay == 0) write->w_valid = true;
        else --write->w_delay;
      }
    }
    dut_->s_axil_awvalid = write != nullptr && write->aw_valid;
    dut_->s_axil_awaddr = write != nullptr && write->aw_valid ? write->addr : random_.below(4096);
    if (!dut_->s_axil_awvalid) dut_->s_axil_awprot = random_.below(8);
    dut_->s_axil_wvalid = write != nullptr && write->w_valid;
    dut_->s_axil_wdata = write != nullptr && write->w_valid ? write->data : random_.word();
    dut_->s_axil_wstrb = write != nullptr && write->w_valid ? write->strobes : random_.below(16);
    dut_->s_axil_bready = random_.chance(bready_percent_);

    Read* read = presenting_read();
    if (read != nullptr) {
      read->presenting = true;
      if (!read->ar_valid) {
        if (read->delay == 0) read->ar_valid = true;
        else --read->delay;
      }
    }
    dut_->s_axil_arvalid = read != nullptr && read->ar_valid;
    dut_->s_axil_araddr = read != nullptr && read->ar_valid ? read->addr : random_.below(4096);
    if (!dut_->s_axil_arvalid) dut_->s_axil_arprot = random_.below(8);
    dut_->s_axil_rready = random_.chance(rready_percent_);
  }

  // ==========================================================================
  // Queue manager stand-in
  // ==========================================================================

  void drive_queue_manager() {
    dut_->qm_qop_ready = random_.chance(qop_ready_percent_);
    dut_->qm_qop_commit = 0;
    dut_->qm_qop_commit_field = random_.below(8);
    dut_->qm_qop_commit_status = random_.below(3);
    dut_->qm_qop_rdata = random_.word();
    dut_->qm_drop_valid = 0;
    dut_->qm_drop_queue = random_.below(kQueues);
    dut_->qm_drop_amount = random_.below(65536);
    dut_->qm_status_valid = 0;
    dut_->qm_status_code = random_.below(8);

    // The commit slot holds a register operation, a recheck or a beat
    if (!operations_.empty() && operations_.front().commit_at <= cycle_) {
      const Operation operation = operations_.front();
      operations_.pop_front();
      uint32_t status = kQopOk;
      if (operation.write && operation.field == kFieldCtrl &&
          (operation.wdata & JF_PIFO_QCTRL_ENABLE)) {
        const uint32_t draw = random_.below(100);
        if (draw < 30) status = kQopRefused;
        else if (draw < 50) status = kQopPending;
      }
      const uint32_t data = random_.word();
      dut_->qm_qop_commit = 1;
      dut_->qm_qop_commit_field = operation.field;
      dut_->qm_qop_commit_status = status;
      dut_->qm_qop_rdata = data;
      if (status == kQopRefused) refused();
      commit(operation, data);
      return;
    }
    if (!events_on_) return;

    if (wrapping_ ? random_.chance(99) : random_.chance(12)) {
      uint32_t status = random_.below(3);
      if (status == kQopRefused && error_write_near()) status = kQopOk;
      uint32_t queue = wrapping_ ? (random_.chance(97) ? wrap_queue_ : (wrap_queue_ ^ 1u))
                                 : pick_queue(last_drop_queue_);
      uint32_t amount = 0xFFFF;
      if (!wrapping_) {
        const uint32_t draw = random_.below(100);
        amount = draw < 70 ? 1 + random_.below(64) : (draw < 95 ? 1 + random_.below(65535) : 0xFFFF);
      }
      dut_->qm_qop_commit = 1;
      dut_->qm_qop_commit_field = kFieldRecheck;
      dut_->qm_qop_commit_status = status;
      if (status == kQopRefused) refused();
      drop(queue, amount, true);
      if (wrapping_ && queue == wrap_queue_) wrap_total_ += amount;
      ++stats_.rechecks;
      return;
    }
    if (random_.chance(70)) {
      static const uint32_t codes[] = {JF_PIFO_ST_ACCEPT,     JF_PIFO_ST_ACCEPT,
                                       JF_PIFO_ST_QUEUE_FULL, JF_PIFO_ST_STORE_FULL,
                                       JF_PIFO_ST_BAD_QUEUE,  JF_PIFO_ST_DISABLED};
      const uint32_t code = codes[random_.below(6)];
      dut_->qm_status_valid = 1;
      dut_->qm_status_code = code;
      model_.count(static_cast<Counter>(kCntAccepted + code), cycle_, 1);
      const bool dropped =
          code != JF_PIFO_ST_ACCEPT && (code != JF_PIFO_ST_BAD_QUEUE || random_.chance(50));
      if (dropped) drop(pick_queue(last_drop_queue_), 1, false);
    }
  }

  // A write of this register is presented or in service
  bool presented(uint32_t addr) const {
    for (const Write& write : writes_) {
      if (write.presenting && write.addr == addr) return true;
    }
    return false;
  }

  // Keeps refused rechecks away from a clear of ERROR, whose order would be free
  bool error_write_near() const {
    return cycle_ <= error_write_until_ || presented(JF_PIFO_REG_ERROR);
  }

  void refused() {
    ++stats_.refused_commits;
    if (!model_.error_enable.set(cycle_ + 1, 1)) fail("testbench: ERROR.ENABLE set in a clear");
  }

  void drop(uint32_t queue, uint32_t amount, bool flush) {
    dut_->qm_drop_valid = 1;
    dut_->qm_drop_queue = queue;
    dut_->qm_drop_amount = amount;
    model_.count_queue(model_.queue_drops, queue, cycle_, amount);
    if (flush) model_.count(kCntFlushed, cycle_, amount);
    note_same_word(queue);
    last_drop_queue_ = queue;
    ++stats_.drop_events;
  }

  // Counts drop updates that meet an update of the same table word in flight,
  // one, two and three cycles ahead
  void note_same_word(uint32_t queue) {
    for (const RecentDrop& recent : recent_drops_) {
      if (!recent.valid || (recent.queue >> 1) != (queue >> 1)) continue;
      const uint64_t distance = cycle_ - recent.cycle;
      if (distance == 1) {
        ++stats_.same_word_next;
        if (recent.queue == queue) ++stats_.same_queue_next;
      }
      if (distance == 2) ++stats_.same_word_after_one;
      if (distance == 3) ++stats_.same_word_after_two;
    }
    for (int index = kRecentDrops - 1; index > 0; --index) {
      recent_drops_[index] = recent_drops_[index - 1];
    }
    recent_drops_[0] = RecentDrop{true, cycle_, queue};
  }

  void commit(const Operation& operation, uint32_t data) {
    if (operation.write) {
      if (writes_.empty() || writes_.front().id != operation.owner) {
        fail("commit for a write no longer in service");
        return;
      }
      writes_.front().committed = true;
      writes_.front().commit_cycle = cycle_;
    } else {
      if (reads_.empty() || reads_.front().id != operation.owner) {
        fail("commit for a read no longer in service");
        return;
      }
      reads_.front().committed = true;
      reads_.front().commit_cycle = cycle_;
      reads_.front().commit_data = data;
    }
  }

  // ==========================================================================
  // Other event inputs
  // ==========================================================================

  void drive_events() {
    dut_->aft_pop_valid = 0;
    dut_->aft_pop_queue = random_.below(kQueues);
    dut_->aft_stale_valid = 0;
    dut_->aft_clamp_valid = 0;
    if (!events_on_) return;
    if (random_.chance(60)) {
      const uint32_t queue = pick_queue(last_pop_queue_);
      dut_->aft_pop_valid = 1;
      dut_->aft_pop_queue = queue;
      model_.count_queue(model_.queue_pops, queue, cycle_, 1);
      model_.count(kCntPops, cycle_, 1);
      last_pop_queue_ = queue;
      ++stats_.pop_events;
    }
    if (random_.chance(20)) {
      dut_->aft_stale_valid = 1;
      model_.count(kCntStale, cycle_, 1);
    }
    if (random_.chance(20)) {
      dut_->aft_clamp_valid = 1;
      model_.count(kCntClamps, cycle_, 1);
    }
  }

  void drive_status(const Outputs& out) {
    const uint64_t now = cycle_;
    const bool frozen = now <= freeze_until_ || presented(JF_PIFO_REG_POLICY);
    if (!frozen) {
      if (quiet_) {
        const bool blip = random_.chance(2);
        dut_->qm_idle = !blip || random_.chance(50);
        dut_->aft_idle = !blip || random_.chance(50);
        dut_->tree_empty = !blip || random_.chance(50);
        dut_->deq_idle = !blip || random_.chance(50);
        dut_->rcl_idle = !blip || random_.chance(50);
      } else if (random_.chance(20)) {
        dut_->qm_idle = random_.chance(60);
        dut_->aft_idle = random_.chance(60);
        dut_->tree_empty = random_.chance(60);
        dut_->deq_idle = random_.chance(60);
        dut_->rcl_idle = random_.chance(60);
      }
    }
    if (random_.chance(10)) {
      dut_->qm_free_count = random_.below(kDescriptors + 1);
      dut_->rcl_free_count = random_.below(kDescriptors + 1 - dut_->qm_free_count);
    }
    if (random_.chance(10)) dut_->tree_count = random_.below(1u << 16);
    if (random_.chance(10)) dut_->deq_balance = random_.below(1u << 20);
    if (random_.chance(10)) {
      const uint64_t entry = (static_cast<uint64_t>(random_.word()) << 32) | random_.word();
      dut_->tree_first_valid = random_.chance(80);
      dut_->tree_first_key = static_cast<uint32_t>(entry >> kEntryKeyLsb) & 0xFFFFu;
    }
    for (int unit = 0; unit < 4; ++unit) {
      const bool high = now >= init_rise_[unit];
      if (unit == 0) dut_->qm_init_done = high;
      if (unit == 1) dut_->aft_init_done = high;
      if (unit == 2) dut_->rank_init_done = high;
      if (unit == 3) dut_->rcl_init_done = high;
    }

    // Values as the register block samples them, held from the next cycle
    const bool idle = dut_->qm_idle && dut_->aft_idle && dut_->tree_empty && dut_->deq_idle &&
                      dut_->rcl_idle;
    model_.drained.set(now + 1, out.drain && idle);
    model_.free_count.set(now + 1, dut_->qm_free_count + dut_->rcl_free_count);
    model_.tree_count.set(now + 1, dut_->tree_count);
    model_.credit_bal.set(now + 1, dut_->deq_balance);
    const uint32_t key = dut_->tree_first_key;
    model_.window_base.set(now + 1, dut_->tree_first_valid ? (JF_PIFO_WINDOW_VALID | key) : 0);
  }

  // ==========================================================================
  // Transfers of this cycle
  // ==========================================================================

  void transfers(const Outputs& out) {
    const uint64_t now = cycle_;
    const bool aw_fire = dut_->s_axil_awvalid && out.awready;
    const bool w_fire = dut_->s_axil_wvalid && out.wready;
    const bool b_fire = out.bvalid && dut_->s_axil_bready;
    const bool ar_fire = dut_->s_axil_arvalid && out.arready;
    const bool r_fire = out.rvalid && dut_->s_axil_rready;
    const bool qop_fire = out.qop_valid && dut_->qm_qop_ready;

    // First transfer after initialization
    if (init_seen_ && !first_checked_ && now == init_cycle_ + 1) {
      first_checked_ = true;
      if (aw_fire && w_fire && ar_fire) ++stats_.first_cycle_checks;
      else fail("waiting transfers not taken in the first cycle after initialization");
    }

    if (qop_fire) take_operation(out);

    Write* write = presenting_write();
    if (aw_fire || w_fire) {
      if (write == nullptr) {
        fail("write channel transfer without a presented write");
      } else {
        if (aw_fire) {
          write->aw_done = true;
          write->aw_valid = false;
        }
        if (w_fire) {
          write->w_done = true;
          write->w_valid = false;
        }
        if (write->aw_done && write->w_done) start_write(*write, now);
      }
    }
    if (b_fire) finish_write(out, now);

    Read* read = presenting_read();
    if (ar_fire) {
      if (read == nullptr) {
        fail("read address transfer without a presented read");
      } else {
        read->accepted = true;
        read->ar_valid = false;
        read->accept_cycle = now;
      }
    }
    if (r_fire) finish_read(out, now);
  }

  void start_write(Write& write, uint64_t now) {
    if (!writes_.empty() && &write != &writes_.front()) {
      fail("second write taken before the first was answered");
    }
    write.started = true;
    write.start = now;
    write.expect_resp =
        model_.write(write.addr, write.data, write.strobes, now, &write.policy_refused);
    write.expect_op = write.expect_resp == JF_PIFO_RESP_OKAY && is_qop_writable(write.addr);
    if (write.expect_resp == JF_PIFO_RESP_OKAY && write.addr == JF_PIFO_REG_CREDIT_LIMIT) {
      write.credit_load = true;
      credit_.active = true;
      credit_.value = write.data & JF_PIFO_CREDIT_MASK;
      credit_.pulses = 0;
    }
  }

  void finish_write(const Outputs& out, uint64_t now) {
    if (writes_.empty() || !writes_.front().started) {
      fail("write response without a write in service");
      return;
    }
    Write& write = writes_.front();
    ++stats_.writes;
    if (out.bresp != write.expect_resp) {
      char text[96];
      std::snprintf(text, sizeof text, "write 0x%03x data 0x%08x strobes %x answered %u", write.addr,
                    write.data, write.strobes, out.bresp);
      fail(text);
    }
    if (write.expect_resp == JF_PIFO_RESP_SLVERR) {
      ++stats_.write_slverr;
      if (write.strobes != 0xF) ++stats_.strobe_slverr;
      else if (is_queue_reg(write.addr) && is_mapped(write.addr)) ++stats_.qsel_slverr;
    } else if (is_mapped(write.addr) && !is_global_writable(write.addr) &&
               !is_qop_writable(write.addr)) {
      ++stats_.ro_writes;
    }
    if (write.expect_op) {
      ++stats_.qop_writes;
      if (!write.op_seen || !write.committed) fail("per-queue write answered before its commit");
      else if (write.bvalid_first <= write.commit_cycle) fail("write response before the commit");
      else if (write.bvalid_first > write.commit_cycle + kResponseDelay) fail("write response late");
    } else if (write.op_seen) {
      fail("write issued an unexpected per-queue operation");
    }
    if (write.addr == JF_PIFO_REG_POLICY && write.expect_resp == JF_PIFO_RESP_OKAY) {
      if (model_.drained.values(write.start, now).size() != 1) {
        fail("testbench: DRAINED changed during a POLICY write");
      }
      if (write.policy_refused) ++stats_.policy_refused;
      else ++stats_.policy_accepted;
      freeze_until_ = now + 2;
    }
    if (write.addr == JF_PIFO_REG_ERROR) {
      error_write_until_ = now + 2;
      if (write.expect_resp == JF_PIFO_RESP_OKAY && (write.data & 3u) != 0) ++stats_.error_clears;
    }
    if (write.credit_load) {
      ++stats_.credit_loads;
      late_credit_ = credit_;
      late_credit_.until = now + 1;
      credit_.active = false;
    }
    model_.write_done(now);
    writes_.pop_front();
    last_progress_ = now;
  }

  void take_operation(const Outputs& out) {
    Operation operation;
    operation.write = out.qop_write;
    operation.field = out.qop_field;
    operation.queue = out.qop_queue;
    operation.wdata = out.qop_wdata;
    const uint64_t earliest = cycle_ + kCommitDelay + random_.below(4);
    operation.commit_at =
        operations_.empty() ? earliest : std::max(earliest, operations_.back().commit_at + 1);

    if (operation.write) {
      if (writes_.empty() || !writes_.front().started || !writes_.front().expect_op ||
          writes_.front().op_seen) {
        fail("per-queue write operation without a write expecting it");
        return;
      }
      Write& write = writes_.front();
      write.op_seen = true;
      operation.owner = write.id;
      const uint32_t queue = model_.qsel.current();
      if (operation.field != qop_field(write.addr) || operation.queue != queue ||
          operation.wdata != write.data) {
        fail("per-queue write operation does not match the access");
      }
    } else {
      if (reads_.empty() || !reads_.front().accepted || !is_qop_reg(reads_.front().addr) ||
          reads_.front().op_seen) {
        fail("per-queue read operation without a read expecting it");
        return;
      }
      Read& read = reads_.front();
      read.op_seen = true;
      operation.owner = read.id;
      bool selected = false;
      for (uint32_t queue : model_.selected(read.accept_cycle, cycle_)) {
        if (queue < kQueues && queue == operation.queue) selected = true;
      }
      if (operation.field != qop_field(read.addr) || !selected || operation.wdata != 0) {
        fail("per-queue read operation does not match the access");
      }
    }
    operations_.push_back(operation);
  }

  void finish_read(const Outputs& out, uint64_t now) {
    if (reads_.empty() || !reads_.front().accepted) {
      fail("read response without a read in service");
      return;
    }
    Read& read = reads_.front();
    ++stats_.reads;
    const uint64_t first = read.accept_cycle;
    char text[160];
    std::string why;

    if (!is_mapped(read.addr)) {
      if (out.rresp != JF_PIFO_RESP_SLVERR || out.rdata != 0) why = "unmapped read not SLVERR";
      else ++stats_.read_slverr;
    } else if (is_global_reg(read.addr)) {
      if (out.rresp != JF_PIFO_RESP_OKAY) why = "global read not OKAY";
      else why = model_.check_global(read.addr, first, now, out.rdata);
      if (why.empty() && read.addr == JF_PIFO_REG_ERROR && out.rdata != 0) ++stats_.error_reads_set;
    } else {
      bool any_bad = false;
      bool any_good = false;
      std::vector<uint32_t> queues = model_.selected(first, now);
      if (queues.size() > 1) ++stats_.concurrent_qsel;
      for (uint32_t queue : queues) {
        if (queue < kQueues) any_good = true;
        else any_bad = true;
      }
      if (out.rresp == JF_PIFO_RESP_SLVERR) {
        if (!any_bad || out.rdata != 0 || read.op_seen) why = "per-queue read SLVERR";
        else {
          ++stats_.read_slverr;
          ++stats_.qsel_slverr;
        }
      } else if (out.rresp != JF_PIFO_RESP_OKAY || !any_good) {
        why = "per-queue read not SLVERR";
      } else if (is_qop_reg(read.addr)) {
        ++stats_.qop_reads;
        if (!read.op_seen || !read.committed) why = "per-queue read answered without its commit";
        else if (read.rvalid_first <= read.commit_cycle) why = "read data before the commit";
        else if (read.rvalid_first > read.commit_cycle + kResponseDelay) why = "read data late";
        else if (out.rdata != read.commit_data) why = "read data is not the committed value";
      } else {
        ++stats_.count_reads;
        std::vector<History>& table =
            read.addr == JF_PIFO_REG_QDROPS ? model_.queue_drops : model_.queue_pops;
        bool held = false;
        for (uint32_t queue : queues) {
          if (queue < kQueues && table[queue].held(first, now, out.rdata)) held = true;
        }
        if (!held) why = "per-queue count never held";
        else if (out.rdata != 0) ++stats_.count_reads_nonzero;
      }
    }
    if (!why.empty()) {
      std::snprintf(text, sizeof text, "read 0x%03x requested at %" PRIu64 " returned 0x%08x %u: %s",
                    read.addr, first, out.rdata, out.rresp, why.c_str());
      fail(text);
    }
    reads_.pop_front();
    last_progress_ = now;
  }

  // ==========================================================================
  // State
  // ==========================================================================

  VerilatedContext* context_;
  std::unique_ptr<Vjf_regs> dut_;
  Random random_;
  Model model_;
  Stats stats_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  int errors_ = 0;
  bool assertion_reported_ = false;

  std::deque<Write> writes_;
  std::deque<Read> reads_;
  std::deque<Write> pending_writes_;
  std::deque<Read> pending_reads_;
  std::deque<bool> pending_order_;
  std::deque<Operation> operations_;
  uint32_t next_id_ = 0;
  CreditCheck credit_;
  CreditCheck late_credit_;

  uint32_t bready_percent_ = 70;
  uint32_t rready_percent_ = 70;
  uint32_t qop_ready_percent_ = 70;
  bool quiet_ = false;
  uint64_t freeze_until_ = 0;
  uint64_t error_write_until_ = 0;

  bool events_on_ = false;
  bool wrapping_ = false;
  uint32_t wrap_queue_ = 0;
  uint64_t wrap_total_ = 0;
  uint32_t hot_[kHotQueues] = {};
  uint32_t last_drop_queue_ = 0;
  uint32_t last_pop_queue_ = 0;
  RecentDrop recent_drops_[kRecentDrops] = {};

  uint64_t reset_release_ = 0;
  uint64_t init_rise_[4] = {};
  bool init_seen_ = false;
  uint64_t init_cycle_ = 0;
  bool first_checked_ = false;
};

// ============================================================================
// Verdict
// ============================================================================

struct Minimum {
  const char* name;
  uint64_t value;
  uint64_t floor;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t random_cycles = 200000;
  int episodes = 3;
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "--seed=", 7) == 0) seed = std::strtoull(argv[index] + 7, nullptr, 0);
    if (std::strncmp(argv[index], "--cycles=", 9) == 0) random_cycles = std::strtoull(argv[index] + 9, nullptr, 0);
    if (std::strncmp(argv[index], "--episodes=", 11) == 0) episodes = std::atoi(argv[index] + 11);
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  context->fatalOnError(false);

  Bench bench(context.get(), seed);
  std::printf("jf_regs unit test: %u queues, seed %" PRIu64 ", %d episodes of %" PRIu64
              " random cycles\n",
              kQueues, seed, episodes, random_cycles);

  for (int episode = 0; episode < episodes && bench.errors() == 0; ++episode) {
    bench.reset_episode();
    if (episode == 0) bench.scan_queues(0, kQueues);
    else bench.scan_queues(static_cast<uint32_t>(seed * 977 + episode), 64);
    bench.directed();
    bench.random_phase(random_cycles);
    if (episode == 1) bench.wrap_phase();
    if (episode + 1 == episodes) {
      bench.finish_transactions();
      bench.run(16);
    } else {
      bench.random_phase(1000 + seed % 997);
    }
  }

  const Stats& stats = bench.stats();
  const Minimum minimums[] = {
      {"writes", stats.writes, 1000},
      {"reads", stats.reads, 1000},
      {"write SLVERR", stats.write_slverr, 20},
      {"read SLVERR", stats.read_slverr, 20},
      {"QSEL SLVERR", stats.qsel_slverr, 10},
      {"strobe SLVERR", stats.strobe_slverr, 10},
      {"read-only writes", stats.ro_writes, 10},
      {"per-queue writes", stats.qop_writes, 50},
      {"per-queue reads", stats.qop_reads, 50},
      {"counter reads", stats.count_reads, 100},
      {"counter reads above zero", stats.count_reads_nonzero, 50},
      {"POLICY accepted", stats.policy_accepted, 5},
      {"POLICY refused", stats.policy_refused, 5},
      {"ERROR clears", stats.error_clears, 5},
      {"ERROR reads with a bit set", stats.error_reads_set, 5},
      {"credit loads", stats.credit_loads, 5},
      {"refused enables", stats.refused_commits, 10},
      {"rechecks", stats.rechecks, 100},
      {"same queue next cycle", stats.same_queue_next, 100},
      {"same word next cycle", stats.same_word_next, 100},
      {"same word two cycles apart", stats.same_word_after_one, 100},
      {"same word three cycles apart", stats.same_word_after_two, 100},
      {"reads during a QSEL write", stats.concurrent_qsel, 5},
      {"first-cycle transfers", stats.first_cycle_checks, static_cast<uint64_t>(episodes)},
      {"counter wraps", stats.wraps, episodes > 1 ? 1u : 0u},
      {"resets", stats.resets, static_cast<uint64_t>(episodes)},
  };

  int shortfalls = 0;
  for (const Minimum& minimum : minimums) {
    const bool short_of = minimum.value < minimum.floor;
    std::printf("  %-28s %10" PRIu64 "%s\n", minimum.name, minimum.value,
                short_of ? "  below the floor" : "");
    if (short_of) ++shortfalls;
  }
  std::printf("  %-28s %10" PRIu64 "\n", "cycles", bench.cycle());
  std::printf("  %-28s %10" PRIu64 "\n", "drop updates", stats.drop_events);
  std::printf("  %-28s %10" PRIu64 "\n", "pop updates", stats.pop_events);
  std::printf("  %-28s %10" PRIu64 "\n", "sweep reads", stats.sweep_reads);

  if (bench.errors() == 0 && shortfalls == 0) {
    std::printf("PASS jf_regs seed %" PRIu64 "\n", seed);
    return 0;
  }
  std::printf("FAIL jf_regs seed %" PRIu64 ": %d errors, %d counts below their floor\n", seed,
              bench.errors(), shortfalls);
  return 1;
}
