// ============================================================================
// jf_model.h : transaction-level reference model of jf_pifo_top
// ============================================================================

#ifndef JF_MODEL_H
#define JF_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace jf {

// ============================================================================
// Build sizes and codes
// ============================================================================

struct Sizes {
  int queues;
  int queue_aw;
  int descs;
  int index_w;
  int tree_entries;
  int init_cycles;
  int stale_limit() const { return tree_entries - queues; }
};

Sizes full_sizes();
Sizes small_sizes();

enum Status : int {
  ST_ACCEPT     = 0,
  ST_QUEUE_FULL = 1,
  ST_STORE_FULL = 2,
  ST_BAD_QUEUE  = 3,
  ST_DISABLED   = 4
};

enum Policy : int {
  POL_HOST = 0,
  POL_SP   = 1,
  POL_WFQ  = 2,
  POL_EDF  = 3,
  POL_SRPT = 4
};

enum TreeOp : int {
  OP_PUSH    = 1,
  OP_POP     = 2,
  OP_REPLACE = 3
};

enum Clamp : int {
  CLAMP_NONE = 0,
  CLAMP_LOW  = 1,
  CLAMP_HIGH = 2
};

enum QopField : int {
  QF_CTRL    = 0,
  QF_COST    = 1,
  QF_BUDGET  = 2,
  QF_CAP     = 3,
  QF_DEPTH   = 4,
  QF_RECHECK = 7
};

enum QopStatus : int {
  QOP_OK      = 0,
  QOP_PENDING = 1,
  QOP_REFUSED = 2
};

enum Reg : uint32_t {
  REG_ID           = 0x000,
  REG_STATUS       = 0x004,
  REG_CONTROL      = 0x008,
  REG_POLICY       = 0x00C,
  REG_QUEUE_COUNT  = 0x010,
  REG_CREDIT_LIMIT = 0x014,
  REG_CREDIT_BAL   = 0x018,
  REG_WFQ_SHIFT    = 0x01C,
  REG_WINDOW_BASE  = 0x020,
  REG_ERROR        = 0x024,
  REG_FREE_COUNT   = 0x028,
  REG_TREE_COUNT   = 0x02C,
  REG_CNT_ACCEPTED = 0x040,
  REG_CNT_QFULL    = 0x044,
  REG_CNT_SFULL    = 0x048,
  REG_CNT_BADQ     = 0x04C,
  REG_CNT_DISABLED = 0x050,
  REG_CNT_POPS     = 0x054,
  REG_CNT_STALE    = 0x058,
  REG_CNT_CLAMPS   = 0x05C,
  REG_CNT_FLUSHED  = 0x060,
  REG_QSEL         = 0x080,
  REG_QCTRL        = 0x084,
  REG_QCOST        = 0x088,
  REG_QBUDGET      = 0x08C,
  REG_QCAP         = 0x090,
  REG_QDEPTH       = 0x094,
  REG_QDROPS       = 0x098,
  REG_QPOPS        = 0x09C
};

constexpr uint32_t ID_VALUE          = 0x4A460101u;
constexpr uint32_t DEFAULT_CREDITS   = 1024;
constexpr int      WINDOW_SPAN       = 32767;
constexpr int      SP_WINDOW_SPAN    = 4095;
constexpr int      SRPT_MAX          = 32767;
constexpr int      CREDIT_FLOOR      = -768;
constexpr int      COMMIT_DELAY      = 5;
constexpr int      FREE_DELAY        = 4;
constexpr int      QOP_RESPONSE_MAX  = 4;
constexpr int      DEQ_FIFO_BEATS    = 8;
constexpr uint32_t ROUND_MASK        = (1u << 29) - 1;
constexpr size_t   HISTORY_DEPTH     = 256;
constexpr uint64_t READ_SLACK        = 8;
constexpr size_t   POLICY_SETTLE     = 8;
constexpr uint64_t WALK_SLACK        = 96;
constexpr uint64_t ARRIVAL_WAIT_MAX  = 128;

// ============================================================================
// Beat fields
// ============================================================================

struct EnqFields {
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint32_t host_rank;
  uint32_t reserved;
};

EnqFields decode_enq(uint64_t data);
uint64_t  encode_enq(uint32_t queue, uint32_t length, uint32_t handle, uint32_t host_rank,
                     uint32_t reserved = 0);
uint32_t  units_of(uint32_t length);

