#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>

#include "lgn_rx_control.h"
#include "lgn_rx_front.h"
#include "lgn_rx_front_stage.h"
#include "lgn_rx_seq.h"
#include "lgn_rx_stage_check.h"
#include "lgn_stage_sink.h"

namespace lgn {

namespace {

// register image of the fields the front end reads, reset values first
class FrontRegisters {
 public:
  explicit FrontRegisters(int num_ant) : num_ant_(num_ant) { reset(); }

  void reset() {
    image_ = {{LGN_COFDM_CONTROL_OFFSET, LGN_COFDM_CONTROL_RESET},
              {LGN_COFDM_FRAME_OFFSET, LGN_COFDM_FRAME_RESET},
              {LGN_COFDM_CFO_INIT_OFFSET, LGN_COFDM_CFO_INIT_RESET},
              {LGN_COFDM_TRACK_OFFSET, LGN_COFDM_TRACK_RESET},
              {LGN_COFDM_AGC_LEVEL_OFFSET, LGN_COFDM_AGC_LEVEL_RESET},
              {LGN_COFDM_AGC_TIMING_OFFSET, LGN_COFDM_AGC_TIMING_RESET},
              {LGN_COFDM_DET_OFFSET, (0x20u << 16) | (num_ant_ == 1 ? 77u : 51u)},
              {LGN_COFDM_XCORR_OFFSET, LGN_COFDM_XCORR_RESET}};
  }

  void write(int addr, uint32_t data, int strobe) {
    auto it = image_.find(addr & 0xffc);
    if (it == image_.end()) return;
    it->second = apb_merge(it->second, data, strobe);
  }

  FrontConfig config() const {
    FrontConfig cfg;
    uint32_t control = image_.at(LGN_COFDM_CONTROL_OFFSET), frame = image_.at(LGN_COFDM_FRAME_OFFSET);
    uint32_t level = image_.at(LGN_COFDM_AGC_LEVEL_OFFSET), timing = image_.at(LGN_COFDM_AGC_TIMING_OFFSET);
    uint32_t det = image_.at(LGN_COFDM_DET_OFFSET), xcorr = image_.at(LGN_COFDM_XCORR_OFFSET);
    cfg.enable = control & 1;
    cfg.log2n = frame & 15;
    cfg.guard = (frame >> 4) & 3;
    cfg.cfo_init = static_cast<int32_t>(image_.at(LGN_COFDM_CFO_INIT_OFFSET));
    cfg.track_gain = static_cast<uint16_t>(image_.at(LGN_COFDM_TRACK_OFFSET) & 0xffff);
    cfg.agc.target = level & 0xff;
    cfg.agc.clip_level = (level >> 8) & 0xff;
    cfg.agc.attack_step = (level >> 16) & 15;
    cfg.agc.decay_step = (level >> 20) & 15;
    cfg.agc.window_log2 = (level >> 24) & 0xff;
    cfg.agc.settle = timing & 0xfff;
    cfg.agc.delay = (timing >> 12) & 15;
    cfg.agc.init_gain = (timing >> 16) & 63;
    cfg.det.threshold = det & 0xff;
    cfg.det.plateau_min = (det >> 16) & 0x3ff;
    cfg.det.xcorr_threshold = xcorr & 0xff;
    cfg.det.xcorr_window = (xcorr >> 8) & 0xff;
    return cfg;
  }

