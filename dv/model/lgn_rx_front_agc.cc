#include "lgn_rx_front.h"

#include <algorithm>
#include <cstdio>

namespace lgn {

namespace {

const int kLog2Frac[32] = {0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
                           109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
                           193, 200, 207, 213, 220, 226, 232, 238, 244, 250};

// the result is pending from the ninth clock after the window's last sample
const int kMeasureLatency = 9;

int floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return static_cast<int>(q);
}

int round_db(int quarter_db) { return floor_div(quarter_db + 2, 4); }

}  // namespace

int log2_frac(int mantissa) { return kLog2Frac[mantissa & 31]; }

int Agc::level_of(uint64_t sum, int window, int in_w) {
  int e = 0;
  for (int bit = 63; bit > 0; bit--) {
    if ((sum >> bit) & 1) {
      e = bit;
      break;
    }
  }
  int m = 0;
  if (e >= 5)
    m = static_cast<int>((sum >> (e - 5)) & 31);
  else
    m = static_cast<int>((sum << (5 - e)) & 31);
  int64_t lambda = 256LL * (e - window - (2 * in_w - 2)) + kLog2Frac[m];
  return floor_div(3083 * lambda + 32768, 65536);
}

void Agc::init(int in_w) {
  in_w_ = in_w;
  reset();
}

void Agc::reset() {
  int in_w = in_w_, trace = trace_;
  *this = Agc();
  in_w_ = in_w;
  trace_ = trace;
}

void Agc::discard() {
  pending_ = false;
  pending_attack_ = false;
  attack_ = Window();
  decay_ = Window();
  pipeline_.clear();
}

void Agc::clear() {
  discard();
  init_pending_ = true;
}

int Agc::pending_code() const { return init_pending_ ? -1 : (pending_ ? pending_code_ : -2); }

void Agc::resolve(const AgcConfig &cfg, const Closed &closed) {
  if (closed.attack) {
    int excess = level_of(closed.attack_sum, closed.attack_log2, in_w_) + cfg.target;
    int step = 0;
    if (closed.attack_clip)
      step = std::max(cfg.attack_step, round_db(excess));
    else if (excess > 12)
      step = round_db(excess);
    int next = std::max(code_ - step, 0);
    level_next_ = true;
    level_next_value_ =
        std::min(255, std::max(0, -level_of(closed.attack_sum, closed.attack_log2, in_w_)));
    peak_next_value_ = std::min(255, std::max(0, -level_of(closed.attack_peak, 0, in_w_)));
    if (next != code_) {
      pending_ = true;
      pending_attack_ = true;
      pending_code_ = next;
    } else if (pending_attack_) {
      pending_ = false;
      pending_attack_ = false;
    }
  }
  if (closed.decay && !(pending_ && pending_attack_)) {
    int excess = level_of(closed.decay_sum, closed.decay_log2, in_w_) + cfg.target;
    int step = 0;
    if (-excess > 6 && !closed.decay_clip) step = std::min(cfg.decay_step, round_db(-excess));
    int next = std::min(code_ + step, 63);
    if (next != code_) {
      pending_ = true;
      pending_attack_ = false;
      pending_code_ = next;
    } else {
      pending_ = false;
    }
  }
}

void Agc::measure(const AgcConfig &cfg, const Sample &sample) {
  int64_t re = sample.re;
  int64_t im = sample.im;
  uint64_t power = static_cast<uint64_t>(re * re + im * im);
  int64_t limit = static_cast<int64_t>(cfg.clip_level) << (in_w_ - 8);
  bool clip = cfg.clip_level != 0 && (std::llabs(re) >= limit || std::llabs(im) >= limit);

  Closed closed;
  closed.ready = clock_ + kMeasureLatency;
  Window *windows[2] = {&attack_, &decay_};
  for (int which = 0; which < 2; which++) {
    Window &window = *windows[which];
    if (!window.open) {
      window = Window();
      window.open = true;
      window.log2 = which == 0 ? (cfg.window_log2 & 15) : ((cfg.window_log2 >> 4) & 15);
    }
    window.sum += power;
    window.peak = std::max(window.peak, power);
    window.clip = window.clip || clip;
    window.count++;
    if (window.count == (1 << window.log2)) {
      if (which == 0) {
        closed.attack = true;
        closed.attack_sum = window.sum;
        closed.attack_peak = window.peak;
        closed.attack_log2 = window.log2;
        closed.attack_clip = window.clip;
      } else {
        closed.decay = true;
        closed.decay_sum = window.sum;
        closed.decay_log2 = window.log2;
        closed.decay_clip = window.clip;
      }
      window.open = false;
    }
  }
  if (closed.attack || closed.decay) pipeline_.push_back(closed);
  if (trace_ && (closed.attack || closed.decay))
    std::printf("agc%d: clock %lld window closes attack %d %llu decay %d %llu\n", trace_ - 1,
                static_cast<long long>(clock_), closed.attack,
                static_cast<unsigned long long>(closed.attack_sum), closed.decay,
                static_cast<unsigned long long>(closed.decay_sum));
}

void Agc::clock(int64_t now, const AgcConfig &cfg, const AgcGate &gate, bool clear,
                bool sample_valid, const Sample &sample) {
  clock_ = now;
  bool update_clock = update_;

  // level strobe
  level_valid_ = level_next_;
  if (level_next_) {
    level_ = level_next_value_;
    peak_ = peak_next_value_;
  }
  level_next_ = false;

  // matured measurements
  while (!pipeline_.empty() && pipeline_.front().ready <= clock_) {
    Closed closed = pipeline_.front();
    pipeline_.pop_front();
    if (!clear) resolve(cfg, closed);
  }

  // decision
  bool want = init_pending_ || pending_;
  eligible_ = want && !clear && !update_clock && !tag_pending_;
  bool decide = eligible_ && gate.step_enable && !gate.freeze;
  int next_code = init_pending_ ? cfg.init_gain : pending_code_;

  // tag of the sample presented now
  bool new_code_sample = true;
  if (sample_valid) {
    if (update_clock) {
      tag_ = old_code_;
      new_code_sample = false;
    } else if (tag_pending_) {
      if (tag_delay_left_ > 0) {
        tag_ = old_code_;
        tag_delay_left_--;
        new_code_sample = false;
      } else {
        tag_ = code_;
        tag_pending_ = false;
      }
    } else {
      tag_ = code_;
    }
  }

  // settle count and blanking
  bool settled = true;
  bool blank_next = blank_;
  if (update_clock) {
    settle_left_ = cfg.settle;
    blank_samples_left_ = cfg.settle + 1;
    blank_next = cfg.settle != 0;
  } else if (sample_valid) {
    if (settle_left_ > 0) {
      settle_left_--;
      settled = false;
    }
    if (blank_samples_left_ > 0) {
      blank_samples_left_--;
      if (blank_samples_left_ == 0) blank_next = false;
    }
  }

  // measurement
  if (clear) {
    Agc::clear();
  } else if (decide || update_clock) {
    discard();
  } else if (sample_valid && new_code_sample && settled) {
    measure(cfg, sample);
  }

  if (trace_ && decide)
    std::printf("agc%d: clock %lld decides code %d\n", trace_ - 1, static_cast<long long>(clock_),
                next_code);

  // registered outputs
  update_ = decide;
  if (decide) {
    old_code_ = code_;
    code_ = next_code;
    init_pending_ = false;
    tag_pending_ = true;
    tag_delay_left_ = cfg.delay;
    discard();
  }
  blank_ = blank_next;
}

}  // namespace lgn