struct DeqFields {
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint32_t key;
  uint32_t reserved;
};

DeqFields decode_deq(uint64_t data);

struct RspFields {
  uint32_t handle;
  uint32_t queue;
  uint32_t status;
  uint32_t reserved;
};

RspFields decode_rsp(uint64_t data);

// Credit rule. A pop is granted while the balance is above zero, and a
// return is capped at the limit before the debit of the same cycle.
inline bool credit_grants(int64_t balance) { return balance > 0; }
inline int64_t credit_next(int64_t balance, int64_t returned, int64_t limit, int64_t debit) {
  return (balance + returned < limit ? balance + returned : limit) - debit;
}

// Modular order helpers
bool key_less(uint32_t a, uint32_t b, bool sp);
int32_t sdiff16(uint32_t a, uint32_t b);
int32_t sdiff13(uint32_t a, uint32_t b);
int32_t sdiff29(uint32_t a, uint32_t b);
int32_t sdiff32(uint32_t a, uint32_t b);

// ============================================================================
// Model state
// ============================================================================

struct Descriptor {
  uint64_t id;
  uint32_t queue;
  uint32_t handle;
  uint32_t length;
  uint32_t units;
  uint32_t wide;
  uint32_t host_rank;
  uint64_t accept_cycle;
  uint64_t commit_cycle;
  int64_t  index;
};

struct TreeEntry {
  uint32_t key;
  uint32_t queue;
  uint32_t gen;
  uint32_t index;
  uint32_t wide;
  int64_t  order;
  uint64_t inserted;
  uint64_t seq;
  bool     has_desc;
  uint64_t desc_id;
};

struct HeadArrival {
  uint32_t queue;
  uint32_t gen;
  uint64_t desc_id;
  uint32_t wide;
  uint64_t commit_cycle;
};

// Copies cheaply when empty, which keeps model checkpoints small
template <typename T>
class Fifo {
public:
  bool empty() const { return head_ == items_.size(); }
  size_t size() const { return items_.size() - head_; }
  T &front() { return items_[head_]; }
  const T &front() const { return items_[head_]; }
  T &back() { return items_.back(); }
  const T &operator[](size_t i) const { return items_[head_ + i]; }
  void push_back(const T &item) { items_.push_back(item); }
  void pop_front() {
    head_++;
    if (head_ == items_.size()) {
      items_.clear();
      head_ = 0;
    } else if (head_ > 64 && head_ * 2 > items_.size()) {
      items_.erase(items_.begin(), items_.begin() + head_);
      head_ = 0;
    }
  }
  void clear() {
    items_.clear();
    head_ = 0;
  }

private:
  std::vector<T> items_;
  size_t head_ = 0;
};

struct QueueState {
  Fifo<Descriptor> fifo;
  uint64_t backlog_units   = 0;
  bool     enabled         = true;
  bool     held_enable     = false;
  bool     flushing        = false;
  uint32_t cls             = 0;
  uint32_t cost            = 1;
  uint32_t budget          = 0;
  uint32_t cap             = 0xFFFF;
  uint32_t gen             = 0;
  uint32_t stale_made      = 0;
  uint32_t stale_dropped   = 0;
  uint32_t last_finish     = 0;
  uint32_t last_round      = 0;
  uint32_t drops           = 0;
  uint32_t pops_decided    = 0;
  uint32_t pops_sent       = 0;
  int      popped_now      = 0;
  uint64_t last_pop_cycle  = UINT64_MAX;
  uint64_t disable_cycle   = UINT64_MAX;
  bool     last_pop_live   = false;
};

struct Window {
  uint32_t base = 0;
  uint32_t high = 0;
  bool     empty = true;
  std::array<uint32_t, 8> rb{};
  std::array<uint32_t, 8> rh{};
  std::array<uint32_t, 8> n{};
  uint32_t count = 0;
};

struct Counters {
  uint32_t accepted = 0;
  uint32_t qfull    = 0;
  uint32_t sfull    = 0;
  uint32_t badq     = 0;
  uint32_t disabled = 0;
  uint32_t pops     = 0;
  uint32_t sent     = 0;
  uint32_t stale    = 0;
  uint32_t clamps   = 0;
  uint32_t flushed  = 0;
};

// Register values that a read may return anywhere in its window
struct Snapshot {
  uint64_t cycle        = 0;
  Counters counters;
  uint32_t tree_count   = 0;
  uint32_t root         = 0;
  bool     tree_nonempty = false;
  uint32_t free_low     = 0;
  uint32_t free_high    = 0;
  bool     drained      = false;
};

