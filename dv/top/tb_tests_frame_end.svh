// frame ends, the next preamble and long frames back to back, included in tb_top

// A slip of +slip_len samples (200) starts +slip_before samples before the
// end of F (A, F, B and C, with +gap samples of noise between F and B). The
// slip ends before B's preamble, so B's preamble arrives whole, but early
// against F's end by count. B and C must be delivered whole, and B's header
// must be the first correct one after the slip.
task automatic test_frame_end_slip_whole();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int data_f = log2n >= 10 ? 10 : 16;
  int lead = 120;
  int length = 200;
  int gap = 0;
  int frame_a, frame_f, frame_b, frame_c;
  int touched[$];
  int required[$];
  longint start, slip_clock;
  real periods;
  int header_frames;

  void'($value$plusargs("slip_before=%d", lead));
  void'($value$plusargs("slip_len=%d", length));
  void'($value$plusargs("gap=%d", gap));
  env.monitor.stall_per_mille = 0;
  if (log2n != 8) acq_set_detector(log2n);

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), data_f, 0);
  if (gap > 0) lgn_model_add_gap(gap);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 4, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start = lgn_model_frame_end(frame_f) - lead;
  if (start + length > lgn_model_frame_start(frame_b) + prefix)
    fail($sformatf("slip from %0d for %0d samples reaches the useful part of the preamble at %0d",
                   start, length, lgn_model_frame_start(frame_b) + prefix));
  lgn_model_slip(start, length);

  // F's symbols with samples from after the slip may be erased, and F may lose lock
  symbols_touched(frame_f, start, length, 1'b1, touched);
  mark_optional(frame_f, touched);
  if (touched.size() > 0 && touched[0] > 1) env.board.may_erase[frame_f][touched[0] - 1] = 1'b1;
  env.board.may_lose_lock[frame_f] = 1'b1;

  start_lock_watch();
  clock_of_sample(start + length, slip_clock);
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(slip_clock, period_clocks);
  header_frames = frames_to_header(start, frame_a, frame_c);
  $display(
      "frame end: slip of %0d samples from %0d, %0d before the end of frame %0d, gap %0d, next preamble at %0d, flag %.2f periods after the slip, header %0d frames, events%s, erased symbols%s",
      length, start, lead, frame_f, gap, lgn_model_frame_start(frame_b), periods, header_frames,
      event_codes(), erased_list(frame_f));

  foreach (touched[i]) begin
    bit sent = 0;
    foreach (env.board.delivered[d]) if (env.board.delivered[d] == frame_f) sent = 1;
    foreach (env.board.closing_frame[c])
      if (env.board.closing_frame[c] == frame_f && touched[i] < env.board.closing_sym[c]) sent = 1;
    if (sent && !was_erased(frame_f, touched[i]))
      fail($sformatf("frame %0d symbol %0d holds samples from after the slip and was sent as data",
                     frame_f, touched[i]));
  end
  if (periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the slip's end", periods));
  if (header_frames != 1)
    fail($sformatf("first correct header %0d frames after the slip, expected frame %0d's",
                   header_frames, frame_b));
  required = '{frame_a, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, -1);
endtask

// The dropout run of test_dropout with the signal lost over the end of the
// next frame's preamble (+place=last with an offset past the last data
// symbol). Frame B, whose preamble was spoilt, may be refused or erased, but
// no symbol of it may leave with a good mark and bit errors.
task automatic test_frame_end_spoilt();
  int frame_b;
  int log2n_b, guard_b, cons_b, data_b, count_b, errors_b;
  bit sent = 0;
  string line = "";
  test_dropout();
  frame_b = env.first_required_frame + 2;
  foreach (env.board.delivered[d]) sent |= env.board.delivered[d] == frame_b;
  foreach (env.board.cut_frames[d]) sent |= env.board.cut_frames[d] == frame_b;
  lgn_model_frame_info(frame_b, log2n_b, guard_b, cons_b, data_b, count_b, errors_b);
  for (int s = 1; s <= data_b; s++) begin
    longint bits = 0;
    longint errors = 0;
    if (env.board.frame_symbol_bits.exists(frame_b) &&
        env.board.frame_symbol_bits[frame_b].exists(s))
      bits = env.board.frame_symbol_bits[frame_b][s];
    if (env.board.frame_symbol_errors.exists(frame_b) &&
        env.board.frame_symbol_errors[frame_b].exists(s))
      errors = env.board.frame_symbol_errors[frame_b][s];
    line = {line, $sformatf(" %0d:%0d/%0d%s", s, errors, bits, was_erased(frame_b, s) ? "e" : "")};
    if (errors > 0 && !was_erased(frame_b, s))
      fail($sformatf("frame %0d symbol %0d left with a good mark and %0d bit errors in %0d bits",
                     frame_b, s, errors, bits));
  end
  $display("frame end: frame %0d with the spoilt preamble %s, bit errors by symbol%s", frame_b,
           sent ? "delivered" : "not delivered", line);
endtask

// Frames of one or two QPSK data symbols, each ending into 520 to 580
// samples of noise (+frames, 12 by default), with the signal of the last
// +faint samples of every frame 10 dB down. No sample is lost and no zero
// reaches the input, so every frame is delivered whole with its last data
// symbol sent as data, and no lock is lost.
task automatic test_frame_end_noise();
  int count = 12;
  int faint = 3;
  int frames[$];
  int value;
  bit ok;
  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("faint=%d", faint));
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  lgn_model_add_gap(600);
  for (int f = 0; f < count; f++) begin
    int frame = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), $urandom_range(1, 2), 0);
    longint frame_end = lgn_model_frame_end(frame);
    // the step back comes after the echo's tail
    for (int a = 0; a < NUM_ANT; a++) begin
      lgn_model_step(a, frame_end - faint, -10.0);
      lgn_model_step(a, frame_end + 4, 10.0);
    end
    lgn_model_add_gap($urandom_range(520, 580));
    frames.push_back(frame);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  $display("frame end: %0d frames ending into noise, erased %0d, events%s", count,
           env.board.erased_frame.size(), event_codes());
  foreach (frames[i])
    if (erased_list(frames[i]) != "")
      $display("frame end: frame %0d ends at %0d, erased symbols%s", frames[i],
               lgn_model_frame_end(frames[i]), erased_list(frames[i]));
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d", value));
endtask

