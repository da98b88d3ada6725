// sampling-clock, cross-correlation reach and random acquisition runs, included in tb_top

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

task automatic run_sync_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 3) == "sco_") test_sco();
  else if (test_name.substr(0, 11) == "xcorr_reach_") test_xcorr_reach();
  else if (test_name.substr(0, 10) == "acq_random_") test_acq_random();
  else handled = 1'b0;
endtask
