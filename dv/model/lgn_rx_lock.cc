#include "lgn_rx_lock.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "lgn_header_model.h"
#include "lgn_rx_model.h"
#include "lgn_rx_stage_check.h"
#include "lgn_stage_sink.h"

namespace lgn {

namespace {

int32_t ahead(uint32_t later, uint32_t earlier) { return static_cast<int32_t>(later - earlier); }

const char *state_name(int state) {
  static const char *names[] = {"searching", "header", "locked", "holdover"};
  return state >= 0 && state < 4 ? names[state] : "?";
}

}  // namespace

const char *lock_cause_name(int cause) {
  static const char *names[] = {"none",         "bad run",  "phase jump",    "failed header",
                                "power drop",   "slip",     "missed frame", "late bad mark"};
  return cause >= 0 && cause <= CAUSE_LATE_BAD_MARK ? names[cause] : "?";
}

// inputs

void LockSupervisor::hardware_reset(long long cycle) {
  inputs_.clear();
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_RESET;
  queue(input);
}

void LockSupervisor::register_write(long long cycle, int addr, uint32_t data, int strobe) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_WRITE;
  input.a = addr;
  input.b = strobe;
  input.index = data;
  queue(input);
}

void LockSupervisor::pilot_report(long long cycle, int symbol, bool bad, bool jump) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_REPORT;
  input.a = symbol;
  input.b = bad;
  input.c = jump;
  queue(input);
}

void LockSupervisor::input_pair(long long cycle, uint32_t sidx, const int level[2]) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_PAIR;
  input.a = level[0];
  input.b = num_ant_ > 1 ? level[1] : level[0];
  input.index = sidx;
  queue(input);
}

void LockSupervisor::candidate_passed(long long cycle, uint32_t coarse_position,
                                      int symbol_period) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_CANDIDATE;
  input.a = symbol_period;
  input.index = coarse_position;
  queue(input);
}

void LockSupervisor::header_result(long long cycle, bool good) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_HEADER;
  input.a = good;
  queue(input);
}

void LockSupervisor::data_job(long long cycle, int symbol) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_JOB;
  input.a = symbol;
  queue(input);
}

void LockSupervisor::frame_end_by_count(long long cycle, uint32_t end_by_count, int log2n) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_END_BY_COUNT;
  input.a = log2n;
  input.index = end_by_count;
  queue(input);
}

void LockSupervisor::timeline_end(long long cycle, uint32_t end_by_count) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_TIMELINE_END;
  input.index = end_by_count;
  queue(input);
}

void LockSupervisor::frame_cut(long long cycle, int end_status) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_CUT;
  input.a = end_status;
  queue(input);
}

void LockSupervisor::datapath_reset(long long cycle) {
  Input input;
  input.cycle = cycle;
  input.kind = INPUT_DATAPATH_RESET;
  queue(input);
}

// inputs of one clock run in the order of their kind
void LockSupervisor::queue(const Input &input) {
  Input entry = input;
  entry.order = next_order_++;
  auto later = [](const Input &x, const Input &y) {
    if (x.cycle != y.cycle) return x.cycle < y.cycle;
    if (x.kind != y.kind) return x.kind < y.kind;
    return x.order < y.order;
  };
  inputs_.insert(std::upper_bound(inputs_.begin(), inputs_.end(), entry, later), entry);
  if (!paced_) run_until(input.cycle);
}

void LockSupervisor::run_until(long long cycle) {
  reached_ = std::max(reached_, cycle);
  while (!inputs_.empty() && inputs_.front().cycle <= reached_) {
    Input input = inputs_.front();
    inputs_.pop_front();
    apply(input);
  }
}

// state machine

