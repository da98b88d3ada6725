#ifndef LGN_RX_FRONT_H
#define LGN_RX_FRONT_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <utility>
#include <vector>

namespace lgn {

struct FrontBuild {
  int num_ant = 2;
  int n_max = 1024;
  int in_w = 12;
};

struct AgcConfig {
  int target = 64;
  int clip_level = 120;
  int attack_step = 6;
  int decay_step = 1;
  int window_log2 = 0x84;
  int settle = 16;
  int delay = 4;
  int init_gain = 32;
};

struct DetConfig {
  int threshold = 51;
  int plateau_min = 32;
  int xcorr_threshold = 128;
  int xcorr_window = 121;
};

// the register fields the front end reads, as software wrote them
struct FrontConfig {
  bool enable = true;
  int log2n = 8;
  int guard = 2;
  int32_t cfo_init = 0;
  uint16_t track_gain = 320;
  AgcConfig agc;
  DetConfig det;
};

// one clock of the input ports, sampled at its rising edge
struct FrontPorts {
  bool rst_n = false;
  bool tvalid[2] = {false, false};
  bool tready[2] = {false, false};
  uint32_t tdata[2] = {0, 0};
};

struct Sample {
  int re = 0;
  int im = 0;
};

// one pair as stored in the sample buffer, samples in IN_W bits
struct StoredPair {
  uint32_t sidx = 0;
  int64_t clock = 0;
  Sample sample[2];
  int tag[2] = {0, 0};
};

struct GainUpdate {
  int64_t clock = 0;
  int ant = 0;
  int code = 0;
  uint32_t next_sidx = 0;
};

struct Detection {
  uint32_t position = 0;
  int16_t frac_cfo = 0;
  uint32_t first = 0;
  uint32_t length = 0;
  uint32_t ending = 0;
  uint32_t used = 0;
  int64_t peak_re = 0;
  int64_t peak_im = 0;
  int64_t clock = 0;
  // smallest halves level Q of the run's samples
  int halves_best = 255;
};

// the halves check of a refined position
struct HalvesResult {
  bool known = false;
  bool whole = false;
  int level = 255;
};

// the detector's metric of one sample
struct MetricRecord {
  uint32_t sidx = 0;
  int64_t p_re = 0;
  int64_t p_im = 0;
  bool above = false;
  bool full = false;
  bool blank = false;
};

struct XcorrResult {
  bool ok = false;
  int offset = 0;
  uint32_t position = 0;
  int peak = 0;
  // false when a beat from p + d0 on was never written or was overwritten
  bool specified = true;
};

struct IntCfoResult {
  bool ok = false;
  int offset = 0;
};

// one derotated beat of a burst, 16-bit fields
struct BurstBeat {
  uint32_t sidx = 0;
  int re = 0;
  int im = 0;
  int tag = 0;
  bool present = false;
  // the raw sample fails the AGC's clip test
  bool clipped = false;
};

// one change of the frequency word, or a report taken by the tracking loop,
// with the fields of the freq stream
struct FreqChange {
  int op = 0;
  int32_t freq = 0;
  uint32_t anchor_index = 0;
  uint32_t anchor_phase = 0;
  int32_t delta = 0;
  int error = 0;
  int64_t clock = 0;
};

enum FreqOp { FREQ_OP_CLEAR = 0, FREQ_OP_SET = 1, FREQ_OP_SHIFT = 2, FREQ_OP_TRACK = 3, FREQ_OP_ERROR = 4 };

// per-antenna control of the AGC in one clock, from the sequencer and the
// detector, or from the gain ports while the sequencer is not modelled
struct AgcGate {
  bool freeze = false;
  bool step_enable = true;
};

class Agc {
 public:
  void init(int in_w);
  void reset();
  void clear();

  // one clock: the gate is the decision of this clock, the strobe leaves in
  // the next one
  void clock(int64_t now, const AgcConfig &cfg, const AgcGate &gate, bool clear,
             bool sample_valid, const Sample &sample);

