#ifndef LGN_RX_LOCK_H
#define LGN_RX_LOCK_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "lgn_rx_control.h"

namespace lgn_stage {
struct Event;
}

namespace lgn {

class RxFront;

// LOCK_LEVEL, LOCK_RUN and LOCK_POWER as written at the port
struct LockConfig {
  int recover_run = 4;
  int bad_run = 2;
  int floor = 0x78;
  int run = 0x60;
};

// cause bits of a loss of lock, as in the supervisor probe
enum LockCause {
  CAUSE_BAD_RUN = 1,
  CAUSE_PHASE_JUMP = 2,
  CAUSE_HEADER_FAIL = 4,
  CAUSE_POWER_DROP = 8,
  CAUSE_SLIP = 16,
  CAUSE_MISSED_FRAME = 32,
  CAUSE_LATE_BAD_MARK = 64,
  CAUSE_END_FALL = 128
};

std::string lock_cause_text(int causes);

// operations of the supervisor probe
enum SupervisorOp { SUPERVISOR_LOSS = 0, SUPERVISOR_RELOCK = 1, SUPERVISOR_RELEASE = 2 };

// A state change or a decision of the supervisor, with the clock that the
// lock or supervisor probe writes. cause holds the loss's cause bits.
struct LockRecord {
  long long cycle = 0;
  int op = 0;
  int state = LOCK_SEARCHING;
  int previous = LOCK_SEARCHING;
  int cause = 0;
};

struct LockCounts {
  long long changes = 0;
  long long change_mismatches = 0;
  long long decisions = 0;
  long long decision_mismatches = 0;
  long long losses = 0;
  long long relocks = 0;
  long long releases = 0;
  long long headers = 0;
  long long header_mismatches = 0;
  long long reports = 0;
  long long reports_differ = 0;
  long long late_inputs = 0;
};

// The lock supervisor of the interface and sequencer documents, run clock by
// clock. Strobes are given with the clock in which they are raised, and the
// supervisor decides in the clock after it. The clocks are run from the
// front end model's observer, which gives the pairs and AGC levels, so a
// strobe must arrive before the front end model has passed its clock.
class LockSupervisor : public LockInputs, public LockView {
 public:
  void open(int num_ant, bool probe_timeline, bool probe_reports);
  void hardware_reset(long long cycle);
  void register_write(long long cycle, int addr, uint32_t data, int strobe);
  void set_trace(bool trace) { trace_ = trace; }

  // quality marks (symbol 0 is the signaling symbol, whose report is ignored)
  void pilot_report(long long cycle, int symbol, bool bad, bool jump);

  // sequencer strobes
  void candidate_passed(long long cycle, uint32_t coarse_position, int symbol_period) override;
  void candidate_early(long long cycle) override;
  void candidate_flags(long long cycle, bool intrude, bool moved) override;
  void candidate_taken(long long cycle, bool before_end, int symbol_period) override;
  void record_lapse(long long cycle) override;
  void false_alarm(long long cycle) override;
  void acquisition_span(long long cycle, uint32_t start, uint32_t end) override;
  void header_result(long long cycle, bool good) override;
  void data_job(long long cycle, int symbol) override;
  void frame_end_by_count(long long cycle, uint32_t end_by_count, int log2n) override;
  void timeline_end(long long cycle, uint32_t end_by_count) override;
  void frame_cut(long long cycle, int end_status) override;
  void datapath_reset(long long cycle) override;

  // one clock of the front end model
  void front_clock(const RxFront &front, long long clock);

  // what the sequencer reads
  bool holdover() const override { return state_ == LOCK_HOLDOVER; }
  int state() const override { return state_; }
  bool latest_mark_bad() const override { return latest_bad_; }
  bool detection_ends_frame(uint32_t position) const override;
  bool tail_wait(long long cycle) const override;
  bool tail_verdict(long long cycle) const override;
  bool acquisition_spoilt(long long cycle) const override;
  bool before_quiet_limit(uint32_t position) const;
  bool lock_held() const { return held_; }

  // the design's lock and supervisor probes
  void probe_event(const lgn_stage::Event &event);

  const LockCounts &counts() const { return counts_; }
  bool finish();

 private:
  struct Report {
    int symbol = 0;
    bool bad = false;
    bool jump = false;
  };

  // everything raised in one clock
  struct Strobes {
    bool candidate = false;
    bool early = false;
    bool intrude = false;
    bool moved = false;
    bool taken = false;
    bool taken_before_end = false;
    int taken_period = 0;
    bool lapse = false;
    bool false_alarm = false;
    uint32_t coarse = 0;
    int period = 0;
    bool header = false;
    bool good = false;
    bool frame_end = false;
    uint32_t end_by_count = 0;
    bool cut = false;
    bool report = false;
    Report mark;
    bool clear = false;
    int next_symbol = -1;
    bool end_known = false;
    uint32_t end = 0;
    int end_log2n = 8;
    bool span = false;
    uint32_t span_start = 0;
    uint32_t span_end = 0;
  };

