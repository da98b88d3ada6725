#include "lgn_pass_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "lgn_waveform.h"

namespace lgn {

namespace {

int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t(1) << -shift);
  return value >> shift;
}

int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return std::min(std::max(value, low), high);
}

int floor_div2(int value) { return value >= 0 ? value / 2 : -((-value + 1) / 2); }

// redundant sign bits of a 16-bit value, 15 for 0 and -1
int sign_bits16(int64_t value) {
  int count = 0;
  for (int bit = 14; bit >= 0; bit--) {
    if (((value >> bit) & 1) != ((value >> 15) & 1)) break;
    count++;
  }
  return count;
}

int floor_log2(int64_t value) {
  int result = -1;
  while (value > 0) {
    value >>= 1;
    result++;
  }
  return result;
}

int noise_table(int index) {
  int odd = index >> 6;
  int i = index & 63;
  double scale = (1.0 + (2.0 * i + 1.0) / 128.0) * (odd ? 2.0 : 1.0);
  return static_cast<int>(std::lround(32768.0 / std::sqrt(scale)));
}

int theta(int magnitude) {
  return std::min(255, static_cast<int>(std::lround(256.0 * std::tanh(magnitude / 4.0))));
}

int signed_theta(int q) { return q < 0 ? -theta(-q) : theta(q); }

struct DemapConstants {
  int cu;
  int cp;
  int ce;
  int cx;
  int lanes;
};

const DemapConstants &demap_constants(int constellation) {
  static const DemapConstants table[4] = {
      {5793, 32768, 1, 5793, 2},
      {12953, 52429, -2, 2591, 4},
      {26545, 49932, -4, 1264, 6},
      {4096, 32768, 2, 8192, 1},
  };
  return table[constellation];
}

// metrics of one axis: sign bit, first and second Gray bit
void axis_metrics(int constellation, int64_t u, int64_t p, int64_t out[3]) {
  const int64_t v = u < 0 ? -u : u;
  const int64_t t = p * v;
  auto mu = [&](int64_t k, int64_t n) { return k * t - n * p * 2048; };
  int64_t sign_metric;
  out[1] = 0;
  out[2] = 0;
  if (constellation == 1) {
    sign_metric = v <= 4096 ? mu(4, 0) : mu(8, 8);
    out[1] = mu(4, 8);
  } else if (constellation == 2) {
    if (v <= 4096)
      sign_metric = mu(4, 0);
    else if (v <= 8192)
      sign_metric = mu(8, 8);
    else if (v <= 12288)
      sign_metric = mu(12, 24);
    else
      sign_metric = mu(16, 48);
    if (v <= 4096)
      out[1] = mu(8, 24);
    else if (v <= 12288)
      out[1] = mu(4, 16);
    else
      out[1] = mu(8, 40);
    out[2] = v <= 8192 ? -mu(4, 8) : mu(4, 24);
  } else {
    sign_metric = mu(4, 0);
  }
  out[0] = u < 0 ? -sign_metric : sign_metric;
}

}  // namespace

