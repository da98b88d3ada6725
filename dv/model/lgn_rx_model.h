#ifndef LGN_RX_MODEL_H
#define LGN_RX_MODEL_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "lgn_pass_model.h"
#include "lgn_rx_fft.h"
#include "lgn_rx_front.h"

namespace lgn_stage {
struct Event;
}

namespace lgn {

enum { END_NORMAL = 0, END_CUT_OVERRUN = 1, END_CUT_FLUSH = 2, END_LOST_LOCK = 3 };

// one carrier of the estimate stream into pass 0
struct EstimateBeat {
  int carrier = 0;
  int h_re[2] = {0, 0};
  int h_im[2] = {0, 0};
  int exponent = 0;
  bool pilot = false;
  bool last = false;
};

struct OutBeat {
  int llr[6] = {0, 0, 0, 0, 0, 0};
  int sym = 0;
  int carrier = 0;
  int csi = 0;
  int constellation = 0;
  bool frame_start = false;
  bool erasure = false;
  bool last = false;
  int end_status = END_NORMAL;
};

struct HeaderOutcome {
  int status = 0;
  int corrected = 0;
  FrameContext ctx;
  int fft_code = 0;
  int guard_code = 0;
  int frame_count = 0;
  std::vector<uint8_t> bits;
};

struct ScoreCounts {
  long long compared = 0;
  long long mismatches = 0;
  long long unpredicted = 0;
  long long missing = 0;
  long long closing = 0;
  long long status_from_port = 0;
  long long expected_left = 0;
  long long estimates = 0;
  long long header_ok = 0;
  long long header_fail = 0;
  long long llr_saturated = 0;
  long long erased = 0;
  long long frames_cut = 0;
  long long descriptors = 0;
  long long descriptor_mismatches = 0;
  long long front_blocks = 0;
  long long estimate_mismatches = 0;
  long long fifo_compared = 0;
  long long fifo_mismatches = 0;
  long long fifo_skipped = 0;
};

class RxModel {
public:
  void build(int num_ant, int n_max);
  void set_iterations(int iterations) { iterations_ = iterations; }
  void set_probe_estimates(bool on) { chained_estimates_ = !on; }

  // back end inputs
  void symbol_bin(int slot, int ant, int bin, int re, int im);
  void descriptor_write(int slot, const SlotDescriptor &desc, long long cycle);
  void exponent_update(int slot, int exponent0, int exponent1, long long cycle);
  void report_update(int slot, unsigned noise_var0, unsigned noise_var1, bool bad,
                     long long cycle);
  void estimate_request(int slot, int sym);
  void estimate_beat(const EstimateBeat &beat);

  // events seen at the ports
  void hardware_reset();
  void clear_counters();
  void port_beat(const OutBeat &beat, long long cycle);

  const ScoreCounts &counts() const { return counts_; }
  const std::vector<HeaderOutcome> &headers() const { return headers_; }
  long long symbols_modelled() const { return symbols_; }
  void finish();

private:
  struct Expected {
    OutBeat beat;
    long long frame;
    bool saturated;
  };

  struct PortBeat {
    OutBeat beat;
    long long cycle;
  };

  // a final-pass beat entering the pass pipeline's output FIFO
  struct FifoEntry {
    int sym = 0;
    int carrier = 0;
    bool saturated = false;
    long long cycle = -1;
  };

  void probe_event(const lgn_stage::Event &e);
  void match_fifo();
  void probe_estimate(int slot, int pass, const EstimateBeat &beat);
  void run_symbol(int slot);
  void dump_pass_inputs(const SlotDescriptor &d, bool erase, int passes,
                        const std::vector<PassCarrier> &carriers);
  std::vector<PassResult> final_pass(int slot, const SlotDescriptor &desc,
                                     const std::vector<EstimateBeat> &estimate);
  void drain();
  void note(const std::string &text);
  void mismatch(const std::string &text);
  OutBeat closing_beat(int end_status) const;

  int num_ant_ = 2;
  int n_max_ = 1024;
  int iterations_ = 0;
  std::vector<std::vector<int>> buffer_re_;
  std::vector<std::vector<int>> buffer_im_;
  SlotDescriptor desc_[4];
  long long exponent_cycle_[4] = {-1, -1, -1, -1};
  long long report_cycle_[4] = {-1, -1, -1, -1};
  std::map<int, std::vector<Estimate>> reestimates_;
  int probe_handle_ = -1;
  bool chained_ = false;
  bool listening_ = false;
  bool chained_estimates_ = true;
  std::map<std::pair<int, uint32_t>, std::vector<BurstBeat>> front_blocks_;
  int stream_slot_ = -1;
  int stream_sym_ = 0;
  SlotDescriptor stream_desc_;
  int stream_iterations_ = 0;
  int pass_iterations_[4] = {-1, -1, -1, -1};
  bool pass_erase_[4] = {false, false, false, false};
  bool stream_erase_ = false;
  std::vector<EstimateBeat> stream_;

  long long frame_ = -1;
  FrameContext frame_ctx_;
  int frame_sym_ = 0;
  bool frame_open_ = false;
  std::vector<HeaderOutcome> headers_;
  std::deque<Expected> expected_;
  std::deque<PortBeat> port_;
  std::deque<FifoEntry> fifo_model_;
  std::deque<FifoEntry> fifo_design_;
  long long current_frame_ = -1;
  OutBeat last_sent_;
  bool sent_in_frame_ = false;
  long long symbols_ = 0;

  ScoreCounts counts_;
  int reports_ = 0;
};

RxModel &rx_model();

}  // namespace lgn

#endif
