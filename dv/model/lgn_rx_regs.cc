#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "lgn_rx_control.h"

namespace lgn {

namespace {

// register map
const int kRegControl = LGN_COFDM_CONTROL_OFFSET;
const int kRegStatus = LGN_COFDM_STATUS_OFFSET;
const int kRegIrqStatus = LGN_COFDM_IRQ_STATUS_OFFSET;
const int kRegIrqEnable = LGN_COFDM_IRQ_ENABLE_OFFSET;
const int kRegEvent = LGN_COFDM_EVENT_OFFSET;
const int kRegEventTime = LGN_COFDM_EVENT_TIME_OFFSET;
const int kRegEventStatus = LGN_COFDM_EVENT_STATUS_OFFSET;
const int kRegCounter = LGN_COFDM_COUNTER_BASE;

const int kControlCountClear = LGN_COFDM_CONTROL_CNT_CLEAR_MASK;
const int kEventStatusOverflow = LGN_COFDM_EVENT_STATUS_OVERFLOW_MASK;
const int kIrqBits = 10;
const size_t kLogDepth = 16;

// The synchronizer releases the reset three edges after the last clock that
// samples rst_n low, and TIME reads 0 in the clock after that.
const int kTimeOrigin = 4;

// pending source of an event, in the order the supervisor hands them over
const int kSources = 9;
int log_rank(int code) {
  switch (code) {
    case EVENT_HDR_OK:
    case EVENT_HDR_FAIL: return 0;
    case EVENT_FALSE_ALARM: return 1;
    case EVENT_FRAME_END: return 2;
    case EVENT_FRAME_CUT: return 3;
    case EVENT_CFG_ERROR: return 4;
    case EVENT_SKEW: return 5;
    case EVENT_DETECT: return 6;
    case EVENT_LOCK_LOSS: return 7;
    case EVENT_RELOCK: return 8;
    default: return 9;
  }
}

const char *counter_name(int index) {
  static const char *names[NUM_COUNTS] = {"DETECT",  "FALSE_ALARM", "HDR_OK",    "HDR_FAIL",
                                          "LOCK_LOSS", "OVERRUN",   "SKEW",      "FFT_SAT",
                                          "LLR_SAT", "FRAME_OUT",   "FRAME_CUT", "ERASED"};
  return index >= 0 && index < NUM_COUNTS ? names[index] : "?";
}

const char *event_name(int code) {
  static const char *names[10] = {"DETECT",    "FALSE_ALARM", "HDR_OK",    "HDR_FAIL", "LOCK_LOSS",
                                  "RELOCK",    "FRAME_END",   "FRAME_CUT", "SKEW",     "CFG_ERROR"};
  if (code == EVENT_EMPTY) return "empty";
  return code >= 0 && code < 10 ? names[code] : "?";
}

struct Transfer {
  long long cycle = 0;
  bool write = false;
  int addr = 0;
  uint32_t data = 0;
  int strobe = 0;
};

struct LogEntry {
  int code = 0;
  int detail = 0;
  long long logged = 0;
  std::string source;
};

struct Tally {
  long long compared = 0;
  long long mismatches = 0;
  bool quiet = false;
  std::string first;

  void check(bool equal, const std::string &text) {
    compared++;
    if (equal) return;
    mismatches++;
    if (first.empty()) first = text;
    if (mismatches <= 10 && !quiet) std::printf("registers: %s\n", text.c_str());
  }
};

// Every transfer at the APB port and every change of irq, compared at the end
// of a run (the next hardware reset or the end of the test) with what the
// model parts predicted, because they may predict a cause some clocks late.
class RegisterCheck {
 public:
  explicit RegisterCheck(Predictions &model, bool quiet = false) : model_(model), quiet_(quiet) {
    for (Tally *tally : {&counters_, &entries_, &times_, &status_, &lock_, &irq_status_, &irq_pin_,
                         &unplaced_})
      tally->quiet = quiet;
  }

  void reset(long long cycle) {
    if (!in_reset_) compare(cycle);
    in_reset_ = true;
    reset_cycle_ = cycle;
    transfers_.clear();
    irq_changes_.clear();
    irq_level_ = 0;
    model_.hardware_reset(cycle);
  }

  // clocks before the first reset show the start state and are not compared
  void transfer(const Transfer &transfer) {
    if (reset_cycle_ < 0) return;
    in_reset_ = false;
    transfers_.push_back(transfer);
    if (transfer.write && transfer.addr == kRegControl && (transfer.strobe & 1) &&
        (transfer.data & kControlCountClear))
      model_.clear_counters(transfer.cycle);
  }