PassResult pass_carrier(const PassCarrier &in) {
  PassResult r{};
  const int ants = in.num_ant;

  // noise scale and scaled values
  int64_t ys_re[2], ys_im[2], hs_re[2], hs_im[2];
  int g[2], f[2];
  bool empty[2] = {true, true};
  for (int a = 0; a < ants; a++) {
    unsigned variance = in.noise_var[a] & 0xFFFF;
    if (variance == 0) variance = 1;
    const int b = floor_log2(variance);
    const int mantissa = static_cast<int>(((int64_t(variance) << (15 - b)) >> 5) & 1023);
    const int scale = noise_table(64 * (b & 1) + mantissa / 16);
    ys_re[a] = floor_shift(int64_t(in.y_re[a]) * scale + 16384, 15);
    ys_im[a] = floor_shift(int64_t(in.y_im[a]) * scale + 16384, 15);
    hs_re[a] = floor_shift(int64_t(in.h_re[a]) * scale + 16384, 15);
    hs_im[a] = floor_shift(int64_t(in.h_im[a]) * scale + 16384, 15);

    // estimate normalized to 16 bits
    const int norm = std::min(sign_bits16(hs_re[a]), sign_bits16(hs_im[a]));
    empty[a] = hs_re[a] == 0 && hs_im[a] == 0;
    hs_re[a] *= int64_t(1) << norm;
    hs_im[a] *= int64_t(1) << norm;
    g[a] = -2 * (floor_div2(b) + 4 + norm);
    f[a] = g[a] + in.y_exp[a] - in.h_exp + norm;
  }
  int big_g = 0, big_f = 0;
  bool any = false;
  for (int a = 0; a < ants; a++) {
    if (empty[a]) continue;
    big_g = any ? std::max(big_g, g[a]) : g[a];
    big_f = any ? std::max(big_f, f[a]) : f[a];
    any = true;
  }

  // products, alignment and sum
  int64_t z_re = 0, z_im = 0, power = 0;
  for (int a = 0; a < ants; a++) {
    if (empty[a]) continue;
    int64_t p_re = hs_re[a] * ys_re[a] + hs_im[a] * ys_im[a];
    int64_t p_im = hs_re[a] * ys_im[a] - hs_im[a] * ys_re[a];
    int64_t q = hs_re[a] * hs_re[a] + hs_im[a] * hs_im[a];
    z_re += floor_shift(p_re, std::min(40, big_f - f[a]));
    z_im += floor_shift(p_im, std::min(40, big_f - f[a]));
    power += floor_shift(q, std::min(40, big_g - g[a]));
  }

  // normalization and floor
  if (power == 0) return r;
  const int log_p = floor_log2(power);
  const int k = log_p - 15;
  const int64_t m = floor_shift(power, k);
  if (log_p + big_g < -6) return r;
  r.m = static_cast<int>(m);
  r.rho_exp = k + big_g;
  r.reliable = true;
  r.csi = static_cast<int>(clamp64(8 * (log_p + big_g + 8) + ((m >> 12) & 7), 1, 255));

  // numerator, reciprocal and equalized symbol
  const int s = static_cast<int>(clamp64(big_f - big_g - k - 4, -40, 20));
  const int64_t w_re = clamp64(floor_shift(z_re, -s), -(1 << 17), (1 << 17) - 1);
  const int64_t w_im = clamp64(floor_shift(z_im, -s), -(1 << 17), (1 << 17) - 1);
  const int index = static_cast<int>((m >> 9) & 63);
  const int64_t seed = std::lround(65536.0 / (1.0 + (index + 0.5) / 64.0));
  const int64_t correction = floor_shift((int64_t(1) << 32) - m * seed, 16);
  const int64_t r1 = std::min<int64_t>(65535, floor_shift(seed * correction, 15));
  r.x_re = static_cast<int>(clamp64(floor_shift(w_re * r1 + 32768, 16), -32768, 32767));
  r.x_im = static_cast<int>(clamp64(floor_shift(w_im * r1 + 32768, 16), -32768, 32767));

  if (in.erase) {
    PassResult erased{};
    return erased;
  }

  // demapper
  const DemapConstants &c = demap_constants(in.constellation);
  const int64_t u_re = floor_shift(int64_t(r.x_re) * c.cu + 2048, 12);
  const int64_t u_im = floor_shift(int64_t(r.x_im) * c.cu + 2048, 12);
  const int64_t scale_p = floor_shift(m * c.cp, 16);
  const int scale_s = r.rho_exp + c.ce - 11;
  int64_t metrics_re[3], metrics_im[3];
  const int axis_constellation = in.constellation == PASS_BPSK ? 0 : in.constellation;
  axis_metrics(axis_constellation, u_re, scale_p, metrics_re);
  axis_metrics(axis_constellation, u_im, scale_p, metrics_im);

  int64_t lanes[6] = {0, 0, 0, 0, 0, 0};
  const int half = c.lanes == 1 ? 1 : c.lanes / 2;
  for (int i = 0; i < half; i++) {
    lanes[i] = metrics_re[i];
    if (c.lanes > 1) lanes[half + i] = metrics_im[i];
  }

  for (int lane = 0; lane < c.lanes; lane++) {
    int64_t value;
    if (scale_s >= 0) {
      value = lanes[lane] * (int64_t(1) << std::min(scale_s, 8));
    } else {
      int n = std::min(-scale_s, 40);
      value = floor_shift(lanes[lane] + (int64_t(1) << (n - 1)), n);
    }
    if (value > 31 || value < -31) r.saturated = true;
    r.llr[lane] = static_cast<int>(clamp64(value, -31, 31));
    if (lane == 0) r.soft = static_cast<int>(clamp64(value, -127, 127));
  }

  // expected symbol and reliability
  auto axis_expected = [&](const int *q) {
    int64_t magnitude = 256;
    if (in.constellation == 1) magnitude = 512 + signed_theta(q[1]);
    if (in.constellation == 2)
      magnitude = 1024 + floor_shift(int64_t(signed_theta(q[1])) * (512 + signed_theta(q[2])), 8);
    return static_cast<int>(floor_shift(int64_t(signed_theta(q[0])) * magnitude * c.cx, 16));
  };
  r.expected_re = axis_expected(&r.llr[0]);
  r.expected_im = in.constellation == PASS_BPSK ? 0 : axis_expected(&r.llr[half]);
  r.reliability = 255;
  for (int lane = 0; lane < c.lanes; lane++)
    r.reliability = std::min(r.reliability, theta(std::abs(r.llr[lane])));
  return r;
}

