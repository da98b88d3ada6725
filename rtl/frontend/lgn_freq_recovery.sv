module lgn_freq_recovery
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t,
    parameter type detect_t = lgn_pkg::detect_t,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type pilot_report_t = lgn_pkg::pilot_report_t,
    parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
    parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic signed [PHASE_W-1:0] cfo_init,
    input logic [15:0] track_gain,
    input logic set_valid,
    input detect_t set,
    input logic in_valid,
    output logic in_ready,
    input burst_beat_t in,
    input logic [7:0] clip_level,
    output logic fft_valid,
    input logic fft_ready,
    output burst_beat_t fft,
    output logic fft_clip,
    output logic xcorr_valid,
    input logic xcorr_ready,
    output burst_beat_t xcorr,
    input logic search_req_valid,
    output logic search_req_ready,
    input logic [SLOT_W-1:0] search_slot,
    input frame_ctx_t search_ctx,
    output logic search_done_valid,
    output int_cfo_t search_done,
    output logic rd_valid,
    input logic rd_ready,
    output symbuf_req_t rd,
    input logic rsp_valid,
    input symbuf_rsp_t rsp,
    input logic track_enable,
    input logic report_valid,
    // only the phase error and the bad flag are used from the report
    /* verilator lint_off UNUSEDSIGNAL */
    input pilot_report_t report,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [PHASE_W-1:0] cfo
);

  localparam int unsigned BEAT_W = $bits(burst_beat_t);
  localparam int unsigned InW = CFG.in_w;
  localparam int unsigned ClipW = InW + 1;

  // integer search
  logic                   search_valid;
  int_cfo_t               search_result;
  logic     [LOG2N_W-1:0] search_log2n;

  lgn_cfo_search #(
      .CFG         (CFG),
      .int_cfo_t   (int_cfo_t),
      .symbuf_req_t(symbuf_req_t),
      .symbuf_rsp_t(symbuf_rsp_t),
      .frame_ctx_t (frame_ctx_t)
  ) u_cfo_search (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .req_valid (search_req_valid),
      .req_ready (search_req_ready),
      .req_slot  (search_slot),
      .req_ctx   (search_ctx),
      .done_valid(search_valid),
      .done      (search_result),
      .done_log2n(search_log2n),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd        (rd),
      .rsp_valid (rsp_valid),
      .rsp       (rsp)
  );

  assign search_done_valid = search_valid;
  assign search_done       = search_result;

  // input hold
  // A beat that the NCO cannot take is kept here, so that in_ready comes from a register and
  // not from the output's ready or from the first flag of the beat on offer.
  logic                      advance;
  logic                      first_hold;
  logic                      hold_valid;
  burst_beat_t               hold_beat;
  logic                      entry_valid;
  burst_beat_t               entry_beat;
  logic                      entry_take;

  assign entry_valid = hold_valid || in_valid;
  assign entry_beat  = hold_valid ? hold_beat : in;
  assign entry_take  = advance && !(entry_beat.first && first_hold);
  assign in_ready    = !hold_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (clear) begin
      hold_valid <= 1'b0;
    end else if (hold_valid) begin
      hold_valid <= !entry_take;
    end else begin
      hold_valid <= in_valid && !entry_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!hold_valid) begin
      hold_beat <= in;
    end
  end

  // nco
  logic                      phase_valid;
  burst_beat_t               phase_beat;
  logic        [PHASE_W-1:0] phase;
  logic                      track_valid;

  assign track_valid = report_valid && track_enable && !report.bad;

  // the detection was made at the search size, which the sequencer holds in search_ctx
  lgn_nco #(
      .burst_beat_t(burst_beat_t),
      .detect_t    (detect_t)
  ) u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .cfo_init   (cfo_init),
      .track_gain (track_gain),
      .set_valid  (set_valid),
      .set        (set),
      .set_log2n  (search_ctx.log2n),
      .shift_valid(search_valid && search_result.ok),
      .shift_bins (search_result.offset),
      .shift_log2n(search_log2n),
      .track_valid(track_valid),
      .track_error(report.cpe),
      .advance    (advance),
      .in_valid   (entry_valid && entry_take),
      .in_beat    (entry_beat),
      .first_hold (first_hold),
      .out_valid  (phase_valid),
      .out_beat   (phase_beat),
      .out_phase  (phase),
      .freq       (cfo)
  );

  // derotation
  logic                     rot_valid;
  cplx_t                    rot_sample;
  logic        [BEAT_W-1:0] rot_side;
  burst_beat_t              rot_beat;

  lgn_cordic_rotate #(
      .SIDE_W(BEAT_W)
  ) u_rotate (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .advance   (advance),
      .in_valid  (phase_valid),
      .in_sample (phase_beat.sample),
      .in_phase  (phase),
      .in_side   (BEAT_W'(phase_beat)),
      .out_valid (rot_valid),
      .out_sample(rot_sample),
      .out_side  (rot_side)
  );

  always_comb begin
    rot_beat        = burst_beat_t'(rot_side);
    rot_beat.sample = rot_sample;
  end

  // raw sample of the rotator's beat, for the clip test
  // verilator lint_off UNUSEDSIGNAL
  burst_beat_t             rot_raw_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [  InW-1:0] rot_raw_re;
  logic signed [  InW-1:0] rot_raw_im;

  assign rot_raw_beat = burst_beat_t'(rot_side);
  assign rot_raw_re   = rot_raw_beat.sample.re[InW-1:0];
  assign rot_raw_im   = rot_raw_beat.sample.im[InW-1:0];

  // output spill
  // The pipeline advances only while the spill register is empty. A beat that its
  // destination refuses moves there and is offered from there, so the destinations' ready
  // reaches neither the pipeline enable nor in_ready.
  logic                    spill_valid;
  burst_beat_t             spill_beat;
  logic signed [  InW-1:0] spill_raw_re;
  logic signed [  InW-1:0] spill_raw_im;
  logic                    out_valid;
  burst_beat_t             out_beat;
  logic                    out_ready;

  assign out_valid = spill_valid || rot_valid;
  assign out_beat  = spill_valid ? spill_beat : rot_beat;
  assign out_ready = (out_beat.dest == DEST_XCORR) ? xcorr_ready : fft_ready;
  assign advance   = !spill_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid <= 1'b0;
    end else if (clear) begin
      spill_valid <= 1'b0;
    end else if (spill_valid) begin
      spill_valid <= !out_ready;
    end else begin
      spill_valid <= rot_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!spill_valid) begin
      spill_beat   <= rot_beat;
      spill_raw_re <= rot_raw_re;
      spill_raw_im <= rot_raw_im;
    end
  end

  // routing by destination
  assign fft_valid   = out_valid && (out_beat.dest == DEST_FFT);
  assign xcorr_valid = out_valid && (out_beat.dest == DEST_XCORR);
  assign fft         = out_beat;
  assign xcorr       = out_beat;

  // clip test of the raw sample, which the rotated parts no longer show
  // The level is taken a clock late, because a path from the clip_level port to fft_clip
  // would cross the unit with no register.
  logic        [    7:0] clip_level_q;
  logic signed [  InW-1:0] raw_re;
  logic signed [  InW-1:0] raw_im;
  logic signed [ClipW-1:0] clip_high;
  logic signed [ClipW-1:0] clip_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_level_q <= '0;
    end else begin
      clip_level_q <= clip_level;
    end
  end

  assign raw_re = spill_valid ? spill_raw_re : rot_raw_re;
  assign raw_im = spill_valid ? spill_raw_im : rot_raw_im;
  assign clip_high = ClipW'({clip_level_q, (InW - 8)'(0)});
  assign clip_low = -clip_high;
  assign fft_clip = fft_valid && (clip_level_q != '0) &&
      (ClipW'(raw_re) >= clip_high || ClipW'(raw_re) <= clip_low ||
       ClipW'(raw_im) >= clip_high || ClipW'(raw_im) <= clip_low);

`ifndef SYNTHESIS
  a_fft_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fft_valid && !fft_ready && !clear |=> fft_valid && $stable(
      fft
  ));
  a_xcorr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      xcorr_valid && !xcorr_ready && !clear |=> xcorr_valid && $stable(
      xcorr
  ));
  a_clip_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fft_valid && !fft_ready |=> $changed(
      clip_level_q
  ) || $stable(
      fft_clip
  ));
  a_one_dest :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_valid && xcorr_valid));
`endif

endmodule
