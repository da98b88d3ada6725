#include "lgn_rx_front_stage.h"

#include "lgn_rx_fft.h"
#include "lgn_rx_seq.h"

#include <algorithm>
#include <cstdio>

namespace lgn {

using lgn_stage::Event;

namespace {

enum { DETECT_PUSH = 0, DETECT_DROP = 1, DETECT_POP = 2, DETECT_FLUSH = 3 };

// clocks from a model change of the frequency word to the design's freq event
const int64_t kFreqLag = 4;

std::function<void(const FrontBlock &)> &block_hook() {
  static std::function<void(const FrontBlock &)> hook;
  return hook;
}

}  // namespace

void set_front_block_hook(std::function<void(const FrontBlock &)> hook) {
  block_hook() = std::move(hook);
}

std::string &front_first_difference() {
  static std::string first;
  return first;
}

void FrontStageCount::check(bool equal, const char *stage, int64_t cycle, const std::string &text) {
  compared++;
  if (equal) return;
  mismatches++;
  if (front_first_difference().empty())
    front_first_difference() = "cycle " + std::to_string(cycle) + " " + stage + ": " + text;
  if (reported++ < 5) std::printf("front stage: cycle %lld %s: %s\n", static_cast<long long>(cycle), stage, text.c_str());
}

FrontStageCheck::FrontStageCheck(RxFront &front, int num_ant) : front_(front), num_ant_(num_ant) {}

void FrontStageCheck::reset(bool hardware, int64_t cycle) {
  armed_ = true;
  while (!queue_.empty() && (hardware || queue_.front().cycle <= cycle)) queue_.pop_front();
  detections_seen_ = front_.detection_log().size();
  plateaus_seen_ = detections_seen_;
  preamble_bins_.clear();
  taken_valid_ = false;
  reports_.clear();
  jobs_.clear();
  burst_law_.clear();
  block_law_valid_[0] = block_law_valid_[1] = false;
}

// probes fire on the random state before the first hardware reset
void FrontStageCheck::event(const Event &event) {
  if (armed_) queue_.push_back(event);
}

// pilot reports go first within a cycle, because the loop's input of the same cycle needs their flag
void FrontStageCheck::run_until(int64_t cycle) {
  while (!queue_.empty() && queue_.front().cycle <= cycle) {
    int64_t now = queue_.front().cycle;
    preamble_jobs_until(now - 1);
    std::vector<Event> group;
    while (!queue_.empty() && queue_.front().cycle == now) {
      group.push_back(queue_.front());
      queue_.pop_front();
    }
    auto rank = [](const Event &event) {
      if (event.stream == lgn_stage::PILOT) return 0;
      if (event.stream == lgn_stage::INT_CFO || event.stream == lgn_stage::JOB) return 1;
      return 2;
    };
    std::stable_sort(group.begin(), group.end(),
                     [&](const Event &a, const Event &b) { return rank(a) < rank(b); });
    for (const Event &event : group) handle(event);
    expire_changes(now);
  }
  preamble_jobs_until(cycle);
}

// The NCO is set from the detection taken in the clock before the preamble
// job is accepted, with the job's size, and acts from the clock after.
void FrontStageCheck::preamble_jobs_until(int64_t cycle) {
  while (!jobs_.empty() && jobs_.front().cycle <= cycle) {
    const Job job = jobs_.front();
    jobs_.pop_front();
    candidate_start_ = taken_.position;
    uint32_t first = 0;
    if (front_.first_bound(first) && static_cast<int32_t>(taken_.position - first) < 0)
      candidate_start_ = first;
    candidate_log2n_ = job.log2n;
    candidate_guard_ = job.guard;
    if (taken_valid_)
      front_.nco_set(job.cycle, candidate_start_, taken_.frac_cfo, job.log2n);
    else
      frequency.check(false, "freq", job.cycle, "preamble job with no detection taken");
  }
}

void FrontStageCheck::preamble_job(int64_t cycle, int log2n, int guard) {
  Job job;
  job.cycle = cycle - 1;
  job.log2n = log2n;
  job.guard = guard;
  jobs_.push_back(job);
}

// A change the model made that the design has not shown within a few clocks is
// a mismatch. The design's events of one clock may come in another order than
// the model's, so each is matched with the oldest change of its own kind.
void FrontStageCheck::expire_changes(int64_t cycle) {
  std::deque<FreqChange> &changes = front_.freq_changes();
  while (!changes.empty() && changes.front().clock + kFreqLag < cycle) {
    const FreqChange &change = changes.front();
    char text[200];
    std::snprintf(text, sizeof text,
                  "frequency op %d at clock %lld: model freq %d anchor %u phase %u delta %d error "
                  "%d, design none",
                  change.op, static_cast<long long>(change.clock), change.freq,
                  change.anchor_index, change.anchor_phase, change.delta, change.error);
    frequency.check(false, "freq", cycle, text);
    changes.pop_front();
  }
}

void FrontStageCheck::finish(int64_t cycle) { expire_changes(cycle + kFreqLag + 1); }

void FrontStageCheck::freq_event(const Event &event) {
  int op = static_cast<int>(event[0]);
  std::deque<FreqChange> &changes = front_.freq_changes();
  auto found = std::find_if(changes.begin(), changes.end(),
                            [op](const FreqChange &change) { return change.op == op; });
  bool known = found != changes.end();
  FreqChange model = known ? *found : FreqChange();
  if (known) changes.erase(found);
  char text[256];
  std::snprintf(text, sizeof text,
                "frequency op %d: model %s freq %d anchor %u phase %u delta %d error %d, design "
                "freq %lld anchor %lld phase %lld delta %lld error %lld",
                op, known ? "" : "(none)", model.freq, model.anchor_index, model.anchor_phase,
                model.delta, model.error, static_cast<long long>(event[1]),
                static_cast<long long>(event[2]), static_cast<long long>(event[3]),
                static_cast<long long>(event[4]), static_cast<long long>(event[5]));
  bool equal = known && model.freq == static_cast<int32_t>(event[1]) &&
               model.anchor_index == static_cast<uint32_t>(event[2]) &&
               model.anchor_phase == static_cast<uint32_t>(event[3]) &&
               model.delta == static_cast<int32_t>(event[4]) && model.error == event[5];
  frequency.check(equal, "freq", event.cycle, text);
}

void FrontStageCheck::handle(const Event &event) {
  char text[256];
  switch (event.stream) {
    case lgn_stage::PAIR: {
      StoredPair pair;
      uint32_t sidx = static_cast<uint32_t>(event[0]);
      bool found = front_.stored(sidx, pair);
      bool equal = found;
      for (int ant = 0; found && ant < num_ant_; ant++)
        equal = equal && pair.sample[ant].re == event[1 + 3 * ant] &&
                pair.sample[ant].im == event[2 + 3 * ant] && pair.tag[ant] == event[3 + 3 * ant];
      std::snprintf(text, sizeof text, "pair %u: model %s %d %d tag %d, design %lld %lld tag %lld",
                    sidx, found ? "" : "(none)", pair.sample[0].re, pair.sample[0].im,
                    pair.tag[0], static_cast<long long>(event[1]),
                    static_cast<long long>(event[2]), static_cast<long long>(event[3]));
      pairs.check(equal, "pair", event.cycle, text);
      if (found) pair_delay_ = event.cycle - 1 - pair.clock;
      break;
    }
    case lgn_stage::METRIC: {
      MetricRecord model;
      uint32_t sidx = static_cast<uint32_t>(event[0]);
      bool found = front_.metric_of(sidx, model);
      std::snprintf(text, sizeof text,
                    "metric of %u: model %s P %lld %lld above %d full %d blank %d, design P %lld "
                    "%lld above %lld full %lld blank %lld",
                    sidx, found ? "" : "(none)", static_cast<long long>(model.p_re),
                    static_cast<long long>(model.p_im), model.above, model.full, model.blank,
                    static_cast<long long>(event[1]), static_cast<long long>(event[2]),
                    static_cast<long long>(event[3]), static_cast<long long>(event[4]),
                    static_cast<long long>(event[5]));
      metrics.check(found && model.p_re == event[1] && model.p_im == event[2] &&
                        model.above == (event[3] != 0) && model.full == (event[4] != 0) &&
                        model.blank == (event[5] != 0),
                    "metric", event.cycle, text);
      break;
    }
    case lgn_stage::PLATEAU: {
      const std::vector<Detection> &log = front_.detection_log();
      bool found = plateaus_seen_ < log.size();
      Detection model = found ? log[plateaus_seen_] : Detection();
      plateaus_seen_ = std::min(plateaus_seen_ + 1, log.size());
      std::snprintf(text, sizeof text,
                    "plateau: model %s start %u length %u used %u peak %lld %lld, design start "
                    "%lld length %lld used %lld peak %lld %lld",
                    found ? "" : "(none)", model.first, model.length, model.used,
                    static_cast<long long>(model.peak_re), static_cast<long long>(model.peak_im),
                    static_cast<long long>(event[0]), static_cast<long long>(event[1]),
                    static_cast<long long>(event[2]), static_cast<long long>(event[3]),
                    static_cast<long long>(event[4]));
      plateaus.check(found && model.first == static_cast<uint32_t>(event[0]) &&
                         model.length == event[1] && model.used == event[2] &&
                         model.peak_re == event[3] && model.peak_im == event[4],
                     "plateau", event.cycle, text);
      break;
    }
    case lgn_stage::DETECT: {
      int op = static_cast<int>(event[0]);
      if (op == DETECT_PUSH || op == DETECT_DROP) {
        const std::vector<Detection> &log = front_.detection_log();
        bool found = detections_seen_ < log.size();
        Detection model = found ? log[detections_seen_] : Detection();
        detections_seen_ = std::min(detections_seen_ + 1, log.size());
        std::snprintf(text, sizeof text,
                      "detection: model %s position %u frac_cfo %d, design position %lld "
                      "frac_cfo %lld",
                      found ? "" : "(none)", model.position, model.frac_cfo,
                      static_cast<long long>(event[1]), static_cast<long long>(event[2]));
        if (found) detect_delay_ = event.cycle - 1 - model.clock;
        detections.check(found && model.position == static_cast<uint32_t>(event[1]) &&
                             model.frac_cfo == event[2],
                         "detect", event.cycle, text);
      } else if (op == DETECT_POP) {
        take_detection(event);
      } else if (op == DETECT_FLUSH) {
        detections_seen_ = front_.detection_log().size();
        plateaus_seen_ = detections_seen_;
      }
      break;
    }
    case lgn_stage::JOB: {
      job_log2n_[static_cast<int>(event[0])] = static_cast<int>(event[5]);
      job_half_[static_cast<int>(event[0])] = event.count > 10 && event[10] != 0;
      job_ant_off_[static_cast<int>(event[0])] = event.count > 11 ? static_cast<int>(event[11]) : 0;
      break;
    }
    case lgn_stage::FFT_IN: {
      int ant = static_cast<int>(event[3]);
      int index = static_cast<int>(event[4]);
      uint32_t sidx = static_cast<uint32_t>(event[5]);
      StoredPair pair;
      bool found = front_.stored(sidx, pair);
      if (index == 0) {
        auto law = burst_law_.find({ant, sidx});
        block_law_valid_[ant] = law != burst_law_.end();
        if (block_law_valid_[ant]) {
          block_start_[ant] = sidx;
          block_law_[ant] = law->second;
          burst_law_.erase(law);
        }
        block_tag_[ant] = found ? pair.tag[ant] : 0;
        auto size = job_log2n_.find(static_cast<int>(event[0]));
        if (block_hook() && block_law_valid_[ant] && size != job_log2n_.end()) {
          FrontBlock block;
          block.slot = static_cast<int>(event[0]);
          block.sym = static_cast<int>(event[1]);
          block.kind = static_cast<int>(event[2]);
          block.ant = ant;
          block.log2n = size->second;
          block.start = sidx;
          // a half job's block reads the same N/2 samples twice, each burst from the same phase
          const bool half = job_half_[block.slot];
          const int period = half ? (1 << block.log2n) / 2 : (1 << block.log2n);
          for (int i = 0; i < (1 << block.log2n); i++) {
            BurstBeat beat;
            const uint32_t offset = static_cast<uint32_t>(i % period);
            beat.sidx = sidx + offset;
            StoredPair stored_pair;
            beat.present = front_.stored(beat.sidx, stored_pair);
            uint32_t phase = block_law_[ant].first +
                             static_cast<uint32_t>(block_law_[ant].second) * offset;
            if (beat.present) {
              beat.tag = stored_pair.tag[ant];
              beat.clipped = front_.clipped(stored_pair.sample[ant]);
              RxFront::rotate(stored_pair.sample[ant].re, stored_pair.sample[ant].im, phase,
                              beat.re, beat.im);
            }
            block.beats.push_back(beat);
          }
          block_hook()(block);
        }
      }
      int model_re = 0, model_im = 0;
      if (found && block_law_valid_[ant]) {
        uint32_t phase = block_law_[ant].first +
                         static_cast<uint32_t>(block_law_[ant].second) * (sidx - block_start_[ant]);
        int rotated_re, rotated_im;
        RxFront::rotate(pair.sample[ant].re, pair.sample[ant].im, phase, rotated_re, rotated_im);
        int tag = pair.tag[ant];
        if (event.count > 12) {
          std::snprintf(text, sizeof text,
                        "rotator antenna %d sample %u: model %d %d tag %d, design %lld %lld tag %lld",
                        ant, sidx, rotated_re, rotated_im, tag, static_cast<long long>(event[10]),
                        static_cast<long long>(event[11]), static_cast<long long>(event[12]));
          rotator.check(rotated_re == event[10] && rotated_im == event[11] && tag == event[12],
                        "rotator", event.cycle, text);
        }
        int shift = front_.in_w() + RxFft::gain_shift(tag) - RxFft::gain_shift(block_tag_[ant]);
        int64_t mantissa = RxFft::gain_mantissa(tag);
        int64_t parts[2] = {rotated_re * mantissa, rotated_im * mantissa};
        for (int64_t &part : parts) {
          if (shift > 0) part = (part + (int64_t{1} << (shift - 1))) >> shift;
          part = std::min<int64_t>(std::max<int64_t>(part, -32768), 32767);
        }
        model_re = static_cast<int>(parts[0]);
        model_im = static_cast<int>(parts[1]);
      }
      std::snprintf(text, sizeof text,
                    "fft input antenna %d sample %u: model %s %d %d, design %lld %lld", ant, sidx,
                    found && block_law_valid_[ant] ? "" : "(none)", model_re, model_im,
                    static_cast<long long>(event[6]), static_cast<long long>(event[7]));
      // A held early job can read a window that was overwritten meanwhile; the
      // sample buffer reports the overrun and the frame is cut at that job. A
      // job of a frame that a skew error cuts can read indices that were never
      // paired. Neither value is specified.
      if (!found && (front_.overwritten(sidx) || front_.skipped(sidx))) {
        overwritten_reads++;
        break;
      }
      // an antenna left out of the frame enters the FFT as zeros
      if ((job_ant_off_[static_cast<int>(event[0])] >> ant) & 1) model_re = model_im = 0;
      derotated.check(found && block_law_valid_[ant] && model_re == event[6] && model_im == event[7],
                      "fft_in", event.cycle, text);
      break;
    }
    case lgn_stage::INT_CFO: {
      int slot = static_cast<int>(event[0]);
      int log2n = static_cast<int>(event[1]);
      IntCfoResult model = front_.integer_search(preamble_bins_[slot], log2n);
      std::snprintf(text, sizeof text, "integer cfo: model ok %d offset %d, design ok %lld offset %lld",
                    model.ok, model.offset, static_cast<long long>(event[2]),
                    static_cast<long long>(event[3]));
      int_cfo.check(model.ok == (event[2] != 0) && (!model.ok || model.offset == event[3]),
                    "int_cfo", event.cycle, text);
      if (!model.ok) {
      }
      front_.nco_integer(event.cycle, model, log2n);
      break;
    }
    case lgn_stage::XCORR: {
      if (event[0] == 0) {
        xcorr_request_ = candidate_start_;
        uint32_t first = 0;
        const bool bound = front_.first_bound(first);
        xcorr_model_ =
            front_.xcorr(candidate_start_, candidate_log2n_, candidate_guard_, bound, first);
        xcorr_pending_ = true;
        std::snprintf(text, sizeof text,
                      "xcorr request: model position %u log2n %d, design position %lld log2n %lld",
                      candidate_start_, candidate_log2n_, static_cast<long long>(event[1]),
                      static_cast<long long>(event[2]));
        xcorr.check(candidate_start_ == static_cast<uint32_t>(event[1]) &&
                        candidate_log2n_ == event[2],
                    "xcorr", event.cycle, text);
      } else if (xcorr_pending_) {
        xcorr_pending_ = false;
        std::snprintf(text, sizeof text,
                      "xcorr at %u: model ok %d offset %d peak %d, design ok %lld offset %lld",
                      xcorr_request_, xcorr_model_.ok, xcorr_model_.offset, xcorr_model_.peak,
                      static_cast<long long>(event[3]), static_cast<long long>(event[4]));
        std::printf("front stage: cycle %lld %s\n", static_cast<long long>(event.cycle), text);

        // A candidate's beat that was never written, or was overwritten, has no specified
        // value or gain tag, so the result is not compared and the design's is followed.
        if (!xcorr_model_.specified) {
          unspecified_xcorrs++;
          break;
        }

        // the offset of a rejected candidate is not specified
        xcorr.check(xcorr_model_.ok == (event[3] != 0) &&
                        (!xcorr_model_.ok || xcorr_model_.offset == event[4]),
                    "xcorr", event.cycle, text);
      }
      break;
    }
    case lgn_stage::PILOT: {
      if (reports_.empty() || reports_.front().first != event.cycle) {
        std::snprintf(text, sizeof text, "report of slot %lld sym %lld: the model formed none",
                      static_cast<long long>(event[0]), static_cast<long long>(event[1]));
        frequency.check(false, "pilot", event.cycle, text);
      }
      while (!reports_.empty() && reports_.front().first <= event.cycle) {
        report(reports_.front().first, static_cast<int16_t>(reports_.front().second.cpe),
               reports_.front().second.bad);
        reports_.pop_front();
      }
      break;
    }
    case lgn_stage::FREQ:
      freq_event(event);
      break;
    case lgn_stage::NCO: {
      uint32_t sidx = static_cast<uint32_t>(event[0]);
      uint32_t phase = front_.phase_of(sidx);
      std::snprintf(text, sizeof text, "burst phase at %u: model %u, design %lld", sidx, phase,
                    static_cast<long long>(event[3]));
      nco.check(phase == static_cast<uint32_t>(event[3]), "nco", event.cycle, text);
      int ant = static_cast<int>(event[1]);
      front_.nco_burst_start(event.cycle, sidx, ant, event[2] == 0);
      if (event[2] == 0) burst_law_[{ant, sidx}] = {front_.phase_of(sidx), front_.nco_frequency()};
      break;
    }
    default:
      break;
  }
}

void FrontStageCheck::take_detection(const Event &event) {
  Detection model;
  bool found = true;
  if (!front_.detections().empty()) {
    model = front_.detections().front();
    front_.take_detection();
  } else if (front_.detections_in_flight() != 0) {
    model = front_.take_in_flight();
  } else {
    found = false;
  }
  uint32_t position = static_cast<uint32_t>(event[1]);
  int16_t frac_cfo = static_cast<int16_t>(event[2]);
  if (forced_) {
    model.position = position;
    model.frac_cfo = frac_cfo;
  } else {
    char text[200];
    std::snprintf(text, sizeof text,
                  "detection taken: model %s position %u frac_cfo %d, design position %u frac_cfo %d",
                  found ? "" : "(none)", model.position, model.frac_cfo, position, frac_cfo);
    taken.check(found && model.position == position && model.frac_cfo == frac_cfo, "taken",
                event.cycle, text);
  }
  taken_ = model;
  taken_valid_ = found || forced_;
}

void FrontStageCheck::report(int64_t cycle, int16_t cpe, bool bad) {
  front_.nco_report(cycle, cpe, bad, rx_sequencer().track_enable(cycle));
}

void FrontStageCheck::chained_preamble(int slot, int ant, const std::vector<int> &bin,
                                       const std::vector<int> &re, const std::vector<int> &im) {
  std::vector<std::vector<Sample>> &bins = preamble_bins_[slot];
  if (bins.size() != 2) bins.assign(2, std::vector<Sample>(front_.n_max()));
  for (size_t t = 0; t < bin.size(); t++) {
    bins[ant][bin[t]].re = re[t];
    bins[ant][bin[t]].im = im[t];
  }
}

bool FrontStageCheck::integer_result(int slot, int log2n, IntCfoResult &result) const {
  auto bins = preamble_bins_.find(slot);
  if (bins == preamble_bins_.end()) return false;
  result = front_.integer_search(bins->second, log2n);
  return true;
}

bool FrontStageCheck::xcorr_result(XcorrResult &result) const {
  if (!xcorr_pending_) return false;
  result = xcorr_model_;
  return true;
}

void FrontStageCheck::chained_report(int64_t cycle, int cpe, bool bad) {
  Report entry;
  entry.cpe = cpe;
  entry.bad = bad;
  reports_.push_back({cycle, entry});
}

void FrontStageCheck::print() const {
  const struct {
    const char *name;
    const FrontStageCount *count;
  } rows[] = {{"pairs and tags", &pairs},     {"detector metrics", &metrics},
              {"plateaus", &plateaus},         {"detections", &detections},
              {"detections taken", &taken},
              {"integer cfo", &int_cfo},      {"xcorr", &xcorr},
              {"frequency word", &frequency}, {"burst phase", &nco},
              {"rotator output", &rotator},
              {"derotated and compensated FFT input", &derotated}};
  for (const auto &row : rows)
    std::printf("front stage: %s %lld compared, %lld mismatches\n", row.name, row.count->compared,
                row.count->mismatches);
  std::printf("front stage: %lld burst reads of overwritten or never paired pairs not compared\n",
              overwritten_reads);
  std::printf("front stage: %lld cross-correlation results on unwritten or overwritten beats "
              "not compared\n",
              unspecified_xcorrs);
  std::printf("front stage: pairs reach the buffer %lld clocks after the model's pairing, "
              "detections reach the FIFO %lld clocks after the model's\n",
              static_cast<long long>(pair_delay_), static_cast<long long>(detect_delay_));
}

long long FrontStageCheck::mismatches() const {
  return pairs.mismatches + metrics.mismatches + plateaus.mismatches + detections.mismatches +
         taken.mismatches + int_cfo.mismatches + xcorr.mismatches +
         frequency.mismatches + nco.mismatches + rotator.mismatches +
         derotated.mismatches;
}

long long FrontStageCheck::compared() const {
  return pairs.compared + metrics.compared + plateaus.compared + detections.compared +
         taken.compared + int_cfo.compared + xcorr.compared +
         frequency.compared + nco.compared + rotator.compared +
         derotated.compared;
}

}  // namespace lgn
