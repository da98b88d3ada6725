#include "lgn_stage_sink.h"

#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

extern "C" long long lgn_model_now();

namespace lgn_stage {

namespace {

struct StreamInfo {
  const char *name;
  const char *fields[MAX_FIELDS];
};

// field lists, in the order of the probes' calls and of the log columns
const StreamInfo kStreams[NUM_STREAMS] = {
    {"gain", {"ant", "code", "sidx"}},
    {"pair", {"sidx", "re0", "im0", "tag0", "re1", "im1", "tag1"}},
    {"plateau", {"start", "length", "used", "peak_re", "peak_im"}},
    {"detect", {"op", "position", "frac_cfo", "halves_best"}},
    {"int_cfo", {"slot", "log2n", "ok", "offset"}},
    {"xcorr", {"op", "position", "log2n", "ok", "offset", "halves_known", "halves_whole",
               "halves_best", "halves_level"}},
    {"nco", {"sidx", "ant", "dest", "phase", "freq", "anchor_sidx", "anchor_phase"}},
    {"freq", {"op", "freq", "anchor_sidx", "anchor_phase", "delta", "error"}},
    {"fft_in",
     {"slot", "sym", "kind", "ant", "index", "sidx", "re", "im", "exponent", "sat", "raw_re",
      "raw_im", "tag"}},
    {"fft_out",
     {"slot", "sym", "kind", "ant", "bin", "re", "im", "exponent", "first", "last", "shift",
      "log2n", "guard", "num_data", "parity"}},
    {"fft_done", {"slot", "exp0", "exp1", "sat"}},
    {"slot",
     {"slot", "kind", "sym", "pilot_phase", "exp0", "exp1", "shift", "nvar0", "nvar1", "bad",
      "log2n", "guard", "const", "num_data", "parity", "ant_off"}},
    {"pass",
     {"slot", "pass", "final", "erase", "kind", "sym", "frame_start", "frame_end", "log2n",
      "const"}},
    {"pilot", {"slot", "sym", "bad", "jump", "cpe", "slope", "snr", "nvar0", "nvar1"}},
    {"chest",
     {"slot", "sym", "pass", "final", "carrier", "pilot", "exponent", "h0_re", "h0_im", "h1_re",
      "h1_im", "y0_re", "y0_im", "y1_re", "y1_im", "y_exp0", "y_exp1"}},
    {"chest_req", {"slot", "sym", "time_interp", "num_data", "shift"}},
    {"window", {"later", "slot", "sym"}},
    {"lock", {"state", "previous", "sidx"}},
    {"metric", {"sidx", "p_re", "p_im", "above", "full", "blank"}},
    {"job",
     {"slot", "kind", "sym", "start", "shift", "log2n", "guard", "const", "num_data", "parity",
      "half", "ant_off"}},
    {"search", {"log2n", "sidx"}},
    {"seq",
     {"op", "position", "period", "early", "status", "sym", "slot", "good", "const", "num_data",
      "open", "sidx"}},
    {"supervisor", {"op", "cause", "state", "bad_run", "good_run", "sidx"}},
    {"event", {"code", "detail"}},
    {"count", {"index"}},
    {"pass_out", {"slot", "sym", "carrier", "saturated"}},
};

using CallbackList = std::vector<Callback>;

struct Sink {
  std::string prefix;
  FILE *files[NUM_STREAMS] = {};
  std::map<int, Callback> callbacks;
  int next_handle = 1;

  // Events are handed to a list rebuilt only when the subscriptions change. A callback that
  // changes them while it runs does not disturb the list being walked.
  std::shared_ptr<const CallbackList> current = std::make_shared<const CallbackList>();

  void rebuild() {
    auto list = std::make_shared<CallbackList>();
    for (const auto &entry : callbacks) list->push_back(entry.second);
    current = std::move(list);
  }

  ~Sink() { close(); }

