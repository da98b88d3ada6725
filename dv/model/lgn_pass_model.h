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

// one carrier of a non-final pass, with the pilot sequence bit at pilots;
// in.noise_var holds the pass's variance v'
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

// the estimate a non-final pass writes for the next one, carrier by carrier,
// the mean squared error at the interior pilots and the next pass's variance
struct Reestimate {
  std::vector<Estimate> estimates;
  unsigned error[2];
  unsigned noise_var_next[2];
};

// variance of the first pass from the descriptor's noise variance
unsigned first_pass_variance(unsigned noise_var);

// variance of a later pass from the error measured by the pass before
unsigned later_pass_variance(unsigned noise_var, unsigned error);

// the symbol's descriptor as the pass sees it
struct ReestPass {
  unsigned noise_var[2];
  int log2n;
  int pilot_phase;
};

Reestimate reestimate(const std::vector<ReestCarrier> &carriers, const ReestPass &pass);

}  // namespace lgn

#endif
