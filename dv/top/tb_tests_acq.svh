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
      $display("acq: detection position %0d frac_cfo %0d at sample %0d", dut.det.position,
               $signed(dut.det.frac_cfo), lgn_model_now());
    if (dut.search_done_valid === 1'b1)
      $display("acq: integer cfo ok %b offset %0d", dut.search_done.ok,
               $signed(dut.search_done.offset));
    if (dut.xcorr_rsp_valid === 1'b1)
      $display("acq: xcorr ok %b offset %0d position %0d peak %0d", dut.xcorr_rsp.ok,
               $signed(dut.xcorr_rsp.offset), dut.xcorr_rsp.position,
               $signed(dut.u_preamble_detector.u_xcorr.peak));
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
// Good headers refused for their range (FALSE_ALARM detail 4): a preamble that
// clips, after a quiet lead-in or across a step up, was detected and is no false
// alarm of the detector.
int acq_range_refused = 0;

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
        if (read_ok && code == int'(EV_FALSE_ALARM) && detail == 4) acq_range_refused++;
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

// detections taken by the sequencer
longint acq_detections[$];

always @(negedge clk) begin
  if (ctl.rst_n === 1'b1 && dut.det_valid === 1'b1 && dut.det_ready === 1'b1)
    acq_detections.push_back(longint'(dut.det.position));
end

// taken detections more than N/2 from the middle of every frame's cyclic prefix, which come
// from data symbols
function automatic int acq_stray_detections();
  int stray = 0;
  foreach (acq_detections[d]) begin
    bit near = 1'b0;
    for (int f = 0; f < lgn_model_num_frames(); f++) begin
      int log2n_f, guard_f, cons, data, frame_count, header_errors;
      int prefix;
      longint middle;
      lgn_model_frame_info(f, log2n_f, guard_f, cons, data, frame_count, header_errors);
      prefix = guard_len(1 << log2n_f, guard_e'(guard_f));
      middle = lgn_model_symbol_start(f, -1) + prefix / 2;
      if (acq_detections[d] > middle - (1 << log2n_f) / 2 &&
          acq_detections[d] < middle + (1 << log2n_f) / 2)
        near = 1'b1;
    end
    if (!near) stray++;
  end
  return stray;
endfunction

// detector settings that the detector specification gives for the search size
task automatic acq_set_detector(int size_log2);
  bit ok;
  int size = 1 << size_log2;
  int window = (size_log2 <= 8) ? 121 : ((size_log2 == 9) ? 193 : 255);
  int threshold = (NUM_ANT > 1) ? 51 : 77;
  env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_DET, (32'(size / 8) << lgn_cofdm_regs_pkg::LGN_DET_PLATEAU_MIN_LSB) | 32'(threshold), ok);
  if (!ok) fail("DET write failed");
  env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_XCORR, (32'(window) << lgn_cofdm_regs_pkg::LGN_XCORR_WINDOW_LSB) | 32'd128, ok);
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
  int value;
  int null_db = 0;
  if (log2n != 8) acq_set_detector(log2n);

  // antenna 1 in a deep null for the whole run, its noise unchanged
  void'($value$plusargs("null_db=%d", null_db));
  if (null_db != 0 && NUM_ANT > 1) begin
    lgn_model_step(1, 0, -real'(null_db));
    $display("detect: antenna 1 signal %0d dB down", null_db);
  end

  add_lead_in();
  for (int f = 0; f < num_frames; f++) begin
    longint start = lgn_model_queued_end();
    longint at;
    frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(2), 0));
    at = start + longint'($urandom_range(0, int'(lgn_model_queued_end() - start) - 1));
    for (int a = 0; a < NUM_ANT; a++) lgn_model_level_step(a, at, (f % 2 == 0) ? 20.0 : -20.0);
    steps.push_back(at - start);
    if (acq_trace)
      $display("acq: frame %0d preamble at %0d, step at %0d", frames[f], lgn_model_symbol_start(
               frames[f], -1), at);
  end

  acq_watch_log();
  run_traffic();
  acq_stop_log();

  foreach (frames[i]) begin
    longint seen;
    if (acq_frame_found(frames[i], (i + 1 < frames.size()) ? frames[i+1] : -1, echo, seen))
      found++;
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
  acq_read_counter(CNT_FALSE_ALARM, value);
  $display("detect: %0d detections taken, %0d away from every preamble, FALSE_ALARM %0d",
           acq_detections.size(), acq_stray_detections(), value);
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
  for (longint at = start + $urandom_range(4000, 1); at < start + length;
       at += $urandom_range(4000, 1000)) begin
    real step_db = (level > 0) ? -20.0 : ((level < 0) ? 20.0 : ($urandom_range(1, 0) ? 20.0 : -20.0));
    level += (step_db > 0) ? 1 : -1;
    for (int a = 0; a < NUM_ANT; a++) lgn_model_level_step(a, at, step_db);
    if (acq_trace) $display("acq: step %0.0f dB at %0d", step_db, at);
    steps++;
  end

  acq_watch_log();
  env.wait_samples(start + length);
  acq_stop_log();
  if (acq_header_samples.size() != 0)
    fail($sformatf("noise: %0d header results", acq_header_samples.size()));
  acq_check_silent_counters("noise");
  $display("noise: %0d samples at N = %0d with %0d level steps, %0d detections taken",
           length, 1 << log2n, steps, detections_taken);
endtask

task automatic acq_read_counter(counter_e which, output int value);
  bit ok;
  env.regs.read_counter(which, value, ok);
  if (!ok) fail("counter read failed");
endtask

// Level steps of 20 dB inside the autocorrelation window: in noise just before
// a preamble, across a preamble's plateau, and in noise alone. Every preamble
// is found with its timing, and no detection is taken outside the frames.
task automatic test_acq_step_window();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int echo = env.channel.second_delay;
  int frames[$];
  longint quiet_from[$];
  longint quiet_to[$];
  string where[$];
  int value;
  if (log2n != 8) acq_set_detector(log2n);
  add_lead_in();

  // in noise, a quarter symbol before the preamble
  lgn_model_add_gap(3000);
  for (int a = 0; a < NUM_ANT; a++)
    lgn_model_level_step(a, lgn_model_queued_end() - size / 4, 20.0);
  frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  where.push_back("step up in noise before the preamble");
  lgn_model_add_gap(3000);
  for (int a = 0; a < NUM_ANT; a++)
    lgn_model_level_step(a, lgn_model_queued_end() - size / 4, -20.0);
  frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  where.push_back("step down in noise before the preamble");

  // across the plateau: the middle of the useful part lies in every window of the plateau
  lgn_model_add_gap(3000);
  for (int a = 0; a < NUM_ANT; a++)
    lgn_model_level_step(a, lgn_model_queued_end() + prefix + size / 2, 20.0);
  frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  where.push_back("step up across the plateau");
  lgn_model_add_gap(3000);
  for (int a = 0; a < NUM_ANT; a++)
    lgn_model_level_step(a, lgn_model_queued_end() + prefix + size / 2, -20.0);
  frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  where.push_back("step down across the plateau");

  // in noise alone, up then down, far from any preamble
  quiet_from.push_back(lgn_model_queued_end());
  lgn_model_add_gap(8 * size + 4000);
  quiet_to.push_back(lgn_model_queued_end());
  for (int a = 0; a < NUM_ANT; a++) begin
    lgn_model_level_step(a, quiet_from[0] + 2000, 20.0);
    lgn_model_level_step(a, quiet_from[0] + 2000 + 4 * size, -20.0);
  end
  frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  where.push_back("frame after the steps in noise");

  if (acq_trace)
    foreach (frames[i])
    $display("acq: frame %0d preamble at %0d, %s", frames[i], lgn_model_symbol_start(frames[i], -1),
             where[i]);

  acq_watch_log();
  run_traffic();
  acq_stop_log();

  foreach (frames[i]) begin
    longint seen;
    if (!acq_frame_found(frames[i], (i + 1 < frames.size()) ? frames[i+1] : -1, echo, seen))
      fail($sformatf("%s: frame %0d not found with its timing (refined offset %0d)", where[i],
                     frames[i], seen));
  end

  // no detection from the steps in noise alone
  foreach (acq_detections[d])
  if (acq_detections[d] >= quiet_from[0] && acq_detections[d] < quiet_to[0] - size)
    fail($sformatf("detection at sample %0d from the steps in noise alone", acq_detections[d]));
  acq_read_counter(CNT_FALSE_ALARM, value);
  if (value != acq_range_refused)
    fail($sformatf("FALSE_ALARM counter %0d, %0d of them range refusals", value, acq_range_refused));
  $display("step window: %0d frames, %0d detections taken, %0d range refusals", frames.size(),
           acq_detections.size(), acq_range_refused);
endtask

// Frames at the detector settings the specification gives for the size: all
// delivered, and no false alarm.
task automatic test_acq_settings();
  int value;
  int stray;
  if (log2n != 8) acq_set_detector(log2n);
  add_lead_in();
  queue_frames(num_frames, 4);
  acq_watch_log();
  run_traffic();
  acq_stop_log();
  check_delivery(1'b1);
  check_bit_errors();
  check_counters();
  acq_read_counter(CNT_FALSE_ALARM, value);
  if (value != acq_range_refused)
    fail($sformatf("FALSE_ALARM counter %0d over %0d frames, %0d of them range refusals", value,
                   num_frames, acq_range_refused));
  stray = acq_stray_detections();
  $display("settings: N = %0d, %0d frames, %0d detections taken, %0d away from every preamble",
           1 << log2n, num_frames, acq_detections.size(), stray);
  if (stray != 0) fail($sformatf("%0d detections on data symbols of clean frames", stray));
endtask

// one static path on every antenna, from the channel drawn for the run
function automatic void acq_single_path();
  for (int a = 0; a < NUM_ANT; a++) begin
    lgn_model_clear_paths(a);
    lgn_model_add_path(a, 0, 0.0, real'($urandom_range(0, 6283)) / 1000.0, 0.0);
  end
endfunction

// both frames acquired and delivered whole, with the detections and counts printed
task automatic acq_check_pair(int first, int second, string what);
  int frames[2] = '{first, second};
  int value;
  foreach (frames[i]) begin
    longint seen;
    if (!acq_frame_found(frames[i], i == 0 ? second : -1, 0, seen))
      fail($sformatf("%s: frame %0d not acquired (refined offset %0d from its first useful sample)",
                     what, frames[i], seen));
  end
  foreach (acq_detections[d]) $display("%s: detection taken at sample %0d", what, acq_detections[d]);
  acq_read_counter(CNT_FALSE_ALARM, value);
  $display("%s: preambles at %0d and %0d, %0d detections taken, FALSE_ALARM %0d", what,
           lgn_model_symbol_start(first, -1), lgn_model_symbol_start(second, -1),
           acq_detections.size(), value);
  check_delivery(1'b1);
  check_bit_errors();
  check_counters();
endtask

// Noise from the first pair after the hardware reset and a frame whose first
// sample is pair +lead (126 unless given, or drawn from +lead_min to
// +lead_max), so that the detector's run on its preamble starts before the
// running sums, restarted by the size write, give a valid metric. A second
// frame follows after a gap. +null_db puts antenna 1's signal that far down.
// +force_coarse takes the first frame's detection at that error from the middle
// of its cyclic prefix, as the reach test does, which with a short lead puts
// the coarse position before pair 0.
int cut_forced_frames[$];

task automatic test_acq_restart_cut();
  int lead = 126;
  int lead_min = 0, lead_max = 0;
  int null_db = 0;
  int first, second;
  void'($value$plusargs("lead=%d", lead));
  if ($value$plusargs("lead_min=%d", lead_min) && $value$plusargs("lead_max=%d", lead_max))
    lead = $urandom_range(lead_min, lead_max);
  acq_set_detector(log2n);
  acq_single_path();
  void'($value$plusargs("null_db=%d", null_db));
  if (null_db != 0 && NUM_ANT > 1) begin
    lgn_model_step(1, 0, -real'(null_db));
    $display("restart cut: antenna 1 signal %0d dB down", null_db);
  end
  lgn_model_add_gap(0);
  if (lgn_model_queued_end() > lead)
    fail($sformatf("%0d samples sent before the frame of pair %0d was queued",
                   lgn_model_queued_end(), lead));
  else lgn_model_add_gap(lead - int'(lgn_model_queued_end()));
  first = lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0);
  lgn_model_add_gap(3000);
  second = lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0);
  begin
    int error;
    if ($value$plusargs("force_coarse=%d", error)) begin
      cut_forced_frames.push_back(first);
      fork
        inject_coarse_error_list('{error}, cut_forced_frames);
      join_none
    end
  end
  $display("restart cut: frame %0d from sample %0d, first useful sample %0d", first,
           lgn_model_symbol_start(first, -1), lgn_model_symbol_start(first, -1) + guard_len(
           1 << log2n, guard_e'(guard)));
  // +input_after_cfg holds the radio until the register writes are done, so pair 0 follows them
  if ($test$plusargs("input_after_cfg")) begin
    if (env.radio.accepted[0] != 0) fail("input accepted before the register writes");
    env.radio.running = 1;
    env.radio.resume_now = 1;
  end
  acq_watch_log();
  run_traffic();
  acq_stop_log();
  acq_check_coarse(first);
  if ($test$plusargs("acquire_only")) acq_check_cut(first, second);
  else acq_check_pair(first, second, "restart cut");
endtask

// The detection taken nearest the middle of the first frame's cyclic prefix
// must lie within the allowed coarse timing error of it.
task automatic acq_check_coarse(int first);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  int prefix, allowed, error;
  int nearest = 1 << 30;
  longint middle;
  lgn_model_frame_info(first, log2n_f, guard_f, cons, data, frame_count, header_errors);
  prefix = guard_len(1 << log2n_f, guard_e'(guard_f));
  allowed = (log2n_f <= 8) ? 60 : ((log2n_f == 9) ? 96 : 127);
  middle = lgn_model_symbol_start(first, -1) + prefix / 2;

  // positions are modulo 2^32, so one early in the first samples wraps
  foreach (acq_detections[d]) begin
    error = int'(acq_detections[d] - middle);
    if (error > -(1 << log2n_f) / 2 && error < (1 << log2n_f) / 2 &&
        (error < 0 ? -error : error) < (nearest < 0 ? -nearest : nearest))
      nearest = error;
  end
  if (nearest == 1 << 30) fail($sformatf("restart cut: no detection taken for frame %0d", first));
  else if (nearest < -allowed || nearest > allowed)
    fail($sformatf("restart cut: detection %0d samples from the middle of the prefix, beyond %0d",
                   nearest, allowed));
  else $display("restart cut: coarse error %0d", nearest);
endtask

// At low SNR the first frame must be acquired: the refinement accepted for it
// starts the FFT window in the prefix.
task automatic acq_check_cut(int first, int second);
  longint seen;
  int value;
  if (!acq_frame_found(first, second, 0, seen))
    fail($sformatf("restart cut: frame %0d not acquired (refined offset %0d from its first useful sample)",
                   first, seen));
  acq_read_counter(CNT_FALSE_ALARM, value);
  $display("restart cut: refined offset %0d, %0d detections taken, FALSE_ALARM %0d", seen,
           acq_detections.size(), value);
endtask

// A frame at the size of the run, during which FRAME, DET and XCORR are
// written for +next_log2n and +next_guard, and 16 samples after its end a
// frame at the new size.
task automatic test_acq_size_change();
  int next_log2n = 10;
  int next_guard = int'(GUARD_1_16);
  int first, second;
  bit ok;
  void'($value$plusargs("next_log2n=%d", next_log2n));
  void'($value$plusargs("next_guard=%d", next_guard));
  acq_single_path();
  add_lead_in();
  first = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 4, 0);
  lgn_model_add_gap(16);
  second = lgn_model_add_frame(next_log2n, next_guard, int'(CONST_QPSK), 2, 0);
  env.wait_samples(lgn_model_symbol_start(first, 2));
  env.regs.configure(next_log2n, next_guard, iterations, time_interp, ok);
  if (!ok) fail($sformatf("size write during the frame failed (%s)", env.apb.last_error));
  acq_set_detector(next_log2n);
  acq_watch_log();
  run_traffic();
  acq_stop_log();
  acq_check_pair(first, second, "size change");
endtask

// After a warm-up frame at the size of the run, noise and a frame at
// +next_log2n and +next_guard. FRAME and DET are written for that size
// +restart_at samples (or a draw from +restart_min to +restart_max) after the
// frame's first useful sample, so the detector restarts inside the preamble's
// useful part and its run is cut. A second frame at the new size follows after
// a gap, and both must be acquired.
task automatic test_acq_cut_early();
  int next_log2n = 10;
  int next_guard = int'(GUARD_1_16);
  int restart_at = 100;
  int restart_min = 0, restart_max = 0;
  int null_db = 0;
  int first, second, useful;
  int frames[2];
  bit ok;
  void'($value$plusargs("next_log2n=%d", next_log2n));
  void'($value$plusargs("next_guard=%d", next_guard));
  void'($value$plusargs("restart_at=%d", restart_at));
  if ($value$plusargs("restart_min=%d", restart_min) &&
      $value$plusargs("restart_max=%d", restart_max))
    restart_at = $urandom_range(restart_min, restart_max);
  acq_single_path();
  void'($value$plusargs("null_db=%d", null_db));
  if (null_db != 0 && NUM_ANT > 1) lgn_model_step(1, 0, -real'(null_db));

  // the warm-up frame leaves the receiver idle well before the next preamble
  add_lead_in();
  lgn_model_add_gap(3000);
  first = lgn_model_add_frame(next_log2n, next_guard, pick_const(), pick_num_data(4), 0);
  lgn_model_add_gap(3000);
  second = lgn_model_add_frame(next_log2n, next_guard, pick_const(), pick_num_data(4), 0);
  lgn_model_add_gap(4 << next_log2n);
  useful = int'(lgn_model_symbol_start(first, -1)) + guard_len(1 << next_log2n,
                                                               guard_e'(next_guard));
  $display("cut early: frame %0d, first useful sample %0d, size written at %0d", first, useful,
           useful + restart_at);

  env.wait_samples(useful + restart_at);
  env.regs.configure(next_log2n, next_guard, iterations, time_interp, ok);
  if (!ok) fail($sformatf("size write during the preamble failed (%s)", env.apb.last_error));
  acq_set_detector(next_log2n);
  acq_watch_log();
  run_traffic();
  acq_stop_log();
  acq_check_coarse(first);

  frames = '{first, second};
  foreach (frames[i]) begin
    longint seen;
    if (!acq_frame_found(frames[i], i == 0 ? second : -1, 0, seen))
      fail($sformatf("cut early: frame %0d not acquired (refined offset %0d)", frames[i], seen));
  end
  if (!$test$plusargs("acquire_only")) begin
    check_delivery(1'b1);
    check_bit_errors();
    check_counters();
  end
endtask

task automatic run_acq_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 9) == "acq_detect") test_acq_detect();
  else if (test_name.substr(0, 8) == "acq_noise") test_acq_noise();
  else if (test_name.substr(0, 14) == "acq_step_window") test_acq_step_window();
  else if (test_name.substr(0, 11) == "acq_settings") test_acq_settings();
  else if (test_name.substr(0, 14) == "acq_restart_cut") test_acq_restart_cut();
  else if (test_name.substr(0, 11) == "acq_cut_lead") test_acq_restart_cut();
  else if (test_name.substr(0, 14) == "acq_size_change") test_acq_size_change();
  else if (test_name.substr(0, 12) == "acq_cut_early") test_acq_cut_early();
  else handled = 1'b0;
endtask