  bool gain_update() const { return update_; }
  int gain_code() const { return code_; }
  int tag() const { return tag_; }
  bool blank() const { return blank_; }
  bool level_valid() const { return level_valid_; }
  int level() const { return level_; }
  int peak() const { return peak_; }
  bool eligible() const { return eligible_; }
  int pending_code() const;

  static int level_of(uint64_t sum, int window, int in_w);
  void set_trace(int ant) { trace_ = ant + 1; }

 private:
  struct Window {
    int log2 = 0;
    int count = 0;
    uint64_t sum = 0;
    uint64_t peak = 0;
    bool clip = false;
    bool open = false;
  };
  struct Closed {
    int64_t ready = 0;
    bool attack = false;
    bool decay = false;
    uint64_t attack_sum = 0;
    uint64_t attack_peak = 0;
    uint64_t decay_sum = 0;
    int attack_log2 = 0;
    int decay_log2 = 0;
    bool attack_clip = false;
    bool decay_clip = false;
  };

  void discard();
  void measure(const AgcConfig &cfg, const Sample &sample);
  void resolve(const AgcConfig &cfg, const Closed &closed);

  int in_w_ = 12;
  int trace_ = 0;
  int64_t clock_ = 0;
  int code_ = 0;
  int tag_ = 0;
  int old_code_ = 0;
  int tag_delay_left_ = 0;
  bool tag_pending_ = false;
  int settle_left_ = 0;
  bool blank_ = false;
  int blank_samples_left_ = 0;
  bool blank_fall_next_ = false;
  bool update_ = false;
  bool decided_ = false;
  int decided_code_ = 0;
  bool init_pending_ = true;
  bool pending_ = false;
  bool pending_attack_ = false;
  int pending_code_ = 0;
  bool eligible_ = false;
  bool level_valid_ = false;
  int level_ = 0;
  bool level_next_ = false;
  int level_next_value_ = 0;
  int peak_ = 0;
  int peak_next_value_ = 0;
  Window attack_;
  Window decay_;
  std::deque<Closed> pipeline_;
};

class RxFront {
 public:
  explicit RxFront(const FrontBuild &build);
  int num_ant() const { return build_.num_ant; }
  int n_max() const { return build_.n_max; }
  int in_w() const { return build_.in_w; }

  // hardware reset of the model, before the first clock
  void reset();

  // register fields in effect from the next clock
  void set_config(const FrontConfig &cfg) { cfg_ = cfg; }
  const FrontConfig &config() const { return cfg_; }

  // AGC gate of the next clock, per antenna
  void set_agc_gate(int ant, const AgcGate &gate) { gate_[ant] = gate; }

  // the sequencer's hold of the next clock, ORed with the detector's busy
  void set_sequencer_hold(bool freeze, bool step_enable) {
    bool busy = detector_busy();
    for (int ant = 0; ant < 2; ant++) gate_[ant] = AgcGate{freeze || busy, step_enable};
  }

  // advance one clock on the port values sampled at its rising edge
  void clock(const FrontPorts &ports);

  int64_t clock_count() const { return clock_; }
  void set_trace(bool on) {
    if (on)
      for (int ant = 0; ant < 2; ant++) agc_[ant].set_trace(ant);
  }
  bool in_reset() const { return in_reset_; }
  bool clearing() const { return clear_; }

  // gain port, as it reads after the clock
  int gain_code(int ant) const { return agc_[ant].gain_code(); }
  bool gain_update(int ant) const { return agc_[ant].gain_update(); }
  bool agc_eligible(int ant) const { return agc_[ant].eligible(); }
  int agc_pending_code(int ant) const { return agc_[ant].pending_code(); }
  bool agc_blank(int ant) const { return agc_[ant].blank(); }
  int agc_level(int ant) const { return agc_[ant].level(); }
  int agc_peak(int ant) const { return agc_[ant].peak(); }
  bool agc_level_valid(int ant) const { return agc_[ant].level_valid(); }
  const std::vector<GainUpdate> &gain_updates() const { return gain_updates_; }

