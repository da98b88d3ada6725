module lgn_pilot_mark
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [ NVAR_W-1:0] snr_low,
    input logic [ANGLE_W-1:0] phase_jump,

    input logic                      first,
    input logic                      update,
    input logic        [ NVAR_W-1:0] snr_value,
    input logic signed [ANGLE_W-1:0] step_value,
    input logic signed [ANGLE_W-1:0] slope_angle,
    input logic                      lost,

    output logic low,
    output logic gapped,
    output logic jump,
    output logic misplaced,
    output logic good
);

  localparam logic [NVAR_W-1:0] SNR_DROP = NVAR_W'(15 * 256);
  localparam logic [NVAR_W-1:0] SNR_CAP = NVAR_W'(12 * 256);

  logic [ANGLE_W:0] step_size;

  // history of earlier reports
  logic [NVAR_W-1:0] snr_recent;
  logic [NVAR_W-1:0] drop_base;
  logic [NVAR_W-1:0] drop_cap;
  logic [NVAR_W-1:0] drop_level;
  logic signed [NVAR_W:0] snr_error;
  logic [ANGLE_W-1:0] step_spread;
  logic [ANGLE_W+2:0] jump_limit;
  logic [ANGLE_W:0] step_magnitude;
  logic signed [ANGLE_W+1:0] spread_error;
  logic signed [ANGLE_W-1:0] slope_ref;
  logic slope_known;
  logic signed [ANGLE_W-1:0] slope_shift;
  logic [ANGLE_W:0] shift_size;

  always_ff @(posedge clk) begin
    drop_base <= (snr_recent > SNR_DROP) ? snr_recent - SNR_DROP : '0;
    if (snr_low == '0) drop_cap <= '0;
    else if (snr_low > ~SNR_CAP) drop_cap <= '1;
    else drop_cap <= snr_low + SNR_CAP;
    drop_level <= (drop_base < drop_cap) ? drop_base : drop_cap;
    snr_error <= $signed({1'b0, snr_value}) - $signed({1'b0, snr_recent});
    step_magnitude <= step_size;
    spread_error <= $signed({1'b0, step_magnitude}) - $signed({2'b0, step_spread});
    jump_limit <= ({3'b0, step_spread} << 3) > (ANGLE_W + 3)'(phase_jump) ?
        {3'b0, step_spread} << 3 : (ANGLE_W + 3)'(phase_jump);
    slope_shift <= slope_angle - slope_ref;
  end

  always_comb begin
    low = snr_value < snr_low || (!first && snr_value < drop_level);
    step_size = step_value[ANGLE_W-1] ? -(ANGLE_W + 1)'(step_value) : (ANGLE_W + 1)'(step_value);
    shift_size = slope_shift[ANGLE_W-1] ? -(ANGLE_W + 1)'(slope_shift) :
        (ANGLE_W + 1)'(slope_shift);
    gapped = !first && !low && lost;
    jump = !first && !low && !gapped && (ANGLE_W + 3)'(step_size) > jump_limit;
    misplaced = !first && slope_known && !low && !gapped && shift_size > (ANGLE_W + 1)'(phase_jump);
    good = !low && !gapped && !jump && !misplaced;
  end

  // A window slip turns the phase slope across the pilots, so the slope is held from the last
  // good symbol and a symbol that has moved away from it is marked bad. The common-phase step
  // limit rises to eight times the mean step of the frame's good symbols, because a fast fade
  // turns the common phase by more than the register's limit from one symbol to the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_recent  <= '0;
      step_spread <= '0;
      slope_ref   <= '0;
      slope_known <= 1'b0;
    end else if (clear) begin
      snr_recent  <= '0;
      step_spread <= '0;
      slope_known <= 1'b0;
    end else if (update) begin
      if (first) begin
        snr_recent <= snr_value;
      end else if (snr_value >= snr_low) begin
        snr_recent <= NVAR_W'($signed({1'b0, snr_recent}) + (snr_error >>> 2));
      end

      // the mean rises quickly and falls slowly, because a fade that rests for a few symbols
      // does not make the next fast one a jump
      if (first) begin
        step_spread <= '0;
      end else if (good && !spread_error[ANGLE_W+1]) begin
        step_spread <= ANGLE_W'($signed({2'b0, step_spread}) + (spread_error >>> 1));
      end else if (good) begin
        step_spread <= ANGLE_W'($signed({2'b0, step_spread}) + (spread_error >>> 4));
      end

      if (first || !slope_known) begin
        slope_ref   <= slope_angle;
        slope_known <= !low;
      end else if (good) begin
        slope_ref <= slope_angle;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    update |-> !(low && (gapped || jump || misplaced)) && !(gapped && (jump || misplaced)));
`endif

endmodule