struct ExpectedResponse {
  uint32_t handle;
  uint32_t queue;
  uint32_t status;
  uint64_t accept_cycle;
  uint64_t commit_cycle;
  bool     speculative;
};

struct ExpectedBeat {
  uint32_t queue;
  uint32_t length;
  uint32_t handle;
  uint32_t key;
  uint32_t units;
  uint32_t cls;
  uint64_t accept_cycle;
  uint64_t pop_cycle;
  uint64_t first_valid = 0;
  bool     seen_valid  = false;
};

// One debit timing that the rules allow
struct CreditVariant {
  int64_t  balance;
  int      delay;
  bool     ok;
  std::deque<int64_t> history;
};

struct PendingWalk {
  uint32_t queue;
  uint32_t snapshot;
  uint64_t commit_cycle;
  uint64_t deadline;
};

struct QopRequest {
  uint32_t queue;
  int      field;
  bool     write;
  uint32_t wdata;
  uint64_t issue_cycle;
};

struct QopResult {
  bool     done    = false;
  uint32_t rdata   = 0;
  int      status  = QOP_OK;
  uint64_t cycle   = 0;
};

struct GlobalWrite {
  uint32_t addr;
  uint32_t data;
  uint64_t effect_cycle;
  uint64_t token;
};

// ============================================================================
// Model
// ============================================================================

class Model {
public:
  explicit Model(const Sizes &sizes);

  void reset(uint64_t cycle);
  void set_init_done(uint64_t cycle);
  bool init_done() const { return init_done_; }

  // Port and monitor events of the current cycle, then end_cycle
  void begin_cycle(uint64_t cycle);
  void enq_accept(uint64_t data, uint64_t time_ns);
  void tree_op(int kind, uint64_t entry, int clamp, uint64_t pop_entry);
  void qop_commit(uint32_t queue, int field, bool write, uint32_t wdata, int status);
  void credit_return(uint32_t count);
  void end_cycle();

  // Checks of port outputs
  void check_response(uint64_t data, uint64_t cycle);
  void deq_valid_seen(uint64_t data, uint64_t cycle);
  void check_deq(uint64_t data, uint64_t cycle);

