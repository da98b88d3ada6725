// acquisition and sampling-clock runs, included in tb_top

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
  check_lock_counters(0);
endtask

// The preamble of each frame is reshaped so that the detector's coarse
// position lands near a chosen error from its unbiased place (negative is
// early). Each frame follows silence, which makes the position a further
// N (t - t^2) / 4 samples early for a threshold t, and every sample added to
// or silenced at the front of the periodic part moves it half a sample.
function automatic real detector_threshold();
  return (NUM_ANT == 1 ? 77.0 : 51.0) / 256.0;
endfunction

function automatic int reach_extension(int size, int target_error);
  real t = detector_threshold();
  real bias = real'(size) * (t - t * t) / 4.0;
  return int'($floor(-2.0 * (real'(target_error) + bias) + 0.5));
endfunction

// the latest coarse position that silencing the cyclic prefix can place
function automatic int reach_latest(int size, int prefix);
  real t = detector_threshold();
  return int'($floor(real'(prefix) / 2.0 - real'(size) * (t - t * t) / 4.0));
endfunction

// Coarse error of a frame as the radio model's copy of the detector places
// it, or a value far outside any range when it found no run
function automatic int coarse_error_of(int frame);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  longint unbiased, position;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  unbiased = lgn_model_frame_start(frame) + guard_len(1 << log2n_f, guard_e'(guard_f)) / 2 +
      (1 << log2n_f) / 64;
  position = lgn_model_coarse_position(unbiased, 1 << (log2n_f - 1));
  return position < 0 ? 99_999 : int'(position - unbiased);
endfunction

// allowed coarse errors of the cross-correlation window at the run's N and guard
function automatic void reach_limits(output int early_limit, output int late_limit);
  early_limit = (1 << log2n) >= 1024 ? 63 : 55;
  late_limit  = (1 << log2n) >= 1024 ? 32 : 40;
  void'($value$plusargs("early_limit=%d", early_limit));
  void'($value$plusargs("late_limit=%d", late_limit));
endfunction

// Ten frames aimed 1 sample inside the early or late extreme (+extreme),
// each queued once the detector copy has placed the one before, whose miss
// corrects the next reshaping by half. Frames that land inside the allowed range must
// be acquired with their correct timing, and one must land within 3 samples
// of the extreme.
task automatic test_xcorr_reach();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int early_limit, late_limit;
  string extreme = "early";
  int target;
  int extension;
  int frames[$];
  int required[$];
  int value;
  bit ok;
  bit reached = 0;
  string line = "";
  reach_limits(early_limit, late_limit);
  void'($value$plusargs("extreme=%s", extreme));
  target = extreme == "late" ? late_limit - 1 : -early_limit + 1;
  extension = reach_extension(size, target);
  lgn_model_coarse_start(log2n, int'(detector_threshold() * 256.0), 16);

  add_lead_in();
  for (int f = 0; f < 10; f++) begin
    int frame;
    int error;
    lgn_model_add_gap(1500);
    lgn_model_preamble_extension(extension);
    frame = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
    frames.push_back(frame);
    env.wait_samples(lgn_model_symbol_start(frame, 1) + 64);
    error = coarse_error_of(frame);
    line  = {line, $sformatf(" %0d", error)};
    if (error >= -early_limit && error <= late_limit) required.push_back(frame);
    else begin
      int all[$];
      for (int sym = 1; sym <= 3; sym++) all.push_back(sym);
      mark_optional(frame, all);
      header_unjudged[frame] = 1'b1;
    end
    if (extreme == "late" ? (error <= late_limit && error >= late_limit - 3) :
        (error >= -early_limit && error <= -early_limit + 3))
      reached = 1;
    // Silencing cannot reach past the cyclic prefix, and a periodic part
    // longer than N/2 - 32 ahead of the useful part would hold a second copy
    // of the cross-correlation's reference.
    if (error != 99_999) extension += error - target;
    if (extension < -prefix) extension = -prefix;
    if (extension > size / 2 - 32 - prefix) extension = size / 2 - 32 - prefix;
  end
  run_traffic();

  $display("reach: N %0d guard %0d, allowed %0d early to %0d late, coarse errors placed%s", size,
           guard, early_limit, late_limit, line);
  if (!reached)
    fail($sformatf(
         "no frame placed within 3 samples of the %s extreme (the reshaping reaches from %0d samples of silence to %0d of periodic part ahead of the prefix)",
         extreme,
         prefix,
         size / 2 - 32 - prefix
         ));
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || (value != 0 && required.size() == frames.size()))
    fail($sformatf("FALSE_ALARM counter %0d with every frame inside the range", value));
endtask

// Constrained-random acquisition: CFO over the full range, a random delay
// profile and a random coarse timing error per frame, on the run's seed
task automatic test_acq_random();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int early_limit, late_limit;
  int frames[$];
  int required[$];
  int value;
  bit ok;
  string line = "";
  reach_limits(early_limit, late_limit);
  if (late_limit > reach_latest(size, prefix)) late_limit = reach_latest(size, prefix);
  lgn_model_coarse_start(log2n, int'(detector_threshold() * 256.0), 16);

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
    int target = $urandom_range(0, early_limit + late_limit - 12) - early_limit + 6;
    lgn_model_add_gap($urandom_range(800, 2000));
    lgn_model_preamble_extension(
        reach_extension(size, target
        ) > size / 2 - 32 - prefix ? size / 2 - 32 - prefix : reach_extension(size, target));
    frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0));
  end
  run_traffic();

  foreach (frames[i]) begin
    int error = coarse_error_of(frames[i]);
    line = {line, $sformatf(" %0d", error)};
    if (error >= -early_limit && error <= late_limit) required.push_back(frames[i]);
  end
  if (required.size() != frames.size()) fail("random placement left the allowed range");
  $display("acq random: coarse errors placed%s, %0d of %0d frames inside the range", line,
           required.size(), frames.size());
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value > frames.size() - required.size())
    fail($sformatf(
         "FALSE_ALARM counter %0d with %0d frames inside the range", value, required.size()));
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != 0) fail($sformatf("HDR_FAIL counter %0d with clean headers", value));
endtask

task automatic run_acq_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 3) == "sco_") test_sco();
  else if (test_name.substr(0, 11) == "xcorr_reach_") test_xcorr_reach();
  else if (test_name.substr(0, 10) == "acq_random_") test_acq_random();
  else handled = 1'b0;
endtask
