#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "lgn_waveform.h"

using lgn::cplx;

namespace {

constexpr int MAX_ANT = 2;
constexpr int HISTORY = 4096;
constexpr double SAMPLE_RATE = 10.0e6;
constexpr size_t LOGGED_PATHS = 8;

struct SymbolRecord {
  int64_t start;  // first cyclic prefix sample
  int kind;       // 0 preamble, 1 signaling, 2 data
  std::vector<int> carriers;
  std::vector<unsigned> bits;
};

struct FrameRecord {
  int log2n;
  int guard;
  int constellation;
  int num_data;
  int frame_count;
  int header_errors;
  int64_t start;
  int64_t end;
  std::vector<uint8_t> header;
  std::vector<uint8_t> codeword;
  std::vector<uint8_t> sent;  // codeword with the flipped bits
  std::vector<SymbolRecord> symbols;  // preamble, signaling, data 1 to L
  // true channel of the signaling and data symbols: per symbol the first
  // converter sample of its window (-1 when not logged), then per antenna
  // every active carrier as re, im
  std::vector<double> channel;
};

// Classical (Jakes) fading by a sum of sinusoids: arrival angles equally
// spaced with a random common offset, and a random phase per sinusoid.
struct Fading {
  std::vector<double> frequency;  // cycles per sample
  std::vector<double> phase;      // radians
  cplx at(int64_t n) const {
    cplx sum(0.0, 0.0);
    for (size_t m = 0; m < frequency.size(); m++)
      sum += std::polar(1.0, phase[m] + 2.0 * M_PI * std::fmod(frequency[m] * n, 1.0));
    return sum / std::sqrt(static_cast<double>(frequency.size()));
  }
};

constexpr int FADING_SINUSOIDS = 32;

Fading make_fading(std::mt19937_64 &rng, double max_doppler) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Fading f;
  const double offset = unit(rng);
  for (int m = 0; m < FADING_SINUSOIDS; m++) {
    double angle = 2.0 * M_PI * (m + offset) / FADING_SINUSOIDS;
    f.frequency.push_back(max_doppler * std::cos(angle));
    f.phase.push_back(2.0 * M_PI * unit(rng));
  }
  return f;
}

struct Path {
  int delay;
  double amplitude;
  double phase;
  double doppler;  // cycles per sample
  Fading fading;   // none when empty
};

struct Dropout {
  int64_t start;
  int64_t length;
};

struct Step {
  int64_t start;
  double step_db;
};

struct Burst {
  int64_t start;
  int64_t length;
  double level_db;  // noise power against the received signal power
  bool keep_signal;
};

struct PhaseJump {
  int64_t start;
  double radians;
};

struct GainChange {
  int64_t start;
  double to_db;
};

struct Antenna {
  double snr_db = 30.0;
  double level_db = -50.0;
  std::vector<Path> paths;
  std::vector<Dropout> dropouts;
  std::vector<Dropout> zeros;
  std::vector<Step> steps;
  std::vector<Step> level_steps;  // signal and noise together, in order of start
  size_t level_next = 0;
  double level_scale = 1.0;
  std::vector<Burst> bursts;
  std::deque<GainChange> pending;
  double gain_db = 0.0;
  double ramp_from = 0.0;
  double ramp_to = 0.0;
  int64_t ramp_start = -1;
  int64_t clipped = 0;
};

struct Radio {
  std::mt19937_64 rng;
  std::mt19937_64 fading_rng;  // apart from rng, so fading leaves the data bits unchanged
  std::normal_distribution<double> normal{0.0, 1.0};
  int num_ant = 2;
  int in_w = 12;
  double cfo = 0.0;  // cycles per sample
  double cfo_drift = 0.0;  // cycles per sample, per sample
  int64_t drift_from = 0;
  int gain_delay = 4;
  int gain_settle = 16;

  std::deque<cplx> queue;
  std::vector<cplx> history = std::vector<cplx>(HISTORY, cplx(0.0, 0.0));
  int64_t now = 0;      // samples sent to the ADC so far
  int64_t sent = 0;     // transmitter samples taken from the queue
  int64_t queued_end = 0;
  int frame_counter = 0;

  // Sampling-clock offset: ADC sample n is taken at transmitter time tau,
  // which advances by 1 + offset per sample once the offset is set.
  bool resampling = false;
  double clock_offset = 0.0;
  double tau = 0.0;
  int64_t offset_from = 0;

  std::vector<PhaseJump> jumps;
  std::vector<Dropout> slips;
  std::vector<Dropout> zeros;
  bool last_lost = false;

  std::vector<FrameRecord> frames;
  std::vector<Antenna> antennas = std::vector<Antenna>(MAX_ANT);
  FILE *log = nullptr;

  // true channel log: the window being summed and its path taps
  std::string channel_path;
  size_t channel_frame = 0;
  int channel_symbol = 1;
  int64_t window_first = -1;
  double window_offset = 0.0;
  int window_count = 0;
  std::vector<std::vector<cplx>> window_sum =
      std::vector<std::vector<cplx>>(MAX_ANT);
};

