module lgn_nco
  import lgn_pkg::*;
#(
    parameter type burst_beat_t = lgn_pkg::burst_beat_t,
    parameter type detect_t = lgn_pkg::detect_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic signed [  PHASE_W-1:0] cfo_init,
    input  logic        [         15:0] track_gain,
    input  logic                        set_valid,
    // the run's halves level is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  detect_t                     set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  LOG2N_W-1:0] set_log2n,
    input  logic                        shift_valid,
    input  logic signed [INT_CFO_W-1:0] shift_bins,
    input  logic        [  LOG2N_W-1:0] shift_log2n,
    input  logic                        track_valid,
    input  logic signed [  ANGLE_W-1:0] track_error,
    input  logic                        advance,
    input  logic                        in_valid,
    input  burst_beat_t                 in_beat,
    output logic                        first_hold,
    output logic                        out_valid,
    output burst_beat_t                 out_beat,
    output logic        [  PHASE_W-1:0] out_phase,
    output logic signed [  PHASE_W-1:0] freq
);

  localparam int unsigned HALF_W = PHASE_W / 2;
  localparam int unsigned TRACK_SHIFT = 4;
  localparam int unsigned TRACK_PROD_W = ANGLE_W + 17;

  // frequency and anchor
  logic signed [     PHASE_W-1:0] freq_q;
  logic        [      SIDX_W-1:0] anchor_index;
  logic        [     PHASE_W-1:0] anchor_phase;
  logic                           track_pending;
  logic signed [     PHASE_W-1:0] track_delta;
  logic                           track_prod_valid;
  logic signed [TRACK_PROD_W-1:0] track_prod;

  // phase pipeline
  logic                           valid_p1;
  logic                           valid_p2;
  logic                           valid_p3;
  burst_beat_t                    beat_p1;
  burst_beat_t                    beat_p2;
  burst_beat_t                    beat_p3;
  logic        [     PHASE_W-1:0] diff_p1;
  logic        [     PHASE_W-1:0] freq_p1;
  logic        [     PHASE_W-1:0] base_p1;
  logic        [     PHASE_W-1:0] freq_p2;
  logic        [     PHASE_W-1:0] base_p2;
  logic        [     PHASE_W-1:0] prod_low_p2;
  logic        [      HALF_W-1:0] prod_mid_p2;
  logic        [     PHASE_W-1:0] phase_p3;
  logic        [     PHASE_W-1:0] burst_phase;
  logic        [     PHASE_W-1:0] burst_freq;
  logic        [     PHASE_W-1:0] phase_next;
  logic                           apply_track;

  assign first_hold = (valid_p1 && beat_p1.first) || (valid_p2 && beat_p2.first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (clear) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (advance) begin
      valid_p1 <= in_valid;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
    end
  end

  // offset from the anchor and partial products
  always_ff @(posedge clk) begin
    if (advance) begin
      beat_p1 <= in_beat;
      diff_p1 <= in_beat.sidx - anchor_index;
      freq_p1 <= freq_q;
      base_p1 <= anchor_phase;
      beat_p2 <= beat_p1;
      freq_p2 <= freq_p1;
      base_p2 <= base_p1;
      prod_low_p2 <= diff_p1[HALF_W-1:0] * freq_p1[HALF_W-1:0];
      prod_mid_p2 <= HALF_W'(diff_p1[PHASE_W-1:HALF_W] * freq_p1[HALF_W-1:0]) +
          HALF_W'(diff_p1[HALF_W-1:0] * freq_p1[PHASE_W-1:HALF_W]);
      beat_p3 <= beat_p2;
      phase_p3 <= phase_next;
    end
  end

  // first beat from the anchor, later beats by one step each
  always_comb begin
    if (beat_p2.first) begin
      phase_next = base_p2 + prod_low_p2 + {prod_mid_p2, {HALF_W{1'b0}}};
    end else begin
      phase_next = burst_phase + burst_freq;
    end
  end

  assign apply_track = advance && valid_p2 && beat_p2.first && !beat_p2.ant &&
      (beat_p2.dest == DEST_FFT) && track_pending && !set_valid && !shift_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_phase <= '0;
      burst_freq  <= '0;
    end else if (clear) begin
      burst_phase <= '0;
      burst_freq  <= '0;
    end else if (advance && valid_p2) begin
      burst_phase <= phase_next;
      if (beat_p2.first) begin
        burst_freq <= apply_track ? freq_q + track_delta : freq_p2;
      end
    end
  end

  // tracking error times gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_prod_valid <= 1'b0;
      track_prod       <= '0;
    end else if (clear) begin
      track_prod_valid <= 1'b0;
      track_prod       <= '0;
    end else begin
      track_prod_valid <= track_valid;
      if (track_valid) begin
        track_prod <= track_error * $signed({1'b0, track_gain});
      end
    end
  end

  // frequency word and anchor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q       <= '0;
      anchor_index <= '0;
      anchor_phase <= '0;
    end else if (clear) begin
      freq_q       <= cfo_init;
      anchor_index <= '0;
      anchor_phase <= '0;
    end else if (set_valid) begin
      freq_q       <= cfo_init + (PHASE_W'(set.frac_cfo) <<< (17 - set_log2n));
      anchor_index <= set.position;
      anchor_phase <= '0;
    end else if (shift_valid) begin
      freq_q <= freq_q + (PHASE_W'(shift_bins) <<< (PHASE_W - 32'(shift_log2n)));
    end else if (apply_track) begin
      freq_q       <= freq_q + track_delta;
      anchor_index <= beat_p2.sidx;
      anchor_phase <= phase_next;
    end
  end

  // pending tracking correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_pending <= 1'b0;
      track_delta   <= '0;
    end else if (clear || set_valid) begin
      track_pending <= 1'b0;
      track_delta   <= '0;
    end else if (apply_track) begin
      track_pending <= track_prod_valid;
      track_delta   <= track_prod_valid ? PHASE_W'(track_prod >>> TRACK_SHIFT) : '0;
    end else if (track_prod_valid) begin
      track_pending <= 1'b1;
      track_delta   <= track_delta + PHASE_W'(track_prod >>> TRACK_SHIFT);
    end
  end

  assign out_valid = valid_p3;
  assign out_beat  = beat_p3;
  assign out_phase = phase_p3;
  assign freq      = freq_q;

`ifndef SYNTHESIS
  property p_first_spacing;
    @(posedge clk) disable iff (!rst_n) advance && in_valid && in_beat.first |-> !first_hold;
  endproperty
  a_first_spacing :
  assert property (p_first_spacing);
`endif

endmodule
