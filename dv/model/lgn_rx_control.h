#ifndef LGN_RX_CONTROL_H
#define LGN_RX_CONTROL_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "../../sw/lgn_cofdm_regs.h"

namespace lgn {

// an APB write's data merged into a register under its byte strobes
inline uint32_t apb_merge(uint32_t old, uint32_t data, int strobe) {
  for (int byte = 0; byte < 4; byte++) {
    if (!((strobe >> byte) & 1)) continue;
    const uint32_t mask = 0xffu << (8 * byte);
    old = (old & ~mask) | (data & mask);
  }
  return old;
}

// event codes and counter indices of the register map
enum EventCode {
  EVENT_DETECT = 0,
  EVENT_FALSE_ALARM = 1,
  EVENT_HDR_OK = 2,
  EVENT_HDR_FAIL = 3,
  EVENT_LOCK_LOSS = 4,
  EVENT_RELOCK = 5,
  EVENT_FRAME_END = 6,
  EVENT_FRAME_CUT = 7,
  EVENT_SKEW = 8,
  EVENT_CFG_ERROR = 9,
  EVENT_EMPTY = 15
};

enum CounterIndex {
  COUNT_DETECT = 0,
  COUNT_FALSE_ALARM = 1,
  COUNT_HDR_OK = 2,
  COUNT_HDR_FAIL = 3,
  COUNT_LOCK_LOSS = 4,
  COUNT_OVERRUN = 5,
  COUNT_SKEW = 6,
  COUNT_FFT_SAT = 7,
  COUNT_LLR_SAT = 8,
  COUNT_FRAME_OUT = 9,
  COUNT_FRAME_CUT = 10,
  COUNT_ERASED = 11,
  NUM_COUNTS = 12
};

enum LockState { LOCK_SEARCHING = 0, LOCK_HEADER = 1, LOCK_LOCKED = 2, LOCK_HOLDOVER = 3 };

// One event as the model predicts it. cause is the clock of its strobe (the
// stage probes' clock count): the sequencer's, the header decoder's or the
// input pairing's strobe, and for LOCK_LOSS and RELOCK the clock before the
// supervisor decides them. The supervisor raises the event in the next clock
// and the log takes it a clock later, or later still when other events wait.
struct PredictedEvent {
  int code = 0;
  int detail = 0;
  long long cause = -1;
  std::string source;
};

// One counter increment with the clock of its strobe, as for events.
struct PredictedCount {
  int counter = 0;
  long long cause = -1;
  long long amount = 1;
};

// What every part of the model predicts for the registers: counters, the
// event log and the lock state. Parts may add their predictions late and out
// of clock order. The register check (lgn_rx_regs.cc) compares them with
// what is read at the APB port, and it alone calls hardware_reset() and
// clear_counters(), from the ports.
class Predictions {
 public:
  // every clock with the hardware reset asserted
  void hardware_reset(long long cycle);
  // first access clock of a CONTROL.CNT_CLEAR write
  void clear_counters(long long cycle);
  // first of the two clear clocks of a datapath reset, from the sequencer model
  void datapath_clear(long long cycle);

  void event(int code, int detail, long long cause, const std::string &source);
  void count(int counter, long long cause, long long amount = 1);
  // cycle is the first clock that shows the new state, as in the lock probe
  void lock_state(int state, long long cycle);
  // STATUS.CFG_ERROR from the first clock that shows it
  void cfg_error(bool on, long long cycle);

  // all increments since the last clear, whatever their clocks
  long long counter(int index) const;
  // the value that a read with this first access clock returns
  long long counter_at(int index, long long cycle) const;

  const std::vector<PredictedEvent> &events() const { return events_; }
  const std::vector<PredictedCount> &counts() const { return counts_; }
  const std::vector<long long> &datapath_clears() const { return datapath_clears_; }
  long long reset_cycle() const { return reset_cycle_; }
  int lock_state() const { return lock_state_; }

