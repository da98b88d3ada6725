#ifndef LGN_RX_SEQ_H
#define LGN_RX_SEQ_H

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "lgn_rx_control.h"
#include "lgn_rx_fft.h"

namespace lgn_stage {
struct Event;
}

namespace lgn {

class RxFront;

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
  int time_interp = 2;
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
// acquisition, frame timeline, slots, pass queue, closing requests and AGC
// gate, with the counters and events it causes. Inputs come in clock order.
// Where the specification leaves the clock of a decision to timing (a job
// accepted once a slot frees, a pass started, a detection taken), the
// design's clock is taken and every value of the decision is compared.
class RxSequencer {
 public:
  void build(int num_ant, int n_max);
  void hardware_reset(long long cycle);
  void set_lock(LockInputs *inputs, const LockView *view);
  // the testbench forces the detection at the queue's output
  void set_forced_detection(bool forced) { forced_ = forced; }

  // register port, a write acting in its first access clock
  void register_write(long long cycle, int address, uint32_t data, int strobe);

  // front end
  void pair(long long cycle, uint32_t sidx);
  void detection(long long cycle, uint32_t position, int frac_cfo);
  void integer_result(long long cycle, bool ok);
  void xcorr_request(long long cycle);
  void xcorr_result(long long cycle, bool ok, uint32_t position, bool halves_known = false,
                    bool halves_whole = false, int halves_level = 255);

  // Detections formed by the front end model, after each of its clocks. They
  // enter the queue in the clock the detector document gives, and the
  // design's detect, int_cfo and xcorr probes are only compared.
  void front_clock(const RxFront &front, long long clock);
  void skew_error(long long cycle);
  void overrun(long long cycle);
  void clear(long long cycle);
  void transmission_end(long long cycle);

  // back end
  void fft_done(long long cycle, int slot);
  // the range flags of a job's antenna blocks, given by the FFT model before its completion
  void fft_flags(int slot, const std::array<bool, 2> &flagged) {
    fft_flagged_[slot & 3] = (flagged[0] ? 1 : 0) | (num_ant_ > 1 && flagged[1] ? 2 : 0);
  }
  // every antenna is out of range in the candidate's seeding or signaling transform
  bool range_spoilt() const { return (seed_over_ | sig_over_) == (1 << num_ant_) - 1; }
  void pilot_report(long long cycle, int slot, int sym, bool bad, unsigned snr, int slope);
  void window_move(long long cycle, bool later);
  void window_shown(long long cycle, bool later);
  void gain_shown(long long cycle, int ant);
  // the model's header, then the design's result clock
  void header_decoded(int status, int corrected, int constellation, int num_data);
  void header_shown(long long cycle, bool good, int status, int constellation, int num_data);
  void pass_done(long long cycle, int slot);

  // the closing beat seen at the output, against the cut the model made
  void closing_beat(long long cycle, int end_status);

  // the design's decisions, each compared with the model's next one
  void detection_taken(long long cycle, uint32_t position, int frac_cfo, int halves_best = 255);
  void job_accepted(long long cycle, const FftJob &job);
  void descriptor_written(long long cycle, int slot, const SlotDescriptor &desc);
  void pass_accepted(long long cycle, const SeqPass &pass);
  void estimate_requested(long long cycle, const SeqEstimate &request);
  void search_shown(long long cycle, int log2n);

  // The model's own results for the parts of the chain behind it, each
  // called in the clock in which the design makes the same decision. A job
  // and its slot descriptor come together; listeners stay across resets.
  using JobListener = std::function<void(long long cycle, const FftJob &job)>;
  using DescriptorListener =
      std::function<void(long long cycle, int slot, const SlotDescriptor &desc)>;
  using PassListener = std::function<void(long long cycle, const SeqPass &pass)>;
  using EstimateListener = std::function<void(long long cycle, const SeqEstimate &request)>;
  using CutListener = std::function<void(long long cycle, int bank, int sym)>;
  void listen_jobs(const JobListener &listener) { job_listeners_.push_back(listener); }
  void listen_descriptors(const DescriptorListener &listener) {
    descriptor_listeners_.push_back(listener);
  }
  void listen_passes(const PassListener &listener) { pass_listeners_.push_back(listener); }
  void listen_estimates(const EstimateListener &listener) {
    estimate_listeners_.push_back(listener);
  }
  void listen_cuts(const CutListener &listener) { cut_listeners_.push_back(listener); }

