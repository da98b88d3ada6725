// symbol budget and iteration runs, included in tb_top

bind lgn_fft lgn_budget_fft_probe u_budget_fft_probe (
    .clk      (clk),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job      (job),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_beat  (in)
);

bind lgn_sequencer lgn_budget_job_probe u_budget_job_probe (
    .clk       (clk),
    .pair_valid(pair_valid),
    .pair_sidx (pair_sidx),
    .job_valid (job_valid),
    .job_ready (job_ready),
    .job       (job)
);

bind lgn_reestimator lgn_budget_pass_probe u_budget_pass_probe (
    .clk       (clk),
    .pass_valid(pass_valid),
    .pass_ready(pass_ready),
    .pass      (pass),
    .pass_done (pass_done)
);

import "DPI-C" function int lgn_model_fading_selftest(
  output real power,
  output real correlation,
  output real j0
);

// Clocks with an input stream not ready, counted from the first clock after
// the hardware reset in which both are ready, because the reset is released
// three clocks after rst_n rises.
longint input_stalls = 0;
bit input_live = 1'b0;
always @(posedge clk) begin
  if (ctl.rst_n !== 1'b1) input_live <= 1'b0;
  else if (in_if.tready[NUM_ANT-1:0] === '1) input_live <= 1'b1;
  else if (input_live) input_stalls++;
end

// Worst share of the symbol period over the data symbols measured. A held
// output stretches the final passes, so the limit applies only with the
// output always ready.
task automatic report_budget(bit check, output real worst);
  lgn_budget_pkg::symbol_budget_t worst_record;
  real total = 0.0;
  worst = 0.0;
  foreach (lgn_budget_pkg::symbols[i]) begin
    lgn_budget_pkg::symbol_budget_t record = lgn_budget_pkg::symbols[i];
    real share = real'(record.fft_clocks + record.pass_clocks) / real'(record.period);
    total += share;
    if (share > worst) begin
      worst = share;
      worst_record = record;
    end
  end
  if (lgn_budget_pkg::symbols.size() == 0) begin
    fail("no data symbol measured");
    return;
  end
  $display(
      "budget: N %0d guard 1/%0d, %0d data symbols, worst %.1f%% of %0d clocks (FFT input %0d, passes %0d, symbol %0d), mean %.1f%%",
      1 << worst_record.log2n, 4 << worst_record.guard, lgn_budget_pkg::symbols.size(),
      100.0 * worst, worst_record.period, worst_record.fft_clocks, worst_record.pass_clocks,
      worst_record.sym, 100.0 * total / lgn_budget_pkg::symbols.size());
  if (lgn_budget_pkg::unmatched > 0)
    fail($sformatf("%0d final passes without a matching FFT job", lgn_budget_pkg::unmatched));
  if (check && worst > 1.0)
    fail($sformatf("symbol %0d takes %.1f%% of its period", worst_record.sym, 100.0 * worst));
  report_lag();
endtask

// Lateness of the data jobs: the clocks from each job's due clock to its acceptance, plus the
// clocks its input waited for its slot. Jobs that fall behind the input show here, and the seven
// data symbols before the last of every frame must be back within 16 clocks. Symbol L waits for
// its slot by rule, and symbol 1 for the header.
task automatic report_lag();
  longint worst_lag = 0;
  longint worst_loop = 0;
  longint loop_sum = 0;
  int loops = 0;
  int frame_start = 0;
  int late = 0;
  int count = lgn_budget_pkg::symbols.size();
  for (int i = 0; i < count; i++) begin
    lgn_budget_pkg::symbol_budget_t record = lgn_budget_pkg::symbols[i];
    longint late_clocks = record.lag + record.held;
    bit frame_last = (i == count - 1) || (lgn_budget_pkg::symbols[i+1].sym <= record.sym);
    if (record.lag < 0) fail($sformatf("data symbol %0d: no due clock found", record.sym));
    if (late_clocks > worst_lag) worst_lag = late_clocks;
    if (i > frame_start) begin
      longint loop = record.first_pass - lgn_budget_pkg::symbols[i-1].first_pass;
      loop_sum += loop;
      loops++;
      if (loop > worst_loop) worst_loop = loop;
    end
    if (frame_last) begin
      for (int j = (i - 7 > frame_start) ? i - 7 : frame_start; j < i; j++) begin
        lgn_budget_pkg::symbol_budget_t tail = lgn_budget_pkg::symbols[j];
        if (tail.sym > 1 && tail.lag + tail.held > 16) begin
          late++;
          $display("budget: data symbol %0d near its frame's end accepted %0d clocks late, held %0d",
                   tail.sym, tail.lag, tail.held);
        end
      end
      frame_start = i + 1;
    end
  end
  $display(
      "budget: jobs at most %0d clocks late (acceptance and slot wait), pass 0 to pass 0 of successive data symbols mean %.1f, largest %0d clocks",
      worst_lag, loops > 0 ? real'(loop_sum) / loops : 0.0, worst_loop);
  if (late > 0) fail($sformatf("%0d data symbols before a frame's last more than 16 clocks late", late));
endtask

// no overrun, no cut, no lost input sample
task automatic check_no_loss();
  int value;
  bit ok;
  if (input_stalls > 0) fail($sformatf("input not ready for %0d clocks", input_stalls));
  for (int ant = 0; ant < NUM_ANT; ant++)
    if (env.radio.dropped[ant] > 0)
      fail($sformatf("%0d samples lost on antenna %0d", env.radio.dropped[ant], ant));
  if (env.board.cut_frames.size() > 0)
    fail($sformatf("%0d frames cut", env.board.cut_frames.size()));
  env.regs.read_counter(CNT_OVERRUN, value, ok);
  if (!ok || value != 0) fail($sformatf("OVERRUN counter %0d", value));
  env.regs.read_counter(CNT_FRAME_CUT, value, ok);
  if (!ok || value != 0) fail($sformatf("FRAME_CUT counter %0d", value));
endtask

// every data carrier of every required frame has left
function automatic void check_all_carriers();
  int required[$];
  longint expected = 0;
  longint counted = 0;
  env.required_frames(required);
  foreach (required[i]) begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    lgn_model_frame_info(required[i], log2n_f, guard_f, cons, data, frame_count, header_errors);
    for (int s = 1; s <= data; s++) expected += lgn_model_data_count(required[i], s);
  end
  foreach (env.board.delivered[d])
  foreach (required[i])
  if (env.board.delivered[d] == required[i]) begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    lgn_model_frame_info(required[i], log2n_f, guard_f, cons, data, frame_count, header_errors);
    for (int s = 1; s <= data; s++) counted += lgn_model_data_count(required[i], s);
  end
  $display("budget: %0d data carriers required, %0d delivered in whole frames", expected, counted);
  if (required.size() == 0) fail("no frame required");
  if (counted != expected) fail($sformatf("%0d of %0d data carriers delivered", counted, expected));
endfunction

// Frames back to back at the size and guard of the run, three iterations and
// the output always ready. Every data symbol's FFT input and passes are
// timed against its symbol period. With a stall, the output runs at 50%
// ready duty and is held for one symbol period, either from the last two
// beats of the first frame (STALL_OUTPUT) or from half a symbol period
// before the second frame's preamble arrives (STALL_PREAMBLE).
typedef enum int {
  STALL_NONE,
  STALL_OUTPUT,
  STALL_PREAMBLE
} budget_stall_e;

task automatic test_budget(int frames, int num_data, budget_stall_e stall);
  int  first;
  real worst;
  int  symbol_clocks = CLOCKS_PER_SAMPLE * ((1 << log2n) + guard_len(1 << log2n, guard_e'(guard)));
  lgn_budget_pkg::num_ant = NUM_ANT;
  lgn_budget_pkg::clear();
  env.monitor.stall_per_mille = 0;
  env.monitor.ready_duty = stall == STALL_NONE ? 100 : 50;
  if (iterations != 3) fail($sformatf("run with %0d iterations, the budget needs 3", iterations));
  add_lead_in();
  first = lgn_model_add_frame(log2n, guard, pick_const(), num_data, 0);
  for (int f = 1; f < frames; f++)
    void'(lgn_model_add_frame(log2n, guard, pick_const(), num_data, 0));

  if (stall != STALL_NONE)
    fork
      begin
        longint preamble = lgn_model_frame_start(first + 1);
        bit boundary = 0;
        while (!boundary && lgn_model_now() < lgn_model_queued_end()) begin
          @(posedge clk);
          if (stall == STALL_OUTPUT)
            boundary = env.board.current == first && env.board.sym == num_data &&
                env.board.index >= env.board.count - 2;
          else boundary = lgn_model_now() >= preamble - symbol_clocks / CLOCKS_PER_SAMPLE / 2;
        end
        env.monitor.hold = 1;
        $display(
            "budget: output held at clock %0d, sample %0d, for %0d clocks (second frame from sample %0d)",
            clock_count, lgn_model_now(), symbol_clocks, preamble);
        repeat (symbol_clocks) @(posedge clk);
        env.monitor.hold = 0;
      end
    join_none

  run_traffic();
  check_delivery(1'b1);
  check_all_carriers();
  check_no_loss();
  check_bit_errors();
  check_counters();
  report_budget(stall == STALL_NONE, worst);
endtask

// statistics of the fading model against their expected values
task automatic test_fading_stats();
  real power, correlation, j0;
  int errors = lgn_model_fading_selftest(power, correlation, j0);
  $display("fading: mean power %.4f, autocorrelation at 2 pi fd lag = 2.01: %.4f, J0 %.4f", power,
           correlation, j0);
  if (errors != 0) fail($sformatf("fading statistics: %0d errors", errors));
endtask

// +track_gain=G writes TRACK.GAIN before the frames, for diagnosis only
task automatic write_track_gain();
  int value;
  bit ok;
  if ($value$plusargs("track_gain=%d", value)) begin
    env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_TRACK, 32'(value), ok);
    if (!ok) fail($sformatf("TRACK write failed (%s)", env.apb.last_error));
    $display("mer: TRACK.GAIN written to %0d", value);
  end
endtask

// Frames of every constellation and of 1 to 32 data symbols, with one of
// +final_frame symbols at the end when given, for the MER comparison with the
// floating-point receiver.
task automatic test_mer_sweep();
  int lengths[4] = '{1, 2, 5, 32};
  int final_frame = 0;
  void'($value$plusargs("final_frame=%d", final_frame));
  write_track_gain();
  add_lead_in();
  for (int c = 0; c < 3; c++)
    foreach (lengths[i]) void'(lgn_model_add_frame(log2n, guard, c, lengths[i], 0));
  if (final_frame > 0) void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), final_frame, 0));
  run_traffic();
  check_delivery(1'b1);
  check_bit_errors();
  check_counters();
endtask

// +frames frames of 16QAM (or +const) with +num_data data symbols back to
// back, for the iteration gain and the time interpolation on a fading channel
task automatic test_mer_gain();
  int constellation = fixed_const >= 0 ? fixed_const : int'(CONST_16QAM);
  write_track_gain();
  add_lead_in();
  for (int f = 0; f < num_frames; f++)
    void'(lgn_model_add_frame(log2n, guard, constellation, fixed_num_data, 0));
  run_traffic();
  check_delivery(1'b1);
  check_counters();
endtask

// +frames frames of 16QAM with +num_data data symbols on a fading channel, for
// the calibration of the output LLRs. Erased symbols and frames cut by a loss
// of lock are the channel's doing there and carry no LLRs, so both are allowed.
task automatic test_llr_cal();
  env.board.allow_erasure = 1'b1;
  env.board.allow_cut = 1'b1;
  add_lead_in();
  for (int f = 0; f < num_frames; f++)
    void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), fixed_num_data, 0));
  run_traffic();
  check_delivery(1'b0);
  check_counters();
endtask

// The LLR scale alpha that makes calibrated LLRs give as many wrong bits as
// the scoreboard counted, from its bits by |LLR|. Bits at 0 are left out, as
// the scoreboard counts every one of them wrong. A bit at q is wrong with
// probability 1 / (1 + e^(alpha q / 2)), one LSB being half a nat, so
// alpha > 1 means under-confident LLRs.
function automatic real llr_scale(output longint bits, output longint wrong);
  real low = 0.05, high = 20.0;
  bits = 0;
  wrong = 0;
  for (int m = 1; m < 32; m++) begin
    bits += env.board.magnitude_bits[m];
    wrong += env.board.magnitude_errors[m];
  end
  repeat (60) begin
    real middle = (low + high) / 2.0;
    real expected = 0.0;
    for (int m = 1; m < 32; m++)
      expected += real'(env.board.magnitude_bits[m]) / (1.0 + $exp(middle * m / 2.0));
    if (expected > real'(wrong)) low = middle;
    else high = middle;
  end
  return (low + high) / 2.0;
endfunction

// +frames frames of 16QAM on a static channel at an SNR that leaves a few
// wrong bits per thousand, for the scale of the output LLRs. A rule that only
// raises the pass variance keeps the fading runs' overconfidence check and
// shrinks the LLRs here, so the fitted scale must stay at or below 1.6.
task automatic test_llr_static();
  longint bits, wrong;
  real scale;
  env.board.allow_erasure = 1'b1;
  add_lead_in();
  for (int f = 0; f < num_frames; f++)
    void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), fixed_num_data, 0));
  run_traffic();
  check_delivery(1'b1);
  check_counters();
  scale = llr_scale(bits, wrong);
  $display("llr scale: %.3f from %0d wrong of %0d bits at |LLR| >= 1", scale, wrong, bits);
  if (wrong < 100)
    fail($sformatf("LLR scale: %0d wrong bits at |LLR| >= 1, too few to fit it", wrong));
  else if (scale > 1.6)
    fail($sformatf("LLR scale %.3f above 1.6, the LLRs are under-confident", scale));
endtask

task automatic run_budget_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 6) == "budget_") test_budget(2, 24, STALL_NONE);
  else if (test_name.substr(0, 19) == "b2b_max_stall_output") test_budget(2, 255, STALL_OUTPUT);
  else if (test_name.substr(0, 21) == "b2b_max_stall_preamble") test_budget(2, 255, STALL_PREAMBLE);
  else if (test_name.substr(0, 6) == "b2b_max") test_budget(2, 255, STALL_NONE);
  else if (test_name == "fading_stats") test_fading_stats();
  else if (test_name.substr(0, 9) == "mer_sweep_") test_mer_sweep();
  else if (test_name.substr(0, 8) == "mer_gain_") test_mer_gain();
  else if (test_name.substr(0, 7) == "llr_cal_") test_llr_cal();
  else if (test_name.substr(0, 10) == "llr_static_") test_llr_static();
  else handled = 1'b0;
endtask
