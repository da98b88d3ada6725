#ifndef LGN_RX_FRONT_STAGE_H
#define LGN_RX_FRONT_STAGE_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "lgn_rx_front.h"
#include "lgn_stage_sink.h"

namespace lgn {

// one antenna's FFT input window as the model derotates it, raw 16-bit parts
// and gain tags, before the FFT's gain compensation
struct FrontBlock {
  int slot = 0;
  int sym = 0;
  int kind = 0;
  int ant = 0;
  int log2n = 0;
  uint32_t start = 0;
  std::vector<BurstBeat> beats;
};

// Called with every FFT input window a few clocks after its first sample has
// entered the FFT, when the model's NCO has taken every change before it.
void set_front_block_hook(std::function<void(const FrontBlock &)> hook);

struct FrontStageCount {
  long long compared = 0;
  long long mismatches = 0;
  int reported = 0;

  void check(bool equal, const char *stage, int64_t cycle, const std::string &text);
};

// the first difference of any front end comparison in the run
std::string &front_first_difference();

// The front end's stages compared with the stage probes, each stage run on
// the design's own decisions of the stage before it where the model does not
// yet make them itself.
class FrontStageCheck {
 public:
  FrontStageCheck(RxFront &front, int num_ant);

  // hardware reset, or a datapath clear in the given clock, whose events are
  // dropped with the model's state and whose later events are kept
  void reset(bool hardware, int64_t cycle);
  void event(const lgn_stage::Event &event);
  void run_until(int64_t cycle);
  void finish(int64_t cycle);

  // the detection at the queue's output is injected by the test
  void set_forced_detection(bool forced) { forced_ = forced; }

  // a preamble block of the model's FFT, bins by output position
  void chained_preamble(int slot, int ant, const std::vector<int> &bin, const std::vector<int> &re,
                        const std::vector<int> &im);

  // a pilot report of the model, in the clock of the design's report of the same symbol
  void chained_report(int64_t cycle, int cpe, bool bad);

  // the model's results for the sequencer model
  bool integer_result(int slot, int log2n, IntCfoResult &result) const;
  bool xcorr_result(XcorrResult &result) const;

  // a preamble job of the sequencer model, in the clock the design accepts it
  void preamble_job(int64_t cycle, int log2n, int guard);
  void print() const;
  long long mismatches() const;
  long long compared() const;

  FrontStageCount pairs;
  FrontStageCount metrics;
  FrontStageCount plateaus;
  FrontStageCount detections;
  FrontStageCount taken;
  FrontStageCount int_cfo;
  FrontStageCount xcorr;
  FrontStageCount frequency;
  FrontStageCount nco;
  FrontStageCount rotator;
  FrontStageCount derotated;
  // burst reads of pairs already overwritten, whose values the specification leaves open
  long long overwritten_reads = 0;
  long long unspecified_xcorrs = 0;

 private:
  struct Report {
    int cpe = 0;
    bool bad = false;
  };

  void handle(const lgn_stage::Event &event);
  void take_detection(const lgn_stage::Event &event);
  void report(int64_t cycle, int16_t cpe, bool bad);
  void freq_event(const lgn_stage::Event &event);
  void expire_changes(int64_t cycle);

  RxFront &front_;
  int num_ant_;
  bool armed_ = false;
  std::deque<lgn_stage::Event> queue_;
  int64_t pair_delay_ = 0;
  int64_t detect_delay_ = 0;
  size_t detections_seen_ = 0;
  size_t plateaus_seen_ = 0;
  bool forced_ = false;
  bool taken_valid_ = false;
  Detection taken_;
  std::map<int, std::vector<std::vector<Sample>>> preamble_bins_;
  std::deque<std::pair<int64_t, Report>> reports_;
  struct Job {
    int64_t cycle = 0;
    int log2n = 8;
    int guard = 2;
  };
  std::deque<Job> jobs_;
  uint32_t candidate_start_ = 0;
  int candidate_log2n_ = 8;
  int candidate_guard_ = 2;
  void preamble_jobs_until(int64_t cycle);
  bool xcorr_pending_ = false;
  uint32_t xcorr_request_ = 0;
  XcorrResult xcorr_model_;
  std::map<std::pair<int, uint32_t>, std::pair<uint32_t, int32_t>> burst_law_;
  bool block_law_valid_[2] = {false, false};
  uint32_t block_start_[2] = {0, 0};
  std::pair<uint32_t, int32_t> block_law_[2];
  int block_tag_[2] = {0, 0};
  std::map<int, int> job_log2n_;
  std::map<int, bool> job_half_;
  std::map<int, int> job_ant_off_;
};

}  // namespace lgn

#endif
