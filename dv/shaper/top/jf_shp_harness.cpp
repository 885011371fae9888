// ============================================================================
// jf_shp_harness.cpp : Verilator testbench of jf_shp_top
// ============================================================================

#include "jf_shp_harness.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vjf_shp_top.h"
#include "verilated.h"

namespace jf_shp {

std::map<std::string, TestBody> &test_table() {
  static std::map<std::string, TestBody> table;
  return table;
}

static constexpr uint64_t TIME_MASK = (uint64_t(1) << 48) - 1;

// ============================================================================
// Construction
// ============================================================================

Harness::Harness(int argc, char **argv, const std::string &test, uint64_t test_seed)
    : model(build_sizes(), timeline), rng(test_seed), test_name(test), seed(test_seed) {
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->randSeed(int(test_seed & 0x7FFFFFFF));
  top_   = new Vjf_shp_top{context_};
  trace_ = getenv("JF_SHP_TRACE") != nullptr;

  // Start shortly before a wrap of time_ns[31:0], so the modular compares
  // are crossed early in every test
  time_now = (pick(1, 0xFFFE) << 32) - pick(1000, 1 << 18);

  top_->clk            = 0;
  top_->rst_n          = 1;
  top_->s_enq_tvalid   = 0;
  top_->m_rsp_tready   = 0;
  top_->m_deq_tready   = 0;
  top_->time_ns        = time_now & TIME_MASK;
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid  = 0;
  top_->s_axil_bready  = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_rready  = 0;
  top_->eval();
}

Harness::~Harness() {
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
  if (messages_.size() < 40) {
    char line[600];
    snprintf(line, sizeof(line), "cycle %llu: %s", (unsigned long long)cycle, text);
    messages_.push_back(line);
  }
  if (trace_) printf("FAILED %s\n", text);
}

void Harness::metric(const std::string &line) {
  printf("METRIC %s\n", line.c_str());
  fflush(stdout);
}

void Harness::require_cover(const std::string &name, uint64_t minimum) {
  auto it        = model.cover.find(name);
  uint64_t count = it == model.cover.end() ? 0 : it->second;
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
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  post(s);
  if (init_done_) model.advance(cycle + 1);
  watchdog();
  cycle++;
  if (context_->gotFinish() && !stopped_) {
    stopped_ = true;
    fail("simulation stopped by an assertion or $finish");
    finish();
    exit(1);
  }
}

// Only before the first cycle, because time_ns must never decrease
void Harness::set_start_time(uint64_t time_ns) {
  if (cycle != 0) {
    fail("start time set after the first cycle");
    return;
  }
  time_now      = time_ns & TIME_MASK;
  top_->time_ns = time_now;
  top_->eval();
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

void Harness::watchdog() {
  bool busy = !enq_queue_.empty() || !axi_idle() ||
              model.responses_seen() < model.accepted_beats() ||
              model.accept_responses() > model.beats_sent() + model.discarded();
  if (!busy || in_init()) {
    last_progress = cycle;
    return;
  }
  if (cycle - last_progress <= knobs.watchdog || stopped_) return;
  stopped_ = true;
  fail("watchdog: no transfer on any port for %llu cycles with work outstanding (%llu beats "
       "accepted, %llu answered, %llu ACCEPT, %llu sent)",
       (unsigned long long)knobs.watchdog, (unsigned long long)model.accepted_beats(),
       (unsigned long long)model.responses_seen(), (unsigned long long)model.accept_responses(),
       (unsigned long long)model.beats_sent());
  finish();
  exit(1);
}

// ============================================================================
// Reset
// ============================================================================

void Harness::assert_reset_now(int low_cycles) {
  reset_low_ = low_cycles;
  in_reset_  = true;
  init_done_ = false;
  resets++;
  model.reset(cycle);
  enq_presenting_ = false;
  if (axi_op_) {
    axi_op_->lost = true;
    axi_op_->done = true;
    axi_op_.reset();
  }
  for (AxiHandle op : axi_queue_) {
    op->lost = true;
    op->done = true;
  }
  axi_queue_.clear();
  prev_rsp_hold_ = prev_deq_hold_ = prev_b_hold_ = prev_r_hold_ = false;
}

void Harness::reset(int low_cycles, bool probe) {
  enq_queue_.clear();
  assert_reset_now(low_cycles);
  run_until([&] { return reset_low_ == 0; }, uint64_t(low_cycles) + 2, "the last reset cycle");
  if (!probe) {
    run_until([&] { return init_done_; }, INIT_CYCLES_MAX + 64, "INIT_DONE");
    return;
  }

  // A beat and a register access are presented from the cycle in which
  // rst_n rises and must wait for INIT_DONE
  send(uint32_t(pick(0, build_sizes().queues - 1)), 64, uint32_t(pick(0, 0xFFFF)));
  enq_presenting_ = true;
  AxiHandle first = chance(0.5) ? axi_read(JF_SHP_REG_STATUS, true)
                                : axi_write(JF_SHP_REG_QSEL, uint32_t(pick(0, 7)), true);
  run_until([&] { return init_done_; }, INIT_CYCLES_MAX + 64, "INIT_DONE");
  run_until([&] { return first->done && enq_queue_.empty(); }, 400,
            "the accesses held through initialization");
  if (!first->write && first->resp == 0 && !(first->rdata & JF_SHP_STATUS_INIT_DONE))
    fail("STATUS read at the end of initialization shows INIT_DONE clear (%08x)", first->rdata);
}

// ============================================================================
// Stimulus
// ============================================================================

uint32_t Harness::send(uint32_t queue, uint32_t length, uint32_t rank, uint32_t reserved) {
  uint32_t handle = next_handle_++ & 0xFFFF;
  enq_queue_.push_back(encode_enq(queue, length, handle, rank, reserved));
  return handle;
}

AxiHandle Harness::axi_write(uint32_t addr, uint32_t data, bool urgent) {
  AxiHandle op = std::make_shared<AxiOp>();
  op->write  = true;
  op->addr   = addr;
  op->data   = data;
  op->strb   = uint32_t(pick(0, 15));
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
  if (axi_op_ || axi_queue_.empty()) return;
  axi_op_ = axi_queue_.front();
  axi_queue_.pop_front();
}

int Harness::write(uint32_t addr, uint32_t data) {
  AxiHandle op = axi_write(addr, data);
  run_until([&] { return op->done; }, 200000, "register write response");
  return op->resp;
}

uint32_t Harness::read(uint32_t addr, int *resp) {
  AxiHandle op = axi_read(addr);
  run_until([&] { return op->done; }, 200000, "register read response");
  if (resp) *resp = op->resp;
  return op->rdata;
}

void Harness::qwrite(uint32_t queue, uint32_t addr, uint32_t data) {
  write(JF_SHP_REG_QSEL, queue);
  write(addr, data);
}

uint32_t Harness::qread(uint32_t queue, uint32_t addr) {
  write(JF_SHP_REG_QSEL, queue);
  return read(addr);
}

bool Harness::settle(uint64_t limit) {
  bool done = run_until(
      [&] {
        return enq_queue_.empty() && axi_idle() &&
               model.responses_seen() == model.accepted_beats() &&
               model.accept_responses() == model.beats_sent() + model.discarded() &&
               model.queued() == 0 && model.caught_up(cycle);
      },
      limit, "the block to drain");
  if (!done)
    fail("left behind: %zu beats to send, %llu accepted, %llu answered, %llu ACCEPT, %llu sent, "
         "%llu discarded, %llu queued in the model, model at cycle %llu, register bus %s",
         enq_queue_.size(), (unsigned long long)model.accepted_beats(),
         (unsigned long long)model.responses_seen(), (unsigned long long)model.accept_responses(),
         (unsigned long long)model.beats_sent(), (unsigned long long)model.discarded(),
         (unsigned long long)model.queued(), (unsigned long long)model.processed_until(),
         axi_idle() ? "idle" : "busy");
  return done;
}

// ============================================================================
// Per-cycle drive
// ============================================================================

void Harness::advance_time() {
  if (knobs.time_mode == TIME_CLOCK) {
    time_fraction_ += 278;
    time_now += time_fraction_ / 100;
    time_fraction_ %= 100;
  } else {
    time_now += pick(knobs.time_step_min, knobs.time_step_max);
  }
}

void Harness::drive() {
  if (reset_low_ > 0) {
    top_->rst_n = 0;
    reset_low_--;
  } else {
    if (in_reset_) {
      in_reset_              = false;
      reset_release_cycle_   = cycle;
      init_overrun_reported_ = false;
    }
    top_->rst_n = 1;
  }
  if (cycle > 0) advance_time();
  timeline.record(cycle, time_now);
  top_->time_ns = time_now & TIME_MASK;

  // Enqueue
  if (!in_reset_ && !enq_presenting_ && !enq_queue_.empty() && !enq_paused_ &&
      chance(knobs.enq_valid))
    enq_presenting_ = true;
  top_->s_enq_tvalid = enq_presenting_ && !in_reset_;
  top_->s_enq_tdata  = top_->s_enq_tvalid ? enq_queue_.front() : rng();

  // Output readies
  drive_rsp_ready_   = chance(knobs.rsp_ready);
  drive_deq_ready_   = chance(knobs.deq_ready);
  top_->m_rsp_tready = drive_rsp_ready_;
  top_->m_deq_tready = drive_deq_ready_;

  // Register bus
  start_axi();
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid  = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_awprot  = uint8_t(rng() & 7);
  top_->s_axil_arprot  = uint8_t(rng() & 7);
  top_->s_axil_awaddr  = uint16_t(rng() & 0xFFF);
  top_->s_axil_araddr  = uint16_t(rng() & 0xFFF);
  top_->s_axil_wdata   = uint32_t(rng());
  top_->s_axil_wstrb   = uint8_t(rng() & 0xF);
  if (axi_op_ && !in_reset_) {
    AxiOp &op = *axi_op_;
    if (op.write) {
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
    } else if (!op.ar_done) {
      if (!op.ar_valid && (op.urgent || chance(knobs.axi_valid))) op.ar_valid = true;
      if (op.ar_valid) {
        top_->s_axil_arvalid = 1;
        top_->s_axil_araddr  = op.addr;
      }
    }
  }
  drive_bready_       = chance(knobs.axi_ready);
  drive_rready_       = chance(knobs.axi_ready);
  top_->s_axil_bready = drive_bready_;
  top_->s_axil_rready = drive_rready_;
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
  s.deq_user  = top_->m_deq_tuser;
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
// output valids may not follow their readies
void Harness::probe_combinational() {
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
  uint8_t  awvalid   = top_->s_axil_awvalid;
  uint8_t  wvalid    = top_->s_axil_wvalid;
  uint8_t  arvalid   = top_->s_axil_arvalid;
  uint8_t  bready    = top_->s_axil_bready;
  uint8_t  rready    = top_->s_axil_rready;

  top_->s_enq_tvalid = !enq_valid;
  top_->s_enq_tdata  = rng();
  top_->m_rsp_tready = !rsp_ready;
  top_->m_deq_tready = !deq_ready;
  top_->eval();
  if (bool(top_->s_enq_tready) != enq_ready) fail("s_enq_tready follows an input within the cycle");
  if (bool(top_->m_rsp_tvalid) != rsp_valid) fail("m_rsp_tvalid follows m_rsp_tready");
  if (bool(top_->m_deq_tvalid) != deq_valid) fail("m_deq_tvalid follows m_deq_tready");
  top_->s_enq_tvalid = enq_valid;
  top_->s_enq_tdata  = enq_data;
  top_->m_rsp_tready = rsp_ready;
  top_->m_deq_tready = deq_ready;

  top_->s_axil_awvalid = !awvalid;
  top_->eval();
  if (bool(top_->s_axil_awready) != awready) fail("s_axil_awready follows s_axil_awvalid");
  top_->s_axil_awvalid = awvalid;
  top_->s_axil_wvalid  = !wvalid;
  top_->eval();
  if (bool(top_->s_axil_wready) != wready) fail("s_axil_wready follows s_axil_wvalid");
  top_->s_axil_wvalid  = wvalid;
  top_->s_axil_arvalid = !arvalid;
  top_->eval();
  if (bool(top_->s_axil_arready) != arready) fail("s_axil_arready follows s_axil_arvalid");
  top_->s_axil_arvalid = arvalid;
  top_->s_axil_bready  = !bready;
  top_->s_axil_rready  = !rready;
  top_->eval();
  if (bool(top_->s_axil_bvalid) != bvalid) fail("s_axil_bvalid follows s_axil_bready");
  if (bool(top_->s_axil_rvalid) != rvalid) fail("s_axil_rvalid follows s_axil_rready");
  top_->s_axil_bready = bready;
  top_->s_axil_rready = rready;
  top_->eval();
}

// ============================================================================
// Protocol rules
// ============================================================================

void Harness::protocol(const Sample &s) {
  if (trace_)
    printf("TRACE %llu t %012llx rst %d enq v%d r%d %016llx rsp v%d r%d %010llx deq v%d r%d %016llx "
           "u %08x aw %d/%d w %d/%d ar %d/%d b %d/%d r %d/%d %08x\n",
           (unsigned long long)cycle, (unsigned long long)time_now, top_->rst_n,
           top_->s_enq_tvalid, s.enq_ready, (unsigned long long)s.enq_data, s.rsp_valid,
           drive_rsp_ready_, (unsigned long long)s.rsp_data, s.deq_valid,
           drive_deq_ready_, (unsigned long long)s.deq_data, s.deq_user, top_->s_axil_awvalid,
           s.awready, top_->s_axil_wvalid, s.wready, top_->s_axil_arvalid, s.arready, s.bvalid,
           s.bready, s.rvalid, s.rready, s.rdata);
  if (in_reset_ || !init_done_) {
    bool any_ready = s.enq_ready || s.awready || s.wready || s.arready;
    if (s.rsp_valid || s.deq_valid || s.bvalid || s.rvalid)
      fail("an output valid is high %s", in_reset_ ? "in reset" : "before INIT_DONE");
    if (in_reset_) {
      if (any_ready) fail("a ready output is high in reset");
      return;
    }
    if (any_ready) {
      init_done_ = true;
      model.init_done(cycle);
      last_progress = cycle;
      if (cycle - reset_release_cycle_ > INIT_CYCLES_MAX)
        fail("INIT_DONE %llu cycles after reset, beyond %llu",
             (unsigned long long)(cycle - reset_release_cycle_),
             (unsigned long long)INIT_CYCLES_MAX);
    } else if (!init_overrun_reported_ && cycle > reset_release_cycle_ + INIT_CYCLES_MAX) {
      init_overrun_reported_ = true;
      fail("no ready output rose within %llu cycles after reset", (unsigned long long)INIT_CYCLES_MAX);
    }
    if (!init_done_) return;
  }

  if (prev_rsp_hold_ && (!s.rsp_valid || s.rsp_data != prev_rsp_data_))
    fail("m_rsp beat changed or dropped before its transfer");
  if (prev_deq_hold_ && (!s.deq_valid || s.deq_data != prev_deq_data_ || s.deq_user != prev_deq_user_))
    fail("m_deq beat changed or dropped before its transfer");
  if (prev_b_hold_ && (!s.bvalid || s.bresp != prev_bresp_))
    fail("write response changed or dropped before its transfer");
  if (prev_r_hold_ && (!s.rvalid || s.rdata != prev_rdata_ || s.rresp != prev_rresp_))
    fail("read response changed or dropped before its transfer");

  if (s.rsp_valid && !prev_rsp_hold_) rsp_first_valid_ = cycle;
  deq_started = s.deq_valid && !prev_deq_hold_;

  prev_rsp_hold_ = s.rsp_valid && !s.rsp_fire;
  prev_rsp_data_ = s.rsp_data;
  prev_deq_hold_ = s.deq_valid && !s.deq_fire;
  prev_deq_data_ = s.deq_data;
  prev_deq_user_ = s.deq_user;
  prev_b_hold_   = s.bvalid && !s.bready;
  prev_bresp_    = s.bresp;
  prev_r_hold_   = s.rvalid && !s.rready;
  prev_rdata_    = s.rdata;
  prev_rresp_    = s.rresp;
}

// ============================================================================
// Transfers
// ============================================================================

void Harness::post(const Sample &s) {
  enq_fired      = false;
  deq_ready_seen = drive_deq_ready_;
  deq_idle_seen  = !s.deq_valid && drive_deq_ready_;
  if (in_reset_ || !init_done_) {
    deq_started = false;
    return;
  }

  if (s.enq_fire) {
    model.enq_accept(cycle, s.enq_data);
    enq_queue_.pop_front();
    enq_presenting_ = false;
    enq_fired       = true;
    last_progress   = cycle;
  }
  if (s.rsp_fire) {
    model.rsp_seen(s.rsp_data, rsp_first_valid_);
    last_progress = cycle;
  }
  if (deq_started) {
    deq_log.push_back(DeqBeat{cycle, s.deq_data, s.deq_user});
    model.deq_seen(cycle, s.deq_data, s.deq_user, cycle);
  }
  if (!s.deq_valid && drive_deq_ready_) model.deq_idle(cycle);
  if (s.deq_fire) {
    deq_beats++;
    last_progress = cycle;
  }

  // Register bus
  if (s.bvalid && (!axi_op_ || !axi_op_->write || !axi_op_->requested))
    fail("write response with no completed write request");
  if (s.rvalid && (!axi_op_ || axi_op_->write || !axi_op_->requested))
    fail("read response with no read request");
  if (!axi_op_) return;
  AxiOp &op = *axi_op_;
  if (op.write) {
    if (top_->s_axil_awvalid && s.awready) {
      op.aw_done  = true;
      op.aw_valid = false;
    }
    if (top_->s_axil_wvalid && s.wready) {
      op.w_done  = true;
      op.w_valid = false;
    }
    if (op.aw_done && op.w_done && !op.requested) {
      op.requested     = true;
      op.request_cycle = cycle;
      op.model_id      = model.write_request(op.addr, op.data, cycle, &op.allowed);
      return;
    }
    if (op.requested && s.bvalid && s.bready) {
      op.resp = s.bresp;
      op.done = true;
      op.response_cycle = cycle;
      if (!((op.allowed >> s.bresp) & 1))
        fail("write of offset %03x answered %d, expected %s", op.addr, s.bresp,
             op.allowed == 4 ? "SLVERR" : "OKAY");
      model.write_response(op.model_id, cycle, s.bresp);
      last_progress = cycle;
      axi_op_.reset();
    }
  } else {
    if (top_->s_axil_arvalid && s.arready) {
      op.ar_done       = true;
      op.ar_valid      = false;
      op.requested     = true;
      op.request_cycle = cycle;
      op.model_id      = model.read_request(op.addr, cycle, &op.allowed);
      return;
    }
    if (op.requested && s.rvalid && s.rready) {
      op.rdata = s.rdata;
      op.resp  = s.rresp;
      op.done  = true;
      op.response_cycle = cycle;
      if (!((op.allowed >> s.rresp) & 1))
        fail("read of offset %03x answered %d, expected %s", op.addr, s.rresp,
             op.allowed == 4 ? "SLVERR" : "OKAY");
      model.read_response(op.model_id, cycle, s.rdata, s.rresp);
      last_progress = cycle;
      axi_op_.reset();
    }
  }
}

// ============================================================================
// End of test
// ============================================================================

int Harness::finish() {
  if (!stopped_ && !in_init() && axi_idle()) run(2 * LEVEL_SLACK);
  model.advance(cycle);
  if (!in_init() && axi_idle() && model.reads_unchecked())
    fail("%zu register reads were left unchecked", model.reads_unchecked());
  if (model.processed_until() + 2000 < cycle && !in_init())
    fail("the model could check the block only up to cycle %llu of %llu",
         (unsigned long long)model.processed_until(), (unsigned long long)cycle);
  for (auto &item : model.cover)
    printf("COVER %s %llu\n", item.first.c_str(), (unsigned long long)item.second);
  printf("INFO cycles %llu resets %llu accepted %llu sent %llu decisions checked %llu\n",
         (unsigned long long)cycle, (unsigned long long)resets,
         (unsigned long long)model.accept_responses(), (unsigned long long)model.beats_sent(),
         (unsigned long long)model.decisions);
  for (const std::string &line : messages_) printf("ERROR %s\n", line.c_str());
  for (const std::string &line : model.messages) printf("ERROR %s\n", line.c_str());
  uint64_t total = errors + model.errors;
  if (total == 0)
    printf("PASS %s seed=%llu\n", test_name.c_str(), (unsigned long long)seed);
  else
    printf("FAIL %s seed=%llu: %llu errors\n", test_name.c_str(), (unsigned long long)seed,
           (unsigned long long)total);
  fflush(stdout);
  return total == 0 ? 0 : 1;
}

}  // namespace jf_shp

// ============================================================================
// Entry point
// ============================================================================

int main(int argc, char **argv) {
  std::string test;
  uint64_t seed   = 1;
  uint64_t cycles = 0;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+cycles=", 8)) cycles = strtoull(argv[i] + 8, nullptr, 0);
  }
  auto &table = jf_shp::test_table();
  if (test == "list") {
    for (auto &item : table) printf("%s\n", item.first.c_str());
    return 0;
  }
  auto found = table.find(test);
  if (found == table.end()) {
    printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  jf_shp::Harness harness(argc, argv, test, seed);
  harness.cycles_arg = cycles;
  printf("INFO test %s seed %llu build %s\n", test.c_str(), (unsigned long long)seed,
         jf_shp::SMALL_BUILD ? "small" : "full");
  found->second(harness);
  return harness.finish();
}