// The frames of test_frame_end_noise on a static single path at +level dB
// (set in the list), weak enough that the AGC stops at its top gain code and
// the converter sees the signal a few dB above the lock supervisor's power
// floor. Single level windows of such a signal read below the floor now and
// then, which is no dropout, so every frame is delivered whole with its last
// data symbol sent as data, and no lock is lost.
task automatic test_tail_weak();
  int count = 12;
  int faint = 3;
  int frames[$];
  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("faint=%d", faint));
  env.monitor.stall_per_mille = 0;
  for (int a = 0; a < NUM_ANT; a++) begin
    lgn_model_channel(a, real'(env.channel.snr_db), real'(env.channel.level_db));
    lgn_model_clear_paths(a);
    lgn_model_add_path(a, 0, 0.0, 0.0, 0.0);
  end
  lgn_model_cfo(0.0);

  // the AGC climbs to its top code on the noise before the first frame
  lgn_model_add_gap(20_000);
  add_lead_in();
  lgn_model_add_gap(600);
  for (int f = 0; f < count; f++) begin
    int frame = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), $urandom_range(1, 2), 0);
    longint frame_end = lgn_model_frame_end(frame);
    for (int a = 0; a < NUM_ANT; a++) begin
      lgn_model_step(a, frame_end - faint, -10.0);
      lgn_model_step(a, frame_end + 4, 10.0);
    end
    lgn_model_add_gap($urandom_range(520, 580));
    frames.push_back(frame);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  $display("frame end: %0d weak frames ending into noise, gain codes %0d %0d, erased %0d, events%s",
           count, in_if.gain_code[0], in_if.gain_code[NUM_ANT-1], env.board.erased_frame.size(),
           event_codes());
  foreach (frames[i])
    if (erased_list(frames[i]) != "")
      $display("frame end: frame %0d ends at %0d, erased symbols%s", frames[i],
               lgn_model_frame_end(frames[i]), erased_list(frames[i]));
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
endtask

