#include "lgn_rx_level_step.h"

#include <cstdio>
#include <cstdlib>

#include "lgn_rx_front.h"
#include "lgn_rx_stage_check.h"

namespace lgn {

LevelStepRule &level_step_rule() {
  static LevelStepRule rule;
  return rule;
}

void LevelStepRule::attach() {
  if (attached_ || !front_model()) return;
  attached_ = true;
  observe_front([](const RxFront &front, int64_t clock) { level_step_rule().clock(front, clock); });
}

void LevelStepRule::reset() {
  newest_valid_ = false;
  blocks_.clear();
  pending_ = false;
}

void LevelStepRule::candidate(long long, uint32_t seed_start, uint32_t data_start,
                              uint32_t data_end) {
  const uint32_t seed = (seed_start + 127u) >> 7;
  uint32_t data = (data_start + 127u) >> 7;
  const int reach = front_model() && front_model()->n_max() <= 512 ? 16 : 32;

  // After the data block has begun the open block serves while it ends
  // inside the window. A seeding block too far back gives no result.
  pending_ = false;
  if (newest_valid_ && static_cast<int32_t>(newest_block_ - data) >= 0) {
    if (static_cast<int32_t>(data_end - ((newest_block_ + 1) << 7)) < 0) return;
    data = newest_block_;
  }
  if (static_cast<int32_t>(data - seed) >= reach) return;
  pending_ = true;
  seed_block_ = seed;
  data_block_ = data;
}

// A step of more than 4 dB between the means of the two blocks on every
// antenna, each mean over at least four levels.
void LevelStepRule::judge(long long clock) {
  pending_ = false;
  judged_++;
  const auto seed = blocks_.find(seed_block_);
  const auto data = blocks_.find(data_block_);
  if (seed == blocks_.end() || data == blocks_.end()) return;
  const int num_ant = front_model() ? front_model()->num_ant() : 1;
  bool down = true, up = true;
  for (int ant = 0; ant < num_ant; ant++) {
    const int64_t s_s = seed->second.sum[ant], c_s = seed->second.count[ant];
    const int64_t s_d = data->second.sum[ant], c_d = data->second.count[ant];
    if (c_s < 4 || c_d < 4) return;
    down = down && s_d * c_s > s_s * c_d + 16 * c_s * c_d;
    up = up && s_s * c_d > s_d * c_s + 16 * c_s * c_d;
  }
  if (!down && !up) return;
  steps_++;
  if (std::getenv("LGN_LEVEL_STEP_TRACE"))
    std::printf("level step: clock %lld, step %s between blocks %u and %u\n", clock,
                down ? "down" : "up", seed_block_, data_block_);
  chained_level_step(clock + 1);
}

void LevelStepRule::clock(const RxFront &front, long long clock) {
  if (front.in_reset()) {
    reset();
    return;
  }

  // the newest pair's block, judged in the clock in which the newest pair leaves it
  if (front.pair_valid()) {
    const uint32_t block = front.pair().sidx >> 7;
    if (!newest_valid_ || block != newest_block_) {
      if (pending_ && newest_valid_ && newest_block_ == data_block_) judge(clock);
      newest_valid_ = true;
      newest_block_ = block;
      blocks_[block] = Block();
      while (blocks_.size() > 64) blocks_.erase(blocks_.begin());
    }
  }

  // the first eight levels of each antenna whose strobe comes in the block
  if (!newest_valid_) return;
  Block &current = blocks_[newest_block_];
  for (int ant = 0; ant < front.num_ant(); ant++) {
    if (!front.agc_level_valid(ant) || current.count[ant] >= 8) continue;
    current.sum[ant] += front.agc_level(ant) + 4 * front.gain_code(ant);
    current.count[ant]++;
  }
}

}  // namespace lgn
