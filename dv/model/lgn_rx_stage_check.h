#ifndef LGN_RX_STAGE_CHECK_H
#define LGN_RX_STAGE_CHECK_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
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

// results of the chained path (model FFT and model pilot estimator) for the
// units behind it, each hook called when the design reaches the same point
struct StageHooks {
  std::function<void(int slot, const FftBlock &block)> block;
  std::function<void(const FftDone &done)> done;
  std::function<void(const PilotReport &report)> report;
  std::function<void(int slot, int sym, const std::vector<ChestBeat> &stream)> stream;
};

// set once, before or after the comparison starts
void set_stage_hooks(const StageHooks &hooks);

// One report of the chained pilot estimator (model FFT on the front-end
// model's input where there is one). cycle is the model's report clock from
// the walk's read schedule, and the report is given when the design's report
// of the same symbol arrives, which a passing run has in that same clock.
// report.bad is the quality mark. equal tells whether the design's report had
// the same fields.
struct ChainedReport {
  long long cycle = -1;
  PilotReport report;
  bool equal = true;
};

// A window move request of the chained delay tracking, decided with the
// report of sym in report_cycle and given then. cycle is the clock in which
// the request is raised, six clocks later. A datapath clear in between drops
// it, which the listener must see at the ports.
struct ChainedWindowMove {
  long long report_cycle = -1;
  long long cycle = -1;
  int sym = 0;
  int slot = 0;
  bool later = false;
};

// One antenna block of the chained FFT, given in the clock of the design's
// last output beat of the same block. block.bin maps output position to
// natural bin.
struct ChainedBlock {
  long long cycle = -1;
  int slot = 0;
  int sym = 0;
  int kind = 0;
  FftBlock block;
};

// Listeners for other parts of the model, any number, called in the order
// they were added. A hardware reset or datapath clear drops nothing here,
// because each listener sees the resets at the ports itself.
int listen_reports(const std::function<void(const ChainedReport &)> &listener);
int listen_window_moves(const std::function<void(const ChainedWindowMove &)> &listener);
int listen_blocks(const std::function<void(const ChainedBlock &)> &listener);
void stop_listening(int handle);

// The FFT input of one antenna block as a front-end model made it, N samples
// from start, false when it has none. Called once per block at its first
// output beat, when the whole input window has entered the FFT. When it is
// set the chained path starts from it.
using FftSource =
    std::function<bool(int ant, uint32_t start, int length, std::vector<FftSample> &out)>;
void set_fft_source(const FftSource &source);

// The sequencer model's FFT jobs and slot descriptors, given in the clock in
// which the design accepts the job. From the first one on, the chained path
// takes its windows, descriptors and slot allocations from these, and the
// path on the design's input keeps the probes job and slot.
void chained_job(long long cycle, const FftJob &job);
void chained_descriptor(long long cycle, int slot, const SlotDescriptor &desc);

// A frame's cut as the sequencer model decides it, with the frame's bank and
// the symbol at which it is cut, for both pilot estimators.
void chained_cut(long long cycle, int bank, int sym);

// A level step found by the level step rule, for both pilot estimators.
void chained_level_step(long long cycle);

// mismatches of every comparison since the comparison started, and the first
long long stage_mismatches();
const std::string &stage_first_difference();

// The FFT and the pilot estimator of the model, each run on the design's own
// input from the stage probes and compared with the design's output there.
class StageCheck {
 public:
  StageCheck(int num_ant, int n_max, int in_w);

  void set_time_interp(int setting) { time_interp_ = setting; }
  void model_job(const FftJob &job);
  void model_descriptor(int slot, const SlotDescriptor &desc);
  void model_cut(int bank, int sym);
  void model_level_step();
  void set_levels(unsigned snr_low, unsigned phase_jump);
  void event(const lgn_stage::Event &event);

  // hardware reset, or the datapath clear seen at the input ready
  void reset(bool hardware);

  // slots as the chained path fills them, descriptors from the allocation writes
  const SymbolBuffer &buffer() const { return buffer_; }

  // one line per comparison, then the total of mismatches
  long long summary(FILE *file) const;

  // judges the comparisons still waiting for their symbol's report
  void settle();

  // the time interpolation chosen for the design's own stream requests
  const PilotEstimator::Seen &choices() const { return own_.estimator.seen(); }