// A signal dropout of +dropout_len samples (200) from 30 samples before the
// end by count of F (A, F, a gap of 300 samples, B and C, all 16QAM), with
// the receiver noise still arriving, so the last FFT window of F holds about
// 28 noise samples. That symbol must be erased or free of bit errors, and A
// and C must be delivered whole.
task automatic test_frame_end_dropout();
  int length = 200;
  int lead = 30;
  int period_clocks = symbol_clocks_of(log2n, guard);
  // the 20 microsecond dropout of target 4 must also be flagged
  bit require_flag = $test$plusargs("require_flag");
  int frame_a, frame_f, frame_b, frame_c;
  int log2n_f, guard_f, cons_f, data_f, count_f, errors_f;
  int touched[$];
  int optional_b[$] = '{1, 2, 3};
  int required[$];
  longint start, dropout_clock;
  longint bits = 0;
  longint errors = 0;
  real periods;
  int header_frames;

  void'($value$plusargs("dropout_len=%d", length));
  void'($value$plusargs("dropout_lead=%d", lead));
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 4, 0);
  lgn_model_add_gap(300);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start = lgn_model_frame_end(frame_f) - lead;
  for (int a = 0; a < NUM_ANT; a++) lgn_model_dropout(a, start, length);

  // the last symbol may be erased but is judged, and lock may be lost over F and B
  lgn_model_frame_info(frame_f, log2n_f, guard_f, cons_f, data_f, count_f, errors_f);
  symbols_touched(frame_f, start, length, 1'b0, touched);
  if (touched.size() != 1 || touched[0] != data_f)
    fail($sformatf("the dropout from %0d reaches %0d symbols of frame %0d, expected only the last",
                   start, touched.size(), frame_f));
  env.board.may_erase[frame_f][data_f] = 1'b1;
  env.board.may_lose_lock[frame_f] = 1'b1;
  env.board.may_lose_lock[frame_b] = 1'b1;
  mark_optional(frame_b, optional_b);

  start_lock_watch();
  clock_of_sample(start, dropout_clock);
  run_traffic();
  stop_lock_watch();

  if (env.board.frame_symbol_bits.exists(frame_f) &&
      env.board.frame_symbol_bits[frame_f].exists(data_f))
    bits = env.board.frame_symbol_bits[frame_f][data_f];
  if (env.board.frame_symbol_errors.exists(frame_f) &&
      env.board.frame_symbol_errors[frame_f].exists(data_f))
    errors = env.board.frame_symbol_errors[frame_f][data_f];
  periods = flag_periods_after(dropout_clock, period_clocks);
  header_frames = frames_to_header(start, frame_a, frame_c);
  $display(
      "frame end: dropout of %0d samples from %0d, %0d before the end of frame %0d, last symbol %0d %s with %0d bit errors in %0d bits, flag %.2f periods after the dropout, header %0d frames, events%s",
      length, start, lead, frame_f, data_f, was_erased(frame_f, data_f) ? "erased" : "sent",
      errors, bits, periods, header_frames, event_codes());

  if (!was_erased(frame_f, data_f) && bits == 0)
    fail($sformatf("frame %0d symbol %0d neither erased nor judged", frame_f, data_f));
  if (!was_erased(frame_f, data_f) && errors > 0)
    fail($sformatf("frame %0d symbol %0d left with a good mark and %0d bit errors in %0d bits",
                   frame_f, data_f, errors, bits));
  if (require_flag && (periods < 0.0 || periods > 4.0))
    fail($sformatf("loss of lock flagged %.2f symbol periods after the dropout", periods));
  if (require_flag && (header_frames < 0 || header_frames > 2))
    fail($sformatf("first correct header %0d frames after the dropout", header_frames));
  // At 17 dB the channel alone leaves 16QAM above the bit error limit of the
  // clean runs, so only the last symbol is judged for bit errors.
  required = '{frame_a, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_lock_counters(0, -1);
endtask

task automatic run_frame_end_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 14) == "frame_end_slip_") test_frame_end_slip_whole();
  else if (test_name.substr(0, 15) == "frame_end_spoilt") test_frame_end_spoilt();
  else if (test_name.substr(0, 14) == "frame_end_noise") test_frame_end_noise();
  else if (test_name.substr(0, 8) == "tail_end_") test_frame_end_noise();
  else if (test_name.substr(0, 16) == "frame_end_dropout") test_frame_end_dropout();
  else if (test_name.substr(0, 9) == "tail_weak_") test_tail_weak();
  else handled = 1'b0;
endtask