  // configuration in use and the search size the detector runs at
  int search_log2n() const { return search_log2n_; }
  int search_log2n(long long cycle) const;
  int search_guard() const { return search_guard_; }
  int search_guard(long long cycle) const;
  int search_period(long long cycle) const;
  uint32_t buffer_depth() const { return depth_; }
  // the first buffered sample, when the bound applies
  bool first_bound(uint32_t &first) const;
  bool detector_enabled() const;
  bool cfg_error() const { return cfg_error_; }

  // the frequency recovery's tracking enable in a clock
  bool track_enable(long long cycle) const;
  long long now() const { return now_; }

  // the job in the wait is the seed job, a second transform of the preamble
  bool seeding() const { return state_ == SEED_JOB; }

  // descriptor of a slot as the model allocated it
  const SlotDescriptor &descriptor(int slot) const { return slots_[slot & 3].desc; }

  // AGC gate in a clock, for the front end model, with the sample pair
  // presented in that clock if there is one
  SeqAgcGate agc_gate(long long cycle, bool pair_valid, uint32_t sidx) const;

  // end of the run: predicted decisions left over count as mismatches
  void finish();
  long long mismatches() const;
  void summary(FILE *file) const;

  SeqCount searches;
  SeqCount entries;
  SeqCount integers;
  SeqCount xcorrs;
  SeqCount halves_checks;
  SeqCount detections;
  SeqCount moves;
  SeqCount gains;
  SeqCount strobes;
  SeqCount headers;
  SeqCount jobs;
  SeqCount descriptors;
  SeqCount passes;
  SeqCount estimates;
  SeqCount closes;

  // what the runs exercised
  long long stale_dropped = 0;
  long long false_alarms = 0;
  long long cuts = 0;
  long long window_moves = 0;
  long long holdover_endings = 0;
  long long forced_taken = 0;
  long long early_rejected = 0;
  long long halves_refused = 0;
  long long headers_refused = 0;
  long long ranges_refused = 0;
  long long extra_erasures = 0;
  long long record_lapses = 0;
  long long early_jobs = 0;
  long long half_seeds = 0;
  long long seed_refused = 0;
  long long frames_left_out = 0;

 private:
  enum State {
    IDLE,
    PREAMBLE_JOB,
    INTEGER_SEARCH,
    CROSS_CORRELATION,
    SEED_JOB,
    SEED_FFT,
    SIGNALING_JOB,
    HEADER,
    DATA_JOBS,
    FLUSH
  };

  struct Queued {
    uint32_t position = 0;
    int frac_cfo = 0;
    long long cycle = 0;
    int halves_best = 255;
  };

  // a detection arriving at the queue, entered or dropped at a full queue
  struct Arrival {
    long long cycle = 0;
    uint32_t position = 0;
    int frac_cfo = 0;
    bool dropped = false;
  };

  enum SlotState { SLOT_FREE, SLOT_BUSY, SLOT_FREEING };

  struct Slot {
    SlotState state = SLOT_FREE;
    long long free_from = -1;
    bool fft_done = false;
    long long fft_done_cycle = -1;
    long long report_cycle = -1;
    long long frame = -1;
    bool cut = false;
    SlotDescriptor desc;
  };

  struct Symbol {
    int slot = 0;
    int sym = 0;
    int kind = KIND_DATA;
    int passes_issued = 0;
    int passes = 1;
    bool erase = false;
    int iterations = 0;
    long long frame = 0;
  };

