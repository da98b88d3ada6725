#include <algorithm>
#include <cmath>
#include <map>

#include "lgn_rx_fft.h"
#include "lgn_rx_front.h"
#include "lgn_waveform.h"

namespace lgn {

namespace {

const int kReferenceLength = 64;
const int kAcceptLevel = 1174;
const int kEarlyPathLevel = 1430;


// signs of the first samples of the ideal preamble's useful part
const std::vector<Sample> &reference(int log2n) {
  static std::map<int, std::vector<Sample>> table;
  auto found = table.find(log2n);
  if (found != table.end()) return found->second;
  int n = 1 << log2n;
  int active = num_active(n);
  std::vector<uint8_t> sequence = preamble_sequence(active);
  std::vector<cplx> spectrum(n, cplx(0, 0));
  for (int carrier = 0; carrier < active; carrier += 2) {
    int bin = ((carrier - (active - 1) / 2) % n + n) % n;
    spectrum[bin] = cplx(std::sqrt(2.0) * (1 - 2 * sequence[carrier / 2]), 0);
  }
  std::vector<cplx> time(n);
  for (int sample = 0; sample < n; sample++) {
    cplx sum(0, 0);
    for (int bin = 0; bin < n; bin++)
      sum += spectrum[bin] * std::polar(1.0, 2 * M_PI * static_cast<double>(bin) * sample / n);
    time[sample] = sum;
  }
  double largest = 0;
  for (const cplx &value : time)
    largest = std::max(largest, std::max(std::fabs(value.real()), std::fabs(value.imag())));
  std::vector<Sample> signs(kReferenceLength);
  for (int k = 0; k < kReferenceLength; k++) {
    const cplx &value = time[k % n];
    signs[k].re = (value.real() < 0 && std::fabs(value.real()) >= 1e-9 * largest) ? -1 : 1;
    signs[k].im = (value.imag() < 0 && std::fabs(value.imag()) >= 1e-9 * largest) ? -1 : 1;
  }
  return table[log2n] = signs;
}

}  // namespace

int log2_level(uint64_t value) {
  static const int kFraction[32] = {0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
                                    109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
                                    193, 200, 207, 213, 220, 226, 232, 238, 244, 250};
  int top = 63;
  while (top > 0 && !((value >> top) & 1)) top--;
  int mantissa = top >= 5 ? static_cast<int>((value >> (top - 5)) & 31)
                          : static_cast<int>((value << (5 - top)) & 31);
  return 256 * top + kFraction[mantissa];
}

XcorrResult RxFront::xcorr(uint32_t position, int log2n, int guard, bool bound, uint32_t first) {
  int n = 1 << log2n;
  int guard_samples = guard_len(n, guard);
  int window = cfg_.det.xcorr_window == 0 ? 1 : cfg_.det.xcorr_window;
  int d0 = guard_samples / 2 - window / 2;
  int log2len = 6;
  while ((1 << log2len) < window + 63) log2len++;
  int length = 1 << log2len;
  int lead = length - window - 63;
  uint32_t start = position + static_cast<uint32_t>(d0 - lead);

  // candidates that would start before the first buffered sample are left out
  int skip = 0;
  const int32_t before = static_cast<int32_t>(first - (position + static_cast<uint32_t>(d0)));
  if (bound && before > 0) skip = std::min(before, window - 1);

  int in_w = build_.in_w;
  int read_width = std::min(in_w + 1, 16);
  int64_t limit = int64_t{1} << (in_w + 3);
  int power_shift = std::max(0, in_w + 11 - 18);
  int energy_shift = 2 * power_shift + 1 - 6;
  const std::vector<Sample> &signs = reference(log2n);

  std::vector<int64_t> power(window, 0), energy(window, 0), sign_power(window, 0);
  bool specified = true;
  for (int ant = 0; ant < build_.num_ant; ant++) {
    std::vector<BurstBeat> beats = burst(start, length, ant, false);
    for (int b = lead + skip; b < length; b++) specified = specified && beats[b].present;
    int first_tag = beats[lead + skip].tag;

    // gain referred to the first beat a candidate takes
    std::vector<int64_t> re(length), im(length);
    for (int b = 0; b < length; b++) {
      int shift = 15 + RxFft::gain_shift(beats[b].tag) - RxFft::gain_shift(first_tag);
      int64_t mantissa = RxFft::gain_mantissa(beats[b].tag);
      int64_t parts[2] = {beats[b].re, beats[b].im};
      for (int64_t &part : parts) {
        uint64_t mask = (uint64_t{1} << read_width) - 1;
        uint64_t raw = static_cast<uint64_t>(part) & mask;
        part = (raw >> (read_width - 1)) ? static_cast<int64_t>(raw | ~mask) : static_cast<int64_t>(raw);
        int64_t value = (part * mantissa + (int64_t{1} << (shift - 1))) >> shift;
        part = std::min(std::max(value, -limit), limit - 1);
      }
      re[b] = parts[0];
      im[b] = parts[1];
    }

    // candidates and span energies
    for (int j = skip; j < window; j++) {
      int begin = lead + j;
      int64_t y_re = 0, y_im = 0, span = 0, z_re = 0, z_im = 0;
      for (int k = 0; k < kReferenceLength; k++) {
        int64_t xr = re[begin + k], xi = im[begin + k];
        y_re += signs[k].re * xr + signs[k].im * xi;
        y_im += signs[k].re * xi - signs[k].im * xr;
        span += (xr * xr + xi * xi) >> energy_shift;
        int64_t ur = xr < 0 ? -1 : 1, ui = xi < 0 ? -1 : 1;
        z_re += signs[k].re * ur + signs[k].im * ui;
        z_im += signs[k].re * ui - signs[k].im * ur;
      }
      sign_power[j] += z_re * z_re + z_im * z_im;
      int64_t pr = y_re >> power_shift, pi = y_im >> power_shift;
      power[j] += pr * pr + pi * pi;
      energy[j] += span >> 6;
    }
  }

  // each candidate scored by the larger of its linear and its sign ratio
  int sign_offset = 256 * (log2_level(256 * static_cast<uint64_t>(build_.num_ant)) / 256 - 2);
  std::vector<int> ratio(window);
  int peak = skip;
  for (int j = skip; j < window; j++) {
    int linear = (power[j] == 0 || energy[j] == 0)
                     ? -32768
                     : log2_level(static_cast<uint64_t>(power[j])) -
                           log2_level(static_cast<uint64_t>(energy[j]));
    int by_sign =
        sign_power[j] == 0 ? -32768 : log2_level(static_cast<uint64_t>(sign_power[j])) - sign_offset;
    ratio[j] = std::max(linear, by_sign);
    if (ratio[j] > ratio[peak]) peak = j;
  }

  // a path more than G/2 ahead of the peak needs twice the peak's margin over an uncorrelated input
  int threshold = cfg_.det.xcorr_threshold;
  int first_path = peak;
  for (int j = std::max(skip, peak - guard_samples); j < peak; j++) {
    bool near_peak = threshold == 0 || ratio[j] >= ratio[peak] + log2_level(threshold) - 2048;
    int floor = j >= peak - guard_samples / 2 ? kAcceptLevel : kEarlyPathLevel;
    if (near_peak && ratio[j] >= floor) {
      first_path = j;
      break;
    }
  }

  XcorrResult result;
  result.peak = ratio[peak];
  result.specified = specified;
  result.ok = ratio[peak] >= kAcceptLevel;
  result.offset = d0 + first_path;
  result.position = position + static_cast<uint32_t>(result.offset);
  return result;
}

}  // namespace lgn
