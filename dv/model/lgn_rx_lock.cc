#include "lgn_rx_lock.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "lgn_rx_front.h"
#include "lgn_rx_level_step.h"
#include "lgn_rx_seq.h"
#include "lgn_rx_stage_check.h"
#include "lgn_stage_sink.h"

namespace lgn {

namespace {

int32_t ahead(uint32_t later, uint32_t earlier) { return static_cast<int32_t>(later - earlier); }

const char *state_name(int state) {
  static const char *names[] = {"searching", "header", "locked", "holdover"};
  return state >= 0 && state < 4 ? names[state] : "?";
}

const char *op_name(int op) {
  static const char *names[] = {"loss of lock", "relock", "end of transmission"};
  return op >= 0 && op < 3 ? names[op] : "?";
}

// the seq probe's operations that the supervisor takes
enum SeqOp {
  SEQ_CANDIDATE = 0,
  SEQ_FALSE_ALARM = 1,
  SEQ_HEADER = 2,
  SEQ_FRAME_END = 3,
  SEQ_OVERRUN_CUT = 4,
  SEQ_HOLDOVER_CUT = 5,
  SEQ_CLEAR = 11
};

}  // namespace

std::string lock_cause_text(int causes) {
  static const char *names[] = {"bad run",      "phase jump",    "failed header",
                                "power drop",   "slip",          "missed frame",
                                "late bad mark", "fall at the end"};
  std::string text;
  for (int bit = 0; bit < 8; bit++) {
    if (!((causes >> bit) & 1)) continue;
    if (!text.empty()) text += " and ";
    text += names[bit];
  }
  return text.empty() ? "none" : text;
}

void LockSupervisor::open(int num_ant, bool probe_timeline, bool probe_reports) {
  num_ant_ = std::max(1, std::min(num_ant, 2));
  probe_timeline_ = probe_timeline;
  lgn_stage::subscribe([](const lgn_stage::Event &event) { lock_supervisor().probe_event(event); });
  if (!probe_reports) {
    listen_reports([](const ChainedReport &chained) {
      LockSupervisor &lock = lock_supervisor();
      if (!chained.equal) lock.counts_.reports_differ++;
      lock.pilot_report(chained.cycle, chained.report.sym, chained.report.bad,
                        chained.report.jump);
    });
  }
  probe_reports_ = probe_reports;
  if (!probe_timeline) rx_sequencer().set_lock(this, this);
}

// inputs

LockSupervisor::Strobes &LockSupervisor::at(long long cycle) {
  if (cycle <= done_ - 1) {
    counts_.late_inputs++;
    if (trace_) std::printf("lock: strobe of clock %lld after clock %lld was run\n", cycle, done_);
    cycle = done_;
  }
  return strobes_[cycle];
}

// the front end model is opened by its own monitor, so it is looked for at
// the first reset
void LockSupervisor::hardware_reset(long long cycle) {
  if (!front_driven_ && front_model()) {
    front_driven_ = true;
    observe_front([](const RxFront &front, int64_t clock) {
      lock_supervisor().front_clock(front, clock);
    });
  }
  level_step_rule().attach();

  reset_cycle_ = cycle;
  model_headers_.clear();
  design_headers_.clear();
  strobes_.erase(strobes_.begin(), strobes_.upper_bound(cycle));
  writes_.erase(writes_.begin(), writes_.upper_bound(cycle));
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::register_write(long long cycle, int addr, uint32_t data, int strobe) {
  writes_[cycle].push_back({addr, {data, strobe}});
}

void LockSupervisor::pilot_report(long long cycle, int symbol, bool bad, bool jump) {
  counts_.reports++;
  if (symbol == 0) return;
  Strobes &strobes = at(cycle);
  strobes.report = true;
  strobes.mark.symbol = symbol;
  strobes.mark.bad = bad;
  strobes.mark.jump = jump;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::candidate_passed(long long cycle, uint32_t coarse_position,
                                      int symbol_period) {
  Strobes &strobes = at(cycle);
  strobes.candidate = true;
  strobes.coarse = coarse_position;
  strobes.period = symbol_period;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::candidate_flags(long long cycle, bool intrude, bool moved) {
  Strobes &strobes = at(cycle);
  strobes.intrude = intrude;
  strobes.moved = moved;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::candidate_taken(long long cycle, bool before_end, int symbol_period) {
  Strobes &strobes = at(cycle);
  strobes.taken = true;
  strobes.taken_before_end = before_end;
  strobes.taken_period = symbol_period;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::false_alarm(long long cycle) {
  at(cycle).false_alarm = true;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::acquisition_span(long long cycle, uint32_t start, uint32_t end) {
  Strobes &strobes = at(cycle);
  strobes.span = true;
  strobes.span_start = start;
  strobes.span_end = end;

  // data symbol 1's window starts one guard after the signaling window's end
  if (strobes.period > 0) {
    const int size = 1 << (31 - __builtin_clz(static_cast<unsigned>(strobes.period)));
    const uint32_t data_start = end + static_cast<uint32_t>(strobes.period - size);
    level_step_rule().candidate(cycle, start, data_start, data_start + static_cast<uint32_t>(size));
  }
  if (!front_driven_) run_until(cycle - 1);
}

// A drop counts for the span when it starts before the span's end, and at or
// after its start or with its latest pair 64 samples or more into it.
bool LockSupervisor::spoilt_counts(uint32_t first, uint32_t last) const {
  return ahead(span_end_, first) > 0 &&
         (ahead(first, span_start_) >= 0 || ahead(last, span_start_ + 64) >= 0);
}

// the spoilt flag as registered in a clock
bool LockSupervisor::acquisition_spoilt(long long cycle) const {
  bool spoilt = false;
  for (const auto &change : spoilt_changes_) {
    if (change.first > cycle) break;
    spoilt = change.second;
  }
  return spoilt;
}

void LockSupervisor::record_lapse(long long cycle) {
  at(cycle).lapse = true;
  if (!front_driven_) run_until(cycle - 1);
}

// The tail wait and verdict of a clock are those recorded up to the clock
// before, because both are registered in their decision clock.
bool LockSupervisor::tail_wait(long long cycle) const {
  bool wait = false;
  for (const auto &change : tail_changes_) {
    if (change.first > cycle) break;
    wait = change.second.first;
  }
  return wait;
}

bool LockSupervisor::tail_verdict(long long cycle) const {
  bool verdict = false;
  for (const auto &change : tail_changes_) {
    if (change.first > cycle) break;
    verdict = change.second.second;
  }
  return verdict;
}

void LockSupervisor::tail_record(long long clock) {
  const bool wait = watch_ && held_ && !tail_bounded_;
  if (!tail_changes_.empty() && tail_changes_.back().second.first == wait &&
      tail_changes_.back().second.second == verdict_)
    return;
  tail_changes_.push_back({clock + 1, {wait, verdict_}});
  if (tail_changes_.size() > 64) tail_changes_.erase(tail_changes_.begin());
}

// a candidate placed more than 16 samples before the last good frame's end,
// rejected alone or with the candidate passed
void LockSupervisor::candidate_early(long long cycle) {
  at(cycle).early = true;
  if (!front_driven_) run_until(cycle - 1);
}

// The clock of a header result is the design's (seq probe), because the
// pass pipeline's timing up to the header decoder's last soft value is left
// to timing. The result itself is the model's.
void LockSupervisor::header_result(long long cycle, bool good) {
  if (!probe_timeline_) {
    model_headers_.push_back(good);
    pair_headers();
    return;
  }
  header_strobe(cycle, good);
}

void LockSupervisor::pair_headers() {
  while (!model_headers_.empty() && !design_headers_.empty()) {
    const bool good = model_headers_.front();
    const std::pair<long long, bool> design = design_headers_.front();
    model_headers_.pop_front();
    design_headers_.pop_front();
    counts_.headers++;
    if (good != design.second) {
      counts_.header_mismatches++;
      mismatch(std::string("header result at clock ") + std::to_string(design.first) +
               ": model " + (good ? "good" : "failed") + ", design " +
               (design.second ? "good" : "failed"));
    }
    header_strobe(design.first, good);
  }
}

void LockSupervisor::header_strobe(long long cycle, bool good) {
  Strobes &strobes = at(cycle);
  strobes.header = true;
  strobes.good = good;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::data_job(long long cycle, int symbol) {
  Strobes &strobes = at(cycle);
  strobes.next_symbol = symbol + 1;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::frame_end_by_count(long long cycle, uint32_t end_by_count, int log2n) {
  Strobes &strobes = at(cycle);
  strobes.end_known = true;
  strobes.end = end_by_count;
  strobes.end_log2n = log2n;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::timeline_end(long long cycle, uint32_t end_by_count) {
  Strobes &strobes = at(cycle);
  strobes.frame_end = true;
  strobes.end_by_count = end_by_count;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::frame_cut(long long cycle, int end_status) {
  (void)end_status;
  Strobes &strobes = at(cycle);
  strobes.cut = true;
  if (!front_driven_) run_until(cycle - 1);
}

void LockSupervisor::datapath_reset(long long cycle) {
  at(cycle).clear = true;
  if (!front_driven_) run_until(cycle - 1);
}

// clocks

void LockSupervisor::front_clock(const RxFront &front, long long clock) {
  if (clock <= done_) return;
  run_until(clock - 1);
  step(clock, &front);
}

void LockSupervisor::run_until(long long clock) {
  while (done_ < clock) step(done_ + 1, nullptr);
}

// One clock: the decision of the strobes raised in the clock before, then
// the pair and the level strobes of this clock, then the register writes
// acting in it.
void LockSupervisor::step(long long clock, const RxFront *front) {
  done_ = clock;
  if (clock <= reset_cycle_ || (front && front->in_reset())) {
    reset_all();
    strobes_.erase(strobes_.begin(), strobes_.upper_bound(clock));
    writes_.erase(writes_.begin(), writes_.upper_bound(clock));
    return;
  }

  // the drop, the pause and the dip of this clock, where a dip needs one antenna only
  bool all_below = true, all_paused = true, some_dipped = false, all_silent = true;
  bool all_fallen = true;
  for (int ant = 0; ant < num_ant_; ant++) {
    all_fallen = all_fallen && running_known_[ant] && fallen_[ant];
    all_below = all_below && level_known_[ant] && below_[ant];
    all_paused = all_paused && level_known_[ant] && paused_[ant];
    some_dipped = some_dipped || (level_known_[ant] && dipped_[ant]);
    all_silent = all_silent && level_known_[ant] && silent_[ant];
  }
  const bool drop_before = drop_, pause_before = pause_;
  drop_ = all_below && cfg_.run > 0 && drop_run_ >= cfg_.run;
  const bool hit = drop_ && !drop_before;
  pause_ = all_paused && (cfg_.run == 0 || pause_run_ >= cfg_.run);
  dip_ = some_dipped && (cfg_.run == 0 || dip_run_ >= cfg_.run);

  // the pair presented in this clock, which the second missed-frame limit reads
  newest_valid_ = pair_seen_;
  newest_pair_ = last_pair_;
  if (front && front->pair_valid()) {
    newest_valid_ = true;
    newest_pair_ = front->pair().sidx;
  }
  const bool fall_begins = all_fallen && !falling_;
  if (fall_begins) fall_start_ = newest_pair_;
  falling_ = all_fallen;

  // The drop starts at the first pair of a fall that holds in the clock in which its run
  // leaves 0, or else of the first fall that begins later while every antenna stays below
  // the floor, up to the clock in which the drop begins, or else at the run's first pair.
  const bool pair_now = front && front->pair_valid();
  if (pair_now && all_below && drop_run_ == 0) {
    run_first_ = newest_pair_;
    start_dated_ = falling_;
    drop_start_ = falling_ ? fall_start_ : newest_pair_;
  } else if (all_below && drop_run_ > 0 && !drop_before && !start_dated_ && fall_begins) {
    start_dated_ = true;
    drop_start_ = fall_start_;
  }

  // decision of the strobes of the clock before, unless a clear takes it
  const bool end_known_before = frame_end_known_ && clock >= end_from_;
  auto raised = strobes_.find(clock - 1);
  auto now = strobes_.find(clock);

  // The span registered at a judgment shows from the next clock, in which
  // the flag is taken afresh after a candidate passed. Only a kept drop
  // whose level has come back spoils, so a level step down that the frozen
  // gain leaves below the floor refuses nothing.
  bool spoilt_next = spoilt_;
  if (raised != strobes_.end() && raised->second.span) {
    span_start_ = raised->second.span_start;
    span_end_ = raised->second.span_end;
  }
  const bool kept_back = back_ && kept_valid_ && spoilt_counts(kept_first_, kept_last_);
  if (raised != strobes_.end() && raised->second.candidate)
    spoilt_next = kept_back;
  else if (state_ == LOCK_HEADER && kept_back)
    spoilt_next = true;
  // the latest drop as kept up to the clock before, against this clock's span
  const bool kept_reaches =
      kept_valid_ &&
      (ahead(kept_first_, span_start_) >= 0 || ahead(kept_last_, span_start_ + 64) >= 0);
  if (drop_) {
    if (!drop_before) kept_first_ = run_first_;
    kept_valid_ = true;
    kept_last_ = newest_pair_;
  } else if (kept_valid_ && newest_valid_ &&
             ahead(newest_pair_, kept_last_ + rx_sequencer().buffer_depth()) >= 0) {
    kept_valid_ = false;
  }
  const bool raised_header = raised != strobes_.end() && raised->second.header;
  if (now != strobes_.end() && now->second.clear) clear_cycle_ = clock;
  const bool discarded = clock - 1 == clear_cycle_ || clock - 1 == clear_cycle_ + 1;
  if (clock == clear_cycle_) {
    clear_frame();
    spoilt_next = false;
    if (state_ != LOCK_SEARCHING) change(clock, LOCK_SEARCHING);
  } else if (!discarded) {
    const Strobes strobes = raised == strobes_.end() ? Strobes() : raised->second;
    const bool watched = watch_;
    decide(clock, strobes, drop_before, kept_reaches);

    // Flags of the watch, in force from the next clock. The watch runs from
    // the clock after the decision that starts it up to and including the
    // decision that stops it.
    if (watched) {
      if (dip_) dip_flag_ = true;
      if (pause_) pause_flag_ = true;
      if (strobes.taken)
        candidate_flag_ = true;
      else if (strobes.false_alarm)
        candidate_flag_ = false;
    }
    if (!watch_) dip_flag_ = pause_flag_ = candidate_flag_ = false;

    // The fall record and the tail zero flag, set after a candidate's clear and a header's
    // clear of this clock, and declared from the next clock in which the watch runs.
    if (falling_ && all_below && end_known_before && period_ > 0 &&
        ahead(fall_start_, end_by_count_ - static_cast<uint32_t>(period_)) >= 0 &&
        ahead(end_by_count_, fall_start_) > 0) {
      fall_recorded_ = true;
      tail_zero_ = true;
    }
  }
  if (raised != strobes_.end()) strobes_.erase(raised);
  if (spoilt_next != spoilt_) {
    spoilt_changes_.push_back({clock + 1, spoilt_next});
    while (spoilt_changes_.size() > 16) spoilt_changes_.pop_front();
  }
  spoilt_ = spoilt_next;

  // Zeros over the end of the last FFT window: every antenna silent (the
  // peak of its level window below the floor and 14 dB below the running
  // level) near the end by count after a
  // fall below the floor that was itself near it. A header result in this
  // clock clears the flag first.
  const bool in_period =
      end_known_ && newest_valid_ && period_ > 0 &&
      ahead(newest_pair_, end_by_count_ - static_cast<uint32_t>(period_)) >= 0;
  const bool near_end = in_period && ahead(end_by_count_ + 14, newest_pair_) >= 0;
  const bool fall = all_below && !below_before_;
  if (fall) fall_near_end_ = near_end;
  below_before_ = all_below;
  const bool header_now = !discarded && clock != clear_cycle_ && raised_header;
  if (!header_now && all_silent && near_end && fall_near_end_) tail_zero_ = true;

  // pair of this clock
  const bool pair = front && front->pair_valid();

  // Return of the level: every antenna 10 dB above its weakest level over
  // the clocks from the later of the drop's first pair and the start of the
  // block before the latest one, up to the clock before. The drop's first
  // clock is that of the current run until the drop begins, so the new
  // drop's weakest level holds in the clock in which it begins.
  for (int ant = 0; ant < num_ant_; ant++)
    if (history_[ant].empty() || history_[ant].back().second != level_[ant])
      history_[ant].push_back({clock, level_[ant]});
  if (clock != clear_cycle_) {
    if (hit) drop_clock_ = run_clock_;
    if (hit) drop_seen_ = true;
    const long long from = blocks_ >= 2 ? std::max(drop_clock_, block_before_) : drop_clock_;
    bool all_risen = true;
    for (int ant = 0; ant < num_ant_; ant++) {
      int weakest = 0;
      if (drop_seen_) {
        const auto &kept = history_[ant];
        for (size_t i = 0; i < kept.size() && kept[i].first < clock; i++)
          if (i + 1 == kept.size() || kept[i + 1].first > from)
            weakest = std::max(weakest, kept[i].second);
      }
      weakest_[ant] = weakest;
      all_risen = all_risen && level_[ant] + 40 <= weakest;
    }
    if (hit)
      back_ = false;
    else if (all_risen)
      back_ = true;
  }
  if (pair && all_below && drop_run_ == 0) run_clock_ = clock;

  // blocks of 256 pairs, and the levels older than the block before the latest
  if (pair) {
    if (pair_count_ == 255) {
      block_before_ = block_latest_;
      block_latest_ = clock;
      blocks_ = std::min(2, blocks_ + 1);
    }
    pair_count_ = (pair_count_ + 1) & 255;
  }
  if (blocks_ >= 2)
    for (int ant = 0; ant < num_ant_; ant++)
      while (history_[ant].size() > 1 && history_[ant][1].first <= block_before_)
        history_[ant].pop_front();
  const uint32_t sidx = pair ? front->pair().sidx : 0;
  if (pair) {
    pair_seen_ = true;
    last_pair_ = sidx;
  }

  // The first pair after a run of 512 clocks or more with none is the stop
  // record. One that lies before the end of the last window from the last
  // data symbol's period on sets the tail stop flag, unless a header result
  // clears it in this clock.
  if (pair && idle_run_ >= 512) {
    stop_valid_ = true;
    stop_pair_ = sidx;
    if (!header_now && end_known_ && period_ > 0) {
      const int size = 1 << (31 - __builtin_clz(static_cast<unsigned>(period_)));
      const uint32_t window_end = end_by_count_ - static_cast<uint32_t>((period_ - size) / 8);
      if (ahead(sidx, end_by_count_ - static_cast<uint32_t>(period_)) >= 0 &&
          ahead(window_end - 1, sidx) >= 0)
        tail_stop_ = true;
    }
  }
  idle_run_ = pair ? 0 : idle_run_ + 1;

  // the tail hold ends 9P/2 pairs after the pair of the watch's start, or
  // after 8P clocks without a pair
  if (watch_ && !tail_bounded_) {
    idle_clocks_ = pair ? 0 : idle_clocks_ + 1;
    const int period = watch_period(clock);
    const uint32_t bound = watch_pair_ + static_cast<uint32_t>(9 * period / 2);
    if ((pair && ahead(sidx, bound) >= 0) || idle_clocks_ >= 8LL * period)
      tail_bounded_ = true;
  }
  tail_record(clock);
  drop_run_ = all_below ? std::min(4095, drop_run_ + (pair ? 1 : 0)) : 0;
  pause_run_ = all_paused ? std::min(4095, pause_run_ + (pair ? 1 : 0)) : 0;
  dip_run_ = some_dipped ? std::min(4095, dip_run_ + (pair ? 1 : 0)) : 0;

  // a drop shorter than a symbol period sets the quiet limit when it ends
  if (drop_ && period_ > 0 && drop_run_ >= period_) drop_long_ = true;
  if (!drop_ && drop_before) {
    if (!drop_long_ && pair_seen_) {
      quiet_limit_valid_ = true;
      quiet_limit_ = last_pair_ + static_cast<uint32_t>(3 * period_ / 2);
    }
    drop_long_ = false;
  }

  // gap and quiet counts of the watch
  if (trace_ && watch_ && pause_ != pause_before)
    std::printf("lock: clock %lld pause %s, gap %lld quiet %lld\n", clock, pause_ ? "on" : "off",
                gap_, quiet_);
  if (watch_ && clock > watch_start_) {
    if (pause_)
      gap_ = 0;
    else if (pair)
      gap_++;
    if (pause_ && pair) quiet_++;
  }

  // AGC levels, in force from the clock after their strobe
  if (front) {
    const int pause_level = cfg_.floor > 36 ? cfg_.floor - 36 : 0;
    const int dip_level = cfg_.floor > 44 ? cfg_.floor - 44 : 0;
    for (int ant = 0; ant < num_ant_; ant++) {
      if (!front->agc_level_valid(ant)) continue;
      const int level = front->agc_level(ant);
      level_known_[ant] = true;
      level_[ant] = level;
      below_[ant] = level > cfg_.floor;
      const int peak = front->agc_peak(ant);
      const int running = running_known_[ant] ? running_[ant] : 4 * level;
      silent_[ant] = peak > cfg_.floor && 4 * peak > running + 224;
      paused_[ant] = level > pause_level;
      dipped_[ant] = level > dip_level;
      if (!running_known_[ant]) {
        running_known_[ant] = true;
        running_[ant] = 4 * level;
        fallen_[ant] = false;
      } else {
        const int change = 4 * level - running_[ant];
        fallen_[ant] = change > 80;
        running_[ant] += change >= 0 ? change / 4 : -((-change + 3) / 4);
      }
    }
  }

  // register writes acting in this clock
  auto written = writes_.find(clock);
  if (written != writes_.end()) {
    for (const auto &entry : written->second)
      write(entry.first, entry.second.first, entry.second.second);
    writes_.erase(written);
  }
}

// N + G of the size and guard in use for searching, which the next
// acquisition will take
int LockSupervisor::watch_period(long long clock) const {
  return probe_timeline_ ? period_ : rx_sequencer().search_period(clock);
}

void LockSupervisor::decide(long long clock, const Strobes &strobes, bool drop_before,
                            bool kept_reaches) {
  const int state = state_;
  const bool held = held_;
  const bool candidate = strobes.candidate;
  const bool header = strobes.header;
  const bool ends = strobes.frame_end || strobes.cut;
  const bool report = strobes.report;
  const Report &mark = strobes.mark;

  if (strobes.end_known) {
    if (!frame_end_known_) end_from_ = clock + 2;
    end_known_ = true;
    frame_end_known_ = true;
    end_by_count_ = strobes.end;
  }
  if (strobes.lapse && !strobes.end_known) end_known_ = false;

  // Input power loss. The frame's end is known from the second clock after
  // the good header's decision clock. Before it, a drop in the header state
  // is judged against the end of a frame with one data symbol, and a later
  // one is kept as the late drop for the end that the header gives.
  const bool known = frame_end_known_ && clock >= end_from_;
  const bool begins = drop_ && !drop_before;
  bool power = false;
  if (begins && state == LOCK_HEADER) power = ahead(first_end(), drop_start_) > 0;
  if (begins && (state == LOCK_LOCKED || state == LOCK_SEARCHING) && known)
    power = ahead(end_by_count_, drop_start_) > 0;
  if (late_valid_ && known && state == LOCK_LOCKED && ahead(end_by_count_, late_start_) > 0)
    power = true;
  if (candidate && (drop_before || kept_reaches)) power = true;
  if (begins && !late_valid_ &&
      ((state == LOCK_HEADER && ahead(drop_start_, first_end()) >= 0) ||
       (state == LOCK_LOCKED && !known))) {
    late_valid_ = true;
    late_start_ = drop_start_;
  }
  if (state == LOCK_SEARCHING || known || candidate) late_valid_ = false;

  // a good header of a spoilt acquisition or out of range is refused, with a loss of lock
  // if lock is held
  const bool refused =
      header && strobes.good && state == LOCK_HEADER &&
      (acquisition_spoilt(clock - 1) || (!probe_timeline_ && rx_sequencer().range_spoilt()));

  // causes of a loss of lock
  int cause = power ? CAUSE_POWER_DROP : 0;
  if (strobes.early || (candidate && strobes.moved)) cause |= CAUSE_SLIP;
  if (header && !strobes.good) cause |= CAUSE_HEADER_FAIL;
  if (report && mark.jump) cause |= CAUSE_PHASE_JUMP;
  if (report && mark.bad && bad_run_ + 1 >= std::max(1, cfg_.bad_run)) cause |= CAUSE_BAD_RUN;
  if (report && mark.bad && watch_) cause |= CAUSE_LATE_BAD_MARK;
  if (fall_recorded_ && watch_) cause |= CAUSE_END_FALL;
  // the end of the transmission goes before a missed frame in one clock, and
  // the shorter count holds once the input has stopped and no candidate is judged
  const bool ending = watch_ && period_ > 0 && quiet_ >= period_;
  const bool stopped = stop_counts() && !candidate_flag_ && !strobes.taken;
  const long long watch = watch_period(clock);
  const bool missed_gap = watch_ && !pause_ && !ending &&
                          ((!pause_flag_ && 2 * gap_ >= 7 * watch) ||
                           (pause_flag_ && gap_ >= 3 * watch) ||
                           (stopped && 2 * gap_ >= 5 * watch));
  if (missed_gap) cause |= CAUSE_MISSED_FRAME;

  const bool loss = held && (cause != 0 || refused);

  // relock
  const bool good_mark = report && !mark.bad && !mark.jump;
  const bool counts = good_mark && mark.symbol >= recovery_start_;
  const bool relock = state == LOCK_HOLDOVER && counts &&
                      good_run_ + 1 >= std::max(1, cfg_.recover_run) && !ends && !candidate;

  // quality mark runs
  if (header) {
    bad_run_ = good_run_ = 0;
    recovery_start_ = 0;
  } else if (loss) {
    good_run_ = 0;
  } else if (report) {
    if (!good_mark) {
      bad_run_ = std::min(15, bad_run_ + 1);
      good_run_ = 0;
    } else {
      bad_run_ = 0;
      if (counts) good_run_ = std::min(15, good_run_ + 1);
    }
  }
  if (loss && power) recovery_start_ = next_symbol_;
  if (header) tail_zero_ = tail_stop_ = false;
  if (header)
    latest_bad_ = false;
  else if (report)
    latest_bad_ = mark.bad;

  // next state
  int next = state;
  bool take_hold = false;
  if (candidate) power_since_candidate_ = false;
  if (loss && power && (state == LOCK_HEADER || candidate)) power_since_candidate_ = true;
  switch (state) {
    case LOCK_SEARCHING:
      if (candidate) next = LOCK_HEADER;
      break;
    case LOCK_HEADER:
      if (header && (!strobes.good || refused)) {
        next = LOCK_SEARCHING;
      } else if (header) {
        next = power_since_candidate_ ? LOCK_HOLDOVER : LOCK_LOCKED;
        take_hold = next == LOCK_LOCKED;
      } else if (ends || strobes.false_alarm) {
        next = LOCK_SEARCHING;
      }
      break;
    default:
      if (ends)
        next = LOCK_SEARCHING;
      else if (candidate)
        next = LOCK_HEADER;
      else if (state == LOCK_LOCKED && loss)
        next = LOCK_HOLDOVER;
      else if (relock) {
        next = LOCK_LOCKED;
        take_hold = true;
      }
      break;
  }
  if (header) next_symbol_ = 1;
  if (strobes.next_symbol > 0) next_symbol_ = strobes.next_symbol;
  if (strobes.frame_end) next_symbol_ = std::max(1, next_symbol_ - 1);

  // missed-frame watch and the tail verdict of the last data symbol
  const bool release = ending;
  // the verdict takes only evidence of lost samples
  if (strobes.taken) {
    taken_in_watch_ = true;
    if (strobes.taken_before_end) taken_before_end_ = true;
  }
  if (strobes.frame_end) verdict_ = false;
  if (watch_ && (candidate || loss || release)) {
    const bool lost = (candidate && strobes.intrude) || (loss && (cause & CAUSE_SLIP)) ||
                      (loss && missed_gap && (!taken_in_watch_ || taken_before_end_));
    if (held && !tail_bounded_ && lost && (!dip_flag_ || stop_counts())) verdict_ = true;
    if (held && !tail_bounded_ && (tail_zero_ || tail_stop_)) verdict_ = true;
    watch_ = false;
  }
  if (strobes.frame_end && state == LOCK_LOCKED) {
    watch_ = true;
    watch_start_ = clock;
    gap_ = quiet_ = 0;
    taken_in_watch_ = false;
    taken_before_end_ = false;
    tail_bounded_ = false;
    idle_clocks_ = 0;
    watch_pair_ = newest_pair_;
  }
  // N + G of the last candidate taken sets the limits from the next clock
  if (strobes.taken && strobes.taken_period > 0) period_ = strobes.taken_period;
  if (candidate) {
    period_ = strobes.period;
    end_known_ = false;
    frame_end_known_ = false;
    fall_recorded_ = false;
  }

  // decisions and events, with the strobe clock as their cause
  if (loss) {
    counts_.losses++;
    decision(clock, SUPERVISOR_LOSS, cause);
    predictions().event(EVENT_LOCK_LOSS, 0, clock - 1, "lock");
    predictions().count(COUNT_LOCK_LOSS, clock - 1);
  }
  if (relock && next == LOCK_LOCKED) {
    counts_.relocks++;
    decision(clock, SUPERVISOR_RELOCK, 0);
    predictions().event(EVENT_RELOCK, 0, clock - 1, "lock");
  }
  if (release && held && !loss) {
    counts_.releases++;
    decision(clock, SUPERVISOR_RELEASE, 0);
    if (!probe_timeline_) rx_sequencer().transmission_end(clock);
  }
  if (loss || release) held_ = false;
  if (take_hold) held_ = true;
  if (next != state) change(clock, next);
}

// a hardware reset, and the parts of it that a datapath reset's clear does
void LockSupervisor::reset_all() {
  cfg_ = LockConfig();
  image_[0] = LGN_COFDM_LOCK_LEVEL_RESET;
  image_[1] = LGN_COFDM_LOCK_RUN_RESET;
  image_[2] = LGN_COFDM_LOCK_POWER_RESET;
  state_ = LOCK_SEARCHING;
  clear_frame();
  tail_changes_.clear();
  end_known_ = false;
  period_ = 0;
  pair_seen_ = false;
  drop_long_ = false;
  clear_cycle_ = -10;
  spoilt_ = false;
  spoilt_changes_.clear();
}

void LockSupervisor::clear_frame() {
  held_ = false;
  kept_valid_ = false;
  watch_ = false;
  verdict_ = false;
  tail_bounded_ = false;
  bad_run_ = good_run_ = 0;
  recovery_start_ = 0;
  next_symbol_ = 1;
  latest_bad_ = false;
  power_since_candidate_ = false;
  quiet_limit_valid_ = false;
  drop_run_ = pause_run_ = dip_run_ = 0;
  drop_ = pause_ = dip_ = false;
  dip_flag_ = pause_flag_ = candidate_flag_ = false;
  frame_end_known_ = false;
  late_valid_ = false;
  stop_valid_ = false;
  tail_zero_ = tail_stop_ = false;
  below_before_ = fall_near_end_ = false;
  for (int ant = 0; ant < 2; ant++) {
    level_known_[ant] = below_[ant] = paused_[ant] = dipped_[ant] = silent_[ant] = false;
    level_[ant] = weakest_[ant] = 0;
    history_[ant].clear();
  }
  for (int ant = 0; ant < 2; ant++) {
    running_known_[ant] = fallen_[ant] = false;
    running_[ant] = 0;
  }
  falling_ = fall_recorded_ = start_dated_ = false;
  drop_seen_ = false;
  drop_clock_ = run_clock_ = 0;
  pair_count_ = 0;
  blocks_ = 0;
  block_latest_ = block_before_ = 0;
  back_ = false;
}

void LockSupervisor::write(int addr, uint32_t data, int strobe) {
  uint32_t *field = nullptr;
  switch (addr & 0xffc) {
    case LGN_COFDM_LOCK_LEVEL_OFFSET: field = &image_[0]; break;
    case LGN_COFDM_LOCK_RUN_OFFSET: field = &image_[1]; break;
    case LGN_COFDM_LOCK_POWER_OFFSET: field = &image_[2]; break;
    default: return;
  }
  *field = apb_merge(*field, data, strobe);
  cfg_.recover_run = image_[1] & 15;
  cfg_.bad_run = (image_[1] >> 4) & 15;
  cfg_.floor = image_[2] & 0xff;
  cfg_.run = (image_[2] >> 16) & 0xfff;
}

// a new state shows in the lock probe in the clock after its decision
void LockSupervisor::change(long long clock, int state) {
  LockRecord record;
  record.cycle = clock + 1;
  record.state = state;
  record.previous = state_;
  changes_.push_back(record);
  if (trace_)
    std::printf("lock: clock %lld %s -> %s\n", clock, state_name(state_), state_name(state));
  state_ = state;
  predictions().lock_state(state, clock + 1);
}

void LockSupervisor::decision(long long clock, int op, int cause) {
  LockRecord record;
  record.cycle = clock;
  record.op = op;
  record.state = state_;
  // the supervisor probe has no cause bit for the fall at a frame's end, so the loss is
  // compared by its clock and state alone
  record.cause = cause & ~CAUSE_END_FALL;
  decisions_.push_back(record);
  if (trace_)
    std::printf("lock: clock %lld %s (%s) in %s\n", clock, op_name(op),
                lock_cause_text(cause).c_str(), state_name(state_));
}

// the end by count of the candidate's frame with one data symbol, from the
// end of its acquisition span
uint32_t LockSupervisor::first_end() const {
  if (period_ <= 0) return span_end_;
  const int size = 1 << (31 - __builtin_clz(static_cast<unsigned>(period_)));
  return span_end_ + static_cast<uint32_t>(period_ + (period_ - size) / 8);
}

// the stop ended in the last data symbol's period or later
bool LockSupervisor::stop_counts() const {
  return stop_valid_ && end_known_ && period_ > 0 &&
         ahead(stop_pair_, end_by_count_ - static_cast<uint32_t>(period_)) >= 0;
}

bool LockSupervisor::before_quiet_limit(uint32_t position) const {
  return quiet_limit_valid_ && ahead(quiet_limit_, position) > 0;
}

bool LockSupervisor::detection_ends_frame(uint32_t position) const {
  return state_ == LOCK_HOLDOVER && latest_bad_ && !before_quiet_limit(position);
}

// design's probes

void LockSupervisor::probe_event(const lgn_stage::Event &event) {
  auto field = [&event](const char *name) {
    const int index = lgn_stage::field_index(event.stream, name);
    return index < 0 ? 0LL : static_cast<long long>(event[index]);
  };
  const long long cycle = event.cycle;

  // events before the first reset show a random start state
  if (reset_cycle_ < 0) return;

  switch (event.stream) {
    case lgn_stage::LOCK: {
      LockRecord record;
      record.cycle = cycle;
      record.state = static_cast<int>(field("state"));
      record.previous = static_cast<int>(field("previous"));
      design_changes_.push_back(record);
      break;
    }
    case lgn_stage::SUPERVISOR: {
      const int op = static_cast<int>(field("op"));
      if (op > SUPERVISOR_RELEASE) break;
      LockRecord record;
      record.cycle = cycle;
      record.op = op;
      record.state = static_cast<int>(field("state"));
      record.cause = static_cast<int>(field("cause"));
      design_decisions_.push_back(record);
      break;
    }
    case lgn_stage::PILOT:
      if (probe_reports_)
        pilot_report(cycle, static_cast<int>(field("sym")), field("bad") != 0,
                     field("jump") != 0);
      break;
    case lgn_stage::XCORR:
      if (field("op") == 1 && field("ok") != 0)
        probe_refined_ = static_cast<uint32_t>(field("position"));
      break;
    case lgn_stage::JOB:
      if (probe_timeline_ && field("kind") == 2) data_job(cycle, static_cast<int>(field("sym")));
      break;
    case lgn_stage::SEQ: {
      const int op = static_cast<int>(field("op"));
      if (!probe_timeline_) {
        if (op == SEQ_HEADER) {
          design_headers_.push_back({cycle, field("good") != 0});
          pair_headers();
        }
        break;
      }
      const uint32_t position = static_cast<uint32_t>(field("position"));
      switch (op) {
        case SEQ_FALSE_ALARM:
          if (field("early") != 0) candidate_early(cycle);
          false_alarm(cycle);
          break;
        case SEQ_CANDIDATE:
          if (field("early") != 0) candidate_early(cycle);
          probe_period_ = static_cast<int>(field("period"));
          for (probe_log2n_ = 8; (1 << probe_log2n_) < probe_period_ * 4 / 5; probe_log2n_++) {
          }
          candidate_passed(cycle, position, probe_period_);
          break;
        case SEQ_HEADER: {
          const bool good = field("good") != 0;
          header_result(cycle, good);
          if (!good) break;
          const int n = 1 << probe_log2n_;
          const uint32_t end = probe_refined_ +
                               static_cast<uint32_t>((field("num_data") + 1) * probe_period_ + n);
          frame_end_by_count(cycle, end, probe_log2n_);
          break;
        }
        case SEQ_FRAME_END:
          timeline_end(cycle, position);
          break;
        case SEQ_OVERRUN_CUT:
          frame_cut(cycle, 1);
          break;
        case SEQ_HOLDOVER_CUT:
          frame_cut(cycle, 3);
          break;
        case SEQ_CLEAR:
          datapath_reset(cycle);
          break;
        default:
          break;
      }
      break;
    }
    default:
      break;
  }
}

// comparison

void LockSupervisor::mismatch(const std::string &text) {
  if (first_mismatch_.empty()) first_mismatch_ = text;
  if (reported_++ < 20) std::printf("lock: %s\n", text.c_str());
}

// Both lists are compared in order. After a difference they are aligned
// again on the next record that both show, so one missed cause costs one
// mismatch.
void LockSupervisor::compare(const char *what, const std::vector<LockRecord> &model,
                             const std::vector<LockRecord> &design, long long &compared,
                             long long &mismatches, bool with_cause) {
  auto text = [with_cause](const LockRecord &record) {
    char buffer[160];
    if (with_cause)
      std::snprintf(buffer, sizeof buffer, "%s (%s) in %s at clock %lld", op_name(record.op),
                    lock_cause_text(record.cause).c_str(), state_name(record.state),
                    record.cycle);
    else
      std::snprintf(buffer, sizeof buffer, "%s -> %s at clock %lld", state_name(record.previous),
                    state_name(record.state), record.cycle);
    return std::string(buffer);
  };
  auto same = [with_cause](const LockRecord &x, const LockRecord &y) {
    if (with_cause) return x.op == y.op && x.cause == y.cause && x.state == y.state;
    return x.state == y.state && x.previous == y.previous;
  };
  size_t m = 0, d = 0;
  while (m < model.size() || d < design.size()) {
    compared++;
    if (m < model.size() && d < design.size() && same(model[m], design[d]) &&
        model[m].cycle == design[d].cycle) {
      m++;
      d++;
      continue;
    }
    mismatches++;
    if (m >= model.size()) {
      mismatch(std::string(what) + ": design " + text(design[d]) + ", not predicted");
      d++;
    } else if (d >= design.size()) {
      mismatch(std::string(what) + ": model " + text(model[m]) + ", design none");
      m++;
    } else {
      mismatch(std::string(what) + ": model " + text(model[m]) + ", design " + text(design[d]));
      if (same(model[m], design[d])) {
        m++;
        d++;
      } else if (d + 1 < design.size() && same(model[m], design[d + 1])) {
        d++;
      } else if (m + 1 < model.size() && same(model[m + 1], design[d])) {
        m++;
      } else {
        m++;
        d++;
      }
    }
  }
}

bool LockSupervisor::finish() {
  run_until(done_ + 2);
  compare("lock", changes_, design_changes_, counts_.changes, counts_.change_mismatches, false);
  compare("supervisor", decisions_, design_decisions_, counts_.decisions,
          counts_.decision_mismatches, true);
  if (!model_headers_.empty() || !design_headers_.empty()) {
    counts_.header_mismatches += model_headers_.size() + design_headers_.size();
    mismatch(std::to_string(model_headers_.size()) + " header results of the model and " +
             std::to_string(design_headers_.size()) + " of the design left unpaired");
  }
  const bool ok = counts_.change_mismatches == 0 && counts_.decision_mismatches == 0 &&
                  counts_.header_mismatches == 0;
  std::printf("lock: %lld state changes compared, %lld mismatches; %lld losses, relocks and "
              "releases compared, %lld mismatches; %lld losses, %lld relocks, %lld releases, "
              "%lld header results, %lld differ from the design's; %lld reports (%lld differ from the "
              "design's), %lld strobes after their clock%s%s\n",
              counts_.changes, counts_.change_mismatches, counts_.decisions,
              counts_.decision_mismatches, counts_.losses, counts_.relocks, counts_.releases,
              counts_.headers, counts_.header_mismatches, counts_.reports, counts_.reports_differ, counts_.late_inputs,
              ok ? "" : ", first: ", first_mismatch_.c_str());
  std::printf("lock: level step rule judged %lld acquisitions and found %lld steps\n",
              level_step_rule().judged(), level_step_rule().steps());
  return ok;
}

LockSupervisor &lock_supervisor() {
  static LockSupervisor instance;
  return instance;
}

}  // namespace lgn

// testbench side

extern "C" {

void lgn_lock_open(int num_ant, int probe_timeline, int probe_reports) {
  lgn::LockSupervisor &lock = lgn::lock_supervisor();
  lock.set_trace(std::getenv("LGN_LOCK_TRACE") != nullptr);
  lock.open(num_ant, probe_timeline != 0, probe_reports != 0);
}

void lgn_lock_reset(long long cycle) { lgn::lock_supervisor().hardware_reset(cycle); }

void lgn_lock_write(long long cycle, int addr, unsigned data, int strobe) {
  lgn::lock_supervisor().register_write(cycle, addr, data, strobe);
}

// 0 when every state change and decision agreed
int lgn_lock_finish() { return lgn::lock_supervisor().finish() ? 0 : 1; }

}  // extern "C"