  // Register accesses: returns the expected response code for global accesses
  // and queues a per-queue operation otherwise
  struct WriteOutcome {
    int  bresp;
    bool per_queue;
    uint64_t token;
  };
  WriteOutcome reg_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle);
  void reg_write_response(uint32_t addr, uint64_t bvalid_cycle, const WriteOutcome &outcome);
  struct ReadOutcome {
    int  rresp;
    bool per_queue;
    uint64_t token;
  };
  ReadOutcome reg_read_request(uint32_t addr, uint64_t cycle);
  void check_read(uint32_t addr, uint32_t data, int rresp, const ReadOutcome &outcome,
                  uint64_t request_cycle, uint64_t response_cycle);
  const QopResult *qop_result(uint64_t token) const;

  // STORE_FULL against ACCEPT is open while a recently freed entry may or may
  // not be allocatable. The model then assumes ACCEPT and asks its owner to
  // replay from a checkpoint when the response shows STORE_FULL.
  bool commit_may_be_open() const;
  bool speculated = false;
  bool rollback_wanted = false;
  uint64_t rollback_accept_cycle = 0;
  uint32_t rollback_status = 0;
  std::map<uint64_t, uint32_t> known_status;
  std::set<uint64_t> open_beats;

  // Results
  std::deque<ExpectedResponse> expected_rsp;
  std::deque<ExpectedBeat>     expected_deq;
  Counters counters;
  uint64_t errors = 0;
  std::vector<std::string> messages;
  std::map<std::string, uint64_t> cover;
  void fail(const char *format, ...);
  void note(const std::string &name, uint64_t amount = 1) { cover[name] += amount; }
  uint64_t cover_count(const std::string &name) const {
    auto it = cover.find(name);
    return it == cover.end() ? 0 : it->second;
  }

  // Introspection for tests and figures
  const Sizes &sizes() const { return sizes_; }
  const Window &window() const { return force_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t policy() const { return policy_; }
  bool drain() const { return drain_; }
  uint32_t queue_count() const { return queue_count_; }
  const QueueState &queue(uint32_t q) const { return queues_[q]; }
  size_t tree_size() const { return tree_.size(); }
  size_t arrivals_waiting() const { return arrivals_.size(); }
  uint64_t queued() const { return queued_; }
  bool drained_now() const;
  bool idle() const;
  uint64_t walks_pending() const { return walks_.size(); }
  uint64_t live_pops_total = 0;
  uint64_t stale_pops_total = 0;
  uint64_t ops_total = 0;
  uint64_t last_pop_cycle = 0;
  int64_t  units_sent = 0;
  int64_t  credits_returned = 0;
  int64_t  credit_base = DEFAULT_CREDITS;
  uint64_t max_walk_wait = 0;
  uint64_t max_latency = 0;
  bool trace = false;

  uint32_t stale_total() const;
  int      best_visible_class() const;
  uint32_t visible_classes() const;
  uint32_t credit_limit() const { return credit_limit_; }

  // Debit delays, in cycles after the pop, that have matched the block
  std::vector<int> debit_delays() const {
    std::vector<int> delays;
    for (const CreditVariant &v : credit_variants_)
      if (v.ok) delays.push_back(v.delay);
    return delays;
  }

  // Log of live pops for fidelity figures
  struct PopRecord {
    uint64_t cycle;
    uint32_t queue;
    uint32_t handle;
    uint32_t key;
    int      best_class;
    uint64_t inserted;
    uint32_t classes;
  };
  struct SentRecord {
    uint64_t cycle;
    uint32_t queue;
    uint32_t handle;
    uint32_t length;
    uint64_t accept_cycle;
  };
  bool record_pops = false;
  std::vector<PopRecord> pop_log;
  std::vector<SentRecord> sent_log;

  // Log of tree inserts with the window that clamped them
  struct InsertRecord {
    uint64_t cycle;
    int      kind;
    uint32_t queue;
    uint32_t wide;
    uint32_t clamped;
    uint32_t key;
    int      clamp;
    bool     empty;
    bool     stale_pop;
    bool     last_pop;
    uint32_t base;
    uint32_t high;
  };
  bool record_inserts = false;
  std::vector<InsertRecord> insert_log;

private:
  struct PendingBeat {
    uint64_t data;
    uint64_t time_ns;
    uint64_t accept_cycle;
  };

  Sizes sizes_;
  uint64_t cycle_ = 0;
  bool init_done_ = false;
  uint64_t next_desc_id_ = 1;
  uint64_t next_seq_ = 1;
  uint64_t next_token_ = 1;

  // Global registers
  uint32_t policy_       = POL_HOST;
  bool     drain_        = false;
  uint32_t queue_count_  = 0;
  uint32_t credit_limit_ = DEFAULT_CREDITS;
  uint32_t wfq_shift_    = 0;
  uint32_t qsel_         = 0;
  uint32_t error_        = 0;
  std::vector<GlobalWrite> global_writes_;

  std::vector<QueueState> queues_;
  uint64_t queued_ = 0;

  // Ideal PIFO
  using TreeMap = std::multimap<int64_t, TreeEntry>;
  TreeMap tree_;
  // Iterators into tree_ do not survive a copy of the model, so a copy starts
  // with an empty index that is rebuilt on first use
  struct EntryIndex {
    std::unordered_map<uint64_t, TreeMap::iterator> map;
    bool valid = true;
    EntryIndex() = default;
    EntryIndex(const EntryIndex &) : valid(false) {}
    EntryIndex &operator=(const EntryIndex &) {
      map.clear();
      valid = false;
      return *this;
    }
  };
  mutable EntryIndex entry_index_;
  void ensure_index() const;
  uint64_t last_insert_cycle_ = UINT64_MAX;
  uint64_t last_insert_pack_  = 0;
  uint64_t turn_pop_cycle_    = UINT64_MAX;
  uint64_t pack(uint32_t key, uint32_t queue, uint32_t gen, uint32_t index) const {
    return (uint64_t(key) << 48) | (uint64_t(queue) << 20) | (uint64_t(gen) << 18) |
           uint64_t(index);
  }
  void tree_insert(const TreeEntry &entry);
  void tree_erase(TreeMap::iterator it);
  const TreeEntry *young_entry() const;
  int64_t order_ref_ = 0;
  std::array<int64_t, 8> order_ref_sp_{};
  int64_t order_of(uint32_t key, bool sp);
  TreeMap::iterator find_entry(uint32_t key, uint32_t queue, uint32_t gen, uint32_t index);

  // Window registers, which take in each cycle's op a cycle late, and the
  // window in force, which adds the entry of the previous cycle
  Window window_;
  Window force_;
  std::array<Window, 16> window_history_;
  const Window &window_during(uint64_t cycle) const;

  struct WindowOp {
    bool      sp          = false;
    bool      empty_start = true;
    bool      inserted    = false;
    TreeEntry entered;
    bool      popped      = false;
    TreeEntry taken;
    bool      have_root   = false;
    TreeEntry root;
    bool      have_young  = false;
    TreeEntry young;
  };
  WindowOp window_op_;
  void end_window_cycle(const WindowOp &op);
  void window_in_force();

  std::deque<HeadArrival> arrivals_;
  std::deque<PendingBeat> pipeline_;
  // Wide ranks of the last two head arrivals that entered the tree, oldest
  // first, with their insert cycles
  std::array<std::pair<uint64_t, uint32_t>, 2> arrivals_entered_{};
  std::deque<PendingWalk> walks_;
  uint64_t walker_free_at_ = 0;
  std::deque<std::pair<uint64_t, uint32_t>> recent_frees_;
  std::deque<std::pair<uint64_t, uint32_t>> recent_walk_returns_;
  uint64_t walk_held_ = 0;

  std::unordered_map<uint32_t, uint64_t> index_owner_;
  std::vector<uint16_t> entries_by_gen_;
  std::vector<uint16_t> arrivals_by_gen_;
  std::vector<uint32_t> touched_;
  size_t size_at_start_ = 0;
  std::vector<GlobalWrite> pending_global_;

  // Per-queue counter changes, to rebuild QDROPS and QPOPS at past cycles
  struct CountChange {
    uint64_t cycle;
    uint32_t queue;
    uint32_t drops;
    uint32_t decided;
    uint32_t sent;
  };
  std::deque<CountChange> count_log_;
  uint32_t count_at(uint32_t q, uint64_t cycle, int which, uint32_t now) const;

  // Events of the cycle
  bool have_tree_op_ = false;
  int  op_kind_ = 0;
  uint64_t op_entry_ = 0;
  int  op_clamp_ = 0;
  uint64_t op_pop_entry_ = 0;
  bool have_qop_ = false;
  uint32_t qop_queue_ = 0;
  int  qop_field_ = 0;
  bool qop_write_ = false;
  uint32_t qop_wdata_ = 0;
  int  qop_status_ = 0;
  uint32_t credit_in_ = 0;
  int  last_op_kind_ = 0;

  // Per-queue operations
  std::deque<std::pair<uint64_t, QopRequest>> qop_requests_;
  std::map<uint64_t, QopResult> qop_results_;

  // Credits
  std::vector<CreditVariant> credit_variants_;
  std::deque<int64_t> debit_history_;
  bool credit_failed_ = false;
  bool pop_now_ = false;
  uint32_t live_units_now_ = 0;
  void credit_reset(uint32_t limit);
  void credit_step();

  // Register history
  std::deque<Snapshot> history_;
  Snapshot snapshot_now() const;

  // Steps of end_cycle
  void apply_global_writes();
  void process_qop();
  void process_tree_op();
  void process_commit();
  void update_window(const WindowOp &op);
  void note_window_lag(uint32_t wide, int clamp);
  void clamp_against(const Window &w, uint32_t wide, uint32_t &wide_out, uint32_t &key_out,
                     int &clamp_out) const;
  void clamp_entry(uint32_t wide, uint32_t &wide_out, uint32_t &key_out, int &clamp_out) const;
  uint32_t rank_of(const EnqFields &beat, uint64_t time_ns, bool head_pre, uint32_t q,
                   const Window &w);
  void check_invariants(uint32_t q);
  void check_span();
  bool enable_refused(uint32_t q) const;
  uint32_t decode_key(uint64_t entry) const;
  uint32_t decode_queue(uint64_t entry) const;
  uint32_t decode_gen(uint64_t entry) const;
  uint32_t decode_index(uint64_t entry) const;
  uint32_t read_qop_value(uint32_t q, int field) const;
  int64_t  sure_free() const;
  int64_t  maybe_free() const;
  void     flush_queue(uint32_t q, uint32_t snapshot);
  uint32_t occupancy(uint32_t q) const;
  uint32_t root_key() const;
  uint32_t unwrap_base(uint32_t key, uint32_t base) const;
};

}  // namespace jf

#endif
