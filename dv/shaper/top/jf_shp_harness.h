// ============================================================================
// jf_shp_harness.h : Verilator testbench of jf_shp_top
// ============================================================================

#ifndef JF_SHP_HARNESS_H
#define JF_SHP_HARNESS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "jf_shp_model.h"

class Vjf_shp_top;
class VerilatedContext;

namespace jf_shp {

#ifdef JF_SHP_CFG_SMALL
inline Sizes build_sizes() { return small_sizes(); }
constexpr bool SMALL_BUILD = true;
#else
inline Sizes build_sizes() { return full_sizes(); }
constexpr bool SMALL_BUILD = false;
#endif

// ============================================================================
// Stimulus settings
// ============================================================================

// TIME_CLOCK advances 2.78 ns per cycle, TIME_STEP by time_step_min to
// time_step_max ns
enum TimeMode {
  TIME_CLOCK,
  TIME_STEP
};

struct Knobs {
  double   enq_valid     = 1.0;
  double   rsp_ready     = 1.0;
  double   deq_ready     = 1.0;
  double   axi_valid     = 1.0;
  double   axi_ready     = 1.0;
  int      time_mode     = TIME_CLOCK;
  uint64_t time_step_min = 1;
  uint64_t time_step_max = TIME_STEP_MAX;
  int      probe_every   = 16;
  uint64_t watchdog      = 40000;
};

struct AxiOp {
  bool     write    = false;
  uint32_t addr     = 0;
  uint32_t data     = 0;
  uint32_t strb     = 0xF;
  bool     urgent   = false;
  bool     aw_valid = false;
  bool     aw_done  = false;
  bool     w_valid  = false;
  bool     w_done   = false;
  bool     ar_valid = false;
  bool     ar_done  = false;
  bool     requested = false;
  uint64_t model_id = 0;
  int      allowed  = 0;
  uint64_t request_cycle = 0;
  uint64_t response_cycle = 0;
  bool     response_seen = false;
  bool     done  = false;
  bool     lost  = false;
  uint32_t rdata = 0;
  int      resp  = 0;
};

using AxiHandle = std::shared_ptr<AxiOp>;

// ============================================================================
// Harness
// ============================================================================

class Harness {
public:
  Harness(int argc, char **argv, const std::string &test, uint64_t seed);
  ~Harness();

  // Clocking
  void tick();
  void run(uint64_t cycles);
  void set_start_time(uint64_t time_ns);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what);

  // Reset, with a beat and two register accesses waiting from the first
  // cycle after it
  void reset(int low_cycles = 4, bool probe = true);
  void assert_reset_now(int low_cycles);
  bool in_init() const { return in_reset_ || !init_done_; }

  // Enqueue stream
  uint32_t send(uint32_t queue, uint32_t length, uint32_t rank, uint32_t reserved = 0);
  size_t enq_waiting() const { return enq_queue_.size(); }
  bool enq_idle() const { return enq_queue_.empty(); }
  void pause_enqueue(bool pause) { enq_paused_ = pause; }

  // Register access
  AxiHandle axi_write(uint32_t addr, uint32_t data, bool urgent = false);
  AxiHandle axi_read(uint32_t addr, bool urgent = false);
  int write(uint32_t addr, uint32_t data);
  uint32_t read(uint32_t addr, int *resp = nullptr);
  void qwrite(uint32_t queue, uint32_t addr, uint32_t data);
  uint32_t qread(uint32_t queue, uint32_t addr);
  bool axi_idle() const { return !axi_op_ && axi_queue_.empty(); }

  // End of test
  bool settle(uint64_t limit = 400000);
  int finish();
  void fail(const char *format, ...);
  void metric(const std::string &line);
  void require_cover(const std::string &name, uint64_t minimum = 1);

  TimeLine timeline;
  Model model;
  Knobs knobs;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t time_now = 0;
  std::string test_name;
  uint64_t seed;
  uint64_t resets = 0;
  uint64_t errors = 0;
  uint64_t cycles_arg = 0;
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  uint64_t pick(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng);
  }
  Vjf_shp_top *dut() { return top_; }

  // Port events of the last cycle
  bool enq_fired = false;
  bool deq_started = false;
  bool deq_ready_seen = false;
  bool deq_idle_seen = false;

  // Dequeue beats as they first showed valid
  struct DeqBeat {
    uint64_t cycle;
    uint64_t data;
    uint32_t user;
  };
  std::vector<DeqBeat> deq_log;
  uint64_t last_progress = 0;
  uint64_t deq_beats = 0;

private:
  struct Sample {
    bool     enq_ready;
    bool     enq_fire;
    uint64_t enq_data;
    bool     rsp_valid;
    bool     rsp_fire;
    uint64_t rsp_data;
    bool     deq_valid;
    bool     deq_fire;
    uint64_t deq_data;
    uint32_t deq_user;
    bool     awready;
    bool     wready;
    bool     arready;
    bool     bvalid;
    int      bresp;
    bool     rvalid;
    uint32_t rdata;
    int      rresp;
    bool     bready;
    bool     rready;
  };

  void drive();
  void advance_time();
  Sample sample();
  void probe_combinational();
  void protocol(const Sample &s);
  void post(const Sample &s);
  void watchdog();
  void start_axi();

  VerilatedContext *context_ = nullptr;
  Vjf_shp_top *top_ = nullptr;
  bool trace_ = false;
  bool stopped_ = false;

  // Reset and initialization
  int  reset_low_ = 0;
  bool in_reset_ = false;
  bool init_done_ = false;
  uint64_t reset_release_cycle_ = 0;
  bool init_overrun_reported_ = false;

  // Time in hundredths of a nanosecond beyond time_now
  uint32_t time_fraction_ = 0;

  // Enqueue driver
  std::deque<uint64_t> enq_queue_;
  bool enq_presenting_ = false;
  bool enq_paused_ = false;
  uint32_t next_handle_ = 1;

  // Register master, one access at a time
  std::deque<AxiHandle> axi_queue_;
  AxiHandle axi_op_;

  // Previous outputs for the stability rules
  bool prev_rsp_hold_ = false;
  uint64_t prev_rsp_data_ = 0;
  uint64_t rsp_first_valid_ = 0;
  bool prev_deq_hold_ = false;
  uint64_t prev_deq_data_ = 0;
  uint32_t prev_deq_user_ = 0;
  bool prev_b_hold_ = false;
  int prev_bresp_ = 0;
  bool prev_r_hold_ = false;
  uint32_t prev_rdata_ = 0;
  int prev_rresp_ = 0;

  // Driven values of the current cycle
  bool drive_rsp_ready_ = false;
  bool drive_deq_ready_ = false;
  bool drive_bready_ = false;
  bool drive_rready_ = false;

  std::vector<std::string> messages_;
};

// Register of a test: name, body
using TestBody = std::function<void(Harness &)>;
std::map<std::string, TestBody> &test_table();

struct TestRegistration {
  TestRegistration(const char *name, TestBody body) { test_table()[name] = body; }
};

#define SHP_TEST(name)                                                  \
  static void test_##name(jf_shp::Harness &h);                          \
  static jf_shp::TestRegistration register_##name(#name, test_##name);  \
  static void test_##name(jf_shp::Harness &h)

}  // namespace jf_shp

#endif
