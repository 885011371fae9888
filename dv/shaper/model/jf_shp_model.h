// ============================================================================
// jf_shp_model.h : transaction-level reference model of jf_shp_top
// ============================================================================

#ifndef JF_SHP_MODEL_H
#define JF_SHP_MODEL_H

#include <cstdint>
#include <algorithm>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jf_shaper_regs.h"

namespace jf_shp {

// ============================================================================
// Build sizes and rule constants
// ============================================================================

struct Sizes {
  uint32_t queues;
  uint32_t descs;
  uint32_t rows;
  uint32_t scrub_period;
  uint64_t head_visible_max;
};

Sizes full_sizes();
Sizes small_sizes();

enum Status : uint32_t {
  ST_ACCEPT     = JF_SHP_ST_ACCEPT,
  ST_QUEUE_FULL = JF_SHP_ST_QUEUE_FULL,
  ST_STORE_FULL = JF_SHP_ST_STORE_FULL,
  ST_BAD_QUEUE  = JF_SHP_ST_BAD_QUEUE,
  ST_DISABLED   = JF_SHP_ST_DISABLED
};

constexpr uint64_t COMMIT_DELAY         = 3;
constexpr uint64_t RSP_MIN_DELAY        = 4;
constexpr uint64_t POP_DELAY            = 6;
constexpr uint64_t DEQ_MIN_DELAY        = 7;
constexpr uint64_t FREE_DELAY           = 3;
constexpr uint64_t HEAD_VISIBLE_MIN     = 13;
// Longest head-arrival visibility bound of the two builds, for run lengths
constexpr uint64_t HEAD_VISIBLE_MAX     = 2535;
constexpr uint64_t REINSERT_VISIBLE_MIN = 16;
constexpr uint64_t REINSERT_VISIBLE_MAX = 144;
constexpr uint64_t ELIG_LAG             = 7;
constexpr uint64_t WALK_START           = 2;
constexpr uint64_t FLUSH_END_SLACK      = 48;
constexpr uint32_t FLUSH_SLOTS          = 8;
constexpr uint64_t FLUSH_ROW_REPEATS    = FLUSH_SLOTS - 1;
constexpr uint64_t TIME_STEP_MAX        = 4096;
constexpr uint64_t INIT_CYCLES_MAX      = 4200;
constexpr uint32_t CAP_MAX              = 16384;
constexpr uint64_t TAT_FRAC_BITS        = 12;
constexpr uint64_t TAT_LAG              = uint64_t(1) << 29;
constexpr size_t   TAT_CANDIDATES_MAX   = 8;
constexpr uint64_t LEVEL_SLACK          = 8;
constexpr uint64_t PAUSE_SLACK          = 8;

// ============================================================================
// Beat fields
// ============================================================================

struct EnqFields {
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint32_t rank;
  uint32_t reserved;
};

struct RspFields {
  uint32_t handle;
  uint32_t queue;
  uint32_t status;
  uint32_t reserved;
};

EnqFields decode_enq(uint64_t data);
uint64_t  encode_enq(uint32_t queue, uint32_t length, uint32_t handle, uint32_t rank,
                     uint32_t reserved = 0);
EnqFields decode_deq(uint64_t data);
RspFields decode_rsp(uint64_t data);
const char *status_name(uint32_t status);

// time_ns of every cycle since construction. Tests drive a strictly rising
// time, so a value of time_ns[31:0] names exactly one recent cycle.
class TimeLine {
public:
  void record(uint64_t cycle, uint64_t time_ns);
  uint64_t at(uint64_t cycle) const { return times_[cycle]; }
  uint64_t cycles() const { return times_.size(); }
  int64_t  cycle_of(uint32_t value) const;
  uint64_t reaching(uint64_t time_ns) const;

private:
  std::vector<uint64_t> times_;
};

// ============================================================================
// Model state
// ============================================================================

struct Descriptor {
  uint64_t id;
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint32_t rank;
  uint64_t accept_cycle;
};

// A register value with its recent writes. A write accepted in cycle from
// and answered in cycle to takes effect at one unknown cycle in between.
struct Setting {
  struct Change {
    uint32_t value;
    uint64_t from;
    uint64_t to;
  };
  uint32_t base = 0;
  std::vector<Change> changes;