namespace {

int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t q = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) q--;
  return q;
}

// reciprocal of a mantissa in [2^15, 2^16), about 2^31 / m
int64_t reciprocal(int64_t m) {
  const int index = static_cast<int>((m >> 9) & 63);
  const int64_t seed = std::lround(65536.0 / (1.0 + (index + 0.5) / 64.0));
  const int64_t correction = floor_shift((int64_t(1) << 32) - m * seed, 16);
  return std::min<int64_t>(65535, floor_shift(seed * correction, 15));
}

// expected energy in Q.10 from the lane values of both axes
int64_t expected_energy(int constellation, const int *llr) {
  if (constellation == 1) {
    const int64_t f_i = 1280 + 4 * signed_theta(llr[1]);
    const int64_t f_q = 1280 + 4 * signed_theta(llr[3]);
    return floor_shift((f_i + f_q) * 26215, 16);
  }
  if (constellation == 2) {
    auto level = [](const int *lanes) {
      const int64_t t1 = signed_theta(lanes[1]);
      const int64_t t2 = signed_theta(lanes[2]);
      return 5376 + 16 * t1 + 4 * t2 + floor_div(t1 * t2, 32);
    };
    return floor_shift((level(&llr[0]) + level(&llr[3])) * 6242, 16);
  }
  return 1024;
}

struct Term {
  int64_t re[2];
  int64_t im[2];
  int64_t u_re[2];
  int64_t u_im[2];
  int64_t power;
  int64_t weight;
};

constexpr int PILOT_SOFT = 10923;

}  // namespace

unsigned first_pass_variance(unsigned noise_var) {
  return std::min<unsigned>(65535, noise_var + noise_var * 9 / 16);
}

unsigned later_pass_variance(unsigned noise_var, unsigned error) {
  const int64_t pilot_part = int64_t(noise_var) * 9 / 16;
  return static_cast<unsigned>(
      std::min<int64_t>(65535, noise_var + std::max<int64_t>(0, int64_t(error) - pilot_part)));
}

