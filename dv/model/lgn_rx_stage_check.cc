#include "lgn_rx_stage_check.h"

#include <algorithm>
#include <sstream>
#include <unordered_map>

#include "lgn_rx_control.h"
#include "lgn_rx_front.h"

namespace lgn {

namespace {

using lgn_stage::Event;

// field positions looked up once per stream and name, because the names are
// searched by string and the probes send a few million events per run
int index_of(const Event &event, const char *name) {
  static std::unordered_map<const char *, int> cache[lgn_stage::NUM_STREAMS];
  std::unordered_map<const char *, int> &known = cache[event.stream];
  const auto found = known.find(name);
  if (found != known.end()) return found->second;
  const int index = lgn_stage::field_index(event.stream, name);
  known.emplace(name, index);
  return index;
}

int64_t field(const Event &event, const char *name, int64_t fallback = 0) {
  const int index = index_of(event, name);
  return index < 0 ? fallback : event.value[index];
}

bool has(const Event &event, const char *name) { return index_of(event, name) >= 0; }

// an antenna left out of the frame is taken as zero samples that are not clipped
std::vector<FftSample> left_out(const std::vector<FftSample> &samples, int ant_off, int ant) {
  std::vector<FftSample> out = samples;
  if (!((ant_off >> ant) & 1)) return out;
  for (FftSample &sample : out) {
    sample.re = 0;
    sample.im = 0;
    sample.clipped = false;
  }
  return out;
}

int log2_exact(size_t value) {
  int bits = 0;
  while ((size_t(1) << bits) < value) bits++;
  return (size_t(1) << bits) == value ? bits : -1;
}

std::string text(const Event &event) {
  std::ostringstream out;
  out << lgn_stage::stream_name(event.stream) << " cycle " << event.cycle;
  for (int i = 0; i < event.count; i++) {
    out << ' ' << lgn_stage::field_name(event.stream, i) << '=' << event.value[i];
  }
  return out.str();
}

StageHooks &hooks() {
  static StageHooks instance;
  return instance;
}

FftSource &fft_source() {
  static FftSource instance;
  return instance;
}

template <typename T>
using Listeners = std::vector<std::pair<int, std::function<void(const T &)>>>;

Listeners<ChainedReport> &report_listeners() {
  static Listeners<ChainedReport> instance;
  return instance;
}

Listeners<ChainedWindowMove> &move_listeners() {
  static Listeners<ChainedWindowMove> instance;
  return instance;
}

Listeners<ChainedBlock> &block_listeners() {
  static Listeners<ChainedBlock> instance;
  return instance;
}

template <typename T>
bool remove_listener(Listeners<T> &listeners, int handle) {
  for (auto it = listeners.begin(); it != listeners.end(); ++it) {
    if (it->first == handle) {
      listeners.erase(it);
      return true;
    }
  }
  return false;
}

int next_listener = 1;

// clocks of the report walk (Report timing of the pilot estimator)
constexpr long long kPilotWriteDelay = 26;
constexpr long long kMarkDelay = 25;
constexpr long long kPassGap = 81;
constexpr long long kReportDelay = 32;

// window_move_valid follows report_valid by six clocks
constexpr long long kMoveDelay = 6;

// the first difference of any comparison, for the testbench's error
std::string &first_difference() {
  static std::string instance;
  return instance;
}

long long total_mismatches = 0;

}  // namespace

int listen_reports(const std::function<void(const ChainedReport &)> &listener) {
  report_listeners().emplace_back(next_listener, listener);
  return next_listener++;
}

int listen_window_moves(const std::function<void(const ChainedWindowMove &)> &listener) {
  move_listeners().emplace_back(next_listener, listener);
  return next_listener++;
}

int listen_blocks(const std::function<void(const ChainedBlock &)> &listener) {
  block_listeners().emplace_back(next_listener, listener);
  return next_listener++;
}

void stop_listening(int handle) {
  if (remove_listener(report_listeners(), handle)) return;
  if (remove_listener(move_listeners(), handle)) return;
  remove_listener(block_listeners(), handle);
}

void set_stage_hooks(const StageHooks &value) { hooks() = value; }

void set_fft_source(const FftSource &source) { fft_source() = source; }

long long stage_mismatches() { return total_mismatches; }

const std::string &stage_first_difference() { return first_difference(); }

void StageCount::check(bool equal, const std::string &what) {
  compared++;
  if (equal) return;
  mismatches++;
  total_mismatches++;
  if (first.empty()) first = what;
  if (first_difference().empty()) first_difference() = what;
}

StageCheck::StageCheck(int num_ant, int n_max, int in_w)
    : num_ant_(num_ant),
      model_(num_ant, n_max, in_w),
      buffer_(num_ant, n_max),
      own_(num_ant, n_max),
      chained_(num_ant, n_max) {
  first_difference().clear();
  total_mismatches = 0;
}

void StageCheck::set_levels(unsigned snr_low, unsigned phase_jump) {
  own_.estimator.set_levels(snr_low, phase_jump);
  chained_.estimator.set_levels(snr_low, phase_jump);
}

void StageCheck::judge(StageCount &count, bool equal, const std::string &what, int slot, int sym,
                       int kind) {
  if (kind != KIND_DATA) {
    count.check(equal, what);
    return;
  }
  waiting_[std::make_pair(slot & 3, sym)].push_back(Waiting{&count, equal, what});
}

void StageCheck::release(int slot, int sym, bool drop) {
  const auto found = waiting_.find(std::make_pair(slot & 3, sym));
  if (found == waiting_.end()) return;
  if (!drop)
    for (const Waiting &w : found->second) w.count->check(w.equal, w.what);
  waiting_.erase(found);
}

void StageCheck::settle() {
  for (const auto &entry : waiting_)
    for (const Waiting &w : entry.second) w.count->check(w.equal, w.what);
  waiting_.clear();
}

void StageCheck::reset(bool hardware) {
  settle();
  if (hardware) armed_ = true;
  for (Chain *chain : {&own_, &chained_}) {
    if (hardware) {
      chain->estimator.reset();
    } else {
      chain->estimator.clear();
    }
    chain->streams.clear();
    chain->moves.clear();
  }
  in_blocks_.clear();
  jobs_.clear();
  model_job_queue_.clear();
  walks_.clear();
  pilot_writes_[0].clear();
  pilot_writes_[1].clear();
  last_report_ = -1;
  out_.reset();
  done_expected_.clear();
  done_symbols_.clear();

  // passes in flight at a clear still read the descriptors as they stood
  if (hardware) {
    buffer_.clear();
    desc_valid_ = {{false, false, false, false}};
    model_desc_valid_ = {{false, false, false, false}};
  }
}

void StageCheck::model_job(const FftJob &job) {
  model_jobs_ = true;
  model_job_queue_.push_back(job);
}

void StageCheck::model_cut(int bank, int sym) {
  own_.estimator.cut(bank, sym);
  chained_.estimator.cut(bank, sym);
}

void StageCheck::model_level_step() {
  own_.estimator.level_step();
  chained_.estimator.level_step();
}

void StageCheck::model_descriptor(int slot, const SlotDescriptor &desc) {
  model_jobs_ = true;
  model_desc_[slot & 3] = desc;
  model_desc_valid_[slot & 3] = true;
  buffer_.allocate(slot & 3, desc);
}

const SlotDescriptor &StageCheck::descriptor(int slot, bool chained) const {
  return chained && model_jobs_ ? model_desc_[slot & 3] : desc_[slot & 3];
}

FftJob StageCheck::job_of(int slot, int sym, int kind, bool chained) const {
  FftJob job;
  job.slot = slot;
  job.sym = sym;
  job.kind = kind;
  const bool valid = chained && model_jobs_ ? model_desc_valid_[slot] : desc_valid_[slot];
  if (valid) {
    job.shift = descriptor(slot, chained).shift;
    job.ctx = descriptor(slot, chained).ctx;
  }
  return job;
}

void StageCheck::event(const Event &event) {
  // a random start state can show activity before the first reset
  if (!armed_) return;
  switch (event.stream) {
    case lgn_stage::SLOT: {
      const int slot = static_cast<int>(field(event, "slot"));
      SlotDescriptor &d = desc_[slot & 3];
      d.kind = static_cast<int>(field(event, "kind"));
      d.sym = static_cast<int>(field(event, "sym"));
      d.pilot_phase = static_cast<int>(field(event, "pilot_phase"));
      d.exponent[0] = static_cast<int>(field(event, "exp0"));
      d.exponent[1] = static_cast<int>(field(event, "exp1"));
      d.shift = static_cast<int>(field(event, "shift"));
      d.noise_var[0] = static_cast<unsigned>(field(event, "nvar0"));
      d.noise_var[1] = static_cast<unsigned>(field(event, "nvar1"));
      d.bad = field(event, "bad") != 0;
      d.ctx.log2n = static_cast<int>(field(event, "log2n"));
      d.ctx.guard = static_cast<int>(field(event, "guard"));
      d.ctx.constellation = static_cast<int>(field(event, "const"));
      d.ctx.num_data = static_cast<int>(field(event, "num_data"));
      d.ctx.parity = field(event, "parity") != 0;
      if (has(event, "ant_off")) d.ctx.ant_off = static_cast<int>(field(event, "ant_off"));
      desc_valid_[slot & 3] = true;
      if (!model_jobs_) buffer_.allocate(slot & 3, d);
      break;
    }
    case lgn_stage::JOB: {
      FftJob job;
      job.slot = static_cast<int>(field(event, "slot"));
      job.kind = static_cast<int>(field(event, "kind"));
      job.sym = static_cast<int>(field(event, "sym"));
      job.start = static_cast<uint32_t>(field(event, "start"));
      job.shift = static_cast<int>(field(event, "shift"));
      job.ctx.log2n = static_cast<int>(field(event, "log2n"));
      job.ctx.guard = static_cast<int>(field(event, "guard"));
      job.ctx.constellation = static_cast<int>(field(event, "const"));
      job.ctx.num_data = static_cast<int>(field(event, "num_data"));
      job.ctx.parity = field(event, "parity") != 0;
      if (has(event, "half")) job.half = field(event, "half") != 0;
      if (has(event, "ant_off")) job.ctx.ant_off = static_cast<int>(field(event, "ant_off"));
      jobs_.push_back(job);
      break;
    }
    case lgn_stage::FFT_IN:
      fft_in(event);
      break;
    case lgn_stage::CHEST_REQ:
      request(event);
      break;
    case lgn_stage::FFT_OUT:
      fft_out(event);
      break;
    case lgn_stage::FFT_DONE:
      done(event);
      break;
    case lgn_stage::INT_CFO:
    case lgn_stage::XCORR: {
      if (event.stream == lgn_stage::XCORR && field(event, "op") != 1) break;
      const bool ok = field(event, "ok") != 0;
      const int offset = static_cast<int>(field(event, "offset"));

      // the chained path takes the front end model's results where there is one
      IntCfoResult integer{ok, offset};
      XcorrResult correlation;
      correlation.ok = ok;
      correlation.offset = offset;
      if (event.stream == lgn_stage::INT_CFO) {
        front_integer_result(static_cast<int>(field(event, "slot")),
                             static_cast<int>(field(event, "log2n")), integer);
        own_.estimator.int_cfo(ok, offset);
        chained_.estimator.int_cfo(integer.ok, integer.offset);
      } else {
        XcorrResult model;
        if (front_xcorr_result(model) && model.specified) correlation = model;
        own_.estimator.xcorr(ok, offset);
        chained_.estimator.xcorr(correlation.ok, correlation.offset);
      }
      break;
    }
    case lgn_stage::PILOT:
      report_time(event);
      pilot(event, own_, report, window);
      pilot(event, chained_, chained_report, chained_window);
      break;
    case lgn_stage::WINDOW:
      window_move(event, own_, window);
      window_move(event, chained_, chained_window);
      break;
    case lgn_stage::PASS: {
      // The slot can be allocated again, and a new block written into the
      // model's buffer, while the pass's last beats wait for their estimates,
      // so the data are taken when the pass is issued.
      const int slot = static_cast<int>(field(event, "slot")) & 3;
      pass_exponent_[slot][0] = buffer_.desc(slot).exponent[0];
      pass_exponent_[slot][1] = buffer_.desc(slot).exponent[1];
      pass_log2n_[slot] = static_cast<int>(field(event, "log2n"));
      const int n = 1 << pass_log2n_[slot];
      for (int a = 0; a < num_ant_; a++) {
        pass_data_[slot][a][0].resize(n);
        pass_data_[slot][a][1].resize(n);
        for (int bin = 0; bin < n; bin++) {
          pass_data_[slot][a][0][bin] = buffer_.re(slot, a, bin);
          pass_data_[slot][a][1][bin] = buffer_.im(slot, a, bin);
        }
      }
      break;
    }
    case lgn_stage::CHEST:
      symbol(event);
      if (field(event, "pass") == 0) {
        chest(event, own_, stream);
        chest(event, chained_, chained_stream);
      }
      break;
    default:
      break;
  }
}

void StageCheck::fft_in(const Event &event) {
  if (field(event, "index") == 0) {
    InBlock block;
    block.slot = static_cast<int>(field(event, "slot"));
    block.sym = static_cast<int>(field(event, "sym"));
    block.kind = static_cast<int>(field(event, "kind"));
    block.ant = static_cast<int>(field(event, "ant"));
    block.exponent = static_cast<int>(field(event, "exponent"));
    block.raw = has(event, "tag");
    while (!jobs_.empty() && !(jobs_.front().slot == block.slot && jobs_.front().sym == block.sym &&
                               jobs_.front().kind == block.kind)) {
      jobs_.pop_front();
    }
    if (!jobs_.empty()) {
      block.start = jobs_.front().start;
      block.log2n = jobs_.front().ctx.log2n;
      block.half = jobs_.front().half;
      block.ant_off = jobs_.front().ctx.ant_off;
      if (block.ant == num_ant_ - 1) jobs_.pop_front();
    } else {
      block.start = static_cast<uint32_t>(field(event, "sidx"));
      window_start.check(false, "input block with no job: " + text(event));
    }
    block.chained_start = block.start;
    block.chained_half = block.half;
    block.chained_ant_off = block.ant_off;
    if (model_jobs_) {
      auto &queue = model_job_queue_;
      while (!queue.empty() &&
             !(queue.front().slot == block.slot && queue.front().sym == block.sym &&
               queue.front().kind == block.kind)) {
        queue.pop_front();
      }
      if (!queue.empty()) {
        block.chained_start = queue.front().start;
        block.chained_half = queue.front().half;
        block.chained_ant_off = queue.front().ctx.ant_off;
        if (block.ant == num_ant_ - 1) queue.pop_front();
      } else {
        front_input.check(false, "input block with no job of the sequencer model: " + text(event));
      }
    }
    in_blocks_.push_back(block);
  }
  if (in_blocks_.empty()) return;
  InBlock &block = in_blocks_.back();
  // a half job reads the second half of its window twice
  const uint32_t index = static_cast<uint32_t>(field(event, "index"));
  const uint32_t half_n = block.half ? (1u << block.log2n) / 2 : 0;
  const uint32_t sidx = block.half ? block.start + half_n + index % half_n : block.start + index;
  window_start.check(sidx == static_cast<uint32_t>(field(event, "sidx")),
                     "sample read outside the job's window: " + text(event));
  block.re.push_back(static_cast<int>(field(event, "re")));
  block.im.push_back(static_cast<int>(field(event, "im")));
  block.saturated = block.saturated || field(event, "sat") != 0;
  if (block.raw) {
    FftSample sample;
    sample.re = static_cast<int>(field(event, "raw_re"));
    sample.im = static_cast<int>(field(event, "raw_im"));
    sample.tag = static_cast<int>(field(event, "tag"));
    block.samples.push_back(sample);
  }
}

void StageCheck::fft_out(const Event &event) {
  if (!out_ || out_->position >= out_->expected.size()) {
    if (in_blocks_.empty()) {
      fft.check(false, "output block with no input block: " + text(event));
      return;
    }
    out_.reset(new OutBlock());
    out_->in = in_blocks_.front();
    in_blocks_.pop_front();
    const InBlock &in = out_->in;
    out_->in_order = in.slot == field(event, "slot") && in.sym == field(event, "sym") &&
                     in.ant == field(event, "ant");
    const int log2n = log2_exact(in.re.size());
    FftBlock &expected = out_->expected;
    expected.ant = in.ant;
    expected.log2n = log2n < 0 ? 0 : log2n;
    expected.re = in.re;
    expected.im = in.im;
    expected.exponent = in.exponent;
    bool saturated = in.saturated;

    // compensation from the raw samples, when the probe carries them
    if (in.raw && log2n >= 0) {
      std::vector<int> re, im;
      bool comp_sat = false;
      model_.compensate(left_out(in.samples, in.ant_off, in.ant), re, im, comp_sat);
      for (size_t k = 0; k < re.size(); k++) {
        std::ostringstream what;
        what << "compensation sym " << in.sym << " ant " << in.ant << " sample " << k << ": design "
             << in.re[k] << ',' << in.im[k] << " model " << re[k] << ',' << im[k];
        compensation.check(re[k] == in.re[k] && im[k] == in.im[k], what.str());
      }
      const int exponent = model_.exponent(log2n, in.samples[0].tag);
      block_exponent.check(exponent == in.exponent && comp_sat == in.saturated,
                         "block exponent or saturation of the compensation, sym " +
                             std::to_string(in.sym));
      expected.exponent = exponent;
      saturated = comp_sat;
    }
    if (log2n < 0) {
      fft.check(false, "input block of " + std::to_string(in.re.size()) + " samples");
    } else {
      model_.transform(log2n, expected.re, expected.im, saturated);
    }
    expected.saturated = saturated;
    expected.gap = log2n >= 0 && RxFft::gap_check(in.re, in.im);
    expected.bin.resize(expected.re.size());
    for (int t = 0; t < expected.size(); t++) expected.bin[t] = RxFft::bit_reverse(t, log2n);

    // the chained path starts from the front-end model where there is one
    FftBlock &chained = out_->chained;
    std::vector<FftSample> source;
    const uint32_t first_read =
        in.chained_start + (in.chained_half && log2n > 0 ? (1u << log2n) / 2 : 0u);
    const bool sourced = log2n >= 0 && fft_source() &&
                         fft_source()(in.ant, first_read, 1 << log2n, source) &&
                         source.size() == in.re.size();
    if (sourced && in.raw) {
      for (size_t k = 0; k < source.size(); k++) {
        const FftSample &model = source[k];
        const FftSample &design = in.samples[k];
        std::ostringstream what;
        what << "front-end model's fft input, sym " << in.sym << " ant " << in.ant << " sample "
             << k << ": design " << design.re << ',' << design.im << " tag " << design.tag
             << ", model " << model.re << ',' << model.im << " tag " << model.tag;
        judge(front_input, model.re == design.re && model.im == design.im && model.tag == design.tag,
              what.str(), in.slot, in.sym, in.kind);
      }
    }
    bool overrange = false;
    if (sourced) {
      source = left_out(source, in.chained_ant_off, in.ant);
      chained = model_.block(in.ant, log2n, source);
      std::vector<int> re, im;
      std::vector<bool> clamped;
      bool clamp = false;
      model_.compensate(source, re, im, clamp, &clamped);
      int count = 0;
      for (size_t k = 0; k < source.size(); k++) count += source[k].clipped || clamped[k];
      overrange = count >= (1 << log2n) / 4;
    } else {
      chained = expected;
    }

    if (in.ant == 0) {
      job_done_ = FftDone();
      job_done_.slot = in.slot;
    }
    job_done_.exponent[in.ant] = chained.exponent;
    job_done_.gap[in.ant] = chained.gap;
    job_done_.saturated = job_done_.saturated || chained.saturated;
    job_done_.overrange[in.ant] = overrange;
    if (in.ant == num_ant_ - 1) {
      done_expected_.push_back(job_done_);
      done_symbols_.push_back(std::make_pair(in.sym, in.kind));
      if (job_done_.saturated) saturated_jobs++;
    }
    if (expected.size() == 0) return;
  }

  OutBlock &block = *out_;
  const int t = block.position++;
  const FftBlock &expected = block.expected;
  const int bin = static_cast<int>(field(event, "bin"));
  const int re = static_cast<int>(field(event, "re"));
  const int im = static_cast<int>(field(event, "im"));
  const int exponent = static_cast<int>(field(event, "exponent"));
  std::ostringstream what;
  what << "fft sym " << block.in.sym << " ant " << block.in.ant << " position " << t << " bin "
       << bin << ": design " << re << ',' << im << " exp " << exponent << ", model "
       << expected.re[t] << ',' << expected.im[t] << " exp " << expected.exponent;
  const bool last = t == expected.size() - 1;
  const bool markers = !has(event, "first") || ((field(event, "first") != 0) == (t == 0) &&
                                                (field(event, "last") != 0) == last);
  if (!block.in_order) what << ", block out of the input order";
  fft.check(bin == expected.bin[t] && re == expected.re[t] && im == expected.im[t] &&
                exponent == expected.exponent && markers && block.in_order,
            what.str());

  // both pilot estimators snoop the block
  FftJob job = job_of(block.in.slot, block.in.sym, block.in.kind, false);
  FftJob chained_fields = job_of(block.in.slot, block.in.sym, block.in.kind, true);
  if (has(event, "parity")) {
    job.shift = static_cast<int>(field(event, "shift"));
    job.ctx.log2n = static_cast<int>(field(event, "log2n"));
    job.ctx.guard = static_cast<int>(field(event, "guard"));
    job.ctx.num_data = static_cast<int>(field(event, "num_data"));
    job.ctx.parity = field(event, "parity") != 0;
  }

  const FftBlock &chained = block.chained;
  if (t == 0) {
    own_.estimator.block_gap(block.in.ant, expected.gap);
    chained_.estimator.block_gap(block.in.ant, chained.gap);
  }
  if (last) {
    buffer_.write_block(block.in.slot, chained);
    if (hooks().block) hooks().block(block.in.slot, chained);
    if (!block_listeners().empty()) {
      ChainedBlock given;
      given.cycle = event.cycle;
      given.slot = block.in.slot;
      given.sym = block.in.sym;
      given.kind = block.in.kind;
      given.block = chained;
      for (const auto &listener : block_listeners()) listener.second(given);
    }
    if (block.in.ant == num_ant_ - 1) {
      buffer_.done(job_done_);
      if (hooks().done) hooks().done(job_done_);
    }
  }
  // pilot memory writes and the symbol's mark, which time the report walk
  if (block.in.kind != KIND_PREAMBLE && job.ctx.log2n > 0) {
    const int n = 1 << job.ctx.log2n;
    const int k = bin >= n / 2 ? bin - n : bin;
    const int c = k + 3 * n / 8;
    const int phase = block.in.sym % 4;
    const int bank = job.ctx.parity ? 1 : 0;
    if (c > 0 && c < 3 * n / 4 && c % 12 == 3 * phase) {
      pilot_writes_[bank].insert(event.cycle + kPilotWriteDelay);
    }
    if (last && block.in.ant == num_ant_ - 1) {
      Walk walk;
      walk.mark = event.cycle + kMarkDelay;
      walk.bank = bank;
      walk.phase = phase;
      walk.log2n = job.ctx.log2n;
      walks_.push_back(walk);
    }
  }

  job.half = block.in.half;
  chained_fields.half = block.in.chained_half;
  if (last && block.in.ant == num_ant_ - 1) {
    const int over = (job_done_.overrange[0] ? 1 : 0) | (job_done_.overrange[1] ? 2 : 0);
    own_.estimator.block_range(over);
    chained_.estimator.block_range(over);
  }
  own_.estimator.fft_beat(job, block.in.ant, bin, re, im, exponent, last);
  if (!model_jobs_) chained_fields = job;
  chained_.estimator.fft_beat(chained_fields, block.in.ant, chained.bin[t], chained.re[t],
                              chained.im[t], chained.exponent, last);
}

void StageCheck::done(const Event &event) {
  if (done_expected_.empty()) {
    fft_done.check(false, "completion with no job: " + text(event));
    return;
  }
  const FftDone expected = done_expected_.front();
  done_expected_.pop_front();
  std::pair<int, int> symbol(0, KIND_DATA + 1);
  if (!done_symbols_.empty()) {
    symbol = done_symbols_.front();
    done_symbols_.pop_front();
  }
  std::ostringstream what;
  what << "completion: " << text(event) << ", model slot " << expected.slot << " exp "
       << expected.exponent[0] << ' ' << expected.exponent[1] << " sat " << expected.saturated;
  if (expected.saturated) predictions().count(COUNT_FFT_SAT, event.cycle);
  judge(fft_done,
        field(event, "slot") == expected.slot && field(event, "exp0") == expected.exponent[0] &&
            (num_ant_ < 2 || field(event, "exp1") == expected.exponent[1]) &&
            (field(event, "sat") != 0) == expected.saturated,
        what.str(), expected.slot, symbol.first, symbol.second);
}

void StageCheck::symbol(const Event &event) {
  const int slot = static_cast<int>(field(event, "slot")) & 3;
  const int log2n = pass_log2n_[slot];
  const int n = 1 << log2n;
  const int carrier = static_cast<int>(field(event, "carrier"));
  const int bin = ((carrier - 3 * n / 8) % n + n) % n;
  const int *exponent = pass_exponent_[slot];
  auto value = [&](int ant, int part) {
    const std::vector<int> &data = pass_data_[slot][ant][part];
    if (bin < static_cast<int>(data.size())) return data[bin];
    return part ? buffer_.im(slot, ant, bin) : buffer_.re(slot, ant, bin);
  };
  bool equal = field(event, "y0_re") == value(0, 0) && field(event, "y0_im") == value(0, 1) &&
               field(event, "y_exp0") == exponent[0];
  if (num_ant_ > 1) {
    equal = equal && field(event, "y1_re") == value(1, 0) &&
            field(event, "y1_im") == value(1, 1) && field(event, "y_exp1") == exponent[1];
  }
  std::ostringstream what;
  what << "symbol buffer: " << text(event) << ", model " << value(0, 0) << ',' << value(0, 1);
  if (num_ant_ > 1) what << ' ' << value(1, 0) << ',' << value(1, 1);
  what << " exp " << exponent[0] << ' ' << exponent[1];
  symbols.check(equal, what.str());
}

void StageCheck::window_move(const Event &event, Chain &chain, StageCount &count) {
  if (chain.moves.empty()) {
    count.check(false, "window move the model did not request: " + text(event));
    return;
  }
  const Chain::Move expected = chain.moves.front();
  chain.moves.pop_front();
  std::ostringstream what;
  what << "window move: " << text(event) << ", model later " << expected.later << " in cycle "
       << expected.cycle;
  count.check(expected.later == (field(event, "later") != 0) && expected.cycle == event.cycle,
              what.str());
}

void StageCheck::pilot(const Event &event, Chain &chain, StageCount &count, StageCount &moves) {
  PilotReport r;
  WindowMove move;
  if (!chain.estimator.report(r, &move)) {
    count.check(false, "report the model did not form: " + text(event));
    return;
  }
  if (&chain == &own_) {
    bad_reports += r.bad;
    jump_reports += r.jump;
  }
  std::ostringstream what;
  what << "report: " << text(event) << ", model slot " << r.slot << " sym " << r.sym << " bad "
       << r.bad << " jump " << r.jump << " cpe " << r.cpe << " slope " << r.slope << " snr "
       << r.snr << " nvar " << r.noise_var[0] << ' ' << r.noise_var[1];
  const bool equal =
      field(event, "slot") == r.slot && field(event, "sym") == r.sym &&
      (field(event, "bad") != 0) == r.bad && (field(event, "jump") != 0) == r.jump &&
      field(event, "cpe") == r.cpe && field(event, "slope") == r.slope &&
      field(event, "snr") == r.snr && field(event, "nvar0") == r.noise_var[0] &&
      (num_ant_ < 2 || field(event, "nvar1") == r.noise_var[1]);
  // the report of a symbol at or past a cut comes from a window that may
  // have been overwritten, so neither it nor its block is compared
  const bool past_cut = chain.estimator.last_report_past_cut();
  if (&chain == &own_) release(r.slot, r.sym, past_cut);
  if (!past_cut) count.check(equal, what.str());

  if (!chain.moves.empty()) {
    moves.check(false, "window move the design did not request before report of sym " +
                           std::to_string(r.sym));
    chain.moves.clear();
  }
  const long long cycle = &chain == &chained_ ? report_cycle_ : event.cycle;
  if (move.valid) chain.moves.push_back(Chain::Move{move.later, cycle + kMoveDelay});

  // the chained results go on to the back end and the other models
  if (&chain != &chained_) return;
  buffer_.report(r.slot, r.noise_var.data(), r.bad);
  if (hooks().report) hooks().report(r);
  ChainedReport chained;
  chained.cycle = cycle;
  chained.report = r;
  chained.equal = equal;
  for (const auto &listener : report_listeners()) listener.second(chained);
  if (!move.valid) return;
  ChainedWindowMove request;
  request.report_cycle = cycle;
  request.cycle = cycle + kMoveDelay;
  request.sym = r.sym;
  request.slot = r.slot;
  request.later = move.later;
  for (const auto &listener : move_listeners()) listener.second(request);
}

// Clock of a walk's report. A read is refused in every clock with a pilot
// write to the same bank and presented again in the next.
long long StageCheck::walk_end(const Walk &walk, long long start) const {
  const std::set<long long> &writes = pilot_writes_[walk.bank];
  const auto grant = [&writes](long long clock) {
    while (writes.count(clock)) clock++;
    return clock;
  };
  const int positions = (1 << walk.log2n) / 16 - (walk.phase == 0 ? 1 : 0);
  const int spacing = 2 + 6 * num_ant_ + std::max(0, 5 - 3 * num_ant_);

  // first pass, a column read and the read of the column before it
  long long presented = start + 1;
  for (int i = 0; i < positions; i++) {
    const long long column = grant(presented);
    const long long before = grant(column + 2);
    presented = before + 2 + 3 * num_ant_;
  }

  // second pass, then the report
  presented += kPassGap;
  for (int i = 0; i < positions; i++) presented = grant(presented) + spacing;
  return presented + kReportDelay;
}

// The chained report carries the model's clock, and is handed on when the
// design's report of the same symbol arrives.
void StageCheck::report_time(const Event &event) {
  report_cycle_ = event.cycle;
  if (walks_.empty()) {
    report_clock.check(false, "report with no symbol marked: " + text(event));
  } else {
    const Walk walk = walks_.front();
    walks_.pop_front();

    // a symbol marked while a walk runs waits for that walk's report
    const long long start = std::max(walk.mark, last_report_);
    const long long expected = walk_end(walk, start);
    std::ostringstream what;
    what << "report clock: " << text(event) << ", model cycle " << expected << " (mark "
         << walk.mark << ", walk from " << start << ")";
    report_clock.check(expected == event.cycle, what.str());
    report_cycle_ = expected;
  }
  last_report_ = report_cycle_;

  // no later walk starts before this report
  for (auto &writes : pilot_writes_)
    writes.erase(writes.begin(), writes.lower_bound(report_cycle_));
}

void StageCheck::request(const Event &event) {
  const int slot = static_cast<int>(field(event, "slot"));
  const int sym = static_cast<int>(field(event, "sym"));
  requests_seen_ = true;
  time_interp.check(field(event, "time_interp") == time_interp_,
                    "TIME_INTERP from the register writes differs: " + text(event));
  // a cut frame's requests carry the last transformed symbol in place of L
  for (Chain *chain : {&own_, &chained_}) {
    SlotDescriptor desc = descriptor(slot, chain == &chained_);
    if (has(event, "num_data")) desc.ctx.num_data = static_cast<int>(field(event, "num_data"));
    if (has(event, "shift")) desc.shift = static_cast<int>(field(event, "shift"));
    chain->streams[std::make_pair(slot, sym)] = chain->estimator.stream(sym, desc, time_interp_);
  }
  const SlotDescriptor &desc = desc_[slot & 3];
  if (hooks().stream) hooks().stream(slot, sym, chained_.streams[std::make_pair(slot, sym)]);
  if (time_interp_ == 0 && desc.kind == KIND_DATA) streams_without_interp++;
}

void StageCheck::chest(const Event &event, Chain &chain, StageCount &count) {
  const int slot = static_cast<int>(field(event, "slot"));
  const int sym = static_cast<int>(field(event, "sym"));
  const int carrier = static_cast<int>(field(event, "carrier"));
  const auto key = std::make_pair(slot, sym);
  if (carrier == 0 && !requests_seen_) {
    chain.streams[key] = chain.estimator.stream(sym, descriptor(slot, &chain == &chained_),
                                                time_interp_);
    if (&chain == &own_ && time_interp_ == 0 && desc_[slot & 3].kind == KIND_DATA)
      streams_without_interp++;
  }
  const auto found = chain.streams.find(key);
  if (found == chain.streams.end() || carrier >= static_cast<int>(found->second.size())) {
    count.check(false, "estimate beat with no planned stream: " + text(event));
    return;
  }
  const ChestBeat &b = found->second[carrier];
  std::ostringstream what;
  what << "estimate: " << text(event) << ", model exp " << b.exponent << " pilot " << b.pilot
       << " h " << b.h[0].re << ',' << b.h[0].im << ' ' << b.h[1].re << ',' << b.h[1].im;
  count.check(field(event, "exponent") == b.exponent && (field(event, "pilot") != 0) == b.pilot &&
                  field(event, "h0_re") == b.h[0].re && field(event, "h0_im") == b.h[0].im &&
                  (num_ant_ < 2 ||
                   (field(event, "h1_re") == b.h[1].re && field(event, "h1_im") == b.h[1].im)),
              what.str());
  if (b.last) chain.streams.erase(found);
}

long long StageCheck::summary(FILE *file) const {
  const std::pair<const char *, const StageCount *> rows[] = {
      {"fft input windows", &window_start},
      {"fft input from the front-end model", &front_input},
      {"fft compensation values", &compensation},
      {"fft block exponents and clamps of the compensation", &block_exponent},
      {"fft output beats", &fft},
      {"fft completions", &fft_done},
      {"pilot reports on the design's fft output", &report},
      {"pilot report clocks", &report_clock},
      {"window moves", &window},
      {"window moves of the chained delay tracking", &chained_window},
      {"estimate beats on the design's fft output", &stream},
      {"pilot reports on the model's fft output", &chained_report},
      {"estimate beats on the model's fft output", &chained_stream},
      {"symbol buffer reads of the passes", &symbols},
      {"TIME_INTERP at estimate requests", &time_interp},
  };
  long long total = 0;
  long long compared = 0;
  for (const auto &row : rows) {
    fprintf(file, "model stage %s: %lld compared, %lld mismatches\n", row.first,
            row.second->compared, row.second->mismatches);
    if (!row.second->first.empty()) fprintf(file, "  first: %s\n", row.second->first.c_str());
    total += row.second->mismatches;
    compared += row.second->compared;
  }
  fprintf(file, "model stages: %lld values compared, %lld mismatches%s%s\n", compared, total,
          first_difference().empty() ? "" : ", first: ", first_difference().c_str());
  fprintf(file,
          "model stage runs saw %lld saturated jobs, %lld preamble seeds, %lld bad and %lld jump "
          "reports, %lld data streams without time interpolation\n",
          saturated_jobs, own_.estimator.seen().seeds, bad_reports, jump_reports,
          streams_without_interp);
  const PilotEstimator::Seen &seen = own_.estimator.seen();
  fprintf(file,
          "model stage runs saw %lld extrapolated phases, %lld holds turned with a bias, %lld "
          "reports with the residual across time, %lld data streams chosen linear and %lld "
          "chosen without time interpolation\n",
          seen.extrapolated, seen.biased, seen.by_time, seen.chosen_linear, seen.chosen_none);
  fprintf(file, "model stage runs saw %lld streams with pilots turned for the delay drift\n",
          seen.drifted);
  return total;
}

}  // namespace lgn