void LockSupervisor::apply(const Input &input) {
  const long long cycle = input.cycle;
  switch (input.kind) {
    case INPUT_RESET:
      cfg_ = LockConfig();
      image_[0] = 0x20000600;
      image_[1] = 0x24;
      image_[2] = 0x600078;
      state_ = LOCK_SEARCHING;
      held_ = false;
      clear_frame();
      last_good_valid_ = false;
      timeline_ended_ = false;
      ended_locked_ = false;
      symbol_period_ = 0;
      drop_length_ = 0;
      pause_length_ = 0;
      drop_complete_valid_ = false;
      short_drop_valid_ = false;
      missed_running_ = false;
      break;
    case INPUT_WRITE:
      if (trace_)
        std::printf("lock: clock %lld write 0x%03x 0x%08x\n", cycle, input.a, input.index);
      write(input.a, input.index, input.b);
      break;
    case INPUT_PAIR: {
      const int level[2] = {input.a, input.b};
      sample(cycle, input.index, level);
      break;
    }
    case INPUT_REPORT:
      mark(cycle, input.a, input.b != 0, input.c != 0);
      break;
    case INPUT_CANDIDATE: {
      const uint32_t position = input.index;
      symbol_period_ = input.a;
      candidate_position_ = position;
      missed_running_ = false;
      drop_since_candidate_ =
          drop_complete_valid_ && ahead(drop_complete_index_, position) >= 0;
      if (held_ && last_good_valid_ &&
          ahead(last_good_end_, position) > (1 << last_good_log2n_) / 8)
        lose(cycle, CAUSE_SLIP);
      if (held_ && drop_since_candidate_) lose(cycle, CAUSE_POWER_DROP);
      timeline_ended_ = false;
      ended_locked_ = false;
      enter(cycle, LOCK_HEADER, CAUSE_NONE);
      break;
    }
    case INPUT_HEADER:
      bad_run_ = 0;
      latest_bad_ = false;
      frame_good_ = input.a != 0;
      if (!frame_good_) {
        lose(cycle, CAUSE_HEADER_FAIL);
        enter(cycle, LOCK_SEARCHING, CAUSE_NONE);
      } else if (drop_since_candidate_) {
        after_power_loss_ = true;
        loss_job_ = jobs_issued_;
        good_run_ = 0;
        enter(cycle, LOCK_HOLDOVER, CAUSE_POWER_DROP);
      } else {
        held_ = true;
        enter(cycle, LOCK_LOCKED, CAUSE_NONE);
      }
      frame_end_known_ = false;
      break;
    case INPUT_JOB:
      job_number_[input.a & 0xfff] = ++jobs_issued_;
      break;
    case INPUT_END_BY_COUNT:
      last_good_valid_ = true;
      last_good_end_ = input.index;
      last_good_log2n_ = input.a;
      frame_end_known_ = true;
      break;
    case INPUT_TIMELINE_END:
      last_good_valid_ = true;
      last_good_end_ = input.index;
      end_timeline(cycle);
      break;
    case INPUT_CUT:
      end_timeline(cycle);
      break;
    case INPUT_DATAPATH_RESET:
      release(cycle);
      clear_frame();
      timeline_ended_ = false;
      ended_locked_ = false;
      missed_running_ = false;
      drop_length_ = 0;
      pause_length_ = 0;
      drop_complete_valid_ = false;
      short_drop_valid_ = false;
      enter(cycle, LOCK_SEARCHING, CAUSE_NONE);
      break;
    default:
      break;
  }
}

void LockSupervisor::write(int addr, uint32_t data, int strobe) {
  uint32_t *field = nullptr;
  switch (addr & 0xffc) {
    case 0x030: field = &image_[0]; break;
    case 0x034: field = &image_[1]; break;
    case 0x038: field = &image_[2]; break;
    default: return;
  }
  for (int byte = 0; byte < 4; byte++) {
    if (!((strobe >> byte) & 1)) continue;
    const uint32_t mask = 0xffu << (8 * byte);
    *field = (*field & ~mask) | (data & mask);
  }
  cfg_.snr_low = image_[0] & 0xffff;
  cfg_.phase_jump = image_[0] >> 16;
  cfg_.recover_run = image_[1] & 15;
  cfg_.bad_run = (image_[1] >> 4) & 15;
  cfg_.floor = image_[2] & 0xff;
  cfg_.run = (image_[2] >> 16) & 0xfff;
}

// a frame's timeline ends normally or by a cut, and lock, if held, stays held
void LockSupervisor::end_timeline(long long cycle) {
  ended_locked_ = state_ == LOCK_LOCKED && held_;
  timeline_ended_ = true;
  if (ended_locked_) {
    missed_running_ = true;
    missed_count_ = 0;
    paused_total_ = 0;
    missed_period_ = symbol_period_;
  }
  enter(cycle, LOCK_SEARCHING, CAUSE_NONE);
}