Reestimate reestimate(const std::vector<ReestCarrier> &carriers, const ReestPass &pass) {
  const int count = static_cast<int>(carriers.size());
  std::vector<Term> terms(count);
  for (int c = 0; c < count; c++) {
    PassCarrier in = carriers[c].in;
    int64_t xi_re, xi_im, energy;
    if (carriers[c].pilot) {
      xi_re = carriers[c].pilot_bit ? -PILOT_SOFT : PILOT_SOFT;
      xi_im = 0;
      energy = -1;
    } else {
      const PassResult r = pass_carrier(in);
      xi_re = r.expected_re;
      xi_im = r.expected_im;
      energy = expected_energy(in.constellation, r.llr);
    }

    // soft symbol's power, expected energy and prior weight
    const int64_t power = floor_shift(xi_re * xi_re + xi_im * xi_im, 16);
    if (energy < 0) energy = power;
    const int64_t prior = 1024 + std::max<int64_t>(0, energy - power);
    terms[c].power = power;
    terms[c].weight = prior + power;

    for (int a = 0; a < in.num_ant; a++) {
      const int64_t t_re = int64_t(in.y_re[a]) * xi_re + int64_t(in.y_im[a]) * xi_im;
      const int64_t t_im = int64_t(in.y_im[a]) * xi_re - int64_t(in.y_re[a]) * xi_im;
      const int shift = in.y_exp[a] - in.h_exp;
      int64_t u_re, u_im;
      if (shift >= 3) {
        u_re = t_re * (int64_t(1) << std::min(shift - 3, 16));
        u_im = t_im * (int64_t(1) << std::min(shift - 3, 16));
      } else {
        const int d = std::min(3 - shift, 40);
        u_re = floor_shift(t_re + (int64_t(1) << (d - 1)), d);
        u_im = floor_shift(t_im + (int64_t(1) << (d - 1)), d);
      }
      const int64_t limit = int64_t(1) << 29;
      u_re = clamp64(u_re, -limit, limit - 1);
      u_im = clamp64(u_im, -limit, limit - 1);
      terms[c].u_re[a] = u_re;
      terms[c].u_im[a] = u_im;
      terms[c].re[a] = u_re + prior * in.h_re[a];
      terms[c].im[a] = u_im + prior * in.h_im[a];
    }
  }

  // Window of the two neighbours, each turned by the window's phase step to
  // the carrier between them; the edge carriers take their own terms.
  Reestimate out{};
  out.estimates.resize(count);
  uint64_t error_sum[2] = {0, 0};
  uint64_t weight_square_sum = 0;
  for (int c = 0; c < count; c++) {
    const ReestCarrier &rc = carriers[c];
    const double turn = M_PI / (16.0 * (1 << std::min(rc.guard, 2)));
    const int64_t cosine = std::lround(32768.0 * std::cos(turn));
    const int64_t sine = std::lround(32768.0 * std::sin(turn));
    const bool edge = c == 0 || c == count - 1;
    const int64_t weight_sum = edge ? terms[c].weight : terms[c - 1].weight + terms[c + 1].weight;
    const int log_sum = floor_log2(weight_sum);
    const int64_t r1 = reciprocal(weight_sum << (15 - log_sum));
    const bool interior_pilot = rc.pilot && !edge;
    const int64_t neighbour_power =
        interior_pilot ? terms[c - 1].power + terms[c + 1].power : 0;
    if (interior_pilot) weight_square_sum += static_cast<uint64_t>(neighbour_power * neighbour_power);

    Estimate &e = out.estimates[c];
    e = Estimate{};
    e.h_exp = rc.in.h_exp;
    for (int a = 0; a < rc.in.num_ant; a++) {
      int64_t sum_re, sum_im;
      if (edge) {
        sum_re = terms[c].re[a];
        sum_im = terms[c].im[a];
      } else {
        const int64_t a_re = terms[c - 1].re[a] + terms[c + 1].re[a];
        const int64_t a_im = terms[c - 1].im[a] + terms[c + 1].im[a];
        const int64_t b_re = terms[c + 1].re[a] - terms[c - 1].re[a];
        const int64_t b_im = terms[c + 1].im[a] - terms[c - 1].im[a];
        sum_re = floor_shift(a_re * cosine - b_im * sine + 16384, 15);
        sum_im = floor_shift(a_im * cosine + b_re * sine + 16384, 15);
      }
      const int64_t round = int64_t(1) << (15 + log_sum);
      e.h_re[a] = static_cast<int>(clamp64(floor_shift(sum_re * r1 + round, 16 + log_sum), -32768, 32767));
      e.h_im[a] = static_cast<int>(clamp64(floor_shift(sum_im * r1 + round, 16 + log_sum), -32768, 32767));

      // the neighbours' virtual pilots alone against the pilot's own value
      if (interior_pilot) {
        const int64_t g_re = floor_shift(9 * terms[c].u_re[a] + 8192, 14);
        const int64_t g_im = floor_shift(9 * terms[c].u_im[a] + 8192, 14);
        const int64_t sum_re = terms[c - 1].u_re[a] + terms[c + 1].u_re[a];
        const int64_t sum_im = terms[c - 1].u_im[a] + terms[c + 1].u_im[a];
        const int64_t d_re = clamp64(floor_shift(sum_re - neighbour_power * g_re, 10), -32768, 32767);
        const int64_t d_im = clamp64(floor_shift(sum_im - neighbour_power * g_im, 10), -32768, 32767);
        error_sum[a] += static_cast<uint64_t>(d_re * d_re + d_im * d_im);
      }
    }
  }

  // weighted mean squared error per antenna, 2^12 S / R, and the next
  // pass's variance
  const int num_ant = count > 0 ? carriers[0].in.num_ant : 0;
  int64_t r1 = 0;
  int log_sum = 0;
  if (weight_square_sum > 0) {
    log_sum = floor_log2(static_cast<int64_t>(weight_square_sum));
    const int64_t mantissa = floor_shift(static_cast<int64_t>(weight_square_sum), log_sum - 15);
    r1 = reciprocal(mantissa);
  }
  for (int a = 0; a < num_ant; a++) {
    int64_t mean = 0;
    if (weight_square_sum > 0) {
      const unsigned __int128 product = static_cast<unsigned __int128>(error_sum[a]) * r1;
      mean = static_cast<int64_t>(std::min<unsigned __int128>(65535, product >> (log_sum + 4)));
    }
    out.error[a] = static_cast<unsigned>(mean);
    out.noise_var_next[a] = later_pass_variance(pass.noise_var[a] & 0xFFFF, out.error[a]);
  }
  return out;
}

}  // namespace lgn

