// carrier-offset drift runs, included in tb_top

bind lgn_reestimator lgn_drift_probe u_drift_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .fire       (comb_valid && comb_ready),
    .final_pass (comb_tag.beat.final_pass),
    .signaling  (comb_tag.beat.signaling),
    .pilot      (comb_tag.beat.pilot),
    .frame_start(comb_tag.beat.frame_start),
    .sym        (comb_tag.beat.sym),
    .carrier    (comb_tag.beat.carrier),
    .x          (comb_x)
);

import "DPI-C" function void lgn_model_cfo_drift(
  real    hz_per_second,
  longint from
);
import "DPI-C" function void lgn_model_data_point(
  int frame,
  int symbol,
  int index,
  output real re,
  output real im
);

// Post-equalizer MER of each quarter of a frame's data symbols, from the
// probe's points of the delivered frame with `symbols` data symbols. The
// probe marks the first data carrier of every frame it passes.
task automatic quarter_mers(int frame, int symbols, output real mer[4], output bit measured);
  int index_of[int][int];
  real error[4] = '{0.0, 0.0, 0.0, 0.0};
  real power[4] = '{0.0, 0.0, 0.0, 0.0};
  int counted[4] = '{0, 0, 0, 0};
  int ordinal = -1;
  int last_sym[int];
  int chosen = -1;
  measured = 1'b0;

  for (int s = 1; s <= symbols; s++)
    for (int i = 0; i < lgn_model_data_count(frame, s); i++)
      index_of[s][lgn_model_data_carrier(frame, s, i)] = i;

  // the probe frame whose last data symbol is the frame's own
  foreach (lgn_drift_pkg::points[p]) begin
    if (lgn_drift_pkg::points[p].frame_start) ordinal++;
    if (ordinal >= 0 && (!last_sym.exists(
            ordinal
        ) || lgn_drift_pkg::points[p].sym > last_sym[ordinal]))
      last_sym[ordinal] = lgn_drift_pkg::points[p].sym;
  end
  foreach (last_sym[o])
    if (last_sym[o] == symbols) begin
      if (chosen >= 0) begin
        fail($sformatf("two probe frames end at data symbol %0d", symbols));
        return;
      end
      chosen = o;
    end
  if (chosen < 0) begin
    fail($sformatf("no equalized frame of %0d data symbols", symbols));
    return;
  end

  ordinal = -1;
  foreach (lgn_drift_pkg::points[p]) begin
    lgn_drift_pkg::point_t point = lgn_drift_pkg::points[p];
    real sent_re, sent_im;
    int quarter;
    if (point.frame_start) ordinal++;
    if (ordinal != chosen) continue;
    if (point.sym < 1 || point.sym > symbols || !index_of[point.sym].exists(point.carrier)) begin
      fail($sformatf("probe point at symbol %0d carrier %0d not sent", point.sym, point.carrier));
      return;
    end
    lgn_model_data_point(frame, point.sym, index_of[point.sym][point.carrier], sent_re, sent_im);
    quarter = 4 * (point.sym - 1) / symbols;
    error[quarter] += (point.re - sent_re) ** 2 + (point.im - sent_im) ** 2;
    power[quarter] += sent_re ** 2 + sent_im ** 2;
    counted[quarter]++;
  end

  foreach (mer[q]) begin
    if (counted[q] == 0 || error[q] <= 0.0) begin
      fail($sformatf("quarter %0d of frame %0d not measured", q + 1, frame));
      return;
    end
    mer[q] = 10.0 * $log10(power[q] / error[q]);
  end
  measured = 1'b1;
endtask

// The carrier offset drifts by +drift_hz Hz per second from the start of the
// run, on top of the channel's fixed offset. A frame of +drift_symbols data
// symbols and a short frame behind it must arrive whole with good headers and
// no loss of lock, and the last quarter of the long frame may lie at most
// DRIFT_MER_MARGIN below its first quarter. The margin is the 1.0 dB that the
// MER target allows against floating point, with the first quarter, soon
// after acquisition, standing for the receiver without drift.
localparam real DRIFT_MER_MARGIN = 1.0;

task automatic test_drift();
  int rate = 0;
  int symbols = 255;
  int frame_f, frame_b;
  int required[$];
  int value;
  bit ok, measured;
  real mer[4];
  void'($value$plusargs("drift_hz=%d", rate));
  void'($value$plusargs("drift_symbols=%d", symbols));
  lgn_model_cfo_drift(real'(rate), lgn_model_now());
  env.monitor.stall_per_mille = 0;
  void'($value$plusargs("ready_duty=%d", env.monitor.ready_duty));
  lgn_drift_pkg::enable = 1'b1;
  write_track_gain();

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), symbols, 0);
  lgn_model_add_gap(600);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  // offset change over the long frame, for the log
  begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    longint span;
    lgn_model_frame_info(frame_f, log2n_f, guard_f, cons, data, frame_count, header_errors);
    span = lgn_model_frame_start(frame_b) - lgn_model_frame_start(frame_f);
    $display("drift: %0d Hz/s at N = %0d, %0d data symbols, %.1f Hz over the long frame", rate,
             1 << log2n, symbols, real'(rate) * real'(span) / 10.0e6);
  end

  quarter_mers(frame_f, symbols, mer, measured);
  if (measured) begin
    $display(
        "drift: MER by quarter of the frame %.2f %.2f %.2f %.2f dB, last against first %s%.2f dB, events%s",
        mer[0], mer[1], mer[2], mer[3], (mer[3] >= mer[0]) ? "+" : "", mer[3] - mer[0],
        event_codes());
    if (mer[3] < mer[0] - DRIFT_MER_MARGIN)
      fail($sformatf(
           "last quarter's MER %.2f dB is %.2f dB below the first quarter's %.2f dB",
           mer[3],
           mer[0] - mer[3],
           mer[0]
           ));
  end

  if (lock_flag_clocks.size() != 0) fail($sformatf("lock lost under a drift of %0d Hz/s", rate));
  env.regs.read_counter(CNT_LOCK_LOSS, value, ok);
  if (!ok || value != 0) fail($sformatf("LOCK_LOSS counter %0d", value));
  if (count_events(EV_HDR_FAIL) != 0)
    fail($sformatf("%0d HDR_FAIL events", count_events(EV_HDR_FAIL)));
  required = '{frame_f, frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_lock_counters(0, 0);
endtask

task automatic run_drift_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 5) == "drift_") test_drift();
  else handled = 1'b0;
endtask
