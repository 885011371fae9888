// ============================================================================
// jf_harness.h : Verilator testbench of jf_pifo_top
// ============================================================================

#ifndef JF_HARNESS_H
#define JF_HARNESS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "jf_checker.h"

class Vjf_pifo_top;
class VerilatedContext;

namespace jf {

#ifdef JF_CFG_SMALL
inline Sizes build_sizes() { return small_sizes(); }
constexpr bool SMALL_BUILD = true;
#else
inline Sizes build_sizes() { return full_sizes(); }
constexpr bool SMALL_BUILD = false;
#endif

// ============================================================================
// Stimulus settings
// ============================================================================

// MAC_NONE holds every return until the mode changes back to MAC_DELAY
enum MacMode {
  MAC_DELAY,
  MAC_RATE,
  MAC_NONE
};

struct Knobs {
  double   enq_valid       = 1.0;
  double   rsp_ready       = 1.0;
  double   deq_ready       = 1.0;
  double   axi_valid       = 1.0;
  double   axi_ready       = 1.0;
  int      mac_mode        = MAC_DELAY;
  int      mac_delay_min   = 2;
  int      mac_delay_max   = 24;
  double   mac_bytes_cycle = 69.45;
  int      probe_every     = 16;
  bool     random_idle_data = true;
};

struct AxiOp {
  bool     write  = false;
  uint32_t addr   = 0;
  uint32_t data   = 0;
  uint32_t strb   = 0xF;
  bool     urgent = false;
  bool     aw_valid = false;
  bool     aw_done  = false;
  bool     w_valid  = false;
  bool     w_done   = false;
  bool     ar_valid = false;
  bool     ar_done  = false;
  bool     outcome_ready = false;
  Model::WriteOutcome write_outcome{0, false, 0};
  Model::ReadOutcome  read_outcome{0, false, 0};
  uint64_t start_cycle    = 0;
  uint64_t request_cycle  = 0;
  uint64_t response_cycle = 0;
  bool     response_seen  = false;
  bool     done  = false;
  bool     lost  = false;
  uint32_t rdata = 0;
  int      resp  = 0;
};

using AxiHandle = std::shared_ptr<AxiOp>;

struct MacPacket {
  uint32_t queue;
  uint32_t handle;
  uint32_t length;
  uint32_t units;
  uint64_t accept_cycle;
  double   bytes_left;
};

struct Departure {
  uint32_t queue;
  uint32_t handle;
  uint64_t accept_cycle;
  uint64_t done_cycle;
};

MacPacket mac_packet(uint32_t queue, uint32_t handle, uint32_t length, uint64_t accept_cycle);

// Transmit FIFO and wire of the MAC model. The fidelity test replays its
// reference schedulers through this same class.
class MacWire {
public:
  void clear();
  void push(const MacPacket &packet) { line_.push_back(packet); }
  bool idle() const { return line_.empty(); }

