#include <algorithm>
#include <cstdlib>

#include "lgn_rx_front.h"
#include "lgn_waveform.h"

namespace lgn {

namespace {

const int64_t kRotateAtan[18] = {8388608, 4952084, 2616545, 1328199, 666677, 333664,
                                 166872,  83441,   41721,   20861,   10430,  5215,
                                 2608,    1304,    652,     326,     163,    81};
const int64_t kRotateGain = 159188;

int saturate16(int64_t value) { return static_cast<int>(std::min<int64_t>(std::max<int64_t>(value, -32768), 32767)); }

}  // namespace

void RxFront::freq_change(int op, int64_t clock, int32_t before, int error) {
  FreqChange change;
  change.op = op;
  change.freq = freq_;
  change.anchor_index = anchor_index_;
  change.anchor_phase = anchor_phase_;
  change.delta = static_cast<int32_t>(static_cast<uint32_t>(freq_) - static_cast<uint32_t>(before));
  change.error = error;
  change.clock = clock;
  freq_changes_.push_back(change);
}

void RxFront::nco_set(int64_t clock, uint32_t position, int16_t frac_cfo, int log2n) {
  int32_t before = freq_;
  uint32_t fraction = static_cast<uint32_t>(static_cast<int32_t>(frac_cfo)) << (17 - log2n);
  freq_ = static_cast<int32_t>(static_cast<uint32_t>(cfg_.cfo_init) + fraction);
  anchor_index_ = position;
  anchor_phase_ = 0;
  while (!pending_track_.empty() && pending_track_.front().first < clock) pending_track_.pop_front();
  held_clock_ = clock;
  freq_change(FREQ_OP_SET, clock, before);
}

// the frequency word changes even for an offset of 0, and the freq stream shows it
void RxFront::nco_integer(int64_t clock, const IntCfoResult &result, int log2n) {
  if (!result.ok) return;
  int32_t before = freq_;
  uint32_t step = static_cast<uint32_t>(static_cast<int32_t>(result.offset)) << (32 - log2n);
  freq_ = static_cast<int32_t>(static_cast<uint32_t>(freq_) + step);
  held_clock_ = clock;
  freq_change(FREQ_OP_SHIFT, clock, before);
}

// a report of the clock of a clear, or before it, is dropped by the clear
void RxFront::nco_report(int64_t clock, int16_t cpe, bool bad, bool track_enable) {
  if (!track_enable || bad) return;
  freq_change(FREQ_OP_ERROR, clock, freq_, cpe);
  if (clock <= clear_clock_) return;
  int64_t product = static_cast<int64_t>(cpe) * static_cast<int64_t>(cfg_.track_gain);
  pending_track_.push_back({clock, product >> 4});
}

uint32_t RxFront::phase_of(uint32_t sidx) const {
  uint32_t distance = sidx - anchor_index_;
  return anchor_phase_ + static_cast<uint32_t>(freq_) * distance;
}

bool RxFront::clipped(const Sample &sample) const {
  const int64_t limit = static_cast<int64_t>(cfg_.agc.clip_level) << (build_.in_w - 8);
  return cfg_.agc.clip_level != 0 && (std::llabs(static_cast<int64_t>(sample.re)) >= limit ||
                                      std::llabs(static_cast<int64_t>(sample.im)) >= limit);
}

void RxFront::rotate(int re, int im, uint32_t phase, int &out_re, int &out_im) {
  // rotation angle and quadrant
  uint32_t angle = 0u - phase;
  int quadrant = static_cast<int>(((angle + (1u << 29)) >> 30) & 3);
  int32_t residual = static_cast<int32_t>(angle - (static_cast<uint32_t>(quadrant) << 30));
  int64_t z = residual >> 6;

  int64_t x = static_cast<int64_t>(re) * 64;
  int64_t y = static_cast<int64_t>(im) * 64;
  int64_t turned_x = x, turned_y = y;
  if (quadrant == 1) {
    turned_x = -y;
    turned_y = x;
  } else if (quadrant == 2) {
    turned_x = -x;
    turned_y = -y;
  } else if (quadrant == 3) {
    turned_x = y;
    turned_y = -x;
  }
  x = turned_x;
  y = turned_y;

  for (int i = 0; i < 18; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= kRotateAtan[i];
    } else {
      x += ys;
      y -= xs;
      z += kRotateAtan[i];
    }
  }

  int64_t round = int64_t{1} << 23;
  out_re = saturate16((x * kRotateGain + round) >> 24);
  out_im = saturate16((y * kRotateGain + round) >> 24);
}

void RxFront::nco_clear(int64_t clock) {
  int32_t before = freq_;
  freq_ = cfg_.cfo_init;
  anchor_index_ = 0;
  anchor_phase_ = 0;
  pending_track_.clear();
  clear_clock_ = clock;
  freq_change(FREQ_OP_CLEAR, clock, before);
}

