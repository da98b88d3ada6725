#include "lgn_rx_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "lgn_header_model.h"
#include "lgn_rx_front_stage.h"
#include "lgn_rx_seq.h"
#include "lgn_rx_stage_check.h"
#include "lgn_stage_sink.h"
#include "lgn_waveform.h"

namespace lgn {

namespace {

int header_field(const std::vector<uint8_t> &bits, int first, int width) {
  int value = 0;
  for (int i = 0; i < width; i++) value = (value << 1) | bits[first + i];
  return value;
}

std::string describe(const OutBeat &b) {
  char text[160];
  std::snprintf(text, sizeof(text),
                "sym %d carrier %d llr %d %d %d %d %d %d csi %d const %d start %d erase %d last %d "
                "end %d",
                b.sym, b.carrier, b.llr[0], b.llr[1], b.llr[2], b.llr[3], b.llr[4], b.llr[5], b.csi,
                b.constellation, b.frame_start, b.erasure, b.last, b.end_status);
  return text;
}

bool same(const OutBeat &a, const OutBeat &b) {
  for (int lane = 0; lane < 6; lane++)
    if (a.llr[lane] != b.llr[lane]) return false;
  return a.sym == b.sym && a.carrier == b.carrier && a.csi == b.csi &&
         a.constellation == b.constellation && a.frame_start == b.frame_start &&
         a.erasure == b.erasure && a.last == b.last && a.end_status == b.end_status;
}

}  // namespace

void RxModel::build(int num_ant, int n_max) {
  num_ant_ = num_ant;
  n_max_ = n_max;
  buffer_re_.assign(4 * 2, std::vector<int>(n_max, 0));
  buffer_im_.assign(4 * 2, std::vector<int>(n_max, 0));
  rx_sequencer().build(num_ant, n_max);
  hardware_reset();

  // slots and pass counts from the sequencer model
  if (!listening_) {
    listening_ = true;
    rx_sequencer().listen_descriptors(
        [this](long long cycle, int slot, const SlotDescriptor &desc) {
          descriptor_write(slot, desc, cycle);
        });
    rx_sequencer().listen_passes([this](long long, const SeqPass &pass) {
      if (pass.pass != 0) return;
      pass_iterations_[pass.slot & 3] = pass.iterations;
      pass_erase_[pass.slot & 3] = pass.erase;
    });
  }
  if (probe_handle_ < 0)
    probe_handle_ = lgn_stage::subscribe([this](const lgn_stage::Event &e) { probe_event(e); });

  // the FFT and the pilot estimator of the model, chained on the design's FFT input
  StageHooks hooks;
  hooks.block = [this](int slot, const FftBlock &block) {
    for (int t = 0; t < block.size(); t++)
      symbol_bin(slot, block.ant, block.bin[t], block.re[t], block.im[t]);
  };
  hooks.done = [this](const FftDone &done) {
    exponent_update(done.slot, done.exponent[0], done.exponent[1], -1);
    rx_sequencer().fft_flags(done.slot, done.overrange);
  };
  hooks.report = [this](const PilotReport &report) {
    if (!chained_estimates_) return;
    report_update(report.slot, report.noise_var[0], report.noise_var[1], report.bad, -1);
  };
  hooks.stream = [this](int slot, int sym, const std::vector<ChestBeat> &stream) {
    if (!chained_estimates_) return;
    estimate_request(slot, sym);
    for (const ChestBeat &c : stream) {
      EstimateBeat b;
      b.carrier = c.carrier;
      for (int a = 0; a < 2; a++) {
        b.h_re[a] = c.h[a].re;
        b.h_im[a] = c.h[a].im;
      }
      b.exponent = c.exponent;
      b.pilot = c.pilot;
      b.last = c.last;
      estimate_beat(b);
    }
  };
  set_stage_hooks(hooks);
  chained_ = true;

  // the FFT model's input from the front end model rather than the fft_in probe
  set_front_block_hook([this](const FrontBlock &block) {
    if (front_blocks_.size() >= 32) front_blocks_.erase(front_blocks_.begin());
    front_blocks_[{block.ant, block.start}] = block.beats;
  });
  set_fft_source([this](int ant, uint32_t start, int length, std::vector<FftSample> &out) {
    const auto found = front_blocks_.find({ant, start});
    if (found == front_blocks_.end() || static_cast<int>(found->second.size()) < length)
      return false;
    out.resize(length);
    for (int i = 0; i < length; i++) {
      out[i].re = found->second[i].re;
      out[i].im = found->second[i].im;
      out[i].tag = found->second[i].tag;
      out[i].clipped = found->second[i].clipped;
    }
    front_blocks_.erase(found);
    counts_.front_blocks++;
    return true;
  });
}

// Until the front end and the pilot estimator are modelled, the back end takes
// the symbol buffer, the descriptors and pass 0's estimate from the probes.
void RxModel::probe_event(const lgn_stage::Event &e) {
  using namespace lgn_stage;
  // field positions looked up once per name, since the probes call this every clock
  static std::vector<std::pair<const char *, int>> positions[NUM_STREAMS];
  auto field = [&](const char *name) {
    int index = -1;
    bool known = false;
    for (const auto &p : positions[e.stream])
      if (p.first == name) {
        index = p.second;
        known = true;
        break;
      }
    if (!known) {
      index = field_index(e.stream, name);
      positions[e.stream].push_back({name, index});
    }
    return index < 0 ? 0 : static_cast<int>(e[index]);
  };
  switch (e.stream) {
    case FFT_OUT:
      if (chained_) break;
      symbol_bin(field("slot"), field("ant"), field("bin"), field("re"), field("im"));
      break;
    case FFT_DONE:
      if (chained_) break;
      exponent_update(field("slot"), field("exp0"), field("exp1"), e.cycle);
      break;
    case SLOT: {
      if (chained_) break;
      SlotDescriptor d;
      d.kind = field("kind");
      d.sym = field("sym");
      d.pilot_phase = field("pilot_phase");
      d.exponent[0] = field("exp0");
      d.exponent[1] = field("exp1");
      d.shift = field("shift");
      d.noise_var[0] = static_cast<unsigned>(field("nvar0"));
      d.noise_var[1] = static_cast<unsigned>(field("nvar1"));
      d.bad = field("bad") != 0;
      d.ctx.log2n = field("log2n");
      d.ctx.guard = field("guard");
      d.ctx.constellation = field("const");
      d.ctx.num_data = field("num_data");
      d.ctx.parity = field("parity") != 0;
      d.ctx.ant_off = field("ant_off");
      descriptor_write(field("slot"), d, e.cycle);
      break;
    }
    case PASS_OUT: {
      FifoEntry entry;
      entry.sym = field("sym");
      entry.carrier = field("carrier");
      entry.saturated = field("saturated") != 0;
      entry.cycle = e.cycle;
      fifo_design_.push_back(entry);
      match_fifo();
      break;
    }
    case PASS:
      if (chained_) break;
      if (field("pass") == 0) pass_iterations_[field("slot") & 3] = iterations_;
      break;
    case PILOT:
      if (chained_ && chained_estimates_) break;
      report_update(field("slot"), static_cast<unsigned>(field("nvar0")),
                    static_cast<unsigned>(field("nvar1")), field("bad") != 0, e.cycle);
      break;
    case CHEST: {
      EstimateBeat b;
      b.carrier = field("carrier");
      b.h_re[0] = field("h0_re");
      b.h_im[0] = field("h0_im");
      b.h_re[1] = field("h1_re");
      b.h_im[1] = field("h1_im");
      b.exponent = field("exponent");
      b.pilot = field("pilot") != 0;
      const int pass = field("pass");
      const int slot = field("slot");
      if (pass == 0 && chained_ && chained_estimates_) break;
      if (pass == 0 && b.carrier == 0) estimate_request(slot, field("sym"));
      if (pass == 0) {
        b.last = b.carrier == num_active(1 << stream_desc_.ctx.log2n) - 1;
        estimate_beat(b);
      } else {
        probe_estimate(slot, pass, b);
      }
      break;
    }
    default:
      break;
  }
}

// the re-estimate of a later pass against the model's, to place a departure
void RxModel::probe_estimate(int slot, int pass, const EstimateBeat &beat) {
  const auto found = reestimates_.find(slot * 4 + pass);
  if (found == reestimates_.end()) return;
  const std::vector<Estimate> &model = found->second;
  if (beat.carrier >= static_cast<int>(model.size())) return;
  const Estimate &m = model[beat.carrier];
  counts_.estimates++;
  bool equal = m.h_exp == beat.exponent;
  for (int a = 0; a < num_ant_; a++)
    equal = equal && m.h_re[a] == beat.h_re[a] && m.h_im[a] == beat.h_im[a];
  if (!equal) {
    counts_.estimate_mismatches++;
    char text[200];
    std::snprintf(text, sizeof(text),
                  "slot %d pass %d carrier %d: estimate %d %d %d %d exp %d, model %d %d %d %d exp %d",
                  slot, pass, beat.carrier, beat.h_re[0], beat.h_im[0], beat.h_re[1],
                  beat.h_im[1], beat.exponent, m.h_re[0], m.h_im[0], m.h_re[1], m.h_im[1],
                  m.h_exp);
    note(text);
  }
}

void RxModel::hardware_reset() {
  for (auto &d : desc_) d = SlotDescriptor{};
  for (int slot = 0; slot < 4; slot++) {
    exponent_cycle_[slot] = report_cycle_[slot] = -1;
    pass_iterations_[slot] = -1;
    pass_erase_[slot] = false;
  }
  reestimates_.clear();
  iterations_ = 3;
  stream_slot_ = -1;
  stream_.clear();
  frame_open_ = false;
  frame_sym_ = 0;
  front_blocks_.clear();
  expected_.clear();
  port_.clear();
  fifo_model_.clear();
  fifo_design_.clear();
  sent_in_frame_ = false;
  clear_counters();
}

// the receiver's own counters as the model predicts them
void RxModel::clear_counters() {
  counts_.header_ok = 0;
  counts_.header_fail = 0;
  counts_.llr_saturated = 0;
  counts_.erased = 0;
  counts_.frames_cut = 0;
}

void RxModel::symbol_bin(int slot, int ant, int bin, int re, int im) {
  if (slot < 0 || slot > 3 || ant < 0 || ant > 1 || bin < 0 || bin >= n_max_) return;
  buffer_re_[2 * slot + ant][bin] = re;
  buffer_im_[2 * slot + ant][bin] = im;
}

// an update in the allocation's own clock keeps its fields
void RxModel::descriptor_write(int slot, const SlotDescriptor &desc, long long cycle) {
  SlotDescriptor &d = desc_[slot & 3];
  const SlotDescriptor before = d;
  d = desc;
  if (exponent_cycle_[slot & 3] == cycle) {
    d.exponent[0] = before.exponent[0];
    d.exponent[1] = before.exponent[1];
  }
  if (report_cycle_[slot & 3] == cycle) {
    d.noise_var[0] = before.noise_var[0];
    d.noise_var[1] = before.noise_var[1];
    d.bad = before.bad;
  }
}

void RxModel::exponent_update(int slot, int exponent0, int exponent1, long long cycle) {
  desc_[slot & 3].exponent[0] = exponent0;
  desc_[slot & 3].exponent[1] = exponent1;
  exponent_cycle_[slot & 3] = cycle;
}

void RxModel::report_update(int slot, unsigned noise_var0, unsigned noise_var1, bool bad,
                            long long cycle) {
  desc_[slot & 3].noise_var[0] = noise_var0;
  desc_[slot & 3].noise_var[1] = noise_var1;
  desc_[slot & 3].bad = bad;
  report_cycle_[slot & 3] = cycle;
}

void RxModel::estimate_request(int slot, int sym) {
  stream_slot_ = slot & 3;
  stream_sym_ = sym;
  stream_desc_ = desc_[slot & 3];
  stream_iterations_ = pass_iterations_[slot & 3] >= 0 ? pass_iterations_[slot & 3] : iterations_;
  stream_erase_ = pass_erase_[slot & 3];
  pass_iterations_[slot & 3] = -1;
  pass_erase_[slot & 3] = false;
  stream_.clear();
}

void RxModel::estimate_beat(const EstimateBeat &beat) {
  if (stream_slot_ < 0) return;
  stream_.push_back(beat);
  if (beat.last) {
    run_symbol(stream_slot_);
    stream_slot_ = -1;
    stream_.clear();
  }
}

// The pass inputs of every symbol go to the file named by LGN_PASS_DUMP, one
// line per carrier, so the passes can be replayed beside the floating-point
// receiver.
void RxModel::dump_pass_inputs(const SlotDescriptor &d, bool erase, int passes,
                               const std::vector<PassCarrier> &carriers) {
  static FILE *file = nullptr;
  static bool opened = false;
  if (!opened) {
    opened = true;
    const char *path = std::getenv("LGN_PASS_DUMP");
    if (path != nullptr) file = std::fopen(path, "w");
  }
  if (file == nullptr) return;
  std::fprintf(file, "symbol %d %d kind %d log2n %d guard %d constellation %d erase %d passes %d "
               "noise %u %u exponent %d %d shift %d antennas %d\n",
               static_cast<int>(frame_), d.sym, d.kind, d.ctx.log2n, d.ctx.guard, d.ctx.constellation, erase ? 1 : 0,
               passes, d.noise_var[0] & 0xFFFF, d.noise_var[1] & 0xFFFF, d.exponent[0],
               d.exponent[1], d.shift, num_ant_);
  for (const PassCarrier &in : carriers)
    std::fprintf(file, "%d %d %d %d %d %d %d %d %d\n", in.y_re[0], in.y_im[0], in.y_re[1],
                 in.y_im[1], in.h_re[0], in.h_im[0], in.h_re[1], in.h_im[1], in.h_exp);
  std::fflush(file);
}

// every pass of one symbol, from the pilot estimator's stream to the final results
std::vector<PassResult> RxModel::final_pass(int slot, const SlotDescriptor &d,
                                            const std::vector<EstimateBeat> &estimate) {
  const int n = 1 << d.ctx.log2n;
  const int k = num_active(n);
  const bool signaling = d.kind == KIND_SIGNALING;
  const bool erase = !signaling && (d.bad || stream_erase_);
  const int passes = signaling || erase ? 1 : stream_iterations_ + 1;
  const std::vector<uint8_t> w = pilot_sequence(k);

  std::vector<PassCarrier> carriers(k);
  for (int c = 0; c < k; c++) {
    PassCarrier &in = carriers[c];
    const int bin = ((c - (k - 1) / 2) % n + n) % n;
    in.num_ant = num_ant_;
    in.constellation = signaling ? PASS_BPSK : d.ctx.constellation;
    in.erase = erase;
    for (int a = 0; a < 2; a++) {
      const bool used = a < num_ant_;
      in.y_re[a] = used ? buffer_re_[2 * slot + a][bin] : 0;
      in.y_im[a] = used ? buffer_im_[2 * slot + a][bin] : 0;
      in.y_exp[a] = used ? d.exponent[a] : 0;
      in.h_re[a] = used ? estimate[c].h_re[a] : 0;
      in.h_im[a] = used ? estimate[c].h_im[a] : 0;
      in.noise_var[a] = used ? d.noise_var[a] : 0;
    }
    in.h_exp = estimate[c].exponent;
  }

  dump_pass_inputs(d, erase, passes, carriers);

  // every pass's combiner takes the variance v', the final pass's included
  unsigned variance[2] = {0, 0};
  for (int a = 0; a < num_ant_; a++) variance[a] = first_pass_variance(d.noise_var[a] & 0xFFFF);
  for (int pass = 1; pass < 4; pass++) reestimates_.erase(slot * 4 + pass);
  for (int pass = 0; pass + 1 < passes; pass++) {
    std::vector<ReestCarrier> reest(k);
    for (int c = 0; c < k; c++) {
      reest[c].in = carriers[c];
      reest[c].pilot = c == 0 || c == k - 1 || c % 12 == 3 * (d.sym % 4);
      reest[c].pilot_bit = w[c] != 0;
      reest[c].guard = d.ctx.guard;
    }
    for (int c = 0; c < k; c++)
      for (int a = 0; a < num_ant_; a++) reest[c].in.noise_var[a] = variance[a];
    ReestPass descriptor{};
    descriptor.log2n = d.ctx.log2n;
    descriptor.pilot_phase = d.sym % 4;
    for (int a = 0; a < num_ant_; a++) descriptor.noise_var[a] = d.noise_var[a] & 0xFFFF;
    const Reestimate next = reestimate(reest, descriptor);
    reestimates_[slot * 4 + pass + 1] = next.estimates;
    for (int c = 0; c < k; c++) {
      for (int a = 0; a < num_ant_; a++) {
        carriers[c].h_re[a] = next.estimates[c].h_re[a];
        carriers[c].h_im[a] = next.estimates[c].h_im[a];
      }
      carriers[c].h_exp = next.estimates[c].h_exp;
    }
    for (int a = 0; a < num_ant_; a++) variance[a] = next.noise_var_next[a];
  }

  std::vector<PassResult> results(k);
  for (int c = 0; c < k; c++) {
    PassCarrier in = carriers[c];
    for (int a = 0; a < num_ant_; a++) in.noise_var[a] = variance[a];
    results[c] = pass_carrier(in);
  }
  return results;
}

// the descriptor is the one the pass was issued with, because the slot can be
// allocated again in the clock of its last carrier
void RxModel::run_symbol(int slot) {
  const SlotDescriptor &probed = stream_desc_;
  const int n = 1 << probed.ctx.log2n;
  const int k = num_active(n);
  if (static_cast<int>(stream_.size()) != k || probed.kind == KIND_PREAMBLE) {
    char text[120];
    std::snprintf(text, sizeof(text), "estimate stream of %d carriers for slot %d of %d carriers",
                  static_cast<int>(stream_.size()), slot, k);
    note(text);
    return;
  }

  // A data symbol takes its index, constellation and L from the model's own
  // count and header, and the probed descriptor is only checked against them.
  SlotDescriptor d = probed;
  if (d.kind == KIND_DATA) {
    if (!frame_open_) {
      char text[120];
      std::snprintf(text, sizeof(text), "data symbol %d processed without a good header", d.sym);
      note(text);
      return;
    }
    d.sym = ++frame_sym_;
    d.ctx = frame_ctx_;
    counts_.descriptors++;
    if (probed.sym != d.sym || probed.ctx.constellation != d.ctx.constellation ||
        probed.ctx.log2n != d.ctx.log2n || probed.ctx.guard != d.ctx.guard) {
      counts_.descriptor_mismatches++;
      char text[160];
      std::snprintf(text, sizeof(text),
                    "slot %d: descriptor symbol %d constellation %d size %d guard %d, model %d %d "
                    "%d %d",
                    slot, probed.sym, probed.ctx.constellation, probed.ctx.log2n, probed.ctx.guard,
                    d.sym, d.ctx.constellation, d.ctx.log2n, d.ctx.guard);
      note(text);
    }
  }
  symbols_++;
  const std::vector<PassResult> results = final_pass(slot, d, stream_);
  auto pilot = [&](int c) { return c == 0 || c == k - 1 || c % 12 == 3 * (d.sym % 4); };

  // signaling symbol: soft values, descrambled, into the header decoder
  if (d.kind == KIND_SIGNALING) {
    const std::vector<uint8_t> w = pilot_sequence(k);
    std::vector<int> soft;
    for (int c = 1; c < k - 1; c++)
      if (!pilot(c)) soft.push_back(w[c] ? -results[c].soft : results[c].soft);
    const HeaderResult r = decode_header(soft, d.ctx.log2n, d.ctx.guard);
    HeaderOutcome outcome;
    outcome.status = r.status;
    outcome.corrected = r.corrected;
    outcome.ctx = d.ctx;
    if (r.status == HDR_OK) {
      outcome.ctx.constellation = header_field(r.header, 0, 2);
      outcome.ctx.num_data = header_field(r.header, 2, 8);
      outcome.fft_code = header_field(r.header, 10, 2);
      outcome.guard_code = header_field(r.header, 12, 2);
      outcome.frame_count = header_field(r.header, 14, 16);
      outcome.bits = r.header;
    }
    headers_.push_back(outcome);
    rx_sequencer().header_decoded(r.status, r.corrected, outcome.ctx.constellation,
                                  outcome.ctx.num_data);
    if (r.status == HDR_OK)
      counts_.header_ok++;
    else
      counts_.header_fail++;
    frame_++;
    frame_open_ = r.status == HDR_OK;
    frame_ctx_ = outcome.ctx;
    frame_sym_ = 0;
    return;
  }

  // data symbol: one beat per data carrier, in carrier order
  for (int c = 1; c < k - 1; c++) {
    if (pilot(c)) continue;
    Expected e;
    e.frame = frame_;
    const bool erase = d.bad || stream_erase_;
    e.saturated = results[c].saturated && !erase;
    OutBeat &b = e.beat;
    for (int lane = 0; lane < 6; lane++) b.llr[lane] = results[c].llr[lane];
    b.sym = d.sym;
    b.carrier = c;
    b.csi = results[c].csi;
    b.constellation = frame_ctx_.constellation;
    b.frame_start = d.sym == 1 && c == 1;
    b.erasure = erase;
    b.last = d.sym == frame_ctx_.num_data && c == k - 2;
    b.end_status = END_NORMAL;
    expected_.push_back(e);
    FifoEntry entry;
    entry.sym = d.sym;
    entry.carrier = c;
    entry.saturated = e.saturated;
    fifo_model_.push_back(entry);
  }
  match_fifo();
  drain();
}

// LLR_SAT is counted where a final-pass beat enters the pass pipeline's
// output FIFO, a clock the stage probe pass_out gives. The design's entries
// arrive before the model has run the symbol and wait for it, and an entry
// the model never makes is counted at the end. Modelled symbols that a cut
// or flush kept from running are passed over.
void RxModel::match_fifo() {
  while (!fifo_design_.empty() && !fifo_model_.empty()) {
    const FifoEntry design = fifo_design_.front();
    size_t skip = 0;
    while (skip < fifo_model_.size() && (fifo_model_[skip].sym != design.sym ||
                                        fifo_model_[skip].carrier != design.carrier))
      skip++;
    if (skip == fifo_model_.size()) return;
    counts_.fifo_skipped += static_cast<long long>(skip);
    fifo_model_.erase(fifo_model_.begin(), fifo_model_.begin() + static_cast<long>(skip));
    const FifoEntry model = fifo_model_.front();
    fifo_model_.pop_front();
    fifo_design_.pop_front();
    counts_.fifo_compared++;
    if (model.saturated) {
      counts_.llr_saturated++;
      predictions().count(COUNT_LLR_SAT, design.cycle);
    }
    if (model.saturated != design.saturated) {
      counts_.fifo_mismatches++;
      counts_.mismatches++;
      char text[120];
      std::snprintf(text, sizeof(text),
                    "clock %lld: output FIFO entry sym %d carrier %d saturated %d, model %d",
                    design.cycle, design.sym, design.carrier, design.saturated, model.saturated);
      note(text);
    }
  }
}

void RxModel::note(const std::string &text) {
  if (reports_ < 12) {
    reports_++;
    std::printf("model: %s\n", text.c_str());
  }
}

void RxModel::mismatch(const std::string &text) {
  counts_.mismatches++;
  note(text);
}

void RxModel::port_beat(const OutBeat &beat, long long cycle) {
  port_.push_back({beat, cycle});
  drain();
}

// the carrier that follows the last beat sent, skipping pilots
OutBeat RxModel::closing_beat(int end_status) const {
  OutBeat b;
  const int k = num_active(1 << frame_ctx_.log2n);
  int sym = last_sent_.sym;
  int c = last_sent_.carrier + 1;
  auto pilot = [&](int s, int carrier) {
    return carrier == 0 || carrier == k - 1 || carrier % 12 == 3 * (s % 4);
  };
  while (c < k - 1 && pilot(sym, c)) c++;
  if (c >= k - 1) {
    sym++;
    c = 1;
  }
  b.sym = sym;
  b.carrier = c;
  b.constellation = frame_ctx_.constellation;
  b.erasure = true;
  b.last = true;
  b.end_status = end_status;
  return b;
}

void RxModel::drain() {
  while (!port_.empty()) {
    const OutBeat port = port_.front().beat;
    const long long cycle = port_.front().cycle;

    // closing beat of a frame that ended early
    if (port.end_status != END_NORMAL) {
      port_.pop_front();
      counts_.compared++;
      counts_.closing++;
      counts_.frames_cut++;
      if (!sent_in_frame_) {
        mismatch("closing beat with no frame open: " + describe(port));
        continue;
      }
      const OutBeat expected = closing_beat(port.end_status);
      rx_sequencer().closing_beat(cycle, port.end_status);
      if (port.end_status != END_CUT_FLUSH) counts_.status_from_port++;
      bool whole = last_sent_.carrier == num_active(1 << frame_ctx_.log2n) - 2;
      if (port.end_status != END_CUT_FLUSH && !whole)
        mismatch("closing beat after a partial symbol: " + describe(port));
      else if (!same(port, expected))
        mismatch("clock " + std::to_string(cycle) + ": closing beat " + describe(port) +
                 ", model " + describe(expected));

      // what the frame still had in the model is never sent
      long long dropped = 0;
      while (!expected_.empty() && expected_.front().frame == current_frame_) {
        expected_.pop_front();
        dropped++;
      }
      if (dropped > 0 && port.end_status != END_CUT_FLUSH)
        mismatch("frame cut with " + std::to_string(dropped) + " modelled beats left");
      sent_in_frame_ = false;
      continue;
    }

    if (expected_.empty()) return;
    const Expected e = expected_.front();

    // Out of step: a beat the model did not predict is counted and passed
    // over, and modelled beats that were not sent are dropped, so that one
    // missing symbol is not reported on every later beat.
    const long long port_key = port.frame_start ? -1 : port.sym * 1024LL + port.carrier;
    const long long model_key = e.beat.frame_start ? -1 : e.beat.sym * 1024LL + e.beat.carrier;
    if (port_key != model_key) {
      const bool port_behind = model_key == -1 ? port_key != -1 : port_key != -1 && port_key < model_key;
      if (port_behind) {
        port_.pop_front();
        counts_.compared++;
        counts_.unpredicted++;
        mismatch("clock " + std::to_string(cycle) + ": beat the model did not predict, " +
                 describe(port) + ", model next " + describe(e.beat));
      } else {
        expected_.pop_front();
        counts_.missing++;
        counts_.mismatches++;
        if (counts_.missing <= 3) note("modelled beat not sent: " + describe(e.beat));
      }
      continue;
    }

    expected_.pop_front();
    port_.pop_front();
    counts_.compared++;
    if (!same(port, e.beat))
      mismatch("clock " + std::to_string(cycle) + ": beat " + describe(port) + ", model " +
               describe(e.beat));
    current_frame_ = e.frame;
    last_sent_ = e.beat;
    if (e.beat.erasure && e.beat.carrier == 1) counts_.erased++;
    sent_in_frame_ = !port.last;
  }
}

void RxModel::finish() {
  match_fifo();
  const long long fifo_left = static_cast<long long>(fifo_design_.size() + fifo_model_.size());
  counts_.fifo_mismatches += fifo_left;
  counts_.mismatches += fifo_left;
  if (!fifo_design_.empty()) note("output FIFO entry the model did not predict at the end");
  if (!fifo_model_.empty()) note("modelled output FIFO entry never made");
  std::printf("model: %lld final-pass beats at the pass pipeline's output FIFO compared for "
              "LLR_SAT, %lld mismatches, %lld modelled beats of symbols not run\n",
              counts_.fifo_compared, counts_.fifo_mismatches, counts_.fifo_skipped);
  fifo_design_.clear();
  fifo_model_.clear();
  counts_.unpredicted += static_cast<long long>(port_.size());
  counts_.mismatches += static_cast<long long>(port_.size());
  if (!port_.empty()) note("beat the model did not predict: " + describe(port_.front().beat));
  port_.clear();
  counts_.expected_left = static_cast<long long>(expected_.size());
  if (!expected_.empty()) note("modelled beat never sent: " + describe(expected_.front().beat));
  counts_.mismatches += counts_.expected_left + counts_.descriptor_mismatches;
  rx_sequencer().finish();
  rx_sequencer().summary(stdout);
}

RxModel &rx_model() {
  static RxModel model;
  return model;
}

}  // namespace lgn