  // pairs, and the pair the next clock presents
  bool pair_valid() const { return pair_valid_; }
  bool presenting(uint32_t &sidx) const {
    sidx = delayed_pair_.sidx;
    return delayed_valid_;
  }
  const StoredPair &pair() const { return pair_; }
  uint32_t pairs_taken() const { return next_sidx_; }
  // the first pair taken since the reset or clear, while the buffer holds it
  bool first_bound(uint32_t &first) const;
  bool stored(uint32_t sidx, StoredPair &out) const;
  // a later pair has taken the buffer place of this one
  bool overwritten(uint32_t sidx) const;
  // an index that the pairing passed over at a skew error or a flush
  bool skipped(uint32_t sidx) const;

  // detector
  // busy of the detector in the clock the next call runs, whose stage-probe
  // clock is clock_ + 1
  bool detector_busy() const { return busy_at(clock_); }
  bool busy_at(int64_t clock) const;

  // the search size in use at the detector and the buffer from the given clock on
  void search_size(int64_t clock, int log2n);
  int search_log2n(int64_t clock) const { return size_at(clock); }

  // the guard of the search from the given clock on, which places a cut run
  void search_guard(int64_t clock, int guard);
  const std::deque<Detection> &detections() const { return fifo_; }
  void take_detection() { fifo_.pop_front(); }
  const std::vector<Detection> &detection_log() const { return detection_log_; }
  bool metric_of(uint32_t sidx, MetricRecord &out) const;
  size_t detections_in_flight() const { return in_flight_.size(); }
  Detection take_in_flight() {
    Detection detection = in_flight_.front().first;
    in_flight_.pop_front();
    return detection;
  }
  static int16_t vector_angle(int64_t re, int64_t im);
  long long skew_errors() const { return skew_errors_; }

  // frequency recovery, each call at the clock of its event
  void nco_clear(int64_t clock);
  void nco_set(int64_t clock, uint32_t position, int16_t frac_cfo, int log2n);
  void nco_burst_start(int64_t clock, uint32_t start, int ant, bool fft);
  void nco_integer(int64_t clock, const IntCfoResult &result, int log2n);
  void nco_report(int64_t clock, int16_t cpe, bool bad, bool track_enable);
  std::deque<FreqChange> &freq_changes() { return freq_changes_; }
  int32_t nco_frequency() const { return freq_; }
  uint32_t nco_anchor_index() const { return anchor_index_; }
  uint32_t nco_anchor_phase() const { return anchor_phase_; }
  uint32_t phase_of(uint32_t sidx) const;
  std::vector<BurstBeat> burst(uint32_t start, int length, int ant, bool fft);
  static void rotate(int re, int im, uint32_t phase, int &out_re, int &out_im);
  // the AGC's clip test at the clip level in use
  bool clipped(const Sample &sample) const;

  // integer CFO on the preamble spectrum, bins in natural order per antenna
  IntCfoResult integer_search(const std::vector<std::vector<Sample>> &bins, int log2n) const;

  // timing refinement around a coarse position
  XcorrResult xcorr(uint32_t position, int log2n, int guard, bool bound = false,
                    uint32_t first = 0);

  // the halves check of a refined position against the run's best level,
  // with the ring as it stands
  HalvesResult halves_check(uint32_t position, int log2n, int guard, int best) const;

 private:
  struct PendingTap {
    StoredPair pair;
    uint32_t taken = 0;
    int64_t tap_clock = 0;
    bool marked = false;
    bool blanked = false;
  };
  struct DetectorState {
    int log2n = 8;
    int steps = 2;
    int64_t bound = 512;
    uint32_t count = 0;
    int64_t p_re = 0;
    int64_t p_im = 0;
    int64_t r1 = 0;
    int64_t r2 = 0;
    bool run = false;
    uint32_t first = 0;
    uint32_t length = 0;
    bool cut = false;
    // every valid metric since the restart above the threshold
    bool all_above = true;
    unsigned __int128 peak = 0;
    int64_t peak_re = 0;
    int64_t peak_im = 0;
    int run_best = 255;
    // first sample at the best level, last sample, and the threshold's level
    uint32_t best_index = 0;
    uint32_t last = 0;
    int threshold_level = 0;
    // halves ring of one level per group, and the groups written since the restart
    std::array<int, 128> ring{};
    bool ring_written = false;
    uint32_t ring_first = 0;
    uint32_t ring_last = 0;
  };

