#include "lgn_rx_fft.h"

#include <cmath>

namespace lgn {

namespace {

int64_t saturate16(int64_t value, bool &saturated) {
  if (value > 32767) {
    saturated = true;
    return 32767;
  }
  if (value < -32768) {
    saturated = true;
    return -32768;
  }
  return value;
}

int nearest(double value) {
  return value >= 0.0 ? static_cast<int>(std::floor(value + 0.5))
                      : -static_cast<int>(std::floor(-value + 0.5));
}

int log2_of(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

}  // namespace

RxFft::RxFft(int num_ant, int n_max, int in_w)
    : num_ant_(num_ant), n_max_(n_max), log2_n_max_(log2_of(n_max)), in_w_(in_w) {
  const double pi = 3.14159265358979323846;
  twiddle_re_.resize(n_max);
  twiddle_im_.resize(n_max);
  for (int i = 0; i < n_max; i++) {
    twiddle_re_[i] = nearest(16384.0 * std::cos(2.0 * pi * i / n_max));
    twiddle_im_[i] = nearest(-16384.0 * std::sin(2.0 * pi * i / n_max));
  }
}

int RxFft::gain_shift(int code) {
  return static_cast<int>(std::floor(code * std::log(10.0) / std::log(2.0) / 20.0));
}

int RxFft::gain_mantissa(int code) {
  const double octaves = code * std::log(10.0) / std::log(2.0) / 20.0;
  return static_cast<int>(std::floor(32768.0 * std::pow(2.0, gain_shift(code) - octaves) + 0.5));
}

int RxFft::bit_reverse(int value, int bits) {
  int result = 0;
  for (int i = 0; i < bits; i++) {
    if ((value >> i) & 1) result |= 1 << (bits - 1 - i);
  }
  return result;
}

int RxFft::exponent(int log2n, int reference_tag) const {
  return (log2n + 1) / 2 + in_w_ - 15 - gain_shift(reference_tag);
}

void RxFft::compensate(const std::vector<FftSample> &in, std::vector<int> &re,
                       std::vector<int> &im, bool &saturated, std::vector<bool> *clamped) const {
  const int n = static_cast<int>(in.size());
  re.assign(n, 0);
  im.assign(n, 0);
  if (clamped) clamped->assign(n, false);
  if (n == 0) return;
  const int q0 = gain_shift(in[0].tag);
  for (int k = 0; k < n; k++) {
    const int shift = in_w_ + gain_shift(in[k].tag) - q0;
    const int64_t m = gain_mantissa(in[k].tag);
    int64_t pr = int64_t(in[k].re) * m;
    int64_t pi = int64_t(in[k].im) * m;
    if (shift > 0) {
      pr = (pr + (int64_t(1) << (shift - 1))) >> shift;
      pi = (pi + (int64_t(1) << (shift - 1))) >> shift;
    }
    bool clamp = false;
    re[k] = static_cast<int>(saturate16(pr, clamp));
    im[k] = static_cast<int>(saturate16(pi, clamp));
    saturated = saturated || clamp;
    if (clamped) (*clamped)[k] = clamp;
  }
}

bool RxFft::gap_check(const std::vector<int> &re, const std::vector<int> &im) {
  const int n = static_cast<int>(re.size());
  std::vector<int64_t> sum(size_t(n) + 1, 0);
  for (int t = 0; t < n; t++)
    sum[t + 1] = sum[t] + ((int64_t(re[t]) * re[t] + int64_t(im[t]) * im[t]) >> 7);
  auto span = [&](int first, int last) { return sum[last + 1] - sum[first]; };

  // runs of eight and four against the 64 samples before and after them
  for (int t = 71; t < n; t++) {
    const int64_t before = span(t - 71, t - 8);
    const int64_t after = span(t - 63, t);
    if (span(t - 7, t) < (before >> 9) || span(t - 3, t) < (before >> 14) ||
        span(t - 71, t - 64) < (after >> 9) || span(t - 71, t - 68) < (after >> 14))
      return true;
  }
  return false;
}

void RxFft::transform(int log2n, std::vector<int> &re, std::vector<int> &im,
                      bool &saturated) const {
  const int n = 1 << log2n;
  std::vector<int64_t> yr(re.begin(), re.end());
  std::vector<int64_t> yi(im.begin(), im.end());

  for (int r = log2n - 1; r >= 0; r--) {
    const int d = 1 << r;
    const bool lone = (log2n % 2 == 1) && (r == log2n - 1);
    const bool halve = (r % 2 == 1) || lone;
    const bool second = (r % 2 == 0) && !lone;

    // butterflies
    for (int t = 0; t < n; t++) {
      if (t & d) continue;
      int64_t ur = yr[t];
      int64_t ui = yi[t];
      int64_t vr = yr[t + d];
      int64_t vi = yi[t + d];
      if (second && (((t + d) >> (r + 1)) & 1)) {
        const int64_t swap = vr;
        vr = vi;
        vi = -swap;
      }
      int64_t sr = ur + vr;
      int64_t si = ui + vi;
      int64_t dr = ur - vr;
      int64_t di = ui - vi;
      if (halve) {
        sr = (sr + 1) >> 1;
        si = (si + 1) >> 1;
        dr = (dr + 1) >> 1;
        di = (di + 1) >> 1;
      }
      yr[t] = saturate16(sr, saturated);
      yi[t] = saturate16(si, saturated);
      yr[t + d] = saturate16(dr, saturated);
      yi[t + d] = saturate16(di, saturated);
    }

    // twiddles after the second stage of each pair
    if (r % 2 == 0 && r >= 2) {
      const int size = lone ? 2 * d : 4 * d;
      for (int t = 0; t < n; t++) {
        const int p = t % size;
        const int low = p % d;
        const int factor =
            lone ? ((p >> r) & 1) : (((p >> (r + 1)) & 1) + 2 * ((p >> r) & 1));
        const int index = low * factor * (n_max_ / size);
        const int64_t wr = twiddle_re_[index];
        const int64_t wi = twiddle_im_[index];
        const int64_t xr = yr[t];
        const int64_t xi = yi[t];
        yr[t] = saturate16((xr * wr - xi * wi + 8192) >> 14, saturated);
        yi[t] = saturate16((xr * wi + xi * wr + 8192) >> 14, saturated);
      }
    }
  }

  for (int t = 0; t < n; t++) {
    re[t] = static_cast<int>(yr[t]);
    im[t] = static_cast<int>(yi[t]);
  }
}

FftBlock RxFft::block(int ant, int log2n, const std::vector<FftSample> &in) const {
  FftBlock out;
  out.ant = ant;
  out.log2n = log2n;
  compensate(in, out.re, out.im, out.saturated);
  out.gap = gap_check(out.re, out.im);
  transform(log2n, out.re, out.im, out.saturated);
  out.exponent = exponent(log2n, in.empty() ? 0 : in[0].tag);
  out.bin.resize(out.re.size());
  for (int t = 0; t < out.size(); t++) out.bin[t] = bit_reverse(t, log2n);
  return out;
}

FftJobResult RxFft::job(const FftJob &job,
                        const std::vector<std::vector<FftSample>> &blocks) const {
  FftJobResult result;
  result.job = job;
  result.done.slot = job.slot;
  for (int a = 0; a < num_ant_; a++) {
    result.block[a] = block(a, job.ctx.log2n, blocks[a]);
    result.done.exponent[a] = result.block[a].exponent;
    result.done.gap[a] = result.block[a].gap;
    result.done.saturated = result.done.saturated || result.block[a].saturated;
  }
  return result;
}

FftJobResult RxFft::job(const FftJob &job, const SampleSource &source) const {
  const int n = 1 << job.ctx.log2n;
  std::vector<std::vector<FftSample>> blocks(num_ant_);
  for (int a = 0; a < num_ant_; a++) {
    blocks[a].resize(n);
    for (int k = 0; k < n; k++) blocks[a][k] = source(a, job.start + uint32_t(k));
  }
  return this->job(job, blocks);
}

SymbolBuffer::SymbolBuffer(int num_ant, int n_max)
    : num_ant_(num_ant), n_max_(n_max), re_(size_t(4) * 2 * n_max, 0), im_(re_.size(), 0) {}

void SymbolBuffer::write_block(int slot, const FftBlock &block) {
  for (int t = 0; t < block.size(); t++) {
    const size_t index = (size_t(slot) * 2 + block.ant) * n_max_ + block.bin[t];
    re_[index] = block.re[t];
    im_[index] = block.im[t];
  }
}

void SymbolBuffer::write_job(const FftJobResult &result) {
  for (int a = 0; a < num_ant_; a++) write_block(result.job.slot, result.block[a]);
  done(result.done);
}

void SymbolBuffer::allocate(int slot, const SlotDescriptor &desc) { desc_[slot] = desc; }

void SymbolBuffer::done(const FftDone &done) {
  desc_[done.slot].exponent[0] = done.exponent[0];
  desc_[done.slot].exponent[1] = num_ant_ > 1 ? done.exponent[1] : 0;
}

void SymbolBuffer::report(int slot, const unsigned noise_var[2], bool bad) {
  desc_[slot].noise_var[0] = noise_var[0];
  desc_[slot].noise_var[1] = num_ant_ > 1 ? noise_var[1] : 0;
  desc_[slot].bad = bad;
}

void SymbolBuffer::clear() {
  for (auto &d : desc_) d = SlotDescriptor();
}

int SymbolBuffer::re(int slot, int ant, int bin) const {
  if (ant >= num_ant_) return 0;
  return re_[(size_t(slot) * 2 + ant) * n_max_ + bin];
}

int SymbolBuffer::im(int slot, int ant, int bin) const {
  if (ant >= num_ant_) return 0;
  return im_[(size_t(slot) * 2 + ant) * n_max_ + bin];
}

}  // namespace lgn