extern "C" {

void lgn_rx_model_build(int num_ant, int n_max) { lgn::rx_model().build(num_ant, n_max); }

void lgn_rx_model_hardware_reset() {
  lgn::rx_model().hardware_reset();
  lgn::rx_sequencer().hardware_reset(0);
}

void lgn_rx_model_iterations(int iterations) { lgn::rx_model().set_iterations(iterations); }

// 1 to take the pilot reports and pass 0's estimates from the design's probes
void lgn_rx_model_probe_estimates(int on) { lgn::rx_model().set_probe_estimates(on != 0); }

void lgn_rx_model_clear_counters() { lgn::rx_model().clear_counters(); }

// an APB write in its first access clock, the clock count of the stage probes
void lgn_rx_model_register_write(long long cycle, int address, unsigned data, int strobe) {
  lgn::rx_sequencer().register_write(cycle, address, data, strobe);
}

void lgn_rx_model_port_beat(int llr0, int llr1, int llr2, int llr3, int llr4, int llr5, int sym,
                            int carrier, int csi, int constellation, int frame_start, int erasure,
                            int last, int end_status, long long cycle) {
  lgn::OutBeat b;
  const int llr[6] = {llr0, llr1, llr2, llr3, llr4, llr5};
  for (int lane = 0; lane < 6; lane++) b.llr[lane] = llr[lane];
  b.sym = sym;
  b.carrier = carrier;
  b.csi = csi;
  b.constellation = constellation;
  b.frame_start = frame_start != 0;
  b.erasure = erasure != 0;
  b.last = last != 0;
  b.end_status = end_status;
  lgn::rx_model().port_beat(b, cycle);
}

void lgn_rx_model_finish() { lgn::rx_model().finish(); }

// the newest good header the model decoded with this frame count, or -1
int lgn_rx_model_find_header(int frame_count) {
  const auto &headers = lgn::rx_model().headers();
  for (int i = static_cast<int>(headers.size()) - 1; i >= 0; i--)
    if (headers[i].status == lgn::HDR_OK && headers[i].frame_count == frame_count) return i;
  return -1;
}

// 0 status, 1 corrected, 2 constellation, 3 L, 4 FFT code, 5 guard, 6 frame count,
// 7 header length, then header bit i at 8 + i
int lgn_rx_model_header_field(int index, int which) {
  const lgn::HeaderOutcome &h = lgn::rx_model().headers().at(index);
  switch (which) {
    case 0: return h.status;
    case 1: return h.corrected;
    case 2: return h.ctx.constellation;
    case 3: return h.ctx.num_data;
    case 4: return h.fft_code;
    case 5: return h.guard_code;
    case 6: return h.frame_count;
    case 7: return static_cast<int>(h.bits.size());
    default: {
      const int bit = which - 8;
      return bit >= 0 && bit < static_cast<int>(h.bits.size()) ? h.bits[bit] : 0;
    }
  }
}

// 0 compared, 1 mismatches, 2 unpredicted, 3 closing, 4 status from the port,
// 5 expected beats left, 6 symbols modelled, 7 headers decoded
long long lgn_rx_model_count(int which) {
  const lgn::ScoreCounts &c = lgn::rx_model().counts();
  switch (which) {
    case 0: return c.compared;
    case 1: return c.mismatches;
    case 2: return c.unpredicted;
    case 3: return c.closing;
    case 4: return c.status_from_port;
    case 5: return c.expected_left;
    case 6: return lgn::rx_model().symbols_modelled();
    case 7: return static_cast<long long>(lgn::rx_model().headers().size());
    case 8: return c.estimates;
    case 9: return c.estimate_mismatches;
    case 10: return c.missing;
    case 11: return c.header_ok;
    case 12: return c.header_fail;
    case 13: return c.llr_saturated;
    case 14: return c.erased;
    case 15: return c.frames_cut;
    case 16: return c.descriptors;
    case 17: return c.descriptor_mismatches;
    case 18: return c.front_blocks;
    case 19: return lgn::rx_sequencer().mismatches();
    default: return -1;
  }
}

}  // extern "C"