namespace {

std::vector<lgn::ReestCarrier> &reest_carriers() {
  static std::vector<lgn::ReestCarrier> carriers;
  return carriers;
}

lgn::Reestimate &reest_results() {
  static lgn::Reestimate results;
  return results;
}

lgn::ReestPass &reest_pass() {
  static lgn::ReestPass pass{};
  return pass;
}

// noise variance field: sigma^2 = 256 v 2^(2 e_h) in the units of abs(Y)^2
unsigned encode_noise_var(double variance, int h_exp) {
  double field = variance / (256.0 * std::ldexp(1.0, 2 * h_exp));
  long value = std::lround(field);
  if (value < 1) value = 1;
  if (value > 65535) value = 65535;
  return static_cast<unsigned>(value);
}

}  // namespace

extern "C" {

// a non-final pass, given carrier by carrier in the units of the pass pipeline
void lgn_reest_begin() {
  reest_carriers().clear();
  reest_results() = lgn::Reestimate{};
}

// the descriptor's noise variances v, N and the pilot phase of the pass
void lgn_reest_pass(int noise_var0, int noise_var1, int log2n, int pilot_phase) {
  reest_pass().noise_var[0] = static_cast<unsigned>(noise_var0) & 0xFFFF;
  reest_pass().noise_var[1] = static_cast<unsigned>(noise_var1) & 0xFFFF;
  reest_pass().log2n = log2n;
  reest_pass().pilot_phase = pilot_phase & 3;
}

int lgn_pass_first_variance(int noise_var) {
  return static_cast<int>(lgn::first_pass_variance(static_cast<unsigned>(noise_var) & 0xFFFF));
}

// here noise_var is the pass's variance v', which the combiner uses
void lgn_reest_carrier(int num_ant, int constellation, int guard, int erase, int pilot,
                       int pilot_bit, int y_re0, int y_im0, int y_re1, int y_im1, int y_exp0, int y_exp1,
                       int h_re0, int h_im0, int h_re1, int h_im1, int h_exp, int noise_var0,
                       int noise_var1) {
  lgn::ReestCarrier c{};
  c.in.num_ant = num_ant;
  c.in.constellation = constellation;
  c.in.erase = erase != 0;
  c.in.y_re[0] = y_re0;
  c.in.y_im[0] = y_im0;
  c.in.y_re[1] = y_re1;
  c.in.y_im[1] = y_im1;
  c.in.y_exp[0] = y_exp0;
  c.in.y_exp[1] = y_exp1;
  c.in.h_re[0] = h_re0;
  c.in.h_im[0] = h_im0;
  c.in.h_re[1] = h_re1;
  c.in.h_im[1] = h_im1;
  c.in.h_exp = h_exp;
  c.in.noise_var[0] = static_cast<unsigned>(noise_var0);
  c.in.noise_var[1] = static_cast<unsigned>(noise_var1);
  c.pilot = pilot != 0;
  c.pilot_bit = pilot_bit != 0;
  c.guard = guard;
  reest_carriers().push_back(c);
}

void lgn_reest_run() { reest_results() = lgn::reestimate(reest_carriers(), reest_pass()); }

// part 0 is the real and 1 the imaginary component
int lgn_reest_result(int carrier, int ant, int part) {
  const lgn::Estimate &e = reest_results().estimates.at(carrier);
  return part ? e.h_im[ant] : e.h_re[ant];
}

// the mean squared error M of the pass and the next pass's variance v'
int lgn_reest_error(int ant) { return static_cast<int>(reest_results().error[ant & 1]); }

int lgn_reest_next_noise(int ant) {
  return static_cast<int>(reest_results().noise_var_next[ant & 1]);
}

// Runs the combiner and demapper model on flat channels with independent
// noise and checks it against the waveform's bits and the sum of branch SNRs.
int lgn_pass_model_selftest(int verbose) {
  std::mt19937_64 rng(5);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_int_distribution<unsigned> word(0, 63);
  int errors = 0;

  const double variances[2] = {0.01, 0.1};
  const double branch_sum_db = 10.0 * std::log10(1.0 / variances[0] + 1.0 / variances[1]);
  for (int constellation = 0; constellation < 3; constellation++) {
    const int bits_per = lgn::bits_per_carrier(constellation);
    double error_power = 0.0;
    int carriers = 20000;
    int bit_errors = 0;
    for (int n = 0; n < carriers; n++) {
      unsigned bits = word(rng) & ((1u << bits_per) - 1);
      lgn::cplx point = lgn::map_point(constellation, bits);
      lgn::PassCarrier in{};
      in.num_ant = 2;
      in.constellation = constellation;
      in.h_exp = -12;
      for (int a = 0; a < 2; a++) {
        double angle = 2.0 * M_PI * (a ? 0.31 : 0.77);
        lgn::cplx h = std::polar(1.0, angle);
        double sigma = std::sqrt(variances[a] / 2.0);
        lgn::cplx y = h * point + lgn::cplx(sigma * normal(rng), sigma * normal(rng));
        in.y_exp[a] = -12;
        in.y_re[a] = static_cast<int>(std::lround(y.real() * 4096.0));
        in.y_im[a] = static_cast<int>(std::lround(y.imag() * 4096.0));
        in.h_re[a] = static_cast<int>(std::lround(h.real() * 4096.0));
        in.h_im[a] = static_cast<int>(std::lround(h.imag() * 4096.0));
        in.noise_var[a] = encode_noise_var(variances[a], -12);
      }
      lgn::PassResult r = lgn::pass_carrier(in);
      lgn::cplx x(r.x_re / 2048.0, r.x_im / 2048.0);
      error_power += std::norm(x - point);
      if (constellation == 0) {
        for (int lane = 0; lane < bits_per; lane++)
          bit_errors += (r.llr[lane] < 0) != static_cast<int>((bits >> lane) & 1);
      }
    }
    double mer_db = 10.0 * std::log10(carriers / error_power);
    if (verbose)
      std::printf("pass model: constellation %d mer %.2f dB, sum of branch snrs %.2f dB\n",
                  constellation, mer_db, branch_sum_db);
    if (std::fabs(mer_db - branch_sum_db) > 0.5) errors++;
    if (bit_errors > 0) errors++;
  }

  // a clean point in each constellation gives the sent bits with full-scale llrs
  for (int constellation = 0; constellation < 3; constellation++) {
    const int bits_per = lgn::bits_per_carrier(constellation);
    for (unsigned bits = 0; bits < (1u << bits_per); bits++) {
      lgn::cplx point = lgn::map_point(constellation, bits);
      lgn::PassCarrier in{};
      in.num_ant = 1;
      in.constellation = constellation;
      in.h_exp = -12;
      in.y_exp[0] = -12;
      in.y_re[0] = static_cast<int>(std::lround(point.real() * 4096.0));
      in.y_im[0] = static_cast<int>(std::lround(point.imag() * 4096.0));
      in.h_re[0] = 4096;
      in.noise_var[0] = encode_noise_var(0.001, -12);
      lgn::PassResult r = lgn::pass_carrier(in);
      for (int lane = 0; lane < bits_per; lane++)
        if ((r.llr[lane] < 0) != static_cast<int>((bits >> lane) & 1) || r.llr[lane] == 0) errors++;
      for (int lane = bits_per; lane < 6; lane++)
        if (r.llr[lane] != 0) errors++;
      double expected_error = std::abs(lgn::cplx(r.expected_re / 8192.0, r.expected_im / 8192.0) - point);
      if (expected_error > 0.02) errors++;
    }
  }

  // an empty antenna with a small noise variance leaves the other one's precision
  for (int constellation = 0; constellation < 3; constellation++) {
    lgn::cplx point = lgn::map_point(constellation, 5);
    lgn::PassCarrier in{};
    in.num_ant = 2;
    in.constellation = constellation;
    in.h_exp = -12;
    in.y_exp[0] = in.y_exp[1] = -12;
    in.y_re[0] = static_cast<int>(std::lround(point.real() * 4096.0));
    in.y_im[0] = static_cast<int>(std::lround(point.imag() * 4096.0));
    in.h_re[0] = 4096;
    in.y_re[1] = 3;
    in.noise_var[0] = encode_noise_var(0.01, -12);
    in.noise_var[1] = 1;
    lgn::PassResult r = lgn::pass_carrier(in);
    if (std::abs(lgn::cplx(r.x_re / 2048.0, r.x_im / 2048.0) - point) > 0.01) errors++;
  }

  // a deep fade on the only antenna is unreliable
  lgn::PassCarrier fade{};
  fade.num_ant = 1;
  fade.h_exp = -12;
  fade.y_exp[0] = -12;
  fade.y_re[0] = 100;
  fade.h_re[0] = 8;
  fade.noise_var[0] = encode_noise_var(0.01, -12);
  lgn::PassResult faded = lgn::pass_carrier(fade);
  if (faded.reliable || faded.csi != 0 || faded.llr[0] != 0) errors++;

  return errors;
}

}  // extern "C"