  struct Frame {
    long long index = -1;
    FrameContext ctx;
    int n = 256;
    int g = 16;
    uint32_t coarse = 0;
    uint32_t refined = 0;
    int shift = 0;
    int next_sym = 1;
    int last_transformed = 0;
    bool header_good = false;
    bool halves_known = false;
    bool halves_whole = false;
    int halves_level = 255;
    bool cut = false;
    int end_status = 0;
    bool timeline_done = false;
    bool ended_in_holdover = false;
    bool latest_mark_bad = false;
    int handed = 0;
    uint32_t end_by_count = 0;
    long long header_cycle = -1;
    std::vector<long long> report_cycle;
    std::vector<bool> report_bad;
    std::vector<unsigned> report_snr;
    std::vector<int> report_slope;
  };

  struct Move {
    long long cycle = 0;
    int step = 0;
  };

  // one strobe of the sequencer as the seq probe shows it
  struct Strobe {
    int op = 0;
    long long cycle = 0;
    uint32_t position = 0;
    int period = 0;
    bool early = false;
    int status = 0;
    int sym = 0;
    bool open = false;
  };

  struct Decoded {
    int status = 0;
    int corrected = 0;
    int constellation = 0;
    int num_data = 0;
  };

  void probe(const lgn_stage::Event &event);
  void connect_front();
  void admit(long long cycle);
  void arrival_shown(const Arrival &design);
  void match_arrivals();
  static std::string arrival_text(const Arrival &a);
  void header_result(long long cycle, bool good, int constellation, int num_data);
  void judge(long long cycle, bool early);
  void seed_before_first(long long cycle);
  void strobe(const Strobe &model);
  void strobe_shown(const Strobe &design);
  void close_shown(const Strobe &design);
  static std::string strobe_text(const Strobe &s);
  static bool same_strobe(const Strobe &a, const Strobe &b);
  enum GateMode { GATE_FREE, GATE_FROZEN, GATE_POINTS };
  struct Waiting {
    long long push = 0;
    long long pop = -1;
    uint32_t position = 0;
  };
  void set_state(State state, long long cycle);
  void gate_mode(long long from, int mode);
  void track_on(long long cycle);
  void track_off(long long cycle);
  uint32_t frame_value(long long cycle) const;
  bool holdover() const;
  bool stale(const Queued &detection) const;
  void leave_queue(const Queued &entry, long long cycle);
  bool holdover_candidate(const Queued &detection) const;
  void capture(long long cycle, const Queued &detection);
  void settle_moves(long long now);
  uint32_t useful_start(int sym) const;
  bool expected_job(FftJob &job) const;
  void end_timeline(long long cycle);
  void cut_frame(long long cycle, int sym, int end_status);
  void check_cut_due(long long cycle);
  void try_close(long long cycle);
  void free_slot(int slot, long long from);
  bool early_allowed(int slot, int sym) const;
  void take_claim(long long cycle);
  void free_cut(int slot, long long cycle);
  void idle_check(long long cycle);
  bool idle() const;
  Frame *frame_of(long long index);
  const Frame *frame_by(long long index) const;
  bool successor_erased(const Symbol &head, long long cycle) const;
  bool last_symbol_held(const Symbol &head) const;
  uint32_t level_value(long long cycle) const;

  int num_ant_ = 2;
  int n_max_ = 1024;
  int log2_n_max_ = 10;
  uint32_t depth_ = 4096;
  std::vector<JobListener> job_listeners_;
  std::vector<DescriptorListener> descriptor_listeners_;
  std::vector<CutListener> cut_listeners_;
  std::vector<PassListener> pass_listeners_;
  std::vector<EstimateListener> estimate_listeners_;
  int probe_handle_ = -1;
  bool armed_ = false;
  bool front_driven_ = false;
  size_t front_seen_ = 0;
  std::deque<Queued> forming_;
  std::deque<Arrival> arrivals_model_;
  std::deque<Arrival> arrivals_shown_;
  bool forced_ = false;
  LockInputs *lock_inputs_ = nullptr;
  const LockView *lock_view_ = nullptr;
  int probe_lock_state_ = LOCK_SEARCHING;
  long long now_ = 0;