void LockSupervisor::mark(long long cycle, int symbol, bool bad, bool jump) {
  counts_.reports++;
  if (symbol == 0) return;
  latest_bad_ = bad;

  if (held_) {
    if (jump) {
      lose(cycle, CAUSE_PHASE_JUMP);
    } else if (bad && timeline_ended_ && ended_locked_) {
      lose(cycle, CAUSE_LATE_BAD_MARK);
    } else if (bad) {
      if (++bad_run_ >= std::max(1, cfg_.bad_run)) lose(cycle, CAUSE_BAD_RUN);
    } else {
      bad_run_ = 0;
    }
  } else {
    bad_run_ = bad ? bad_run_ + 1 : 0;
  }

  if (state_ != LOCK_HOLDOVER) return;
  auto job = job_number_.find(symbol & 0xfff);
  const bool counts = !after_power_loss_ || (job != job_number_.end() && job->second > loss_job_);
  if (!counts) return;
  good_run_ = bad ? 0 : good_run_ + 1;
  if (good_run_ >= std::max(1, cfg_.recover_run)) {
    held_ = true;
    after_power_loss_ = false;
    counts_.relocks++;
    predictions().event(EVENT_RELOCK, 0, cycle, "lock");
    enter(cycle, LOCK_LOCKED, CAUSE_NONE);
  }
}

// reports of the pilot estimator model, which the stage check compares with
// the design's
void LockSupervisor::chained_report(long long cycle, int symbol, bool bad, bool jump, bool equal) {
  if (!equal) counts_.reports_differ++;
  pilot_report(cycle, symbol, bad, jump);
}

// one input sample pair with the AGC level of each antenna in force
void LockSupervisor::sample(long long cycle, uint32_t sidx, const int level[2]) {
  counts_.samples++;
  const int antennas = std::max(1, std::min(num_ant_, 2));
  bool below = true, paused = true;
  const int pause_limit = cfg_.floor > 36 ? cfg_.floor - 36 : 0;
  for (int ant = 0; ant < antennas; ant++) {
    below = below && level[ant] > cfg_.floor;
    paused = paused && level[ant] < pause_limit;
  }
  const int run = std::max(1, cfg_.run);

  // power drop
  if (below) {
    if (drop_length_ == 0) drop_start_index_ = sidx;
    drop_length_++;
    if (drop_length_ == run) {
      drop_complete_valid_ = true;
      drop_complete_index_ = sidx;
      if (state_ == LOCK_HEADER) drop_since_candidate_ = true;
      const bool before_end =
          !frame_end_known_ || ahead(last_good_end_, drop_start_index_) > 0;
      if (state_ == LOCK_HEADER || (state_ == LOCK_LOCKED && before_end))
        lose(cycle, CAUSE_POWER_DROP);
    }
  } else {
    if (drop_length_ >= run && symbol_period_ > 0 && drop_length_ < symbol_period_) {
      short_drop_valid_ = true;
      short_drop_end_ = sidx;
      short_drop_period_ = symbol_period_;
    }
    drop_length_ = 0;
  }

  // pause and missed frame
  pause_length_ = paused ? pause_length_ + 1 : 0;
  if (!missed_running_) return;
  missed_count_++;
  if (pause_length_ >= run) {
    if (pause_length_ == run) missed_count_ = run;
    paused_total_ += pause_length_ == run ? run : 1;
  }
  if (paused_total_ >= missed_period_) {
    missed_running_ = false;
    release(cycle);
  } else if (2 * missed_count_ >= 7LL * missed_period_) {
    missed_running_ = false;
    lose(cycle, CAUSE_MISSED_FRAME);
  }
}

void LockSupervisor::lose(long long cycle, int cause) {
  if (!held_) return;
  held_ = false;
  counts_.losses++;
  predictions().event(EVENT_LOCK_LOSS, 0, cycle, "lock");
  predictions().count(COUNT_LOCK_LOSS, cycle);
  if (trace_)
    std::printf("lock: clock %lld loss of lock (%s) in %s\n", cycle, lock_cause_name(cause),
                state_name(state_));
  if (state_ != LOCK_LOCKED) return;
  after_power_loss_ = cause == CAUSE_POWER_DROP;
  loss_job_ = jobs_issued_;
  good_run_ = 0;
  enter(cycle, LOCK_HOLDOVER, cause);
}

void LockSupervisor::release(long long cycle) {
  if (held_) {
    counts_.releases++;
    if (trace_) std::printf("lock: clock %lld lock released\n", cycle);
  }
  held_ = false;
}

void LockSupervisor::clear_frame() {
  bad_run_ = 0;
  good_run_ = 0;
  latest_bad_ = false;
  after_power_loss_ = false;
  drop_since_candidate_ = false;
  frame_end_known_ = false;
  job_number_.clear();
}

