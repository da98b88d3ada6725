// an antenna left out of a frame, included in tb_top after the quiet tests

// Six frames of six 16QAM or 64QAM data symbols back to back (+gap_max, 40,
// samples apart), one static path per antenna at +snr. The whole input of
// antenna 1 lies +offset_db (30) below antenna 0's from the start, so its
// gain code climbs, and it returns to antenna 0's level at one sample drawn
// from u + return_min to u + return_max (100 to 315) of frame +return_frame
// (the fifth), u being the first useful sample of its preamble. The returning
// antenna clips in the seeding or the signaling window while its gain is held,
// and antenna 0 carries the frame. Every frame must be delivered with every
// bit right, no symbol erased, no false alarm and no loss of lock.
task automatic test_antoff_return();
  int data_symbols = 6;
  int count = 6;
  int return_frame = 4;
  int offset_db = 30;
  int return_min = 100;
  int return_max = 315;
  int gap_max = 40;
  int frames[$];
  longint return_at = -1;
  int value;
  bit ok;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("return_frame=%d", return_frame));
  void'($value$plusargs("offset_db=%d", offset_db));
  void'($value$plusargs("return_min=%d", return_min));
  void'($value$plusargs("return_max=%d", return_max));
  void'($value$plusargs("gap_max=%d", gap_max));
  env.monitor.stall_per_mille = 0;
  acq_single_path();
  lgn_model_level_step(1, 0, -real'(offset_db));

  lgn_model_add_gap(lead_in);
  for (int f = 0; f < count; f++) begin
    int frame;
    if (f > 0) lgn_model_add_gap($urandom_range(0, gap_max));
    frame = lgn_model_add_frame(log2n, guard, $urandom_range(int'(CONST_16QAM), int'(CONST_64QAM)),
                                data_symbols, 0);
    if (f == return_frame) begin
      longint useful = lgn_model_symbol_start(frame, -1) +
          guard_len(1 << log2n, guard_e'(guard));
      return_at = useful + $urandom_range(return_min, return_max);
      lgn_model_level_step(1, return_at, real'(offset_db));
      // the signaling symbol may clip on antenna 1
      header_corrected_free[frame] = 1'b1;
      $display("antoff: frame %0d, antenna 1 returns by %0d dB at u + %0d", frame, offset_db,
               return_at - useful);
    end
    frames.push_back(frame);
  end
  lgn_model_add_gap(2000);
  env.first_required_frame = frames[0];

  start_lock_watch();
  fork
    begin
      if (return_at >= 0) begin
        env.wait_samples(return_at);
        $display("antoff: gain codes at the return %0d %0d", in_if.gain_code[0],
                 in_if.gain_code[NUM_ANT-1]);
      end
    end
  join_none
  run_traffic();
  stop_lock_watch();

  check_frames_whole(frames);
  foreach (frames[i]) begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    lgn_model_frame_info(frames[i], log2n_f, guard_f, cons, data, frame_count, header_errors);
    for (int s = 1; s <= data_symbols; s++) begin
      longint errors = symbol_errors(frames[i], s, 1'b0);
      if (was_erased(frames[i], s))
        fail($sformatf("frame %0d data symbol %0d erased", frames[i], s));
      else if (errors > 0)
        fail($sformatf("frame %0d data symbol %0d sent with %0d bit errors, %0d at |LLR| >= %0d",
                       frames[i], s, errors, symbol_errors(frames[i], s, 1'b1),
                       env.board.confident_llr));
    end
    $display("antoff: frame %0d constellation %0d, bit errors by symbol (all/confident)%s",
             frames[i], cons, symbol_errors_line(frames[i], data_symbols));
  end
  $display("antoff: events%s", event_codes());
  if (count_events(EV_FALSE_ALARM) > 0)
    fail($sformatf("%0d FALSE_ALARM events", count_events(EV_FALSE_ALARM)));
  check_output_clean();
  check_lock_counters(0, 0);
  gap_check_erased_count(0);
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != 0) fail($sformatf("HDR_FAIL counter %0d", value));
endtask

task automatic run_antoff_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 13) == "antoff_return_") test_antoff_return();
  else handled = 1'b0;
endtask
