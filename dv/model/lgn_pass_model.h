#ifndef LGN_PASS_MODEL_H
#define LGN_PASS_MODEL_H

#include <cstdint>
#include <vector>

namespace lgn {

enum { PASS_BPSK = 3 };

// one carrier into the combiner, in the units of the symbol buffer and the
// channel estimate
struct PassCarrier {
  int num_ant;
  int constellation;  // 0 QPSK, 1 16QAM, 2 64QAM, 3 BPSK
  bool erase;
  int y_re[2];
  int y_im[2];
  int y_exp[2];
  int h_re[2];
  int h_im[2];
  int h_exp;
  unsigned noise_var[2];
};

struct PassResult {
  bool reliable;
  int x_re;
  int x_im;
  int m;
  int rho_exp;
  int csi;
  int llr[6];
  bool saturated;
  int soft;
  int expected_re;
  int expected_im;
  int reliability;
};

PassResult pass_carrier(const PassCarrier &in);

// one carrier of a non-final pass, with the pilot sequence bit at pilots
struct ReestCarrier {
  PassCarrier in;
  bool pilot;
  bool pilot_bit;
  int guard;  // 0 for 1/4, 1 for 1/8, 2 for 1/16
};

struct Estimate {
  int h_re[2];
  int h_im[2];
  int h_exp;
};

// the estimate a non-final pass writes for the next one, carrier by carrier
std::vector<Estimate> reestimate(const std::vector<ReestCarrier> &carriers);

}  // namespace lgn

#endif