namespace {

std::unique_ptr<lgn::StageCheck> &stage_check() {
  static std::unique_ptr<lgn::StageCheck> instance;
  return instance;
}

int stage_handle = 0;

}  // namespace

namespace lgn {

void chained_job(long long, const FftJob &job) {
  if (stage_check()) stage_check()->model_job(job);
}

void chained_descriptor(long long, int slot, const SlotDescriptor &desc) {
  if (stage_check()) stage_check()->model_descriptor(slot, desc);
}

void chained_cut(long long, int bank, int sym) {
  if (stage_check()) stage_check()->model_cut(bank, sym);
}

void chained_level_step(long long) {
  if (stage_check()) stage_check()->model_level_step();
}

}  // namespace lgn

extern "C" {

// Subscribes the stage comparison to the probes. The testbench must call
// lgn_stage_pkg::refresh() after this when the run has already started.
void lgn_rx_stage_check_start(int num_ant, int n_max, int in_w, int time_interp, int snr_low,
                              int phase_jump) {
  if (stage_handle) lgn_stage::unsubscribe(stage_handle);
  stage_check().reset(new lgn::StageCheck(num_ant, n_max, in_w));
  stage_check()->set_time_interp(time_interp);
  stage_check()->set_levels(static_cast<unsigned>(snr_low), static_cast<unsigned>(phase_jump));
  stage_handle = lgn_stage::subscribe([](const lgn_stage::Event &event) {
    if (stage_check()) stage_check()->event(event);
  });
}

void lgn_rx_stage_check_config(int time_interp, int snr_low, int phase_jump) {
  if (!stage_check()) return;
  stage_check()->set_time_interp(time_interp);
  stage_check()->set_levels(static_cast<unsigned>(snr_low), static_cast<unsigned>(phase_jump));
}

void lgn_rx_stage_check_reset(int hardware) {
  if (stage_check()) stage_check()->reset(hardware != 0);
}

// mismatches so far, and the first of them
int lgn_rx_stage_check_mismatches() {
  const long long total = lgn::stage_mismatches();
  return total > 0x7fffffff ? 0x7fffffff : static_cast<int>(total);
}

const char *lgn_rx_stage_check_first() { return lgn::stage_first_difference().c_str(); }

// data streams chosen linear (which 0) or without time interpolation (1), and
// those without at data symbol sym (2), with TIME_INTERP 2 or 3
long long lgn_rx_stage_check_choices(int which, int sym) {
  if (!stage_check()) return -1;
  const lgn::PilotEstimator::Seen &seen = stage_check()->choices();
  switch (which) {
    case 0: return seen.chosen_linear;
    case 1: return seen.chosen_none;
    case 2: return seen.none_at[sym & 255];
    default: return -1;
  }
}

int lgn_rx_stage_check_finish() {
  if (!stage_check()) return 0;
  stage_check()->settle();
  const long long total = stage_check()->summary(stdout);
  fflush(stdout);
  return total > 0x7fffffff ? 0x7fffffff : static_cast<int>(total);
}

}  // extern "C"