  void irq(long long cycle, int level) {
    if (reset_cycle_ < 0) return;
    in_reset_ = false;
    if (level == irq_level_) return;
    irq_level_ = level;
    irq_changes_.emplace_back(cycle, level);
  }

  void frame_out(long long cycle) {
    if (reset_cycle_ < 0) return;
    in_reset_ = false;
    model_.count(COUNT_FRAME_OUT, cycle);
  }

  int finish(long long cycle) {
    if (!in_reset_) compare(cycle);
    in_reset_ = true;
    if (quiet_) return static_cast<int>(mismatches());
    std::printf(
        "registers: %lld counter reads compared, %lld mismatches; %lld event log reads with %lld "
        "time stamps compared, %lld mismatches; %lld EVENT_STATUS and STATUS.CFG_ERROR reads, %lld "
        "mismatches; %lld STATUS.LOCK_STATE reads, %lld mismatches; %lld IRQ_STATUS reads, %lld "
        "mismatches; irq over %lld clocks, %lld stretches differ\n",
        counters_.compared, counters_.mismatches, entries_.compared, times_.compared,
        entries_.mismatches + times_.mismatches, status_.compared, status_.mismatches,
        lock_.compared, lock_.mismatches, irq_status_.compared, irq_status_.mismatches,
        irq_pin_.compared, irq_pin_.mismatches);
    std::printf("registers: %lld events predicted, %lld merged while waiting, %lld raised in a "
                "datapath reset's clear by a unit it clears, %lld logged before the last read, "
                "%lld dropped by the full log, %lld events and counts without a clock\n",
                predicted_, merged_, discarded_, logged_, dropped_, unplaced_.mismatches);
    if (!first_.empty()) std::printf("registers: first mismatch: %s\n", first_.c_str());
    return static_cast<int>(std::min<long long>(mismatches(), 1 << 30));
  }

  long long mismatches() const {
    return counters_.mismatches + entries_.mismatches + times_.mismatches + status_.mismatches +
           lock_.mismatches + irq_status_.mismatches + irq_pin_.mismatches + unplaced_.mismatches;
  }

  const std::string &first() const { return first_; }

 private:
  void note_first(const Tally &tally) {
    if (first_.empty() && !tally.first.empty()) first_ = tally.first;
  }

  void compare(long long until);
  void compare_counter(const Transfer &read);
  std::vector<LogEntry> schedule(long long until);

  Predictions &model_;
  bool quiet_;
  bool in_reset_ = true;
  long long reset_cycle_ = -1;
  std::vector<Transfer> transfers_;
  std::vector<std::pair<long long, int>> irq_changes_;
  int irq_level_ = 0;