 private:
  int num_ant_;
  std::map<int, uint32_t> image_;
};

struct PortClock {
  FrontPorts ports;
  bool write = false;
  int addr = 0;
  uint32_t data = 0;
  int strobe = 0;
};

struct FrontCheck {
  std::unique_ptr<RxFront> front;
  std::unique_ptr<FrontRegisters> registers;
  std::unique_ptr<FrontStageCheck> stage;
  int64_t cycle = 0;
  int num_ant = 2;
  bool have_previous = false;
  PortClock previous;
  long long updates = 0;
  long long codes_compared = 0;
  long long mismatches = 0;
  int reported = 0;
  bool trace = false;
  long long skew_errors = 0;
  int search_log2n = -1;
  int search_guard = -1;
  std::vector<FrontObserver> observers;
};

FrontCheck &check() {
  static FrontCheck instance;
  return instance;
}

void mismatch(FrontCheck &state, const char *what, int ant, int expected, int observed) {
  state.mismatches++;
  if (front_first_difference().empty())
    front_first_difference() = "clock " + std::to_string(state.front->clock_count()) +
                               " antenna " + std::to_string(ant) + " " + what + ": model " +
                               std::to_string(expected) + ", port " + std::to_string(observed);
  if (state.reported++ < 20)
    std::printf("front: clock %lld antenna %d %s: model %d, port %d\n",
                static_cast<long long>(state.front->clock_count()), ant, what, expected,
                observed);
}

}  // namespace

RxFront *front_model() { return check().front.get(); }

bool front_integer_result(int slot, int log2n, IntCfoResult &result) {
  return check().stage && check().stage->integer_result(slot, log2n, result);
}

bool front_xcorr_result(XcorrResult &result) {
  return check().stage && check().stage->xcorr_result(result);
}

int observe_front(const FrontObserver &observer) {
  check().observers.push_back(observer);
  return static_cast<int>(check().observers.size()) - 1;
}

}  // namespace lgn

using namespace lgn;

extern "C" void lgn_front_open(int num_ant, int n_max, int in_w, int forced_detection) {
  FrontCheck &state = check();
  FrontBuild build;
  build.num_ant = num_ant;
  build.n_max = n_max;
  build.in_w = in_w;
  state.num_ant = num_ant;
  state.front.reset(new RxFront(build));
  state.registers.reset(new FrontRegisters(num_ant));
  state.front->set_config(state.registers->config());
  state.stage.reset(new FrontStageCheck(*state.front, num_ant));
  state.stage->set_forced_detection(forced_detection != 0);
  rx_sequencer().set_forced_detection(forced_detection != 0);
  lgn_stage::subscribe([](const lgn_stage::Event &event) {
    if (check().stage) check().stage->event(event);
  });
  rx_sequencer().listen_jobs([](long long cycle, const FftJob &job) {
    // the seed job transforms the preamble again with the NCO already set
    if (check().stage && job.kind == KIND_PREAMBLE && !rx_sequencer().seeding())
      check().stage->preamble_job(cycle, job.ctx.log2n, job.ctx.guard);
  });
  listen_blocks([](const ChainedBlock &chained) {
    if (check().stage && chained.kind == KIND_PREAMBLE)
      check().stage->chained_preamble(chained.slot, chained.block.ant, chained.block.bin,
                                      chained.block.re, chained.block.im);
  });
  listen_reports([](const ChainedReport &chained) {
    if (check().stage)
      check().stage->chained_report(chained.cycle, chained.report.cpe, chained.report.bad);
  });
  state.trace = std::getenv("LGN_FRONT_TRACE") != nullptr;
  state.front->set_trace(state.trace);
}

