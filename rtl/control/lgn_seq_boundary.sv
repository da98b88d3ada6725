module lgn_seq_boundary
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned PERIOD_W = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic        [ LOG2N_W-1:0] active_log2n,
    input  logic        [  SIDX_W-1:0] last_sidx,
    input  logic                       any_sample,
    input  logic        [  SIDX_W-1:0] det_position,
    input  logic                       in_data,
    input  logic        [  SIDX_W-1:0] sig_end,
    input  logic                       holdover,
    input  logic                       released,
    input  logic                       last_bad,
    input  logic                       quiet_valid,
    input  logic        [  SIDX_W-1:0] quiet_until,
    input  logic                       len_valid,
    input  logic        [  SIDX_W-1:0] stop_next,
    input  logic        [   SYM_W-1:0] num_data,
    input  logic        [PERIOD_W-1:0] period,
    input  logic        [  SIDX_W-1:0] guard,
    input  logic        [  SIDX_W-1:0] backoff,
    input  logic                       moved,
    input  logic signed [ SHIFT_W-1:0] moved_step,
    input  logic                       frame_end,
    input  logic        [  SLOT_W-1:0] end_slot,
    input  logic                       report_valid,
    input  logic        [  SLOT_W-1:0] report_slot,
    input  logic                       xc_wait,
    input  logic                       xc_hold,
    input  logic                       xc_valid,
    input  logic                       xc_ok,
    input  logic        [  SIDX_W-1:0] xc_position,
    input  logic        [  SIDX_W-1:0] coarse,
    input  logic                       xc_known,
    input  logic                       xc_whole,
    input  logic        [HALVES_W-1:0] xc_level,
    output logic                       det_stale,
    output logic                       stop_idle,
    output logic        [  SIDX_W-1:0] frame_stop,
    output logic                       stop_update,
    output logic                       frame_early,
    output logic                       frame_intrude,
    output logic                       frame_moved,
    output logic                       det_before_end,
    output logic                       xc_judge,
    output logic                       frame_slipped,
    output logic                       frame_refused,
    output logic        [  SIDX_W-1:0] acq_start,
    output logic        [  SIDX_W-1:0] acq_end,
    output logic        [  SIDX_W-1:0] acq_late
);

  localparam int unsigned DEPTH = sample_depth(CFG);
  localparam int unsigned STOP_W = PERIOD_W + SYM_W;
  localparam int unsigned STOP_STAGES = 2;

  // samples kept clear of the write pointer when a job is issued
  localparam int unsigned OVERRUN_MARGIN = 64;

  // refinement error and window-move lag allowed before a candidate counts as early
  localparam int unsigned SLIP_MARGIN = 16;

  // change of the first path between frames allowed before a candidate counts as moved
  localparam int unsigned PATH_MARGIN = 64;

  // an early candidate's halves may be this much worse than the last frame's, 0.25 in log2
  localparam int unsigned EARLY_MARGIN = 4;

  // samples by which the input level can show a drop after the signal has returned
  localparam int unsigned LEVEL_LAG = 64;

  logic [     SIDX_W-1:0] old_offset;
  logic [     SIDX_W-1:0] stale_margin;
  logic                   early_rule;
  logic [     SIDX_W-1:0] lapse_limit;
  logic                   limits_valid;
  logic                   lapsed;
  logic [     SIDX_W-1:0] intrude_limit;
  logic [     SIDX_W-1:0] moved_limit;
  logic [     SIDX_W-1:0] stop_backoff;
  logic                   det_too_old;
  logic                   hold_rule;
  logic [STOP_STAGES-1:0] stop_stage;
  logic [     SIDX_W-1:0] stop_base;
  logic [      SYM_W-1:0] stop_count;
  logic [     STOP_W-1:0] stop_product;
  logic                   stop_rule;
  logic                   stop_known;
  logic [     SIDX_W-1:0] slip_limit;
  logic [     SLOT_W-1:0] mark_slot;
  logic                   mark_hit;
  logic                   mark_wait;
  logic                   after_header;
  logic                   held_known;
  logic                   held_whole;
  logic                   judged_known;
  logic                   judged_whole;
  logic [   HALVES_W-1:0] held_level;
  logic [   HALVES_W-1:0] judged_level;
  logic [   HALVES_W-1:0] taken_level;
  logic                   taken_known;
  logic [   HALVES_W-1:0] stop_level;
  logic                   stop_level_known;
  logic                   early_whole;
  logic [     SIDX_W-1:0] seed_offset;
  logic [     SIDX_W-1:0] seed_first;

  // detection limits at the search size
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_offset   <= '0;
      stale_margin <= '0;
    end else begin
      old_offset   <= SIDX_W'(DEPTH - OVERRUN_MARGIN) - (SIDX_W'(1) << active_log2n);
      stale_margin <= (SIDX_W'(1) << active_log2n) >> 3;
    end
  end

  // detections no longer buffered, or before the end of the last frame received locked
  assign det_too_old = any_sample && after_or_at(last_sidx, det_position + old_offset);

  // The boundary rule holds during a locked frame and after one whose latest mark is good, and
  // the holdover rule while a frame runs in holdover. In
  // holdover a detection is taken only while the frame's latest mark is bad, because detections
  // on data symbols would otherwise end frames that are about to relock.
  assign after_header = stop_rule && !holdover && !(last_bad && !in_data);
  assign early_rule = stop_rule && !holdover;
  assign hold_rule = holdover && in_data;

  assign det_stale = det_too_old || (after_header && !after_or_at(
      det_position + stale_margin, frame_stop
  )) || (hold_rule && !after_or_at(
      det_position, sig_end
  )) || (hold_rule && quiet_valid && !after_or_at(
      det_position, quiet_until
  )) || (hold_rule && !last_bad);

  // end of the frame by its count, one product stage behind the header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_stage   <= '0;
      stop_backoff <= '0;
      stop_base    <= '0;
      stop_count   <= '0;
      stop_product <= '0;
      frame_stop   <= '0;
      stop_rule    <= 1'b0;
      stop_known   <= 1'b0;
    end else if (clear) begin
      stop_stage <= '0;
      stop_rule  <= 1'b0;
      stop_known <= 1'b0;
    end else begin
      stop_stage <= {stop_stage[0], len_valid};
      if (len_valid) begin
        stop_backoff <= backoff;
        stop_base <= stop_next;
        stop_count <= num_data;
      end
      if (stop_stage[0]) begin
        stop_product <= STOP_W'(period) * STOP_W'(stop_count);
      end

      if (stop_stage[1]) begin
        frame_stop <= stop_base + SIDX_W'(stop_product);
      end else if (moved) begin
        frame_stop <= frame_stop + SIDX_W'(moved_step);
      end

      if (stop_stage[1]) begin
        stop_known <= 1'b1;
      end

      if (released || lapsed) begin
        stop_known <= 1'b0;
      end

      // detections after a frame that ended in holdover or a transmission are all judged
      if (holdover || released || lapsed) begin
        stop_rule <= 1'b0;
      end else if (stop_stage[1] || (stop_known && in_data)) begin
        stop_rule <= 1'b1;
      end
    end
  end

  assign stop_idle   = (stop_stage == '0);
  assign stop_update = stop_stage[1];

  // A following preamble's useful part cannot start before the last frame's end by its count
  // unless samples were lost, and its guard must not reach into the last symbol's window. The
  // limits are registered from the timeline to keep each compare to one subtraction, and they
  // are not used in the clock in which the end is first known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_limit    <= '0;
      intrude_limit <= '0;
      moved_limit   <= '0;
      lapse_limit   <= '0;
      limits_valid  <= 1'b0;
    end else begin
      slip_limit    <= frame_stop - SIDX_W'(SLIP_MARGIN);
      intrude_limit <= frame_stop - stop_backoff + guard - SIDX_W'(SLIP_MARGIN);
      moved_limit   <= frame_stop + guard - SIDX_W'(PATH_MARGIN);
      lapse_limit   <= frame_stop + SIDX_W'(DEPTH);
      limits_valid  <= !stop_stage[1];
    end
  end

  assign frame_early = stop_known && !after_or_at(xc_position, slip_limit);
  assign frame_intrude = stop_known && !after_or_at(xc_position, intrude_limit);
  assign frame_moved = stop_known && !after_or_at(xc_position, moved_limit);
  assign det_before_end = stop_known && !after_or_at(det_position, frame_stop);

  // No buffered detection can lie before the end once the write index is a buffer depth past
  // it, and a record kept longer would wrap the modular compare.
  assign lapsed = stop_known && limits_valid && any_sample && after_or_at(last_sidx, lapse_limit);

  // The last data job's mark reaches the supervisor's latest mark two clocks after its report,
  // and the wait ends in the same clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_slot <= '0;
      mark_hit  <= 1'b0;
      mark_wait <= 1'b0;
    end else if (clear) begin
      mark_hit  <= 1'b0;
      mark_wait <= 1'b0;
    end else begin
      mark_hit <= report_valid && (report_slot == mark_slot) && mark_wait;
      if (frame_end) begin
        mark_slot <= end_slot;
        mark_wait <= 1'b1;
      end else if (mark_hit) begin
        mark_wait <= 1'b0;
      end
    end
  end

  // a passed candidate is judged at once unless it is early and the last mark is still due
  assign xc_judge = (xc_wait && xc_valid && xc_ok && !(frame_early && mark_wait)) ||
      (xc_hold && !mark_wait);

  // halves of a held candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_known <= 1'b0;
      held_whole <= 1'b0;
      held_level <= '0;
    end else if (xc_wait && xc_valid) begin
      held_known <= xc_known;
      held_whole <= xc_whole;
      held_level <= xc_level;
    end
  end

  assign judged_level = xc_hold ? held_level : xc_level;

  // The halves of the frame that records E are the measure of a whole preamble for the next
  // one. An early candidate's run can be cut as a whole, when the slip took the start of its
  // useful part, so only this stricter test lets it be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_level      <= '0;
      taken_known      <= 1'b0;
      stop_level       <= '0;
      stop_level_known <= 1'b0;
    end else if (clear) begin
      taken_known      <= 1'b0;
      stop_level_known <= 1'b0;
    end else begin
      if (xc_judge) begin
        taken_level <= judged_level;
        taken_known <= judged_known;
      end
      if (len_valid) begin
        stop_level       <= taken_level;
        stop_level_known <= taken_known;
      end
    end
  end

  assign early_whole = judged_whole && stop_level_known &&
      ((HALVES_W + 1)'(judged_level) <= (HALVES_W + 1)'(stop_level) + (HALVES_W + 1)'(EARLY_MARGIN));

  assign judged_known = xc_hold ? held_known : xc_known;
  assign judged_whole = xc_hold ? held_whole : xc_whole;

  // After a locked frame an early candidate is acquired only when its preamble arrived whole,
  // because the lost samples may include part of it.
  assign frame_slipped = xc_judge && early_rule && frame_early && !early_whole;

  // While the last frame's end is recorded, a preamble that a dropout or slip cut is refused.
  assign frame_refused = xc_judge && stop_known && judged_known && !judged_whole && !frame_slipped;

  // Samples of the window that seeds the estimate (the first preamble window when it started in
  // the cyclic prefix, else the seed window) through the end of the signaling window.
  assign seed_offset = xc_position - coarse;
  assign seed_first = (!seed_offset[SIDX_W-1] && (seed_offset <= guard)) ? coarse :
      xc_position - backoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_start <= '0;
      acq_end   <= '0;
      acq_late  <= '0;
    end else if (xc_judge) begin
      acq_start <= seed_first;
      acq_end   <= xc_position + SIDX_W'({period, 1'b0}) - guard - backoff;
      acq_late  <= seed_first + SIDX_W'(LEVEL_LAG);
    end
  end

`ifndef SYNTHESIS
  a_slipped_judged :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      frame_slipped |-> xc_judge && frame_early);

  a_refused_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(frame_refused && frame_slipped));

  a_whole_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      xc_judge && judged_whole |-> judged_known);

  a_lapse_clears :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      lapsed && !stop_stage[1] |=> !stop_known);

  a_stop_one_header :
  assert property (@(posedge clk) disable iff (!rst_n || clear) len_valid |-> stop_idle);
`endif

endmodule
