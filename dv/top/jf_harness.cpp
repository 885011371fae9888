// ============================================================================
// jf_harness.cpp : Verilator testbench of jf_pifo_top
// ============================================================================

#include "jf_harness.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vjf_pifo_top.h"
#include "Vjf_pifo_top__Dpi.h"
#include "verilated.h"

namespace jf {

static Harness *active_harness = nullptr;

std::map<std::string, TestBody> &test_table() {
  static std::map<std::string, TestBody> table;
  return table;
}

}  // namespace jf

// ============================================================================
// Monitor entry points
// ============================================================================

void jf_mon_tree_op(int kind, long long entry, int clamp, long long pop_entry) {
  if (jf::active_harness)
    jf::active_harness->checker.tree_op(kind, uint64_t(entry), clamp, uint64_t(pop_entry));
}

void jf_mon_tree_path(int first_ram_node) {
  if (jf::active_harness) jf::active_harness->tree_path.pop(first_ram_node);
}

void jf_mon_qop_commit(int queue, int field, int write, int wdata, int status) {
  if (jf::active_harness)
    jf::active_harness->checker.qop_commit(uint32_t(queue), field, write != 0, uint32_t(wdata),
                                           status);
}

namespace jf {

// ============================================================================
// Construction
// ============================================================================

Harness::Harness(int argc, char **argv, const std::string &test, uint64_t test_seed)
    : checker(build_sizes()), rng(test_seed), test_name(test), seed(test_seed) {
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->randSeed(int(test_seed & 0x7FFFFFFF));
  top_ = new Vjf_pifo_top{context_};
  active_harness = this;
  trace_         = getenv("JF_TRACE") != nullptr;

  top_->clk             = 0;
  top_->rst_n           = 1;
  top_->s_enq_tvalid    = 0;
  top_->m_rsp_tready    = 0;
  top_->m_deq_tready    = 0;
  top_->mac_credit_valid = 0;
  top_->s_axil_awvalid  = 0;
  top_->s_axil_wvalid   = 0;
  top_->s_axil_bready   = 0;
  top_->s_axil_arvalid  = 0;
  top_->s_axil_rready   = 0;
  top_->eval();
}

Harness::~Harness() {
  active_harness = nullptr;
  top_->final();
  delete top_;
  delete context_;
}

void Harness::fail(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  errors++;
  if (harness_messages_.size() < 40) {
    char line[600];
    snprintf(line, sizeof(line), "cycle %llu: %s", (unsigned long long)cycle, text);
    harness_messages_.push_back(line);
  }
}

void Harness::metric(const std::string &line) {
  metrics_.push_back(line);
  printf("METRIC %s\n", line.c_str());
  fflush(stdout);
}

void Harness::require_cover(const std::string &name, uint64_t minimum) {
  uint64_t count = model().cover_count(name);
  if (count < minimum)
    fail("cover point %s reached %llu times, the test needs %llu", name.c_str(),
         (unsigned long long)count, (unsigned long long)minimum);
}

// ============================================================================
// Clocking
// ============================================================================

void Harness::tick() {
  drive();
  top_->clk = 0;
  top_->eval();
  if (!in_reset_ && knobs.probe_every > 0 && pick(0, uint64_t(knobs.probe_every) - 1) == 0)
    probe_combinational();
  Sample s = sample();
  protocol(s);
  checker.begin_cycle(cycle);
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  post(s);
  cycle++;
  if (context_->gotFinish()) {
    fail("simulation stopped by an assertion or $finish");
    finish();
    exit(1);
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

bool Harness::run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  fail("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
  return false;
}

// ============================================================================
// Reset
// ============================================================================

void Harness::assert_reset_now(int low_cycles) {
  reset_low_ = low_cycles;
  in_reset_  = true;
  init_done_ = false;
  resets++;
  checker.reset(cycle);
  enq_presenting_ = false;
  for (AxiHandle op : {axi_write_, axi_read_}) {
    if (op) {
      op->lost = true;
      op->done = true;
    }
  }
  for (AxiHandle op : axi_queue_) {
    op->lost = true;
    op->done = true;
  }
  axi_queue_.clear();
  axi_write_.reset();
  axi_read_.reset();
  mac_due_.clear();
  mac_wire_.clear();
  mac_pool_ = 0;
  prev_rsp_hold_ = prev_deq_hold_ = prev_b_hold_ = prev_r_hold_ = false;
}

void Harness::reset(int low_cycles, bool probe) {
  assert_reset_now(low_cycles);
  tree_path.last = -1;
  run_until([&] { return !in_reset_; }, uint64_t(low_cycles) + 2, "reset release");
  if (probe) {
    // Every port holds a request from the first cycle after reset, so each
    // must be taken in the first cycle after INIT_DONE.
    if (enq_queue_.empty()) send(0, 64, 0);
    enq_presenting_  = true;
    bool was_parallel = parallel_axi;
    parallel_axi     = true;
    AxiHandle status = axi_read(REG_STATUS, true);
    AxiHandle write  = axi_write(REG_QSEL, probe_qsel, 0xF, true);
    uint64_t limit   = uint64_t(build_sizes().init_cycles) + 256;
    run_until([&] { return init_done_; }, limit, "INIT_DONE");
    uint64_t first = cycle - 1;
    if (!enq_fired_now && strict_first_cycle)
      fail("enqueue beat held through initialization was not taken in the first cycle after "
           "INIT_DONE");
    run_until([&] { return axi_idle(); }, 200, "first-cycle register accesses");
    parallel_axi = was_parallel;
    if ((status->request_cycle != first || write->request_cycle != first) && strict_first_cycle)
      fail("register accesses held through initialization were not taken in the first cycle "
           "after INIT_DONE");
    return;
  }
  uint64_t limit = uint64_t(build_sizes().init_cycles) + 256;
  run_until([&] { return init_done_; }, limit, "INIT_DONE");
}

// ============================================================================
// Stimulus
// ============================================================================

uint32_t Harness::send(uint32_t queue, uint32_t length, uint32_t host_rank, uint32_t reserved) {
  uint32_t handle = next_handle_++ & 0xFFFF;
  send_handle(queue, length, handle, host_rank, reserved);
  return handle;
}

void Harness::send_handle(uint32_t queue, uint32_t length, uint32_t handle, uint32_t host_rank,
                          uint32_t reserved) {
  enq_queue_.push_back(EnqItem{encode_enq(queue, length, handle, host_rank, reserved)});
}

AxiHandle Harness::axi_write(uint32_t addr, uint32_t data, uint32_t strb, bool urgent) {
  AxiHandle op = std::make_shared<AxiOp>();
  op->write  = true;
  op->addr   = addr;
  op->data   = data;
  op->strb   = strb;
  op->urgent = urgent;
  axi_queue_.push_back(op);
  start_axi();
  return op;
}

AxiHandle Harness::axi_read(uint32_t addr, bool urgent) {
  AxiHandle op = std::make_shared<AxiOp>();
  op->addr   = addr;
  op->urgent = urgent;
  axi_queue_.push_back(op);
  start_axi();
  return op;
}

void Harness::start_axi() {
  while (!axi_queue_.empty()) {
    AxiHandle next = axi_queue_.front();
    bool free = parallel_axi ? (next->write ? !axi_write_ : !axi_read_) : (!axi_write_ && !axi_read_);
    if (!free) return;
    next->start_cycle = cycle;
    if (next->write) axi_write_ = next;
    else axi_read_ = next;
    axi_queue_.pop_front();
    if (!parallel_axi) return;
  }
}

int Harness::write(uint32_t addr, uint32_t data, uint32_t strb) {
  AxiHandle op = axi_write(addr, data, strb);
  run_until([&] { return op->done; }, 4000, "register write response");
  return op->resp;
}

uint32_t Harness::read(uint32_t addr, int *resp) {
  AxiHandle op = axi_read(addr);
  run_until([&] { return op->done; }, 4000, "register read response");
  if (resp) *resp = op->resp;
  return op->rdata;
}

// Global registers take effect after the write response, so beats must not
// commit around the write if the test needs an exact outcome.
int Harness::write_quiet(uint32_t addr, uint32_t data) {
  bool was_paused = enq_paused_;
  enq_paused_     = true;
  run_until([&] { return !enq_presenting_; }, 100000, "the presented beat");
  run(COMMIT_DELAY + 3);
  int resp = write(addr, data);
  run(3);
  enq_paused_ = was_paused;
  return resp;
}

void Harness::qwrite(uint32_t queue, uint32_t addr, uint32_t data) {
  write(REG_QSEL, queue);
  write(addr, data);
}

uint32_t Harness::qread(uint32_t queue, uint32_t addr) {
  write(REG_QSEL, queue);
  return read(addr);
}

bool Harness::set_policy(uint32_t policy) {
  Knobs saved     = knobs;
  knobs.deq_ready = 1.0;
  knobs.rsp_ready = 1.0;
  if (knobs.mac_mode == MAC_NONE) knobs.mac_mode = MAC_DELAY;
  write_quiet(REG_CONTROL, 1);
  bool drained = run_until(
      [&] {
        return model().drained_now() && enq_queue_.empty() && !enq_presenting_ &&
               model().expected_rsp.empty();
      },
      400000, "drain before a policy change");
  if (drained) {
    run(16);
    uint32_t status = read(REG_STATUS);
    if (!((status >> 1) & 1)) fail("STATUS.DRAINED reads 0 with the block drained");
    write(REG_POLICY, policy);
    run(2);
  }
  write_quiet(REG_CONTROL, 0);
  knobs = saved;
  return drained;
}

bool Harness::settle(uint64_t limit) {
  bool done = run_until(
      [&] {
        return enq_queue_.empty() && !enq_presenting_ && model().idle() && axi_idle() &&
               !checker.speculating();
      },
      limit, "the block to drain");
  if (!done) {
    Model &m = model();
    fail("left behind: %zu beats to send, %llu queued, %zu tree entries, %zu head arrivals, "
         "%llu walks, %zu dequeue beats, %zu responses, register bus %s, open outcome %s",
         enq_queue_.size(), (unsigned long long)m.queued(), m.tree_size(), m.arrivals_waiting(),
         (unsigned long long)m.walks_pending(), m.expected_deq.size(), m.expected_rsp.size(),
         axi_idle() ? "idle" : "busy", checker.speculating() ? "yes" : "no");
  }
  return done;
}

// ============================================================================
// Per-cycle drive, sample and checks
// ============================================================================

void Harness::drive() {
  if (reset_low_ > 0) {
    top_->rst_n = 0;
    reset_low_--;
  } else {
    if (in_reset_) {
      in_reset_            = false;
      reset_release_cycle_ = cycle;
      init_overrun_reported_ = false;
    }
    top_->rst_n = 1;
  }
  top_->time_ns = time_ns() & ((uint64_t(1) << 48) - 1);

  // Enqueue
  if (!in_reset_ && !enq_presenting_ && !enq_queue_.empty() && !enq_paused_ &&
      chance(knobs.enq_valid))
    enq_presenting_ = true;
  top_->s_enq_tvalid = enq_presenting_ && !in_reset_;
  if (top_->s_enq_tvalid) top_->s_enq_tdata = enq_queue_.front().data;
  else if (knobs.random_idle_data) top_->s_enq_tdata = rng();

  // Output readies
  drive_rsp_ready_   = chance(knobs.rsp_ready);
  drive_deq_ready_   = chance(knobs.deq_ready);
  top_->m_rsp_tready = drive_rsp_ready_;
  top_->m_deq_tready = drive_deq_ready_;

  // Credits
  mac_count_now_ = 0;
  if (!in_reset_) mac_cycle();
  top_->mac_credit_valid = mac_count_now_ > 0;
  top_->mac_credit_count = mac_count_now_;

  // Register bus
  start_axi();
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid  = 0;
  top_->s_axil_arvalid = 0;
  if (!(axi_write_ && axi_write_->aw_valid)) top_->s_axil_awprot = uint8_t(rng() & 7);
  if (!(axi_read_ && axi_read_->ar_valid)) top_->s_axil_arprot = uint8_t(rng() & 7);
  if (knobs.random_idle_data) {
    top_->s_axil_awaddr = uint16_t(rng() & 0xFFF);
    top_->s_axil_araddr = uint16_t(rng() & 0xFFF);
    top_->s_axil_wdata  = uint32_t(rng());
    top_->s_axil_wstrb  = uint8_t(rng() & 0xF);
  }
  if (axi_write_ && !in_reset_) {
    AxiOp &op = *axi_write_;
    if (!op.aw_done) {
      if (!op.aw_valid && (op.urgent || chance(knobs.axi_valid))) op.aw_valid = true;
      if (op.aw_valid) {
        top_->s_axil_awvalid = 1;
        top_->s_axil_awaddr  = op.addr;
      }
    }
    if (!op.w_done) {
      if (!op.w_valid && (op.urgent || chance(knobs.axi_valid))) op.w_valid = true;
      if (op.w_valid) {
        top_->s_axil_wvalid = 1;
        top_->s_axil_wdata  = op.data;
        top_->s_axil_wstrb  = op.strb;
      }
    }
  }
  if (axi_read_ && !in_reset_) {
    AxiOp &op = *axi_read_;
    if (!op.ar_done) {
      if (!op.ar_valid && (op.urgent || chance(knobs.axi_valid))) op.ar_valid = true;
      if (op.ar_valid) {
        top_->s_axil_arvalid = 1;
        top_->s_axil_araddr  = op.addr;
      }
    }
  }
  drive_bready_        = chance(knobs.axi_ready);
  drive_rready_        = chance(knobs.axi_ready);
  top_->s_axil_bready  = drive_bready_;
  top_->s_axil_rready  = drive_rready_;
}

MacPacket mac_packet(uint32_t queue, uint32_t handle, uint32_t length, uint64_t accept_cycle) {
  return MacPacket{queue, handle, length, units_of(length), accept_cycle,
                   double(std::max<uint32_t>(length, 64))};
}

void MacWire::clear() {
  line_.clear();
  budget_ = 0;
}

uint32_t MacWire::drain(double bytes_per_cycle, uint64_t cycle,
                        std::vector<Departure> *departures) {
  uint32_t units = 0;
  if (line_.empty()) {
    budget_ = 0;
    return 0;
  }
  budget_ += bytes_per_cycle;
  while (!line_.empty() && budget_ >= line_.front().bytes_left) {
    budget_ -= line_.front().bytes_left;
    MacPacket done = line_.front();
    line_.pop_front();
    units += done.units;
    if (departures)
      departures->push_back(Departure{done.queue, done.handle, done.accept_cycle, cycle});
  }
  if (line_.empty()) budget_ = 0;
  return units;
}

uint32_t mac_credit_strobe(uint64_t &pool) {
  uint32_t count = uint32_t(std::min<uint64_t>(pool, 255));
  pool -= count;
  return count;
}

void Harness::mac_cycle() {
  if (knobs.mac_mode == MAC_RATE) {
    mac_pool_ += mac_wire_.drain(knobs.mac_bytes_cycle, cycle,
                                 record_departures ? &departures : nullptr);
  } else if (knobs.mac_mode == MAC_DELAY) {
    while (!mac_due_.empty() && mac_due_.front().first <= cycle) {
      mac_pool_ += mac_due_.front().second;
      mac_due_.pop_front();
    }
  }
  if (init_done_) mac_count_now_ = mac_credit_strobe(mac_pool_);
}

Harness::Sample Harness::sample() {
  Sample s;
  s.enq_ready = top_->s_enq_tready;
  s.enq_data  = top_->s_enq_tdata;
  s.enq_fire  = top_->s_enq_tvalid && s.enq_ready;
  s.rsp_valid = top_->m_rsp_tvalid;
  s.rsp_data  = top_->m_rsp_tdata;
  s.rsp_fire  = s.rsp_valid && drive_rsp_ready_;
  s.deq_valid = top_->m_deq_tvalid;
  s.deq_data  = top_->m_deq_tdata;
  s.deq_fire  = s.deq_valid && drive_deq_ready_;
  s.awready   = top_->s_axil_awready;
  s.wready    = top_->s_axil_wready;
  s.arready   = top_->s_axil_arready;
  s.bvalid    = top_->s_axil_bvalid;
  s.bresp     = top_->s_axil_bresp;
  s.rvalid    = top_->s_axil_rvalid;
  s.rdata     = top_->s_axil_rdata;
  s.rresp     = top_->s_axil_rresp;
  s.bready    = drive_bready_;
  s.rready    = drive_rready_;
  return s;
}

// Ready outputs may not follow their valid inputs within the cycle, and
// s_enq_tready may not follow any input at all.
void Harness::probe_combinational() {
  auto eval = [&] { top_->eval(); };
  bool enq_ready = top_->s_enq_tready;
  bool awready   = top_->s_axil_awready;
  bool wready    = top_->s_axil_wready;
  bool arready   = top_->s_axil_arready;
  bool rsp_valid = top_->m_rsp_tvalid;
  bool deq_valid = top_->m_deq_tvalid;
  bool bvalid    = top_->s_axil_bvalid;
  bool rvalid    = top_->s_axil_rvalid;

  uint8_t  enq_valid = top_->s_enq_tvalid;
  uint64_t enq_data  = top_->s_enq_tdata;
  uint8_t  rsp_ready = top_->m_rsp_tready;
  uint8_t  deq_ready = top_->m_deq_tready;
  uint8_t  credit_v  = top_->mac_credit_valid;
  uint8_t  credit_c  = top_->mac_credit_count;
  uint8_t  awvalid   = top_->s_axil_awvalid;
  uint8_t  wvalid    = top_->s_axil_wvalid;
  uint8_t  arvalid   = top_->s_axil_arvalid;
  uint8_t  bready    = top_->s_axil_bready;
  uint8_t  rready    = top_->s_axil_rready;

  top_->s_enq_tvalid     = !enq_valid;
  top_->s_enq_tdata      = rng();
  top_->m_rsp_tready     = !rsp_ready;
  top_->m_deq_tready     = !deq_ready;
  top_->mac_credit_valid = !credit_v;
  top_->mac_credit_count = uint8_t(rng());
  eval();
  if (bool(top_->s_enq_tready) != enq_ready) fail("s_enq_tready follows an input within the cycle");
  if (bool(top_->m_rsp_tvalid) != rsp_valid) fail("m_rsp_tvalid follows m_rsp_tready");
  if (bool(top_->m_deq_tvalid) != deq_valid) fail("m_deq_tvalid follows m_deq_tready");
  top_->s_enq_tvalid     = enq_valid;
  top_->s_enq_tdata      = enq_data;
  top_->m_rsp_tready     = rsp_ready;
  top_->m_deq_tready     = deq_ready;
  top_->mac_credit_valid = credit_v;
  top_->mac_credit_count = credit_c;

  top_->s_axil_awvalid = !awvalid;
  eval();
  if (bool(top_->s_axil_awready) != awready) fail("s_axil_awready follows s_axil_awvalid");
  top_->s_axil_awvalid = awvalid;
  top_->s_axil_wvalid  = !wvalid;
  eval();
  if (bool(top_->s_axil_wready) != wready) fail("s_axil_wready follows s_axil_wvalid");
  top_->s_axil_wvalid  = wvalid;
  top_->s_axil_arvalid = !arvalid;
  eval();
  if (bool(top_->s_axil_arready) != arready) fail("s_axil_arready follows s_axil_arvalid");
  top_->s_axil_arvalid = arvalid;
  top_->s_axil_bready  = !bready;
  top_->s_axil_rready  = !rready;
  eval();
  if (bool(top_->s_axil_bvalid) != bvalid) fail("s_axil_bvalid follows s_axil_bready");
  if (bool(top_->s_axil_rvalid) != rvalid) fail("s_axil_rvalid follows s_axil_rready");
  top_->s_axil_bready = bready;
  top_->s_axil_rready = rready;
  eval();
}

void Harness::protocol(const Sample &s) {
  if (trace_)
    printf("TRACE %llu rst %d enq v%d r%d rsp v%d deq v%d aw %d/%d %03x w %d/%d %08x ar %d/%d %03x "
           "b %d/%d r %d/%d %08x\n",
           (unsigned long long)cycle, top_->rst_n, top_->s_enq_tvalid, s.enq_ready, s.rsp_valid,
           s.deq_valid, top_->s_axil_awvalid, s.awready, top_->s_axil_awaddr, top_->s_axil_wvalid,
           s.wready, top_->s_axil_wdata, top_->s_axil_arvalid, s.arready, top_->s_axil_araddr,
           s.bvalid, s.bready, s.rvalid, s.rready, s.rdata);
  if (in_reset_ || !init_done_) {
    bool any_ready = s.enq_ready || s.awready || s.wready || s.arready;
    if (s.rsp_valid || s.deq_valid || s.bvalid || s.rvalid)
      fail("an output valid is high %s", in_reset_ ? "in reset" : "before INIT_DONE");
    if (in_reset_) {
      if (any_ready) fail("a ready output is high in reset");
      return;
    }
    if (any_ready) {
      if (!(s.enq_ready && s.awready && s.wready && s.arready)) {
        if (strict_first_cycle)
          fail("first cycle after INIT_DONE: ready enq %d aw %d w %d ar %d, every port must take "
               "a transfer",
               s.enq_ready, s.awready, s.wready, s.arready);
        else
          model().note("first_cycle_port_not_ready");
      }
      init_done_ = true;
      checker.set_init_done(cycle);
      model().note("init_done");
    } else if (!init_overrun_reported_ &&
               cycle > reset_release_cycle_ + uint64_t(build_sizes().init_cycles) + 64) {
      init_overrun_reported_ = true;
      fail("initialization runs past %d cycles", build_sizes().init_cycles + 64);
    }
    return;
  }

  if (prev_rsp_hold_ && (!s.rsp_valid || s.rsp_data != prev_rsp_data_))
    fail("m_rsp beat changed or dropped before its transfer");
  if (prev_deq_hold_ && (!s.deq_valid || s.deq_data != prev_deq_data_))
    fail("m_deq beat changed or dropped before its transfer");
  if (prev_b_hold_ && (!s.bvalid || s.bresp != prev_bresp_))
    fail("write response changed or dropped before its transfer");
  if (prev_r_hold_ && (!s.rvalid || s.rdata != prev_rdata_ || s.rresp != prev_rresp_))
    fail("read response changed or dropped before its transfer");
  prev_rsp_hold_ = s.rsp_valid && !s.rsp_fire;
  prev_rsp_data_ = s.rsp_data;
  prev_deq_hold_ = s.deq_valid && !s.deq_fire;
  prev_deq_data_ = s.deq_data;
  prev_b_hold_   = s.bvalid && !s.bready;
  prev_bresp_    = s.bresp;
  prev_r_hold_   = s.rvalid && !s.rready;
  prev_rdata_    = s.rdata;
  prev_rresp_    = s.rresp;
}

void Harness::post(const Sample &s) {
  enq_fired_now = false;
  if (!in_reset_ && init_done_) {
    if (s.enq_fire) {
      checker.enq_accept(s.enq_data, time_ns());
      enq_queue_.pop_front();
      enq_presenting_ = false;
      enq_fired_now   = true;
    }
    checker.credit_return(mac_count_now_);
  }
  checker.end_cycle();
  if (in_reset_ || !init_done_) return;

  if (s.rsp_fire) checker.check_response(s.rsp_data, cycle);

  // Pops are granted only with room in the 8-beat output FIFO for every pop
  // in flight, so decided beats never run more than 8 ahead of the stream
  if (model().expected_deq.size() > size_t(DEQ_FIFO_BEATS) + (s.deq_fire ? 1 : 0))
    fail("%zu popped beats wait for the dequeue stream, beyond the output FIFO",
         model().expected_deq.size());
  if (s.deq_valid) checker.deq_valid_seen(s.deq_data, cycle);
  if (s.deq_fire) {
    checker.check_deq(s.deq_data, cycle);
    DeqFields f = decode_deq(s.deq_data);
    if (record_dequeued) dequeued.push_back(f);
    uint32_t units = units_of(f.length);
    if (knobs.mac_mode == MAC_DELAY || knobs.mac_mode == MAC_NONE) {
      uint64_t due = cycle + pick(uint64_t(knobs.mac_delay_min), uint64_t(knobs.mac_delay_max));
      if (!mac_due_.empty() && mac_due_.back().first > due) due = mac_due_.back().first;
      mac_due_.push_back({due, units});
    } else if (knobs.mac_mode == MAC_RATE) {
      mac_wire_.push(mac_packet(f.queue, f.handle, f.length, 0));
    }
  }

  // Register bus
  if (axi_write_) {
    AxiOp &op = *axi_write_;
    if (top_->s_axil_awvalid && s.awready) {
      op.aw_done  = true;
      op.aw_valid = false;
    }
    if (top_->s_axil_wvalid && s.wready) {
      op.w_done  = true;
      op.w_valid = false;
    }
    if (op.aw_done && op.w_done && !op.outcome_ready) {
      op.outcome_ready = true;
      op.request_cycle = cycle;
      op.write_outcome = checker.reg_write(op.addr, op.data, op.strb, cycle);
    }
  }
  if (s.bvalid) {
    if (!axi_write_ || !axi_write_->outcome_ready) {
      fail("write response with no completed write request");
    } else {
      AxiOp &op = *axi_write_;
      if (!op.response_seen) {
        op.response_seen  = true;
        op.response_cycle = cycle;
        checker.reg_write_response(op.addr, cycle, op.write_outcome);
      }
      if (s.bready) {
        op.resp = s.bresp;
        op.done = true;
        if (s.bresp != op.write_outcome.bresp)
          fail("write of offset %03x answered %d, expected %d", op.addr, s.bresp,
               op.write_outcome.bresp);
        axi_write_.reset();
      }
    }
  }
  if (axi_read_) {
    AxiOp &op = *axi_read_;
    if (top_->s_axil_arvalid && s.arready) {
      op.ar_done       = true;
      op.ar_valid      = false;
      op.request_cycle = cycle;
      op.read_outcome  = checker.reg_read_request(op.addr, cycle);
    }
  }
  if (s.rvalid) {
    if (!axi_read_ || !axi_read_->ar_done) {
      fail("read response with no read request");
    } else {
      AxiOp &op = *axi_read_;
      if (!op.response_seen) {
        op.response_seen  = true;
        op.response_cycle = cycle;
      }
      if (s.rready) {
        op.rdata = s.rdata;
        op.resp  = s.rresp;
        op.done  = true;
        checker.check_read(op.addr, s.rdata, s.rresp, op.read_outcome, op.request_cycle,
                           op.response_cycle);
        axi_read_.reset();
      }
    }
  }
}

// ============================================================================
// End of test
// ============================================================================

int Harness::finish() {
  Model &m = model();
  for (auto &item : m.cover)
    printf("COVER %s %llu\n", item.first.c_str(), (unsigned long long)item.second);
  printf("INFO cycles %llu resets %llu pops %llu rollbacks %llu\n", (unsigned long long)cycle,
         (unsigned long long)resets, (unsigned long long)m.live_pops_total,
         (unsigned long long)checker.rollbacks);
  printf("METRIC latency_max test=%s cycles=%llu\n", test_name.c_str(),
         (unsigned long long)m.max_latency);
  for (const std::string &line : harness_messages_) printf("ERROR %s\n", line.c_str());
  for (const std::string &line : m.messages) printf("ERROR %s\n", line.c_str());
  uint64_t total = errors + m.errors;
  if (checker.speculating()) {
    printf("ERROR a STORE_FULL or ACCEPT outcome was still open at the end\n");
    total++;
  }
  if (total == 0) {
    printf("PASS %s seed=%llu\n", test_name.c_str(), (unsigned long long)seed);
  } else {
    printf("FAIL %s seed=%llu: %llu errors\n", test_name.c_str(), (unsigned long long)seed,
           (unsigned long long)total);
  }
  fflush(stdout);
  return total == 0 ? 0 : 1;
}

}  // namespace jf

// ============================================================================
// Entry point
// ============================================================================

int main(int argc, char **argv) {
  std::string test;
  uint64_t seed   = 1;
  uint64_t cycles = 0;
  std::string workload;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+workload=", 10)) workload = argv[i] + 10;
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+cycles=", 8)) cycles = strtoull(argv[i] + 8, nullptr, 0);
  }
  auto &table = jf::test_table();
  if (test == "list") {
    for (auto &item : table) printf("%s\n", item.first.c_str());
    return 0;
  }
  auto found = table.find(test);
  if (found == table.end()) {
    printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  jf::Harness harness(argc, argv, test, seed);
  harness.cycles_arg   = cycles;
  harness.workload_arg = workload;
  printf("INFO test %s seed %llu build %s\n", test.c_str(), (unsigned long long)seed,
         jf::SMALL_BUILD ? "small" : "full");
  found->second(harness);
  return harness.finish();
}
