#include <cstdio>
#include <cstdlib>
#include <vector>

#include "lgn_pass_model.h"
#include "lgn_waveform.h"

using namespace lgn;

// Every pass of every data symbol of a pass dump, as the receiver model runs
// them, with the estimate each pass uses and its combiner result per carrier.
int main(int argc, char **argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: lgn_pass_replay DUMP [ITERATIONS]\n");
    return 2;
  }
  FILE *in = std::fopen(argv[1], "r");
  if (in == nullptr) {
    std::fprintf(stderr, "cannot open %s\n", argv[1]);
    return 2;
  }
  const int iterations = argc > 2 ? std::atoi(argv[2]) : 3;
  char line[512];
  while (std::fgets(line, sizeof line, in)) {
    int frame, sym, kind, log2n, guard, constellation, erase, passes, e0, e1, shift, ants;
    unsigned v0, v1;
    if (std::sscanf(line,
                    "symbol %d %d kind %d log2n %d guard %d constellation %d erase %d passes %d "
                    "noise %u %u exponent %d %d shift %d antennas %d",
                    &frame, &sym, &kind, &log2n, &guard, &constellation, &erase, &passes, &v0, &v1,
                    &e0, &e1, &shift, &ants) != 14)
      continue;
    const int n = 1 << log2n;
    const int k = 3 * n / 4 + 1;
    std::vector<PassCarrier> carriers(k);
    for (int c = 0; c < k; c++) {
      if (!std::fgets(line, sizeof line, in)) return 1;
      PassCarrier &p = carriers[c];
      p = PassCarrier{};
      std::sscanf(line, "%d %d %d %d %d %d %d %d %d", &p.y_re[0], &p.y_im[0], &p.y_re[1],
                  &p.y_im[1], &p.h_re[0], &p.h_im[0], &p.h_re[1], &p.h_im[1], &p.h_exp);
      p.num_ant = ants;
      p.constellation = constellation;
      p.y_exp[0] = e0;
      p.y_exp[1] = e1;
    }
    if (kind != 2 || erase) continue;

    const std::vector<uint8_t> w = pilot_sequence(k);
    unsigned variance[2] = {first_pass_variance(v0), first_pass_variance(v1)};
    std::printf("symbol %d %d log2n %d noise %u %u\n", frame, sym, log2n, v0, v1);
    for (int pass = 0; pass <= iterations; pass++) {
      std::printf("pass %d variance %u %u\n", pass, variance[0], variance[1]);
      for (int c = 0; c < k; c++) {
        PassCarrier p = carriers[c];
        p.noise_var[0] = variance[0];
        p.noise_var[1] = variance[1];
        const PassResult r = pass_carrier(p);
        std::printf("%d %d %d %d %d %d %d %d %d %d %d %d\n", r.reliable, r.x_re, r.x_im, r.m,
                    r.rho_exp, r.expected_re, r.expected_im, p.h_re[0], p.h_im[0], p.h_re[1],
                    p.h_im[1], p.h_exp);
      }
      if (pass == iterations) break;

      // the estimate and variance of the next pass
      std::vector<ReestCarrier> reest(k);
      for (int c = 0; c < k; c++) {
        reest[c].in = carriers[c];
        reest[c].in.noise_var[0] = variance[0];
        reest[c].in.noise_var[1] = variance[1];
        reest[c].pilot = c == 0 || c == k - 1 || c % 12 == 3 * (sym % 4);
        reest[c].pilot_bit = w[c] != 0;
        reest[c].guard = guard;
      }
      ReestPass descriptor{};
      descriptor.log2n = log2n;
      descriptor.pilot_phase = sym % 4;
      descriptor.noise_var[0] = v0;
      descriptor.noise_var[1] = v1;
      const Reestimate next = reestimate(reest, descriptor);
      for (int c = 0; c < k; c++)
        for (int a = 0; a < 2; a++) {
          carriers[c].h_re[a] = next.estimates[c].h_re[a];
          carriers[c].h_im[a] = next.estimates[c].h_im[a];
        }
      std::printf("error %u %u\n", next.error[0], next.error[1]);
      variance[0] = next.noise_var_next[0];
      variance[1] = next.noise_var_next[1];
    }
  }
  return 0;
}
