#include "lgn_rx_control.h"

#include <algorithm>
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
  reset_cycle_ = cycle;
  lock_state_ = LOCK_SEARCHING;
  lock_changes_.clear();
  lock_changes_.emplace_back(cycle, LOCK_SEARCHING);
}

void Predictions::clear_counters(long long cycle) { clears_.push_back(cycle); }

// predictions for clocks before the reset ended belong to a run the reset dropped
void Predictions::event(int code, int detail, long long cause, const std::string &source) {
  if (cause <= reset_cycle_) return;
  PredictedEvent entry;
  entry.code = code;
  entry.detail = detail;
  entry.cause = cause;
  entry.source = source;
  events_.push_back(entry);
}

void Predictions::count(int counter, long long cause, long long amount) {
  if (counter < 0 || counter >= NUM_COUNTS || cause <= reset_cycle_) return;
  PredictedCount entry;
  entry.counter = counter;
  entry.cause = cause;
  entry.amount = amount;
  counts_.push_back(entry);
}

void Predictions::lock_state(int state, long long cycle) {
  if (cycle <= reset_cycle_) return;
  auto place = lock_changes_.end();
  while (place != lock_changes_.begin() && std::prev(place)->first > cycle) --place;
  lock_changes_.insert(place, std::make_pair(cycle, state));
  lock_state_ = lock_changes_.back().second;
}

// The interface document gives one or two clocks from the cause to the
// count, and one more to the read that shows it.
int Predictions::count_delay_min(int) { return 1; }
int Predictions::count_delay_max(int) { return 3; }

long long Predictions::counter(int index) const {
  if (index < 0 || index >= NUM_COUNTS) return -1;
  long long low = 0, high = 0;
  counter_bounds(index, INT64_MAX / 2, low, high);
  return high;
}

// An increment made in clock k is seen by reads from clock k + 1 and
// survives a clear written in clock w when k >= w.
void Predictions::counter_bounds(int index, long long cycle, long long &low,
                                 long long &high) const {
  low = high = 0;
  if (index < 0 || index >= NUM_COUNTS) return;
  long long cleared = reset_cycle_;
  for (long long at : clears_)
    if (at < cycle) cleared = std::max(cleared, at);
  const long long first = count_delay_min(index) - 1;
  const long long last = count_delay_max(index) - 1;
  for (const PredictedCount &entry : counts_) {
    if (entry.counter != index) continue;
    const long long earliest = entry.cause + first;
    const long long latest = entry.cause + last;
    if (latest < cycle && earliest >= cleared) low += entry.amount;
    if (earliest < cycle && latest >= cleared) high += entry.amount;
  }
  low = std::min(low, kCounterLimit);
  high = std::min(high, kCounterLimit);
}

int Predictions::lock_state_at(long long cycle) const {
  int state = LOCK_SEARCHING;
  for (const auto &change : lock_changes_) {
    if (change.first > cycle) break;
    state = change.second;
  }
  return state;
}

Predictions &predictions() {
  static Predictions instance;
  return instance;
}

}  // namespace lgn
