#ifndef LGN_RX_STAGE_CHECK_H
#define LGN_RX_STAGE_CHECK_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "lgn_rx_chest.h"
#include "lgn_rx_fft.h"
#include "lgn_stage_sink.h"

namespace lgn {

struct StageCount {
  long long compared = 0;
  long long mismatches = 0;
  std::string first;

  void check(bool equal, const std::string &what);
};

// The FFT and the pilot estimator of the model, each run on the design's own
// input from the stage probes and compared with the design's output there.
class StageCheck {
 public:
  StageCheck(int num_ant, int n_max, int in_w);

  void set_time_interp(bool on) { time_interp_ = on; }
  void set_levels(unsigned snr_low, unsigned phase_jump);
  void event(const lgn_stage::Event &event);

  // hardware reset, or the datapath clear seen at the input ready
  void reset(bool hardware);

  // one line per comparison, then the total of mismatches
  long long summary(FILE *file) const;

  StageCount compensation;
  StageCount fft;
  StageCount fft_done;
  StageCount report;
  StageCount window;
  StageCount stream;
  StageCount chained_report;
  StageCount chained_stream;

 private:
  struct InBlock {
    int slot = 0;
    int sym = 0;
    int kind = 0;
    int ant = 0;
    int exponent = 0;
    bool raw = false;
    bool saturated = false;
    std::vector<FftSample> samples;
    std::vector<int> re;
    std::vector<int> im;
  };

  struct OutBlock {
    InBlock in;
    FftBlock expected;
    int position = 0;
  };

  struct Chain {
    explicit Chain(int num_ant, int n_max) : estimator(num_ant, n_max) {}
    PilotEstimator estimator;
    std::deque<PilotReport> reports;
    std::deque<WindowMove> moves;
    std::map<std::pair<int, int>, std::vector<ChestBeat>> streams;
  };

  void fft_in(const lgn_stage::Event &event);
  void fft_out(const lgn_stage::Event &event);
  void done(const lgn_stage::Event &event);
  void pilot(const lgn_stage::Event &event, Chain &chain, StageCount &count,
             StageCount *moves);
  void chest(const lgn_stage::Event &event, Chain &chain, StageCount &count);
  void drain(Chain &chain);
  FftJob job_of(int slot, int sym, int kind) const;

  int num_ant_;
  int n_max_;
  RxFft model_;
  bool time_interp_ = true;
  std::array<SlotDescriptor, 4> desc_;
  std::array<bool, 4> desc_valid_{{false, false, false, false}};
  std::deque<InBlock> in_blocks_;
  std::unique_ptr<OutBlock> out_;
  std::deque<FftDone> done_expected_;
  FftDone job_done_;
  Chain own_;
  Chain chained_;
  std::deque<bool> window_expected_;
};

}  // namespace lgn

#endif
