#include "lgn_rx_front.h"

#include <algorithm>

#include "lgn_waveform.h"

namespace lgn {

namespace {

const int kTapLatency = 5;
const int kMetricLatency = 14;
const int kFifoLatency = 23;
const size_t kFifoDepth = 4;
const size_t kMetricHistory = 256;

using u128 = unsigned __int128;

int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

int64_t limit(int64_t value, int64_t bound) { return std::min(std::max(value, -bound), bound - 1); }

// ones' complement magnitude for the bit length of a signed part
uint64_t ones_magnitude(int64_t value) {
  return value < 0 ? static_cast<uint64_t>(~value) : static_cast<uint64_t>(value);
}

}  // namespace

// Distance of a cut run's end from the window that ends on the preamble's
// last useful sample, 1 - t / rho in 1/256 times N/2. rho / t comes from the
// best level and, for a best sample early in the run, also from the fall of
// the trailing edge between the best and the last sample.
int RxFront::cut_distance(int n) const {
  static const int kFraction[64] = {
      3,   13,  24,  34,  43,  52,  61,  69,  77,  85,  92,  99,  105, 112, 118, 124,
      129, 135, 140, 145, 150, 154, 158, 163, 166, 170, 174, 177, 181, 184, 187, 190,
      193, 195, 198, 200, 203, 205, 207, 209, 211, 213, 215, 217, 218, 220, 221, 223,
      224, 226, 227, 228, 229, 231, 232, 233, 234, 235, 235, 236, 237, 238, 239, 239};
  static const int kSlope[128] = {
      -209, -176, -144, -125, -111, -100,  -91,  -84,  -77,  -71,  -66,  -61,  -56,  -52,  -48,  -44,
       -41,  -37,  -34,  -31,  -28,  -25,  -23,  -20,  -18,  -15,  -13,  -11,   -8,   -6,   -4,   -2,
         0,    2,    4,    6,    8,   10,   11,   13,   15,   17,   18,   20,   22,   23,   25,   26,
        28,   29,   31,   32,   34,   35,   37,   38,   40,   41,   43,   44,   45,   47,   48,   49,
        51,   52,   53,   55,   56,   57,   59,   60,   61,   62,   64,   65,   66,   67,   69,   70,
        71,   72,   73,   75,   76,   77,   78,   79,   81,   82,   83,   84,   85,   86,   88,   89,
        90,   91,   92,   93,   94,   96,   97,   98,   99,  100,  101,  102,  103,  104,  106,  107,
       108,  109,  110,  111,  112,  113,  114,  115,  116,  118,  119,  120,  121,  122,  123,  124};
  const int excess = det_.threshold_level - det_.run_best;
  int index = excess - 4;
  if (det_.best_index - det_.first < static_cast<uint32_t>(n / 16)) {
    const uint32_t span = det_.last - det_.best_index;
    const int slope = kSlope[std::min(127, std::max(0, excess))] + 32 * (det_.log2n - 1) -
                      (log2_level(uint64_t{span} + 1) >> 3);
    index = std::max(index, slope);
  }
  return (kFraction[std::min(127, std::max(0, index)) >> 1] * n) >> 9;
}

void RxFront::detector_reset() {
  taps_.clear();
  metric_log_.clear();
  in_flight_.clear();
  fifo_.clear();
  taken_since_clear_ = 0;
  det_restart(size_at(clock_));
  blank_seen_ = false;
  busy_changes_.clear();
  busy_holds_.clear();
}

void RxFront::det_restart(int log2n) {
  det_ = DetectorState();
  det_.log2n = log2n;
  int steps = std::min(std::min(cfg_.agc.target / 24, 10), build_.in_w - 2);
  det_.steps = steps;
  det_.bound = int64_t{1} << (build_.in_w - 1 - steps);
}

// Block energy of every tap set, closed every 32 samples into the shift of
// the block. A level inside the band of the last shift keeps it, so a level
// near a boundary does not flip the weight of alternate blocks.
void RxFront::measure_level(const StoredPair &pair) {
  uint64_t power = 0;
  for (int ant = 0; ant < build_.num_ant; ant++) {
    const int64_t re = pair.sample[ant].re, im = pair.sample[ant].im;
    power += static_cast<uint64_t>(re * re + im * im);
  }
  if ((pair.sidx & 31) == 0) block_energy_ = 0;
  block_energy_ += power;
  if ((pair.sidx & 31) != 31) return;
  const int log2_ant = build_.num_ant > 1 ? 1 : 0;
  const int twice = 2 * (build_.in_w - 1 - det_.steps) + 5 + log2_ant - bit_length(block_energy_);
  int shift = last_shift_;
  if (twice < 2 * last_shift_ || twice > 2 * last_shift_ + 2) {
    shift = twice >= 0 ? twice / 2 : -((1 - twice) / 2);
    shift = std::min(std::max(shift, -8), 7);
  }
  level_table_[(pair.sidx >> 5) & 63] = shift;
  last_shift_ = shift;
}

// shift of a sample, that of the block before its own
int RxFront::level_shift(uint32_t sidx) const { return level_table_[((sidx >> 5) - 1) & 63]; }

int64_t RxFront::scaled(int value, int shift) const {
  const int64_t x = value;
  return limit(shift >= 0 ? x * (int64_t{1} << shift) : x >> -shift, det_.bound);
}

void RxFront::detector_pair(const StoredPair &pair) {
  taken_since_clear_++;
  PendingTap tap;
  tap.pair = pair;
  tap.taken = taken_since_clear_;
  tap.tap_clock = clock_ + kTapLatency;
  taps_.push_back(tap);
}

void RxFront::search_size(int64_t clock, int log2n) {
  sizes_.push_back({clock, log2n});
}

void RxFront::search_guard(int64_t clock, int guard) {
  guards_.push_back({clock, guard});
}

int RxFront::guard_at(int64_t clock) const {
  int guard = guards_.empty() ? cfg_.guard : guards_.front().second;
  for (const auto &entry : guards_)
    if (entry.first <= clock) guard = entry.second;
  return guard;
}

int RxFront::size_at(int64_t clock) const {
  int log2n = sizes_.empty() ? cfg_.log2n : sizes_.front().second;
  for (const auto &size : sizes_)
    if (size.first <= clock) log2n = size.second;
  return log2n;
}

void RxFront::detector_clock(bool blank_now) {
  // blank seen since the previous tap set, marked on the tap due now
  blank_seen_ = blank_seen_ || blank_now;
  for (PendingTap &tap : taps_) {
    if (tap.tap_clock > clock_) break;
    if (tap.marked) continue;
    tap.marked = true;
    tap.blanked = blank_seen_;
    blank_seen_ = false;
  }

  // A tap is run a clock after it is due, once the search size of its clock
  // is known from the probes.
  while (!taps_.empty() && taps_.front().tap_clock < clock_) {
    detector_sample(taps_.front());
    taps_.pop_front();
  }
  while (sizes_.size() > 16) sizes_.pop_front();
  while (guards_.size() > 16) guards_.pop_front();

  // detections entering the FIFO
  while (!in_flight_.empty() && in_flight_.front().second <= clock_) {
    if (fifo_.size() < kFifoDepth) fifo_.push_back(in_flight_.front().first);
    in_flight_.pop_front();
  }

  while (busy_changes_.size() > 1 && busy_changes_[1].first <= clock_) busy_changes_.pop_front();
  while (!busy_holds_.empty() && busy_holds_.front().second < clock_) busy_holds_.pop_front();
}

// Busy follows the metric stage: it rises in the clock after the metric of a
// run's first sample, falls after the metric that ends the run or makes it 2N
// long. A detection holds it from its ending sample's metric until it enters
// the FIFO, whatever the runs after it do. The metric clocks here are one
// less than the stage-probe clocks, while a detection's clock is the probe
// clock of its FIFO entry.
void RxFront::busy_from(int64_t clock, bool busy) {
  while (!busy_changes_.empty() && busy_changes_.back().first >= clock) busy_changes_.pop_back();
  if (busy_changes_.empty() || busy_changes_.back().second != busy)
    busy_changes_.push_back({clock, busy});
}

bool RxFront::busy_at(int64_t clock) const {
  for (const auto &hold : busy_holds_)
    if (hold.first <= clock && clock <= hold.second) return true;
  bool busy = false;
  for (const auto &change : busy_changes_) {
    if (change.first > clock) break;
    busy = change.second;
  }
  return busy;
}

// The buffer places the taps with the size it sampled in the clock after the
// pair was taken, and the detector restarts on the size it saw before the tap.
void RxFront::detector_sample(const PendingTap &tap) {
  bool blanked = tap.blanked;
  int detector_log2n = size_at(tap.tap_clock - 1);
  int64_t metric_clock = tap.tap_clock + kMetricLatency;
  if (detector_log2n != det_.log2n) {
    if (det_.run) busy_from(metric_clock + 1, false);
    det_restart(detector_log2n);
  }
  int n = 1 << det_.log2n;
  int tap_n = 1 << size_at(tap.pair.clock + 1);

  // taps n, n - N/2 and n - N, zero before the buffer's first pair, each
  // scaled by the level of the block before its own
  Sample cur[2], half[2], full[2];
  const uint32_t half_sidx = tap.pair.sidx - static_cast<uint32_t>(tap_n / 2);
  const uint32_t full_sidx = tap.pair.sidx - static_cast<uint32_t>(tap_n);
  for (int ant = 0; ant < build_.num_ant; ant++) {
    StoredPair pair;
    cur[ant] = tap.pair.sample[ant];
    if (static_cast<uint32_t>(tap_n / 2) < tap.taken && stored(half_sidx, pair))
      half[ant] = pair.sample[ant];
    if (static_cast<uint32_t>(tap_n) < tap.taken && stored(full_sidx, pair))
      full[ant] = pair.sample[ant];
  }
  const int cur_shift = level_shift(tap.pair.sidx);
  const int half_shift = level_shift(half_sidx);
  const int full_shift = level_shift(full_sidx);
  measure_level(tap.pair);

  // running sums
  bool subtract = det_.count >= static_cast<uint32_t>(n / 2);
  bool valid = det_.count >= static_cast<uint32_t>(n - 1);
  det_.count++;
  for (int ant = 0; ant < build_.num_ant; ant++) {
    int64_t cr = scaled(cur[ant].re, cur_shift), ci = scaled(cur[ant].im, cur_shift);
    int64_t hr = scaled(half[ant].re, half_shift), hi = scaled(half[ant].im, half_shift);
    int64_t fr = scaled(full[ant].re, full_shift), fi = scaled(full[ant].im, full_shift);
    det_.p_re += cr * hr + ci * hi;
    det_.p_im += ci * hr - cr * hi;
    det_.r1 += cr * cr + ci * ci;
    det_.r2 += hr * hr + hi * hi;
    if (subtract) {
      det_.p_re -= hr * fr + hi * fi;
      det_.p_im -= hi * fr - hr * fi;
      det_.r1 -= hr * hr + hi * hi;
      det_.r2 -= fr * fr + fi * fi;
    }
  }

  // metric after a common scale, counted only once the window is full
  bool above = false;
  int level = 255;
  {
    int length = bit_length(static_cast<uint64_t>(det_.r1 | det_.r2));
    int shift = length > 17 ? length - 17 : 0;
    int64_t pr = det_.p_re >> shift;
    int64_t pi = det_.p_im >> shift;
    uint64_t e1 = static_cast<uint64_t>(det_.r1) >> shift;
    uint64_t e2 = static_cast<uint64_t>(det_.r2) >> shift;
    uint64_t threshold = static_cast<uint64_t>(cfg_.det.threshold);
    above = e1 != 0 && e2 != 0 &&
            (static_cast<u128>(pr * pr + pi * pi) << 16) >=
                static_cast<u128>(threshold * threshold) * e1 * e2;

    // halves level, -log2 of |P|^2 / (R1 R2) in steps of 1/16
    const uint64_t power = static_cast<uint64_t>(pr * pr + pi * pi);
    if (e1 != 0 && e2 != 0 && power != 0) {
      const int q = log2_level(e1) + log2_level(e2) - log2_level(power);
      level = q < 0 ? 0 : std::min(255, q >> 4);
    }
  }

  // one level per group of S samples into the ring
  if (valid) {
    const uint32_t group_size = static_cast<uint32_t>(std::max(1, n / 32));
    if (tap.pair.sidx % group_size == 0) {
      det_.ring[(tap.pair.sidx / group_size) & 127] = level;
      if (!det_.ring_written) det_.ring_first = tap.pair.sidx;
      det_.ring_written = true;
      det_.ring_last = tap.pair.sidx;
    }
  }

  MetricRecord record;
  record.sidx = tap.pair.sidx;
  record.p_re = det_.p_re;
  record.p_im = det_.p_im;
  record.above = above;
  record.full = valid;
  record.blank = blanked;
  metric_log_.push_back(record);
  if (metric_log_.size() > kMetricHistory) metric_log_.pop_front();

  // A run is cut while every valid metric since the restart has been above the threshold,
  // blanked or not and whatever the enable.
  if (valid) det_.all_above = det_.all_above && above;

  // plateau rule, where a blanked sample starts no run but does not end one
  if (!cfg_.enable) {
    if (det_.run) busy_from(metric_clock + 1, false);
    det_.run = false;
    return;
  }
  if (above && valid && !det_.run && blanked) return;
  if (above && valid) {
    uint64_t a = static_cast<uint64_t>(det_.p_re < 0 ? -det_.p_re : det_.p_re);
    uint64_t b = static_cast<uint64_t>(det_.p_im < 0 ? -det_.p_im : det_.p_im);
    int length = bit_length(a | b);
    int shift = length > 17 ? length - 17 : 0;
    u128 power = (static_cast<u128>((a >> shift) * (a >> shift) + (b >> shift) * (b >> shift)))
                 << (2 * shift);
    if (!det_.run || level < det_.run_best) det_.best_index = tap.pair.sidx;
    det_.run_best = det_.run ? std::min(det_.run_best, level) : level;
    det_.last = tap.pair.sidx;
    det_.threshold_level = (2048 - log2_level(static_cast<uint64_t>(cfg_.det.threshold))) >> 3;
    if (!det_.run) {
      det_.run = true;
      busy_from(metric_clock + 1, true);
      det_.first = tap.pair.sidx;
      det_.length = 0;
      det_.cut = det_.all_above;
      det_.peak = power;
      det_.peak_re = det_.p_re;
      det_.peak_im = det_.p_im;
    } else if (power > det_.peak) {
      det_.peak = power;
      det_.peak_re = det_.p_re;
      det_.peak_im = det_.p_im;
    }
    uint32_t saturate = (1u << (bit_length(build_.n_max) - 1 + 2)) - 1;
    if (det_.length < saturate) det_.length++;
    if (det_.length == static_cast<uint32_t>(2 * n)) busy_from(metric_clock + 1, false);
    return;
  }
  if (!det_.run) return;
  det_.run = false;
  uint32_t minimum = cfg_.det.plateau_min == 0 ? 1 : cfg_.det.plateau_min;
  busy_from(metric_clock + 1, false);
  if (det_.length < minimum) return;

  Detection detection;
  // A cut run may have begun before the sums were valid, so it is placed back
  // from its last sample by the distance that its own metric gives, with the
  // guard of the search in the clock of this metric.
  uint32_t used = std::min<uint32_t>(det_.length, 5 * n / 4);
  if (det_.cut)
    used = static_cast<uint32_t>(2 * (cut_distance(n) + n / 64) +
                                 guard_len(n, guard_at(metric_clock)));
  detection.first = det_.first;
  detection.length = det_.length;
  detection.ending = tap.pair.sidx;
  detection.used = used;
  detection.peak_re = det_.peak_re;
  detection.peak_im = det_.peak_im;
  detection.position = det_.first + (det_.length - used) + ((used - 1) >> 1) - (n - 1) + n / 64;
  detection.frac_cfo = vector_angle(det_.peak_re, det_.peak_im);
  detection.halves_best = det_.run_best;
  detection.clock = metric_clock + kFifoLatency;
  busy_holds_.push_back({metric_clock, detection.clock - 1});
  in_flight_.push_back({detection, detection.clock});
  detection_log_.push_back(detection);
}

// The windows ending at e = p + N - 1 and half a guard earlier are read from
// the ring at their groups. Group starts are compared as sample indices, so
// the modular difference holds across the wrap.
HalvesResult RxFront::halves_check(uint32_t position, int log2n, int guard, int best) const {
  HalvesResult result;
  const int n = 1 << log2n;
  const uint32_t group_size = static_cast<uint32_t>(std::max(1, n / 32));
  const uint32_t end = position + static_cast<uint32_t>(n - 1);
  const uint32_t early_end = end - static_cast<uint32_t>(guard_len(n, guard) / 2);
  const uint32_t group = end - end % group_size;
  const uint32_t early_group = early_end - early_end % group_size;
  result.level = std::min(det_.ring[(group / group_size) & 127],
                          det_.ring[(early_group / group_size) & 127]);
  if (log2n != det_.log2n || !det_.ring_written) return result;
  const int32_t after_first = static_cast<int32_t>(early_group - det_.ring_first);
  const int32_t before_last = static_cast<int32_t>(det_.ring_last - group);
  const int32_t behind = static_cast<int32_t>(det_.ring_last - early_group);
  if (after_first < 0 || before_last < 0 ||
      behind > static_cast<int32_t>(126 * group_size))
    return result;
  result.known = true;
  result.whole = result.level <= best + 24;
  return result;
}

bool RxFront::metric_of(uint32_t sidx, MetricRecord &out) const {
  for (auto it = metric_log_.rbegin(); it != metric_log_.rend(); ++it) {
    if (it->sidx == sidx) {
      out = *it;
      return true;
    }
  }
  return false;
}

int16_t RxFront::vector_angle(int64_t re, int64_t im) {
  static const int64_t kAtan[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                    652,    326,   163,   81,    41,    20,    10,   5};
  int length = bit_length(ones_magnitude(re) | ones_magnitude(im));
  int shift = length > 17 ? length - 17 : 0;
  int64_t x = re >> shift;
  int64_t y = im >> shift;
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = int64_t{1} << 19;
  }
  for (int i = 0; i < 16; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += kAtan[i];
    } else {
      x -= ys;
      y += xs;
      z -= kAtan[i];
    }
  }
  return static_cast<int16_t>(static_cast<uint16_t>((z + 8) >> 4));
}

}  // namespace lgn
