// range rule runs from clean frames that clip or fade on one antenna, included in tb_top

// gain codes in force at a sample, from the radio's record of gain updates
function automatic string range_gains_at(longint sample);
  int code[2] = '{-1, -1};
  foreach (env.radio.gain_events[i])
    if (env.radio.gain_events[i].sample <= sample) code[env.radio.gain_events[i].ant] = env.radio.gain_events[i].code;
  return $sformatf("%0d %0d", code[0], code[1]);
endfunction

function automatic string range_event_text();
  string text = "";
  foreach (lock_events[i]) text = {text, $sformatf(" %0d/%0d", lock_events[i].code, lock_events[i].detail)};
  return text;
endfunction

// every listed frame delivered whole, no data symbol erased and no bit wrong at any |LLR|, and
// as many acquisitions refused for their range as given
function automatic void range_check_clean(const ref int frames[$], input int data_symbols,
                                         input int refusals = 0);
  int refused = 0;
  check_frames_whole(frames);
  foreach (frames[i]) begin
    for (int s = 1; s <= data_symbols; s++) begin
      if (was_erased(frames[i], s)) fail($sformatf("frame %0d data symbol %0d erased", frames[i], s));
      else if (symbol_errors(frames[i], s, 1'b0) > 0)
        fail($sformatf("frame %0d data symbol %0d sent with %0d bit errors, %0d at |LLR| >= %0d",
                       frames[i], s, symbol_errors(frames[i], s, 1'b0),
                       symbol_errors(frames[i], s, 1'b1), env.board.confident_llr));
    end
    $display("range: frame %0d gain codes at its start %s, bit errors by symbol (all/confident)%s",
             frames[i], range_gains_at(lgn_model_frame_start(frames[i])),
             symbol_errors_line(frames[i], data_symbols));
  end
  foreach (lock_events[i]) begin
    if (lock_events[i].code != int'(EV_FALSE_ALARM) || lock_events[i].detail == 0) continue;
    if (lock_events[i].detail == 4) refused++;
    else fail($sformatf("acquisition refused with FALSE_ALARM detail %0d", lock_events[i].detail));
  end
  if (refused != refusals)
    fail($sformatf("%0d acquisitions refused for their range, expected %0d", refused, refusals));
  check_output_clean();
endfunction

// Antenna 1's whole input 30 dB below antenna 0's from the start, so its AGC
// climbs far above antenna 0's, then back at antenna 0's level from one sample
// between u + 100 and u + 315 of the frame +return_frame (4, the fifth), u its
// preamble's first useful sample (u + +return_offset where given). Frames of
// six 16QAM or 64QAM data symbols (+frames, 6) follow each other with gaps of 0
// to 40 samples on one static path per antenna, every register at reset but
// FRAME. Antenna 0 carries every frame, so each must be delivered whole with
// every bit right. The lists set the level (+level) and the silence ahead of
// the frames (+lead_in) so that antenna 1's gain has settled near code 54
// before the first frame, as in the filed case. With +return_all every antenna fades and returns, so the
// returning frame is refused for its range and every other frame is delivered.
task automatic test_range_fade_return();
  int data_symbols = 6;
  int count = 6;
  int return_frame = 4;
  int return_offset = -1;
  bit return_all = $test$plusargs("return_all");
  int frames[$];
  int kept[$];
  longint returned = -1;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("return_frame=%d", return_frame));
  void'($value$plusargs("return_offset=%d", return_offset));
  void'($value$plusargs("lead_in=%d", lead_in));
  if (NUM_ANT < 2 && !return_all) begin
    fail("the fade return of one antenna needs two antennas");
    return;
  end
  env.monitor.stall_per_mille = 0;
  acq_single_path();
  for (int a = return_all ? 0 : 1; a < NUM_ANT; a++) lgn_model_level_step(a, 0, -30.0);

  lgn_model_add_gap(lead_in);
  for (int f = 0; f < count; f++) begin
    int frame;
    if (f > 0) lgn_model_add_gap($urandom_range(0, 40));
    frame = lgn_model_add_frame(log2n, guard, $urandom_range(int'(CONST_16QAM), int'(CONST_64QAM)),
                                data_symbols, 0);
    frames.push_back(frame);
    if (f == return_frame) begin
      longint useful = lgn_model_symbol_start(frame, -1) + guard_len(1 << log2n, guard_e'(guard));
      returned = useful + (return_offset >= 0 ? return_offset : $urandom_range(100, 315));
      for (int a = return_all ? 0 : 1; a < NUM_ANT; a++) lgn_model_level_step(a, returned, 30.0);
      $display("range: %s back 30 dB up at sample %0d, u + %0d of frame %0d",
               return_all ? "every antenna" : "antenna 1", returned, returned - useful, frame);
    end
  end
  lgn_model_add_gap(2000);
  env.first_required_frame = frames[0];

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  $display("range: events (code/detail)%s", range_event_text());
  foreach (frames[i]) if (!(return_all && i == return_frame)) kept.push_back(frames[i]);
  range_check_clean(kept, data_symbols, return_all ? 1 : 0);
  if (return_all)
    foreach (env.board.delivered[d])
      if (env.board.delivered[d] == frames[return_frame])
        fail($sformatf("frame %0d delivered with every antenna out of range", frames[return_frame]));
endtask

// Spells of noise alone (+quiet_min to +quiet_max samples, 10,000 to 12,000),
// each followed by a frame of four 16QAM or 64QAM data symbols (+frames, 3),
// one static path per antenna, every register at reset but FRAME. The decay
// takes the gain code to its top in each spell, so each frame arrives clipping
// until the attack has stepped the gain down. With +search_log2n the receiver
// searches at that size through a first spell twice as long, and FRAME is
// written for the frames' size in its middle. Every frame must be delivered
// whole with every bit right.
task automatic test_range_quiet();
  int data_symbols = 4;
  int count = 3;
  int quiet_min = 10_000;
  int quiet_max = 12_000;
  int search_log2n = 0;
  int frames[$];
  int spells[$];
  bit ok;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("quiet_min=%d", quiet_min));
  void'($value$plusargs("quiet_max=%d", quiet_max));
  void'($value$plusargs("search_log2n=%d", search_log2n));
  env.monitor.stall_per_mille = 0;
  acq_single_path();

  if (search_log2n > 0) begin
    env.regs.configure(search_log2n, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("FRAME write for the search failed (%s)", env.apb.last_error));
  end

  for (int f = 0; f < count; f++) begin
    int spell = $urandom_range(quiet_min, quiet_max);
    int frame;
    if (f == 0 && search_log2n > 0) spell *= 2;
    lgn_model_add_gap(spell);
    frame = lgn_model_add_frame(log2n, guard, $urandom_range(int'(CONST_16QAM), int'(CONST_64QAM)),
                                data_symbols, 0);
    // the missed-frame watch may declare a loss in the spell, so a frame can start in holdover
    env.board.may_lose_lock[frame] = 1'b1;
    // the attack can reach the signaling symbol, whose header is then corrected
    header_corrected_free[frame] = 1'b1;
    frames.push_back(frame);
    spells.push_back(spell);
  end
  lgn_model_add_gap(2000);
  env.first_required_frame = frames[0];

  start_lock_watch();
  if (search_log2n > 0) begin
    env.wait_samples(lgn_model_frame_start(frames[0]) - spells[0] / 2);
    env.regs.configure(log2n, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("FRAME write while searching failed (%s)", env.apb.last_error));
  end
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) $display("range: frame %0d after %0d samples of noise", frames[i], spells[i]);
  $display("range: events (code/detail)%s", range_event_text());
  range_check_clean(frames, data_symbols);
endtask

task automatic run_range_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 17) == "range_fade_return_") test_range_fade_return();
  else if (test_name.substr(0, 11) == "range_quiet_") test_range_quiet();
  else if (test_name.substr(0, 12) == "range_search_") test_range_quiet();
  else handled = 1'b0;
endtask