  StageCount window_start;
  StageCount front_input;
  StageCount time_interp;
  StageCount compensation;
  StageCount block_exponent;
  StageCount fft;
  StageCount fft_done;
  StageCount report;
  StageCount report_clock;
  StageCount window;
  StageCount chained_window;
  StageCount stream;
  StageCount chained_report;
  StageCount chained_stream;
  StageCount symbols;

  // what the runs exercised
  long long saturated_jobs = 0;
  long long bad_reports = 0;
  long long jump_reports = 0;
  long long streams_without_interp = 0;

 private:
  struct InBlock {
    int slot = 0;
    int sym = 0;
    int kind = 0;
    int ant = 0;
    int exponent = 0;
    uint32_t start = 0;
    uint32_t chained_start = 0;
    int log2n = 0;
    bool half = false;
    bool chained_half = false;
    int ant_off = 0;
    int chained_ant_off = 0;
    bool raw = false;
    bool saturated = false;
    std::vector<FftSample> samples;
    std::vector<int> re;
    std::vector<int> im;
  };

  struct OutBlock {
    InBlock in;
    FftBlock expected;
    FftBlock chained;
    int position = 0;
    bool in_order = true;
  };

  // a symbol's report walk, from the clock its mark leaves the write pipeline
  struct Walk {
    long long mark = 0;
    int bank = 0;
    int phase = 0;
    int log2n = 0;
  };

  struct Chain {
    explicit Chain(int num_ant, int n_max) : estimator(num_ant, n_max) {}
    PilotEstimator estimator;
    std::map<std::pair<int, int>, std::vector<ChestBeat>> streams;
    struct Move {
      bool later;
      long long cycle;
    };
    std::deque<Move> moves;
  };

  void fft_in(const lgn_stage::Event &event);
  void fft_out(const lgn_stage::Event &event);
  void done(const lgn_stage::Event &event);
  void symbol(const lgn_stage::Event &event);
  void pilot(const lgn_stage::Event &event, Chain &chain, StageCount &count, StageCount &moves);
  void window_move(const lgn_stage::Event &event, Chain &chain, StageCount &count);
  void chest(const lgn_stage::Event &event, Chain &chain, StageCount &count);
  void request(const lgn_stage::Event &event);
  void report_time(const lgn_stage::Event &event);
  long long walk_end(const Walk &walk, long long start) const;
  FftJob job_of(int slot, int sym, int kind, bool chained) const;
  const SlotDescriptor &descriptor(int slot, bool chained) const;

  int num_ant_;
  bool armed_ = false;
  RxFft model_;
  SymbolBuffer buffer_;
  int time_interp_ = 1;
  std::array<SlotDescriptor, 4> desc_;
  std::array<bool, 4> desc_valid_{{false, false, false, false}};
  int pass_exponent_[4][2] = {};
  int pass_log2n_[4] = {};
  // the slot's data as the pass reads it, per antenna: re and im by bin
  std::vector<int> pass_data_[4][2][2];
  std::deque<InBlock> in_blocks_;
  std::unique_ptr<OutBlock> out_;
  std::deque<FftDone> done_expected_;
  std::deque<std::pair<int, int>> done_symbols_;

  // Comparisons of a data block wait for its symbol's report, because a
  // window at or past a cut may have been read after it was overwritten
  // and its values are then not specified.
  struct Waiting {
    StageCount *count;
    bool equal;
    std::string what;
  };
  std::map<std::pair<int, int>, std::vector<Waiting>> waiting_;
  void judge(StageCount &count, bool equal, const std::string &what, int slot, int sym, int kind);
  void release(int slot, int sym, bool drop);
  FftDone job_done_;
  Chain own_;
  Chain chained_;
  std::deque<FftJob> jobs_;
  bool model_jobs_ = false;
  std::deque<FftJob> model_job_queue_;
  std::array<SlotDescriptor, 4> model_desc_;
  std::array<bool, 4> model_desc_valid_{{false, false, false, false}};
  bool requests_seen_ = false;
  std::deque<Walk> walks_;
  std::set<long long> pilot_writes_[2];
  long long last_report_ = -1;
  long long report_cycle_ = -1;
};

}  // namespace lgn

#endif
