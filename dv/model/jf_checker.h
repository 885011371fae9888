// ============================================================================
// jf_checker.h : model runner with checkpoints and replay
// ============================================================================

#ifndef JF_CHECKER_H
#define JF_CHECKER_H

#include <deque>
#include <memory>

#include "jf_model.h"

namespace jf {

class Checker {
public:
  explicit Checker(const Sizes &sizes) : live_(sizes) {}

  Model &model() { return live_; }
  const Model &model() const { return live_; }
  bool speculating() const { return !checkpoints_.empty(); }
  uint64_t rollbacks = 0;
  uint64_t checkpoints_taken = 0;

  void reset(uint64_t cycle);
  void set_init_done(uint64_t cycle);
  void begin_cycle(uint64_t cycle);
  void enq_accept(uint64_t data, uint64_t time_ns);
  void tree_op(int kind, uint64_t entry, int clamp, uint64_t pop_entry);
  void qop_commit(uint32_t queue, int field, bool write, uint32_t wdata, int status);
  void credit_return(uint32_t count);
  void end_cycle();
  void check_response(uint64_t data, uint64_t cycle);
  void deq_valid_seen(uint64_t data, uint64_t cycle);
  void check_deq(uint64_t data, uint64_t cycle);
  Model::WriteOutcome reg_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle);
  void reg_write_response(uint32_t addr, uint64_t bvalid_cycle, const Model::WriteOutcome &outcome);
  Model::ReadOutcome reg_read_request(uint32_t addr, uint64_t cycle);
  void check_read(uint32_t addr, uint32_t data, int rresp, const Model::ReadOutcome &outcome,
                  uint64_t request_cycle, uint64_t response_cycle);

private:
  enum Kind {
    EV_RESET,
    EV_INIT_DONE,
    EV_BEGIN,
    EV_ENQ,
    EV_TREE,
    EV_QOP,
    EV_CREDIT,
    EV_END,
    EV_RSP,
    EV_DEQ_VALID,
    EV_DEQ,
    EV_WRITE,
    EV_WRITE_RSP,
    EV_READ,
    EV_READ_CHECK
  };

  struct Event {
    Kind     kind;
    uint64_t a = 0;
    uint64_t b = 0;
    uint64_t c = 0;
    uint64_t d = 0;
    uint64_t e = 0;
    int      f = 0;
    Model::WriteOutcome write_outcome{0, false, 0};
    Model::ReadOutcome  read_outcome{0, false, 0};
  };

  struct Checkpoint {
    Model    state;
    uint64_t position;
    uint64_t accept_cycle;
  };

  // Branches tried at one reset before the search gives up and fails
  static constexpr int SEARCH_BRANCHES = 4096;

  void run(const Event &event);
  void apply(const Event &event, uint64_t position);
  void apply_to(Model &m, const Event &event);
  void settle();
  void resolve_at_reset();
  bool search(Model state, size_t index, uint64_t base, int &budget,
              std::unique_ptr<Model> &found);

  Model live_;
  std::deque<Checkpoint> checkpoints_;
  std::deque<Event> log_;
  uint64_t log_start_ = 0;
  uint64_t next_position_ = 0;
  Model::WriteOutcome last_write_{0, false, 0};
  Model::ReadOutcome last_read_{0, false, 0};
};

}  // namespace jf

#endif
