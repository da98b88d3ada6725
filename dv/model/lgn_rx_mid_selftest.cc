#include <cmath>
#include <cstdio>
#include <random>

#include "lgn_rx_chest.h"
#include "lgn_rx_fft.h"
#include "lgn_waveform.h"

namespace {

using namespace lgn;

const double kPi = 3.14159265358979323846;

// noise blocks against a double-precision transform of the antenna-referred samples
int fft_selftest(int n_max, int in_w, std::mt19937 &rng) {
  int errors = 0;
  RxFft model(1, n_max, in_w);
  std::normal_distribution<double> gauss(0.0, std::ldexp(1.0, in_w - 1) / 8.0);
  const double limit = std::ldexp(1.0, in_w - 1);
  for (int log2n = 4; (1 << log2n) <= n_max; log2n++) {
    const int n = 1 << log2n;
    for (int stepped = 0; stepped < 2; stepped++) {
      double signal = 0.0;
      double noise = 0.0;
      for (int trial = 0; trial < 4; trial++) {
        std::vector<FftSample> in(n);
        std::vector<cplx> exact(n);
        const int base = 10 + trial * 10;
        for (int k = 0; k < n; k++) {
          in[k].re = static_cast<int>(std::fmax(-limit, std::fmin(limit - 1, std::lround(gauss(rng)))));
          in[k].im = static_cast<int>(std::fmax(-limit, std::fmin(limit - 1, std::lround(gauss(rng)))));
          in[k].tag = stepped && k >= n / 3 ? base + 6 : base;
          const double gain = std::pow(10.0, -in[k].tag / 20.0);
          exact[k] = cplx(in[k].re * gain, in[k].im * gain);
        }
        fft(exact, false);
        const FftBlock out = model.block(0, log2n, in);
        const double scale = std::ldexp(1.0, out.exponent);
        for (int t = 0; t < n; t++) {
          const cplx got(out.re[t] * scale, out.im[t] * scale);
          signal += std::norm(exact[out.bin[t]]);
          noise += std::norm(got - exact[out.bin[t]]);
        }
      }
      const double sqnr = 10.0 * std::log10(signal / noise);
      const double floor = stepped ? 45.0 : 50.0;
      printf("model self-test fft: N=%d %s SQNR %.1f dB\n", n,
             stepped ? "tag step" : "constant tag", sqnr);
      if (!(sqnr >= floor)) {
        printf("ERROR model self-test fft: SQNR below %.0f dB\n", floor);
        errors++;
      }
    }
  }
  return errors;
}

// a flat channel with a common phase advance per symbol, fed as FFT blocks
int chest_selftest(int num_ant, int n_max, std::mt19937 &rng) {
  int errors = 0;
  int log2n = 0;
  while ((2 << log2n) <= n_max && log2n < 8) log2n++;
  const int n = 1 << log2n;
  const int half = 3 * n / 8;
  const int active = 2 * half + 1;
  const int guard = 2;
  const int back = n >> (5 + guard);
  const double amplitude = 3000.0;
  const double advance = 0.02;
  const int num_data = 12;
  const cplx channel[2] = {cplx(0.8, 0.3), cplx(-0.2, 0.6)};
  const std::vector<uint8_t> pilots = pilot_sequence(1024);
  const std::vector<uint8_t> preamble = preamble_sequence(512);
  std::normal_distribution<double> noise(0.0, 5.0);
  PilotEstimator estimator(num_ant, n_max);
  double worst = 0.0;
  int reports = 0;

  for (int s = -1; s <= num_data; s++) {
    FftJob job;
    job.kind = s < 0 ? KIND_PREAMBLE : (s == 0 ? KIND_SIGNALING : KIND_DATA);
    job.sym = s < 0 ? 1 : s;
    job.slot = job.sym % 4;
    job.ctx.log2n = log2n;
    job.ctx.guard = guard;
    job.ctx.num_data = num_data;
    job.ctx.parity = true;

    // the seed block is the preamble transform that follows both results
    if (s < 0) {
      estimator.int_cfo(true, 0);
      estimator.xcorr(true, 0);
    }
    for (int a = 0; a < num_ant; a++) {
      FftBlock block;
      block.ant = a;
      block.log2n = log2n;
      for (int t = 0; t < n; t++) {
        const int bin = RxFft::bit_reverse(t, log2n);
        const int k = bin >= n / 2 ? bin - n : bin;
        const int c = k + half;
        cplx x = 0.0;
        if (c >= 0 && c < active) {
          if (s < 0) {
            if (c % 2 == 0) x = std::sqrt(2.0) * (preamble[c / 2] ? -1.0 : 1.0);
          } else if (c == 0 || c == active - 1 || c % 12 == 3 * (s % 4)) {
            x = 4.0 / 3.0 * (pilots[c] ? -1.0 : 1.0);
          } else {
            x = cplx(rng() & 1 ? 0.7071 : -0.7071, rng() & 1 ? 0.7071 : -0.7071);
          }
        }
        const double phase = (s < 0 ? -advance : advance * s) - 2.0 * kPi * k * back / n;
        const cplx y = channel[a] * x * std::polar(amplitude, phase) + cplx(noise(rng), noise(rng));
        block.re.push_back(static_cast<int>(std::lround(y.real())));
        block.im.push_back(static_cast<int>(std::lround(y.imag())));
        block.bin.push_back(bin);
      }
      estimator.fft_block(job, block);
    }

    PilotReport report;
    while (estimator.report(report)) {
      reports++;
      const double expected = advance * 32768.0 / kPi;
      if (report.bad || std::fabs(report.cpe - expected) > 8.0 || report.snr < 40 * 256) {
        printf("ERROR model self-test pilot estimator: symbol %d bad %d cpe %d (expected %.0f) "
               "snr %u\n",
               report.sym, report.bad, report.cpe, expected, report.snr);
        errors++;
      }
    }

    // streams follow three symbols behind, once their interpolation pilots are in
    if (s < 3) continue;
    const int sym = s - 3;
    SlotDescriptor desc;
    desc.kind = sym == 0 ? KIND_SIGNALING : KIND_DATA;
    desc.sym = sym;
    desc.pilot_phase = sym % 4;
    desc.ctx = job.ctx;
    const std::vector<ChestBeat> stream = estimator.stream(sym, desc, true);
    for (int c = 0; c < active; c++) {
      for (int a = 0; a < num_ant; a++) {
        const double phase = advance * sym + 2.0 * kPi * (c - half) * (0 - back) / n;
        const cplx expected = channel[a] * std::polar(amplitude, phase);
        const cplx got(stream[c].h[a].re, stream[c].h[a].im);
        worst = std::fmax(worst, std::abs(got - expected) / amplitude);
      }
    }
  }
  printf("model self-test pilot estimator: N=%d, %d reports, largest estimate error %.2f%%\n", n,
         reports, 100.0 * worst);
  if (reports != num_data + 1 || !(worst < 0.02)) {
    printf("ERROR model self-test pilot estimator: %d reports, error %.2f%% above 2%%\n", reports,
           100.0 * worst);
    errors++;
  }
  return errors;
}

}  // namespace

extern "C" int lgn_rx_mid_selftest(int num_ant, int n_max, int in_w) {
  std::mt19937 rng(7);
  int errors = fft_selftest(n_max, in_w, rng);
  if (n_max >= 64) errors += chest_selftest(num_ant, n_max, rng);
  fflush(stdout);
  return errors;
}
