#ifndef LGN_RX_LEVEL_STEP_H
#define LGN_RX_LEVEL_STEP_H

#include <array>
#include <cstdint>
#include <map>

namespace lgn {

class RxFront;

// The level step rule of the interface document (Spoilt acquisitions), run
// on the front end model's clocks. A step found between the seeding window
// and data symbol 1's window is given to both pilot estimators.
class LevelStepRule {
 public:
  // observes the front end model from its first clock on
  void attach();

  // the acquisition span of a candidate that passed, and data symbol 1's
  // window from its first sample up to the sample after it
  void candidate(long long cycle, uint32_t seed_start, uint32_t data_start, uint32_t data_end);

  void clock(const RxFront &front, long long clock);

  long long steps() const { return steps_; }
  long long judged() const { return judged_; }

 private:
  struct Block {
    std::array<int, 2> sum{{0, 0}};
    std::array<int, 2> count{{0, 0}};
  };

  void reset();
  void judge(long long clock);

  bool attached_ = false;
  bool newest_valid_ = false;
  uint32_t newest_block_ = 0;
  std::map<uint32_t, Block> blocks_;

  bool pending_ = false;
  uint32_t seed_block_ = 0;
  uint32_t data_block_ = 0;

  long long steps_ = 0;
  long long judged_ = 0;
};

LevelStepRule &level_step_rule();

}  // namespace lgn

#endif