  Tally counters_, entries_, times_, status_, lock_, irq_status_, irq_pin_, unplaced_;
  long long predicted_ = 0;
  long long logged_ = 0;
  long long dropped_ = 0;
  long long merged_ = 0;
  long long discarded_ = 0;
  std::string first_;
};

void RegisterCheck::compare_counter(const Transfer &read) {
  const int index = (read.addr - kRegCounter) / 4;
  const long long expected = model_.counter_at(index, read.cycle);
  char text[200];
  std::snprintf(text, sizeof text, "clock %lld: counter %s reads %u, model %lld", read.cycle,
                counter_name(index), read.data, expected);
  counters_.check(read.data == expected, text);
}

// The supervisor raises an event in the clock after its strobe into the
// pending flag of its source, merging it into one that still waits, and in
// every clock hands the first pending source to the log, which logs it in the
// next clock. A datapath reset drops nothing that is pending, but the
// strobes of the units it clears are not taken in its two clear clocks.
std::vector<LogEntry> RegisterCheck::schedule(long long until) {
  std::vector<PredictedEvent> events;
  for (const PredictedEvent &event : model_.events()) {
    if (event.cause >= 0 && Predictions::logged_from_cleared_unit(event.code) &&
        model_.in_clear(event.cause)) {
      discarded_++;
      continue;
    }
    if (event.cause >= 0) {
      events.push_back(event);
      continue;
    }
    char text[160];
    std::snprintf(text, sizeof text, "event %s detail 0x%03x from the %s model has no clock",
                  event_name(event.code), event.detail, event.source.c_str());
    unplaced_.check(false, text);
  }
  for (const PredictedCount &count : model_.counts()) {
    if (count.cause >= 0) continue;
    char text[160];
    std::snprintf(text, sizeof text, "a %s count has no clock", counter_name(count.counter));
    unplaced_.check(false, text);
  }
  std::stable_sort(
      events.begin(), events.end(),
      [](const PredictedEvent &a, const PredictedEvent &b) { return a.cause < b.cause; });
  predicted_ += static_cast<long long>(events.size());

  std::vector<LogEntry> logged;
  bool waiting[kSources] = {};
  LogEntry pending[kSources];
  size_t next = 0;
  int count = 0;
  long long cycle = 0;
  while (next < events.size() || count > 0) {
    if (count == 0) cycle = std::max(cycle, events[next].cause + 1);
    if (cycle >= until) break;
    for (; next < events.size() && events[next].cause + 1 == cycle; next++) {
      const int source = log_rank(events[next].code);
      if (source >= kSources) continue;
      if (waiting[source]) {
        merged_++;
        continue;
      }
      waiting[source] = true;
      count++;
      pending[source].code = events[next].code;
      pending[source].detail = events[next].detail;
      pending[source].source = events[next].source;
    }
    for (int source = 0; source < kSources && count > 0; source++) {
      if (!waiting[source]) continue;
      waiting[source] = false;
      count--;
      pending[source].logged = cycle + 1;
      if (pending[source].logged < until) logged.push_back(pending[source]);
      break;
    }
    cycle++;
  }
  return logged;
}

void RegisterCheck::compare(long long until) {
  const std::vector<LogEntry> logged = schedule(until);

  // registers in clock order: a transfer acts before an entry logged in its clock
  const long long time_zero = reset_cycle_ + kTimeOrigin;
  std::deque<LogEntry> log;
  bool overflow = false;
  long long event_time = 0;
  uint32_t irq_status = 0, irq_enable = 0;
  size_t next_entry = 0, next_transfer = 0, next_irq = 0;
  int irq_port = 0, irq_model = 0;
  long long last_read = -1;
  long long irq_mismatch_run = 0;
  char text[240];
  for (long long cycle = reset_cycle_ + 1; cycle < until; cycle++) {
    // irq shows the status and enable of the clock before
    while (next_irq < irq_changes_.size() && irq_changes_[next_irq].first <= cycle)
      irq_port = irq_changes_[next_irq++].second;
    if (irq_port != irq_model) {
      if (irq_mismatch_run > 0) irq_pin_.compared++;
      if (irq_mismatch_run++ == 0) {
        std::snprintf(text, sizeof text,
                      "clock %lld: irq %d, model %d (IRQ_STATUS 0x%03x, IRQ_ENABLE 0x%03x)", cycle,
                      irq_port, irq_model, irq_status, irq_enable);
        irq_pin_.check(false, text);
      }
    } else {
      irq_mismatch_run = 0;
      irq_pin_.compared++;
    }
    irq_model = (irq_status & irq_enable) != 0;

    uint32_t irq_set = 0;
    bool logging = next_entry < logged.size() && logged[next_entry].logged == cycle;
    uint32_t irq_clear = 0;
    bool overflow_clear = false;

    while (next_transfer < transfers_.size() && transfers_[next_transfer].cycle <= cycle) {
      const Transfer &t = transfers_[next_transfer++];
      if (t.write) {
        if (t.addr == kRegIrqStatus) irq_clear |= apb_merge(0, t.data, t.strobe);
        if (t.addr == kRegIrqEnable)
          irq_enable = apb_merge(irq_enable, t.data, t.strobe) & ((1u << kIrqBits) - 1);
        if (t.addr == kRegEventStatus && (t.strobe & 2) && (t.data & kEventStatusOverflow))
          overflow_clear = true;
        continue;
      }
      if (t.addr == kRegEvent) {
        const int code = static_cast<int>(t.data & 15);
        const int detail = static_cast<int>((t.data >> 4) & 0xfff);
        last_read = cycle;
        if (log.empty()) {
          std::snprintf(text, sizeof text,
                        "clock %lld: event log read %s detail 0x%03x, model empty", cycle,
                        event_name(code), detail);
          entries_.check(code == EVENT_EMPTY && detail == 0, text);
        } else {
          const LogEntry entry = log.front();
          log.pop_front();
          std::snprintf(text, sizeof text,
                        "clock %lld: event log read %s detail 0x%03x, model %s detail 0x%03x "
                        "(%s, logged in clock %lld)",
                        cycle, event_name(code), detail, event_name(entry.code), entry.detail,
                        entry.source.c_str(), entry.logged);
          entries_.check(code == entry.code && detail == entry.detail, text);
          event_time = entry.logged - time_zero;
        }
      } else if (t.addr == kRegEventTime) {
        std::snprintf(text, sizeof text, "clock %lld: EVENT_TIME reads %u, model %lld", cycle,
                      t.data, event_time);
        times_.check(t.data == static_cast<uint32_t>(event_time), text);
      } else if (t.addr == kRegEventStatus) {
        const uint32_t expected =
            static_cast<uint32_t>(log.size()) | (overflow ? kEventStatusOverflow : 0);
        std::snprintf(text, sizeof text, "clock %lld: EVENT_STATUS reads 0x%03x, model 0x%03x",
                      cycle, t.data, expected);
        status_.check((t.data & 0x11f) == expected, text);
      } else if (t.addr == kRegStatus) {
        const int state = model_.lock_state_at(cycle);
        std::snprintf(text, sizeof text, "clock %lld: STATUS.LOCK_STATE reads %u, model %d", cycle,
                      t.data & 3, state);
        lock_.check(static_cast<int>(t.data & 3) == state, text);
        const bool cfg_error = model_.cfg_error_at(cycle);
        std::snprintf(text, sizeof text, "clock %lld: STATUS.CFG_ERROR reads %u, model %d", cycle,
                      (t.data >> 4) & 1, cfg_error);
        status_.check(((t.data >> 4) & 1) == static_cast<uint32_t>(cfg_error), text);
      } else if (t.addr == kRegIrqStatus) {
        std::snprintf(text, sizeof text, "clock %lld: IRQ_STATUS reads 0x%03x, model 0x%03x", cycle,
                      t.data & 0x3ff, irq_status);
        irq_status_.check((t.data & 0x3ff) == irq_status, text);
      } else if (t.addr >= kRegCounter && t.addr < kRegCounter + 4 * NUM_COUNTS) {
        compare_counter(t);
      }
    }

    // the entry logged in this clock
    bool dropped = false;
    if (logging) {
      const LogEntry &entry = logged[next_entry++];
      if (log.size() == kLogDepth) {
        log.pop_front();
        overflow = true;
        dropped = true;
        dropped_++;
      }
      log.push_back(entry);
      irq_set |= 1u << entry.code;
    }
    if (overflow_clear && !dropped) overflow = false;
    irq_status = ((irq_status & ~irq_clear) | irq_set) & ((1u << kIrqBits) - 1);
  }
  for (const LogEntry &entry : logged)
    if (entry.logged < last_read) logged_++;

  note_first(counters_);
  note_first(entries_);
  note_first(times_);
  note_first(status_);
  note_first(lock_);
  note_first(irq_status_);
  note_first(irq_pin_);
  note_first(unplaced_);
}

RegisterCheck &register_check() {
  static RegisterCheck instance(predictions());
  return instance;
}

// A run with known answers for the corners that tests reach rarely: events
// raised together, merged and dropped by a datapath reset, a full log, the
// counter latencies around CNT_CLEAR, and irq. Returns the mismatches found.
long long selftest_run(bool spoil) {
  Predictions model;
  RegisterCheck check(model, true);
  auto access = [&](long long cycle, bool write, int addr, uint32_t data) {
    Transfer transfer;
    transfer.cycle = cycle;
    transfer.write = write;
    transfer.addr = addr;
    transfer.data = data;
    transfer.strobe = 15;
    check.transfer(transfer);
  };
  auto read = [&](long long cycle, int addr, uint32_t data) { access(cycle, false, addr, data); };
  auto entry = [](int code, int detail) { return static_cast<uint32_t>(code | (detail << 4)); };

  // TIME reads 0 in clock 14
  check.reset(10);
  model.event(EVENT_HDR_OK, 0x12, 100, "test");
  model.event(EVENT_DETECT, 0, 100, "test");
  model.event(EVENT_HDR_FAIL, 0x40, 200, "test");
  model.event(EVENT_FALSE_ALARM, 0, 200, "test");
  model.event(EVENT_FALSE_ALARM, 0, 201, "test");
  model.event(EVENT_DETECT, 0, 300, "test");
  model.event(EVENT_HDR_OK, 0, 300, "test");
  model.event(EVENT_FRAME_END, 0, 301, "test");
  model.datapath_clear(401);
  model.event(EVENT_SKEW, 0, 400, "test");
  model.event(EVENT_LOCK_LOSS, 0, 401, "test");
  model.event(EVENT_RELOCK, 0, 402, "test");
  for (int i = 0; i < 17; i++) model.event(EVENT_SKEW, i, 600 + 2 * i, "test");
  model.event(EVENT_HDR_OK, 0, 1200, "test");
  model.count(COUNT_DETECT, 1000);
  model.count(COUNT_HDR_OK, 1000);
  model.count(COUNT_FALSE_ALARM, 1008);
  model.count(COUNT_FALSE_ALARM, 1009);
  model.lock_state(LOCK_HEADER, 1500);

  // raised together, the header result first; an entry is not seen in its log clock
  read(103, kRegEvent, entry(EVENT_HDR_OK, 0x12));
  read(104, kRegEventTime, 88);
  read(105, kRegEvent, entry(EVENT_DETECT, 0));
  read(106, kRegEvent, entry(EVENT_EMPTY, 0));
  read(107, kRegEventTime, spoil ? 90 : 89);

  // the second false alarm merges into the waiting one
  read(250, kRegEvent, entry(EVENT_HDR_FAIL, 0x40));
  read(251, kRegEvent, entry(EVENT_FALSE_ALARM, 0));
  read(252, kRegEvent, entry(EVENT_EMPTY, 0));

  // frame end overtakes the waiting detect
  read(310, kRegEvent, entry(EVENT_HDR_OK, 0));
  read(311, kRegEvent, entry(EVENT_FRAME_END, 0));
  read(312, kRegEvent, entry(EVENT_DETECT, 0));

  // the datapath reset's clear keeps skew, lock loss and relock
  read(500, kRegEvent, entry(EVENT_SKEW, 0));
  read(501, kRegEvent, entry(EVENT_LOCK_LOSS, 0));
  read(502, kRegEvent, entry(EVENT_RELOCK, 0));
  read(503, kRegEvent, entry(EVENT_EMPTY, 0));

  // seventeen entries into the log of sixteen
  read(640, kRegEventStatus, 0x110);
  read(641, kRegEvent, entry(EVENT_SKEW, 1));
  read(642, kRegEventTime, 590);
  access(643, true, kRegEventStatus, kEventStatusOverflow);
  read(644, kRegEventStatus, 15);

  // latencies of 3 and 4, and a clear written in clock 1010
  read(1002, kRegCounter + 4 * COUNT_DETECT, 0);
  read(1003, kRegCounter + 4 * COUNT_DETECT, 1);
  read(1003, kRegCounter + 4 * COUNT_HDR_OK, 0);
  read(1004, kRegCounter + 4 * COUNT_HDR_OK, 1);
  access(1010, true, kRegControl, 1 | kControlCountClear);
  read(1011, kRegCounter + 4 * COUNT_FALSE_ALARM, 1);
  read(1012, kRegCounter + 4 * COUNT_FALSE_ALARM, 1);
  read(1013, kRegCounter + 4 * COUNT_DETECT, 0);

  // irq from IRQ_STATUS and IRQ_ENABLE, a clock behind them
  access(1050, true, kRegIrqStatus, 0x3ff);
  access(1100, true, kRegIrqEnable, 1 << EVENT_HDR_OK);
  read(1202, kRegIrqStatus, 0);
  read(1203, kRegIrqStatus, 1 << EVENT_HDR_OK);
  check.irq(1204, 1);
  access(1300, true, kRegIrqStatus, 1 << EVENT_HDR_OK);
  check.irq(1302, 0);
  read(1499, kRegStatus, LOCK_SEARCHING);
  read(1500, kRegStatus, LOCK_HEADER);
  check.finish(2000);
  return check.mismatches();
}

}  // namespace

}  // namespace lgn

using namespace lgn;

extern "C" {

void lgn_regs_reset(long long cycle) { register_check().reset(cycle); }

void lgn_regs_transfer(long long cycle, int write, int addr, unsigned data, int strobe) {
  Transfer transfer;
  transfer.cycle = cycle;
  transfer.write = write != 0;
  transfer.addr = addr & 0xffc;
  transfer.data = data;
  transfer.strobe = strobe;
  register_check().transfer(transfer);
}

void lgn_regs_irq(long long cycle, int level) { register_check().irq(cycle, level); }

void lgn_regs_frame_out(long long cycle) { register_check().frame_out(cycle); }

int lgn_regs_finish(long long cycle) { return register_check().finish(cycle); }

const char *lgn_regs_first_mismatch() { return register_check().first().c_str(); }

// 0 when the check finds exactly the one spoiled value of its own test run
int lgn_regs_selftest() {
  const long long clean = selftest_run(false);
  const long long spoiled = selftest_run(true);
  if (clean != 0 || spoiled != 1)
    std::printf("registers: self-test found %lld mismatches in a clean run and %lld in a run "
                "with one wrong value\n",
                clean, spoiled);
  return static_cast<int>(clean + (spoiled != 1));
}
}