  // Drains one cycle and returns the units of the packets that left
  uint32_t drain(double bytes_per_cycle, uint64_t cycle, std::vector<Departure> *departures);

private:
  std::deque<MacPacket> line_;
  double budget_ = 0;
};

// Credit strobe of one cycle, at most 255 units taken from the pool
uint32_t mac_credit_strobe(uint64_t &pool);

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
  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what);

  // Reset with first-cycle probes on every port
  void reset(int low_cycles = 4, bool probe = true);
  void assert_reset_now(int low_cycles);
  bool in_init() const { return in_reset_ || !init_done_; }

  // Enqueue stream
  uint32_t send(uint32_t queue, uint32_t length, uint32_t host_rank = 0, uint32_t reserved = 0);
  void send_handle(uint32_t queue, uint32_t length, uint32_t handle, uint32_t host_rank,
                   uint32_t reserved = 0);
  size_t enq_waiting() const { return enq_queue_.size(); }
  void pause_enqueue(bool pause) { enq_paused_ = pause; }

  // Register access
  AxiHandle axi_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool urgent = false);
  AxiHandle axi_read(uint32_t addr, bool urgent = false);
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, int *resp = nullptr);
  int write_quiet(uint32_t addr, uint32_t data);
  void qwrite(uint32_t queue, uint32_t addr, uint32_t data);
  uint32_t qread(uint32_t queue, uint32_t addr);
  bool set_policy(uint32_t policy);
  bool axi_idle() const { return !axi_write_ && !axi_read_ && axi_queue_.empty(); }
  bool parallel_axi = false;
  uint32_t probe_qsel = 0;

  // Only the reset tests fail on a port that misses the first cycle after
  // INIT_DONE, so one fault does not fail every test
  bool strict_first_cycle = false;

  // Credits
  void mac_return(uint32_t units) { mac_pool_ += units; }
  std::vector<Departure> departures;
  bool record_departures = false;

  // Beats taken on the dequeue stream, as the port carried them
  std::vector<DeqFields> dequeued;
  bool record_dequeued = false;

  // End of test
  bool settle(uint64_t limit = 200000);
  int finish();
  void fail(const char *format, ...);
  void metric(const std::string &line);
  void require_cover(const std::string &name, uint64_t minimum = 1);

  // Refill paths of the tree's POP and REPLACE ops, from the tree monitor. A
  // pop follows the same path when it refills from the node of the first RAM
  // level that the previous pop refilled from.
  struct TreePath {
    uint64_t pops = 0;
    uint64_t same = 0;
    int      last = -1;
    void pop(int node) {
      pops++;
      if (node >= 0 && node == last) same++;
      last = node;
    }
  } tree_path;

  Checker checker;
  Model &model() { return checker.model(); }
  Knobs knobs;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t time_base = 1000000;
  uint64_t time_ns() const { return time_base + (cycle * 2778) / 1000; }
  std::string test_name;
  uint64_t seed;
  uint64_t resets = 0;
  uint64_t errors = 0;
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  uint64_t pick(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng);
  }
  Vjf_pifo_top *dut() { return top_; }
  bool enq_fired_now = false;
  uint64_t cycles_arg = 0;
  std::string workload_arg;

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
  Sample sample();
  void probe_combinational();
  void protocol(const Sample &s);
  void post(const Sample &s);
  void mac_cycle();
  void start_axi();

  VerilatedContext *context_ = nullptr;
  Vjf_pifo_top *top_ = nullptr;

  bool trace_ = false;
  int  reset_low_ = 0;
  bool in_reset_ = false;
  bool init_done_ = false;
  uint64_t reset_release_cycle_ = 0;
  bool init_overrun_reported_ = false;

  struct EnqItem {
    uint64_t data;
  };
  std::deque<EnqItem> enq_queue_;
  bool enq_presenting_ = false;
  bool enq_paused_ = false;
  uint32_t next_handle_ = 1;

  std::deque<AxiHandle> axi_queue_;
  AxiHandle axi_write_;
  AxiHandle axi_read_;

  // MAC model
  std::deque<std::pair<uint64_t, uint32_t>> mac_due_;
  MacWire mac_wire_;
  uint64_t mac_pool_ = 0;
  uint32_t mac_count_now_ = 0;

  // Previous outputs for the stability rules
  bool prev_rsp_hold_ = false;
  uint64_t prev_rsp_data_ = 0;
  bool prev_deq_hold_ = false;
  uint64_t prev_deq_data_ = 0;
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

  std::vector<std::string> metrics_;
  std::vector<std::string> harness_messages_;
};

// Register of a test: name, body
using TestBody = std::function<void(Harness &)>;
std::map<std::string, TestBody> &test_table();

struct TestRegistration {
  TestRegistration(const char *name, TestBody body) { test_table()[name] = body; }
};

#define JF_TEST(name)                                                   \
  static void test_##name(jf::Harness &h);                              \
  static jf::TestRegistration register_##name(#name, test_##name);      \
  static void test_##name(jf::Harness &h)

}  // namespace jf

#endif