  void reset(uint32_t value) {
    base = value;
    changes.clear();
  }
  void change(uint32_t value, uint64_t from, uint64_t to) { changes.push_back({value, from, to}); }
  uint32_t last() const { return changes.empty() ? base : changes.back().value; }
  std::vector<uint32_t> values(uint64_t x) const;
  bool sure(uint64_t x, uint32_t value) const {
    std::vector<uint32_t> v = values(x);
    return v.size() == 1 && v[0] == value;
  }
  void settle(uint64_t x);
};

// Theoretical arrival time in ns with 12 fraction bits, kept unwrapped
struct Tat {
  uint64_t value;
  bool     valid;
  bool operator<(const Tat &other) const {
    return valid != other.valid ? valid < other.valid : value < other.value;
  }
  bool operator==(const Tat &other) const {
    return valid == other.valid && (!valid || value == other.value);
  }
};

// One eligibility time an entry may carry. An immediate entry took a time_ns
// sample between its commit and its latest insertion.
struct Elig {
  bool     immediate;
  uint64_t time;
  size_t   tat;
};

enum EntryKind : int {
  ENTRY_HEAD     = 0,
  ENTRY_REINSERT = 1
};

struct Entry {
  uint64_t seq;
  uint32_t queue;
  uint32_t gen;
  uint32_t rank;
  int      kind;
  uint64_t made;
  uint64_t lo;
  uint64_t hi;
  std::vector<Elig> eligs;
  size_t   log;
};

struct QueueState {
  std::deque<Descriptor> fifo;
  bool     enabled  = false;
  bool     pending  = false;
  bool     flushing = false;
  uint64_t flush_until = 0;
  uint32_t gen  = 0;
  uint32_t cap  = CAP_MAX;
  Setting  gap;
  Setting  tau;
  std::vector<Tat> tats{Tat{0, false}};
  bool     tat_lost = false;
  uint64_t entry    = 0;
  uint32_t sent     = 0;
  uint32_t dropped  = 0;
  uint64_t pops     = 0;
};

struct Counters {
  uint32_t accepted  = 0;
  uint32_t qfull     = 0;
  uint32_t sfull     = 0;
  uint32_t badq      = 0;
  uint32_t disabled  = 0;
  uint32_t sent      = 0;
  uint32_t stale     = 0;
  uint32_t scrubbed  = 0;
  uint32_t flushed   = 0;
};

// A beat as accepted, waiting for its commit
struct PendingBeat {
  uint64_t data;
  uint64_t accept;
  bool     rsp_seen;
  uint32_t status;
};

// A dequeue beat as seen on the stream
struct PopSeen {
  uint64_t data;
  uint32_t tuser;
  uint64_t decision;
  uint64_t pop;
  uint64_t fire;
};

// A disable whose walker returns are not yet certain
struct Walk {
  uint64_t start;
  uint32_t count;
  uint64_t done;
  uint32_t used;
};

enum RegOpKind : int {
  OP_GLOBAL   = 0,
  OP_QSLOT    = 1,
  OP_QPACE    = 2,
  OP_QCOUNTER = 3,
  OP_ERROR    = 4,
  OP_READONLY = 5,
  OP_UNALIGNED = 6
};

struct RegOp {
  uint64_t id;
  bool     write;
  uint32_t addr;
  uint32_t data;
  uint32_t queue;
  int      kind;
  uint64_t start;
  uint64_t end      = UINT64_MAX;
  bool     applied  = false;
  bool     answered = false;
  uint32_t rdata    = 0;
  std::set<uint32_t> values;
  uint64_t low  = 0;
  uint64_t high = 0;
  bool     interval = false;
  bool     level    = false;
  bool     loose    = false;
  bool     checked  = false;
};

// ============================================================================
// Model
// ============================================================================

class Model {
public:
  Model(const Sizes &sizes, const TimeLine &time);

  // Port events, each with the cycle of its transfer
  void reset(uint64_t cycle);
  void init_done(uint64_t cycle);
  void enq_accept(uint64_t cycle, uint64_t data);
  void rsp_seen(uint64_t data, uint64_t first_valid);
  void deq_seen(uint64_t cycle, uint64_t data, uint32_t tuser, uint64_t first_valid);
  void deq_idle(uint64_t cycle) { deq_idle_ = std::max(deq_idle_, cycle); }

  // Register accesses, one at a time. The request returns the bresp or rresp
  // codes allowed (bit 0 OKAY, bit 2 SLVERR) and an id for the response.
  uint64_t write_request(uint32_t addr, uint32_t data, uint64_t cycle, int *allowed);
  void     write_response(uint64_t id, uint64_t cycle, int bresp);
  uint64_t read_request(uint32_t addr, uint64_t cycle, int *allowed);
  void     read_response(uint64_t id, uint64_t cycle, uint32_t data, int rresp);

  // Checks every cycle before now whose events are all known
  void advance(uint64_t now);

  // Outstanding work as seen at the ports
  uint64_t accepted_beats() const { return accepted_beats_; }
  uint64_t responses_seen() const { return responses_seen_; }
  uint64_t accept_responses() const { return accept_responses_; }
  uint64_t beats_sent() const { return beats_sent_; }
  uint64_t discarded() const { return discarded_; }
  uint64_t processed_until() const { return next_; }
  bool     caught_up(uint64_t now) const { return next_ >= now; }
  uint64_t queued() const { return queued_; }
  uint32_t qsel() const { return qsel_; }
  const QueueState &queue(uint32_t q) const { return queues_[q]; }
  size_t list_size() const { return list_.size(); }
  uint64_t stale_made() const { return stale_made_; }
  uint64_t flush_bound() const {
    return 2 * uint64_t(sizes_.rows + FLUSH_ROW_REPEATS) * sizes_.scrub_period + FLUSH_END_SLACK;
  }
  size_t reads_unchecked() const {
    size_t count = 0;
    for (const RegOp &op : ops_)
      if (!op.write && !op.checked) count++;
    return count;
  }
  const Sizes &sizes() const { return sizes_; }

