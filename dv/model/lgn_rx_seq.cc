#include "lgn_rx_seq.h"

#include <algorithm>
#include <climits>
#include <cstdio>

#include "lgn_rx_front.h"
#include "lgn_rx_model.h"
#include "lgn_rx_stage_check.h"
#include "lgn_stage_sink.h"
#include "lgn_waveform.h"

namespace lgn {

namespace {

const int kMargin = 64;
const int kMoveDelay = 6;
const size_t kQueueDepth = 4;
const uint32_t kFrameReset = LGN_COFDM_FRAME_RESET;
const int kRegControl = LGN_COFDM_CONTROL_OFFSET;
const int kRegFrame = LGN_COFDM_FRAME_OFFSET;

// signed distance a - b of two sample indices
int32_t distance(uint32_t a, uint32_t b) { return static_cast<int32_t>(a - b); }

std::string job_text(const FftJob &j) {
  char text[160];
  std::snprintf(text, sizeof(text),
                "slot %d kind %d sym %d start %u shift %d log2n %d guard %d const %d L %d parity %d "
                "half %d ant_off %d",
                j.slot, j.kind, j.sym, j.start, j.shift, j.ctx.log2n, j.ctx.guard,
                j.ctx.constellation, j.ctx.num_data, j.ctx.parity, j.half, j.ctx.ant_off);
  return text;
}

std::string pass_text(const SeqPass &p) {
  char text[160];
  std::snprintf(text, sizeof(text),
                "slot %d pass %d final %d erase %d kind %d sym %d start %d end %d log2n %d const %d",
                p.slot, p.pass, p.final_pass, p.erase, p.kind, p.sym, p.frame_start, p.frame_end,
                p.log2n, p.constellation);
  return text;
}

std::string descriptor_text(const SlotDescriptor &d) {
  char text[160];
  std::snprintf(text, sizeof(text),
                "kind %d sym %d phase %d shift %d exp %d %d nvar %u %u bad %d log2n %d guard %d "
                "const %d L %d parity %d",
                d.kind, d.sym, d.pilot_phase, d.shift, d.exponent[0], d.exponent[1],
                d.noise_var[0], d.noise_var[1], d.bad, d.ctx.log2n, d.ctx.guard,
                d.ctx.constellation, d.ctx.num_data, d.ctx.parity);
  return text;
}

bool same_job(const FftJob &a, const FftJob &b) {
  return a.kind == b.kind && a.sym == b.sym && a.start == b.start && a.shift == b.shift &&
         a.ctx.log2n == b.ctx.log2n && a.ctx.guard == b.ctx.guard &&
         a.ctx.constellation == b.ctx.constellation && a.ctx.num_data == b.ctx.num_data &&
         a.ctx.parity == b.ctx.parity && a.ctx.ant_off == b.ctx.ant_off && a.half == b.half;
}

bool same_descriptor(const SlotDescriptor &a, const SlotDescriptor &b) {
  return a.kind == b.kind && a.sym == b.sym && a.pilot_phase == b.pilot_phase &&
         a.shift == b.shift && a.exponent[0] == b.exponent[0] && a.exponent[1] == b.exponent[1] &&
         a.noise_var[0] == b.noise_var[0] && a.noise_var[1] == b.noise_var[1] && a.bad == b.bad &&
         a.ctx.log2n == b.ctx.log2n && a.ctx.guard == b.ctx.guard &&
         a.ctx.constellation == b.ctx.constellation && a.ctx.num_data == b.ctx.num_data &&
         a.ctx.parity == b.ctx.parity && a.ctx.ant_off == b.ctx.ant_off;
}

bool same_pass(const SeqPass &a, const SeqPass &b) {
  return a.slot == b.slot && a.pass == b.pass && a.final_pass == b.final_pass &&
         a.erase == b.erase && a.kind == b.kind && a.sym == b.sym &&
         a.frame_start == b.frame_start && a.frame_end == b.frame_end && a.log2n == b.log2n &&
         a.constellation == b.constellation;
}

}  // namespace

void SeqCount::check(bool equal, long long cycle, const std::string &what) {
  compared++;
  if (equal) return;
  mismatches++;
  if (first.empty()) first = "clock " + std::to_string(cycle) + ": " + what;
  if (mismatches <= 6) std::printf("sequencer model: clock %lld: %s\n", cycle, what.c_str());
}

void RxSequencer::build(int num_ant, int n_max) {
  num_ant_ = num_ant;
  n_max_ = n_max;
  log2_n_max_ = 0;
  while ((1 << log2_n_max_) < n_max) log2_n_max_++;
  depth_ = static_cast<uint32_t>(std::max(4 * n_max, 2048));
  hardware_reset(0);
  armed_ = false;
  if (probe_handle_ < 0) {
    probe_handle_ = lgn_stage::subscribe([this](const lgn_stage::Event &e) { probe(e); });

    // marks and window moves of the chained pilot estimator, in the clock of
    // the design's report
    listen_reports([this](const ChainedReport &r) {
      if (armed_)
        pilot_report(r.cycle, r.report.slot, r.report.sym, r.report.bad, r.report.snr,
                     r.report.slope);
    });
    listen_jobs([](long long cycle, const FftJob &job) { chained_job(cycle, job); });
    listen_descriptors([](long long cycle, int slot, const SlotDescriptor &desc) {
      chained_descriptor(cycle, slot, desc);
    });
    listen_cuts([](long long cycle, int bank, int sym) { chained_cut(cycle, bank, sym); });
    listen_window_moves([this](const ChainedWindowMove &m) {
      if (!armed_) return;
      moves_expected_.push_back({m.report_cycle + kMoveDelay, m.later ? 1 : -1});
      window_move(m.report_cycle + kMoveDelay, m.later);
    });
  }
}

void RxSequencer::set_lock(LockInputs *inputs, const LockView *view) {
  lock_inputs_ = inputs;
  lock_view_ = view;
}

void RxSequencer::hardware_reset(long long cycle) {
  armed_ = true;
  now_ = cycle;
  connect_front();
  if (front_model()) front_seen_ = front_model()->detection_log().size();
  forming_.clear();
  arrivals_model_.clear();
  arrivals_shown_.clear();
  frame_writes_.clear();
  frame_writes_.push_back({-1, kFrameReset});
  level_writes_.clear();
  enable_ = true;
  cfg_error_ = false;
  search_log2n_ = 8;
  search_guard_ = 2;
  config_pending_ = false;
  searches_expected_.clear();
  search_changes_.clear();
  period_changes_.clear();
  guard_changes_.clear();
  set_state(IDLE, cycle);
  queue_.clear();
  holdover_pending_ = false;
  frame_ = Frame();
  previous_ = Frame();
  parity_ = false;
  pairs_seen_ = false;
  pairs_since_clear_ = 0;
  moves_.clear();
  requests_.clear();
  move_applied_ = -10;
  moves_expected_.clear();
  outstanding_ = 0;
  preamble_slot_ = -1;
  seed_slot_ = -1;
  seed_done_ = -10;
  seed_over_ = 0;
  sig_over_ = 0;
  seed_half_ = false;
  next_slot_ = 0;
  final_done_ = -10;
  for (Slot &slot : slots_) slot = Slot();
  claim_ = Claim();
  pass_queue_.clear();
  descriptors_expected_.clear();
  estimates_expected_.clear();
  closes_expected_.clear();
  close_pending_ = false;
  flushing_ = false;
  probe_lock_state_ = LOCK_SEARCHING;
  good_end_valid_ = false;
  boundary_off_ = false;
  recorded_known_ = false;
  last_good_index_ = -1;
  last_good_holdover_ = false;
  last_good_mark_bad_ = false;
  mark_wait_ = false;
  held_ = false;
  step_armed_ = false;
  step_cycles_.clear();
  gate_modes_.clear();
  waiting_log_.clear();
  track_changes_.clear();
  strobes_model_.clear();
  strobes_shown_.clear();
  close_strobes_.clear();
  decoded_.clear();
}

// FRAME as it reads in a clock: a write changes it at the end of its clock
uint32_t RxSequencer::frame_value(long long cycle) const {
  uint32_t value = kFrameReset;
  for (const auto &write : frame_writes_) {
    if (write.first >= cycle) break;
    value = write.second;
  }
  return value;
}

// The gate follows the state from the clock after each change. A rejected
// candidate or a failed header passes through a reject state of one clock,
// so its callers give the clock after the result.
void RxSequencer::set_state(State state, long long cycle) {
  state_ = state;
  int mode = GATE_FROZEN;
  if (state == IDLE) mode = GATE_FREE;
  if (state == DATA_JOBS) mode = GATE_POINTS;
  gate_mode(cycle + 1, mode);
}

void RxSequencer::gate_mode(long long from, int mode) {
  while (!gate_modes_.empty() && gate_modes_.back().first >= from) gate_modes_.pop_back();
  gate_modes_.push_back({from, mode});
  while (gate_modes_.size() > 64) gate_modes_.pop_front();
}

bool RxSequencer::holdover() const {
  if (lock_view_) return lock_view_->holdover();
  return probe_lock_state_ == LOCK_HOLDOVER;
}

bool RxSequencer::detector_enabled() const { return enable_ && !cfg_error_ && !flushing_; }

bool RxSequencer::idle() const { return state_ == IDLE && queue_.empty() && !flushing_; }

void RxSequencer::register_write(long long cycle, int address, uint32_t data, int strobe) {
  now_ = cycle;
  admit(cycle);
  if ((address & 0xffc) == kRegFrame) {
    const uint32_t value = apb_merge(frame_value(cycle + 1), data, strobe);
    frame_writes_.push_back({cycle, value});
    config_pending_ = true;
    config_write_ = cycle;
    pending_log2n_ = value & 15;
    pending_guard_ = (value >> 4) & 3;
    idle_check(cycle + 1);
    return;
  }

  if ((address & 0xffc) == LGN_COFDM_LOCK_LEVEL_OFFSET) {
    level_writes_.push_back({cycle, apb_merge(level_value(cycle + 1), data, strobe)});
    return;
  }

  if ((address & 0xffc) == kRegControl && (strobe & 1)) {
    enable_ = data & 1;
    if (((data >> 1) & 1) && !flushing_) flushing_ = true;
  }
}

// The size and guard in use follow the registers in every idle clock and
// reach the detector in the clock after.
void RxSequencer::idle_check(long long cycle) {
  if (!config_pending_ || !idle()) return;
  config_pending_ = false;
  const long long decided = std::max(cycle, config_write_ + 1);
  const bool valid = pending_guard_ != 3 && pending_log2n_ >= 8 && pending_log2n_ <= log2_n_max_;
  if (!valid) {
    if (!cfg_error_) {
      predictions().event(EVENT_CFG_ERROR, 0, decided, "sequencer");
      predictions().cfg_error(true, decided + 1);
    }
    cfg_error_ = true;
    return;
  }
  if (cfg_error_) predictions().cfg_error(false, decided + 1);
  cfg_error_ = false;
  if (pending_log2n_ != search_log2n_ || pending_guard_ != search_guard_) {
    const int n = 1 << pending_log2n_;
    period_changes_.push_back({decided + 1, n + guard_len(n, pending_guard_)});
  }
  if (pending_guard_ != search_guard_) guard_changes_.push_back({decided + 1, pending_guard_});
  search_guard_ = pending_guard_;
  if (pending_log2n_ == search_log2n_) return;
  search_log2n_ = pending_log2n_;
  searches_expected_.push_back({decided + 1, search_log2n_});
  search_changes_.push_back({decided + 1, search_log2n_});
}

int RxSequencer::search_log2n(long long cycle) const {
  int log2n = 8;
  for (const auto &change : search_changes_) {
    if (change.first > cycle) break;
    log2n = change.second;
  }
  return log2n;
}

int RxSequencer::search_guard(long long cycle) const {
  int guard = 2;
  for (const auto &change : guard_changes_) {
    if (change.first > cycle) break;
    guard = change.second;
  }
  return guard;
}

// N + G of the size and guard in use, as registered in a clock
int RxSequencer::search_period(long long cycle) const {
  int period = 256 + guard_len(256, 2);
  for (const auto &change : period_changes_) {
    if (change.first > cycle) break;
    period = change.second;
  }
  return period;
}

void RxSequencer::search_shown(long long cycle, int log2n) {
  if (searches_expected_.empty()) {
    searches.check(log2n == search_log2n_, cycle,
                   "search size " + std::to_string(log2n) + " shown, none predicted");
    return;
  }
  const auto expected = searches_expected_.front();
  searches_expected_.pop_front();
  searches.check(expected.first == cycle && expected.second == log2n, cycle,
                 "search size " + std::to_string(log2n) + ", model " +
                     std::to_string(expected.second) + " from clock " +
                     std::to_string(expected.first));
}

void RxSequencer::pair(long long cycle, uint32_t sidx) {
  now_ = cycle;
  settle_moves(cycle);
  if (good_end_valid_ && !boundary_off_ && distance(sidx, good_end_ + depth_) >= 0) {
    good_end_valid_ = false;
    boundary_off_ = true;
    record_lapses++;
    if (lock_inputs_) lock_inputs_->record_lapse(cycle);
  }
  last_pair_ = sidx;
  last_pair_cycle_ = cycle;
  pairs_seen_ = true;
  if (pairs_since_clear_ == 0) first_pair_ = sidx;
  if (pairs_since_clear_ < depth_) pairs_since_clear_++;

  if (state_ == HEADER && sidx == useful_start(1) - static_cast<uint32_t>(frame_.g))
    gate_mode(cycle + 1, GATE_POINTS);

  // an armed step point is taken by its own pair and passed by a later one
  if (step_armed_ && cycle > step_armed_cycle_ && distance(sidx, step_point_) >= 0) {
    if (sidx == step_point_) {
      step_cycles_.push_back(cycle);
      if (step_cycles_.size() > 16) step_cycles_.pop_front();
    }
    step_point_ += static_cast<uint32_t>(frame_.n + frame_.g);
    if (++step_sym_ > frame_.ctx.num_data) step_armed_ = false;
  }

  // a candidate whose window is about to be overwritten before its job
  FftJob next;
  if ((state_ == PREAMBLE_JOB || state_ == SEED_JOB || state_ == SIGNALING_JOB) &&
      expected_job(next) &&
      distance(sidx, next.start + depth_ - kMargin) >= 0) {
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
  }
  check_cut_due(cycle + 1);
}

void RxSequencer::detection(long long cycle, uint32_t position, int frac_cfo) {
  now_ = std::max(now_, cycle);
  Queued entry;
  entry.position = position;
  entry.frac_cfo = frac_cfo;
  entry.cycle = cycle;
  queue_.push_back(entry);
  waiting_log_.push_back({cycle, -1, position});
  while (waiting_log_.size() > 32) waiting_log_.pop_front();
}

// The front end model is opened by its own monitor, so it is looked for at
// every hardware reset. Without it the probes feed the queue and the searches.
void RxSequencer::connect_front() {
  if (front_driven_ || !front_model()) return;
  front_driven_ = true;
  observe_front([this](const RxFront &front, int64_t clock) { front_clock(front, clock); });
}

// A detection is formed well before it reaches the queue. A reset or clear
// of the front end drops those still on their way.
void RxSequencer::front_clock(const RxFront &front, long long clock) {
  const std::vector<Detection> &log = front.detection_log();
  if (front.in_reset() || front.clearing()) {
    forming_.clear();
    front_seen_ = log.size();
    return;
  }
  for (; front_seen_ < log.size(); front_seen_++) {
    Queued formed;
    formed.position = log[front_seen_].position;
    formed.frac_cfo = log[front_seen_].frac_cfo;
    formed.cycle = log[front_seen_].clock;
    formed.halves_best = log[front_seen_].halves_best;
    forming_.push_back(formed);
  }
  if (armed_) admit(clock + 1);
}

// detections arriving before the given clock, dropped at a full queue
void RxSequencer::admit(long long cycle) {
  while (!forming_.empty() && forming_.front().cycle < cycle) {
    const Queued formed = forming_.front();
    forming_.pop_front();
    Arrival arrival;
    arrival.cycle = formed.cycle;
    arrival.position = formed.position;
    arrival.frac_cfo = formed.frac_cfo;
    arrival.dropped = queue_.size() >= kQueueDepth;
    if (!arrival.dropped) {
      detection(formed.cycle, formed.position, formed.frac_cfo);
      queue_.back().halves_best = formed.halves_best;
    }
    arrivals_model_.push_back(arrival);
  }
  match_arrivals();
}

std::string RxSequencer::arrival_text(const Arrival &a) {
  char text[120];
  std::snprintf(text, sizeof(text), "clock %lld position %u frac_cfo %d %s", a.cycle, a.position,
                a.frac_cfo, a.dropped ? "dropped" : "entered");
  return text;
}

void RxSequencer::arrival_shown(const Arrival &design) {
  arrivals_shown_.push_back(design);
  match_arrivals();
}

void RxSequencer::match_arrivals() {
  while (!arrivals_model_.empty() && !arrivals_shown_.empty()) {
    const Arrival model = arrivals_model_.front();
    const Arrival design = arrivals_shown_.front();
    arrivals_model_.pop_front();
    arrivals_shown_.pop_front();
    entries.check(model.cycle == design.cycle && model.position == design.position &&
                      model.frac_cfo == design.frac_cfo && model.dropped == design.dropped,
                  design.cycle,
                  "detection arriving " + arrival_text(design) + ", model " + arrival_text(model));
  }
}

// samples no longer buffered, or a detection before the end of the last
// good frame, or in holdover one that cannot end the frame
bool RxSequencer::stale(const Queued &d) const {
  const int n = 1 << search_log2n_;
  const uint32_t limit = d.position + depth_ - static_cast<uint32_t>(n) - kMargin;
  if (pairs_seen_ && distance(last_pair_ + 1, limit) > 0) return true;

  if (state_ == DATA_JOBS && holdover()) {
    const uint32_t signaling_end = useful_start(0) + static_cast<uint32_t>(frame_.n);
    if (distance(d.position, signaling_end) < 0) return true;
    return !frame_.latest_mark_bad;
  }

  // A frame cut by an overrun keeps its end by count. A flush or a detection
  // in holdover marks the frame as ended in holdover, which turns the rule off.
  const Frame *last = nullptr;
  if (frame_.header_good)
    last = &frame_;
  else if (previous_.header_good)
    last = &previous_;
  if (!last || last->ended_in_holdover || boundary_off_) return false;
  if (last->timeline_done && last->latest_mark_bad) return false;
  return distance(d.position, last->end_by_count) < -(n / 8);
}

void RxSequencer::leave_queue(const Queued &entry, long long cycle) {
  for (auto &waiting : waiting_log_)
    if (waiting.pop < 0 && waiting.position == entry.position) {
      waiting.pop = cycle;
      return;
    }
}

bool RxSequencer::holdover_candidate(const Queued &) const {
  return state_ == DATA_JOBS && holdover() && frame_.latest_mark_bad;
}

void RxSequencer::detection_taken(long long cycle, uint32_t position, int frac_cfo,
                                  int halves_best) {
  now_ = cycle;
  predictions().count(COUNT_DETECT, cycle);
  // A test that forces the queue's output gives the detection itself, which
  // is then stimulus rather than a value to compare. The queue's own head
  // still leaves, so it no longer holds the AGC.
  Queued head;
  if (forced_) {
    head.position = position;
    head.frac_cfo = frac_cfo;
    head.cycle = cycle;
    head.halves_best = halves_best;
    if (!queue_.empty()) {
      leave_queue(queue_.front(), cycle);
      queue_.pop_front();
    }
    forced_taken++;
  } else {
    if (queue_.empty()) {
      detections.check(false, cycle,
                       "detection " + std::to_string(position) + " taken, none queued");
      return;
    }
    head = queue_.front();
    queue_.pop_front();
    leave_queue(head, cycle);
    detections.check(head.position == position && head.frac_cfo == frac_cfo &&
                         (!front_driven_ || head.halves_best == halves_best),
                     cycle,
                     "detection " + std::to_string(position) + " halves_best " +
                         std::to_string(halves_best) + " taken, model " +
                         std::to_string(head.position) + " halves_best " +
                         std::to_string(head.halves_best));
  }

  if (stale(head)) {
    stale_dropped++;
    idle_check(cycle + 1);
    return;
  }
  if (state_ == IDLE && !flushing_) {
    capture(cycle, head);
    return;
  }
  if (holdover_candidate(head) && !holdover_pending_) {
    holdover_pending_ = true;
    holdover_detection_ = head;
    holdover_endings++;
    Strobe take;
    take.op = 12;
    take.cycle = cycle;
    take.position = head.position;
    take.sym = frame_.next_sym;
    strobe(take);
    step_armed_ = false;
    gate_mode(cycle + 1, GATE_FROZEN);
    check_cut_due(cycle + 1);
    return;
  }
  detections.check(false, cycle,
                   "detection " + std::to_string(position) + " taken while the model is busy");
}

// the frame context is captured in the clock after the candidate is taken
void RxSequencer::capture(long long cycle, const Queued &detection) {
  candidate_ = detection;
  if (lock_inputs_)
    lock_inputs_->candidate_taken(
        cycle, good_end_valid_ && !boundary_off_ && distance(detection.position, good_end_) < 0,
        (1 << search_log2n_) + guard_len(1 << search_log2n_, search_guard_));
  if (frame_.index >= 0) previous_ = frame_;
  frame_ = Frame();
  frame_.index = frames_++;
  frame_.ctx.log2n = search_log2n_;
  frame_.ctx.guard = search_guard_;
  frame_.ctx.parity = !parity_;
  frame_.n = 1 << search_log2n_;
  frame_.g = guard_len(frame_.n, search_guard_);
  frame_.coarse = detection.position;
  uint32_t first = 0;
  if (first_bound(first) && distance(detection.position, first) < 0) frame_.coarse = first;
  set_state(PREAMBLE_JOB, cycle);
  step_armed_ = false;
  (void)cycle;
}

bool RxSequencer::first_bound(uint32_t &first) const {
  first = first_pair_;
  return pairs_since_clear_ > 0 && pairs_since_clear_ < depth_;
}

uint32_t RxSequencer::useful_start(int sym) const {
  return frame_.refined + static_cast<uint32_t>((sym + 1) * (frame_.n + frame_.g));
}

// A move is pending from the clock after its request, and is decided in the
// first clock of the wait for a data job in which the window limits are
// current and the job is not issued, and applied in the next clock. Requests
// reach the model six clocks ahead, so they and the decisions are taken in
// clock order up to the clock before now.
void RxSequencer::settle_moves(long long now) {
  while (true) {
    long long decide = LLONG_MAX;
    if (!moves_.empty())
      decide = std::max(std::max(moves_.front().cycle + 1, move_earliest_), move_applied_ + 3);
    const long long request = requests_.empty() ? LLONG_MAX : requests_.front().cycle;

    // a second request before the first is applied cancels it or is dropped
    if (request < now && request <= decide) {
      const Move move = requests_.front();
      requests_.pop_front();
      if (state_ != DATA_JOBS || frame_.cut) continue;
      if (moves_.empty())
        moves_.push_back(move);
      else if (moves_.front().step != move.step)
        moves_.clear();
      continue;
    }
    if (decide >= now) return;
    if (state_ != DATA_JOBS || frame_.cut) {
      moves_.clear();
      continue;
    }

    // A job issued by then, due from the clock after the one presenting pair
    // start + N + 1 and with its slot free, leaves the move to the next job.
    FftJob next;
    if (!expected_job(next)) return;
    const uint32_t issue_pair = next.start + static_cast<uint32_t>(frame_.n) + 1;
    bool due = false;
    if (pairs_seen_ && distance(last_pair_, issue_pair) >= 0)
      due = last_pair_ != issue_pair || last_pair_cycle_ + 1 <= decide;
    const Slot &turn = slots_[next_slot_];
    if (due && turn.state == SLOT_FREE && turn.free_from <= decide) return;
    if (due && early_allowed(next_slot_, next.sym)) return;
    const int step = moves_.front().step;
    moves_.clear();
    move_applied_ = decide + 1;
    frame_.shift += step;
    frame_.end_by_count += static_cast<uint32_t>(step);
    good_end_ = frame_.end_by_count;
    window_moves++;
    if (lock_inputs_)
      lock_inputs_->frame_end_by_count(move_applied_, frame_.end_by_count, frame_.ctx.log2n);
  }
}

void RxSequencer::window_move(long long cycle, bool later) {
  requests_.push_back({cycle, later ? 1 : -1});
}

bool RxSequencer::expected_job(FftJob &job) const {
  job = FftJob();
  job.ctx = frame_.ctx;
  switch (state_) {
    case PREAMBLE_JOB:
      job.kind = KIND_PREAMBLE;
      job.start = frame_.coarse;
      job.ctx.constellation = 0;
      job.ctx.num_data = 0;
      return true;
    case SEED_JOB:
      // symbol 1 marks the seed block for the pilot estimator
      job.kind = KIND_PREAMBLE;
      job.sym = 1;
      job.half = seed_half_;
      job.start = frame_.refined - static_cast<uint32_t>(frame_.g / 8);
      job.ctx.constellation = 0;
      job.ctx.num_data = 0;
      return true;
    case SIGNALING_JOB:
      job.kind = KIND_SIGNALING;
      job.start = useful_start(0) - static_cast<uint32_t>(frame_.g / 8);
      job.ctx.constellation = 0;
      job.ctx.num_data = 0;
      return true;
    case DATA_JOBS:
      if (frame_.cut || frame_.next_sym > frame_.ctx.num_data) return false;
      job.kind = KIND_DATA;
      job.sym = frame_.next_sym;
      job.shift = frame_.shift;
      job.start = useful_start(job.sym) - static_cast<uint32_t>(frame_.g / 8) +
                  static_cast<uint32_t>(frame_.shift);
      return true;
    default:
      return false;
  }
}

void RxSequencer::job_accepted(long long cycle, const FftJob &job) {
  now_ = cycle;
  settle_moves(cycle);
  FftJob expected;
  if (!expected_job(expected)) {
    jobs.check(false, cycle, "job " + job_text(job) + " accepted, none due in the model");
    return;
  }
  expected.slot = job.slot;
  std::string fault;
  if (!same_job(job, expected)) fault = "job " + job_text(job) + ", model " + job_text(expected);

  // The samples and the slot in turn, which must count as free in the wait's
  // deciding clock, at the latest the clock before the FFT takes the job.
  // The clock is the design's.
  const int n = 1 << expected.ctx.log2n;
  if (!pairs_seen_ || distance(last_pair_, expected.start + static_cast<uint32_t>(n) + 1) < 0)
    fault = "job " + job_text(job) + " accepted before its samples were presented";
  const int slot = next_slot_;
  const bool slot_free = slots_[slot].state == SLOT_FREE && slots_[slot].free_from <= cycle;
  const bool early = !slot_free && expected.kind == KIND_DATA && early_allowed(slot, expected.sym);
  if (claim_.valid)
    fault = "job " + job_text(job) + " accepted while the claim of slot " +
            std::to_string(claim_.slot) + " is pending";
  else if ((job.slot & 3) != slot)
    fault = "job in slot " + std::to_string(job.slot) + ", model's slot in turn " +
            std::to_string(slot);
  else if (!slot_free && !early)
    fault = "job in slot " + std::to_string(slot) + " before the slot counts as free" +
            (slots_[slot].state == SLOT_FREE
                 ? " (from clock " + std::to_string(slots_[slot].free_from) + ")"
                 : "") +
            ", and not allowed early";
  else if (slot_free && !early && slots_[slot].free_from > cycle - 1 &&
           !(expected.kind == KIND_DATA && expected.sym < frame_.ctx.num_data))
    fault = "job in slot " + std::to_string(slot) + " before the slot counts as free (from clock " +
            std::to_string(slots_[slot].free_from) + ")";
  if (expected.kind == KIND_SIGNALING && cycle < seed_done_ + 3)
    fault = "signaling job accepted before its wait could decide after the seed job's completion";
  if (expected.kind == KIND_PREAMBLE && state_ == PREAMBLE_JOB) {
    bool same_parity = false;
    for (const Symbol &s : pass_queue_)
      if (slots_[s.slot].desc.ctx.parity == expected.ctx.parity) same_parity = true;
    if (outstanding_ != 0 || same_parity)
      fault = "preamble job with an FFT job outstanding or a symbol of its parity queued";
  }
  if (holdover_pending_ && expected.kind == KIND_DATA &&
      distance(expected.start + static_cast<uint32_t>(n), holdover_detection_.position) > 0)
    fault = "data job whose window ends after the detection that ends the frame";
  jobs.check(fault.empty(), cycle, fault);

  // allocation and descriptor, or a claim on the slot for an early job
  expected.slot = slot;
  next_slot_ = (slot + 1) & 3;
  SlotDescriptor d;
  d.kind = expected.kind;
  d.sym = expected.sym;
  d.pilot_phase = expected.sym % 4;
  d.shift = expected.shift;
  d.ctx = expected.ctx;
  outstanding_++;
  fft_flagged_[slot] = 0;
  for (const auto &listener : job_listeners_) listener(cycle, expected);
  if (early) {
    early_jobs++;
    claim_.valid = true;
    claim_.slot = slot;
    claim_.sym = expected.sym;
    claim_.frame = frame_.index;
    claim_.desc = d;
  } else {
    Slot &s = slots_[slot];
    s = Slot();
    s.state = SLOT_BUSY;
    s.frame = frame_.index;
    s.desc = d;
    descriptors_expected_.push_back({slot, d});
    for (const auto &listener : descriptor_listeners_) listener(cycle, slot, d);
  }

  switch (expected.kind) {
    case KIND_PREAMBLE:
      if (state_ == SEED_JOB) {
        seed_slot_ = slot;
        set_state(SEED_FFT, cycle);
        break;
      }
      preamble_slot_ = slot;
      set_state(INTEGER_SEARCH, cycle);
      break;
    case KIND_SIGNALING: {
      Symbol symbol;
      symbol.slot = slot;
      symbol.kind = KIND_SIGNALING;
      symbol.frame = frame_.index;
      pass_queue_.push_back(symbol);
      set_state(HEADER, cycle);
      break;
    }
    default: {
      Symbol symbol;
      symbol.slot = slot;
      symbol.sym = expected.sym;
      symbol.frame = frame_.index;
      if (!early) pass_queue_.push_back(symbol);
      frame_.last_transformed = expected.sym;
      frame_.next_sym++;
      move_earliest_ = cycle + 2;
      last_job_slot_ = slot;
      if (lock_inputs_) lock_inputs_->data_job(cycle, expected.sym);
      if (expected.sym == frame_.ctx.num_data)
        end_timeline(cycle);
      else
        check_cut_due(cycle + 2);
      break;
    }
  }

  // a slot freed in this clock is claimed in the next, when it counts as free
  if (claim_.valid && slots_[claim_.slot].state == SLOT_FREE)
    take_claim(slots_[claim_.slot].free_from);
}

void RxSequencer::descriptor_written(long long cycle, int slot, const SlotDescriptor &desc) {
  now_ = cycle;
  if (descriptors_expected_.empty()) {
    descriptors.check(false, cycle,
                      "descriptor of slot " + std::to_string(slot) + " written with no job");
    return;
  }
  const auto expected = descriptors_expected_.front();
  descriptors_expected_.pop_front();
  descriptors.check(expected.first == slot && same_descriptor(desc, expected.second), cycle,
                    "slot " + std::to_string(slot) + " descriptor " + descriptor_text(desc) +
                        ", model slot " + std::to_string(expected.first) + " " +
                        descriptor_text(expected.second));
}

void RxSequencer::end_timeline(long long cycle) {
  frame_.timeline_done = true;
  frame_.ended_in_holdover = holdover();
  if (frame_.index == last_good_index_) last_good_holdover_ = frame_.ended_in_holdover;
  mark_wait_ = true;
  mark_wait_slot_ = last_job_slot_;
  moves_.clear();
  track_off(cycle);
  predictions().event(EVENT_FRAME_END, 0, cycle, "sequencer");
  Strobe end;
  end.op = 3;
  end.cycle = cycle;
  end.position = frame_.end_by_count;
  end.period = frame_.n + frame_.g;
  end.sym = frame_.ctx.num_data;
  strobe(end);
  if (lock_inputs_) lock_inputs_->timeline_end(cycle, frame_.end_by_count);
  set_state(IDLE, cycle);
  if (holdover_pending_) {
    holdover_pending_ = false;
    capture(cycle, holdover_detection_);
  }
  idle_check(cycle + 1);
}

// A data job due with its window about to be overwritten cuts the frame, as
// does a detection in holdover once the next window reaches it. The cycle is
// the wait state's decision clock: the clock after the pair or the detection,
// and the second clock after a job or the header.
void RxSequencer::check_cut_due(long long cycle) {
  if (state_ != DATA_JOBS || frame_.cut || frame_.next_sym > frame_.ctx.num_data) return;
  FftJob next;
  if (!expected_job(next)) return;
  const uint32_t n = static_cast<uint32_t>(frame_.n);
  // with an FFT job still outstanding the frame is cut at the last job issued
  const int cut_sym = outstanding_ > 0 && next.sym > 1 ? next.sym - 1 : next.sym;
  if (holdover_pending_ && distance(next.start + n, holdover_detection_.position) > 0) {
    cut_frame(cycle, cut_sym, END_LOST_LOCK);
    return;
  }
  const bool due = pairs_seen_ && distance(last_pair_, next.start + n + 1) >= 0;
  if (due && distance(last_pair_, next.start + depth_ - kMargin) >= 0)
    cut_frame(cycle, cut_sym, END_CUT_OVERRUN);
}

void RxSequencer::overrun(long long cycle) {
  now_ = cycle;
  settle_moves(cycle);
  if (state_ != DATA_JOBS || frame_.cut || frame_.last_transformed < 1) return;
  cut_frame(cycle, frame_.last_transformed, END_CUT_OVERRUN);
}

void RxSequencer::cut_frame(long long cycle, int sym, int end_status) {
  cuts++;
  frame_.cut = true;
  frame_.end_status = end_status;
  frame_.last_transformed = sym - 1;
  moves_.clear();
  track_off(cycle);
  if (end_status == END_CUT_OVERRUN) predictions().count(COUNT_OVERRUN, cycle);
  predictions().event(EVENT_FRAME_CUT, end_status, cycle, "sequencer");
  Strobe cut;
  cut.op = end_status == END_CUT_OVERRUN ? 4 : 5;
  cut.cycle = cycle;
  cut.status = end_status;
  cut.sym = sym;
  if (end_status == END_LOST_LOCK) cut.position = holdover_detection_.position;
  strobe(cut);
  if (lock_inputs_) lock_inputs_->frame_cut(cycle, end_status);
  for (const auto &listener : cut_listeners_) listener(cycle, frame_.ctx.parity ? 1 : 0, sym);

  // symbols at or past the cut leave the pass queue and free once transformed
  for (auto it = pass_queue_.begin(); it != pass_queue_.end();) {
    if (it->frame == frame_.index && it->kind == KIND_DATA && it->sym >= sym) {
      slots_[it->slot].cut = true;
      free_cut(it->slot, cycle);
      it = pass_queue_.erase(it);
    } else {
      ++it;
    }
  }
  close_pending_ = true;
  close_status_ = end_status;
  close_frame_ = frame_.index;
  frame_.ended_in_holdover = end_status == END_LOST_LOCK;
  if (frame_.index == last_good_index_) last_good_holdover_ = frame_.ended_in_holdover;
  set_state(IDLE, cycle);
  if (holdover_pending_) {
    holdover_pending_ = false;
    capture(cycle, holdover_detection_);
  }
  try_close(cycle);
  idle_check(cycle + 1);
}

// A cut frame is closed once none of its symbols is left to run. The close
// request counts only when the frame is open at the output.
void RxSequencer::try_close(long long cycle) {
  if (!close_pending_) return;
  for (const Symbol &s : pass_queue_)
    if (s.frame == close_frame_) return;
  if (claim_.valid && claim_.frame == close_frame_) {
    const Frame *f = frame_by(claim_.frame);
    if (!f || claim_.sym <= f->last_transformed) return;
  }
  close_pending_ = false;
  const Frame *f = frame_.index == close_frame_ ? &frame_ : &previous_;
  if (f->handed > 0) closes_expected_.push_back(close_status_);
  Strobe close;
  close.op = 8;
  close.cycle = cycle;
  close.status = close_status_;
  close.open = f->handed > 0;
  close_strobes_.push_back(close);
}

void RxSequencer::closing_beat(long long cycle, int end_status) {
  if (end_status == END_CUT_FLUSH) return;
  if (closes_expected_.empty()) {
    closes.check(false, cycle,
                 "closing beat with end status " + std::to_string(end_status) +
                     ", the model cut no frame");
    return;
  }
  const int expected = closes_expected_.front();
  closes_expected_.pop_front();
  closes.check(expected == end_status, cycle,
               "closing beat with end status " + std::to_string(end_status) + ", model " +
                   std::to_string(expected));
}

// the preamble slot is freed by the search's response, accepted or not
void RxSequencer::integer_result(long long cycle, bool ok) {
  now_ = cycle;
  if (state_ != INTEGER_SEARCH) return;
  if (preamble_slot_ >= 0) free_slot(preamble_slot_, cycle + 1);
  preamble_slot_ = -1;
  if (ok) {
    set_state(CROSS_CORRELATION, cycle);
    return;
  }
  false_alarms++;
  predictions().count(COUNT_FALSE_ALARM, cycle);
  predictions().event(EVENT_FALSE_ALARM, 0, cycle, "sequencer");
  strobe(Strobe{1, cycle});
  if (lock_inputs_) lock_inputs_->false_alarm(cycle);
  set_state(IDLE, cycle + 1);
  idle_check(cycle + 1);
}

void RxSequencer::xcorr_request(long long cycle) { now_ = cycle; }

void RxSequencer::xcorr_result(long long cycle, bool ok, uint32_t position, bool halves_known,
                               bool halves_whole, int halves_level) {
  now_ = cycle;
  if (state_ != CROSS_CORRELATION) return;
  frame_.halves_known = ok && halves_known;
  frame_.halves_whole = ok && halves_whole;
  frame_.halves_level = ok ? halves_level : 255;
  if (!ok) {
    false_alarms++;
    predictions().count(COUNT_FALSE_ALARM, cycle);
    predictions().event(EVENT_FALSE_ALARM, 0, cycle, "sequencer");
    strobe(Strobe{1, cycle});
    if (lock_inputs_) lock_inputs_->false_alarm(cycle);
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
    return;
  }
  frame_.refined = position;
  const bool early = good_end_valid_ && distance(position + 16, good_end_) < 0;

  // an early candidate waits for the last frame's last mark
  if (early && mark_wait_) {
    held_ = true;
    Strobe held;
    held.op = 13;
    held.cycle = cycle;
    held.early = true;
    strobe(held);
    return;
  }
  judge(early && cycle <= mark_wait_end_ ? mark_wait_end_ + 1 : cycle, early);
}

// A candidate whose refined position lies before the last good frame's end
// is rejected while that frame's boundary holds. A rejected candidate leaves
// the parity of the last frame as it was.
void RxSequencer::judge(long long cycle, bool early) {
  const bool boundary = good_end_valid_ && !boundary_off_ && !last_good_holdover_;
  const bool recorded_end = good_end_valid_ && !boundary_off_;
  // an early candidate's halves must match as well as those of the frame that recorded the end
  const bool early_whole = frame_.halves_whole && recorded_known_ &&
                           frame_.halves_level <= recorded_level_ + 4;
  const bool slipped = early && boundary && !early_whole;
  const bool refused =
      recorded_end && frame_.halves_known && !frame_.halves_whole && !slipped;
  if (refused) {
    false_alarms++;
    halves_refused++;
    predictions().count(COUNT_FALSE_ALARM, cycle);
    predictions().event(EVENT_FALSE_ALARM, 2, cycle, "sequencer");
    Strobe rejected;
    rejected.op = 1;
    rejected.cycle = cycle;
    rejected.early = early;
    strobe(rejected);
    if (lock_inputs_) lock_inputs_->false_alarm(cycle);
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
    return;
  }
  if (slipped) {
    false_alarms++;
    early_rejected++;
    predictions().count(COUNT_FALSE_ALARM, cycle);
    predictions().event(EVENT_FALSE_ALARM, 1, cycle, "sequencer");
    Strobe rejected;
    rejected.op = 1;
    rejected.cycle = cycle;
    rejected.early = true;
    strobe(rejected);
    if (lock_inputs_) {
      lock_inputs_->candidate_early(cycle);
      lock_inputs_->false_alarm(cycle);
    }
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
    return;
  }
  parity_ = frame_.ctx.parity;
  predictions().event(EVENT_DETECT, 0, cycle, "sequencer");
  Strobe passed;
  passed.op = 0;
  passed.cycle = cycle;
  passed.position = frame_.coarse;
  passed.period = frame_.n + frame_.g;
  passed.early = early;
  strobe(passed);
  // against the last frame's timeline: the candidate's preamble intrudes
  // into that frame's last window, or lies more than 64 samples before the
  // place that timeline gives it
  const bool recorded = good_end_valid_ && !boundary_off_;
  const uint32_t last_window_end = good_end_ - static_cast<uint32_t>(good_backoff_);
  const bool intrude =
      recorded && distance(frame_.refined + 16, last_window_end + static_cast<uint32_t>(frame_.g)) < 0;
  const bool moved =
      recorded && distance(frame_.refined + 64, good_end_ + static_cast<uint32_t>(frame_.g)) < 0;
  if (lock_inputs_) {
    lock_inputs_->candidate_passed(cycle, frame_.coarse, frame_.n + frame_.g);
    if (early) lock_inputs_->candidate_early(cycle);
    lock_inputs_->candidate_flags(cycle, intrude, moved);
  }

  // a preamble window that started outside the cyclic prefix is transformed again to seed
  const int32_t offset = static_cast<int32_t>(frame_.refined - frame_.coarse);
  if (lock_inputs_) {
    const uint32_t backoff = static_cast<uint32_t>(frame_.g / 8);
    const uint32_t start =
        offset >= 0 && offset <= frame_.g ? frame_.coarse : frame_.refined - backoff;
    const uint32_t end = frame_.refined + static_cast<uint32_t>(2 * (frame_.n + frame_.g)) -
                         static_cast<uint32_t>(frame_.g) - backoff;
    lock_inputs_->acquisition_span(cycle, start, end);
  }
  // a preamble job out of range is followed by the half seed job
  const bool first_seeds = offset >= 0 && offset <= frame_.g;
  seed_half_ = first_seeds && seed_over_ != 0;
  if (seed_half_) half_seeds++;
  set_state(first_seeds && !seed_half_ ? SIGNALING_JOB : SEED_JOB, cycle);
  if (state_ == SEED_JOB) seed_before_first(cycle + 2);
}

// A seed or half seed window that starts before the first buffered sample is
// refused in the wait's deciding clock, unless its samples are lost first.
void RxSequencer::seed_before_first(long long cycle) {
  uint32_t first = 0;
  const uint32_t start = frame_.refined - static_cast<uint32_t>(frame_.g / 8);
  if (!first_bound(first) || distance(start, first) >= 0) return;
  if (pairs_seen_ && distance(last_pair_, start + depth_ - kMargin) >= 0) return;
  false_alarms++;
  seed_refused++;
  predictions().count(COUNT_FALSE_ALARM, cycle);
  predictions().event(EVENT_FALSE_ALARM, 5, cycle, "sequencer");
  strobe(Strobe{1, cycle});
  if (lock_inputs_) lock_inputs_->false_alarm(cycle);
  set_state(IDLE, cycle + 1);
  idle_check(cycle + 1);
}

// the lock supervisor's release at the end of a transmission
void RxSequencer::transmission_end(long long cycle) {
  (void)cycle;
  good_end_valid_ = false;
  boundary_off_ = true;
}

void RxSequencer::header_decoded(int status, int corrected, int constellation, int num_data) {
  Decoded d;
  d.status = status;
  d.corrected = corrected;
  d.constellation = constellation;
  d.num_data = num_data;
  decoded_.push_back(d);
}

// the header decoder's result reaches the sequencer in the design's clock
void RxSequencer::header_shown(long long cycle, bool good, int status, int constellation,
                               int num_data) {
  now_ = cycle;
  if (decoded_.empty()) {
    headers.check(false, cycle, "header result with no header decoded by the model");
    return;
  }
  const Decoded d = decoded_.front();
  decoded_.pop_front();
  const bool model_good = d.status == 0;
  char text[160];
  std::snprintf(text, sizeof(text),
                "header result good %d status %d const %d L %d, model %d %d %d %d", good, status,
                constellation, num_data, model_good, d.status, d.constellation, d.num_data);
  headers.check(good == model_good && status == d.status &&
                    (!good || (constellation == d.constellation && num_data == d.num_data)),
                cycle, text);
  const int detail = (d.status << 4) | d.corrected;
  predictions().count(model_good ? COUNT_HDR_OK : COUNT_HDR_FAIL, cycle);
  predictions().event(model_good ? EVENT_HDR_OK : EVENT_HDR_FAIL, detail, cycle, "header");
  header_result(cycle, model_good, d.constellation, d.num_data);
}

void RxSequencer::header_result(long long cycle, bool good, int constellation, int num_data) {
  settle_moves(cycle);
  if (state_ != HEADER) return;
  if (lock_inputs_) lock_inputs_->header_result(cycle, good);

  // A good header is refused when a drop that counts for its span has come back before it,
  // or when its seeding or signaling transform is out of range. The drop's detail wins.
  const bool spoilt = good && lock_view_ && lock_view_->acquisition_spoilt(cycle);
  if (spoilt || (good && range_spoilt())) {
    false_alarms++;
    if (spoilt)
      headers_refused++;
    else
      ranges_refused++;
    predictions().count(COUNT_FALSE_ALARM, cycle);
    predictions().event(EVENT_FALSE_ALARM, spoilt ? 3 : 4, cycle, "sequencer");
    strobe(Strobe{1, cycle});
    if (lock_inputs_) lock_inputs_->false_alarm(cycle);
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
    return;
  }
  if (!good || num_data < 1) {
    set_state(IDLE, cycle + 1);
    idle_check(cycle + 1);
    return;
  }
  frame_.header_good = true;
  frame_.ctx.ant_off = seed_over_ | sig_over_;
  if (frame_.ctx.ant_off != 0) frames_left_out++;
  recorded_known_ = frame_.halves_known;
  recorded_level_ = frame_.halves_level;
  frame_.ctx.constellation = constellation;
  frame_.ctx.num_data = num_data;
  frame_.next_sym = 1;
  frame_.report_cycle.assign(num_data + 1, -1);
  frame_.report_bad.assign(num_data + 1, false);
  frame_.report_snr.assign(num_data + 1, 0);
  frame_.report_slope.assign(num_data + 1, 0);
  good_backoff_ = frame_.g / 8;
  frame_.end_by_count = frame_.refined +
                        static_cast<uint32_t>((num_data + 1) * (frame_.n + frame_.g) + frame_.n);
  set_state(DATA_JOBS, cycle);
  frame_.header_cycle = cycle;
  move_earliest_ = cycle + 3;
  good_end_valid_ = true;
  good_end_ = frame_.end_by_count;
  boundary_off_ = false;
  last_good_index_ = frame_.index;
  last_good_holdover_ = false;
  last_good_mark_bad_ = false;
  track_on(cycle + 1);
  step_armed_ = true;
  step_armed_cycle_ = cycle;
  step_sym_ = 1;
  step_point_ = useful_start(1) - static_cast<uint32_t>(frame_.g);
  if (lock_inputs_) lock_inputs_->frame_end_by_count(cycle, frame_.end_by_count, frame_.ctx.log2n);
  check_cut_due(cycle + 2);
}

void RxSequencer::fft_done(long long cycle, int slot) {
  now_ = cycle;
  Slot &s = slots_[slot & 3];
  s.fft_done = true;
  s.fft_done_cycle = cycle;
  if (outstanding_ > 0) outstanding_--;
  if (s.frame == frame_.index) {
    if (s.desc.kind == KIND_PREAMBLE) {
      seed_over_ = fft_flagged_[slot & 3];
      sig_over_ = 0;
    }
    if (s.desc.kind == KIND_SIGNALING) sig_over_ = fft_flagged_[slot & 3];
  }
  if (s.cut) free_cut(slot & 3, cycle);

  // the seed job's slot is freed at its completion, and the signaling wait follows
  if (state_ == SEED_FFT && (slot & 3) == seed_slot_) {
    free_slot(seed_slot_, cycle + 1);
    seed_slot_ = -1;
    seed_done_ = cycle;

    // one half seed job after a seed job out of range, whatever its own range
    if (!seed_half_ && seed_over_ != 0) {
      seed_half_ = true;
      half_seeds++;
      set_state(SEED_JOB, cycle + 1);
      seed_before_first(cycle + 3);
    } else {
      set_state(SIGNALING_JOB, cycle + 1);
    }
  }
}

RxSequencer::Frame *RxSequencer::frame_of(long long index) {
  if (frame_.index == index) return &frame_;
  if (previous_.index == index) return &previous_;
  return nullptr;
}

void RxSequencer::pilot_report(long long cycle, int slot, int sym, bool bad, unsigned snr,
                               int slope) {
  now_ = cycle;
  Slot &s = slots_[slot & 3];
  s.report_cycle = cycle;
  s.desc.bad = bad;
  if (s.cut) free_cut(slot & 3, cycle);
  if (s.desc.kind == KIND_DATA && s.frame == last_good_index_) last_good_mark_bad_ = bad;

  // the wait for the last frame's last mark ends in the second clock after
  // its report, and a held candidate is judged in the clock after
  if (mark_wait_ && (slot & 3) == mark_wait_slot_) {
    mark_wait_ = false;
    mark_wait_end_ = cycle + 2;
    if (held_) {
      held_ = false;
      judge(cycle + 3, true);
    }
  }
  Frame *f = frame_of(s.frame);
  if (!f || s.desc.kind != KIND_DATA) return;
  f->latest_mark_bad = bad;
  if (sym >= 0 && sym < static_cast<int>(f->report_cycle.size())) {
    f->report_cycle[sym] = cycle;
    f->report_bad[sym] = bad;
    f->report_snr[sym] = snr;
    f->report_slope[sym] = slope;
  }
}

void RxSequencer::pass_accepted(long long cycle, const SeqPass &pass) {
  now_ = cycle;
  if (pass_queue_.empty()) {
    passes.check(false, cycle, "pass " + pass_text(pass) + " with no symbol queued in the model");
    return;
  }
  Symbol &head = pass_queue_.front();
  Slot &slot = slots_[head.slot];
  Frame *f = frame_of(head.frame);
  const SlotDescriptor &d = slot.desc;
  const bool data = head.kind == KIND_DATA;

  if (head.passes_issued == 0) {
    head.iterations = (frame_value(cycle - 1) >> 8) & 3;
    head.erase = data && (d.bad || successor_erased(head, cycle - 1) ||
                          (last_symbol_held(head) && lock_view_ &&
                           lock_view_->tail_verdict(cycle - 1)));
    if (head.erase && !d.bad) extra_erasures++;
    head.passes = head.erase || !data ? 1 : head.iterations + 1;
  }
  SeqPass expected;
  expected.slot = head.slot;
  expected.pass = head.passes_issued;
  expected.final_pass = head.passes_issued + 1 == head.passes;
  expected.erase = head.erase;
  expected.kind = head.kind;
  expected.sym = head.sym;
  expected.frame_start = data && head.sym == 1;
  expected.frame_end = data && f && !f->cut && head.sym == f->ctx.num_data;
  expected.log2n = d.ctx.log2n;
  expected.constellation = d.ctx.constellation;
  expected.iterations = head.iterations;
  std::string fault;
  if (!same_pass(pass, expected)) fault = "pass " + pass_text(pass) + ", model " + pass_text(expected);

  // Ready: transformed, reported, and with time interpolation the report of
  // the symbol three ahead (or the frame's last) is in. Each condition holds
  // from the clock after its strobe and the registered readiness shows it a
  // clock later, so a first pass is decided two clocks after the last of
  // them at the earliest, and three after the previous head's final pass.
  const bool first = head.passes_issued == 0;
  bool ready = slot.fft_done && slot.report_cycle >= 0 && slot.report_cycle < cycle;
  long long earliest = std::max(slot.fft_done_cycle, slot.report_cycle);
  const bool time_interp = ((frame_value(cycle - 1) >> 12) & 3) != 0;
  if (data && f && first) {
    const int last = f->cut ? f->last_transformed : f->ctx.num_data;
    const int ahead = std::min(head.sym + (time_interp ? 3 : 1), last);
    ready = ready && ahead < static_cast<int>(f->report_cycle.size()) &&
            f->report_cycle[ahead] >= 0 && f->report_cycle[ahead] < cycle;
    if (ready) earliest = std::max(earliest, f->report_cycle[ahead]);
  }
  if (data && f) earliest = std::max(earliest, f->header_cycle);
  earliest = std::max(earliest + 2, final_done_ + 3);
  if (first && last_symbol_held(head) && lock_view_ && lock_view_->tail_wait(cycle - 1))
    ready = false;
  if (!ready) fault = "pass " + pass_text(pass) + " before the symbol is ready";
  else if (first && cycle - 1 < earliest)
    fault = "pass " + pass_text(pass) + " decided before clock " + std::to_string(earliest) +
            ", the earliest its readiness allows";
  passes.check(fault.empty(), cycle, fault);

  if (head.passes_issued == 0) {
    SeqEstimate request;
    request.slot = head.slot;
    request.sym = head.sym;
    request.num_data = f && f->cut ? f->last_transformed : d.ctx.num_data;
    request.shift = d.shift;
    estimates_expected_.push_back(request);
  }
  head.passes_issued++;
  for (const auto &listener : pass_listeners_) listener(cycle, expected);
  if (!expected.final_pass) return;

  if (expected.erase) predictions().count(COUNT_ERASED, cycle);
  if (data && f) f->handed++;
  slot.state = SLOT_FREEING;
  pass_queue_.pop_front();
  try_close(cycle);
}

// A data symbol before the last is erased when the next symbol's report is
// bad with its SNR at or above SNR_LOW and its slope moved by more than
// PHASE_JUMP from this symbol's: the window moved between the two.
bool RxSequencer::successor_erased(const Symbol &head, long long cycle) const {
  const Frame *f = frame_by(head.frame);
  if (!f || head.kind != KIND_DATA || head.sym >= f->ctx.num_data) return false;
  const int next = head.sym + 1;
  // a window at or past a known cut may have been read after it was overwritten
  if (f->cut && next > f->last_transformed) return false;
  if (next >= static_cast<int>(f->report_cycle.size()) || f->report_cycle[next] < 0) return false;
  const uint32_t level = level_value(cycle);
  const unsigned snr_low = level & 0xffff;
  const unsigned phase_jump = level >> 16;
  const int moved = static_cast<int16_t>(
      static_cast<uint16_t>(f->report_slope[next] - f->report_slope[head.sym]));
  return f->report_bad[next] && f->report_snr[next] >= snr_low &&
         static_cast<unsigned>(moved < 0 ? -moved : moved) > phase_jump;
}

// the last data symbol of a frame that was not cut, with a good mark, is
// held for the tail check
bool RxSequencer::last_symbol_held(const Symbol &head) const {
  const Frame *f = frame_by(head.frame);
  return f && head.kind == KIND_DATA && !f->cut && head.sym == f->ctx.num_data &&
         !slots_[head.slot].desc.bad;
}

const RxSequencer::Frame *RxSequencer::frame_by(long long index) const {
  if (frame_.index == index) return &frame_;
  if (previous_.index == index) return &previous_;
  return nullptr;
}

uint32_t RxSequencer::level_value(long long cycle) const {
  uint32_t value = LGN_COFDM_LOCK_LEVEL_RESET;
  for (const auto &write : level_writes_) {
    if (write.first >= cycle) break;
    value = write.second;
  }
  return value;
}

void RxSequencer::estimate_requested(long long cycle, const SeqEstimate &request) {
  now_ = cycle;
  if (estimates_expected_.empty()) {
    estimates.check(false, cycle,
                    "estimate request for slot " + std::to_string(request.slot) +
                        " with no pass 0 in the model");
    return;
  }
  SeqEstimate expected = estimates_expected_.front();
  estimates_expected_.pop_front();
  expected.time_interp = (frame_value(cycle) >> 12) & 3;
  char text[200];
  std::snprintf(text, sizeof(text),
                "estimate request slot %d sym %d L %d shift %d interp %d, model %d %d %d %d %d",
                request.slot, request.sym, request.num_data, request.shift, request.time_interp,
                expected.slot, expected.sym, expected.num_data, expected.shift,
                expected.time_interp);
  estimates.check(request.slot == expected.slot && request.sym == expected.sym &&
                      request.num_data == expected.num_data && request.shift == expected.shift &&
                      request.time_interp == expected.time_interp,
                  cycle, text);
  for (const auto &listener : estimate_listeners_) listener(cycle, expected);
}

void RxSequencer::window_shown(long long cycle, bool later) {
  if (moves_expected_.empty()) {
    moves.check(false, cycle, "window move with none predicted");
    return;
  }
  const Move expected = moves_expected_.front();
  moves_expected_.pop_front();
  moves.check(expected.cycle == cycle && (expected.step > 0) == later, cycle,
              std::string("window move ") + (later ? "later" : "earlier") + ", model " +
                  (expected.step > 0 ? "later" : "earlier") + " in clock " +
                  std::to_string(expected.cycle));
}

void RxSequencer::pass_done(long long cycle, int slot) {
  now_ = cycle;
  if (slots_[slot & 3].state != SLOT_FREEING) return;
  free_slot(slot & 3, cycle + 2);
  final_done_ = cycle;
}

void RxSequencer::free_slot(int slot, long long from) {
  slots_[slot & 3].state = SLOT_FREE;
  slots_[slot & 3].free_from = from;
  if (claim_.valid && claim_.slot == (slot & 3)) take_claim(from);
}

// A data job other than the frame's last may be accepted before its slot is
// free when that slot belongs to the head of the pass queue, whose first pass
// has been decided, and no FFT job is outstanding. The model sees a pass when
// the pipeline accepts it, so a head whose first pass was decided and not yet
// accepted is not recognised here.
bool RxSequencer::early_allowed(int slot, int sym) const {
  if (claim_.valid || outstanding_ != 0 || state_ != DATA_JOBS || sym >= frame_.ctx.num_data)
    return false;
  // a slot freed by its final pass counts as free only from the clock after
  const Slot &s = slots_[slot & 3];
  if (s.state == SLOT_FREEING || (s.state == SLOT_FREE && s.free_from > now_)) return true;
  return s.state == SLOT_BUSY && !pass_queue_.empty() && pass_queue_.front().slot == (slot & 3) &&
         pass_queue_.front().passes_issued > 0;
}

// The claim is taken in the first clock in which the slot counts as free:
// the slot is held, the descriptor written and the symbol queued. A symbol
// at or past a cut is freed without a pass once transformed and reported.
void RxSequencer::take_claim(long long cycle) {
  const Claim claim = claim_;
  claim_ = Claim();
  Slot &s = slots_[claim.slot];
  s = Slot();
  s.state = SLOT_BUSY;
  s.frame = claim.frame;
  s.desc = claim.desc;
  descriptors_expected_.push_back({claim.slot, claim.desc});
  for (const auto &listener : descriptor_listeners_) listener(cycle, claim.slot, claim.desc);
  const Frame *f = frame_by(claim.frame);
  if (f && f->cut && claim.sym > f->last_transformed) {
    s.cut = true;
    return;
  }
  Symbol symbol;
  symbol.slot = claim.slot;
  symbol.sym = claim.sym;
  symbol.frame = claim.frame;
  pass_queue_.push_back(symbol);
}

// A symbol at or past a cut is freed once its FFT is done and its report is
// in, by the pass scheduler when it reaches the head, so the clock it counts
// as free from is given as the earliest it can be.
void RxSequencer::free_cut(int slot, long long cycle) {
  Slot &s = slots_[slot & 3];
  if (s.state == SLOT_FREE || !s.fft_done || s.report_cycle < 0) return;
  free_slot(slot, std::max(std::max(s.fft_done_cycle, s.report_cycle) + 1, cycle) + 2);
}

void RxSequencer::skew_error(long long cycle) {
  if (!armed_) return;
  now_ = std::max(now_, cycle);
  flushing_ = true;
}

// the datapath clear empties every unit; registers and counters are kept
void RxSequencer::clear(long long cycle) {
  now_ = cycle;
  predictions().datapath_clear(cycle);
  match_arrivals();
  for (const Arrival &left : arrivals_model_)
    entries.check(false, cycle, "detection arriving " + arrival_text(left) + " not shown");
  for (const Arrival &left : arrivals_shown_)
    entries.check(false, cycle, "detection arriving " + arrival_text(left) + " not modelled");
  arrivals_model_.clear();
  arrivals_shown_.clear();
  while (!forming_.empty() && forming_.back().cycle >= cycle) forming_.pop_back();
  track_off(cycle);
  step_armed_ = false;
  good_end_valid_ = false;
  boundary_off_ = false;
  recorded_known_ = false;
  mark_wait_ = false;
  held_ = false;
  decoded_.clear();
  flushing_ = false;
  pairs_since_clear_ = 0;
  set_state(IDLE, cycle);
  queue_.clear();
  holdover_pending_ = false;
  moves_.clear();
  requests_.clear();
  outstanding_ = 0;
  preamble_slot_ = -1;
  seed_slot_ = -1;
  seed_done_ = -10;
  seed_over_ = 0;
  sig_over_ = 0;
  seed_half_ = false;
  next_slot_ = 0;
  final_done_ = -10;
  for (Slot &slot : slots_) slot = Slot();
  claim_ = Claim();
  pass_queue_.clear();
  close_pending_ = false;
  if (frame_.index >= 0) {
    frame_.cut = true;
    frame_.ended_in_holdover = true;
  }
  if (lock_inputs_) lock_inputs_->datapath_reset(cycle);
  const uint32_t value = frame_value(cycle + 1);
  const int log2n = value & 15;
  const int guard = (value >> 4) & 3;
  if (guard != 3 && log2n >= 8 && log2n <= log2_n_max_) {
    config_pending_ = true;
    config_write_ = cycle;
    pending_log2n_ = log2n;
    pending_guard_ = guard;
  }
  idle_check(cycle + 1);
}

SeqAgcGate RxSequencer::agc_gate(long long cycle, bool pair_valid, uint32_t sidx) const {
  (void)pair_valid;
  (void)sidx;
  int mode = GATE_FREE;
  for (const auto &change : gate_modes_)
    if (change.first <= cycle) mode = change.second;

  // a detection that is not stale waits in the queue
  bool waiting = false;
  for (const auto &entry : waiting_log_) {
    if (entry.push >= cycle || (entry.pop >= 0 && entry.pop < cycle)) continue;
    Queued d;
    d.position = entry.position;
    if (!stale(d)) waiting = true;
  }

  SeqAgcGate gate;
  gate.freeze = mode == GATE_FROZEN || waiting;
  if (mode == GATE_FREE)
    gate.step_enable = !gate.freeze;
  else
    gate.step_enable = !gate.freeze && std::find(step_cycles_.begin(), step_cycles_.end(),
                                                 cycle) != step_cycles_.end();
  return gate;
}

void RxSequencer::track_on(long long cycle) { track_changes_.push_back({cycle, true}); }

void RxSequencer::track_off(long long cycle) {
  if (!track_changes_.empty() && track_changes_.back().second)
    track_changes_.push_back({cycle + 1, false});
}

bool RxSequencer::track_enable(long long cycle) const {
  bool on = false;
  for (auto it = track_changes_.rbegin(); it != track_changes_.rend(); ++it)
    if (it->first <= cycle) {
      on = it->second;
      break;
    }
  return on;
}

std::string RxSequencer::strobe_text(const Strobe &s) {
  char text[160];
  std::snprintf(text, sizeof(text),
                "op %d clock %lld position %u period %d early %d status %d sym %d open %d", s.op,
                s.cycle, s.position, s.period, s.early, s.status, s.sym, s.open);
  return text;
}

bool RxSequencer::same_strobe(const Strobe &a, const Strobe &b) {
  return a.op == b.op && a.cycle == b.cycle && a.position == b.position &&
         a.period == b.period && a.early == b.early && a.status == b.status && a.sym == b.sym &&
         a.open == b.open;
}

// the model's strobes and the design's are matched in order, whichever comes first
void RxSequencer::strobe(const Strobe &model) {
  auto &shown = strobes_shown_[model.op];
  if (shown.empty()) {
    strobes_model_[model.op].push_back(model);
    return;
  }
  const Strobe design = shown.front();
  shown.pop_front();
  strobes.check(same_strobe(design, model), design.cycle,
                "sequencer strobe " + strobe_text(design) + ", model " + strobe_text(model));
}

void RxSequencer::strobe_shown(const Strobe &design) {
  auto &model = strobes_model_[design.op];
  if (model.empty()) {
    strobes_shown_[design.op].push_back(design);
    return;
  }
  const Strobe expected = model.front();
  model.pop_front();
  strobes.check(same_strobe(design, expected), design.cycle,
                "sequencer strobe " + strobe_text(design) + ", model " + strobe_text(expected));
}

// A close request is the model's when it cuts a frame. One of a flush comes
// from the design, whose output says whether a frame is open.
void RxSequencer::close_shown(const Strobe &design) {
  if (design.status == END_CUT_FLUSH) {
    if (design.open) predictions().count(COUNT_FRAME_CUT, design.cycle);
    return;
  }
  if (close_strobes_.empty()) {
    strobes.check(false, design.cycle, "close request " + strobe_text(design) + " not predicted");
    return;
  }
  Strobe expected = close_strobes_.front();
  close_strobes_.pop_front();
  expected.cycle = design.cycle;
  strobes.check(same_strobe(design, expected), design.cycle,
                "close request " + strobe_text(design) + ", model " + strobe_text(expected));
  if (expected.open) predictions().count(COUNT_FRAME_CUT, design.cycle);
}

// An update leaves in the clock after its decision, which the gate of the
// clock before must allow. The detector's busy is not the sequencer's.
void RxSequencer::gain_shown(long long cycle, int ant) {
  const SeqAgcGate gate = agc_gate(cycle - 1, last_pair_cycle_ == cycle - 1, last_pair_);
  gains.check(!gate.freeze && gate.step_enable, cycle,
              "gain update of antenna " + std::to_string(ant) + " where the model's gate " +
                  (gate.freeze ? "freezes the AGC" : "allows no step") + ", state " +
                  std::to_string(state_) + ", last pair " + std::to_string(last_pair_));
}

void RxSequencer::finish() {
  const long long left = static_cast<long long>(estimates_expected_.size() +
                                                descriptors_expected_.size());
  if (left > 0) {
    estimates.check(estimates_expected_.empty(), now_,
                    std::to_string(estimates_expected_.size()) +
                        " predicted estimate requests never made");
    descriptors.check(descriptors_expected_.empty(), now_,
                      std::to_string(descriptors_expected_.size()) +
                          " predicted descriptors never written");
  }
  estimates_expected_.clear();
  descriptors_expected_.clear();
  if (!searches_expected_.empty())
    searches.check(false, now_, "predicted search size change never shown");
  searches_expected_.clear();
  for (auto &entry : strobes_model_)
    for (const Strobe &left : entry.second)
      strobes.check(false, left.cycle, "predicted strobe never shown: " + strobe_text(left));
  for (auto &entry : strobes_shown_)
    for (const Strobe &left : entry.second)
      strobes.check(false, left.cycle, "strobe the model did not predict: " + strobe_text(left));
  strobes_model_.clear();
  strobes_shown_.clear();
  for (const Strobe &left : close_strobes_)
    strobes.check(false, now_, "predicted close request never made: " + strobe_text(left));
  close_strobes_.clear();
  if (!decoded_.empty())
    headers.check(false, now_, "header decoded by the model with no result in the design");
  decoded_.clear();
  match_arrivals();
  for (const Arrival &left : arrivals_model_)
    entries.check(false, now_, "detection arriving " + arrival_text(left) + " not shown");
  for (const Arrival &left : arrivals_shown_)
    entries.check(false, now_, "detection arriving " + arrival_text(left) + " not modelled");
  arrivals_model_.clear();
  arrivals_shown_.clear();
  if (!moves_expected_.empty()) moves.check(false, now_, "predicted window move never made");
  moves_expected_.clear();
  if (!closes_expected_.empty())
    closes.check(false, now_, "predicted closing beat never sent");
  closes_expected_.clear();
}

long long RxSequencer::mismatches() const {
  return searches.mismatches + entries.mismatches + integers.mismatches + xcorrs.mismatches +
         halves_checks.mismatches +
         detections.mismatches + moves.mismatches + gains.mismatches +
         strobes.mismatches + headers.mismatches + jobs.mismatches +
         descriptors.mismatches + passes.mismatches + estimates.mismatches + closes.mismatches;
}

void RxSequencer::summary(FILE *file) const {
  const std::pair<const char *, const SeqCount *> lines[] = {
      {"search sizes", &searches},
      {"detections entering the queue", &entries},
      {"integer CFO results", &integers},
      {"cross-correlation results", &xcorrs},
      {"halves checks", &halves_checks},
      {"detections taken", &detections},
      {"window moves", &moves},     {"gain updates against the AGC gate", &gains},
      {"strobes", &strobes},        {"header results", &headers},
      {"jobs", &jobs},              {"slot descriptors", &descriptors},
      {"pass requests", &passes},   {"estimate requests", &estimates},
      {"closing statuses", &closes}};
  for (const auto &line : lines) {
    std::fprintf(file, "model sequencer %s: %lld compared, %lld mismatches\n", line.first,
                 line.second->compared, line.second->mismatches);
    if (!line.second->first.empty()) std::fprintf(file, "  first: %s\n", line.second->first.c_str());
  }
  std::fprintf(file,
               "model sequencer: %lld stale detections, %lld false alarms, %lld cuts, %lld "
               "window moves, %lld holdover endings, %lld forced detections, %lld early "
               "candidates rejected, %lld symbols erased by the successor or tail check, %lld "
               "end records lapsed, %lld candidates refused by the halves check, %lld good "
               "headers refused after a drop, %lld for the range of their transforms, %lld data "
               "jobs taken early\n",
               stale_dropped, false_alarms, cuts, window_moves, holdover_endings, forced_taken,
               early_rejected, extra_erasures, record_lapses, halves_refused, headers_refused,
               ranges_refused, early_jobs);
  std::fprintf(file,
               "model sequencer: %lld half seed jobs, %lld frames taken with an antenna left out, "
               "%lld seed windows refused before the first buffered sample\n",
               half_seeds, frames_left_out, seed_refused);
}

void RxSequencer::probe(const lgn_stage::Event &e) {
  using namespace lgn_stage;
  auto field = [&](const char *name) {
    const int index = field_index(e.stream, name);
    return index < 0 ? 0LL : static_cast<long long>(e[index]);
  };
  const long long cycle = e.cycle;
  if (!armed_) return;
  admit(cycle);
  switch (e.stream) {
    case PAIR:
      pair(cycle, static_cast<uint32_t>(field("sidx")));
      break;
    case SEARCH:
      search_shown(cycle, static_cast<int>(field("log2n")));
      break;
    case DETECT: {
      const int op = static_cast<int>(field("op"));
      const uint32_t position = static_cast<uint32_t>(field("position"));
      const int frac = static_cast<int>(field("frac_cfo"));
      if ((op == 0 || op == 1) && front_driven_) {
        Arrival shown;
        shown.cycle = cycle;
        shown.position = position;
        shown.frac_cfo = frac;
        shown.dropped = op == 1;
        arrival_shown(shown);
      } else if (op == 0) {
        detection(cycle, position, frac);
      }
      if (op == 2) detection_taken(cycle, position, frac, static_cast<int>(field("halves_best")));
      break;
    }
    case INT_CFO: {
      const bool ok = field("ok") != 0;
      if (!front_driven_) {
        integer_result(cycle, ok);
        break;
      }
      const int slot = static_cast<int>(field("slot"));
      const int log2n = static_cast<int>(field("log2n"));
      const int offset = static_cast<int>(field("offset"));
      IntCfoResult model;
      const bool searching = state_ == INTEGER_SEARCH;
      const bool formed = searching && front_integer_result(preamble_slot_, frame_.ctx.log2n, model);
      char text[200];
      std::snprintf(text, sizeof(text),
                    "integer result slot %d log2n %d ok %d offset %d, model %s slot %d log2n %d "
                    "ok %d offset %d",
                    slot, log2n, ok, offset, formed ? "" : "(none)", preamble_slot_,
                    frame_.ctx.log2n, model.ok, model.offset);
      integers.check(formed && slot == preamble_slot_ && log2n == frame_.ctx.log2n &&
                         model.ok == ok && (!ok || model.offset == offset),
                     cycle, text);
      integer_result(cycle, formed ? model.ok : ok);
      break;
    }
    case XCORR: {
      if (field("op") == 0) {
        if (front_driven_ && state_ == CROSS_CORRELATION) {
          char best[120];
          std::snprintf(best, sizeof(best), "cross-correlation request halves_best %lld, model %d",
                        static_cast<long long>(field("halves_best")), candidate_.halves_best);
          halves_checks.check(field("halves_best") == candidate_.halves_best, cycle, best);
        }
        xcorr_request(cycle);
        break;
      }
      const bool ok = field("ok") != 0;
      const uint32_t position = static_cast<uint32_t>(field("position"));
      if (!front_driven_) {
        xcorr_result(cycle, ok, position);
        break;
      }
      XcorrResult model;
      const bool correlating = state_ == CROSS_CORRELATION;
      const bool found = correlating && front_xcorr_result(model);
      const bool formed = found && model.specified;
      char text[200];
      std::snprintf(text, sizeof(text),
                    "cross-correlation result ok %d position %u, model %s ok %d position %u", ok,
                    position, formed ? "" : "(none)", model.ok, model.position);
      // The position of a rejected candidate is not specified, nor is a result on beats that
      // were never written, which the design then decides.
      if (!found || model.specified)
        xcorrs.check(formed && model.ok == ok && (!ok || model.position == position), cycle, text);

      // halves check of the model's refined position against the candidate's run
      HalvesResult halves;
      if (formed && model.ok && front_model())
        halves = front_model()->halves_check(model.position, frame_.ctx.log2n, frame_.ctx.guard,
                                             candidate_.halves_best);
      const bool known = field("halves_known") != 0;
      const bool whole = field("halves_whole") != 0;
      const int level = static_cast<int>(field("halves_level"));
      std::snprintf(text, sizeof(text),
                    "halves check at %u (best %d): known %d whole %d level %d, model %d %d %d",
                    position, candidate_.halves_best, known, whole, level, halves.known,
                    halves.whole, halves.level);
      halves_checks.check(!formed || (halves.known == known && halves.whole == whole &&
                                      (!known || halves.level == level)),
                          cycle, text);
      xcorr_result(cycle, formed ? model.ok : ok, formed ? model.position : position,
                   formed ? halves.known : known, formed ? halves.whole : whole,
                   formed ? halves.level : level);
      break;
    }
    case JOB: {
      FftJob job;
      job.slot = static_cast<int>(field("slot"));
      job.kind = static_cast<int>(field("kind"));
      job.sym = static_cast<int>(field("sym"));
      job.start = static_cast<uint32_t>(field("start"));
      job.shift = static_cast<int>(field("shift"));
      job.ctx.log2n = static_cast<int>(field("log2n"));
      job.ctx.guard = static_cast<int>(field("guard"));
      job.ctx.constellation = static_cast<int>(field("const"));
      job.ctx.num_data = static_cast<int>(field("num_data"));
      job.ctx.parity = field("parity") != 0;
      job.half = field("half") != 0;
      job.ctx.ant_off = static_cast<int>(field("ant_off"));
      job_accepted(cycle, job);
      break;
    }
    case SLOT: {
      SlotDescriptor d;
      d.kind = static_cast<int>(field("kind"));
      d.sym = static_cast<int>(field("sym"));
      d.pilot_phase = static_cast<int>(field("pilot_phase"));
      d.exponent[0] = static_cast<int>(field("exp0"));
      d.exponent[1] = static_cast<int>(field("exp1"));
      d.shift = static_cast<int>(field("shift"));
      d.noise_var[0] = static_cast<unsigned>(field("nvar0"));
      d.noise_var[1] = static_cast<unsigned>(field("nvar1"));
      d.bad = field("bad") != 0;
      d.ctx.log2n = static_cast<int>(field("log2n"));
      d.ctx.guard = static_cast<int>(field("guard"));
      d.ctx.constellation = static_cast<int>(field("const"));
      d.ctx.num_data = static_cast<int>(field("num_data"));
      d.ctx.parity = field("parity") != 0;
      d.ctx.ant_off = static_cast<int>(field("ant_off"));
      descriptor_written(cycle, static_cast<int>(field("slot")), d);
      break;
    }
    case FFT_DONE:
      fft_done(cycle, static_cast<int>(field("slot")));
      break;
    case WINDOW:
      window_shown(cycle, field("later") != 0);
      break;
    case GAIN:
      gain_shown(cycle, static_cast<int>(field("ant")));
      break;
    case PASS: {
      SeqPass p;
      p.slot = static_cast<int>(field("slot"));
      p.pass = static_cast<int>(field("pass"));
      p.final_pass = field("final") != 0;
      p.erase = field("erase") != 0;
      p.kind = static_cast<int>(field("kind"));
      p.sym = static_cast<int>(field("sym"));
      p.frame_start = field("frame_start") != 0;
      p.frame_end = field("frame_end") != 0;
      p.log2n = static_cast<int>(field("log2n"));
      p.constellation = static_cast<int>(field("const"));
      pass_accepted(cycle, p);
      break;
    }
    case SEQ: {
      Strobe shown;
      shown.op = static_cast<int>(field("op"));
      shown.cycle = cycle;
      shown.position = static_cast<uint32_t>(field("position"));
      shown.period = static_cast<int>(field("period"));
      shown.early = field("early") != 0;
      shown.status = static_cast<int>(field("status"));
      shown.sym = static_cast<int>(field("sym"));
      shown.open = field("open") != 0;
      switch (shown.op) {
        case 2:
          header_shown(cycle, field("good") != 0, shown.status, static_cast<int>(field("const")),
                       static_cast<int>(field("num_data")));
          break;
        case 6:
          overrun(cycle);
          break;
        case 7:
          pass_done(cycle, static_cast<int>(field("slot")));
          break;
        case 8:
          close_shown(shown);
          break;
        case 11:
          clear(cycle);
          break;
        case 0:
        case 1:
        case 3:
        case 4:
        case 5:
        case 12:
        case 13:
          strobe_shown(shown);
          break;
        default:
          break;
      }
      break;
    }
    case CHEST_REQ: {
      SeqEstimate r;
      r.slot = static_cast<int>(field("slot"));
      r.sym = static_cast<int>(field("sym"));
      r.time_interp = static_cast<int>(field("time_interp"));
      r.num_data = static_cast<int>(field("num_data"));
      r.shift = static_cast<int>(field("shift"));
      estimate_requested(cycle, r);
      break;
    }
    case LOCK:
      probe_lock_state_ = static_cast<int>(field("state"));
      break;
    default:
      break;
  }
}

RxSequencer &rx_sequencer() {
  static RxSequencer instance;
  return instance;
}

}  // namespace lgn