  void close() {
    for (FILE *&file : files) {
      if (file) fclose(file);
      file = nullptr;
    }
  }

  FILE *file(Stream stream) {
    if (prefix.empty()) return nullptr;
    if (!files[stream]) {
      const std::string path = prefix + "." + kStreams[stream].name + ".log";
      files[stream] = fopen(path.c_str(), "w");
      if (!files[stream]) {
        fprintf(stderr, "stage sink: cannot open %s\n", path.c_str());
        prefix.clear();
        return nullptr;
      }
      fprintf(files[stream], "# cycle radio");
      for (int i = 0; i < field_count(stream); i++)
        fprintf(files[stream], " %s", kStreams[stream].fields[i]);
      fprintf(files[stream], "\n");
    }
    return files[stream];
  }
};

Sink &sink() {
  static Sink instance;
  return instance;
}

}  // namespace

const char *stream_name(Stream stream) { return kStreams[stream].name; }

int field_count(Stream stream) {
  static int counts[NUM_STREAMS] = {};
  if (counts[stream] == 0) {
    while (counts[stream] < MAX_FIELDS && kStreams[stream].fields[counts[stream]])
      counts[stream]++;
  }
  return counts[stream];
}

const char *field_name(Stream stream, int index) {
  return index >= 0 && index < field_count(stream) ? kStreams[stream].fields[index] : nullptr;
}

int field_index(Stream stream, const char *name) {
  for (int i = 0; i < field_count(stream); i++)
    if (strcmp(kStreams[stream].fields[i], name) == 0) return i;
  return -1;
}

int subscribe(Callback callback) {
  Sink &s = sink();
  const int handle = s.next_handle++;
  s.callbacks[handle] = std::move(callback);
  s.rebuild();
  return handle;
}

void unsubscribe(int handle) {
  Sink &s = sink();
  s.callbacks.erase(handle);
  s.rebuild();
}

}  // namespace lgn_stage

using namespace lgn_stage;

extern "C" {

void lgn_stage_open(const char *prefix) {
  Sink &s = sink();
  s.close();
  s.prefix = prefix ? prefix : "";
}

int lgn_stage_active() {
  const Sink &s = sink();
  return !s.prefix.empty() || !s.callbacks.empty();
}

void lgn_stage_close() { sink().close(); }

int lgn_stage_stream_count() { return NUM_STREAMS; }

const char *lgn_stage_stream_name(int stream) {
  return stream >= 0 && stream < NUM_STREAMS ? stream_name(static_cast<Stream>(stream)) : "";
}

void lgn_stage_put(int stream, long long cycle, long long v0, long long v1, long long v2,
                   long long v3, long long v4, long long v5, long long v6, long long v7,
                   long long v8, long long v9, long long v10, long long v11, long long v12,
                   long long v13, long long v14, long long v15, long long v16, long long v17) {
  if (stream < 0 || stream >= NUM_STREAMS) return;
  Event event;
  event.stream = static_cast<Stream>(stream);
  event.cycle = cycle;
  event.radio = lgn_model_now();
  event.count = field_count(event.stream);
  const long long values[MAX_FIELDS] = {v0, v1,  v2,  v3,  v4,  v5,  v6,  v7,  v8,
                                        v9, v10, v11, v12, v13, v14, v15, v16, v17};
  for (int i = 0; i < MAX_FIELDS; i++) event.value[i] = i < event.count ? values[i] : 0;

  Sink &s = sink();
  if (FILE *file = s.file(event.stream)) {
    fprintf(file, "%lld %lld", static_cast<long long>(event.cycle),
            static_cast<long long>(event.radio));
    for (int i = 0; i < event.count; i++)
      fprintf(file, " %lld", static_cast<long long>(event.value[i]));
    fprintf(file, "\n");
  }

  if (!s.callbacks.empty()) {
    const std::shared_ptr<const CallbackList> list = s.current;
    for (const Callback &callback : *list) callback(event);
  }
}

}  // extern "C"
