#ifndef LGN_RX_CHEST_H
#define LGN_RX_CHEST_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "lgn_rx_fft.h"

namespace lgn {

struct Cplx16 {
  int re = 0;
  int im = 0;
};

// fields of pilot_report_t
struct PilotReport {
  int sym = 0;
  int slot = 0;
  bool bad = false;
  bool jump = false;
  int cpe = 0;
  int slope = 0;
  unsigned snr = 0;
  std::array<unsigned, 2> noise_var{{0, 0}};
};

// fields of chest_beat_t
struct ChestBeat {
  std::array<Cplx16, 2> h;
  int exponent = 0;
  int carrier = 0;
  bool pilot = false;
  bool last = false;
};

// one window move request, later or earlier by one sample
struct WindowMove {
  bool valid = false;
  bool later = false;
};

class PilotEstimator {
 public:
  PilotEstimator(int num_ant, int n_max);

  // register fields
  void set_levels(unsigned snr_low, unsigned phase_jump);

  // hardware reset and datapath clear
  void reset();
  void clear();

  // FFT snoop, one beat at a time in output order
  void fft_beat(const FftJob &job, int ant, int bin, int re, int im, int exponent, bool last);
  void fft_block(const FftJob &job, const FftBlock &block);

  // out-of-range bits per antenna of the job whose last beat comes next,
  // from its completion
  void block_range(int over) { block_over_ = over; }

  // results that release the seed walk of the stored preamble
  void int_cfo(bool ok, int offset);
  void xcorr(bool ok, int offset);

  // a frame's cut from the sequencer, before the report of the cut symbol
  void cut(int bank, int sym);

  // gap flag of the antenna's next block, from its job's completion
  void block_gap(int ant, bool gap) { block_gap_[ant] = gap; }

  // a level step found in the frame seeded last
  void level_step();

  // Report of the oldest symbol whose blocks are all in, with the window move
  // that follows. Call it when the design reports, because a stream planned
  // before that must not see the report's bookkeeping.
  bool report(PilotReport &out, WindowMove *move = nullptr);
  int waiting_reports() const { return static_cast<int>(marks_.size()); }
  bool last_report_past_cut() const { return last_past_cut_; }

  // estimate stream of a request, planned from the bookkeeping as it stands;
  // time_interp is the register field (0 none, 1 linear, 2 or 3 chosen)
  std::vector<ChestBeat> stream(int sym, const SlotDescriptor &desc, int time_interp);

  int reference_exponent(int bank) const { return ref_exp_[bank]; }

  // what the reports and plans met, for coverage
  struct Seen {
    long long extrapolated = 0;
    long long biased = 0;
    long long by_time = 0;
    long long chosen_none = 0;
    long long seeds = 0;
    long long chosen_linear = 0;
    long long drifted = 0;
    std::array<long long, 256> none_at{};
  };
  const Seen &seen() const { return seen_; }

 private:
  struct Book {
    int tag[4][2];
    bool seed[4][2];
    int newest[4];
    int newest_cpe[4];
    int advance[8];
    bool advance_ok[8];
    int reported;
    int rate;
    bool jump_valid;
    int jump_sym;
    int jump_angle;
    bool freq_flat;
    int freq_level;
    int curve_level;
    bool cut_valid;
    int cut_sym;
    bool level_step;
  };

  struct Mark {
    int bank = 0;
    int sym = 0;
    int slot = 0;
    int log2n = 0;
    int num_data = 0;
    std::array<bool, 2> gap{{false, false}};
  };

  void book_reset(int bank);
  void book_seed(int bank);
  int entry_time(int bank, int phase, int entry) const;
  bool behind_jump(int bank, int when, int now) const;
  bool past_cut(int bank, int sym) const;
  bool as_seed(int bank, int phase, int entry, bool data) const;
  void seed();
  bool choose_linear(int bank, int s, int num_data) const;
  bool first_transform_seeds() const;
  WindowMove track(const PilotReport &report, int bank, int log2n, int num_data);
  PilotReport make_report(int bank, int sym, int slot, int log2n,
                          std::array<bool, 2> gapped_block);

  Cplx16 &column(int bank, int col, int entry, int ant);
  Cplx16 &edge(int bank, int sym4, int side, int ant);
  Cplx16 stored(int bank, int col, int entry, int ant);
  Cplx16 stored_edge(int bank, int sym4, int side, int ant);

  int num_ant_;
  int n_max_;
  unsigned snr_low_ = 0x0600;
  unsigned phase_jump_ = 0x2000;

  std::vector<Cplx16> column_;
  std::vector<Cplx16> edge_;
  std::vector<Cplx16> preamble_;
  std::array<int, 2> pre_exp_{{0, 0}};
  int pre_bank_ = 0;
  int pre_log2n_ = 0;
  int pre_guard_ = 0;
  bool seed_block_ = false;
  int block_over_ = 0;
  // the stored preamble is out of range and waits for the half seed block
  bool pre_over_ = false;
  int pre_over_bits_ = 0;
  std::array<int, 2> ref_exp_{{0, 0}};
  // antennas left out by the job of the last beat snooped for each bank
  std::array<int, 2> bank_off_{{0, 0}};
  std::array<Book, 2> book_;

  // time and residual levels of the choice, one value each for both banks
  // and kept by the seed
  int time_level_ = 0;
  int residual_level_ = 0;
  bool last_past_cut_ = false;
  bool time_valid_ = false;

  bool preamble_open_ = false;
  bool preamble_stored_ = false;
  bool seeded_ = false;
  bool cfo_ok_ = false;
  bool xcorr_ok_ = false;
  int cfo_offset_ = 0;
  int xcorr_offset_ = 0;

  std::deque<Mark> marks_;
  std::array<bool, 2> block_gap_{{false, false}};
  // the signaling symbol of each bank lost samples on every antenna with signal
  std::array<bool, 2> signaling_lost_{{false, false}};
  int seed_bank_ = 0;
  // a level step known before its frame's seed walk
  bool step_pending_ = false;

  // quality mark registers shared by both banks
  unsigned recent_snr_ = 0;
  unsigned mean_step_ = 0;
  int ref_slope_ = 0;
  bool ref_valid_ = false;
  Seen seen_;

  bool timing_active_ = false;
  int timing_ref_ = 0;
  int timing_estimate_ = 0;
  int timing_requested_ = 0;

  // delay drift per carrier and symbol period of each bank, and the symbol of
  // the frame's reference slope
  std::array<int, 2> drift_rate_{{0, 0}};
  int drift_ref_sym_ = 0;
  int drift_last_ = 0;
  bool drift_last_valid_ = false;
  bool drift_last_agreed_ = false;
};

}  // namespace lgn

#endif
