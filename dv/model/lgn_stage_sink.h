#ifndef LGN_STAGE_SINK_H
#define LGN_STAGE_SINK_H

#include <cstdint>
#include <functional>

namespace lgn_stage {

enum Stream {
  GAIN,
  PAIR,
  PLATEAU,
  DETECT,
  INT_CFO,
  XCORR,
  NCO,
  FREQ,
  FFT_IN,
  FFT_OUT,
  FFT_DONE,
  SLOT,
  PASS,
  PILOT,
  CHEST,
  CHEST_REQ,
  WINDOW,
  LOCK,
  METRIC,
  JOB,
  SEARCH,
  SEQ,
  SUPERVISOR,
  EVENT,
  COUNT,
  PASS_OUT,
  NUM_STREAMS
};

constexpr int MAX_FIELDS = 18;

// one observation at a unit boundary, fields in the order of field_name()
struct Event {
  Stream stream;
  int64_t cycle;  // rising clock edges since the start of the run, this one included
  int64_t radio;  // sample pairs the radio model had made by then
  int count;
  int64_t value[MAX_FIELDS];

  int64_t operator[](int index) const { return value[index]; }
};

const char *stream_name(Stream stream);
int field_count(Stream stream);
const char *field_name(Stream stream, int index);

// index of a named field, or -1
int field_index(Stream stream, const char *name);

using Callback = std::function<void(const Event &)>;

// Callbacks are called in simulation order, in the clock cycle of the event.
// Idle probes look for callbacks only every 256 clocks, so a callback
// registered once the run has started should be followed by a call of
// lgn_stage_pkg::refresh() in the testbench, or early events are missed.
int subscribe(Callback callback);
void unsubscribe(int handle);

}  // namespace lgn_stage

#endif
