#include "lgn_waveform.h"

#include <cmath>
#include <stdexcept>

namespace lgn {

int num_active(int n) { return 3 * n / 4 + 1; }

int guard_len(int n, int guard) { return n >> (2 + guard); }

int bits_per_carrier(int constellation) { return 2 * (constellation + 1); }

bool is_pilot(int carrier, int symbol, int active) {
  if (carrier == 0 || carrier == active - 1) return true;
  return carrier % 12 == 3 * (symbol % 4);
}

Gf1024::Gf1024() : exp_(2046), log_(1024, -1) {
  int value = 1;
  for (int e = 0; e < 1023; e++) {
    exp_[e] = value;
    exp_[e + 1023] = value;
    log_[value] = e;
    value <<= 1;
    if (value & 0x400) value ^= 0x409;
  }
}

int Gf1024::mul(int a, int b) const {
  if (a == 0 || b == 0) return 0;
  return exp_[log_[a] + log_[b]];
}

int Gf1024::pow_alpha(int e) const {
  e %= 1023;
  if (e < 0) e += 1023;
  return exp_[e];
}

const Gf1024 &field() {
  static const Gf1024 instance;
  return instance;
}

// product of (x - alpha^e) over the cyclotomic coset of power
std::vector<uint8_t> minimal_polynomial(int power) {
  const Gf1024 &gf = field();
  std::vector<int> coset;
  int e = power % 1023;
  do {
    coset.push_back(e);
    e = (2 * e) % 1023;
  } while (e != power % 1023);

  std::vector<int> poly{1};
  for (int root_exp : coset) {
    int root = gf.pow_alpha(root_exp);
    std::vector<int> next(poly.size() + 1, 0);
    for (size_t i = 0; i < poly.size(); i++) {
      next[i + 1] ^= poly[i];
      next[i] ^= gf.mul(poly[i], root);
    }
    poly = next;
  }

  std::vector<uint8_t> result(poly.size());
  for (size_t i = 0; i < poly.size(); i++) {
    if (poly[i] > 1) throw std::runtime_error("minimal polynomial not binary");
    result[i] = static_cast<uint8_t>(poly[i]);
  }
  return result;
}

static std::vector<uint8_t> multiply_binary(const std::vector<uint8_t> &a,
                                            const std::vector<uint8_t> &b) {
  std::vector<uint8_t> out(a.size() + b.size() - 1, 0);
  for (size_t i = 0; i < a.size(); i++)
    if (a[i])
      for (size_t j = 0; j < b.size(); j++) out[i + j] ^= b[j];
  return out;
}

const std::vector<uint8_t> &bch_generator() {
  static const std::vector<uint8_t> generator = [] {
    std::vector<uint8_t> g{1};
    for (int power = 1; power <= 15; power += 2)
      g = multiply_binary(g, minimal_polynomial(power));
    if (g.size() != 81) throw std::runtime_error("generator degree is not 80");
    return g;
  }();
  return generator;
}

std::vector<uint8_t> bch_encode(const std::vector<uint8_t> &header) {
  const std::vector<uint8_t> &g = bch_generator();
  const int parity_bits = 80;
  std::vector<uint8_t> remainder(parity_bits, 0);

  // remainder[j] is the coefficient of x^j
  for (uint8_t bit : header) {
    uint8_t feedback = bit ^ remainder[parity_bits - 1];
    for (int j = parity_bits - 1; j > 0; j--)
      remainder[j] = remainder[j - 1] ^ (feedback & g[j]);
    remainder[0] = feedback & g[0];
  }

  std::vector<uint8_t> word(header);
  for (int j = parity_bits - 1; j >= 0; j--) word.push_back(remainder[j]);
  return word;
}

// word[i] is the coefficient of x^(n-1-i)
std::vector<int> bch_syndromes(const std::vector<uint8_t> &word) {
  const Gf1024 &gf = field();
  const int n = static_cast<int>(word.size());
  std::vector<int> syndromes(16, 0);
  for (int j = 1; j <= 16; j++) {
    int sum = 0;
    for (int i = 0; i < n; i++)
      if (word[i]) sum ^= gf.pow_alpha(j * (n - 1 - i));
    syndromes[j - 1] = sum;
  }
  return syndromes;
}

uint16_t crc16(const std::vector<uint8_t> &bits, int count) {
  uint16_t reg = 0xFFFF;
  for (int i = 0; i < count; i++) {
    int feedback = ((reg >> 15) & 1) ^ (bits[i] & 1);
    reg = static_cast<uint16_t>(reg << 1);
    if (feedback) reg ^= 0x1021;
  }
  return reg;
}

std::vector<uint8_t> preamble_sequence(int count) {
  std::vector<uint8_t> out(count);
  unsigned reg = 0x1FF;
  for (int i = 0; i < count; i++) {
    unsigned top = (reg >> 8) & 1;
    out[i] = static_cast<uint8_t>(top);
    reg = ((reg << 1) | (top ^ ((reg >> 3) & 1))) & 0x1FF;
  }
  return out;
}

std::vector<uint8_t> pilot_sequence(int count) {
  std::vector<uint8_t> out(count);
  unsigned reg = 0x7FF;
  for (int i = 0; i < count; i++) {
    unsigned top = (reg >> 10) & 1;
    out[i] = static_cast<uint8_t>(top);
    reg = ((reg << 1) | (top ^ ((reg >> 1) & 1))) & 0x7FF;
  }
  return out;
}

void fft(std::vector<cplx> &data, bool inverse) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  const double sign = inverse ? 1.0 : -1.0;
  for (size_t len = 2; len <= n; len <<= 1) {
    const double angle = sign * 2.0 * M_PI / static_cast<double>(len);
    for (size_t start = 0; start < n; start += len) {
      for (size_t k = 0; k < len / 2; k++) {
        cplx twiddle = std::polar(1.0, angle * static_cast<double>(k));
        cplx a = data[start + k];
        cplx b = data[start + k + len / 2] * twiddle;
        data[start + k] = a + b;
        data[start + k + len / 2] = a - b;
      }
    }
  }
}

