module lgn_pilot_level
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic [LOG2N_W-1:0] log2n,
    input logic               phase_zero,
    input logic [MAX_ANT-1:0] ant_off,

    input report_acc_t [MAX_ANT-1:0] noise_sum,
    input report_acc_t [MAX_ANT-1:0] time_sum,
    input report_acc_t [MAX_ANT-1:0] signal_sum,
    input level_t                    curve_level,

    output logic   [ NVAR_W-1:0]             snr_value,
    output logic   [MAX_ANT-1:0]             carries,
    output logic   [MAX_ANT-1:0]             present,
    output logic   [MAX_ANT-1:0][NVAR_W-1:0] noise_value,
    output logic                             time_level_ok,
    output level_t                           time_level
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned ACC_W = REPORT_ACC_W;
  localparam int unsigned POS_W = REPORT_POS_W;
  localparam int unsigned LOG_W = 16;
  localparam int CARRY_SPAN_LOG2 = 1021;

  typedef report_acc_t acc_t;
  typedef logic signed [LOG_W-1:0] log_t;

  // 3 T - 4 R taken exactly
  localparam int unsigned CHANGE_W = ACC_W + 3;
  typedef logic signed [CHANGE_W-1:0] change_t;

  // log2 in 1/256, the leading one found in one clock and the fraction read in the next
  function automatic log_t log2_q8(logic [ACC_W-1:0] value, logic [POS_W-1:0] position);
    logic [3:0] fraction;
    fraction = 4'({value, 4'd0} >> position);
    return log_t'({position, 8'd0}) + log_t'(LOG2_TABLE[fraction]);
  endfunction

  function automatic logic [POS_W-1:0] change_top_bit(change_t value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int i = 0; i < CHANGE_W - 1; i++) if (value[i]) position = POS_W'(i);
    return position;
  endfunction

  function automatic log_t change_log2_q8(change_t value, logic [POS_W-1:0] position);
    logic [3:0] fraction;
    fraction = 4'({value, 4'd0} >> position);
    return log_t'({position, 8'd0}) + log_t'(LOG2_TABLE[fraction]);
  endfunction

  // curvature of the preamble scaled to the report's pilots, Q 2^(V / 256)
  localparam int unsigned CURVE_W = ACC_W + 5;
  localparam int unsigned CURVE_SHIFT_W = 9;
  logic [CURVE_SHIFT_W-1:0] curve_shift;
  logic [MAX_ANT-1:0][ACC_W+1:0] curve_low;
  logic [MAX_ANT-1:0][ACC_W+1:0] curve_high;
  logic [MAX_ANT-1:0][ACC_W-1:0] curve_signal;
  logic [MAX_ANT-1:0][CURVE_W-1:0] curve_product;
  logic [MAX_ANT-1:0][CURVE_W-1:0] curve_value;
  logic [MAX_ANT-1:0][ACC_W-1:0] bare_sum;

  // the table's top bit is always set, so only its low four bits are multiplied
  logic [3:0] curve_factor;
  assign curve_factor = CURVE_TABLE[curve_level[7:4]][3:0];

  always_ff @(posedge clk) begin
    curve_shift <= CURVE_SHIFT_W'(4) - CURVE_SHIFT_W'(curve_level >>> 8);
    for (int a = 0; a < MAX_ANT; a++) begin
      curve_signal[a] <= signal_sum[a];
      curve_low[a] <= (ACC_W + 2)'(signal_sum[a]) * (ACC_W + 2)'(curve_factor[1:0]);
      curve_high[a] <= (ACC_W + 2)'(signal_sum[a]) * (ACC_W + 2)'(curve_factor[3:2]);
      curve_product[a] <= (CURVE_W'(curve_signal[a]) << 4) + (CURVE_W'(curve_high[a]) << 2) +
          CURVE_W'(curve_low[a]);
      if (curve_shift >= CURVE_SHIFT_W'(CURVE_W)) curve_value[a] <= '0;
      else curve_value[a] <= curve_product[a] >> curve_shift;
      if (CURVE_W'(noise_sum[a]) > curve_value[a]) begin
        bare_sum[a] <= noise_sum[a] - ACC_W'(curve_value[a]);
      end else begin
        bare_sum[a] <= '0;
      end
    end
  end

  // these stages settle while the angles are computed
  localparam int unsigned DB_W = LOG_W + 12;
  logic [MAX_ANT-1:0] signal_zero;
  logic [MAX_ANT-1:0] noise_zero;
  logic [MAX_ANT-1:0] time_zero;
  logic [MAX_ANT-1:0][POS_W-1:0] signal_top;
  logic [MAX_ANT-1:0][POS_W-1:0] noise_top;
  logic [MAX_ANT-1:0][POS_W-1:0] time_top;
  log_t [MAX_ANT-1:0] signal_log;
  log_t [MAX_ANT-1:0] noise_log;
  log_t [MAX_ANT-1:0] time_log;
  change_t [MAX_ANT-1:0] change_sum;
  logic [MAX_ANT-1:0] change_positive;
  logic [MAX_ANT-1:0][POS_W-1:0] change_top;
  log_t [MAX_ANT-1:0] change_log;
  log_t [MAX_ANT-1:0] change_level;
  logic [MAX_ANT-1:0] use_time;
  logic [MAX_ANT-1:0] time_lower;
  logic by_time;
  logic [MAX_ANT-1:0] level_zero;
  logic [MAX_ANT-1:0] level_signal_zero;
  log_t [MAX_ANT-1:0] level_signal_log;
  log_t [MAX_ANT-1:0] level_log;
  log_t [MAX_ANT-1:0] ratio_log;
  logic [MAX_ANT-1:0] ratio_used;
  logic unbounded;
  log_t ratio_high;
  log_t ratio_gap;
  logic ratio_top;
  logic [MAX_ANT-1:0] ratio_kept;
  logic ratio_both;
  log_t combined_log;
  logic combined_none;
  logic combined_unbounded;
  logic signed [DB_W-1:0] snr_db;
  logic snr_none;
  logic snr_unbounded;

  always_comb begin
    for (int a = 0; a < MAX_ANT; a++) begin
      time_lower[a] = a >= NA || ant_off[a] || time_log[a] + log_t'(TIME_MARGIN_LOG2) < noise_log[a];
    end
    by_time = &time_lower;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      signal_zero[a] <= a >= NA || signal_sum[a] == '0;
      noise_zero[a]  <= noise_sum[a] == '0;
      time_zero[a]   <= time_sum[a] == '0;
      signal_top[a]  <= top_bit(signal_sum[a]);
      noise_top[a]   <= top_bit(noise_sum[a]);
      time_top[a]    <= top_bit(time_sum[a]);
      signal_log[a]  <= log2_q8(signal_sum[a], signal_top[a]);
      noise_log[a]   <= log2_q8(noise_sum[a], noise_top[a]);
      time_log[a]    <= log2_q8(time_sum[a], time_top[a]) - log_t'(TIME_RESIDUAL_LOG2);
    end

    // The noise of two pilots in T and of 3/2 pilots in R cancels in 3 T - 4 R, which leaves
    // three times the change. A floor 24 dB below T keeps a report without change bounded.
    for (int a = 0; a < MAX_ANT; a++) begin
      change_sum[a] <= (CHANGE_W'(time_sum[a]) <<< 1) + CHANGE_W'(time_sum[a]) -
          (CHANGE_W'(bare_sum[a]) <<< 2);
      change_positive[a] <= change_sum[a] > 0;
      change_top[a] <= change_top_bit(change_sum[a]);
      change_log[a] <= change_log2_q8(change_sum[a], change_top[a]) - log_t'(CHANGE_SCALE_LOG2);
      if (change_positive[a] && change_log[a] > time_log[a] + log_t'(TIME_RESIDUAL_LOG2) -
          log_t'(CHANGE_FLOOR_LOG2)) begin
        change_level[a] <= change_log[a];
      end else begin
        change_level[a] <= time_log[a] + log_t'(TIME_RESIDUAL_LOG2) - log_t'(CHANGE_FLOOR_LOG2);
      end
    end

    // change across time of the stronger antenna, for the choice of time interpolation
    if (NA > 1 && signal_log[MAX_ANT-1] > signal_log[0]) begin
      time_level_ok <= !signal_zero[MAX_ANT-1];
      time_level <= level_t'(change_level[MAX_ANT-1] - signal_log[MAX_ANT-1]);
    end else begin
      time_level_ok <= !signal_zero[0];
      time_level <= level_t'(change_level[0] - signal_log[0]);
    end

    // The residual across time only where it is less than half the one across the
    // carriers, so that two estimates of plain noise do not bias the level low,
    // and on every antenna or none, so that the combining weights of the antennas
    // come from one kind of estimate.
    for (int a = 0; a < MAX_ANT; a++) begin
      use_time[a] <= by_time;
      level_zero[a] <= by_time ? time_zero[a] : noise_zero[a];
      level_log[a] <= by_time ? time_log[a] : noise_log[a];
      level_signal_zero[a] <= signal_zero[a];
      level_signal_log[a] <= signal_log[a];
    end

    unbounded <= |(~level_signal_zero & level_zero);
    for (int a = 0; a < MAX_ANT; a++) begin
      ratio_used[a] <= !level_signal_zero[a];
      ratio_log[a]  <= level_signal_log[a] - level_log[a];
    end

    // the antennas are combined as the sum of their ratios
    combined_none <= ratio_used == '0;
    combined_unbounded <= unbounded;
    ratio_both <= &ratio_used;
    ratio_kept <= ratio_used;
    if (!ratio_used[0] || (ratio_used[MAX_ANT-1] && ratio_log[MAX_ANT-1] > ratio_log[0])) begin
      ratio_high <= ratio_log[MAX_ANT-1];
      ratio_gap  <= ratio_log[MAX_ANT-1] - ratio_log[0];
      ratio_top  <= 1'b1;
    end else begin
      ratio_high <= ratio_log[0];
      ratio_gap  <= ratio_log[0] - ratio_log[MAX_ANT-1];
      ratio_top  <= 1'b0;
    end

    // an antenna more than 12 dB below the stronger one carries no signal for the gap mark
    for (int a = 0; a < MAX_ANT; a++) begin
      carries[a] <= ratio_kept[a] && (ratio_top == 1'(a) || ratio_gap < log_t'(CARRY_SPAN_LOG2));
    end
    present <= ratio_kept;

    snr_none <= combined_none;
    snr_unbounded <= combined_unbounded;
    if (ratio_both && ratio_gap < log_t'(2048)) begin
      combined_log <= ratio_high + log_t'(LOG_ADD_TABLE[ratio_gap[10:5]]);
    end else begin
      combined_log <= ratio_high;
    end

    // signed throughout, so a ratio below the residual gain clamps to 0 dB
    snr_db <= (DB_W'(combined_log - log_t'(RESIDUAL_LOG2)) * $signed(
        DB_W'(DB_PER_LOG2)
    ) + $signed(
        DB_W'(128)
    )) >>> 8;

    if (snr_unbounded) snr_value <= '1;
    else if (snr_none || snr_db < 0) snr_value <= '0;
    else if (snr_db > DB_W'(2 ** NVAR_W - 1)) snr_value <= '1;
    else snr_value <= NVAR_W'(snr_db);
  end

  // reduce, scale and limit in clocks of their own
  localparam int unsigned NOISE_PRODUCT_W = 24 + NV_SCALE_W;
  logic [MAX_ANT-1:0][23:0] noise_reduced;
  logic [MAX_ANT-1:0][NV_SCALE_W-1:0] noise_factor;
  // the 24-bit value in two halves, each product narrow enough for one clock
  logic [MAX_ANT-1:0][3:0][20:0] noise_bytes;
  logic [MAX_ANT-1:0][23+NV_SCALE_W-8:0] noise_upper;
  logic [MAX_ANT-1:0][23+8:0] noise_lower;
  logic [MAX_ANT-1:0][NOISE_PRODUCT_W-1:0] noise_product;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      noise_factor[a] <= use_time[a] ? time_noise_scale(
          log2n, phase_zero
      ) : noise_scale(
          log2n, phase_zero
      );
      if (use_time[a]) begin
        if ((time_sum[a] >>> 8) > acc_t'(2 ** 24 - 1)) noise_reduced[a] <= '1;
        else noise_reduced[a] <= 24'(time_sum[a] >>> 8);
      end else begin
        if ((noise_sum[a] >>> 8) > acc_t'(2 ** 24 - 1)) noise_reduced[a] <= '1;
        else noise_reduced[a] <= 24'(noise_sum[a] >>> 8);
      end
      noise_bytes[a][0] <= 21'(noise_reduced[a][11:0] * noise_factor[a][NV_SCALE_W-1:8]);
      noise_bytes[a][1] <= 21'(noise_reduced[a][23:12] * noise_factor[a][NV_SCALE_W-1:8]);
      noise_bytes[a][2] <= 21'(noise_reduced[a][11:0] * noise_factor[a][7:0]);
      noise_bytes[a][3] <= 21'(noise_reduced[a][23:12] * noise_factor[a][7:0]);
      noise_upper[a] <= ((23 + NV_SCALE_W - 7)'(noise_bytes[a][1]) << 12) +
          (23 + NV_SCALE_W - 7)'(noise_bytes[a][0]);
      noise_lower[a] <= (32'(noise_bytes[a][3]) << 12) + 32'(noise_bytes[a][2]);
      noise_product[a] <= (NOISE_PRODUCT_W'(noise_upper[a]) << 8) + NOISE_PRODUCT_W'(noise_lower[a]);
      if (a >= NA) noise_value[a] <= '0;
      else if ((noise_product[a] >> 16) > NOISE_PRODUCT_W'(2 ** NVAR_W - 1)) noise_value[a] <= '1;
      else noise_value[a] <= NVAR_W'(noise_product[a] >> 16);
    end
  end

`ifndef SYNTHESIS
  a_time_common :
  assert property (@(posedge clk) disable iff (!rst_n) use_time == '0 || use_time == '1);
`endif

endmodule