  // lock state and STATUS.CFG_ERROR in force at a clock, from the recorded changes
  int lock_state_at(long long cycle) const;
  bool cfg_error_at(long long cycle) const;

  // clocks from a strobe to the first read that shows its count
  static int count_delay(int counter);

  // A strobe of the sequencer, the header decoder or a pilot report in one
  // of the two clear clocks of a datapath reset is neither counted nor logged.
  bool in_clear(long long cycle) const;
  static bool counted_from_cleared_unit(int counter);
  static bool logged_from_cleared_unit(int code);

 private:
  std::vector<PredictedEvent> events_;
  std::vector<PredictedCount> counts_;
  std::vector<long long> clears_;
  std::vector<long long> datapath_clears_;
  long long reset_cycle_ = -1;
  int lock_state_ = LOCK_SEARCHING;
  std::deque<std::pair<long long, int>> lock_changes_;
  std::deque<std::pair<long long, int>> cfg_error_changes_;
};

Predictions &predictions();

// What the sequencer model tells the lock supervisor model, as the Lock
// states section of the sequencer document lists it. Clock counts are those
// of the stage probes, sample indices are sample-pair indices.
class LockInputs {
 public:
  virtual ~LockInputs() = default;

  virtual void candidate_passed(long long cycle, uint32_t coarse_position, int symbol_period) = 0;
  virtual void header_result(long long cycle, bool good) = 0;
  virtual void data_job(long long cycle, int symbol) = 0;
  // once the end by count of a frame with a good header is computed, and
  // again after each window move
  virtual void frame_end_by_count(long long cycle, uint32_t end_by_count, int log2n) = 0;
  // the last data symbol's samples have arrived, a normal end only
  virtual void timeline_end(long long cycle, uint32_t end_by_count) = 0;
  virtual void frame_cut(long long cycle, int end_status) = 0;
  // a candidate rejected as early by the boundary rule
  virtual void candidate_early(long long cycle) { (void)cycle; }
  // the candidate passed lies in the last frame's last window (intrude) or
  // more than 64 samples before the next preamble's place (moved)
  virtual void candidate_flags(long long cycle, bool intrude, bool moved) {
    (void)cycle;
    (void)intrude;
    (void)moved;
  }
  // a detection taken from the queue as the next candidate, and whether its
  // coarse position lies before the recorded end by count
  virtual void candidate_taken(long long cycle, bool before_end, int symbol_period) {
    (void)cycle;
    (void)before_end;
    (void)symbol_period;
  }
  // the end record lapsed at the write index E + D
  virtual void record_lapse(long long cycle) { (void)cycle; }
  // a rejected integer search or cross-correlation, an early or refused candidate
  virtual void false_alarm(long long cycle) { (void)cycle; }
  // the acquisition span of a candidate taken, registered in its judgment clock
  virtual void acquisition_span(long long cycle, uint32_t start, uint32_t end) {
    (void)cycle;
    (void)start;
    (void)end;
  }
  virtual void datapath_reset(long long cycle) = 0;
};

// What the sequencer model reads from the lock supervisor model.
class LockView {
 public:
  virtual ~LockView() = default;

  virtual bool holdover() const = 0;
  virtual int state() const = 0;
  // latest quality mark reported for the frame, for the stale rule
  virtual bool latest_mark_bad() const = 0;
  // in holdover, the latest mark bad and not the edge of a short power drop;
  // the sequencer checks the signaling end and the buffering itself
  virtual bool detection_ends_frame(uint32_t position) const = 0;
  // the tail check of a frame's last data symbol in a clock
  virtual bool tail_wait(long long cycle) const {
    (void)cycle;
    return false;
  }
  virtual bool tail_verdict(long long cycle) const {
    (void)cycle;
    return false;
  }
  // an input power drop over the candidate's acquisition span, as registered in a clock
  virtual bool acquisition_spoilt(long long cycle) const {
    (void)cycle;
    return false;
  }
};

}  // namespace lgn

#endif