static double axis_level(int constellation, unsigned axis_bits) {
  const int half = bits_per_carrier(constellation) / 2;
  unsigned sign_bit = (axis_bits >> (half - 1)) & 1;
  double magnitude = 1.0;
  if (constellation == CONST_16QAM) {
    unsigned g1 = axis_bits & 1;
    magnitude = g1 ? 1.0 : 3.0;
  } else if (constellation == CONST_64QAM) {
    unsigned g12 = axis_bits & 3;
    static const double levels[4] = {7.0, 5.0, 1.0, 3.0};
    magnitude = levels[g12];
  }
  return sign_bit ? -magnitude : magnitude;
}

// bits: b0 in bit 0; b0 is the first transmitted bit and the in-phase sign
cplx map_point(int constellation, unsigned bits) {
  const int m = bits_per_carrier(constellation);
  const int half = m / 2;
  unsigned in_phase = 0;
  unsigned quadrature = 0;
  for (int i = 0; i < half; i++) {
    in_phase = (in_phase << 1) | ((bits >> i) & 1);
    quadrature = (quadrature << 1) | ((bits >> (half + i)) & 1);
  }
  static const double scale[3] = {1.0 / std::sqrt(2.0), 1.0 / std::sqrt(10.0),
                                   1.0 / std::sqrt(42.0)};
  return cplx(axis_level(constellation, in_phase),
              axis_level(constellation, quadrature)) *
         scale[constellation];
}

std::vector<uint8_t> build_header(const HeaderFields &fields, bool long_header,
                                  const std::vector<uint8_t> &user) {
  const int k = long_header ? 168 : 96;
  std::vector<uint8_t> h(k, 0);
  auto put = [&](int first, int width, unsigned value) {
    for (int i = 0; i < width; i++)
      h[first + i] = static_cast<uint8_t>((value >> (width - 1 - i)) & 1);
  };
  put(0, 2, static_cast<unsigned>(fields.constellation));
  put(2, 8, static_cast<unsigned>(fields.num_data));
  put(10, 2, static_cast<unsigned>(fields.fft_code));
  put(12, 2, static_cast<unsigned>(fields.guard));
  put(14, 16, static_cast<unsigned>(fields.frame_count));
  for (int i = 30; i < k - 16; i++) h[i] = user[(i - 30) % user.size()] & 1;
  put(k - 16, 16, crc16(h, k - 16));
  return h;
}

}  // namespace lgn