std::unique_ptr<Radio> radio;

Radio &state() {
  if (!radio) radio.reset(new Radio());
  return *radio;
}

void push_symbol(Radio &r, std::vector<cplx> &bins, int n, int g,
                 double scale) {
  lgn::fft(bins, true);
  for (int i = n - g; i < n; i++) r.queue.push_back(bins[i] * scale);
  for (int i = 0; i < n; i++) r.queue.push_back(bins[i] * scale);
  r.queued_end += n + g;
}

int bin_of(int carrier, int n) {
  int k = carrier - (lgn::num_active(n) - 1) / 2;
  return ((k % n) + n) % n;
}

double gain_at(Antenna &a, int64_t index, int settle) {
  while (!a.pending.empty() && a.pending.front().start <= index) {
    a.ramp_from = a.gain_db;
    a.ramp_to = a.pending.front().to_db;
    a.ramp_start = a.pending.front().start;
    a.pending.pop_front();
  }
  if (a.ramp_start < 0) return a.gain_db;
  int64_t elapsed = index - a.ramp_start;
  if (settle <= 0 || elapsed >= settle) {
    a.gain_db = a.ramp_to;
    a.ramp_start = -1;
    return a.gain_db;
  }
  a.gain_db = a.ramp_from + (a.ramp_to - a.ramp_from) *
                                static_cast<double>(elapsed) / settle;
  return a.gain_db;
}

// Band-limited interpolation of the transmitted signal at a fractional time,
// by a 32-tap Kaiser-windowed sinc (about -73 dB error on the waveform).
constexpr int INTERP_HALF = 16;

double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 40; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

cplx interpolate(const Radio &r, double t) {
  constexpr double beta = 6.0;
  const int64_t base = static_cast<int64_t>(std::floor(t));
  cplx y(0.0, 0.0);
  for (int64_t i = base - INTERP_HALF + 1; i <= base + INTERP_HALF; i++) {
    if (i < 0) continue;
    const double d = t - static_cast<double>(i);
    const double ratio = d / INTERP_HALF;
    const double window = bessel_i0(beta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) /
                          bessel_i0(beta);
    const double sinc = std::fabs(d) < 1e-12 ? 1.0 : std::sin(M_PI * d) / (M_PI * d);
    y += r.history[i % HISTORY] * (sinc * window);
  }
  return y;
}

// takes the next transmitter sample into the history
void advance_transmitter(Radio &r) {
  cplx tx(0.0, 0.0);
  if (!r.queue.empty()) {
    tx = r.queue.front();
    r.queue.pop_front();
  }
  r.history[r.sent % HISTORY] = tx;
  r.sent++;
}


// The window of a logged symbol is the receiver's nominal FFT window: the
// useful part backed off by G/8, on the direct path's time.
double window_start(const FrameRecord &f, int symbol) {
  const int n = 1 << f.log2n;
  const int g = lgn::guard_len(n, f.guard);
  return static_cast<double>(f.symbols[symbol].start + g - g / 8);
}

// One-tap channel of the window: the mean of each path's tap, turned by the
// path's delay at every active carrier. Under a clock offset the delay is
// taken at the window's middle, against the window's fractional start.
void close_window(Radio &r) {
  FrameRecord &f = r.frames[r.channel_frame];
  const int n = 1 << f.log2n;
  const int active = lgn::num_active(n);
  const size_t stride = 1 + static_cast<size_t>(r.num_ant) * active * 2;
  if (f.channel.empty()) {
    f.channel.assign(stride * (f.symbols.size() - 1), 0.0);
    for (size_t s = 0; s + 1 < f.symbols.size(); s++) f.channel[s * stride] = -1.0;
  }
  if (r.window_count > 0) {
    double *out = &f.channel[(r.channel_symbol - 1) * stride];
    out[0] = static_cast<double>(r.window_first);
    const double drift = r.resampling ? r.clock_offset * (r.window_count - 1) / 2.0 : 0.0;
    for (int ant = 0; ant < r.num_ant; ant++) {
      const Antenna &a = r.antennas[ant];
      const double level = std::pow(10.0, a.level_db / 20.0);
      for (int c = 0; c < active; c++) {
        const int k = c - (active - 1) / 2;
        cplx h(0.0, 0.0);
        for (size_t p = 0; p < a.paths.size() && p < r.window_sum[ant].size(); p++) {
          const double delay = a.paths[p].delay - r.window_offset - drift;
          h += r.window_sum[ant][p] * std::polar(1.0, -2.0 * M_PI * k * delay / n);
        }
        h *= level / r.window_count;
        out[1 + (ant * active + c) * 2] = h.real();
        out[2 + (ant * active + c) * 2] = h.imag();
      }
    }
  }
  r.window_first = -1;
  r.window_count = 0;
  for (auto &sums : r.window_sum) sums.assign(sums.size(), cplx(0.0, 0.0));
}

