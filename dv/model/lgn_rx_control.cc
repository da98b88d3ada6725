#include "lgn_rx_control.h"

#include <cstdint>

namespace lgn {

void Predictions::hardware_reset(long long cycle) {
  for (long long &value : counters_) value = 0;
  events_.clear();
  reset_cycle_ = cycle;
  lock_state_ = LOCK_SEARCHING;
  lock_changes_.clear();
  lock_changes_.emplace_back(cycle, LOCK_SEARCHING);
}

void Predictions::clear_counters() {
  for (long long &value : counters_) value = 0;
}

void Predictions::event(int code, int detail, long long cause, const std::string &source) {
  PredictedEvent entry;
  entry.code = code;
  entry.detail = detail;
  entry.cause = cause;
  entry.source = source;
  events_.push_back(entry);
}

// counters saturate at 32 bits
void Predictions::count(int counter, long long amount) {
  if (counter < 0 || counter >= NUM_COUNTS) return;
  const long long limit = 0xFFFFFFFFLL;
  counters_[counter] = counters_[counter] + amount > limit ? limit : counters_[counter] + amount;
}

void Predictions::lock_state(int state, long long cycle) {
  if (state == lock_state_) return;
  lock_state_ = state;
  lock_changes_.emplace_back(cycle, state);
}

long long Predictions::counter(int index) const {
  if (index < 0 || index >= NUM_COUNTS) return -1;
  return counters_[index];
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
