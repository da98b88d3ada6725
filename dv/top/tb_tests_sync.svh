// sampling-clock, cross-correlation reach and random acquisition runs, included in tb_top

// A sampling-clock offset of +sco_ppm over the whole run, and a frame of
// +sco_symbols data symbols (255 unless given): every carrier delivered, no
// erasure and no loss of lock.
task automatic test_sco();
  int ppm = 0;
  int frame_f, frame_b;
  int required[$];
  int value;
  bit ok;
  longint quarter_bits[4] = '{0, 0, 0, 0};
  longint quarter_errors[4] = '{0, 0, 0, 0};
  string line = "";
  int symbols = 255;
  void'($value$plusargs("sco_ppm=%d", ppm));
  void'($value$plusargs("sco_symbols=%d", symbols));
  lgn_model_clock_offset(real'(ppm), lgn_model_now());
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), symbols, 0);
  lgn_model_add_gap(600);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  // bit errors by quarter of the long frame show a window left behind
  for (int s = 1; s <= symbols; s++) begin
    quarter_bits[4*(s-1)/symbols] += env.board.frame_symbol_bits[frame_f][s];
    quarter_errors[4*(s-1)/symbols] += env.board.frame_symbol_errors[frame_f][s];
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

// A frame with a drift rate at +sco_ppm, a short frame, then a frame on the
// first one's bank whose signaling symbol lies under a noise burst, so its
// report is low and the frame's reference comes from a later symbol. The
// model's rate starts from 0 at the seed walk, so any rate carried over from
// the first frame shows as a mismatch of the estimate beats.
task automatic test_drift_bad_signaling();
  int ppm = 50;
  int frame_a, frame_b, frame_c;
  int required[$];
  longint from, till;
  void'($value$plusargs("sco_ppm=%d", ppm));
  lgn_model_clock_offset(real'(ppm), lgn_model_now());
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 40, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 12, 0);
  from = lgn_model_symbol_start(frame_c, 0);
  till = lgn_model_symbol_start(frame_c, 1);
  for (int a = 0; a < NUM_ANT; a++) lgn_model_burst(a, from, till - from, 0.0, 1);
  header_corrected_free[frame_c] = 1'b1;

  start_lock_watch();
  run_traffic();
  stop_lock_watch();
  $display("drift after a bad signaling symbol: %0d ppm at N = %0d, events%s", ppm, 1 << log2n,
           event_codes());

  if (lock_flag_clocks.size() != 0) fail("lock lost");
  required = '{frame_a, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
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
// a force needs a static right-hand side
detect_t reach_forced;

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
        int error = reach_errors[next++];
        reach_forced = dut.det;
        reach_forced.position = SIDX_W'(prefix_middle(frame) + error);
        reach_placed[frame] = error;
        $display("reach: frame %0d detected %0d samples from its prefix middle, taken at %0d",
                 frame, int'(position - prefix_middle(frame)), error);
        force dut.det = reach_forced;
        do @(posedge clk); while (!(dut.det_valid === 1'b1 && dut.det_ready === 1'b1));
        @(negedge clk);
        release dut.det;
      end
    end
  end
endtask

// for tests in files included ahead of this one
task automatic inject_coarse_error_list(input int errors[$], const ref int frames[$]);
  reach_errors = errors;
  inject_coarse_errors(frames);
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

// pilot SNR of every data symbol's report, by the frame of the last
// accepted refinement
real edge_snr[int][$];
int edge_frame = -1;
int edge_frames[$];

// forked by the edge test alone, so that no other test's random draws move
task automatic edge_watch();
  forever begin
    @(posedge clk);
    if (ctl.rst_n === 1'b1 && dut.xcorr_rsp_valid === 1'b1 && dut.xcorr_rsp.ok === 1'b1) begin
      longint position;
      position   = longint'(dut.xcorr_rsp.position);
      edge_frame = -1;
      foreach (edge_frames[i])
        if (position > prefix_middle(edge_frames[i]) - (1 << log2n) / 2 &&
            position < prefix_middle(edge_frames[i]) + (1 << log2n) / 2)
          edge_frame = edge_frames[i];
    end
    if (ctl.rst_n === 1'b1 && dut.report_valid === 1'b1 && dut.report.sym != 0 && edge_frame >= 0)
      edge_snr[edge_frame].push_back(real'(dut.report.snr) / 256.0);
  end
endtask

function automatic real mean_snr(int frame);
  real sum = 0.0;
  if (!edge_snr.exists(frame) || edge_snr[frame].size() == 0) return -1.0e9;
  foreach (edge_snr[frame][i]) sum += edge_snr[frame][i];
  return sum / real'(edge_snr[frame].size());
endfunction

// 64QAM frames of four data symbols on a short echo, taken in turn at no
// coarse error, at -E and at +E from the middle of the cyclic prefix. A frame
// at either end of the allowed error must decode like one with none: delivered
// whole with no erasure, its bit errors within the limit, and the mean pilot
// SNR of its data symbols no more than 1.5 dB below the mean over the frames
// taken with no error.
task automatic test_acq_edge();
  int allowed = allowed_coarse_error(log2n);
  int errors_by_frame[int];
  real reference = 0.0;
  int references = 0;
  int value;
  bit ok;
  acq_set_detector(log2n);
  reach_errors = '{0, -allowed, allowed, 0, -allowed, allowed};
  add_lead_in();
  foreach (reach_errors[f]) begin
    lgn_model_add_gap(3000);
    edge_frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0));
    errors_by_frame[edge_frames[f]] = reach_errors[f];
  end
  fork
    inject_coarse_errors(edge_frames);
    edge_watch();
  join_none
  run_traffic();

  foreach (edge_frames[i])
    if (errors_by_frame[edge_frames[i]] == 0) begin
      reference += mean_snr(edge_frames[i]);
      references++;
    end
  reference /= real'(references);
  foreach (edge_frames[i]) begin
    int frame = edge_frames[i];
    longint bits = 0;
    longint errors = 0;
    string line = "";
    if (edge_snr.exists(frame))
      foreach (edge_snr[frame][r]) line = {line, $sformatf(" %.1f", edge_snr[frame][r])};
    if (env.board.frame_symbol_bits.exists(frame))
      foreach (env.board.frame_symbol_bits[frame][s]) begin
        bits += env.board.frame_symbol_bits[frame][s];
        errors += env.board.frame_symbol_errors[frame][s];
      end
    $display("edge: frame %0d at coarse error %0d, %0d bit errors in %0d bits, pilot SNR%s dB",
             frame, errors_by_frame[frame], errors, bits, line);
    if (!reach_placed.exists(frame)) fail($sformatf("frame %0d never detected", frame));
    if (real'(errors) > bit_error_limit(int'(CONST_64QAM)) * real'(bits))
      fail($sformatf("frame %0d at coarse error %0d: %0d bit errors in %0d bits", frame,
                     errors_by_frame[frame], errors, bits));
    if (errors_by_frame[frame] != 0 && mean_snr(frame) < reference - 1.5)
      fail($sformatf("frame %0d at coarse error %0d: mean pilot SNR %.1f dB against %.1f dB with no error",
                     frame, errors_by_frame[frame], mean_snr(frame), reference));
  end
  check_frames_whole(edge_frames);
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

// Antenna 1's source loses 12 samples while a frame is being delivered, and
// antenna 0's source the next 12, so antenna 0 runs more than 8 samples ahead
// of the pairing for a while and the counts agree again afterwards. One skew
// error flushes the receiver as a datapath reset does.
task automatic test_skew_flush();
  int lost = 12;
  int frame_a, frame_b, frame_c;
  int skew_before, cut_before, closing_before, value;
  int low_clocks = 0;
  longint clear_cycle = -1;
  longint first;
  bit watch_done = 0;
  bit ok;
  int required[$];

  if (NUM_ANT < 2) fail("the skew test needs two antennas");
  env.monitor.stall_per_mille = 0;
  env.board.allow_cut = 1;
  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, pick_const(), 8, 0);
  lgn_model_add_gap(2000);
  frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);
  lgn_model_add_gap(500);
  frame_c = lgn_model_add_frame(log2n, guard, pick_const(), 2, 0);
  fork
    poll_lock_events();
  join_none

  while (!(env.board.current == frame_a && env.board.sym == 2) &&
         lgn_model_now() < lgn_model_frame_end(
      frame_a
  ) + 20_000)
    @(posedge clk);
  if (env.board.current != frame_a) fail("frame for the skew not reached");
  env.regs.read_counter(CNT_SKEW, skew_before, ok);
  env.regs.read_counter(CNT_FRAME_CUT, cut_before, ok);
  closing_before = env.board.closing_frame.size();

  // the clear holds input ready low, seen at falling edges
  fork
    begin
      int waited = 0;
      while (in_if.tready[0] === 1'b1 && waited < 200_000) begin
        @(negedge clk);
        waited++;
      end
      if (waited < 200_000) begin
        clear_cycle = env.radio.cycle;
        while (in_if.tready[0] !== 1'b1 && low_clocks < 100) begin
          low_clocks++;
          @(negedge clk);
        end
      end
      watch_done = 1;
    end
  join_none

  // the radio's sample index counts the sources' sample slots
  first = lgn_model_now();
  $display("skew: antenna 1 loses %0d samples from sample %0d, then antenna 0 %0d", lost, first,
           lost);
  env.radio.mute[1] = 1;
  while (lgn_model_now() < first + lost) @(posedge clk);
  env.radio.mute[1] = 0;
  env.radio.mute[0] = 1;
  while (lgn_model_now() < first + 2 * lost) @(posedge clk);
  env.radio.mute[0] = 0;
  while (!watch_done) @(posedge clk);

  run_traffic();
  stop_lock_watch();
  $display("skew: clear at radio clock %0d, input ready low for %0d clocks, events%s", clear_cycle,
           low_clocks, event_codes());

  if (clear_cycle < 0) fail("no clear seen after the skew");
  else if (low_clocks != 2)
    fail($sformatf("input ready low for %0d clocks in the clear", low_clocks));
  env.regs.read_counter(CNT_SKEW, value, ok);
  if (!ok || value != skew_before + 1)
    fail($sformatf("SKEW counter %0d after one skew error, %0d before", value, skew_before));
  if (count_events(EV_SKEW) != 1)
    fail($sformatf("%0d SKEW events for one skew error:%s", count_events(EV_SKEW), event_codes()));
  env.regs.read_counter(CNT_FRAME_CUT, value, ok);
  if (!ok || value != cut_before + 1)
    fail($sformatf("FRAME_CUT counter %0d after the flush, %0d before", value, cut_before));
  if (env.board.closing_frame.size() != closing_before + 1)
    fail($sformatf(
         "%0d closing beats after the flush", env.board.closing_frame.size() - closing_before));
  else if (env.board.closing_frame[closing_before] != frame_a ||
           env.board.closing_status[closing_before] != int'(END_CUT_FLUSH))
    fail($sformatf(
         "closing beat of frame %0d with status %0d, expected frame %0d with status %0d",
         env.board.closing_frame[closing_before],
         env.board.closing_status[closing_before],
         frame_a,
         int'(END_CUT_FLUSH)
         ));
  // the sources' counts may end a sample apart, which the pairing absorbs
  if (env.radio.accepted[0] - env.radio.accepted[1] > 1 ||
      env.radio.accepted[1] - env.radio.accepted[0] > 1)
    fail($sformatf(
         "antennas accepted %0d and %0d samples", env.radio.accepted[0], env.radio.accepted[1]));
  required = '{frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_counters();
  if (clear_cycle >= 0) check_init_gain(clear_cycle, "skew flush");
endtask

// A frame is open with its output stalled on a presented beat when antenna 1's
// source loses 10 samples, so that antenna 0's tenth sample finds its skew
// queue full, and antenna 0's source then loses 10 so that the counts agree
// again. With
// +dp_reset, CONTROL.DP_RESET is written first, and the skew error comes while
// that flush waits for the closing beat. Either way the error is counted and
// logged once, and one clear follows the closing beat.
task automatic test_skew_stall();
  int lost = 10;
  int frame_a, frame_b, frame_c;
  int skew_before, cut_before, closing_before, value;
  int clears = 0;
  int low_clocks = 0;
  int first_low = 0;
  longint clear_clock = -1;
  longint clear_radio = -1;
  longint closing_clock = -1;
  longint first;
  bit watching = 1;
  bit watch_done = 0;
  bit beat_held;
  bit ok;
  out_beat_t held;
  int required[$];

  if (NUM_ANT < 2) fail("the skew test needs two antennas");
  env.monitor.stall_per_mille = 0;
  env.board.allow_cut = 1;
  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, pick_const(), 8, 0);
  lgn_model_add_gap(2000);
  frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);
  lgn_model_add_gap(500);
  frame_c = lgn_model_add_frame(log2n, guard, pick_const(), 2, 0);
  fork
    poll_lock_events();
  join_none

  while (!(env.board.current == frame_a && env.board.sym == 2 && env.board.index > 60) &&
         lgn_model_now() < lgn_model_frame_end(
      frame_a
  ) + 20_000)
    @(posedge clk);
  // a beat counts as held only once ready is already low at the edge
  env.monitor.hold = 1;
  while (!(out_if.tvalid === 1'b1 && out_if.tready === 1'b0) &&
         lgn_model_now() < lgn_model_frame_end(
      frame_a
  ) + 20_000)
    @(posedge clk);
  beat_held = out_if.tvalid === 1'b1 && out_if.tready === 1'b0;
  if (!beat_held) fail("no beat presented to stall on");
  held = decode_beat(out_if.tdata, out_if.tuser, out_if.tlast);
  env.regs.read_counter(CNT_SKEW, skew_before, ok);
  env.regs.read_counter(CNT_FRAME_CUT, cut_before, ok);
  closing_before = env.board.closing_frame.size();

  // every run of input ready low is a clear, seen at falling edges
  fork
    begin
      int run = 0;
      while (watching) begin
        @(negedge clk);
        if (out_if.tvalid === 1'b1 && out_if.tready === 1'b1 && out_if.tlast === 1'b1 &&
            closing_clock < 0)
          closing_clock = clock_count;
        if (in_if.tready[0] !== 1'b1) run++;
        else if (run > 0) begin
          clears++;
          if (clears == 1) begin
            first_low = run;
            clear_clock = clock_count - run;
            clear_radio = env.radio.cycle - run;
          end
          run = 0;
        end
      end
      watch_done = 1;
    end
  join_none

  if ($test$plusargs("dp_reset")) begin
    env.regs.datapath_reset(ok);
    if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
  end

  first = lgn_model_now();
  $display("skew stall: antenna 1 loses %0d samples from sample %0d, then antenna 0 %0d", lost,
           first, lost);
  env.radio.mute[1] = 1;
  while (lgn_model_now() < first + lost) @(posedge clk);
  env.radio.mute[1] = 0;
  env.radio.mute[0] = 1;
  while (lgn_model_now() < first + 2 * lost) @(posedge clk);
  env.radio.mute[0] = 0;

  // the output stays stalled well past the skew
  repeat (600) @(posedge clk);
  if (beat_held) begin
    out_beat_t now_beat = decode_beat(out_if.tdata, out_if.tuser, out_if.tlast);
    if (!env.monitor.presented_now) fail("presented beat withdrawn across the flush");
    else if (now_beat.sym != held.sym || now_beat.carrier != held.carrier)
      fail("presented beat changed across the flush");
  end
  if (clears != 0) fail("clear while the closing beat waits behind the stalled output");
  env.monitor.hold = 0;

  run_traffic();
  watching = 0;
  wait (watch_done);
  stop_lock_watch();
  $display("skew stall: %0d clears, the first %0d clocks from clock %0d, closing beat at %0d, events%s",
           clears, first_low, clear_clock, closing_clock, event_codes());

  if (clears != 1) fail($sformatf("%0d clears for one flush", clears));
  else if (first_low != 2) fail($sformatf("input ready low for %0d clocks in the clear", first_low));
  else if (closing_clock < 0 || clear_clock <= closing_clock)
    fail($sformatf("clear at clock %0d, closing beat transferred at %0d", clear_clock,
                   closing_clock));
  env.regs.read_counter(CNT_SKEW, value, ok);
  if (!ok || value != skew_before + 1)
    fail($sformatf("SKEW counter %0d after one skew error, %0d before", value, skew_before));
  if (count_events(EV_SKEW) != 1)
    fail($sformatf("%0d SKEW events for one skew error:%s", count_events(EV_SKEW), event_codes()));
  env.regs.read_counter(CNT_FRAME_CUT, value, ok);
  if (!ok || value != cut_before + 1)
    fail($sformatf("FRAME_CUT counter %0d after the flush, %0d before", value, cut_before));
  if (env.board.closing_frame.size() != closing_before + 1)
    fail($sformatf(
         "%0d closing beats after the flush", env.board.closing_frame.size() - closing_before));
  else if (env.board.closing_frame[closing_before] != frame_a ||
           env.board.closing_status[closing_before] != int'(END_CUT_FLUSH))
    fail($sformatf(
         "closing beat of frame %0d with status %0d, expected frame %0d with status %0d",
         env.board.closing_frame[closing_before],
         env.board.closing_status[closing_before],
         frame_a,
         int'(END_CUT_FLUSH)
         ));
  if (env.radio.accepted[0] - env.radio.accepted[1] > 1 ||
      env.radio.accepted[1] - env.radio.accepted[0] > 1)
    fail($sformatf(
         "antennas accepted %0d and %0d samples", env.radio.accepted[0], env.radio.accepted[1]));
  required = '{frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_counters();
  if (clear_radio >= 0) check_init_gain(clear_radio, "skew flush");
endtask

// Frames F and B back to back and frame C after a gap. The converter gives
// zeros, noise included, over B's cyclic prefix and the first half of its
// preamble's useful part (or +zeros_len samples from +zeros_from samples
// after B's start), and no sample is lost. F and C must be delivered
// whole. B may be rejected, or delivered with its data right wherever its
// marks do not erase it.
task automatic test_zeros_preamble();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int frame_f, frame_b, frame_c;
  int num_b = 6;
  longint start, length;
  int offset;
  longint bits = 0;
  longint errors = 0;
  bit delivered_b = 0;
  int required[$];

  env.monitor.stall_per_mille = 0;
  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 4, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), num_b, 0);
  lgn_model_add_gap(3 * (size + prefix));
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  offset  = 0;
  length  = prefix + size / 2;
  void'($value$plusargs("zeros_from=%d", offset));
  void'($value$plusargs("zeros_len=%d", length));
  start = lgn_model_frame_start(frame_b) + offset;
  // The tail check may erase F's last symbol. Zeros that start before B also
  // reach its window, and it must then leave erased or within the limit.
  env.board.may_erase[frame_f][4] = 1'b1;
  lgn_model_zeros(start, length);
  for (int s = 1; s <= num_b; s++) env.board.may_erase[frame_b][s] = 1'b1;
  header_corrected_free[frame_b] = 1'b1;
  fork
    poll_lock_events();
  join_none

  run_traffic();
  stop_lock_watch();

  foreach (env.board.delivered[d]) delivered_b |= env.board.delivered[d] == frame_b;
  for (int s = 1; s <= num_b; s++)
    if (env.board.frame_symbol_bits.exists(
            frame_b
        ) && env.board.frame_symbol_bits[frame_b].exists(
            s
        )) begin
      bits += env.board.frame_symbol_bits[frame_b][s];
      errors += env.board.frame_symbol_errors[frame_b][s];
    end
  $display(
      "zeros: N %0d, samples %0d to %0d of frame %0d zero, frame %0d %s, %0d bit errors in %0d bits, erased symbols%s, events%s",
      size, start, start + length - 1, frame_b, frame_b,
      delivered_b ? "delivered" : "not delivered", errors, bits, erased_list(frame_b),
      event_codes());

  if (errors > 0)
    fail($sformatf(
         "frame %0d delivered after the zeros with %0d wrong bits in %0d bits of symbols marked good",
         frame_b,
         errors,
         bits
         ));

  // F's last symbol leaves correct or erased
  if (!was_erased(frame_f, 4) && env.board.frame_symbol_bits.exists(frame_f) &&
      env.board.frame_symbol_bits[frame_f].exists(4)) begin
    longint last_bits = env.board.frame_symbol_bits[frame_f][4];
    longint last_errors = env.board.frame_symbol_errors[frame_f][4];
    $display("zeros: frame %0d symbol 4 delivered with %0d bit errors in %0d bits", frame_f,
             last_errors, last_bits);
    if (real'(last_errors) > bit_error_limit(int'(CONST_16QAM)) * real'(last_bits))
      fail($sformatf(
           "frame %0d symbol 4 holds zeros and left with a good mark and %0d bit errors in %0d bits",
           frame_f,
           last_errors,
           last_bits
           ));
  end
  required = '{frame_f, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_counters();
endtask

// Frames A (QPSK, L = 12), B (16QAM, L = 1) and C (QPSK, L = 3) back to back,
// three iterations, 50% ready duty, and the output held for one symbol period,
// either from A's last two beats (_output) or from half a symbol period before
// B's preamble arrives (_preamble). Nothing may be lost.
task automatic test_boundary_stall();
  int frame_a;
  int last_a = 12;
  int symbol_clocks = symbol_clocks_of(log2n, guard);
  bit at_preamble = test_name.substr(test_name.len() - 9, test_name.len() - 1) == "_preamble";

  if (iterations != 3) fail($sformatf("run with %0d iterations, the stall needs 3", iterations));
  env.monitor.stall_per_mille = 0;
  env.monitor.ready_duty = 50;
  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), last_a, 0);
  void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 1, 0));
  void'(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0));
  fork
    begin
      longint preamble = lgn_model_frame_start(frame_a + 1);
      bit boundary = 0;
      while (!boundary && lgn_model_now() < lgn_model_queued_end()) begin
        @(posedge clk);
        if (at_preamble)
          boundary = lgn_model_now() >= preamble - symbol_clocks / CLOCKS_PER_SAMPLE / 2;
        else begin
          boundary = env.board.current == frame_a && env.board.sym == last_a &&
              env.board.index >= env.board.count - 2;
          foreach (env.board.delivered[i]) boundary |= env.board.delivered[i] == frame_a;
        end
      end
      env.monitor.hold = 1;
      $display(
          "stall: output held at clock %0d, sample %0d, for %0d clocks (next preamble from sample %0d)",
          clock_count, lgn_model_now(), symbol_clocks, preamble);
      repeat (symbol_clocks) @(posedge clk);
      env.monitor.hold = 0;
    end
  join_none
  run_traffic();
  check_delivery(1'b1);
  check_no_loss();
  check_bit_errors();
  check_gain_freeze();
  check_counters();
endtask

task automatic run_sync_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 3) == "sco_") test_sco();
  else if (test_name.substr(0, 18) == "drift_bad_signaling") test_drift_bad_signaling();
  else if (test_name.substr(0, 11) == "xcorr_reach_") test_xcorr_reach();
  else if (test_name.substr(0, 10) == "acq_random_") test_acq_random();
  else if (test_name.substr(0, 8) == "acq_edge_") test_acq_edge();
  else if (test_name.substr(0, 9) == "skew_flush") test_skew_flush();
  else if (test_name.substr(0, 9) == "skew_stall") test_skew_stall();
  else if (test_name.substr(0, 13) == "zeros_preamble") test_zeros_preamble();
  else if (test_name.substr(0, 13) == "boundary_stall") test_boundary_stall();
  else handled = 1'b0;
endtask