// Called in every clock with the ports of its rising edge. The model runs the
// clocks from the previous call up to this one, with the previous call's
// ports, and compares the gain port of this call with the last of them.
extern "C" int lgn_front_clock(long long cycle, int rst_n, int tvalid, int tready,
                                unsigned tdata0, unsigned tdata1, int gain_update,
                                int gain_code0, int gain_code1, int apb_write, int paddr,
                                unsigned pwdata, int pstrb) {
  FrontCheck &state = check();
  if (!state.front) return 0;
  PortClock now;
  now.ports.rst_n = rst_n != 0;
  for (int ant = 0; ant < 2; ant++) {
    now.ports.tvalid[ant] = (tvalid >> ant) & 1;
    now.ports.tready[ant] = (tready >> ant) & 1;
  }
  now.ports.tdata[0] = tdata0;
  now.ports.tdata[1] = tdata1;
  now.write = apb_write != 0;
  now.addr = paddr;
  now.data = pwdata;
  now.strobe = pstrb;

  if (state.have_previous) {
    RxFront &front = *state.front;
    for (int64_t clock = state.cycle; clock < cycle; clock++) {
      bool first = clock == state.cycle;
      bool last = clock == cycle - 1;
      FrontPorts ports = state.previous.ports;
      if (!first) ports.tvalid[0] = ports.tvalid[1] = false;
      // gate and search size of the clock whose decision the gain port shows next
      uint32_t sidx = 0;
      bool presenting = front.presenting(sidx);
      SeqAgcGate gate = rx_sequencer().agc_gate(clock, presenting, sidx);
      front.set_sequencer_hold(gate.freeze, gate.step_enable);
      int log2n = rx_sequencer().search_log2n(clock);
      if (log2n != state.search_log2n) {
        state.search_log2n = log2n;
        front.search_size(clock - 1, log2n);
      }
      int guard = rx_sequencer().search_guard(clock);
      if (guard != state.search_guard) {
        state.search_guard = guard;
        front.search_guard(clock - 1, guard);
      }
      if (state.trace && presenting && gate.step_enable && !gate.freeze)
        std::printf("front: clock %lld step enabled for pair %u, detector busy %d\n",
                    static_cast<long long>(clock), sidx, front.detector_busy());
      bool was_clear = front.clearing();
      front.clock(ports);
      for (const FrontObserver &observer : state.observers) observer(front, clock);

      // skew errors of the input pairing
      if (!ports.rst_n) state.skew_errors = front.skew_errors();
      if (front.skew_errors() != state.skew_errors) {
        state.skew_errors = front.skew_errors();
        predictions().count(COUNT_SKEW, clock + 1);
        predictions().event(EVENT_SKEW, 0, clock + 1, "front");
        rx_sequencer().skew_error(clock + 1);
      }
      if (!ports.rst_n) {
        state.stage->reset(true, clock);
        state.search_log2n = -1;
        state.search_guard = -1;
      } else if (front.clearing() && !was_clear) {
        state.stage->reset(false, clock);
      }
      state.stage->run_until(clock);
      if (state.trace && front.pair_valid() && front.pair().sidx < 4)
        std::printf("front: clock %lld pair %u taken\n", static_cast<long long>(clock),
                    front.pair().sidx);
      if (!ports.rst_n) {
        state.registers->reset();
      } else if (first && state.previous.write) {
        state.registers->write(state.previous.addr, state.previous.data, state.previous.strobe);
        if (state.trace)
          std::printf("front: clock %lld register 0x%03x written 0x%08x\n",
                      static_cast<long long>(clock), state.previous.addr, state.previous.data);
      }
      front.set_config(state.registers->config());

      int codes[2] = {gain_code0, gain_code1};
      for (int ant = 0; ant < state.num_ant && !front.in_reset() && now.ports.rst_n; ant++) {
        bool port_update = last && ((gain_update >> ant) & 1);
        if (port_update != front.gain_update(ant))
          mismatch(state, "update with nothing pending", ant, front.gain_update(ant),
                   port_update);
        if (!last) continue;
        if (port_update) state.updates++;
        if (port_update && state.trace)
          std::printf("front: clock %lld antenna %d port update code %d\n",
                      static_cast<long long>(front.clock_count()), ant, codes[ant]);
        state.codes_compared++;
        if (codes[ant] != front.gain_code(ant))
          mismatch(state, "gain code", ant, front.gain_code(ant), codes[ant]);
      }
    }
  }
  state.previous = now;
  state.have_previous = true;
  state.cycle = cycle;
  return !front_first_difference().empty();
}

extern "C" const char *lgn_front_first() { return front_first_difference().c_str(); }

extern "C" int lgn_front_finish() {
  FrontCheck &state = check();
  if (!state.front) return 0;
  std::printf("front: %lld gain updates, %lld gain codes compared, %lld mismatches\n",
              state.updates, state.codes_compared, state.mismatches);
  state.stage->finish(state.cycle);
  state.stage->print();

  long long compared = state.codes_compared + state.stage->compared();
  long long mismatches = state.mismatches + state.stage->mismatches();
  std::printf("front model: %lld values compared, %lld mismatches%s%s\n", compared, mismatches,
              mismatches ? ", first: " : "", front_first_difference().c_str());
  return mismatches != 0;
}
