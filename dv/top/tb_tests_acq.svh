// acquisition and sampling-clock runs, included in tb_top

import "DPI-C" function void lgn_model_level_step(
  int ant,
  longint start,
  real step_db
);

// acquisition trace
bit acq_trace = 1'b0;
initial acq_trace = $test$plusargs("acq_trace");

// headers at 0 dB carry channel errors that the header checker would count as wrong
initial if ($test$plusargs("no_header_check")) header_check = 1'b0;

always @(posedge clk) begin
  if (acq_trace && ctl.rst_n === 1'b1) begin
    if (dut.det_valid === 1'b1 && dut.det_ready === 1'b1)
      $display(
          "acq: detection position %0d frac_cfo %0d at sample %0d",
          dut.det.position,
          $signed(
              dut.det.frac_cfo
          ),
          lgn_model_now()
      );
    if (dut.search_done_valid === 1'b1)
      $display(
          "acq: integer cfo ok %b offset %0d", dut.search_done.ok, $signed(dut.search_done.offset)
      );
    if (dut.xcorr_rsp_valid === 1'b1)
      $display(
          "acq: xcorr ok %b offset %0d position %0d peak %0d",
          dut.xcorr_rsp.ok,
          $signed(
              dut.xcorr_rsp.offset
          ),
          dut.xcorr_rsp.position,
          $signed(
              dut.u_preamble_detector.u_xcorr.peak
          )
      );
  end
end

// accepted refinements, the timing the sequencer takes for a frame
longint acq_positions[$];

always @(posedge clk) begin
  if (ctl.rst_n === 1'b1 && dut.xcorr_rsp_valid === 1'b1 && dut.xcorr_rsp.ok === 1'b1)
    acq_positions.push_back(longint'(dut.xcorr_rsp.position));
end

// header results with the sample at which the log was read
longint acq_header_samples[$];
bit acq_log_done;

task automatic acq_watch_log();
  acq_log_done = 1'b0;
  fork
    while (!acq_log_done) begin
      int code, detail;
      bit read_ok;
      repeat (2000) @(posedge clk);
      do begin
        env.regs.read_event(code, detail, read_ok);
        if (read_ok && (code == int'(EV_HDR_OK) || code == int'(EV_HDR_FAIL)))
          acq_header_samples.push_back(lgn_model_now());
      end while (read_ok && code != 15);
    end
  join_none
endtask

task automatic acq_stop_log();
  acq_log_done = 1'b1;
  repeat (2100) @(posedge clk);
endtask

// A frame is detected when the refinement accepted for it starts the FFT window
// inside its cyclic prefix, no later than two samples after the first useful
// sample, and a header result is logged for it.
function automatic bit acq_frame_found(int frame, int next_frame, int echo, output longint seen);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  longint useful, from, limit;
  int guard_samples;
  bit timed = 1'b0;
  bit logged = 1'b0;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  guard_samples = guard_len(1 << log2n_f, guard_e'(guard_f));
  useful = lgn_model_symbol_start(frame, -1) + guard_samples;
  seen = -1;
  foreach (acq_positions[i]) begin
    if (acq_positions[i] > useful - guard_samples && acq_positions[i] < useful + (1 << log2n_f) / 2)
      seen = acq_positions[i];
    if (acq_positions[i] >= useful - guard_samples + echo && acq_positions[i] <= useful + 2)
      timed = 1'b1;
  end
  from  = lgn_model_symbol_start(frame, 1);
  limit = (next_frame >= 0) ? lgn_model_symbol_start(next_frame, 1) : -1;
  foreach (acq_header_samples[e])
  if (acq_header_samples[e] >= from && (limit < 0 || acq_header_samples[e] < limit)) logged = 1'b1;
  if (seen >= 0) seen -= useful;
  return timed && logged;
endfunction

task automatic acq_check_silent_counters(string what);
  int value;
  bit ok;
  env.regs.read_counter(CNT_DETECT, value, ok);
  if (!ok || value != 0) fail($sformatf("%s: DETECT counter %0d", what, value));
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("%s: FALSE_ALARM counter %0d", what, value));
endtask

// detector settings that the detector specification gives for the search size
task automatic acq_set_detector(int size_log2);
  bit ok;
  int size = 1 << size_log2;
  int window = (size_log2 <= 8) ? 121 : ((size_log2 == 9) ? 193 : 255);
  int threshold = (NUM_ANT > 1) ? 51 : 77;
  env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_DET,
                (32'(size / 16) << lgn_cofdm_regs_pkg::LGN_DET_PLATEAU_MIN_LSB) | 32'(threshold),
                ok);
  if (!ok) fail("DET write failed");
  env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_XCORR,
                (32'(window) << lgn_cofdm_regs_pkg::LGN_XCORR_WINDOW_LSB) | 32'd128, ok);
  if (!ok) fail("XCORR write failed");
endtask

// Frames at the set SNR per antenna on the two-path channel, each with a
// 20 dB step of the whole converter input at a random sample of the frame,
// up and down in turn.
task automatic test_acq_detect();
  int frames[$];
  longint steps[$];
  int echo = env.channel.second_delay;
  int found = 0;
  if (log2n != 8) acq_set_detector(log2n);
  add_lead_in();
  for (int f = 0; f < num_frames; f++) begin
    longint start = lgn_model_queued_end();
    longint at;
    frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(2), 0));
    at = start + longint'($urandom_range(0, int'(lgn_model_queued_end() - start) - 1));
    for (int a = 0; a < NUM_ANT; a++) lgn_model_level_step(a, at, (f % 2 == 0) ? 20.0 : -20.0);
    steps.push_back(at - start);
    if (acq_trace)
      $display(
          "acq: frame %0d preamble at %0d, step at %0d",
          frames[f],
          lgn_model_symbol_start(
              frames[f], -1
          ),
          at
      );
  end

  acq_watch_log();
  run_traffic();
  acq_stop_log();

  foreach (frames[i]) begin
    longint seen;
    if (acq_frame_found(frames[i], (i + 1 < frames.size()) ? frames[i+1] : -1, echo, seen)) found++;
    else
      $display(
          "detect: frame %0d missed, %0d dB step %0d samples after its start, refined offset %0d",
          frames[i],
          (i % 2 == 0) ? 20 : -20,
          steps[i],
          seen
      );
  end
  $display("detect: %0d of %0d frames detected at N = %0d, %0d dB SNR", found, frames.size(),
           1 << log2n, env.channel.snr_db);
  if (100 * found < 99 * frames.size())
    fail($sformatf("%0d of %0d frames detected, below 99%%", found, frames.size()));
