// ============================================================================
// jf_checker.cpp : model runner with checkpoints and replay
// ============================================================================

#include "jf_checker.h"

#include <memory>

namespace jf {

// ============================================================================
// Event entry points
// ============================================================================

// A reset can cut off the response that would have settled an open outcome.
// The block still chose one outcome for each such beat, so the model keeps
// the branch in which those choices agree with every event before the reset.
void Checker::reset(uint64_t cycle) {
  if (!checkpoints_.empty()) resolve_at_reset();
  checkpoints_.clear();
  log_.clear();
  log_start_ = next_position_;
  live_.reset(cycle);
}

void Checker::resolve_at_reset() {
  const Checkpoint &front = checkpoints_.front();
  uint64_t base           = front.state.errors;
  size_t open             = checkpoints_.size();
  if (live_.errors == base) {
    live_.note("open_outcome_at_reset");
    return;
  }

  int budget = SEARCH_BRANCHES;
  std::unique_ptr<Model> found;
  search(front.state, size_t(front.position - log_start_), base, budget, found);
  if (found) {
    live_ = std::move(*found);
    live_.note("open_outcome_at_reset");
    live_.note("open_outcome_at_reset_store_full");
    return;
  }
  live_.note("open_outcome_at_reset");
  if (budget < 0)
    live_.fail("%zu STORE_FULL or ACCEPT outcomes open at a reset need more than %d branches",
               open, SEARCH_BRANCHES);
  else
    live_.fail("no choice of the %zu STORE_FULL or ACCEPT outcomes open at the reset agrees "
               "with the block, errors above are those of ACCEPT for every beat",
               open);
}

// Depth first over the open commits from log position `index`, ACCEPT before
// STORE_FULL. A branch ends at its first error.
bool Checker::search(Model state, size_t index, uint64_t base, int &budget,
                     std::unique_ptr<Model> &found) {
  while (index < log_.size()) {
    const Event &e = log_[index++];
    if (e.kind == EV_END && state.commit_may_be_open()) {
      Model other = state;
      state.end_cycle();
      if (state.speculated) {
        if (--budget < 0) return false;
        uint64_t accept = state.cycle() - COMMIT_DELAY;
        if (state.errors == base && !state.rollback_wanted &&
            search(std::move(state), index, base, budget, found))
          return true;
        if (budget < 0) return false;
        other.known_status[accept] = ST_STORE_FULL;
        other.end_cycle();
        state = std::move(other);
      }
    } else {
      apply_to(state, e);
    }
    // No response of an open beat lies in the log, so a rollback request
    // here means a response that no branch explains
    if (state.errors != base || state.rollback_wanted) return false;
  }
  found.reset(new Model(std::move(state)));
  return true;
}

void Checker::set_init_done(uint64_t cycle) {
  Event e{EV_INIT_DONE};
  e.a = cycle;
  run(e);
}

void Checker::begin_cycle(uint64_t cycle) {
  Event e{EV_BEGIN};
  e.a = cycle;
  run(e);
}

void Checker::enq_accept(uint64_t data, uint64_t time_ns) {
  Event e{EV_ENQ};
  e.a = data;
  e.b = time_ns;
  run(e);
}

void Checker::tree_op(int kind, uint64_t entry, int clamp, uint64_t pop_entry) {
  Event e{EV_TREE};
  e.a = uint64_t(kind);
  e.b = entry;
  e.c = uint64_t(clamp);
  e.d = pop_entry;
  run(e);
}

void Checker::qop_commit(uint32_t queue, int field, bool write, uint32_t wdata, int status) {
  Event e{EV_QOP};
  e.a = queue;
  e.b = uint64_t(field);
  e.c = write;
  e.d = wdata;
  e.f = status;
  run(e);
}

void Checker::credit_return(uint32_t count) {
  Event e{EV_CREDIT};
  e.a = count;
  run(e);
}

void Checker::end_cycle() { run(Event{EV_END}); }

void Checker::check_response(uint64_t data, uint64_t cycle) {
  Event e{EV_RSP};
  e.a = data;
  e.b = cycle;
  run(e);
}

void Checker::deq_valid_seen(uint64_t data, uint64_t cycle) {
  Event e{EV_DEQ_VALID};
  e.a = data;
  e.b = cycle;
  run(e);
}

void Checker::check_deq(uint64_t data, uint64_t cycle) {
  Event e{EV_DEQ};
  e.a = data;
  e.b = cycle;
  run(e);
}

Model::WriteOutcome Checker::reg_write(uint32_t addr, uint32_t data, uint32_t strb,
                                       uint64_t cycle) {
  Event e{EV_WRITE};
  e.a = addr;
  e.b = data;
  e.c = strb;
  e.d = cycle;
  run(e);
  return last_write_;
}

void Checker::reg_write_response(uint32_t addr, uint64_t bvalid_cycle,
                                 const Model::WriteOutcome &outcome) {
  Event e{EV_WRITE_RSP};
  e.a             = addr;
  e.b             = bvalid_cycle;
  e.write_outcome = outcome;
  run(e);
}

Model::ReadOutcome Checker::reg_read_request(uint32_t addr, uint64_t cycle) {
  Event e{EV_READ};
  e.a = addr;
  e.b = cycle;
  run(e);
  return last_read_;
}

void Checker::check_read(uint32_t addr, uint32_t data, int rresp,
                         const Model::ReadOutcome &outcome, uint64_t request_cycle,
                         uint64_t response_cycle) {
  Event e{EV_READ_CHECK};
  e.a            = addr;
  e.b            = data;
  e.f            = rresp;
  e.read_outcome = outcome;
  e.c            = request_cycle;
  e.d            = response_cycle;
  run(e);
}

// ============================================================================
// Speculation
// ============================================================================

void Checker::run(const Event &event) {
  uint64_t position = next_position_++;
  if (!checkpoints_.empty()) log_.push_back(event);
  apply(event, position);
  settle();
}

void Checker::apply_to(Model &m, const Event &e) {
  switch (e.kind) {
    case EV_RESET: m.reset(e.a); break;
    case EV_INIT_DONE: m.set_init_done(e.a); break;
    case EV_BEGIN: m.begin_cycle(e.a); break;
    case EV_ENQ: m.enq_accept(e.a, e.b); break;
    case EV_TREE: m.tree_op(int(e.a), e.b, int(e.c), e.d); break;
    case EV_QOP: m.qop_commit(uint32_t(e.a), int(e.b), e.c != 0, uint32_t(e.d), e.f); break;
    case EV_CREDIT: m.credit_return(uint32_t(e.a)); break;
    case EV_END: m.end_cycle(); break;
    case EV_RSP: m.check_response(e.a, e.b); break;
    case EV_DEQ_VALID: m.deq_valid_seen(e.a, e.b); break;
    case EV_DEQ: m.check_deq(e.a, e.b); break;
    case EV_WRITE: last_write_ = m.reg_write(uint32_t(e.a), uint32_t(e.b), uint32_t(e.c), e.d); break;
    case EV_WRITE_RSP: m.reg_write_response(uint32_t(e.a), e.b, e.write_outcome); break;
    case EV_READ: last_read_ = m.reg_read_request(uint32_t(e.a), e.b); break;
    case EV_READ_CHECK:
      m.check_read(uint32_t(e.a), uint32_t(e.b), e.f, e.read_outcome, e.c, e.d);
      break;
  }
}

void Checker::apply(const Event &e, uint64_t position) {
  if (e.kind != EV_END || !live_.commit_may_be_open()) {
    apply_to(live_, e);
    return;
  }
  Model copy = live_;
  live_.end_cycle();
  if (live_.speculated) {
    if (checkpoints_.empty()) {
      log_.clear();
      log_.push_back(e);
      log_start_ = position;
    }
    checkpoints_.push_back(Checkpoint{std::move(copy), position, live_.cycle() - COMMIT_DELAY});
    checkpoints_taken++;
  }
}

// A response that contradicts an assumed ACCEPT sends the model back to the
// checkpoint taken before that commit, which then replays every later event.
void Checker::settle() {
  while (live_.rollback_wanted) {
    uint64_t accept = live_.rollback_accept_cycle;
    uint32_t status = live_.rollback_status;
    live_.rollback_wanted = false;
    size_t which = 0;
    while (which < checkpoints_.size() && checkpoints_[which].accept_cycle != accept) which++;
    if (which == checkpoints_.size()) {
      live_.fail("response of the beat accepted in cycle %llu contradicts the model, "
                 "and no checkpoint holds it",
                 (unsigned long long)accept);
      break;
    }
    uint64_t start = checkpoints_[which].position;
    std::deque<Event> replay(log_.begin() + (start - log_start_), log_.end());
    Model restored = std::move(checkpoints_[which].state);
    checkpoints_.clear();
    log_.clear();
    live_ = std::move(restored);
    live_.known_status[accept] = status;
    rollbacks++;

    uint64_t position = start;
    while (!replay.empty()) {
      Event e = replay.front();
      replay.pop_front();
      if (!checkpoints_.empty()) log_.push_back(e);
      apply(e, position++);
      if (live_.rollback_wanted) {
        // A later open commit turned out the other way as well
        for (const Event &rest : replay) log_.push_back(rest);
        replay.clear();
        break;
      }
    }
  }

  while (!checkpoints_.empty() && !live_.open_beats.count(checkpoints_.front().accept_cycle))
    checkpoints_.pop_front();
  if (checkpoints_.empty()) {
    log_.clear();
  } else {
    uint64_t front = checkpoints_.front().position;
    while (log_start_ < front && !log_.empty()) {
      log_.pop_front();
      log_start_++;
    }
  }
}

}  // namespace jf