  std::vector<std::pair<long long, uint32_t>> frame_writes_;
  std::vector<std::pair<long long, uint32_t>> level_writes_;
  int good_backoff_ = 0;
  bool enable_ = true;
  bool cfg_error_ = false;
  int search_log2n_ = 8;
  int search_guard_ = 2;
  bool config_pending_ = false;
  long long config_write_ = 0;
  int pending_log2n_ = 8;
  int pending_guard_ = 2;
  std::deque<std::pair<long long, int>> searches_expected_;
  std::vector<std::pair<long long, int>> search_changes_;
  std::vector<std::pair<long long, int>> period_changes_;
  std::vector<std::pair<long long, int>> guard_changes_;

  State state_ = IDLE;
  std::deque<Queued> queue_;
  Queued candidate_;
  bool holdover_pending_ = false;
  Queued holdover_detection_;
  Frame frame_;
  Frame previous_;
  bool parity_ = false;
  long long frames_ = 0;
  uint32_t last_pair_ = 0;
  // halves level of the frame that recorded the end, for early candidates
  bool recorded_known_ = false;
  int recorded_level_ = 255;
  bool good_end_valid_ = false;
  uint32_t good_end_ = 0;
  bool boundary_off_ = false;
  long long last_good_index_ = -1;
  bool last_good_holdover_ = false;
  bool last_good_mark_bad_ = false;
  bool mark_wait_ = false;
  long long mark_wait_end_ = -1;
  int mark_wait_slot_ = -1;
  int last_job_slot_ = -1;
  bool held_ = false;
  bool step_armed_ = false;
  long long step_armed_cycle_ = -1;
  uint32_t step_point_ = 0;
  int step_sym_ = 0;
  std::deque<long long> step_cycles_;
  std::deque<std::pair<long long, int>> gate_modes_;
  std::deque<Waiting> waiting_log_;
  std::vector<std::pair<long long, bool>> track_changes_;
  std::map<int, std::deque<Strobe>> strobes_model_;
  std::map<int, std::deque<Strobe>> strobes_shown_;
  std::deque<Strobe> close_strobes_;
  std::deque<Decoded> decoded_;
  long long last_pair_cycle_ = -1;
  bool pairs_seen_ = false;
  uint32_t first_pair_ = 0;
  uint32_t pairs_since_clear_ = 0;
  std::deque<Move> moves_;
  std::deque<Move> requests_;
  long long move_earliest_ = 0;
  long long move_applied_ = -10;
  std::deque<Move> moves_expected_;
  int outstanding_ = 0;
  int preamble_slot_ = -1;
  int seed_slot_ = -1;
  long long seed_done_ = -10;
  int fft_flagged_[4] = {0, 0, 0, 0};
  // range flags per antenna of the seeding and the signaling transform
  int seed_over_ = 0;
  int sig_over_ = 0;
  bool seed_half_ = false;
  int next_slot_ = 0;
  long long final_done_ = -10;

  Slot slots_[4];

  // an early data job waiting for its slot
  struct Claim {
    bool valid = false;
    int slot = 0;
    int sym = 0;
    long long frame = -1;
    SlotDescriptor desc;
  };
  Claim claim_;
  std::deque<Symbol> pass_queue_;
  std::deque<std::pair<int, SlotDescriptor>> descriptors_expected_;
  std::deque<SeqEstimate> estimates_expected_;
  std::deque<int> closes_expected_;
  bool close_pending_ = false;
  int close_status_ = 0;
  long long close_frame_ = -1;
  bool flushing_ = false;
};

RxSequencer &rx_sequencer();

}  // namespace lgn

#endif