void LockSupervisor::enter(long long cycle, int state, int cause) {
  if (state == state_) return;
  LockChange change;
  change.cycle = cycle + latency_;
  change.state = state;
  change.previous = state_;
  change.cause = cause;
  changes_.push_back(change);
  state_ = state;
  predictions().lock_state(state, change.cycle);
  if (trace_)
    std::printf("lock: clock %lld %s -> %s\n", cycle, state_name(change.previous),
                state_name(state));
}

bool LockSupervisor::dropout_edge(uint32_t position) const {
  if (!short_drop_valid_) return false;
  const int32_t after = ahead(position, short_drop_end_);
  return after >= 0 && 2LL * after < 3LL * short_drop_period_;
}

bool LockSupervisor::detection_ends_frame(uint32_t position) const {
  return state_ == LOCK_HOLDOVER && latest_bad_ && !dropout_edge(position);
}

// comparison with the lock probe

void LockSupervisor::probe_change(long long cycle, int state, int previous) {
  LockChange change;
  change.cycle = cycle;
  change.state = state;
  change.previous = previous;
  observed_.push_back(change);
}

// After a difference the two lists are aligned again on the next change
// that both show, so that one missed cause costs one mismatch.
void LockSupervisor::compare() {
  auto same = [](const LockChange &x, const LockChange &y) {
    return x.state == y.state && x.previous == y.previous;
  };
  size_t &model = compared_;
  size_t &design = observed_compared_;
  while (model < changes_.size() && design < observed_.size()) {
    const LockChange &expected = changes_[model];
    const LockChange &seen = observed_[design];
    counts_.changes_compared++;
    if (same(expected, seen)) {
      if (expected.cycle != seen.cycle) {
        counts_.clock_mismatches++;
        if (clock_reported_++ < 10)
          std::printf("lock: %s -> %s at design clock %lld, model clock %lld (%s)\n",
                      state_name(seen.previous), state_name(seen.state), seen.cycle,
                      expected.cycle, lock_cause_name(expected.cause));
      }
      model++;
      design++;
      continue;
    }
    char text[240];
    std::snprintf(text, sizeof text, "model %s -> %s at clock %lld (%s), design %s -> %s at clock %lld",
                  state_name(expected.previous), state_name(expected.state), expected.cycle,
                  lock_cause_name(expected.cause), state_name(seen.previous),
                  state_name(seen.state), seen.cycle);
    mismatch(text);
    if (design + 1 < observed_.size() && same(expected, observed_[design + 1])) {
      counts_.unpredicted++;
      design++;
    } else if (model + 1 < changes_.size() && same(changes_[model + 1], seen)) {
      counts_.missing++;
      model++;
    } else {
      model++;
      design++;
    }
  }
}

void LockSupervisor::mismatch(const std::string &text) {
  counts_.mismatches++;
  if (first_mismatch_.empty()) first_mismatch_ = text;
  if (reported_++ < 20) std::printf("lock: %s\n", text.c_str());
}

bool LockSupervisor::finish() {
  if (!inputs_.empty()) run_until(inputs_.back().cycle);
  compare();
  for (size_t i = observed_compared_; i < observed_.size(); i++) {
    counts_.unpredicted++;
    char text[160];
    std::snprintf(text, sizeof text, "design changes %s -> %s at clock %lld, not predicted",
                  state_name(observed_[i].previous), state_name(observed_[i].state),
                  observed_[i].cycle);
    mismatch(text);
  }
  for (size_t i = compared_; i < changes_.size(); i++) {
    counts_.missing++;
    char text[160];
    std::snprintf(text, sizeof text, "model changes %s -> %s at clock %lld (%s), design does not",
                  state_name(changes_[i].previous), state_name(changes_[i].state),
                  changes_[i].cycle, lock_cause_name(changes_[i].cause));
    mismatch(text);
  }
  std::printf("lock: %lld state changes compared, %lld mismatches, %lld at another clock, %lld "
              "losses, %lld relocks, %lld releases, %lld reports (%lld differ from the design's), %lld "
              "samples%s%s\n",
              counts_.changes_compared, counts_.mismatches, counts_.clock_mismatches,
              counts_.losses, counts_.relocks, counts_.releases, counts_.reports, counts_.reports_differ,
              counts_.samples,
              first_mismatch_.empty() ? "" : ", first: ", first_mismatch_.c_str());
  return counts_.mismatches == 0;
}

