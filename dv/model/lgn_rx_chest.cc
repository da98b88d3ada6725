#include "lgn_rx_chest.h"

#include <algorithm>

#include "lgn_waveform.h"

namespace lgn {

namespace {

const int kAtan[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

const int kLog2Fraction[16] = {0,   22,  44,  63,  82,  100, 118, 134,
                               150, 165, 179, 193, 207, 220, 232, 244};

const int kLogAdd[64] = {248, 233, 218, 204, 191, 178, 166, 155, 144, 134, 125, 116, 108,
                         100, 93,  86,  79,  73,  68,  63,  58,  53,  49,  45,  42,  38,
                         35,  33,  30,  28,  25,  23,  21,  20,  18,  17,  15,  14,  13,
                         12,  11,  10,  9,   8,   8,   7,   7,   6,   5,   5,   5,   4,
                         4,   4,   3,   3,   3,   3,   2,   2,   2,   2,   2,   2};

const int kLogSub[64] = {-1167, -777, -604, -495, -418, -358, -311, -273, -241, -214, -190,
                         -170,  -153, -137, -124, -112, -101, -92,  -83,  -75,  -68,  -62,
                         -57,   -52,  -47,  -43,  -39,  -36,  -33,  -30,  -27,  -25,  -23,
                         -21,   -19,  -17,  -16,  -15,  -13,  -12,  -11,  -10,  -9,   -9,
                         -8,    -7,   -7,   -6,   -6,   -5,   -5,   -4,   -4,   -4,   -3,
                         -3,    -3,   -3,   -2,   -2,   -2,   -2,   -2,   -2};

const int kExp2Fraction[16] = {16, 17, 18, 19, 19, 20, 21, 22, 23, 24, 25, 26, 27, 29, 30, 31};

int wrap16(int64_t value) {
  const int64_t v = value & 65535;
  return v >= 32768 ? static_cast<int>(v - 65536) : static_cast<int>(v);
}

const int kSymbolBits = 8;

int wrap_bits(int64_t value, int bits) {
  const int64_t mask = (int64_t(1) << bits) - 1;
  const int64_t v = value & mask;
  return static_cast<int>(v >= (int64_t(1) << (bits - 1)) ? v - (mask + 1) : v);
}

int saturate(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32767) return -32767;
  return static_cast<int>(value);
}

int span_of(int later, int earlier) {
  const int d = later - earlier;
  return d < 0 ? 0 : (d > 31 ? 31 : d);
}

Cplx16 least_squares(Cplx16 y, bool negate, int scale) {
  Cplx16 v;
  v.re = static_cast<int>((int64_t(y.re) * scale + 16384) >> 15);
  v.im = static_cast<int>((int64_t(y.im) * scale + 16384) >> 15);
  if (negate) {
    v.re = -v.re;
    v.im = -v.im;
  }
  return v;
}

int align_one(int value, int shift) {
  if (shift > 8) return value == 0 ? 0 : (value < 0 ? -32767 : 32767);
  if (shift >= 0) return saturate(int64_t(value) * (int64_t(1) << shift));
  if (shift < -16) return 0;
  return saturate((int64_t(value) + (int64_t(1) << (-shift - 1))) >> (-shift));
}

Cplx16 align(Cplx16 v, int shift) {
  v.re = align_one(v.re, shift);
  v.im = align_one(v.im, shift);
  return v;
}

// rotation of the pipelined cordic
Cplx16 rotate(Cplx16 v, int angle) {
  int64_t x = int64_t(v.re) * 4;
  int64_t y = int64_t(v.im) * 4;
  int64_t z = angle;
  if (z > 16384) {
    const int64_t t = x;
    x = -y;
    y = t;
    z -= 16384;
  } else if (z < -16384) {
    const int64_t t = x;
    x = y;
    y = -t;
    z += 16384;
  }
  for (int i = 0; i < 14; i++) {
    const int64_t t = x;
    if (z >= 0) {
      x = x - (y >> i);
      y = y + (t >> i);
      z -= kAtan[i];
    } else {
      x = x + (y >> i);
      y = y - (t >> i);
      z += kAtan[i];
    }
  }
  Cplx16 out;
  out.re = saturate((x * 39797 + (int64_t(1) << 17)) >> 18);
  out.im = saturate((y * 39797 + (int64_t(1) << 17)) >> 18);
  return out;
}

int ramp_angle(int64_t turns, int log2n) {
  int wrapped = static_cast<int>(turns & ((int64_t(1) << log2n) - 1));
  wrapped <<= (16 - log2n);
  return wrapped >= 32768 ? wrapped - 65536 : wrapped;
}

Cplx16 turn_by(Cplx16 v, Cplx16 phasor) {
  Cplx16 r;
  r.re = saturate((int64_t(v.re) * phasor.re - int64_t(v.im) * phasor.im + 16384) >> 15);
  r.im = saturate((int64_t(v.re) * phasor.im + int64_t(v.im) * phasor.re + 16384) >> 15);
  return r;
}

int top_bit(int64_t value) {
  int position = 0;
  for (int i = 0; i < 44; i++) {
    if (value & (int64_t(1) << i)) position = i;
  }
  return position;
}

// vectoring of the iterative cordic on a 44-bit sum
int vector_angle(int64_t re, int64_t im) {
  int64_t bits = (re < 0 ? ~re : re) | (im < 0 ? ~im : im);
  bits &= (int64_t(1) << 44) - 1;
  const int shift = top_bit(bits) > 14 ? top_bit(bits) - 14 : 0;
  int64_t x = int64_t(static_cast<int16_t>(static_cast<uint16_t>((re >> shift) & 0xffff))) * 4;
  int64_t y = int64_t(static_cast<int16_t>(static_cast<uint16_t>((im >> shift) & 0xffff))) * 4;
  int64_t z;
  if (x < 0 && y >= 0) {
    const int64_t t = x;
    x = y;
    y = -t;
    z = 16384;
  } else if (x < 0) {
    const int64_t t = x;
    x = -y;
    y = t;
    z = -16384;
  } else {
    z = 0;
  }
  for (int i = 0; i < 14; i++) {
    const int64_t t = x;
    if (y < 0) {
      x = x - (y >> i);
      y = y + (t >> i);
      z -= kAtan[i];
    } else {
      x = x + (y >> i);
      y = y - (t >> i);
      z += kAtan[i];
    }
  }
  return wrap16(z);
}

int log2_q8(int64_t value) {
  const int e = top_bit(value);
  return 256 * e + kLog2Fraction[static_cast<int>(((value * 16) >> e) & 15)];
}

int64_t noise_scale(int log2n, bool phase_zero) {
  switch (log2n) {
    case 6:
      return phase_zero ? 77672 : 38836;
    case 7:
      return phase_zero ? 15534 : 12945;
    case 8:
      return phase_zero ? 5975 : 5548;
    case 9:
      return phase_zero ? 2678 : 2589;
    case 10:
      return phase_zero ? 1273 : 1253;
    default:
      return 0;
  }
}

int64_t time_noise_scale(int log2n, bool phase_zero) {
  switch (log2n) {
    case 6:
      return phase_zero ? 58254 : 29127;
    case 7:
      return phase_zero ? 11651 : 9709;
    case 8:
      return phase_zero ? 4481 : 4161;
    case 9:
      return phase_zero ? 2009 : 1942;
    case 10:
      return phase_zero ? 955 : 940;
    default:
      return 0;
  }
}

int64_t rate_scale(int span) {
  if (span <= 1) return 65536;
  if (span >= 16) return 4096;
  return (65536 + span / 2) / span;
}

const std::vector<uint8_t> &pilot_bits() {
  static const std::vector<uint8_t> bits = pilot_sequence(1024);
  return bits;
}

const std::vector<uint8_t> &preamble_bits() {
  static const std::vector<uint8_t> bits = preamble_sequence(512);
  return bits;
}

}  // namespace

PilotEstimator::PilotEstimator(int num_ant, int n_max)
    : num_ant_(num_ant),
      n_max_(n_max),
      column_(size_t(2) * (n_max / 4 + 1) * 2 * 2),
      edge_(size_t(2) * 4 * 2 * 2),
      preamble_(size_t(n_max / 2) * 2) {
  reset();
}

void PilotEstimator::set_levels(unsigned snr_low, unsigned phase_jump) {
  snr_low_ = snr_low & 0xffff;
  phase_jump_ = phase_jump & 0xffff;
}

Cplx16 &PilotEstimator::column(int bank, int col, int entry, int ant) {
  return column_[((size_t(bank) * (n_max_ / 4 + 1) + col) * 2 + entry) * 2 + ant];
}

Cplx16 &PilotEstimator::edge(int bank, int sym4, int side, int ant) {
  return edge_[((size_t(bank) * 4 + sym4) * 2 + side) * 2 + ant];
}

// reads of the report walk and the estimate stream, zero for an antenna left out
Cplx16 PilotEstimator::stored(int bank, int col, int entry, int ant) {
  return ((bank_off_[bank] >> ant) & 1) ? Cplx16{0, 0} : column(bank, col, entry, ant);
}

Cplx16 PilotEstimator::stored_edge(int bank, int sym4, int side, int ant) {
  return ((bank_off_[bank] >> ant) & 1) ? Cplx16{0, 0} : edge(bank, sym4, side, ant);
}

void PilotEstimator::reset() {
  book_reset(0);
  book_reset(1);
  time_level_ = 0;
  residual_level_ = 0;
  time_valid_ = false;
  ref_exp_ = {{0, 0}};
  bank_off_ = {{0, 0}};
  seed_bank_ = 0;
  ref_slope_ = 0;
  drift_rate_ = {{0, 0}};
  drift_ref_sym_ = 0;
  drift_last_ = 0;
  step_pending_ = false;
  clear();
}

void PilotEstimator::clear() {
  drift_rate_ = {{0, 0}};
  drift_last_valid_ = false;
  drift_last_agreed_ = false;
  recent_snr_ = 0;
  mean_step_ = 0;
  ref_valid_ = false;
  preamble_stored_ = false;
  preamble_open_ = false;
  pre_over_ = false;
  pre_over_bits_ = 0;
  block_over_ = 0;
  seeded_ = false;
  cfo_ok_ = false;
  xcorr_ok_ = false;
  marks_.clear();
  block_gap_ = {{false, false}};
  signaling_lost_ = {{false, false}};
  timing_active_ = false;
  timing_ref_ = 0;
  timing_estimate_ = 0;
  timing_requested_ = 0;
}

void PilotEstimator::book_reset(int bank) {
  Book &b = book_[bank];
  for (int p = 0; p < 4; p++) {
    for (int e = 0; e < 2; e++) {
      b.tag[p][e] = 0;
      b.seed[p][e] = false;
    }
    b.newest[p] = 0;
    b.newest_cpe[p] = 0;
  }
  for (int k = 0; k < 8; k++) {
    b.advance[k] = 0;
    b.advance_ok[k] = false;
  }
  b.reported = 255;
  b.rate = 0;
  b.jump_valid = false;
  b.jump_sym = 0;
  b.jump_angle = 0;
  b.freq_flat = false;
  b.freq_level = 0;
  b.curve_level = 0;
  b.cut_valid = false;
  b.cut_sym = 0;
  b.level_step = false;
}

void PilotEstimator::book_seed(int bank) {
  book_reset(bank);
  Book &b = book_[bank];
  for (int p = 0; p < 4; p++) {
    b.tag[p][0] = p - 8;
    b.tag[p][1] = p - 4;
    b.seed[p][1] = true;
    b.newest[p] = 1;
  }
  b.reported = -1;
}

int PilotEstimator::entry_time(int bank, int phase, int entry) const {
  const Book &b = book_[bank];
  return b.seed[phase][entry] ? -1 : b.tag[phase][entry];
}

bool PilotEstimator::behind_jump(int bank, int when, int now) const {
  const Book &b = book_[bank];
  return b.jump_valid && when < b.jump_sym && b.jump_sym <= now;
}

void PilotEstimator::cut(int bank, int sym) {
  Book &b = book_[bank & 1];
  if (b.cut_valid) return;
  b.cut_valid = true;
  b.cut_sym = sym;
}

// The seed walk of the bank clears the mark, so a step known before its
// frame's seed walk marks the bank that walk seeds.
void PilotEstimator::level_step() {
  if (seeded_)
    book_[seed_bank_].level_step = true;
  else
    step_pending_ = true;
}

// In a bank with a level step the signaling symbol's pilots count as the
// seed for data symbols.
bool PilotEstimator::as_seed(int bank, int phase, int entry, bool data) const {
  const Book &b = book_[bank];
  return b.seed[phase][entry] ||
         (data && b.level_step && phase == 0 && b.tag[0][entry] == 0);
}

bool PilotEstimator::past_cut(int bank, int sym) const {
  const Book &b = book_[bank];
  return b.cut_valid && sym >= b.cut_sym;
}

void PilotEstimator::fft_block(const FftJob &job, const FftBlock &block) {
  for (int t = 0; t < block.size(); t++) {
    fft_beat(job, block.ant, block.bin[t], block.re[t], block.im[t], block.exponent,
             t == block.size() - 1);
  }
}

void PilotEstimator::fft_beat(const FftJob &job, int ant, int bin, int re, int im, int exponent,
                              bool last) {
  const int log2n = job.ctx.log2n;
  const int n = 1 << log2n;
  const int half = 3 * n / 8;
  const int bank = job.ctx.parity ? 1 : 0;
  const Cplx16 y{re, im};

  // Preamble store. The seed job's block (symbol 1) that starts while both
  // acquisition results are held is the seed block, and the walk drops them
  // when it starts; any other block drops them at its first beat.
  bank_off_[bank] = job.ctx.ant_off;
  if (job.kind == KIND_PREAMBLE) {
    if (!preamble_open_) {
      preamble_open_ = true;
      preamble_stored_ = false;
      seeded_ = false;
      seed_block_ = job.sym == 1 && cfo_ok_ && xcorr_ok_;
      if (!seed_block_) step_pending_ = false;
      if (!seed_block_) {
        cfo_ok_ = false;
        xcorr_ok_ = false;
      }
    }
    if (bin % 2 == 0) preamble_[size_t(bin / 2) * 2 + ant] = y;
    pre_exp_[ant] = exponent;
    pre_bank_ = bank;
    pre_log2n_ = log2n;
    pre_guard_ = job.ctx.guard;
    if (last && ant == num_ant_ - 1) {
      preamble_open_ = false;
      preamble_stored_ = true;
      pre_over_bits_ = block_over_;
      pre_over_ = block_over_ != 0 && !job.half;
      block_over_ = 0;
      if ((seed_block_ && !pre_over_) || first_transform_seeds()) seed();
    }
    return;
  }

  if (last && ant == num_ant_ - 1) block_over_ = 0;

  // least-squares pilots, aligned and turned to the reference window
  const int k = bin >= n / 2 ? bin - n : bin;
  const int c = k + half;
  const int q = job.sym % 4;
  if (c >= 0 && c <= 2 * half && c % 3 == 0 &&
      (c == 0 || c == 2 * half || c % 12 == 3 * q)) {
    Cplx16 v = least_squares(y, pilot_bits()[c] != 0, 24576);
    v = align(v, exponent - ref_exp_[bank]);
    const int back = n >> (5 + job.ctx.guard);
    v = rotate(v, ramp_angle(-int64_t(k) * (job.shift - back), log2n));
    if (c == 0 || c == 2 * half) {
      edge(bank, q, c != 0, ant) = v;
    } else {
      column(bank, c / 3, book_[bank].newest[q] ? 0 : 1, ant) = v;
    }
  }

  // the last block of the job marks the symbol
  if (last && ant == num_ant_ - 1) {
    Mark mark;
    mark.bank = bank;
    mark.sym = job.sym;
    mark.slot = job.slot;
    mark.log2n = log2n;
    mark.num_data = job.ctx.num_data;
    mark.gap = block_gap_;
    block_gap_ = {{false, false}};
    marks_.push_back(mark);
  }
}

// The first transform seeds when both results are held and the
// cross-correlation's offset keeps its window inside the guard; otherwise
// the sequencer's seed job brings the seed block.
bool PilotEstimator::first_transform_seeds() const {
  const int guard = lgn::guard_len(1 << pre_log2n_, pre_guard_);
  return preamble_stored_ && !seeded_ && !seed_block_ && !pre_over_ && cfo_ok_ && xcorr_ok_ &&
         xcorr_offset_ >= 0 && xcorr_offset_ <= guard;
}

void PilotEstimator::int_cfo(bool ok, int offset) {
  if (!ok) return;
  cfo_ok_ = true;
  cfo_offset_ = offset;
  if (first_transform_seeds()) seed();
}

void PilotEstimator::xcorr(bool ok, int offset) {
  if (!ok) return;
  xcorr_ok_ = true;
  xcorr_offset_ = offset;
  if (first_transform_seeds()) seed();
}

void PilotEstimator::seed() {
  const int bank = pre_bank_;
  const int log2n = pre_log2n_;
  const int n = 1 << log2n;
  const int half = 3 * n / 8;
  const int back = n >> (5 + pre_guard_);
  const bool from_seed_block = seed_block_;
  const int m = from_seed_block ? 0 : cfo_offset_;
  const int delay = from_seed_block ? back : xcorr_offset_;
  seeded_ = true;
  seen_.seeds++;
  cfo_ok_ = false;
  xcorr_ok_ = false;

  // antennas in range in the seeding block, or all when none is
  const int every = (1 << num_ant_) - 1;
  const int counted = (pre_over_bits_ & every) == every ? every : every & ~pre_over_bits_;
  int reference = 0;
  bool found = false;
  for (int a = 0; a < num_ant_; a++) {
    if (!(counted >> a & 1) || (found && pre_exp_[a] <= reference)) continue;
    reference = pre_exp_[a];
    found = true;
  }
  ref_exp_[bank] = reference;
  book_seed(bank);
  seed_bank_ = bank;
  book_[bank].level_step = step_pending_;
  step_pending_ = false;
  drift_rate_[bank] = 0;

  Cplx16 previous[2];
  std::vector<std::array<Cplx16, 2>> walked(n / 4 + 1);
  for (int j = 0; j <= n / 4; j += 2) {
    const int k = 3 * j - half;
    const int bin = ((k + m) % n + n) % n;
    for (int a = 0; a < num_ant_; a++) {
      Cplx16 v = least_squares(preamble_[size_t(bin / 2) * 2 + a], preamble_bits()[3 * j / 2] != 0,
                               23170);
      v = align(v, pre_exp_[a] - reference);
      v = rotate(v, ramp_angle(int64_t(k) * delay, log2n));
      walked[j][a] = v;
      if (j != 0 && j != n / 4) column(bank, j, 1, a) = v;
      if (j != 0) {
        Cplx16 &odd = column(bank, j - 1, 1, a);
        odd.re = (previous[a].re + v.re) >> 1;
        odd.im = (previous[a].im + v.im) >> 1;
      }
      previous[a] = v;
    }
  }

  // deviation from a straight line over 12 and over 24 carriers
  int64_t deviation[3] = {0, 0, 0}, level[3] = {0, 0, 0};
  for (int w = 1; w <= 2; w++) {
    for (int j = 2 * w; j <= n / 4 - 2 * w; j += 2) {
      for (int a = 0; a < num_ant_; a++) {
        if (!(counted >> a & 1)) continue;
        const Cplx16 &v = walked[j][a];
        const Cplx16 &low = walked[j - 2 * w][a];
        const Cplx16 &high = walked[j + 2 * w][a];
        const int64_t r_re = v.re - ((int64_t(low.re) + high.re) >> 1);
        const int64_t r_im = v.im - ((int64_t(low.im) + high.im) >> 1);
        deviation[w] += (r_re < 0 ? -r_re : r_re) + (r_im < 0 ? -r_im : r_im);
        level[w] += (v.re < 0 ? -int64_t(v.re) : v.re) + (v.im < 0 ? -int64_t(v.im) : v.im);
      }
    }
  }
  Book &b = book_[bank];
  b.freq_flat = level[1] > 0 && 2 * (log2_q8(deviation[1]) - log2_q8(level[1])) < -512;
  int frequency = 2 * (log2_q8(deviation[2]) - log2_q8(level[2])) - 1024;
  if (level[1] > 0)
    frequency = std::max(frequency, 2 * (log2_q8(deviation[1]) - log2_q8(level[1])) - 768);
  b.freq_level = level[2] == 0 ? 32767 : frequency;

  // curvature over 24 carriers, the preamble's noise taken out with the 12-carrier level
  const int wide = 2 * (log2_q8(deviation[2]) - log2_q8(level[2]));
  const int narrow = 2 * (log2_q8(deviation[1]) - log2_q8(level[1]));
  b.curve_level = -32768;
  if (level[1] > 0 && level[2] > 0 && wide > narrow) {
    const int gap = wide - narrow;
    b.curve_level = std::min(0, wide + (gap < 2048 ? kLogSub[gap >> 5] : 0) + 24);
  }
}

PilotReport PilotEstimator::make_report(int bank, int sym, int slot, int log2n,
                                        std::array<bool, 2> gapped_block) {
  Book &b = book_[bank];
  const int q = sym % 4;
  const int first = q == 0 ? 4 : q;
  const int last = (1 << log2n) / 4 - 4 + q;
  const int entry = b.newest[q] ? 0 : 1;
  const int ref_phase = (q + 3) % 4;
  const int ref_entry = b.newest[ref_phase];

  // first pass
  int64_t c_re = 0, c_im = 0, s_re = 0, s_im = 0, t_re = 0, t_im = 0;
  int64_t r_sum[2] = {0, 0};
  int64_t q_sum[2] = {0, 0};
  int64_t t_sum[2] = {0, 0};
  std::vector<Cplx16> fresh[2];
  std::vector<Cplx16> near[2];
  std::vector<Cplx16> older[2];
  for (int j = first; j <= last; j += 4) {
    for (int a = 0; a < num_ant_; a++) {
      fresh[a].push_back(stored(bank, j, entry, a));
      near[a].push_back(stored(bank, j - 1, ref_entry, a));
      const Cplx16 stale = stored(bank, j, 1 - entry, a);
      older[a].push_back(stale);
      const Cplx16 n0 = fresh[a].back();
      c_re += int64_t(n0.re) * stale.re + int64_t(n0.im) * stale.im;
      c_im += int64_t(n0.im) * stale.re - int64_t(n0.re) * stale.im;
      if (fresh[a].size() >= 2) {
        const Cplx16 n1 = fresh[a][fresh[a].size() - 2];
        s_re += int64_t(n0.re) * n1.re + int64_t(n0.im) * n1.im;
        s_im += int64_t(n0.im) * n1.re - int64_t(n0.re) * n1.im;
        if (j >= 6) {
          const Cplx16 m0 = near[a].back();
          const Cplx16 m1 = near[a][near[a].size() - 2];
          const int64_t g_re = int64_t(m1.re) + ((int64_t(m0.re) - m1.re) >> 2);
          const int64_t g_im = int64_t(m1.im) + ((int64_t(m0.im) - m1.im) >> 2);
          t_re += int64_t(n1.re) * g_re + int64_t(n1.im) * g_im;
          t_im += int64_t(n1.im) * g_re - int64_t(n1.re) * g_im;
        }
      }
    }
  }

  // second pass, neighbours turned by the symbol's own slope and the older
  // pilot of the carrier turned by the measured advance
  const Cplx16 phasor = rotate(Cplx16{32767, 0}, vector_angle(s_re, s_im));
  const Cplx16 turn = rotate(Cplx16{32767, 0}, vector_angle(c_re, c_im));
  for (int a = 0; a < num_ant_; a++) {
    for (size_t i = 2; i < fresh[a].size(); i++) {
      const Cplx16 o1 = older[a][i - 1];
      const int64_t old_re = (int64_t(o1.re) * turn.re - int64_t(o1.im) * turn.im + 16384) >> 15;
      const int64_t old_im = (int64_t(o1.im) * turn.re + int64_t(o1.re) * turn.im + 16384) >> 15;
      const int64_t diff_re = fresh[a][i - 1].re - old_re;
      const int64_t diff_im = fresh[a][i - 1].im - old_im;
      t_sum[a] += diff_re * diff_re + diff_im * diff_im;

      const Cplx16 n0 = fresh[a][i];
      const Cplx16 n1 = fresh[a][i - 1];
      const Cplx16 n2 = fresh[a][i - 2];
      const int64_t down_re =
          (int64_t(n0.re) * phasor.re + int64_t(n0.im) * phasor.im + 16384) >> 15;
      const int64_t down_im =
          (int64_t(n0.im) * phasor.re - int64_t(n0.re) * phasor.im + 16384) >> 15;
      const int64_t up_re = (int64_t(n2.re) * phasor.re - int64_t(n2.im) * phasor.im + 16384) >> 15;
      const int64_t up_im = (int64_t(n2.im) * phasor.re + int64_t(n2.re) * phasor.im + 16384) >> 15;
      const int64_t res_re = int64_t(n1.re) - ((up_re + down_re) >> 1);
      const int64_t res_im = int64_t(n1.im) - ((up_im + down_im) >> 1);
      r_sum[a] += res_re * res_re + res_im * res_im;
      q_sum[a] += int64_t(n1.re) * n1.re + int64_t(n1.im) * n1.im;
    }
  }

  PilotReport r;
  r.sym = sym;
  r.slot = slot;

  // advance per symbol since the older pilots of the same carriers
  const int old_time = entry_time(bank, q, 1 - entry);
  const int angle =
      wrap16(vector_angle(c_re, c_im) - (behind_jump(bank, old_time, sym) ? b.jump_angle : 0));
  r.cpe = wrap16((int64_t(angle) * rate_scale(span_of(sym, old_time))) >> 16);
  r.slope = vector_angle(s_re, s_im);

  // step against the previous symbol's pilots and the predicted advance
  const int ref_time = entry_time(bank, ref_phase, ref_entry);
  const int advance =
      wrap16(vector_angle(t_re, t_im) - (behind_jump(bank, ref_time, sym) ? b.jump_angle : 0));
  const int step = wrap16(advance - wrap16(int64_t(span_of(sym, ref_time)) * b.rate));

  // snr of the combined antennas, all taking the residual across time where
  // it is under half the one across the carriers on every antenna
  bool unbounded = false;
  bool used[2] = {false, false};
  int ratio[2] = {0, 0};
  int r_log[2], t_log[2];
  bool across_time = true;
  for (int a = 0; a < 2; a++) {
    r_log[a] = log2_q8(r_sum[a]);
    t_log[a] = log2_q8(t_sum[a]) - 106;
    if (a < num_ant_ && !((bank_off_[bank] >> a) & 1))
      across_time = across_time && t_log[a] + 256 < r_log[a];
  }
  const bool by_time[2] = {across_time, across_time};
  if (across_time) seen_.by_time++;
  for (int a = 0; a < 2; a++) {
    used[a] = a < num_ant_ && q_sum[a] != 0;
    ratio[a] = used[a] ? log2_q8(q_sum[a]) - (by_time[a] ? t_log[a] : r_log[a]) : 0;
    if (used[a] && (by_time[a] ? t_sum[a] : r_sum[a]) == 0) unbounded = true;
  }
  int high, gap;
  if (!used[0] || (used[1] && ratio[1] > ratio[0])) {
    high = ratio[1];
    gap = ratio[1] - ratio[0];
  } else {
    high = ratio[0];
    gap = ratio[0] - ratio[1];
  }
  const int comb = (used[0] && used[1] && gap < 2048) ? high + kLogAdd[gap >> 5] : high;
  const int64_t snr_db = (int64_t(comb - 63) * 771 + 128) >> 8;
  if (unbounded) {
    r.snr = 65535;
  } else if ((!used[0] && !used[1]) || snr_db < 0) {
    r.snr = 0;
  } else if (snr_db > 65535) {
    r.snr = 65535;
  } else {
    r.snr = static_cast<unsigned>(snr_db);
  }

  for (int a = 0; a < num_ant_; a++) {
    int64_t reduced = (by_time[a] ? t_sum[a] : r_sum[a]) >> 8;
    if (reduced > 0xffffff) reduced = 0xffffff;
    reduced = (reduced * (by_time[a] ? time_noise_scale(log2n, q == 0)
                                     : noise_scale(log2n, q == 0))) >>
              16;
    r.noise_var[a] = reduced > 65535 ? 65535u : static_cast<unsigned>(reduced);
  }

  // Samples lost on every antenna that carries signal. With both antennas
  // up, one more than 12 dB below the other carries none.
  bool carrying = false;
  bool lost = true;
  for (int a = 0; a < num_ant_; a++) {
    const bool carries = used[a] && (!(used[0] && used[1]) || ratio[a] > high - 1021);
    carrying = carrying || carries;
    if (carries && !gapped_block[a]) lost = false;
  }
  lost = lost && carrying;
  if (sym == 0) signaling_lost_[bank] = lost;

  // A gap on any antenna with Q > 0 keeps the pilots out of every estimate,
  // without the 12 dB test, because the gap itself lowers that antenna's level.
  bool kept_out = false;
  for (int a = 0; a < num_ant_; a++) kept_out = kept_out || (used[a] && gapped_block[a]);

  // a lost symbol keeps its measured variances
  for (int a = 0; a < num_ant_; a++)
    if (gapped_block[a] && !lost) r.noise_var[a] = 65535;

  // quality mark
  const unsigned drop_base = recent_snr_ > 3840 ? recent_snr_ - 3840 : 0;
  const unsigned drop_cap =
      snr_low_ == 0 ? 0 : (snr_low_ > 62463 ? 65535 : snr_low_ + 3072);
  const unsigned drop_level = std::min(drop_base, drop_cap);
  const bool low = r.snr < snr_low_ || (sym >= 1 && r.snr < drop_level);
  const bool gapped = sym >= 1 && !low && (lost || (sym <= 3 && signaling_lost_[bank]));
  const unsigned magnitude = static_cast<unsigned>(step < 0 ? -step : step);
  const unsigned limit = 8 * mean_step_ > phase_jump_ ? 8 * mean_step_ : phase_jump_;
  const bool jump = sym >= 1 && !low && !gapped && magnitude > limit;
  const int moved_by = wrap16(int64_t(r.slope) - ref_slope_);
  const bool moved = sym >= 1 && ref_valid_ && !low && !gapped &&
                     static_cast<unsigned>(moved_by < 0 ? -moved_by : moved_by) > phase_jump_;
  const bool good = !low && !gapped && !jump && !moved;
  r.bad = !good;
  r.jump = jump;

  // mark registers
  if (sym == 0) {
    recent_snr_ = r.snr;
  } else if (r.snr >= snr_low_) {
    recent_snr_ = static_cast<unsigned>(
        int64_t(recent_snr_) + ((int64_t(r.snr) - int64_t(recent_snr_)) >> 2));
  }
  if (sym == 0) {
    mean_step_ = 0;
  } else if (good) {
    const int64_t e = int64_t(magnitude) - int64_t(mean_step_);
    mean_step_ = static_cast<unsigned>(int64_t(mean_step_) + (e >= 0 ? e >> 1 : e >> 4));
  }
  if (sym == 0 || !ref_valid_) {
    if (!low) ref_slope_ = r.slope;
    ref_valid_ = !low;
  } else if (good) {
    ref_slope_ = r.slope;
  }

  // time level from the stronger antenna's residual across four periods
  const int strong = num_ant_ > 1 && log2_q8(q_sum[1]) > log2_q8(q_sum[0]) ? 1 : 0;
  const bool cut_off = past_cut(bank, sym);
  if (good && !kept_out && !cut_off && old_time == sym - 4 && !as_seed(bank, q, 1 - entry, sym >= 1) &&
      !behind_jump(bank, old_time, sym) && q_sum[strong] > 0) {
    const int64_t advance_size = r.cpe < 0 ? -int64_t(r.cpe) : r.cpe;
    // R less the preamble's curvature keeps the noise, and 3 T - 4 R then
    // leaves three times the change
    const int shift = 4 - (b.curve_level >> 8);
    const int64_t curvature =
        shift < 63 ? (q_sum[strong] * kExp2Fraction[(b.curve_level & 255) >> 4]) >> shift : 0;
    const int64_t r_clean = std::max<int64_t>(0, r_sum[strong] - curvature);
    const int64_t change = 3 * t_sum[strong] - 4 * r_clean;
    const int bound = log2_q8(t_sum[strong]) - 2048;
    const int x_r =
        (change > 0 ? std::max(log2_q8(change) - 406, bound) : bound) - log2_q8(q_sum[strong]);
    const int x = std::max(x_r, 2 * log2_q8(advance_size) - 5810);
    time_level_ = time_valid_ ? time_level_ + ((x - time_level_) >> 1) : x;
    residual_level_ = time_valid_ ? residual_level_ + ((x_r - residual_level_) >> 1) : x_r;
    time_valid_ = true;
  }

  // bookkeeping, where a moved or gapped symbol counts as a low one and a symbol past
  // the cut as a bad one that did not jump, whatever its own mark
  b.tag[q][entry] = sym;
  b.seed[q][entry] = false;
  b.reported = sym;
  if (cut_off) {
    b.advance[sym % 8] = advance;
    b.advance_ok[sym % 8] = false;
    return r;
  }
  const bool held = low || gapped || moved || kept_out;
  b.advance[sym % 8] = jump ? wrap16(advance - step) : advance;
  b.advance_ok[sym % 8] = span_of(sym, ref_time) == 1 && !held;
  if ((!r.bad || jump) && !kept_out) {
    b.newest[q] = entry;
    b.newest_cpe[q] = jump ? 0 : r.cpe;
  }
  if (!r.bad && !kept_out) {
    b.rate = r.cpe;
  } else if (jump) {
    b.rate = 0;
  }
  if (jump) {
    b.jump_valid = true;
    b.jump_sym = sym;
    b.jump_angle = step;
  }
  return r;
}

WindowMove PilotEstimator::track(const PilotReport &r, int bank, int log2n, int num_data) {
  WindowMove move;
  const bool bad = r.bad || past_cut(bank, r.sym);
  const bool reference = r.sym == 0 || !timing_active_;
  if (r.sym == 0) {
    timing_active_ = !bad;
  } else if (!bad) {
    timing_active_ = true;
  }
  if (bad) return move;
  if (reference) {
    timing_ref_ = r.slope;
    timing_estimate_ = 0;
    timing_requested_ = 0;
    drift_ref_sym_ = r.sym;
    drift_last_valid_ = false;
    drift_last_agreed_ = false;
    return move;
  }
  const int change = wrap16(int64_t(r.slope) - timing_ref_);

  // Drift rate candidates at power-of-two spans since the reference. One is
  // taken only when it is plausible for a clock and three spans in a row
  // agree, so a mean delay that wanders under fading turns no pilot.
  const int span = (r.sym - drift_ref_sym_) & ((1 << kSymbolBits) - 1);
  for (int l = 1; l <= 7; l++) {
    if (span != (1 << l)) continue;
    const int64_t product = int64_t(change) * 5461 + (int64_t(1) << (5 + l));
    const int candidate = wrap_bits(product >> (6 + l), 24);
    const int64_t size = candidate < 0 ? -int64_t(candidate) : candidate;
    const int64_t step = int64_t(candidate) - drift_last_;
    const bool agrees = drift_last_valid_ && (step < 0 ? -step : step) <= (size >> 2);
    if (l >= 2) {
      const bool steady = agrees && drift_last_agreed_;
      drift_rate_[bank] = steady && size >= 512 && size < 5120 ? candidate : 0;
    }
    drift_last_ = candidate;
    drift_last_valid_ = true;
    drift_last_agreed_ = agrees;
  }

  const int delay = wrap16((-int64_t(change) * 5461) >> (24 - log2n));
  timing_estimate_ = wrap16(timing_estimate_ + (wrap16(delay - timing_estimate_) >> 3));
  const int error = wrap16(timing_estimate_ - int64_t(timing_requested_) * 256);
  if (num_data == 0 || r.sym + 4 > num_data) return move;
  if (error > 128) {
    move.valid = true;
    move.later = true;
    timing_requested_++;
  } else if (error < -128) {
    move.valid = true;
    move.later = false;
    timing_requested_--;
  }
  return move;
}

bool PilotEstimator::report(PilotReport &out, WindowMove *move) {
  if (marks_.empty()) return false;
  const Mark mark = marks_.front();
  marks_.pop_front();
  last_past_cut_ = past_cut(mark.bank, mark.sym);
  out = make_report(mark.bank, mark.sym, mark.slot, mark.log2n, mark.gap);
  const WindowMove next = track(out, mark.bank, mark.log2n, mark.num_data);
  if (move) *move = next;
  return true;
}

namespace {

// error terms of the choice of time interpolation, round(256 log2 v)
const int kInterp4[3] = {-1748, -1536, -1748};
const int kInterp8[7] = {-1123, -724, -560, -512, -560, -724, -1123};
const int kExtrap3[3] = {-1371, -724, -311};
const int kHold[8] = {-1024, -512, -212, 0, 165, 300, 413, 512};

}  // namespace

bool PilotEstimator::choose_linear(int bank, int s, int num_data) const {
  const Book &b = book_[bank];
  // holds are turned by the plan's phase correction, so they take the level
  // without the common phase advance
  const int x = time_level_;
  const int x_r = residual_level_;
  const int own = b.newest[s % 4];
  const bool own_bridged = b.seed[s % 4][own];
  bool any = false;
  int64_t largest = 0;
  for (int phase = 0; phase < 4; phase++) {
    const int newer = b.newest[phase];
    const int older = 1 - newer;
    const int newer_tag = b.tag[phase][newer];
    const int older_tag = b.tag[phase][older];
    const bool ahead = newer_tag > s;
    const bool across = b.jump_valid && s < b.jump_sym && b.jump_sym <= newer_tag;
    bool has = false;
    int64_t term = 0;
    if (ahead && b.seed[phase][older] && !across) {
      has = true;
      term = x_r + kHold[std::min(newer_tag - s, 8) - 1];
    } else if (ahead && newer_tag - older_tag <= 8 && !across) {
      const int d = s - older_tag;
      if (newer_tag - older_tag == 4 && d >= 1 && d <= 3) {
        has = true;
        term = 2 * int64_t(x) + kInterp4[d - 1];
      } else if (newer_tag - older_tag == 8 && d >= 1 && d <= 7) {
        has = true;
        term = 2 * int64_t(x) + kInterp8[d - 1];
      }
    } else if (!ahead && newer_tag < s && s - newer_tag <= 3 && newer_tag + 4 > num_data &&
               !b.seed[phase][newer] && !b.seed[phase][older] && newer_tag - older_tag == 4 &&
               !behind_jump(bank, older_tag, s)) {
      has = true;
      term = 2 * int64_t(x) + kExtrap3[s - newer_tag - 1];
    } else {
      const int held_entry = ahead ? older : newer;
      const int hold = s - entry_time(bank, phase, held_entry);
      const bool bridged = !own_bridged && b.seed[phase][held_entry];
      if (hold >= 1 && !bridged) {
        has = true;
        term = x_r + kHold[std::min(hold, 8) - 1];
      }
    }
    if (has) largest = any ? std::max(largest, term) : term;
    any = any || has;
  }

  // the largest step of a symbol's common phase against the rate
  int64_t step = 0;
  for (int k = 0; k < 8; k++) {
    if (!b.advance_ok[k]) continue;
    const int64_t difference = wrap16(int64_t(b.advance[k]) - b.rate);
    step = std::max(step, difference < 0 ? -difference : difference);
  }
  if (any) largest = std::max<int64_t>(largest, 2 * log2_q8(step) - 6834);
  const bool none = time_valid_ && any && b.freq_flat && b.freq_level + 256 < largest;
  return !none;
}

namespace {

int drift_angle(int64_t carrier, int drift) {
  const int64_t product = wrap_bits(carrier * drift, 26);
  return wrap16((product + 512) >> 10);
}

}  // namespace

std::vector<ChestBeat> PilotEstimator::stream(int sym, const SlotDescriptor &desc,
                                              int time_interp) {
  const int log2n = desc.ctx.log2n;
  const int n = 1 << log2n;
  const int half = 3 * n / 8;
  const int last = n / 4;
  const int back = n >> (5 + desc.ctx.guard);
  const int p = desc.pilot_phase;
  const int bank = desc.ctx.parity ? 1 : 0;
  const bool data = desc.kind == KIND_DATA;
  const Book &b = book_[bank];
  const int s = sym;
  bool linear = time_interp == 1;
  if (data && time_interp >= 2) {
    linear = choose_linear(bank, s, desc.ctx.num_data);
    (linear ? seen_.chosen_linear : seen_.chosen_none)++;
    if (!linear) seen_.none_at[s & 255]++;
  }
  const bool interp_on = linear && data;

  // plan per pilot phase
  const int own = b.newest[s % 4];
  const bool own_bridged = as_seed(bank, s % 4, own, data);
  const int own_rate =
      (!b.seed[s % 4][own] && b.tag[s % 4][own] == s) ? b.newest_cpe[s % 4] : b.rate;
  // bias of the advances, from the last report's advances against its rate
  int bias = 0;
  {
    const int last_sym = b.reported;
    const int last_phase = ((last_sym % 4) + 4) % 4;
    const int last_entry = b.newest[last_phase];
    const int last_old = entry_time(bank, last_phase, 1 - last_entry);
    const int last_span = last_sym - last_old;
    bool ok = !b.seed[last_phase][last_entry] && b.tag[last_phase][last_entry] == last_sym &&
              last_span >= 1 && last_span <= 4 && !behind_jump(bank, last_old, last_sym);
    int64_t sum = 0;
    for (int k = last_old + 1; ok && k <= last_sym; k++) {
      sum += b.advance[(k % 8 + 8) % 8];
      ok = ok && b.advance_ok[(k % 8 + 8) % 8];
    }
    if (ok) bias = wrap16(((sum * rate_scale(last_span)) >> 16) - b.newest_cpe[last_phase]);
  }

  int plan_prev[4], plan_weight[4];
  bool plan_next[4], plan_rotate[4], plan_skip[4];
  Cplx16 plan_phasor[4];
  int plan_drift[4][2];
  const int rate_of_drift = drift_rate_[bank];
  for (int phase = 0; phase < 4; phase++) {
    const int newer = b.newest[phase];
    const int older = 1 - newer;
    const int newer_tag = b.tag[phase][newer];
    const int older_tag = b.tag[phase][older];
    const bool ahead = newer_tag > s;
    const bool across = b.jump_valid && s < b.jump_sym && b.jump_sym <= newer_tag;
    int span, rate;
    bool turned;
    if (interp_on && ahead && data && as_seed(bank, phase, older, data) && !across) {
      // backward hold
      plan_prev[phase] = newer;
      plan_skip[phase] = false;
      plan_next[phase] = false;
      plan_weight[phase] = 0;
      span = -span_of(newer_tag, s);
      rate = b.newest_cpe[phase];
      turned = false;
    } else if (interp_on && ahead && newer_tag - older_tag <= 8 && !across) {
      // interpolation
      plan_prev[phase] = older;
      plan_skip[phase] = false;
      plan_next[phase] = true;
      plan_weight[phase] =
          (newer_tag - older_tag == 4 ? 2 * (s - older_tag) : s - older_tag) % 8;
      span = 0;
      rate = 0;
      turned = behind_jump(bank, entry_time(bank, phase, older), s);
    } else if (interp_on && !ahead && newer_tag < s && s - newer_tag <= 3 &&
               newer_tag + 4 > desc.ctx.num_data && !as_seed(bank, phase, newer, data) &&
               !as_seed(bank, phase, older, data) && newer_tag - older_tag == 4 &&
               !behind_jump(bank, older_tag, s)) {
      // last two pilots extrapolated at the frame's end
      plan_prev[phase] = older;
      plan_skip[phase] = false;
      plan_next[phase] = true;
      plan_weight[phase] = 2 * (s - older_tag);
      seen_.extrapolated++;
      span = 0;
      rate = 0;
      turned = false;
    } else {
      // forward hold
      const int held_entry = ahead ? older : newer;
      const int held = entry_time(bank, phase, held_entry);
      plan_prev[phase] = held_entry;
      plan_skip[phase] = data && !own_bridged && as_seed(bank, phase, held_entry, data);
      plan_next[phase] = false;
      plan_weight[phase] = 0;
      span = span_of(s, held);
      rate = own_rate;
      turned = behind_jump(bank, held, s);
    }
    int angle = wrap16(int64_t(span) * rate + (turned ? b.jump_angle : 0));

    // short holds sum the advances measured symbol by symbol
    const int length = span < 0 ? -span : span;
    if (length <= 4) {
      int sum = turned ? b.jump_angle : 0;
      bool ok = true;
      const int first = span < 0 ? s + 1 : s - span + 1;
      for (int k = 0; k < length; k++) {
        const int index = ((first + k) % 8 + 8) % 8;
        ok = ok && b.advance_ok[index];
        sum = span < 0 ? wrap16(sum - b.advance[index]) : wrap16(sum + b.advance[index]);
      }
      if (ok) angle = wrap16(sum - wrap16(int64_t(span) * bias));
      if (ok && span != 0 && bias != 0) seen_.biased++;
    }
    plan_rotate[phase] = angle != 0;
    plan_phasor[phase] = rotate(Cplx16{32767, 0}, angle);

    // drift products of the entries the columns are formed from
    const int prev_age = wrap_bits(s - entry_time(bank, phase, plan_prev[phase]), 10);
    const int next_age = wrap_bits(s - entry_time(bank, phase, 1 - plan_prev[phase]), 10);
    plan_drift[phase][0] = wrap_bits(int64_t(rate_of_drift) * prev_age, 26);
    plan_drift[phase][1] = plan_next[phase] ? wrap_bits(int64_t(rate_of_drift) * next_age, 26) : 0;
  }

  // only a data stream in linear mode with a rate is turned for the drift
  const bool drifted = interp_on && rate_of_drift != 0;
  if (drifted) seen_.drifted++;

  // anchors
  std::vector<int> anchors;
  std::vector<std::array<Cplx16, 2>> anchor_h(last + 1);
  for (int j = 0; j <= last; j++) {
    const bool is_edge = j == 0 || j == last;
    if (data && !interp_on && !(is_edge || j % 4 == p)) continue;
    if (!is_edge && plan_skip[j % 4]) continue;
    anchors.push_back(j);
    for (int a = 0; a < num_ant_; a++) {
      if (is_edge) {
        anchor_h[j][a] = stored_edge(bank, s % 4, j != 0, a);
        if (drifted) anchor_h[j][a] = rotate(anchor_h[j][a], 0);
      } else {
        const int phase = j % 4;
        Cplx16 prev = stored(bank, j, plan_prev[phase], a);
        Cplx16 next = plan_next[phase] ? stored(bank, j, 1 - plan_prev[phase], a) : prev;
        if (plan_rotate[phase]) prev = turn_by(prev, plan_phasor[phase]);

        // turn of each entry for the delay drift over its age
        if (drifted) {
          const int64_t k = 3 * j - half;
          prev = rotate(prev, drift_angle(k, plan_drift[phase][0]));
          next = plan_next[phase] ? rotate(next, drift_angle(k, plan_drift[phase][1])) : prev;
        }
        Cplx16 h;
        h.re = saturate(prev.re + (((next.re - prev.re) * plan_weight[phase] + 4) >> 3));
        h.im = saturate(prev.im + (((next.im - prev.im) * plan_weight[phase] + 4) >> 3));
        anchor_h[j][a] = h;
      }
    }
  }

  // frequency interpolation and the ramp to the symbol's own window
  std::vector<ChestBeat> out(2 * half + 1);
  const int exponent = ref_exp_[bank];
  for (size_t i = 0; i + 1 < anchors.size(); i++) {
    const int left = anchors[i];
    const int right = anchors[i + 1];
    const int gap = 3 * (right - left);
    for (int o = 0; o < gap; o++) {
      const int c = 3 * left + o;
      const int64_t weight = ((int64_t(o) * 36 / gap) * 16384 * 2 + 36) / 72;
      ChestBeat &beat = out[c];
      beat.carrier = c;
      beat.exponent = exponent;
      beat.pilot = c == 0 || c % 12 == 3 * p;
      beat.last = false;
      for (int a = 0; a < num_ant_; a++) {
        const Cplx16 l = anchor_h[left][a];
        const Cplx16 r = anchor_h[right][a];
        Cplx16 h;
        h.re = static_cast<int>((int64_t(l.re) * 16384 + int64_t(r.re - l.re) * weight + 8192) >> 14);
        h.im = static_cast<int>((int64_t(l.im) * 16384 + int64_t(r.im - l.im) * weight + 8192) >> 14);
        beat.h[a] = rotate(h, ramp_angle(int64_t(c - half) * (desc.shift - back), log2n));
      }
    }
  }
  ChestBeat &end = out[2 * half];
  end.carrier = 2 * half;
  end.exponent = exponent;
  end.pilot = true;
  end.last = true;
  for (int a = 0; a < num_ant_; a++) {
    end.h[a] = rotate(anchor_h[last][a], ramp_angle(int64_t(half) * (desc.shift - back), log2n));
  }
  return out;
}

}  // namespace lgn
