#ifndef LGN_RX_SEQ_H
#define LGN_RX_SEQ_H

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "lgn_rx_control.h"
#include "lgn_rx_fft.h"

namespace lgn {

// one pass request as the sequencer issues it
struct SeqPass {
  int slot = 0;
  int pass = 0;
  bool final_pass = false;
  bool erase = false;
  int kind = KIND_DATA;
  int sym = 0;
  bool frame_start = false;
  bool frame_end = false;
  int log2n = 0;
  int constellation = 0;
  int iterations = 0;
};

// one estimate request, pass 0 of a signaling or data symbol
struct SeqEstimate {
  int slot = 0;
  int sym = 0;
  int num_data = 0;
  int shift = 0;
  bool time_interp = true;
};

// what the sequencer tells the AGC for one clock
struct SeqAgcGate {
  bool freeze = false;
  bool step_enable = true;
};

struct SeqCount {
  long long compared = 0;
  long long mismatches = 0;
  std::string first;

  void check(bool equal, long long cycle, const std::string &what);
};

// The sequencer of the receiver: configuration in use, detection queue,
// acquisition, frame timeline, slots, pass queue, closing requests, AGC gate
// and the counters and events it causes. Inputs come in clock order; the
// design's own choice of clock is taken where the specification leaves it to
// timing (which clock a job, a pass or a request is accepted in), and every
// value of that decision is compared with the model's.
class RxSequencer {
 public:
  void build(int num_ant, int n_max);
  void hardware_reset(long long cycle);
  void set_lock(LockInputs *inputs, const LockView *view);

  // register port, a write acting in its first access clock
  void register_write(long long cycle, int address, uint32_t data, int strobe);

  // front end
  void pair(long long cycle, uint32_t sidx);
  void detection(long long cycle, uint32_t position, int frac_cfo);
  void integer_result(long long cycle, bool ok);
  void xcorr_result(long long cycle, bool ok, uint32_t position);
  void skew_error(long long cycle);
  void overrun(long long cycle);
  void clear(long long cycle);

  // back end
  void fft_done(long long cycle, int slot);
  void pilot_report(long long cycle, int slot, int sym, bool bad);
  void window_move(long long cycle, bool later);
  void header_result(long long cycle, bool good, int constellation, int num_data);
  void pass_done(long long cycle, int slot);
  void output_symbol(long long cycle, int sym);
  void close_done(long long cycle);

  // the design's decisions, each compared with the model's next one
  void detection_taken(long long cycle, uint32_t position, int frac_cfo);
  void job_accepted(long long cycle, const FftJob &job);
  void descriptor_written(long long cycle, int slot, const SlotDescriptor &desc);
  void pass_accepted(long long cycle, const SeqPass &pass);
  void estimate_requested(long long cycle, const SeqEstimate &request);

  // the model's own results, for the parts of the chain behind it
  std::function<void(long long cycle, const FftJob &job)> on_job;
  std::function<void(long long cycle, int slot, const SlotDescriptor &desc)> on_descriptor;
  std::function<void(long long cycle, const SeqPass &pass)> on_pass;
  std::function<void(long long cycle, const SeqEstimate &request)> on_estimate;
  std::function<void(long long cycle, int end_status)> on_close;

  // configuration in use and the search size the detector runs at
  int search_log2n() const { return search_log2n_; }
  int search_guard() const { return search_guard_; }
  bool detector_enabled() const;

  // AGC gate of a clock, for the front end model: the sample pair presented
  // in that clock, or none
  SeqAgcGate agc_gate(long long cycle, bool pair_valid, uint32_t sidx) const;

  // end of the run: predicted decisions left over count as mismatches
  void finish();
  long long mismatches() const;
  void summary(FILE *file) const;

  SeqCount detections;
  SeqCount jobs;
  SeqCount descriptors;
  SeqCount passes;
  SeqCount estimates;
  SeqCount closes;

 private:
  enum State {
    IDLE,
    CAPTURE,
    PREAMBLE_JOB,
    INTEGER_SEARCH,
    CROSS_CORRELATION,
    SIGNALING_JOB,
    DATA_JOBS,
    FLUSH
  };

  struct Queued {
    uint32_t position = 0;
    int frac_cfo = 0;
    long long cycle = 0;
  };

  struct Slot {
    bool busy = false;
    bool fft_done = false;
    bool reported = false;
    bool final_issued = false;
    bool cut = false;
    SlotDescriptor desc;
  };

  struct Symbol {
    int slot = 0;
    int sym = 0;
    int kind = KIND_DATA;
    int passes_issued = 0;
    int iterations = -1;
    long long frame = 0;
  };

  struct Frame {
    long long index = -1;
    FrameContext ctx;
    uint32_t refined = 0;
    uint32_t coarse = 0;
    int shift = 0;
    int next_sym = 0;
    int last_transformed = 0;
    bool header_known = false;
    bool header_good = false;
    bool cut = false;
    int end_status = 0;
    bool timeline_done = false;
    uint32_t end_by_count = 0;
  };

  bool stale(const Queued &detection) const;
  void drop_stale(long long cycle);
  void take_candidate(long long cycle);
  bool window_due(uint32_t start, int length) const;
  uint32_t useful_start(int sym) const;
  FftJob next_job() const;
  int lowest_free() const;
  void issue_job(long long cycle, const FftJob &job);
  void end_timeline(long long cycle);
  void cut_frame(long long cycle, int sym, int end_status);
  void try_close(long long cycle);
  SeqPass next_pass(const Symbol &symbol) const;
  void free_slot(int slot);

  int num_ant_ = 2;
  int n_max_ = 1024;
  uint32_t depth_ = 4096;
  LockInputs *lock_inputs_ = nullptr;
  const LockView *lock_view_ = nullptr;

  uint32_t frame_register_ = 0x1328;
  bool enable_ = true;
  bool cfg_error_ = false;
  int search_log2n_ = 8;
  int search_guard_ = 2;
  int iterations_ = 3;
  bool time_interp_ = true;

  State state_ = IDLE;
  std::deque<Queued> queue_;
  Queued candidate_;
  Frame frame_;
  Frame last_frame_;
  bool parity_ = false;
  bool last_good_end_valid_ = false;
  uint32_t last_good_end_ = 0;
  bool last_mark_bad_ = false;
  uint32_t write_index_ = 0;
  bool pairs_seen_ = false;
  int window_request_ = 0;

  Slot slots_[4];
  std::deque<Symbol> pass_queue_;
  std::deque<FftJob> jobs_expected_;
  std::deque<SeqPass> passes_expected_;
  std::deque<SeqEstimate> estimates_expected_;
  bool close_pending_ = false;
  long long flush_cycle_ = -1;
};

RxSequencer &rx_sequencer();

}  // namespace lgn

#endif