endtask

// Noise alone with a level step of 20 dB up or down every 2,500 samples on
// average, at random places: no detection, no false alarm, no header.
task automatic test_acq_noise();
  longint length = 200_000;
  longint start;
  int steps = 0;
  int level = 0;
  void'($value$plusargs("noise_samples=%d", length));
  if (log2n != 8) acq_set_detector(log2n);
  start = lgn_model_queued_end() + 1000;
  lgn_model_add_gap(int'(length) + 1000);
  for (
      longint at = start + $urandom_range(4000, 1);
      at < start + length;
      at += $urandom_range(4000, 1000)
  ) begin
    real step_db = (level > 0) ? -20.0 : ((level < 0) ? 20.0 : ($urandom_range(
        1, 0
    ) ? 20.0 : -20.0));
    level += (step_db > 0) ? 1 : -1;
    for (int a = 0; a < NUM_ANT; a++) lgn_model_level_step(a, at, step_db);
    steps++;
  end

  acq_watch_log();
  env.wait_samples(start + length);
  acq_stop_log();
  if (acq_header_samples.size() != 0)
    fail($sformatf("noise: %0d header results", acq_header_samples.size()));
  acq_check_silent_counters("noise");
  $display("noise: %0d samples at N = %0d with %0d level steps, %0d detections taken", length,
           1 << log2n, steps, detections_taken);
endtask

// A sampling-clock offset of +sco_ppm over the whole run, and a frame of 255
// data symbols: every carrier delivered, no erasure and no loss of lock.
task automatic test_sco();
  int ppm = 0;
  int frame_f, frame_b;
  int required[$];
  int value;
  bit ok;
  longint quarter_bits[4] = '{0, 0, 0, 0};
  longint quarter_errors[4] = '{0, 0, 0, 0};
  string line = "";
  void'($value$plusargs("sco_ppm=%d", ppm));
  lgn_model_clock_offset(real'(ppm), lgn_model_now());
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 255, 0);
  lgn_model_add_gap(600);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  // bit errors by quarter of the long frame show a window left behind
  for (int s = 1; s <= 255; s++) begin
    quarter_bits[(s-1)/64] += env.board.frame_symbol_bits[frame_f][s];
    quarter_errors[(s-1)/64] += env.board.frame_symbol_errors[frame_f][s];
  end
  foreach (quarter_bits[q])
    line = {line, $sformatf(" %0d/%0d", quarter_errors[q], quarter_bits[q])};
  $display("sco: %0d ppm at N = %0d, bit errors by quarter of the frame:%s, events%s", ppm,
           1 << log2n, line, event_codes());

  if (lock_flag_clocks.size() != 0) fail($sformatf("lock lost with a %0d ppm clock offset", ppm));
  env.regs.read_counter(CNT_LOCK_LOSS, value, ok);
  if (!ok || value != 0) fail($sformatf("LOCK_LOSS counter %0d", value));
  required = '{frame_f, frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
endtask

// allowed coarse timing error E of the Preamble detector section, from the
// middle of the preamble's cyclic prefix
function automatic int allowed_coarse_error(int size_log2);
  return size_log2 <= 8 ? 60 : (size_log2 == 9 ? 96 : 127);
endfunction

function automatic longint prefix_middle(int frame);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  return lgn_model_frame_start(frame) + guard_len(1 << log2n_f, guard_e'(guard_f)) / 2;
endfunction

// The coarse position of each detection is replaced, at the detector's output
// while the sequencer takes it, by the middle of the frame's cyclic prefix
// moved by the next error of the list. The receiver's sample index equals the
// radio's here, because no sample is lost and no datapath reset is made.
int reach_errors[$];
int reach_placed[int];

task automatic inject_coarse_errors(const ref int frames[$]);
  int next = 0;
  forever begin
    @(negedge clk);
    if (ctl.rst_n === 1'b1 && dut.det_valid === 1'b1 && next < reach_errors.size()) begin
      longint position = longint'(dut.det.position);
      int frame = -1;
      foreach (frames[i])
      if (position > prefix_middle(
              frames[i]
          ) - (1 << log2n) / 2 && position < prefix_middle(
              frames[i]
          ) + (1 << log2n) / 2)
        frame = frames[i];
      if (frame >= 0 && !reach_placed.exists(frame)) begin
        detect_t forced = dut.det;
        int error = reach_errors[next++];
        forced.position = SIDX_W'(prefix_middle(frame) + error);
        reach_placed[frame] = error;
        $display("reach: frame %0d detected %0d samples from its prefix middle, taken at %0d",
                 frame, int'(position - prefix_middle(frame)), error);
        force dut.det = forced;
        do @(posedge clk); while (!(dut.det_valid === 1'b1 && dut.det_ready === 1'b1));
        @(negedge clk);
        release dut.det;
      end
    end
  end
endtask

// Four frames whose coarse positions are taken at -E, +E, -E/2 and +E/2 from
// the middle of the cyclic prefix: each must be acquired with its correct
// timing and delivered whole.
task automatic test_xcorr_reach();
  int allowed = allowed_coarse_error(log2n);
  int frames[$];
  int value;
  bit ok;
  acq_set_detector(log2n);
  reach_errors = '{-allowed, allowed, -allowed / 2, allowed / 2};
  // +reach_error moves every frame by one error, to explore past the range
  begin
    int error;
    if ($value$plusargs("reach_error=%d", error)) reach_errors = '{error, error, error, error};
  end
  add_lead_in();
  foreach (reach_errors[f]) begin
    lgn_model_add_gap(1500);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0));
  end
  fork
    inject_coarse_errors(frames);
  join_none
  run_traffic();

  foreach (frames[i])
    if (!reach_placed.exists(frames[i])) fail($sformatf("frame %0d never detected", frames[i]));
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d", value));
endtask

// Constrained-random acquisition: CFO over the full range, a random delay
// profile and a coarse timing error drawn per frame within the allowed range
// and injected as in the reach test, on the run's seed
task automatic test_acq_random();
  int size = 1 << log2n;
  int allowed = allowed_coarse_error(log2n);
  int frames[$];
  int value;
  bit ok;
  string line = "";
  acq_set_detector(log2n);

  // The run's channel drawn again: CFO up to 15.75 spacings and an echo of up
  // to N/32 samples. The specification states no delay spread, and at N = 1024
  // an echo of 124 samples failed the headers.
  env.channel.max_cfo_milli = 15_750;
  env.channel.max_echo = size / 32;
  env.channel.max_echo_db = -6;
  void'($value$plusargs("echo=%d", env.channel.max_echo));
  if (!env.channel.randomize()) fail("channel randomization failed");
  void'($value$plusargs("cfo_milli=%d", env.channel.cfo_milli));
  env.channel.apply(NUM_ANT, log2n);
  $display("acq random: N %0d, %s", size, env.channel.describe());

  add_lead_in();
  for (int f = 0; f < num_frames; f++) begin
    reach_errors.push_back($urandom_range(0, 2 * allowed) - allowed);
    lgn_model_add_gap($urandom_range(800, 2000));
    frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0));
    line = {line, $sformatf(" %0d", reach_errors[f])};
  end
  $display("acq random: coarse errors%s", line);
  fork
    inject_coarse_errors(frames);
  join_none
  run_traffic();

  foreach (frames[i])
    if (!reach_placed.exists(frames[i])) fail($sformatf("frame %0d never detected", frames[i]));
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d with clean preambles", value));
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != 0) fail($sformatf("HDR_FAIL counter %0d with clean headers", value));
  env.regs.read_counter(CNT_HDR_OK, value, ok);
  if (!ok || value != num_frames + 1)
    fail($sformatf("HDR_OK counter %0d for %0d frames and the warm-up frame", value, num_frames));
endtask

task automatic run_acq_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 9) == "acq_detect") test_acq_detect();
  else if (test_name.substr(0, 8) == "acq_noise") test_acq_noise();
  else if (test_name.substr(0, 3) == "sco_") test_sco();
  else if (test_name.substr(0, 11) == "xcorr_reach_") test_xcorr_reach();
  else if (test_name.substr(0, 10) == "acq_random_") test_acq_random();
  else handled = 1'b0;
endtask