// The reports up to two clocks before the first beat of an FFT burst of
// antenna 0 move the anchor to that beat. They wait when a set or an integer
// update takes effect from the same clock.
void RxFront::nco_burst_start(int64_t clock, uint32_t start, int ant, bool fft) {
  if (!fft || ant != 0 || clock == held_clock_) return;
  int64_t correction = 0;
  bool apply = false;
  while (!pending_track_.empty() && pending_track_.front().first <= clock - 2) {
    correction += pending_track_.front().second;
    pending_track_.pop_front();
    apply = true;
  }
  if (!apply) return;
  int32_t before = freq_;
  uint32_t phase = phase_of(start);
  anchor_index_ = start;
  anchor_phase_ = phase;
  freq_ = static_cast<int32_t>(static_cast<uint32_t>(freq_) + static_cast<uint32_t>(correction));
  freq_change(FREQ_OP_TRACK, clock, before);
}

std::vector<BurstBeat> RxFront::burst(uint32_t start, int length, int ant, bool fft) {
  nco_burst_start(clock_, start, ant, fft);

  std::vector<BurstBeat> beats;
  beats.reserve(length);
  for (int i = 0; i < length; i++) {
    BurstBeat beat;
    beat.sidx = start + static_cast<uint32_t>(i);
    StoredPair pair;
    bool present = stored(beat.sidx, pair);
    int re = present ? pair.sample[ant].re : 0;
    int im = present ? pair.sample[ant].im : 0;
    beat.tag = present ? pair.tag[ant] : 0;
    beat.present = present;
    rotate(re, im, phase_of(beat.sidx), beat.re, beat.im);
    beats.push_back(beat);
  }
  return beats;
}

IntCfoResult RxFront::integer_search(const std::vector<std::vector<Sample>> &bins,
                                     int log2n) const {
  int n = 1 << log2n;
  int terms = 3 * n / 8;
  std::vector<uint8_t> sequence = preamble_sequence(terms + 1);

  // differential products of even bins, k from -N/2 to N/2 - 4
  auto bin_of = [n](int k) { return ((k % n) + n) % n; };
  std::vector<int64_t> d_re(n, 0), d_im(n, 0);
  std::vector<uint8_t> formed(n, 0);
  for (int k = -n / 2; k <= n / 2 - 4; k += 2) {
    int64_t sum_re = 0, sum_im = 0;
    for (int ant = 0; ant < build_.num_ant; ant++) {
      const Sample &a = bins[ant][bin_of(k)];
      const Sample &b = bins[ant][bin_of(k + 2)];
      sum_re += static_cast<int64_t>(a.re) * b.re + static_cast<int64_t>(a.im) * b.im;
      sum_im += static_cast<int64_t>(a.im) * b.re - static_cast<int64_t>(a.re) * b.im;
    }
    d_re[bin_of(k)] = sum_re >> 12;
    d_im[bin_of(k)] = sum_im >> 12;
    formed[bin_of(k)] = 1;
  }

  // correlation at each even offset
  int64_t c_re[17], c_im[17];
  uint64_t largest_magnitude = 0;
  for (int index = 0; index < 17; index++) {
    int m = 2 * index - 16;
    int64_t sum_re = 0, sum_im = 0;
    for (int i = 0; i < terms; i++) {
      int k = 2 * i - terms + m;
      if (k < -n / 2 || k > n / 2 - 4) continue;
      if (!formed[bin_of(k)]) continue;
      int sign = (1 - 2 * sequence[i]) * (1 - 2 * sequence[i + 1]);
      sum_re += sign * d_re[bin_of(k)];
      sum_im += sign * d_im[bin_of(k)];
    }
    c_re[index] = static_cast<int32_t>(static_cast<uint32_t>(sum_re));
    c_im[index] = static_cast<int32_t>(static_cast<uint32_t>(sum_im));
    for (int64_t part : {c_re[index], c_im[index]}) {
      uint64_t magnitude = part < 0 ? static_cast<uint64_t>(~part) : static_cast<uint64_t>(part);
      largest_magnitude |= magnitude;
    }
  }

  // common scale and peak search
  int top = -1;
  for (int bit = 63; bit >= 0; bit--) {
    if ((largest_magnitude >> bit) & 1) {
      top = bit;
      break;
    }
  }
  int shift = top >= 15 ? top - 14 : 0;
  uint64_t best = 0, second = 0;
  int best_index = 0;
  for (int index = 0; index < 17; index++) {
    int64_t re = c_re[index] >> shift;
    int64_t im = c_im[index] >> shift;
    uint64_t power = static_cast<uint64_t>(re * re + im * im) & 0xffffffffu;
    if (index == 0 || power > best) {
      if (index != 0) second = std::max(second, best);
      best = power;
      best_index = index;
    } else {
      second = std::max(second, power);
    }
  }

  IntCfoResult result;
  result.offset = 2 * best_index - 16;
  result.ok = best != 0 && second + second / 2 <= best;
  return result;
}

}  // namespace lgn