  void flush();
  void skip_to(uint32_t sidx);
  void take_pair(const StoredPair &pair);
  void detector_reset();
  void det_restart(int log2n);
  void detector_pair(const StoredPair &pair);
  void detector_clock(bool blank_now);
  void detector_sample(const PendingTap &tap);
  int cut_distance(int n) const;
  int size_at(int64_t clock) const;

  FrontBuild build_;
  FrontConfig cfg_;
  AgcGate gate_[2];
  Agc agc_[2];
  int64_t clock_ = 0;
  int sync_[2] = {0, 0};
  bool in_reset_ = true;
  bool reset_seen_ = false;
  bool clear_ = false;

  std::deque<Sample> queue_[2];
  uint32_t accepted_[2] = {0, 0};
  long long skew_errors_ = 0;
  int64_t last_pair_clock_ = -100;
  bool delayed_valid_ = false;
  StoredPair delayed_pair_;
  uint32_t next_sidx_ = 0;
  uint32_t first_sidx_ = 0;
  uint32_t buffered_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> skipped_;
  bool pair_valid_ = false;
  StoredPair pair_;
  std::vector<StoredPair> ring_;
  std::vector<uint8_t> ring_valid_;
  std::vector<GainUpdate> gain_updates_;

  std::deque<PendingTap> taps_;
  uint32_t taken_since_clear_ = 0;
  bool blank_seen_ = false;
  DetectorState det_;
  uint64_t block_energy_ = 0;
  int last_shift_ = 0;
  std::array<int, 64> level_table_{};
  void measure_level(const StoredPair &pair);
  int level_shift(uint32_t sidx) const;
  int64_t scaled(int value, int shift) const;
  std::deque<std::pair<int64_t, int>> sizes_;
  std::deque<std::pair<int64_t, int>> guards_;
  int guard_at(int64_t clock) const;
  std::deque<std::pair<int64_t, bool>> busy_changes_;
  std::deque<std::pair<int64_t, int64_t>> busy_holds_;
  void busy_from(int64_t clock, bool busy);
  std::deque<std::pair<Detection, int64_t>> in_flight_;
  std::deque<Detection> fifo_;
  std::vector<Detection> detection_log_;
  std::deque<MetricRecord> metric_log_;

  int32_t freq_ = 0;
  uint32_t anchor_index_ = 0;
  uint32_t anchor_phase_ = 0;
  std::deque<std::pair<int64_t, int64_t>> pending_track_;
  int64_t held_clock_ = -1;
  int64_t clear_clock_ = -1;
  std::deque<FreqChange> freq_changes_;

  void freq_change(int op, int64_t clock, int32_t before, int error = 0);
};

// the running front end model, nullptr until the testbench opens it
RxFront *front_model();

// The front end model's integer search on the chained preamble block of a
// slot, and its cross-correlation of the request in flight, formed at the
// design's request. Each is false when the model has none, and a
// cross-correlation may be formed but not specified.
bool front_integer_result(int slot, int log2n, IntCfoResult &result);
bool front_xcorr_result(XcorrResult &result);

// the cross-correlation's logarithm, 8 fraction bits
int log2_level(uint64_t value);

// Observers are called after every clock of the front end model, in clock
// order and with the stage-probe clock count, reset and clear clocks
// included. The pair presented, the AGC levels and the clear are read from
// the model.
using FrontObserver = std::function<void(const RxFront &front, int64_t clock)>;
int observe_front(const FrontObserver &observer);

}  // namespace lgn

#endif