// The design's own acquisition and timeline, from the probes, drive the
// supervisor until the sequencer model does. Each strobe is placed one clock
// after the probed handshake, the sequencer's registered decision.
void LockSupervisor::probe_event(const lgn_stage::Event &event) {
  auto field = [&event](const char *name) {
    const int index = lgn_stage::field_index(event.stream, name);
    return index < 0 ? 0LL : static_cast<long long>(event[index]);
  };
  const long long cycle = event.cycle;

  // Until the sequencer model runs, a header result is placed in the clock in
  // which the receiver model decodes the signaling symbol, which is earlier
  // than the design's decoder result.
  if (probe_driven_) {
    const std::vector<HeaderOutcome> &headers = rx_model().headers();
    probe_.headers = std::min(probe_.headers, headers.size());
    while (probe_.headers < headers.size())
      header_result(cycle, headers[probe_.headers++].status == HDR_OK);
  }

  switch (event.stream) {
    case lgn_stage::LOCK:
      probe_change(cycle, static_cast<int>(field("state")), static_cast<int>(field("previous")));
      break;
    case lgn_stage::DETECT:
      if (!probe_driven_) break;
      if (field("op") == 3) datapath_reset(cycle);
      if (field("op") == 2 && state_ == LOCK_HOLDOVER) frame_cut(cycle + 2, 3);
      break;
    case lgn_stage::XCORR:
      if (field("op") == 0) {
        probe_.coarse = static_cast<uint32_t>(field("position"));
      } else if (field("ok") != 0) {
        probe_.refined = static_cast<uint32_t>(field("position"));
        probe_.last_symbol = -1;
        if (probe_driven_)
          candidate_passed(cycle + 1, probe_.coarse, (1 << probe_.log2n) + probe_.guard_length);
      }
      break;
    case lgn_stage::JOB: {
      const int kind = static_cast<int>(field("kind"));
      const int log2n = static_cast<int>(field("log2n"));
      const int guard_length = (1 << log2n) >> (2 + static_cast<int>(field("guard")));
      if (kind == 0) {
        probe_.log2n = log2n;
        probe_.guard_length = guard_length;
      }
      if (kind != 2 || !probe_driven_) break;
      const int symbol = static_cast<int>(field("sym"));
      const int num_data = static_cast<int>(field("num_data"));
      const int period = (1 << log2n) + guard_length;
      const uint32_t end = probe_.refined + static_cast<uint32_t>((num_data + 1) * period) +
                           (1u << log2n) + static_cast<uint32_t>(field("shift"));
      data_job(cycle + 1, symbol);
      if (symbol != probe_.last_symbol) frame_end_by_count(cycle + 1, end, log2n);
      probe_.last_symbol = symbol;
      if (symbol == num_data) timeline_end(cycle + 1, end);
      break;
    }
    case lgn_stage::PILOT:
      if (probe_reports_)
        pilot_report(cycle + 1, static_cast<int>(field("sym")), field("bad") != 0,
                     field("jump") != 0);
      break;
    default:
      break;
  }
}

LockSupervisor &lock_supervisor() {
  static LockSupervisor instance;
  return instance;
}

}  // namespace lgn

// testbench side

using lgn::lock_supervisor;

extern "C" {

void lgn_lock_open(int num_ant, int probe_driven, int probe_reports) {
  lgn::LockSupervisor &lock = lock_supervisor();
  lock.set_num_ant(num_ant);
  lock.set_probe_driven(probe_driven != 0, probe_reports != 0);
  lock.set_trace(std::getenv("LGN_LOCK_TRACE") != nullptr);
  lgn_stage::subscribe([](const lgn_stage::Event &event) { lock_supervisor().probe_event(event); });
  if (probe_reports == 0)
    lgn::listen_reports([](const lgn::ChainedReport &chained) {
      lock_supervisor().chained_report(chained.cycle + 1, chained.report.sym, chained.report.bad,
                                       chained.report.jump, chained.equal);
    });
}

void lgn_lock_reset(long long cycle) { lock_supervisor().hardware_reset(cycle); }

void lgn_lock_write(long long cycle, int addr, unsigned data, int strobe) {
  lock_supervisor().register_write(cycle, addr, data, strobe);
}

// 0 when every state change agreed
int lgn_lock_finish() { return lock_supervisor().finish() ? 0 : 1; }

}  // extern "C"
