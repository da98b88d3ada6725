#include "lgn_rx_front.h"

#include <algorithm>

namespace lgn {

namespace {

const int kPairSpacing = 8;
const int kSkewDepth = 9;

int sign_extend(uint32_t value, int width) {
  uint32_t mask = (width >= 32) ? 0xffffffffu : ((1u << width) - 1);
  value &= mask;
  if (width < 32 && (value >> (width - 1)) & 1) return static_cast<int>(value | ~mask);
  return static_cast<int>(value);
}

}  // namespace

RxFront::RxFront(const FrontBuild &build) : build_(build) {
  if (build_.num_ant == 1) cfg_.det.threshold = 77;
  for (int ant = 0; ant < 2; ant++) agc_[ant].init(build_.in_w);
  int depth = std::max(4 * build_.n_max, 2048);
  ring_.assign(depth, StoredPair());
  ring_valid_.assign(depth, 0);
  reset();
}

void RxFront::reset() {
  for (int ant = 0; ant < 2; ant++) {
    agc_[ant].reset();
    queue_[ant].clear();
    accepted_[ant] = 0;
  }
  in_reset_ = true;
  clear_ = false;
  delayed_valid_ = false;
  sizes_.assign(1, {clock_, FrontConfig().log2n});
  guards_.assign(1, {clock_, FrontConfig().guard});
  last_pair_clock_ = -100;
  next_sidx_ = 0;
  buffered_ = 0;
  skipped_.clear();
  pair_valid_ = false;
  std::fill(ring_valid_.begin(), ring_valid_.end(), 0);
  detector_reset();
  block_energy_ = 0;
  last_shift_ = 0;
  level_table_.fill(0);
  freq_ = 0;
  anchor_index_ = 0;
  anchor_phase_ = 0;
  pending_track_.clear();
  held_clock_ = -1;
  clear_clock_ = -1;
  freq_changes_.clear();
}

void RxFront::flush() {
  for (int ant = 0; ant < 2; ant++) queue_[ant].clear();
  delayed_valid_ = false;
  skip_to(std::max(accepted_[0], build_.num_ant > 1 ? accepted_[1] : accepted_[0]));
  std::fill(ring_valid_.begin(), ring_valid_.end(), 0);
  buffered_ = 0;
  detector_reset();

  // clock_ + 1 is the stage-probe clock of the ports of this call
  nco_clear(clock_ + 1);
}

void RxFront::clock(const FrontPorts &ports) {
  // reset and clear from the ports
  // the state before the first hardware reset is unknown
  if (!ports.rst_n) {
    if (!in_reset_) reset();
    in_reset_ = true;
    reset_seen_ = true;
  } else if (in_reset_ && reset_seen_ && ports.tready[0]) {
    in_reset_ = false;
  }
  bool was_clear = clear_;
  clear_ = !in_reset_ && !ports.tready[0];
  pair_valid_ = false;
  if (in_reset_) {
    for (int ant = 0; ant < 2; ant++) agc_[ant].reset();
    clock_++;
    return;
  }
  if (clear_ && !was_clear) flush();
  if (clear_ && was_clear) nco_clear(clock_ + 1);

  // the pairing presents a pair, which reaches the AGC and the buffer in the next clock
  bool present = delayed_valid_ && !clear_;
  StoredPair pair = delayed_pair_;
  delayed_valid_ = !clear_ && clock_ - last_pair_clock_ >= kPairSpacing;
  for (int ant = 0; ant < build_.num_ant; ant++)
    delayed_valid_ = delayed_valid_ && !queue_[ant].empty();
  if (delayed_valid_) {
    delayed_pair_ = StoredPair();
    delayed_pair_.sidx = next_sidx_;
    delayed_pair_.clock = clock_ + 1;
    for (int ant = 0; ant < build_.num_ant; ant++) {
      delayed_pair_.sample[ant] = queue_[ant].front();
      queue_[ant].pop_front();
    }
    last_pair_clock_ = clock_;
    next_sidx_++;
  }

  // AGC of each antenna
  bool blank_now = false;
  for (int ant = 0; ant < build_.num_ant; ant++) blank_now = blank_now || agc_[ant].blank();
  for (int ant = 0; ant < build_.num_ant; ant++) {
    agc_[ant].clock(clock_, cfg_.agc, gate_[ant], clear_, present, pair.sample[ant]);
    if (present) pair.tag[ant] = agc_[ant].tag();
    if (agc_[ant].gain_update()) {
      GainUpdate update;
      update.clock = clock_ + 1;
      update.ant = ant;
      update.code = agc_[ant].gain_code();
      update.next_sidx = next_sidx_;
      gain_updates_.push_back(update);
    }
  }

  if (present) take_pair(pair);
  detector_clock(blank_now);

  // transfers of this clock, presented from the next one
  for (int ant = 0; ant < build_.num_ant; ant++) {
    if (!(ports.tvalid[ant] && ports.tready[ant])) continue;
    uint32_t index = accepted_[ant]++;
    if (index < next_sidx_ + queue_[ant].size()) continue;
    // the sample that finds its queue full is lost with both queues
    if (static_cast<int>(queue_[ant].size()) >= kSkewDepth) {
      skew_errors_++;
      for (int other = 0; other < build_.num_ant; other++) queue_[other].clear();
      skip_to(index + 1);
      continue;
    }
    Sample sample;
    sample.re = sign_extend(ports.tdata[ant], build_.in_w);
    sample.im = sign_extend(ports.tdata[ant] >> 16, build_.in_w);
    queue_[ant].push_back(sample);
  }
  clock_++;
}

void RxFront::take_pair(const StoredPair &pair) {
  pair_valid_ = true;
  pair_ = pair;
  size_t slot = pair.sidx % ring_.size();
  ring_[slot] = pair;
  ring_valid_[slot] = 1;
  if (buffered_ == 0) first_sidx_ = pair.sidx;
  if (buffered_ < ring_.size()) buffered_++;
  detector_pair(pair);
}

bool RxFront::first_bound(uint32_t &first) const {
  first = first_sidx_;
  return buffered_ > 0 && buffered_ < ring_.size();
}

void RxFront::skip_to(uint32_t sidx) {
  if (sidx != next_sidx_) skipped_.push_back({next_sidx_, sidx});
  if (skipped_.size() > 16) skipped_.pop_front();
  next_sidx_ = sidx;
}

bool RxFront::skipped(uint32_t sidx) const {
  for (const auto &range : skipped_)
    if (sidx - range.first < range.second - range.first) return true;
  return false;
}

bool RxFront::overwritten(uint32_t sidx) const {
  size_t slot = sidx % ring_.size();
  return ring_valid_[slot] && static_cast<int32_t>(ring_[slot].sidx - sidx) > 0;
}

bool RxFront::stored(uint32_t sidx, StoredPair &out) const {
  size_t slot = sidx % ring_.size();
  if (!ring_valid_[slot] || ring_[slot].sidx != sidx) return false;
  out = ring_[slot];
  return true;
}

}  // namespace lgn