  Strobes &at(long long cycle);
  void header_strobe(long long cycle, bool good);
  void pair_headers();
  void run_until(long long clock);
  void step(long long clock, const RxFront *front);
  void decide(long long clock, const Strobes &strobes, bool drop_before, bool kept_reaches);
  int watch_period(long long clock) const;
  uint32_t first_end() const;
  void clear_frame();
  void reset_all();
  void write(int addr, uint32_t data, int strobe);
  void change(long long clock, int state);
  void decision(long long clock, int op, int cause);
  void compare(const char *what, const std::vector<LockRecord> &model,
               const std::vector<LockRecord> &design, long long &compared,
               long long &mismatches, bool with_cause);
  void mismatch(const std::string &text);

  // configuration
  LockConfig cfg_;
  uint32_t image_[3] = {0x20000600, 0x24, 0x600078};
  std::map<long long, std::vector<std::pair<int, std::pair<uint32_t, int>>>> writes_;
  int num_ant_ = 2;
  bool trace_ = false;
  bool probe_timeline_ = false;
  bool probe_reports_ = false;
  bool front_driven_ = false;

  // strobes by clock, and the clocks run so far
  std::map<long long, Strobes> strobes_;
  long long done_ = 0;
  long long reset_cycle_ = -1;
  long long clear_cycle_ = -10;

  // supervisor
  int state_ = LOCK_SEARCHING;
  bool held_ = false;
  bool latest_bad_ = false;
  int bad_run_ = 0;
  int good_run_ = 0;
  int recovery_start_ = 0;
  int next_symbol_ = 1;
  bool power_since_candidate_ = false;
  int period_ = 0;

  // the frame in flight
  bool end_known_ = false;
  bool frame_end_known_ = false;
  long long end_from_ = 0;
  bool late_valid_ = false;
  uint32_t late_start_ = 0;
  uint32_t end_by_count_ = 0;

  // input power
  bool level_known_[2] = {false, false};
  bool below_[2] = {false, false};
  bool paused_[2] = {false, false};
  int drop_run_ = 0;
  int pause_run_ = 0;
  bool drop_ = false;
  bool pause_ = false;
  bool dipped_[2] = {false, false};
  int dip_run_ = 0;
  bool dip_ = false;
  uint32_t drop_start_ = 0;
  uint32_t run_first_ = 0;
  bool start_dated_ = false;
  bool drop_long_ = false;
  bool quiet_limit_valid_ = false;
  uint32_t quiet_limit_ = 0;
  bool pair_seen_ = false;
  uint32_t last_pair_ = 0;

  // the latest drop kept, the return of the level after it, the candidate's
  // acquisition span and the spoilt flag
  bool kept_valid_ = false;
  int level_[2] = {0, 0};
  int weakest_[2] = {0, 0};
  std::deque<std::pair<long long, int>> history_[2];
  long long run_clock_ = 0;
  long long drop_clock_ = 0;
  int pair_count_ = 0;
  int blocks_ = 0;
  long long block_latest_ = 0;
  long long block_before_ = 0;
  bool drop_seen_ = false;
  bool back_ = false;
  uint32_t kept_first_ = 0;
  uint32_t kept_last_ = 0;
  uint32_t span_start_ = 0;
  uint32_t span_end_ = 0;
  bool spoilt_ = false;
  std::deque<std::pair<long long, bool>> spoilt_changes_;
  bool spoilt_counts(uint32_t first, uint32_t last) const;

  // missed-frame watch
  bool watch_ = false;
  long long watch_start_ = 0;
  long long gap_ = 0;
  long long quiet_ = 0;
  bool taken_in_watch_ = false;
  bool taken_before_end_ = false;
  uint32_t watch_pair_ = 0;
  bool dip_flag_ = false;
  bool pause_flag_ = false;
  bool candidate_flag_ = false;

  // input stops and zeros at a frame's end
  long long idle_run_ = 0;
  bool stop_valid_ = false;
  uint32_t stop_pair_ = 0;
  bool silent_[2] = {false, false};
  bool below_before_ = false;
  bool fall_near_end_ = false;
  bool tail_zero_ = false;
  bool tail_stop_ = false;
  bool stop_counts() const;
  bool newest_valid_ = false;
  uint32_t newest_pair_ = 0;

  // running level of each antenna, in 1/16 dB, and the fall of the signal at a frame's end
  bool running_known_[2] = {false, false};
  int running_[2] = {0, 0};
  bool fallen_[2] = {false, false};
  bool falling_ = false;
  uint32_t fall_start_ = 0;
  bool fall_recorded_ = false;

  // tail check of the last data symbol, with the clock each value holds from
  bool tail_bounded_ = false;
  bool verdict_ = false;
  long long idle_clocks_ = 0;
  std::vector<std::pair<long long, std::pair<bool, bool>>> tail_changes_;
  void tail_record(long long clock);

  // probe-driven timeline
  uint32_t probe_refined_ = 0;
  int probe_log2n_ = 8;
  int probe_period_ = 0;

  // header results of the model, and the clocks of the design's
  std::deque<bool> model_headers_;
  std::deque<std::pair<long long, bool>> design_headers_;

  // comparison
  std::vector<LockRecord> changes_;
  std::vector<LockRecord> decisions_;
  std::vector<LockRecord> design_changes_;
  std::vector<LockRecord> design_decisions_;
  LockCounts counts_;
  int reported_ = 0;
  std::string first_mismatch_;
};

LockSupervisor &lock_supervisor();

}  // namespace lgn

#endif
