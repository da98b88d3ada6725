module lgn_halves
  import lgn_pkg::*;
#(
    parameter int unsigned POWER_W  = 36,
    parameter int unsigned ENERGY_W = 17
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [ LOG2N_W-1:0] log2n,
    input  logic                in_valid,
    input  logic [ POWER_W-1:0] in_power,
    input  logic [ENERGY_W-1:0] in_r1,
    input  logic [ENERGY_W-1:0] in_r2,
    input  logic [  SIDX_W-1:0] in_sidx,
    output logic                level_valid,
    output logic [HALVES_W-1:0] level,
    input  logic                check_valid,
    input  logic [  SIDX_W-1:0] check_position,
    input  logic [ LOG2N_W-1:0] check_log2n,
    input  logic [  SIDX_W-1:0] check_shift,
    input  logic [HALVES_W-1:0] check_best,
    output logic                result_valid,
    output logic                result_known,
    output logic                result_whole,
    output logic [HALVES_W-1:0] result_level
);

  localparam int unsigned LOG_W = $clog2(POWER_W) + LOG_FRAC_W + 1;
  localparam int unsigned DIFF_W = LOG_W + 2;
  localparam int unsigned STEP_SHIFT = LOG_FRAC_W - 4;
  localparam int unsigned RING_W = 7;
  localparam int unsigned RING = 1 << RING_W;
  // groups of N/32 samples, so the ring holds 4N samples at every size
  localparam int unsigned GROUP_LOG2 = 5;
  // a window at the refined position may be this much worse than the run's best, 1.5 in log2
  localparam int unsigned MARGIN = 24;
  // entries behind the last one written that are still read whole
  localparam int unsigned REACH = RING - 2;
  localparam logic signed [DIFF_W-1:0] LEVEL_CAP = DIFF_W'((1 << HALVES_W) << STEP_SHIFT);

  function automatic logic [LOG_W-1:0] log_of(logic [POWER_W-1:0] value);
    logic [LOG_MANT_W-1:0] mantissa;
    int unsigned lead;
    lead = 0;
    for (int b = 0; b < POWER_W; b++) begin
      if (value[b]) lead = b;
    end
    mantissa = LOG_MANT_W'({value, LOG_MANT_W'(0)} >> lead);
    return LOG_W'(lead << LOG_FRAC_W) + LOG_W'(log2_frac(mantissa));
  endfunction

  logic [LOG2N_W-1:0] log2n_q;
  logic               restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2n_q <= '0;
    end else begin
      log2n_q <= log2n;
    end
  end

  assign restart = clear || (log2n != log2n_q);

  // logarithms of the power and the two energies
  logic                     log_valid;
  logic        [ LOG_W-1:0] log_power;
  logic        [ LOG_W-1:0] log_r1;
  logic        [ LOG_W-1:0] log_r2;
  logic                     log_zero;
  logic        [SIDX_W-1:0] log_sidx;
  logic signed [DIFF_W-1:0] excess;
  logic        [SIDX_W-1:0] level_sidx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid   <= 1'b0;
      level_valid <= 1'b0;
    end else if (restart) begin
      log_valid   <= 1'b0;
      level_valid <= 1'b0;
    end else begin
      log_valid   <= in_valid;
      level_valid <= log_valid;
    end
  end

  assign excess = DIFF_W'(log_r1) + DIFF_W'(log_r2) - DIFF_W'(log_power);

  always_ff @(posedge clk) begin
    log_power <= log_of(in_power);
    log_r1    <= log_of(POWER_W'(in_r1));
    log_r2    <= log_of(POWER_W'(in_r2));
    log_zero  <= (in_power == '0) || (in_r1 == '0) || (in_r2 == '0);
    log_sidx  <= in_sidx;

    if (log_zero) begin
      level <= '1;
    end else if (excess < 0) begin
      level <= '0;
    end else if (excess >= LEVEL_CAP) begin
      level <= '1;
    end else begin
      level <= HALVES_W'(excess >> STEP_SHIFT);
    end
    level_sidx <= log_sidx;
  end

  // ring of the first sample of every group
  logic [ LOG2N_W-1:0] group_shift;
  logic [  SIDX_W-1:0] level_group;
  logic                group_start;
  logic [HALVES_W-1:0] ring        [RING];
  logic                ring_any;
  logic [  SIDX_W-1:0] first_group;
  logic [  SIDX_W-1:0] last_group;

  assign group_shift = (log2n > LOG2N_W'(GROUP_LOG2)) ? log2n - LOG2N_W'(GROUP_LOG2) : '0;
  assign level_group = level_sidx >> group_shift;
  assign group_start = (level_group << group_shift) == level_sidx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_any    <= 1'b0;
      first_group <= '0;
      last_group  <= '0;
    end else if (restart) begin
      ring_any <= 1'b0;
    end else if (level_valid && group_start) begin
      ring_any   <= 1'b1;
      last_group <= level_group;
      if (!ring_any) first_group <= level_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!restart && level_valid && group_start) begin
      ring[level_group[RING_W-1:0]] <= level;
    end
  end

  // Check: the window that ends on the last sample of the useful part, and the one that ends
  // half a guard earlier, whose better level is compared. A level step near the end of a half
  // then leaves the earlier window clean, as it leaves the run's best.
  logic                a_valid;
  logic                b_valid;
  logic                c_valid;
  logic                d_valid;
  logic [  SIDX_W-1:0] window_end;
  logic [  SIDX_W-1:0] window_early;
  logic                size_ok;
  logic [HALVES_W-1:0] best_a;
  logic [HALVES_W-1:0] best_b;
  logic [HALVES_W-1:0] best_c;
  logic [HALVES_W-1:0] best_d;
  logic [  SIDX_W-1:0] late_group;
  logic [  SIDX_W-1:0] early_group;
  logic [  SIDX_W-1:0] behind;
  logic [HALVES_W-1:0] late_entry;
  logic [HALVES_W-1:0] early_entry;
  logic [HALVES_W-1:0] better;
  logic                late_known;
  logic                known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid      <= 1'b0;
      b_valid      <= 1'b0;
      c_valid      <= 1'b0;
      d_valid      <= 1'b0;
      result_valid <= 1'b0;
    end else if (clear) begin
      a_valid      <= 1'b0;
      b_valid      <= 1'b0;
      c_valid      <= 1'b0;
      d_valid      <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      a_valid      <= check_valid;
      b_valid      <= a_valid;
      c_valid      <= b_valid;
      d_valid      <= c_valid;
      result_valid <= d_valid;
    end
  end

  assign behind = last_group - early_group;
  assign better = (early_entry < late_entry) ? early_entry : late_entry;

  always_ff @(posedge clk) begin
    if (check_valid) begin
      window_end   <= check_position + (SIDX_W'(1) << check_log2n) - SIDX_W'(1);
      window_early <= check_position + (SIDX_W'(1) << check_log2n) - SIDX_W'(1) - check_shift;
      size_ok      <= check_log2n == log2n;
      best_a       <= check_best;
    end

    if (a_valid) begin
      late_group  <= window_end >> group_shift;
      early_group <= window_early >> group_shift;
      best_b      <= best_a;
    end

    if (b_valid) begin
      late_entry <= ring[late_group[RING_W-1:0]];
      late_known <= size_ok && ring_any && !restart && after_or_at(last_group, late_group);
      best_c     <= best_b;
    end

    if (c_valid) begin
      early_entry <= ring[early_group[RING_W-1:0]];
      known <= late_known && ring_any && !restart && after_or_at(
          early_group, first_group
      ) && (behind <= SIDX_W'(REACH));
      best_d <= best_c;
    end

    if (d_valid) begin
      result_known <= known;
      result_level <= better;
      result_whole <= known && ((HALVES_W + 1)'(better) <=
                                (HALVES_W + 1)'(best_d) + (HALVES_W + 1)'(MARGIN));
    end
  end

`ifndef SYNTHESIS
  // the reset in disable iff is not a synchronous use of rst_n
  /* verilator lint_off SYNCASYNCNET */
  a_one_check :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      check_valid |-> !a_valid && !b_valid && !c_valid && !d_valid);
  a_whole_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && result_whole |->
      result_known);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
