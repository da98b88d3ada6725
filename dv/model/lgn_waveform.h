#ifndef LGN_WAVEFORM_H
#define LGN_WAVEFORM_H

#include <complex>
#include <cstdint>
#include <vector>

namespace lgn {

using cplx = std::complex<double>;

enum { CONST_QPSK = 0, CONST_16QAM = 1, CONST_64QAM = 2 };
enum { GUARD_1_4 = 0, GUARD_1_8 = 1, GUARD_1_16 = 2 };

int num_active(int n);
int guard_len(int n, int guard);
int bits_per_carrier(int constellation);
bool is_pilot(int carrier, int symbol, int active);

// GF(2^10), alpha a root of x^10 + x^3 + 1
class Gf1024 {
public:
  Gf1024();
  int mul(int a, int b) const;
  int pow_alpha(int e) const;
  int log(int a) const { return log_[a]; }

private:
  std::vector<int> exp_;
  std::vector<int> log_;
};

const Gf1024 &field();

// binary generator polynomial, coefficient i at index i, degree 80
const std::vector<uint8_t> &bch_generator();
std::vector<uint8_t> minimal_polynomial(int power);
std::vector<uint8_t> bch_encode(const std::vector<uint8_t> &header);
std::vector<int> bch_syndromes(const std::vector<uint8_t> &word);
uint16_t crc16(const std::vector<uint8_t> &bits, int count);

std::vector<uint8_t> preamble_sequence(int count);
std::vector<uint8_t> pilot_sequence(int count);

void fft(std::vector<cplx> &data, bool inverse);

cplx map_point(int constellation, unsigned bits);

struct HeaderFields {
  int constellation;
  int num_data;
  int fft_code;
  int guard;
  int frame_count;
};

std::vector<uint8_t> build_header(const HeaderFields &fields, bool long_header,
                                  const std::vector<uint8_t> &user);

}  // namespace lgn

#endif
