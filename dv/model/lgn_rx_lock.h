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

// LOCK_LEVEL, LOCK_RUN and LOCK_POWER as written at the port
struct LockConfig {
  unsigned snr_low = 0x600;
  unsigned phase_jump = 0x2000;
  int recover_run = 4;
  int bad_run = 2;
  int floor = 0x78;
  int run = 0x60;
};

// causes of a loss of lock, for the messages
enum LockCause {
  CAUSE_NONE,
  CAUSE_BAD_RUN,
  CAUSE_PHASE_JUMP,
  CAUSE_HEADER_FAIL,
  CAUSE_POWER_DROP,
  CAUSE_SLIP,
  CAUSE_MISSED_FRAME,
  CAUSE_LATE_BAD_MARK
};

const char *lock_cause_name(int cause);

// one state change as the model predicts it or the lock probe shows it
struct LockChange {
  long long cycle = 0;
  int state = LOCK_SEARCHING;
  int previous = LOCK_SEARCHING;
  int cause = CAUSE_NONE;
};

struct LockCounts {
  long long changes_compared = 0;
  long long mismatches = 0;
  long long clock_mismatches = 0;
  long long unpredicted = 0;
  long long missing = 0;
  long long losses = 0;
  long long relocks = 0;
  long long releases = 0;
  long long reports = 0;
  long long reports_differ = 0;
  long long samples = 0;
};

// The lock supervisor of the interface document. Every input carries the
// clock of its cause. Inputs are queued and run in clock order up to the
// clock that the front end model has reached, because the AGC levels arrive
// from it a few clocks late.
class LockSupervisor : public LockInputs, public LockView {
 public:
  void hardware_reset(long long cycle);
  void register_write(long long cycle, int addr, uint32_t data, int strobe);
  const LockConfig &config() const { return cfg_; }

  // quality marks, one per pilot report (symbol 0 is the signaling symbol)
  void pilot_report(long long cycle, int symbol, bool bad, bool jump);
  void chained_report(long long cycle, int symbol, bool bad, bool jump, bool equal);

  // one input sample pair presented to the AGC, with the level in force on
  // each antenna
  void input_pair(long long cycle, uint32_t sidx, const int level[2]);

  // every input up to this clock is known, run them
  void run_until(long long cycle);
  void set_num_ant(int num_ant) { num_ant_ = num_ant; }
  // inputs wait for run_until() instead of running at once
  void set_paced(bool paced) { paced_ = paced; }
  void set_trace(bool trace) { trace_ = trace; }
  // acquisition, timeline and reports from the design's probes
  void set_probe_driven(bool timeline, bool reports) {
    probe_driven_ = timeline;
    probe_reports_ = reports;
  }

  // sequencer
  void candidate_passed(long long cycle, uint32_t coarse_position, int symbol_period) override;
  void header_result(long long cycle, bool good) override;
  void data_job(long long cycle, int symbol) override;
  void timeline_end(long long cycle, uint32_t end_by_count) override;
  void frame_cut(long long cycle, int end_status) override;
  void datapath_reset(long long cycle) override;
  void frame_end_by_count(long long cycle, uint32_t end_by_count, int log2n) override;

  // what the sequencer reads
  bool holdover() const override { return state_ == LOCK_HOLDOVER; }
  int state() const override { return state_; }
  bool lock_held() const { return held_; }
  bool latest_mark_bad() const override { return latest_bad_; }
  bool detection_ends_frame(uint32_t position) const override;
  bool dropout_edge(uint32_t position) const;

  // design's lock stream, compared in order with the predicted changes
  void probe_change(long long cycle, int state, int previous);
  void probe_event(const lgn_stage::Event &event);

  const LockCounts &counts() const { return counts_; }
  const std::vector<LockChange> &changes() const { return changes_; }
  bool finish();

 private:
  enum InputKind {
    INPUT_RESET,
    INPUT_PAIR,
    INPUT_REPORT,
    INPUT_CANDIDATE,
    INPUT_HEADER,
    INPUT_JOB,
    INPUT_END_BY_COUNT,
    INPUT_TIMELINE_END,
    INPUT_CUT,
    INPUT_DATAPATH_RESET,
    INPUT_WRITE
  };

  struct Input {
    long long cycle = 0;
    int kind = 0;
    long long order = 0;
    int a = 0;
    int b = 0;
    int c = 0;
    uint32_t index = 0;
  };

  void queue(const Input &input);
  void apply(const Input &input);
  void write(int addr, uint32_t data, int strobe);
  void enter(long long cycle, int state, int cause);
  void lose(long long cycle, int cause);
  void release(long long cycle);
  void end_timeline(long long cycle);
  void clear_frame();
  void mark(long long cycle, int symbol, bool bad, bool jump);
  void sample(long long cycle, uint32_t sidx, const int level[2]);
  void compare();
  void mismatch(const std::string &text);

  struct ProbeFrame {
    uint32_t coarse = 0;
    uint32_t refined = 0;
    int log2n = 8;
    int guard_length = 0;
    int last_symbol = -1;
    size_t headers = 0;
  };

  LockConfig cfg_;
  bool probe_driven_ = false;
  bool probe_reports_ = false;
  ProbeFrame probe_;
  uint32_t image_[3] = {0x20000600, 0x24, 0x600078};
  int num_ant_ = 2;
  bool paced_ = false;
  bool trace_ = false;
  std::deque<Input> inputs_;
  long long next_order_ = 0;
  long long reached_ = -1;

  // supervisor state
  int state_ = LOCK_SEARCHING;
  bool held_ = false;
  bool latest_bad_ = false;
  int bad_run_ = 0;
  int good_run_ = 0;
  bool after_power_loss_ = false;
  long long jobs_issued_ = 0;
  long long loss_job_ = 0;
  std::map<int, long long> job_number_;

  // frame timeline
  bool frame_good_ = false;
  bool frame_end_known_ = false;
  bool last_good_valid_ = false;
  uint32_t last_good_end_ = 0;
  int last_good_log2n_ = 8;
  bool timeline_ended_ = false;
  bool ended_locked_ = false;
  int symbol_period_ = 0;
  uint32_t candidate_position_ = 0;
  bool drop_since_candidate_ = false;

  // input power
  int drop_length_ = 0;
  uint32_t drop_start_index_ = 0;
  bool drop_complete_valid_ = false;
  uint32_t drop_complete_index_ = 0;
  bool short_drop_valid_ = false;
  uint32_t short_drop_end_ = 0;
  int short_drop_period_ = 0;
  int pause_length_ = 0;
  bool missed_running_ = false;
  long long missed_count_ = 0;
  long long paused_total_ = 0;
  int missed_period_ = 0;

  // comparison
  std::vector<LockChange> changes_;
  std::vector<LockChange> observed_;
  size_t compared_ = 0;
  size_t observed_compared_ = 0;
  int latency_ = 1;
  LockCounts counts_;
  int reported_ = 0;
  int clock_reported_ = 0;
  std::string first_mismatch_;
};

LockSupervisor &lock_supervisor();

}  // namespace lgn

#endif
