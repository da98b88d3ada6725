#ifndef LGN_RX_FFT_H
#define LGN_RX_FFT_H

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

namespace lgn {

enum { KIND_PREAMBLE = 0, KIND_SIGNALING = 1, KIND_DATA = 2 };

// fields of frame_ctx_t and fft_job_t
struct FrameContext {
  int log2n = 0;
  int guard = 0;
  int constellation = 0;
  int num_data = 0;
  // antennas left out of the frame by the range rule, one bit each
  int ant_off = 0;
  bool parity = false;
};

struct FftJob {
  int kind = KIND_PREAMBLE;
  uint32_t start = 0;
  int slot = 0;
  int sym = 0;
  int shift = 0;
  // the half seed job reads the second half of its window twice
  bool half = false;
  FrameContext ctx;
};

// one input sample as the FFT takes it, raw IN_W-bit parts and the gain tag
struct FftSample {
  int re = 0;
  int im = 0;
  int tag = 0;
  bool clipped = false;
};

// one antenna block of the FFT output, indexed by output position t, so
// position t carries natural bin bin[t]
struct FftBlock {
  int ant = 0;
  int log2n = 0;
  int exponent = 0;
  bool saturated = false;
  bool gap = false;
  std::vector<int> re;
  std::vector<int> im;
  std::vector<int> bin;

  int size() const { return static_cast<int>(re.size()); }
};

// fields of fft_done_t
struct FftDone {
  int slot = 0;
  std::array<int, 2> exponent{{0, 0}};
  // per antenna block, a run of missing samples by the gap check
  std::array<bool, 2> gap{{false, false}};
  bool saturated = false;
  // per antenna block, N/4 or more samples clipped or clamped by the compensation
  std::array<bool, 2> overrange{{false, false}};
};

struct FftJobResult {
  FftJob job;
  std::array<FftBlock, 2> block;
  FftDone done;
};

// fields of slot_desc_t
struct SlotDescriptor {
  int kind = KIND_PREAMBLE;
  int sym = 0;
  int pilot_phase = 0;
  int exponent[2] = {0, 0};
  int shift = 0;
  unsigned noise_var[2] = {0, 0};
  bool bad = false;
  FrameContext ctx;
};

class RxFft {
 public:
  RxFft(int num_ant, int n_max, int in_w);

  int num_ant() const { return num_ant_; }
  int n_max() const { return n_max_; }
  int in_w() const { return in_w_; }

  // gain table of the input controller
  static int gain_shift(int code);
  static int gain_mantissa(int code);

  // compensation of one block in input order, 16-bit parts
  void compensate(const std::vector<FftSample> &in, std::vector<int> &re, std::vector<int> &im,
                  bool &saturated, std::vector<bool> *clamped = nullptr) const;

  // gap check of one block of compensated samples in input order
  static bool gap_check(const std::vector<int> &re, const std::vector<int> &im);

  // pipeline on compensated data, output in bit-reversed order
  void transform(int log2n, std::vector<int> &re, std::vector<int> &im, bool &saturated) const;

  // one antenna block from its N raw samples, exponent included
  FftBlock block(int ant, int log2n, const std::vector<FftSample> &in) const;

  int exponent(int log2n, int reference_tag) const;

  // a whole job, reading each antenna's window from start to start + N - 1
  using SampleSource = std::function<FftSample(int ant, uint32_t sidx)>;
  FftJobResult job(const FftJob &job, const SampleSource &source) const;

  // a whole job from blocks already read, one vector per antenna
  FftJobResult job(const FftJob &job, const std::vector<std::vector<FftSample>> &blocks) const;

  static int bit_reverse(int value, int bits);

 private:
  int num_ant_;
  int n_max_;
  int log2_n_max_;
  int in_w_;
  std::vector<int> twiddle_re_;
  std::vector<int> twiddle_im_;
};

// four slots of N_MAX bins per antenna and their descriptors
class SymbolBuffer {
 public:
  SymbolBuffer(int num_ant, int n_max);

  void write_block(int slot, const FftBlock &block);
  void write_job(const FftJobResult &result);
  void allocate(int slot, const SlotDescriptor &desc);
  void done(const FftDone &done);
  void report(int slot, const unsigned noise_var[2], bool bad);
  void clear();

  int re(int slot, int ant, int bin) const;
  int im(int slot, int ant, int bin) const;
  const SlotDescriptor &desc(int slot) const { return desc_[slot]; }

 private:
  int num_ant_;
  int n_max_;
  std::vector<int> re_;
  std::vector<int> im_;
  std::array<SlotDescriptor, 4> desc_;
};

}  // namespace lgn

#endif
