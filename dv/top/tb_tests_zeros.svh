// zeros and dropouts at random places in the data symbols, included in tb_top

// first sample of data symbol s's FFT window when the timing is exact
function automatic longint window_start(int frame, int s);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  int prefix;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  prefix = guard_len(1 << log2n_f, guard_e'(guard_f));
  return lgn_model_symbol_start(frame, s) + prefix - prefix / 8;
endfunction

// data symbol whose FFT window holds the sample, 0 if none, with the offset into it
function automatic int window_of(int frame, longint sample, output longint offset);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  int size;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  size   = 1 << log2n_f;
  offset = 0;
  for (int s = 1; s <= data; s++) begin
    longint first = window_start(frame, s);
    if (sample >= first && sample < first + size) begin
      offset = sample - first;
      return s;
    end
  end
  return 0;
endfunction

// Every data symbol sent unerased carries at most bound wrong bits at the
// confident level; returns the number of symbols over it.
function automatic int check_confident(int frame, int data_symbols, int bound);
  int bad = 0;
  for (int s = 1; s <= data_symbols; s++)
    if (!was_erased(frame, s) && symbol_errors(frame, s, 1'b1) > bound) begin
      bad++;
      fail($sformatf("frame %0d data symbol %0d sent with %0d bit errors, %0d of them at |LLR| >= %0d",
                     frame, s, symbol_errors(frame, s, 1'b0), symbol_errors(frame, s, 1'b1),
                     env.board.confident_llr));
    end
  return bad;
endfunction

// Frames of 64QAM (+frames, 6 by default), each with one span of +zeros_len
// samples (200) at a random place in its data symbols: zeros on every
// antenna, or with +noise a signal dropout into noise 35 dB below the signal.
// A data symbol that leaves unerased may carry no more than +confident_bound
// (0) wrong bits at |LLR| >= 20. A clean frame at the end must be delivered
// whole and without a wrong bit.
task automatic test_zeros_place();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int data_symbols = log2n >= 10 ? 6 : 8;
  int length = 200;
  int bound = 0;
  int count = 6;
  bit noise = $test$plusargs("noise");
  int frames[$];
  longint starts[$];
  int frame_last;
  int failing = 0;

  void'($value$plusargs("zeros_len=%d", length));
  void'($value$plusargs("confident_bound=%d", bound));
  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    lgn_model_add_gap(2000);
  end
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  foreach (frames[i]) begin
    longint first = lgn_model_symbol_start(frames[i], 1);
    int span = int'(lgn_model_frame_end(frames[i]) - first) - length;
    longint start = first + $urandom_range(0, span);
    starts.push_back(start);
    if (noise) begin
      // The channel noise lies snr - 10 log10(4/3) dB below the signal sample power, so a
      // converter step over the span brings it to 35 dB below.
      real step_db = 35.0 - (real'(env.channel.snr_db) - 10.0 * $log10(4.0 / 3.0));
      for (int a = 0; a < NUM_ANT; a++) begin
        lgn_model_dropout(a, start, length);
        lgn_model_level_step(a, start, -step_db);
        lgn_model_level_step(a, start + length, step_db);
      end
    end else lgn_model_zeros(start, length);
    for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[i]][s] = 1'b1;
    env.board.may_lose_lock[frames[i]] = 1'b1;
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    longint head_offset, tail_offset;
    int head = window_of(frames[i], starts[i], head_offset);
    int tail = window_of(frames[i], starts[i] + length - 1, tail_offset);
    int bad = check_confident(frames[i], data_symbols, bound);
    failing += bad > 0;
    $display(
        "zeros: frame %0d %s from sample %0d for %0d samples, first in window %0d at %0d, last in window %0d at %0d, bit errors by symbol (all/confident)%s%s",
        frames[i], noise ? "noise" : "zeros", starts[i], length, head, head_offset, tail,
        tail_offset, symbol_errors_line(frames[i], data_symbols), bad > 0 ? " FAILING" : "");
    check_frame_ended(frames[i]);
  end
  $display("zeros: %0d of %0d frames with a sent symbol over the bound", failing, count);

  begin
    int required[$] = '{frame_last};
    check_frames_whole(required);
    for (int s = 1; s <= 4; s++)
      if (was_erased(frame_last, s) || symbol_errors(frame_last, s, 1'b0) != 0)
        fail($sformatf("clean frame %0d data symbol %0d erased or with %0d bit errors", frame_last,
                       s, symbol_errors(frame_last, s, 1'b0)));
  end
  check_output_clean();
  check_lock_counters(0, -1);
endtask

// Frames (+frames, 4) of eight 64QAM data symbols at +snr on a static path, each
// with +zeros_len zeros (100) on antenna 1 alone from sample +zeros_at (100) of
// data symbol +zeros_symbol's FFT window (3; 0 is the signaling symbol), while
// antenna 0 carries signal. No data symbol may be erased, and none may carry a
// wrong bit at |LLR| >= 20.
task automatic test_zeros_one_ant();
  int data_symbols = 8;
  int count = 4;
  int length = 100;
  int offset = 100;
  int target = 3;
  int frames[$];
  int frame_last;
  int failing = 0;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("zeros_len=%d", length));
  void'($value$plusargs("zeros_at=%d", offset));
  void'($value$plusargs("zeros_symbol=%d", target));
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    lgn_model_add_gap(2000);
  end
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  // the converter input of antenna 1 drops by 200 dB, so its samples round to zero
  foreach (frames[i]) begin
    longint start = window_start(frames[i], target) + offset;
    lgn_model_dropout(1, start, length);
    lgn_model_level_step(1, start, -200.0);
    lgn_model_level_step(1, start + length, 200.0);
    $display("zeros: frame %0d %0d zeros on antenna 1 from sample %0d of symbol %0d's window",
             frames[i], length, offset, target);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int bad = check_confident(frames[i], data_symbols, 0);
    for (int s = 1; s <= data_symbols; s++)
      if (was_erased(frames[i], s)) begin
        bad++;
        fail($sformatf("frame %0d data symbol %0d erased", frames[i], s));
      end
    failing += bad > 0;
    $display("zeros: frame %0d bit errors by symbol (all/confident)%s%s", frames[i],
             symbol_errors_line(frames[i], data_symbols), bad > 0 ? " FAILING" : "");
    check_frame_ended(frames[i]);
  end
  $display("zeros: %0d of %0d frames with an erased symbol or a confident wrong bit", failing,
           count);

  begin
    int required[$] = '{frame_last};
    check_frames_whole(required);
  end
  check_output_clean();
  check_lock_counters(0, 0);
endtask

task automatic run_zeros_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 11) == "zeros_place_") test_zeros_place();
  else if (test_name.substr(0, 13) == "zeros_one_ant_") test_zeros_one_ant();
  else handled = 1'b0;
endtask
