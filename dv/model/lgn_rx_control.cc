#include "lgn_rx_control.h"

#include <algorithm>
#include <climits>
#include <cstdint>
#include <iterator>

namespace lgn {

namespace {

const long long kCounterLimit = 0xFFFFFFFFLL;

}  // namespace

void Predictions::hardware_reset(long long cycle) {
  events_.clear();
  counts_.clear();
  clears_.clear();
  datapath_clears_.clear();
  reset_cycle_ = cycle;
  lock_state_ = LOCK_SEARCHING;
  lock_changes_.clear();
  lock_changes_.emplace_back(cycle, LOCK_SEARCHING);
  cfg_error_changes_.clear();
}

void Predictions::clear_counters(long long cycle) { clears_.push_back(cycle); }

void Predictions::datapath_clear(long long cycle) {
  if (cycle > reset_cycle_) datapath_clears_.push_back(cycle);
}

// Predictions for clocks before the reset ended belong to a run the reset
// dropped. An event or count without a clock is kept, and the register check
// fails on it.
void Predictions::event(int code, int detail, long long cause, const std::string &source) {
  if (cause >= 0 && cause <= reset_cycle_) return;
  PredictedEvent entry;
  entry.code = code;
  entry.detail = detail;
  entry.cause = cause;
  entry.source = source;
  events_.push_back(entry);
}

void Predictions::count(int counter, long long cause, long long amount) {
  if (counter < 0 || counter >= NUM_COUNTS || (cause >= 0 && cause <= reset_cycle_)) return;
  PredictedCount entry;
  entry.counter = counter;
  entry.cause = cause;
  entry.amount = amount;
  counts_.push_back(entry);
}

namespace {

void insert_change(std::deque<std::pair<long long, int>> &changes, long long cycle, int value) {
  auto place = changes.end();
  while (place != changes.begin() && std::prev(place)->first > cycle) --place;
  changes.insert(place, std::make_pair(cycle, value));
}

int value_at(const std::deque<std::pair<long long, int>> &changes, long long cycle) {
  int value = 0;
  for (const auto &change : changes) {
    if (change.first > cycle) break;
    value = change.second;
  }
  return value;
}

}  // namespace

void Predictions::lock_state(int state, long long cycle) {
  if (cycle <= reset_cycle_) return;
  insert_change(lock_changes_, cycle, state);
  lock_state_ = lock_changes_.back().second;
}

void Predictions::cfg_error(bool on, long long cycle) {
  if (cycle > reset_cycle_) insert_change(cfg_error_changes_, cycle, on);
}

// the lock supervisor's own counters and LLR_SAT take a clock more
int Predictions::count_delay(int counter) {
  switch (counter) {
    case COUNT_HDR_OK:
    case COUNT_HDR_FAIL:
    case COUNT_LOCK_LOSS:
    case COUNT_LLR_SAT: return 4;
    default: return 3;
  }
}

bool Predictions::in_clear(long long cycle) const {
  for (long long clear : datapath_clears_)
    if (cycle == clear || cycle == clear + 1) return true;
  return false;
}

bool Predictions::counted_from_cleared_unit(int counter) {
  switch (counter) {
    case COUNT_DETECT:
    case COUNT_FALSE_ALARM:
    case COUNT_HDR_OK:
    case COUNT_HDR_FAIL:
    case COUNT_OVERRUN:
    case COUNT_FRAME_CUT:
    case COUNT_ERASED: return true;
    default: return false;
  }
}

bool Predictions::logged_from_cleared_unit(int code) {
  switch (code) {
    case EVENT_DETECT:
    case EVENT_FALSE_ALARM:
    case EVENT_HDR_OK:
    case EVENT_HDR_FAIL:
    case EVENT_FRAME_END:
    case EVENT_FRAME_CUT: return true;
    default: return false;
  }
}

long long Predictions::counter(int index) const { return counter_at(index, INT64_MAX / 2); }

// A read in clock A shows a count whose strobe s has s + delay <= A. A clear
// written in clock w replaces the counters at the end of clock w + 1 with the
// increment of that clock, so a count survives it when s + delay >= w + 2.
long long Predictions::counter_at(int index, long long cycle) const {
  if (index < 0 || index >= NUM_COUNTS) return -1;
  long long cleared = LLONG_MIN / 2;
  for (long long at : clears_)
    if (at + 2 <= cycle) cleared = std::max(cleared, at + 2);
  long long total = 0;
  for (const PredictedCount &entry : counts_) {
    if (entry.counter != index || entry.cause < 0) continue;
    if (counted_from_cleared_unit(index) && in_clear(entry.cause)) continue;
    const long long shown = entry.cause + count_delay(index);
    if (shown <= cycle && shown >= cleared) total += entry.amount;
  }
  return std::min(total, kCounterLimit);
}

int Predictions::lock_state_at(long long cycle) const { return value_at(lock_changes_, cycle); }

bool Predictions::cfg_error_at(long long cycle) const {
  return value_at(cfg_error_changes_, cycle) != 0;
}

Predictions &predictions() {
  static Predictions instance;
  return instance;
}

}  // namespace lgn