  // Checks and figures
  uint64_t errors = 0;
  std::vector<std::string> messages;
  std::map<std::string, uint64_t> cover;
  void fail(const char *format, ...);
  void note(const std::string &name) { cover[name]++; }
  uint64_t decisions = 0;
  uint64_t max_latency = 0;
  bool trace = false;

  // Decision cycles of sent beats, for the rate figures
  struct SentRecord {
    uint64_t decision;
    uint64_t accept;
    uint64_t first_valid;
    uint32_t queue;
  };
  std::vector<SentRecord> sent_log;

  // Stay of every list entry, kept while log_entries is set. An entry is
  // certainly visible from visible and eligible from elig_time, or at once
  // when immediate, and leaves with the EXTRACT selected in cycle taken.
  struct EntryRecord {
    uint32_t queue;
    uint64_t visible;
    bool     immediate;
    bool     timed;
    bool     sure;
    uint64_t elig_time;
    uint64_t taken;
  };
  bool log_entries = false;
  std::vector<EntryRecord> entry_log;
  uint64_t waits_from(const EntryRecord &r) const;

private:
  // Steps of one cycle
  bool cycle_known(uint64_t x) const;
  void step(uint64_t x, bool lenient);
  void commit_beat(uint64_t x, bool lenient);
  void pop_beat(uint64_t x, const PopSeen &seen);
  void settle_flushes(uint64_t x);
  void end_flush(uint32_t q);
  void observe_flush_end(const RegOp &op);
  void close_qop(uint64_t x);
  RegOp *open_qop(uint64_t x);
  void track_reads(uint64_t x, bool before_events);
  void wipe(uint64_t cycle);

  // Queue rules
  uint32_t status_of(const EnqFields &f, uint32_t queue_count, bool enabled, bool flushing,
                     uint32_t cap, bool store_has_room) const;
  void apply_qop(RegOp &op, uint64_t x);
  void disable_queue(uint32_t q, uint64_t x);
  void make_entry(uint32_t q, int kind, uint32_t rank, uint64_t x, uint64_t lo, uint64_t hi);
  bool surely_eligible(const Entry &e, uint64_t decision) const;
  bool surely_live(const Entry &e, uint64_t decision) const;
  bool lag_edge(const Entry &e, uint64_t decision) const;
  void check_order(const Entry &taken, uint64_t decision);
  uint32_t qctrl_value(uint32_t q) const;

  // Store accounting
  int64_t free_by_count(uint64_t x) const;
  uint64_t walk_possible(uint64_t x) const;
  void take_walk_entry(uint64_t x);

  // Registers
  int  classify(uint32_t addr, bool write, uint32_t queue) const;
  bool read_interval(uint32_t addr, uint32_t q, uint64_t &low, uint64_t &high) const;
  std::set<uint32_t> read_values(uint32_t addr, uint32_t q, uint64_t x) const;
  RegOp *find_op(uint64_t id);

  Sizes sizes_;
  const TimeLine &time_;
  uint64_t next_ = 0;
  bool     init_done_ = false;
  uint64_t init_cycle_ = 0;
  uint64_t next_desc_id_ = 1;
  uint64_t next_seq_ = 1;
  uint64_t next_op_id_ = 1;

  // Port observations not yet checked
  std::deque<PendingBeat> beats_;
  std::deque<PopSeen> pops_;
  uint64_t last_pop_ = 0;
  bool     any_pop_ = false;
  uint64_t accepted_beats_ = 0;
  uint64_t responses_seen_ = 0;
  uint64_t accept_responses_ = 0;
  uint64_t beats_sent_ = 0;
  uint64_t discarded_ = 0;
  uint64_t last_decision_ = 0;
  uint64_t deq_idle_ = 0;

  // Block state
  std::vector<QueueState> queues_;
  uint64_t queued_ = 0;
  std::map<uint64_t, Entry> list_;
  uint64_t stale_made_ = 0;
  std::deque<uint64_t> recent_frees_;
  std::deque<Walk> walks_;
  std::set<uint32_t> flushing_;
  Counters counters_;
  Setting  queue_count_;
  Setting  pause_;
  uint32_t qsel_ = 0;

  // Register accesses not yet closed
  std::deque<RegOp> ops_;

  // Bounds of LIST_COUNT and FREE_COUNT in the last cycles, whose timing
  // against commits and pops is not specified
  struct Level {
    uint64_t free_low;
    uint64_t free_high;
    uint64_t list_low;
    uint64_t list_high;
  };
  std::deque<Level> levels_;
};

}  // namespace jf_shp

#endif