// Moves the log past windows that have ended, and answers whether the
// direct path's time t lies in the window now open. A symbol cut from its
// frame keeps no window, since a later frame's samples take its place.
bool channel_window(Radio &r, double t) {
  while (r.channel_frame < r.frames.size()) {
    FrameRecord &f = r.frames[r.channel_frame];
    const int n = 1 << f.log2n;
    if (r.channel_symbol >= static_cast<int>(f.symbols.size())) {
      r.channel_frame++;
      r.channel_symbol = 1;
      continue;
    }
    const double first = window_start(f, r.channel_symbol);
    if (first + n > static_cast<double>(f.end) || t >= first + n) {
      close_window(r);
      r.channel_symbol++;
      continue;
    }
    return t >= first;
  }
  return false;
}

}  // namespace

extern "C" {

int lgn_model_selftest();

void lgn_model_init(int seed, int num_ant, int in_w) {
  radio.reset(new Radio());
  Radio &r = state();
  r.rng.seed(static_cast<uint64_t>(seed) * 0x9E3779B97F4A7C15ULL + 1);
  r.fading_rng.seed(static_cast<uint64_t>(seed) * 0xD1B54A32D192ED03ULL + 7);
  r.num_ant = num_ant;
  r.in_w = in_w;
  for (Antenna &a : r.antennas) a.paths.push_back(Path{0, 1.0, 0.0, 0.0, Fading{}});
}

void lgn_model_channel(int ant, double snr_db, double level_db) {
  Antenna &a = state().antennas[ant];
  a.snr_db = snr_db;
  a.level_db = level_db;
}

void lgn_model_clear_paths(int ant) { state().antennas[ant].paths.clear(); }

void lgn_model_add_path(int ant, int delay, double gain_db, double phase,
                        double doppler_hz) {
  Path p{delay, std::pow(10.0, gain_db / 20.0), phase,
         doppler_hz / SAMPLE_RATE, Fading{}};
  state().antennas[ant].paths.push_back(p);
}

// fades path `path` of antenna `ant` (in the order added) at the given maximum Doppler
void lgn_model_path_fading(int ant, int path, double max_doppler_hz) {
  Radio &r = state();
  std::vector<Path> &paths = r.antennas[ant].paths;
  if (path < 0 || path >= static_cast<int>(paths.size())) return;
  if (max_doppler_hz <= 0.0) paths[path].fading = Fading{};
  else paths[path].fading = make_fading(r.fading_rng, max_doppler_hz / SAMPLE_RATE);
}

void lgn_model_cfo(double cycles_per_sample) { state().cfo = cycles_per_sample; }

// From sample `from` on, the carrier offset grows by `hz_per_second` on top of
// the fixed offset, so its phase is quadratic in the sample index.
void lgn_model_cfo_drift(double hz_per_second, long long from) {
  Radio &r = state();
  r.cfo_drift = hz_per_second / (SAMPLE_RATE * SAMPLE_RATE);
  r.drift_from = from;
}

void lgn_model_gain_stage(int delay, int settle) {
  state().gain_delay = delay;
  state().gain_settle = settle;
}

void lgn_model_dropout(int ant, long long start, long long length) {
  state().antennas[ant].dropouts.push_back(Dropout{start, length});
}

void lgn_model_step(int ant, long long start, double step_db) {
  state().antennas[ant].steps.push_back(Step{start, step_db});
}

// a step of the whole converter input, noise included, as a change of the RF gain gives
void lgn_model_level_step(int ant, long long start, double step_db) {
  Antenna &a = state().antennas[ant];
  auto later = [](const Step &x, const Step &y) { return x.start < y.start; };
  Step step{start, step_db};
  a.level_steps.insert(std::upper_bound(a.level_steps.begin() + a.level_next,
                                        a.level_steps.end(), step, later),
                       step);
}

void lgn_model_log(const char *path) {
  Radio &r = state();
  if (r.log) fclose(r.log);
  r.log = fopen(path, "wb");
}

// positions are absolute sample indices, so a queue that ran dry starts at now
static void sync_queue(Radio &r) {
  r.queued_end = r.sent + static_cast<int64_t>(r.queue.size());
}

// noise only, in samples
void lgn_model_add_gap(int samples) {
  Radio &r = state();
  sync_queue(r);
  for (int i = 0; i < samples; i++) r.queue.push_back(cplx(0.0, 0.0));
  r.queued_end += samples;
}

// A preamble that belongs to no frame, to provoke a false alarm: only its
// first `length` samples are sent (cyclic prefix included), and the second
// half of its useful part is negated when asked.
void lgn_model_add_partial_preamble(int log2n, int guard, int length,
                                    int negate_second_half) {
  Radio &r = state();
  const int n = 1 << log2n;
  const int g = lgn::guard_len(n, guard);
  const int active = lgn::num_active(n);
  const double scale = 1.0 / std::sqrt(0.75 * n);
  sync_queue(r);

  std::vector<uint8_t> p = lgn::preamble_sequence(active / 2 + 1);
  std::vector<cplx> bins(n, cplx(0.0, 0.0));
  for (int c = 0; c < active; c += 2)
    bins[bin_of(c, n)] = std::sqrt(2.0) * (1.0 - 2.0 * p[c / 2]);
  lgn::fft(bins, true);

  std::vector<cplx> symbol;
  for (int i = n - g; i < n; i++) symbol.push_back(bins[i] * scale);
  for (int i = 0; i < n; i++)
    symbol.push_back(bins[i] * scale * ((negate_second_half && i >= n / 2) ? -1.0 : 1.0));
  const int sent = std::min(std::max(length, 0), n + g);
  for (int i = 0; i < sent; i++) r.queue.push_back(symbol[i]);
  r.queued_end += sent;
}

int lgn_model_add_frame(int log2n, int guard, int constellation, int num_data,
                        int header_errors) {
  Radio &r = state();
  const int n = 1 << log2n;
  const int g = lgn::guard_len(n, guard);
  const int active = lgn::num_active(n);
  const double scale = 1.0 / std::sqrt(0.75 * n);
  const bool long_header = n > 256;
  std::uniform_int_distribution<unsigned> coin(0, 1);
  sync_queue(r);

  FrameRecord f;
  f.log2n = log2n;
  f.guard = guard;
  f.constellation = constellation;
  f.num_data = num_data;
  f.frame_count = r.frame_counter & 0xFFFF;
  f.header_errors = header_errors;
  f.start = r.queued_end;
  r.frame_counter++;

  // preamble
  {
    SymbolRecord rec{r.queued_end, 0, {}, {}};
    std::vector<uint8_t> p = lgn::preamble_sequence(active / 2 + 1);
    std::vector<cplx> bins(n, cplx(0.0, 0.0));
    for (int c = 0; c < active; c += 2)
      bins[bin_of(c, n)] = std::sqrt(2.0) * (1.0 - 2.0 * p[c / 2]);
    f.symbols.push_back(rec);
    push_symbol(r, bins, n, g, scale);
  }

  // header and codeword
  lgn::HeaderFields fields{constellation, num_data, log2n - 8, guard,
                           f.frame_count};
  std::vector<uint8_t> user(long_header ? 122 : 50);
  for (auto &bit : user) bit = static_cast<uint8_t>(coin(r.rng));
  f.header = lgn::build_header(fields, long_header, user);
  f.codeword = lgn::bch_encode(f.header);
  std::vector<uint8_t> sent = f.codeword;
  {
    std::uniform_int_distribution<int> position(0, static_cast<int>(sent.size()) - 1);
    std::vector<int> flipped;
    while (static_cast<int>(flipped.size()) < header_errors) {
      int at = position(r.rng);
      bool seen = false;
      for (int x : flipped) seen |= x == at;
      if (!seen) {
        flipped.push_back(at);
        sent[at] ^= 1;
      }
    }
  }

  f.sent = sent;

  std::vector<uint8_t> w = lgn::pilot_sequence(active);
  const int m = lgn::bits_per_carrier(constellation);
  std::uniform_int_distribution<unsigned> word(0, (1u << m) - 1);

  for (int s = 0; s <= num_data; s++) {
    SymbolRecord rec{r.queued_end, s == 0 ? 1 : 2, {}, {}};
    std::vector<cplx> bins(n, cplx(0.0, 0.0));
    int j = 0;
    for (int c = 0; c < active; c++) {
      cplx value;
      if (lgn::is_pilot(c, s, active)) {
        value = cplx((4.0 / 3.0) * (1.0 - 2.0 * w[c]), 0.0);
      } else if (s == 0) {
        value = cplx((1.0 - 2.0 * sent[j % sent.size()]) * (1.0 - 2.0 * w[c]), 0.0);
        rec.carriers.push_back(c);
        rec.bits.push_back(sent[j % sent.size()]);
        j++;
      } else {
        unsigned bits = word(r.rng);
        value = lgn::map_point(constellation, bits);
        rec.carriers.push_back(c);
        rec.bits.push_back(bits);
      }
      bins[bin_of(c, n)] = value;
    }
    f.symbols.push_back(rec);
    push_symbol(r, bins, n, g, scale);
  }

  f.end = r.queued_end;
  r.frames.push_back(f);
  return static_cast<int>(r.frames.size()) - 1;
}

void lgn_model_set_gain(int ant, int code) {
  Radio &r = state();
  Antenna &a = r.antennas[ant];
  a.pending.push_back(GainChange{r.now + r.gain_delay, static_cast<double>(code)});
}

void lgn_model_force_gain(int ant, int code) {
  Antenna &a = state().antennas[ant];
  a.pending.clear();
  a.ramp_start = -1;
  a.gain_db = code;
}

// out-of-range queries answer empty, because they come from output beats
static const SymbolRecord *find_symbol(int frame, int symbol) {
  Radio &r = state();
  if (frame < 0 || frame >= static_cast<int>(r.frames.size())) return nullptr;
  const FrameRecord &f = r.frames[frame];
  if (symbol < -1 || symbol + 1 >= static_cast<int>(f.symbols.size())) return nullptr;
  return &f.symbols[symbol + 1];
}

// one sample pair at the ADC outputs
void lgn_model_next_pair(int *re0, int *im0, int *re1, int *im1) {
  Radio &r = state();
  const int64_t n = r.now;

  if (!r.resampling) {
    advance_transmitter(r);
  } else {
    r.tau = static_cast<double>(r.offset_from) +
            static_cast<double>(n - r.offset_from) * (1.0 + r.clock_offset);
    while (r.sent <= static_cast<int64_t>(std::floor(r.tau)) + INTERP_HALF) advance_transmitter(r);
  }

  const double full_scale = std::ldexp(1.0, r.in_w - 1);
  const int high = (1 << (r.in_w - 1)) - 1;
  const int low = -(1 << (r.in_w - 1));
  double turns = std::fmod(r.cfo * n, 1.0);
  if (r.cfo_drift != 0.0 && n > r.drift_from) {
    const double elapsed = static_cast<double>(n - r.drift_from);
    turns += std::fmod(0.5 * r.cfo_drift * elapsed * elapsed, 1.0);
  }
  const cplx rotation = std::polar(1.0, 2.0 * M_PI * turns);
  int out[MAX_ANT][2] = {{0, 0}, {0, 0}};
  double gain_used[MAX_ANT] = {0.0, 0.0};

  const double transmit_time = r.resampling ? r.tau : static_cast<double>(n);
  const bool logging = !r.channel_path.empty() && channel_window(r, transmit_time);
  if (logging && r.window_count == 0) {
    r.window_first = n;
    r.window_offset = transmit_time - window_start(r.frames[r.channel_frame], r.channel_symbol);
  }

  for (int ant = 0; ant < r.num_ant; ant++) {
    Antenna &a = r.antennas[ant];
    cplx y(0.0, 0.0);
    double path_power = 0.0;
    cplx taps[LOGGED_PATHS];
    const size_t logged_paths = std::min<size_t>(a.paths.size(), LOGGED_PATHS);
    for (size_t i = 0; i < a.paths.size(); i++) {
      const Path &p = a.paths[i];
      path_power += p.amplitude * p.amplitude;
      double turn = std::fmod(p.doppler * n, 1.0);
      cplx tap = std::polar(p.amplitude, p.phase + 2.0 * M_PI * turn);
      if (!p.fading.frequency.empty()) tap *= p.fading.at(n);
      if (i < logged_paths) taps[i] = tap;
      if (p.delay > n) continue;
      cplx x = r.resampling ? interpolate(r, r.tau - p.delay) : r.history[(n - p.delay) % HISTORY];
      y += x * tap;
    }

    // gains after the paths, common to every path
    cplx common(1.0, 0.0);
    for (const PhaseJump &j : r.jumps)
      if (n >= j.start) common *= std::polar(1.0, j.radians);
    for (const Step &s : a.steps)
      if (n >= s.start) common *= std::pow(10.0, s.step_db / 20.0);
    for (const Dropout &d : a.dropouts)
      if (n >= d.start && n < d.start + d.length) common = cplx(0.0, 0.0);
    y *= rotation * common;

    // snr is per carrier, and only 3/4 of the bins carry signal
    double noise_var = path_power * (4.0 / 3.0) * std::pow(10.0, -a.snr_db / 10.0);
    double sigma = std::sqrt(noise_var / 2.0);
    const cplx noise(sigma * r.normal(r.rng), sigma * r.normal(r.rng));
    y += noise;

    // bursts draw their own noise only inside their span, so other runs keep their samples
    for (const Burst &b : a.bursts) {
      if (n < b.start || n >= b.start + b.length) continue;
      if (!b.keep_signal) {
        y = noise;
        common = cplx(0.0, 0.0);
      }
      double burst_sigma = std::sqrt(path_power * std::pow(10.0, b.level_db / 10.0) / 2.0);
      y += cplx(burst_sigma * r.normal(r.rng), burst_sigma * r.normal(r.rng));
    }
    while (a.level_next < a.level_steps.size() && a.level_steps[a.level_next].start <= n)
      a.level_scale *= std::pow(10.0, a.level_steps[a.level_next++].step_db / 20.0);
    y *= a.level_scale;
    common *= a.level_scale;
    for (const Dropout &d : r.zeros)
      if (n >= d.start && n < d.start + d.length) common = cplx(0.0, 0.0);
    for (const Dropout &d : a.zeros)
      if (n >= d.start && n < d.start + d.length) common = cplx(0.0, 0.0);

    if (logging) {
      if (r.window_sum[ant].size() < logged_paths) r.window_sum[ant].resize(logged_paths);
      for (size_t i = 0; i < logged_paths; i++) r.window_sum[ant][i] += taps[i] * common;
    }

    gain_used[ant] = gain_at(a, n, r.gain_settle);
    double amplitude = full_scale * std::pow(10.0, (a.level_db + gain_used[ant]) / 20.0);
    double values[2] = {y.real() * amplitude, y.imag() * amplitude};
    for (int part = 0; part < 2; part++) {
      double v = std::nearbyint(values[part]);
      if (v > high) {
        v = high;
        a.clipped++;
      } else if (v < low) {
        v = low;
        a.clipped++;
      }
      out[ant][part] = static_cast<int>(v);
    }
  }

  for (const Dropout &d : r.zeros)
    if (n >= d.start && n < d.start + d.length)
      for (int ant = 0; ant < r.num_ant; ant++) out[ant][0] = out[ant][1] = 0;
  for (int ant = 0; ant < r.num_ant; ant++)
    for (const Dropout &d : r.antennas[ant].zeros)
      if (n >= d.start && n < d.start + d.length) out[ant][0] = out[ant][1] = 0;

  // gain in 1/16 dB at the converter, so that a receiver model can undo it
  if (r.log) {
    int16_t words[6] = {static_cast<int16_t>(out[0][0]), static_cast<int16_t>(out[0][1]),
                        static_cast<int16_t>(out[1][0]), static_cast<int16_t>(out[1][1]),
                        static_cast<int16_t>(std::lround(16.0 * gain_used[0])),
                        static_cast<int16_t>(std::lround(16.0 * gain_used[1]))};
    fwrite(words, sizeof(words), 1, r.log);
  }

  if (logging) r.window_count++;

  *re0 = out[0][0];
  *im0 = out[0][1];
  *re1 = out[1][0];
  *im1 = out[1][1];
  r.last_lost = false;
  for (const Dropout &d : r.slips)
    if (n >= d.start && n < d.start + d.length) r.last_lost = true;
  r.now++;
}

// From sample `from` on, ADC sample n is taken at transmitter time
// from + (n - from)(1 + ppm 1e-6): a positive offset is a slow receiver clock.
void lgn_model_clock_offset(double ppm, long long from) {
  Radio &r = state();
  r.resampling = true;
  r.tau = static_cast<double>(from);
  r.offset_from = from;
  r.clock_offset = ppm * 1e-6;
}

// every antenna's signal turned by `degrees` from sample `start` on
void lgn_model_phase_jump(long long start, double degrees) {
  state().jumps.push_back(PhaseJump{start, degrees * M_PI / 180.0});
}

// extra noise at `level_db` against the received signal power, over a span
// of one antenna, with the signal itself removed unless kept
void lgn_model_burst(int ant, long long start, long long length, double level_db,
                     int keep_signal) {
  state().antennas[ant].bursts.push_back(Burst{start, length, level_db, keep_signal != 0});
}

// samples of the span are made but never reach the input
void lgn_model_slip(long long start, long long length) {
  state().slips.push_back(Dropout{start, length});
}

// every converter output of the span is zero, noise included, and still reaches the input
void lgn_model_zeros(long long start, long long length) {
  state().zeros.push_back(Dropout{start, length});
}

// the same on one antenna alone
void lgn_model_zeros_ant(int ant, long long start, long long length) {
  state().antennas[ant].zeros.push_back(Dropout{start, length});
}

int lgn_model_pair_lost() { return state().last_lost ? 1 : 0; }

// the queued samples of the last frame are cut after data symbol `sent_data`,
// and the frame's end moves there, while its record keeps every symbol
void lgn_model_truncate_last_frame(int sent_data) {
  Radio &r = state();
  if (r.frames.empty()) return;
  FrameRecord &f = r.frames.back();
  if (sent_data < 0 || sent_data >= f.num_data) return;
  const int64_t cut = f.symbols[sent_data + 2].start;
  const int64_t remove = r.queued_end - cut;
  if (remove <= 0 || remove > static_cast<int64_t>(r.queue.size())) return;
  for (int64_t i = 0; i < remove; i++) r.queue.pop_back();
  r.queued_end = cut;
  f.end = cut;
}

// Logs the true channel of every signaling and data symbol, written beside
// the record. Set it before the first sample.
void lgn_model_channel_log(const char *path) { state().channel_path = path; }

static void write_channel(Radio &r) {
  if (r.channel_path.empty()) return;
  channel_window(r, r.resampling ? r.tau : static_cast<double>(r.now));
  FILE *file = fopen(r.channel_path.c_str(), "wb");
  if (!file) return;
  for (const FrameRecord &f : r.frames) {
    const size_t stride = 1 + static_cast<size_t>(r.num_ant) * lgn::num_active(1 << f.log2n) * 2;
    std::vector<double> values = f.channel;
    if (values.empty()) {
      values.assign(stride * (f.symbols.size() - 1), 0.0);
      for (size_t s = 0; s + 1 < f.symbols.size(); s++) values[s * stride] = -1.0;
    }
    fwrite(values.data(), sizeof(double), values.size(), file);
  }
  fclose(file);
}

void lgn_model_write_record(const char *path) {
  Radio &r = state();
  write_channel(r);
  FILE *file = fopen(path, "w");
  if (!file) return;
  fprintf(file, "{\"num_ant\": %d, \"in_w\": %d, \"samples\": %lld, \"cfo\": %.17g, ",
          r.num_ant, r.in_w, static_cast<long long>(r.now), r.cfo);
  fprintf(file, "\"clock_offset\": %.17g, ", r.resampling ? r.clock_offset : 0.0);
  fprintf(file, "\"cfo_drift\": %.17g, \"drift_from\": %lld, \"frames\": [\n", r.cfo_drift,
          static_cast<long long>(r.drift_from));
  for (size_t i = 0; i < r.frames.size(); i++) {
    const FrameRecord &f = r.frames[i];
    fprintf(file, "{\"log2n\": %d, \"guard\": %d, \"constellation\": %d, \"num_data\": %d, ",
            f.log2n, f.guard, f.constellation, f.num_data);
    fprintf(file, "\"frame_count\": %d, \"header_errors\": %d, \"start\": %lld, \"symbols\": [",
            f.frame_count, f.header_errors, static_cast<long long>(f.start));
    for (size_t s = 0; s < f.symbols.size(); s++) {
      const SymbolRecord &sym = f.symbols[s];
      fprintf(file, "%s{\"start\": %lld, \"carriers\": [", s ? ", " : "",
              static_cast<long long>(sym.start));
      for (size_t j = 0; j < sym.carriers.size(); j++)
        fprintf(file, "%s%d", j ? ", " : "", sym.carriers[j]);
      fprintf(file, "], \"bits\": [");
      for (size_t j = 0; j < sym.bits.size(); j++) fprintf(file, "%s%u", j ? ", " : "", sym.bits[j]);
      fprintf(file, "]}");
    }
    fprintf(file, "]}%s\n", i + 1 < r.frames.size() ? "," : "");
  }
  fprintf(file, "]}\n");
  fclose(file);
}

long long lgn_model_now() { return state().now; }

long long lgn_model_queued_end() { return state().queued_end; }

long long lgn_model_clipped(int ant) { return state().antennas[ant].clipped; }

int lgn_model_num_frames() { return static_cast<int>(state().frames.size()); }

void lgn_model_frame_info(int frame, int *log2n, int *guard, int *constellation,
                          int *num_data, int *frame_count, int *header_errors) {
  if (frame < 0 || frame >= lgn_model_num_frames()) {
    *log2n = *guard = *constellation = *num_data = *frame_count = *header_errors = -1;
    return;
  }
  const FrameRecord &f = state().frames[frame];
  *log2n = f.log2n;
  *guard = f.guard;
  *constellation = f.constellation;
  *num_data = f.num_data;
  *frame_count = f.frame_count;
  *header_errors = f.header_errors;
}

long long lgn_model_frame_start(int frame) {
  return frame >= 0 && frame < lgn_model_num_frames() ? state().frames[frame].start : -1;
}

long long lgn_model_frame_end(int frame) {
  return frame >= 0 && frame < lgn_model_num_frames() ? state().frames[frame].end : -1;
}

// symbol -1 is the preamble, 0 the signaling symbol
long long lgn_model_symbol_start(int frame, int symbol) {
  const SymbolRecord *rec = find_symbol(frame, symbol);
  return rec ? rec->start : -1;
}

int lgn_model_header_bit(int frame, int index) {
  if (frame < 0 || frame >= lgn_model_num_frames() || index < 0) return 0;
  const FrameRecord &f = state().frames[frame];
  return index < static_cast<int>(f.header.size()) ? f.header[index] : 0;
}

int lgn_model_codeword_bit(int frame, int index) {
  if (frame < 0 || frame >= lgn_model_num_frames()) return 0;
  const FrameRecord &f = state().frames[frame];
  return index >= 0 && index < static_cast<int>(f.codeword.size()) ? f.codeword[index] : 0;
}

int lgn_model_sent_bit(int frame, int index) {
  if (frame < 0 || frame >= lgn_model_num_frames()) return 0;
  const FrameRecord &f = state().frames[frame];
  return index >= 0 && index < static_cast<int>(f.sent.size()) ? f.sent[index] : 0;
}

int lgn_model_header_length(int frame) {
  if (frame < 0 || frame >= lgn_model_num_frames()) return 0;
  return static_cast<int>(state().frames[frame].header.size());
}

int lgn_model_data_count(int frame, int symbol) {
  const SymbolRecord *rec = find_symbol(frame, symbol);
  return rec ? static_cast<int>(rec->carriers.size()) : 0;
}

int lgn_model_data_carrier(int frame, int symbol, int index) {
  const SymbolRecord *rec = find_symbol(frame, symbol);
  if (!rec || index < 0 || index >= static_cast<int>(rec->carriers.size())) return -1;
  return rec->carriers[index];
}

int lgn_model_data_bits(int frame, int symbol, int index) {
  const SymbolRecord *rec = find_symbol(frame, symbol);
  if (!rec || index < 0 || index >= static_cast<int>(rec->bits.size())) return 0;
  return static_cast<int>(rec->bits[index]);
}

void lgn_model_data_point(int frame, int symbol, int index, double *re, double *im) {
  const FrameRecord &f = state().frames[frame];
  cplx p = lgn::map_point(f.constellation, static_cast<unsigned>(lgn_model_data_bits(frame, symbol, index)));
  *re = p.real();
  *im = p.imag();
}

// J0 by the trapezoid rule on its integral, exact enough for the self-test
static double bessel_j0(double x) {
  const int steps = 2000;
  double sum = 0.0;
  for (int i = 0; i <= steps; i++) {
    double weight = (i == 0 || i == steps) ? 0.5 : 1.0;
    sum += weight * std::cos(x * std::sin(M_PI * i / steps));
  }
  return sum / steps;
}

// Mean power and autocorrelation of the fading process, averaged over
// realizations and time, against 1 and J0(2 pi fd lag).
int lgn_model_fading_selftest(double *power_out, double *correlation_out, double *j0_out) {
  const double max_doppler = 1600.0 / SAMPLE_RATE;
  const int64_t lag = 2000;  // 2 pi fd lag = 2.01
  const int realizations = 24;
  const int points = 4000;
  const int64_t spacing = 250;
  std::mt19937_64 rng(12345);
  double power = 0.0;
  cplx correlation(0.0, 0.0);
  for (int k = 0; k < realizations; k++) {
    Fading f = make_fading(rng, max_doppler);
    for (int i = 0; i < points; i++) {
      int64_t n = i * spacing;
      cplx a = f.at(n);
      power += std::norm(a);
      correlation += f.at(n + lag) * std::conj(a);
    }
  }
  power /= realizations * points;
  correlation /= realizations * points;
  const double expected = bessel_j0(2.0 * M_PI * max_doppler * lag);
  if (power_out) *power_out = power;
  if (correlation_out) *correlation_out = correlation.real();
  if (j0_out) *j0_out = expected;
  int errors = 0;
  if (std::fabs(power - 1.0) > 0.05) errors++;
  if (std::fabs(correlation.real() - expected) > 0.05 || std::fabs(correlation.imag()) > 0.05)
    errors++;
  return errors;
}

int lgn_model_selftest() {
  int errors = 0;

  errors += lgn_model_fading_selftest(nullptr, nullptr, nullptr);

  // generator, minimal polynomials and encoder
  const std::vector<uint8_t> &g = lgn::bch_generator();
  if (g.size() != 81 || !g[0] || !g[80]) errors++;
  for (int power = 1; power <= 15; power += 2)
    if (lgn::minimal_polynomial(power).size() != 11) errors++;

  std::mt19937 rng(7);
  for (int trial = 0; trial < 4; trial++) {
    bool long_header = trial & 1;
    std::vector<uint8_t> user(long_header ? 122 : 50);
    for (auto &bit : user) bit = rng() & 1;
    lgn::HeaderFields fields{trial % 3, 1 + trial * 60, trial % 3, trial % 3, trial * 1000};
    std::vector<uint8_t> h = lgn::build_header(fields, long_header, user);
    int k = static_cast<int>(h.size());
    if (lgn::crc16(h, k) != 0) errors++;
    std::vector<uint8_t> word = lgn::bch_encode(h);
    if (static_cast<int>(word.size()) != k + 80) errors++;
    for (int s : lgn::bch_syndromes(word))
      if (s) errors++;
    word[k / 2] ^= 1;
    int nonzero = 0;
    for (int s : lgn::bch_syndromes(word)) nonzero += s != 0;
    if (nonzero == 0) errors++;
  }

  // mapping power
  for (int c = 0; c < 3; c++) {
    int m = lgn::bits_per_carrier(c);
    double power = 0.0;
    for (unsigned b = 0; b < (1u << m); b++) power += std::norm(lgn::map_point(c, b));
    if (std::fabs(power / (1u << m) - 1.0) > 1e-9) errors++;
  }

  // transform round trip
  std::vector<cplx> x(256);
  for (int i = 0; i < 256; i++) x[i] = cplx(std::sin(i * 0.37), std::cos(i * 1.3));
  std::vector<cplx> y = x;
  lgn::fft(y, false);
  lgn::fft(y, true);
  for (int i = 0; i < 256; i++)
    if (std::abs(y[i] / 256.0 - x[i]) > 1e-9) errors++;

  // pilot carriers per symbol against the waveform tables
  for (int log2n = 8; log2n <= 10; log2n++) {
    int n = 1 << log2n;
    int active = lgn::num_active(n);
    for (int s = 0; s < 4; s++) {
      int data = 0;
      for (int c = 0; c < active; c++) data += !lgn::is_pilot(c, s, active);
      static const int table[3][2] = {{176, 175}, {352, 351}, {704, 703}};
      int expected = table[log2n - 8][s == 0 ? 0 : 1];
      if (data != expected) errors++;
    }
  }
  return errors;
}

}  // extern "C"
