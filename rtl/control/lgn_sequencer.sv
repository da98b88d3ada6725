module lgn_sequencer
  import lgn_pkg::*;
  import lgn_seq_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type rx_cfg_t = lgn_pkg::rx_cfg_t,
    parameter type detect_t = lgn_pkg::detect_t,
    parameter type xcorr_req_t = lgn_pkg::xcorr_req_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t,
    parameter type slot_desc_t = lgn_pkg::slot_desc_t,
    parameter type pass_req_t = lgn_pkg::pass_req_t,
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t,
    parameter int unsigned PERIOD_W = 12
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear_req,
    output logic                                       clear,
    output logic                                       clear_next,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  rx_cfg_t                                    cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                       cfg_error,
    input  logic                                       pair_valid,
    input  logic        [      SIDX_W-1:0]             pair_sidx,
    output logic        [     LOG2N_W-1:0]             search_log2n,
    output guard_e                                     search_guard,
    output logic                                       det_run,
    input  logic                                       det_valid,
    output logic                                       det_ready,
    input  detect_t                                    det,
    output logic                                       cfo_set_valid,
    output detect_t                                    cfo_set,
    output logic                                       search_req_valid,
    input  logic                                       search_req_ready,
    output logic        [      SLOT_W-1:0]             search_slot,
    output frame_ctx_t                                 search_ctx,
    input  logic                                       search_done_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  int_cfo_t                                   search_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                       xcorr_req_valid,
    input  logic                                       xcorr_req_ready,
    output xcorr_req_t                                 xcorr_req,
    input  logic                                       xcorr_rsp_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  xcorr_rsp_t                                 xcorr_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                       track_enable,
    output logic                                       job_valid,
    input  logic                                       job_ready,
    output fft_job_t                                   job,
    input  logic                                       fft_done_valid,
    input  logic                                       report_valid,
    input  logic        [      SLOT_W-1:0]             report_slot,
    input  logic                                       report_bad,
    input  logic        [     ANGLE_W-1:0]             report_slope,
    input  logic        [      NVAR_W-1:0]             report_snr,
    input  logic        [     MAX_ANT-1:0][NVAR_W-1:0] report_noise_var,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  fft_done_t                                  fft_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       overrun,
    output logic                                       desc_wr_valid,
    output logic        [      SLOT_W-1:0]             desc_wr_slot,
    output slot_desc_t                                 desc_wr,
    // the symbol buffer's descriptors, which only the check of the copy below reads
    // verilator lint_off UNUSEDSIGNAL
    input  slot_desc_t  [   NUM_SLOTS-1:0]             desc,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [   NUM_SLOTS-1:0]             slot_busy,
    output logic                                       fft_hold,
    output logic                                       pass_valid,
    input  logic                                       pass_ready,
    output pass_req_t                                  pass,
    input  logic                                       pass_done,
    input  logic                                       sym_out,
    output logic                                       hdr_start,
    output frame_ctx_t                                 hdr_ctx,
    input  logic                                       hdr_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_result_t                                hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       holdover,
    input  logic                                       released,
    input  logic                                       tail_wait,
    input  logic                                       tail_erase,
    input  logic                                       last_bad,
    input  logic                                       quiet_valid,
    input  logic        [      SIDX_W-1:0]             quiet_until,
    input  logic                                       move_valid,
    input  logic                                       move_late,
    input  logic                                       skew_error,
    output logic                                       agc_freeze,
    output logic                                       agc_step_enable,
    output logic        [     LOG2N_W-1:0]             out_log2n,
    output logic                                       close_req,
    output end_status_e                                close_status,
    input  logic                                       close_done,
    input  logic                                       frame_open,
    output logic                                       frame_start_q,
    output logic                                       frame_early_q,
    output logic                                       frame_intrude_q,
    output logic                                       frame_moved_q,
    output logic                                       candidate_taken,
    output logic                                       candidate_before_end,
    output logic                                       frame_slipped_q,
    output logic                                       frame_refused_q,
    output logic                                       window_refused_q,
    output logic        [      SIDX_W-1:0]             acq_start,
    output logic        [      SIDX_W-1:0]             acq_end,
    output logic        [      SIDX_W-1:0]             acq_late,
    input  logic                                       acq_spoilt,
    output logic                                       range_spoilt,
    output logic        [      SIDX_W-1:0]             frame_end_sidx,
    output logic                                       frame_end_update,
    output logic        [    PERIOD_W-1:0]             frame_period,
    output logic        [    PERIOD_W-1:0]             search_period,
    output logic                                       frame_end_q,
    output logic                                       frame_lost,
    output logic        [       SYM_W-1:0]             timeline_sym,
    output logic                                       false_alarm_q,
    output logic                                       cut,
    output logic                                       frame_cut_valid,
    output logic                                       frame_cut_bank,
    output logic        [       SYM_W-1:0]             frame_cut_sym,
    output logic        [NUM_COUNTERS-1:0]             counter_inc
);

  localparam int unsigned LEN_W = $clog2(CFG.n_max) + 2;
  localparam logic [MAX_ANT-1:0] AntMask = MAX_ANT'((1 << CFG.num_ant) - 1);

  acq_state_e                     state;
  acq_state_e                     state_q;

  // configuration in use
  logic        [     LOG2N_W-1:0] active_log2n;
  logic                           acquiring;

  // frame being acquired or received
  frame_ctx_t                     ctx;
  logic                           parity;
  logic        [      SIDX_W-1:0] coarse;
  logic        [      SIDX_W-1:0] sym_start;
  logic        [      SIDX_W-1:0] sig_end;
  logic        [       SYM_W-1:0] sym;
  logic signed [     SHIFT_W-1:0] shift;
  logic        [      SLOT_W-1:0] pre_slot;
  logic                           seed_half;
  logic        [      SLOT_W-1:0] job_slot;
  detect_t                        cand;
  logic        [      SIDX_W-1:0] xc_position;
  logic                           xc_judge;
  logic                           det_before_end;
  logic                           det_stale;
  logic                           judge_reject;
  logic                           hdr_refused;
  logic                           hdr_refuse;
  logic                           seed_done;
  logic                           sig_done;
  logic        [     MAX_ANT-1:0] seed_over;
  logic        [     MAX_ANT-1:0] sig_over;
  logic        [     MAX_ANT-1:0] ant_off;
  logic        [      SIDX_W-1:0] frame_stop;
  logic                           stop_idle;

  // lengths of the frame in flight, set when its candidate is taken
  logic        [       LEN_W-1:0] n_len;
  logic        [       LEN_W-1:0] g_len;
  logic        [       LEN_W-1:0] backoff;
  logic        [    PERIOD_W-1:0] period;
  logic        [       LEN_W-1:0] data_after;
  frame_ctx_t                     next_ctx;
  logic        [       LEN_W-1:0] take_n;
  logic        [       LEN_W-1:0] take_g;
  logic        [       LEN_W-1:0] take_backoff;
  logic        [       LEN_W-1:0] take_period;
  logic        [      SIDX_W-1:0] data_lost_after;

  // window of the next job
  logic        [      SIDX_W-1:0] last_sidx;
  logic                           any_sample;
  logic        [      SIDX_W-1:0] win_start;
  logic        [      SIDX_W-1:0] sig_next;
  logic        [      SIDX_W-1:0] stop_next;
  logic                           job_samples_in;
  logic                           job_samples_lost;
  logic                           window_early;
  logic                           first_live;
  logic        [      SIDX_W-1:0] first_sidx;
  logic                           window_refused;
  logic                           moved;
  logic signed [     SHIFT_W-1:0] moved_step;
  logic                           move_apply;

  // slots
  logic        [   NUM_SLOTS-1:0] busy;
  logic                           slot_free_any;
  logic        [      SLOT_W-1:0] slot_pick;
  logic                           alloc;
  logic                           job_early;
  logic                           claim_valid;
  logic                           claim_take;
  logic                           slot_hold;
  logic        [      SLOT_W-1:0] slot_hold_slot;
  logic                           sched_run_valid;
  logic        [      SLOT_W-1:0] sched_run_slot;
  logic                           fft_idle;
  logic                           fft_quiet;
  logic                           acq_free;
  logic                           sched_free;
  logic        [      SLOT_W-1:0] sched_free_slot;
  logic        [             1:0] parity_busy;

  // holdover ending
  logic                           in_data;
  logic                           hold_take;
  logic                           ending;
  logic        [      SIDX_W-1:0] end_limit;
  logic                           end_cut;

  // scheduler hand-over
  logic                           push_ready;
  logic                           sched_drained;
  logic                           sched_close_req;
  end_status_e                    sched_close_status;
  logic                           sched_erased;
  logic                           sched_push;
  logic                           frame_new;
  logic                           len_valid;
  logic                           cut_valid;
  logic                           overrun_cut;
  logic                           overrun_seen;
  logic                           wait_cut;
  logic        [       SYM_W-1:0] cut_sym;
  end_status_e                    cut_status;

  // flush
  logic                           flush_run;
  logic                           flush_close;

  // agc
  logic                           acquire_steps;

  // supervisor strobes before their register
  logic                           frame_start;
  logic                           frame_early;
  logic                           frame_intrude;
  logic                           frame_moved;
  logic                           frame_slipped;
  logic                           frame_refused;
  logic                           frame_end;
  logic                           false_alarm;

  slot_desc_t  [   NUM_SLOTS-1:0] desc_copy;
  logic                           sched_hdr_start;
  frame_ctx_t                     sched_hdr_ctx;

  logic        [NUM_COUNTERS-1:0] cnt_inc;

  // configuration in use
  assign acquiring = (state != S_SEARCH) || det_valid;

  lgn_seq_config #(
      .CFG        (CFG),
      .rx_cfg_t   (rx_cfg_t),
      .frame_ctx_t(frame_ctx_t),
      .LEN_W      (LEN_W)
  ) u_config (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .acquiring    (acquiring),
      .parity       (parity),
      .cfg_error    (cfg_error),
      .active_log2n (active_log2n),
      .next_ctx     (next_ctx),
      .take_n       (take_n),
      .take_g       (take_g),
      .take_backoff (take_backoff),
      .search_period(take_period)
  );

  assign search_log2n = active_log2n;
  assign search_guard = next_ctx.guard;

  // The detector stops for a datapath reset. CONTROL.ENABLE is joined to this at the top level,
  // so that the register's value does not pass through the sequencer.
  assign det_run      = !cfg_error && flush_run;

  // window limits and moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_SEARCH;
    end else begin
      state_q <= state;
    end
  end

  lgn_seq_window #(
      .CFG  (CFG),
      .LEN_W(LEN_W)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .pair_valid     (pair_valid),
      .pair_sidx      (pair_sidx),
      .state_held     (state == state_q),
      .preamble       ((state == S_PRE_WAIT) || (state == S_PRE_JOB)),
      .in_data        (in_data),
      .data_wait      (state == S_DATA_WAIT),
      .coarse         (coarse),
      .sym_start      (sym_start),
      .n_len          (n_len),
      .g_len          (g_len),
      .backoff        (backoff),
      .data_after     (data_after),
      .data_lost_after(data_lost_after),
      .ending         (ending),
      .end_limit      (end_limit),
      .stop_idle      (stop_idle),
      .issue_ready    ((slot_free_any && push_ready) || job_early),
      .overrun_seen   (overrun_seen),
      .move_valid     (move_valid),
      .move_late      (move_late),
      .last_sidx      (last_sidx),
      .any_sample     (any_sample),
      .win_start      (win_start),
      .sig_next       (sig_next),
      .stop_next      (stop_next),
      .samples_in     (job_samples_in),
      .samples_lost   (job_samples_lost),
      .first_live     (first_live),
      .first_sidx     (first_sidx),
      .win_early      (window_early),
      .end_cut        (end_cut),
      .move_apply     (move_apply),
      .moved          (moved),
      .moved_step     (moved_step)
  );

  assign in_data = (state == S_DATA_WAIT) || (state == S_DATA_JOB);

  // frame end by count, detection rules and early candidates
  lgn_seq_boundary #(
      .CFG     (CFG),
      .PERIOD_W(PERIOD_W)
  ) u_boundary (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .active_log2n  (active_log2n),
      .last_sidx     (last_sidx),
      .any_sample    (any_sample),
      .det_position  (det.position),
      .in_data       (in_data),
      .sig_end       (sig_end),
      .holdover      (holdover),
      .released      (released),
      .last_bad      (last_bad),
      .quiet_valid   (quiet_valid),
      .quiet_until   (quiet_until),
      .len_valid     (len_valid),
      .stop_next     (stop_next),
      .num_data      (hdr.num_data),
      .period        (period),
      .guard         (SIDX_W'(g_len)),
      .backoff       (SIDX_W'(backoff)),
      .moved         (moved),
      .moved_step    (moved_step),
      .frame_end     (frame_end),
      .end_slot      (job_slot),
      .report_valid  (report_valid),
      .report_slot   (report_slot),
      .xc_wait       (state == S_XC_WAIT),
      .xc_hold       (state == S_XC_HOLD),
      .xc_valid      (xcorr_rsp_valid),
      .xc_ok         (xcorr_rsp.ok),
      .xc_position   (xc_position),
      .coarse        (coarse),
      .xc_known      (xcorr_rsp.halves_known),
      .xc_whole      (xcorr_rsp.halves_whole),
      .xc_level      (xcorr_rsp.halves_level),
      .det_stale     (det_stale),
      .stop_idle     (stop_idle),
      .frame_stop    (frame_stop),
      .stop_update   (frame_end_update),
      .frame_early   (frame_early),
      .frame_intrude (frame_intrude),
      .frame_moved   (frame_moved),
      .det_before_end(det_before_end),
      .xc_judge      (xc_judge),
      .frame_slipped (frame_slipped),
      .frame_refused (frame_refused),
      .acq_start     (acq_start),
      .acq_end       (acq_end),
      .acq_late      (acq_late)
  );

  // a judged candidate that is not taken, and a good header that an input power drop or the
  // seeding transform spoilt
  assign judge_reject = frame_slipped || frame_refused;
  assign hdr_refuse = acq_spoilt || range_spoilt;
  assign hdr_refused = (state == S_HDR_WAIT) && hdr_valid && (hdr.status == HDR_OK) && hdr_refuse;

  // A clip before the gain settles or across a level step leaves the estimate wrong while the data
  // marks stay good. An antenna whose seeding or signaling block is out of range is left out of
  // the frame, and the header is refused only when no antenna is left. Each later seeding
  // completion (seed job, then half seed job) replaces the one before.
  assign seed_done = (state == S_PRE_FFT || state == S_SEED_FFT) && fft_done_valid &&
      (fft_done.slot == pre_slot);
  assign sig_done = (state == S_HDR_WAIT) && fft_done_valid && (fft_done.slot == job_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_over <= '0;
      sig_over  <= '0;
    end else if (clear) begin
      seed_over <= '0;
      sig_over  <= '0;
    end else if (seed_done) begin
      seed_over <= fft_done.overrange;
      sig_over  <= '0;
    end else if (sig_done) begin
      sig_over <= fft_done.overrange;
    end
  end

  assign ant_off = (seed_over | sig_over) & AntMask;
  assign range_spoilt = ant_off == AntMask;

  // slot allocation
  assign alloc = job_valid && job_ready;

  // A data job other than the last may be issued while its slot holds the head symbol, once that
  // symbol's passes have started and the FFT has nothing else in flight.
  assign job_early = sched_run_valid && (sched_run_slot == slot_pick) && fft_idle &&
      (sym != ctx.num_data);

  // The preamble slot is released once its spectrum has been searched. A flush leaves it to the
  // clear, because the transform may still be writing it.
  assign acq_free = ((state == S_CFO_WAIT) && search_done_valid) ||
      ((state == S_SEED_FFT) && fft_done_valid && (fft_done.slot == pre_slot));

  lgn_seq_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .accept         (alloc),
      .accept_slot    (job_slot),
      .acq_free       (acq_free),
      .acq_free_slot  (pre_slot),
      .sched_free     (sched_free),
      .sched_free_slot(sched_free_slot),
      .fft_done_valid (fft_done_valid),
      .busy           (busy),
      .free_any       (slot_free_any),
      .pick           (slot_pick),
      .fft_idle       (fft_idle),
      .fft_quiet      (fft_quiet),
      .claim_valid    (claim_valid),
      .claim_take     (claim_take),
      .hold           (slot_hold),
      .hold_slot      (slot_hold_slot)
  );

  assign slot_busy = busy;

  // a detection in holdover ends the frame at the first symbol whose window ends after it
  assign hold_take = holdover && in_data && det_valid && !det_stale && !ending && flush_run;


  // acquisition and frame timeline
  lgn_seq_timeline #(
      .CFG         (CFG),
      .detect_t    (detect_t),
      .int_cfo_t   (int_cfo_t),
      .xcorr_rsp_t (xcorr_rsp_t),
      .fft_done_t  (fft_done_t),
      .hdr_result_t(hdr_result_t),
      .frame_ctx_t (frame_ctx_t),
      .PERIOD_W    (PERIOD_W),
      .LEN_W       (LEN_W)
  ) u_timeline (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .flush_run        (flush_run),
      .det_valid        (det_valid),
      .det              (det),
      .det_stale        (det_stale),
      .hold_take        (hold_take),
      .next_ctx         (next_ctx),
      .take_n           (take_n),
      .take_g           (take_g),
      .take_backoff     (take_backoff),
      .moved            (moved),
      .moved_step       (moved_step),
      .job_samples_in   (job_samples_in),
      .job_samples_lost (job_samples_lost),
      .window_early     (window_early),
      .first_live       (first_live),
      .first_sidx       (first_sidx),
      .sig_next         (sig_next),
      .slot_free_any    (slot_free_any),
      .slot_pick        (slot_pick),
      .fft_idle         (fft_idle),
      .parity_busy      (parity_busy),
      .push_ready       (push_ready),
      .job_early        (job_early),
      .job_ready        (job_ready),
      .fft_done_valid   (fft_done_valid),
      .fft_done         (fft_done),
      .search_req_ready (search_req_ready),
      .search_done_valid(search_done_valid),
      .search_done      (search_done),
      .xcorr_req_ready  (xcorr_req_ready),
      .xcorr_rsp_valid  (xcorr_rsp_valid),
      .xcorr_rsp        (xcorr_rsp),
      .xc_judge         (xc_judge),
      .frame_new        (frame_new),
      .frame_slipped    (judge_reject),
      .hdr_valid        (hdr_valid),
      .hdr_refuse       (hdr_refuse),
      .ant_off          (ant_off),
      .hdr              (hdr),
      .overrun_seen     (overrun_seen),
      .end_cut          (end_cut),
      .state            (state),
      .ctx              (ctx),
      .parity           (parity),
      .cand             (cand),
      .coarse           (coarse),
      .xc_position      (xc_position),
      .sym_start        (sym_start),
      .sig_end          (sig_end),
      .sym              (sym),
      .shift            (shift),
      .pre_slot         (pre_slot),
      .seed_half        (seed_half),
      .job_slot         (job_slot),
      .n_len            (n_len),
      .g_len            (g_len),
      .backoff          (backoff),
      .period           (period),
      .data_after       (data_after),
      .data_lost_after  (data_lost_after),
      .ending           (ending),
      .end_limit        (end_limit)
  );

  // overrun during the data symbols, acted on in the next wait and dropped with its frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_seen <= 1'b0;
    end else if (clear) begin
      overrun_seen <= 1'b0;
    end else if (state == S_TAKE || wait_cut) begin
      overrun_seen <= 1'b0;
    end else if (overrun && in_data) begin
      overrun_seen <= 1'b1;
    end
  end

  // detections are taken in order, stale ones dropped
  assign det_ready = det_valid && (det_stale || (state == S_SEARCH && flush_run) || hold_take);

  // No job is presented in the preamble and data waits, so the transforms in flight are counted
  // without the job handshake there, which keeps job_ready off the outputs.
  assign cfo_set_valid = (state == S_PRE_WAIT) && !job_samples_lost && job_samples_in &&
      slot_free_any && fft_quiet && !parity_busy[ctx.parity];

  // the anchor follows a coarse position raised to the first buffered pair
  always_comb begin
    cfo_set          = cand;
    cfo_set.position = coarse;
  end

  // fft jobs and their descriptors
  lgn_seq_jobs #(
      .fft_job_t  (fft_job_t),
      .slot_desc_t(slot_desc_t),
      .frame_ctx_t(frame_ctx_t)
  ) u_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .preamble_job ((state == S_PRE_JOB) || (state == S_SEED_JOB)),
      .seed_job     (state == S_SEED_JOB),
      .half_job     ((state == S_SEED_JOB) && seed_half),
      .signaling_job(state == S_SIG_JOB),
      .data_job     (state == S_DATA_JOB),
      .slot         (job_slot),
      .ctx          (ctx),
      .shift        (shift),
      .start        (win_start),
      .sym          (sym),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .claim_capture(alloc && busy[job_slot]),
      .claim_take   (claim_take),
      .desc_wr      (desc_wr)
  );

  assign desc_wr_valid = slot_hold;
  assign desc_wr_slot  = slot_hold_slot;

  // The scheduler reads a copy of the slot descriptors, updated in the same clocks as the symbol
  // buffer's, so that pass requests are formed from registers of this unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_copy <= '0;
    end else if (clear) begin
      desc_copy <= '0;
    end else begin
      if (slot_hold) begin
        desc_copy[slot_hold_slot] <= desc_wr;
      end
      if (fft_done_valid) begin
        desc_copy[fft_done.slot].exponent <= fft_done.exponent;
      end
      if (report_valid) begin
        desc_copy[report_slot].noise_var <= report_noise_var;
        desc_copy[report_slot].bad <= report_bad;
      end
    end
  end
  assign fft_hold         = claim_valid;

  // signaling and data symbols queue for passes
  assign sched_push       = slot_hold && (claim_take || (job.kind != SYM_PREAMBLE));

  // search and cross-correlation requests
  assign search_req_valid = (state == S_CFO_REQ);
  assign search_slot      = pre_slot;
  assign search_ctx       = ctx;

  always_comb begin
    xcorr_req             = '0;
    xcorr_req.position    = coarse;
    xcorr_req.ctx         = ctx;
    xcorr_req.halves_best = cand.halves_best;
    xcorr_req.first_live  = first_live;
    xcorr_req.first_sidx  = first_sidx;
  end

  assign xcorr_req_valid = (state == S_XC_REQ);

  // frame bookkeeping toward the scheduler
  assign frame_new = xc_judge && !judge_reject;
  assign len_valid = (state == S_HDR_WAIT) && hdr_valid && (hdr.status == HDR_OK) && !hdr_refuse;
  assign overrun_cut = (state == S_DATA_WAIT) && (overrun_seen || job_samples_lost);
  assign wait_cut = (state == S_DATA_WAIT) && (overrun_seen || job_samples_lost || end_cut);
  assign cut_valid = overrun_cut || ((state == S_DATA_WAIT) && end_cut);

  // A lost window or a holdover ending found while the last job's FFT is still running also
  // cuts that job, whose samples are older and may not all have been read (an early job waits
  // with its antenna-1 block, and after a holdover ending its overrun cuts nothing).
  assign cut_sym = (overrun_seen || ((job_samples_lost || end_cut) && !fft_quiet)) ?
      sym - 1'b1 : sym;
  assign cut_status = overrun_cut ? END_CUT_OVERRUN : END_LOST_LOCK;

  assign track_enable = in_data;

  // agc frozen from detection to the end of the signaling symbol
  assign acquire_steps = state inside {S_TAKE, S_PRE_WAIT, S_PRE_JOB, S_PRE_FFT, S_CFO_REQ,
      S_CFO_WAIT, S_XC_REQ, S_XC_WAIT, S_XC_HOLD, S_SEED_WAIT, S_SEED_JOB, S_SEED_FFT, S_SIG_WAIT,
      S_SIG_JOB};

  lgn_seq_agc #(
      .PERIOD_W(PERIOD_W)
  ) u_agc (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .pair_valid     (pair_valid),
      .pair_sidx      (pair_sidx),
      .last_sidx      (last_sidx),
      .det_live       (det_valid && !det_stale),
      .searching      (state == S_SEARCH),
      .take           (state == S_TAKE),
      .acquire_steps  (acquire_steps),
      .hdr_wait       (state == S_HDR_WAIT),
      .len_valid      (len_valid),
      .sig_end        (sig_end),
      .period         (period),
      .num_data       (ctx.num_data),
      .agc_freeze     (agc_freeze),
      .agc_step_enable(agc_step_enable)
  );

  // pass scheduling

  lgn_pass_scheduler #(
      .slot_desc_t(slot_desc_t),
      .pass_req_t (pass_req_t),
      .frame_ctx_t(frame_ctx_t)
  ) u_pass_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .iterations      (cfg.iterations),
      .time_interp     (cfg.time_interp != TIME_INTERP_NONE),
      .push_valid      (sched_push),
      .push_ready      (push_ready),
      .push_slot       (slot_hold_slot),
      .frame_new       (frame_new),
      .frame_new_parity(ctx.parity),
      .frame_len_valid (len_valid),
      .frame_len_parity(ctx.parity),
      .frame_len       (hdr.num_data),
      .cut_valid       (cut_valid),
      .cut_parity      (ctx.parity),
      .cut_sym         (cut_sym),
      .cut_status      (cut_status),
      .fft_done_valid  (fft_done_valid),
      .fft_done_slot   (fft_done.slot),
      .report_valid    (report_valid),
      .report_slot     (report_slot),
      .report_bad      (report_bad),
      .report_slope    (report_slope),
      .report_snr      (report_snr),
      .snr_low         (cfg.lock.snr_low),
      .phase_jump      (cfg.lock.phase_jump),
      .desc            (desc_copy),
      .hold            (!flush_run),
      .tail_wait       (tail_wait),
      .tail_erase      (tail_erase),
      .sym_out         (sym_out),
      .pass_valid      (pass_valid),
      .pass_ready      (pass_ready),
      .pass            (pass),
      .pass_done       (pass_done),
      .hdr_start       (sched_hdr_start),
      .hdr_ctx         (sched_hdr_ctx),
      .free_valid      (sched_free),
      .free_slot       (sched_free_slot),
      .close_req       (sched_close_req),
      .close_status    (sched_close_status),
      .close_done      (close_done),
      .out_log2n       (out_log2n),
      .erased          (sched_erased),
      .drained         (sched_drained),
      .parity_busy     (parity_busy),
      .run_valid       (sched_run_valid),
      .run_slot        (sched_run_slot)
  );

  // The header decoder is started from a register, a clock after the signaling pass is taken,
  // so that the pass pipeline's ready does not pass straight to it. Its first soft bit comes
  // clocks later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_start <= 1'b0;
      hdr_ctx   <= '0;
    end else begin
      hdr_start <= sched_hdr_start && !clear;
      if (sched_hdr_start) begin
        hdr_ctx <= sched_hdr_ctx;
      end
    end
  end

  // datapath reset and skew flush
  lgn_seq_flush u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_req    (clear_req),
      .skew_error   (skew_error),
      .sched_drained(sched_drained),
      .close_done   (close_done),
      .flush_run    (flush_run),
      .flush_close  (flush_close),
      .clear        (clear),
      .clear_next   (clear_next)
  );

  assign close_req = sched_close_req || flush_close;
  assign close_status = flush_close ? END_CUT_FLUSH : sched_close_status;

  // supervisor events
  assign frame_start = frame_new;
  assign frame_end_sidx = frame_stop;
  assign timeline_sym = sym;
  assign frame_period = period;
  assign search_period = PERIOD_W'(take_period);
  assign frame_end = (state == S_DATA_JOB) && job_ready && (sym == ctx.num_data);
  assign frame_lost = (state == S_DATA_WAIT) && end_cut && !overrun_cut;
  assign window_refused = (state == S_SEED_WAIT) && !job_samples_lost && window_early;
  assign false_alarm = (state == S_CFO_WAIT && search_done_valid && !search_done.ok) ||
                       (state == S_XC_WAIT && xcorr_rsp_valid && !xcorr_rsp.ok) || judge_reject ||
                       hdr_refused || window_refused;
  assign cut = overrun_cut;
  assign frame_cut_valid = cut_valid;
  assign frame_cut_bank = ctx.parity;
  assign frame_cut_sym = cut_sym;
  assign candidate_taken = (state == S_TAKE);

  // whether the candidate's coarse position lies before the last frame's end, sent with the take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_before_end <= 1'b0;
    end else if (det_valid && det_ready) begin
      candidate_before_end <= det_before_end;
    end
  end

  // Strobes for the supervisor are registered here rather than at its inputs, so that the
  // candidate judgment and the job handshake do not reach a port. Those of the clear clocks
  // are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q    <= 1'b0;
      frame_early_q    <= 1'b0;
      frame_intrude_q  <= 1'b0;
      frame_moved_q    <= 1'b0;
      frame_slipped_q  <= 1'b0;
      frame_refused_q  <= 1'b0;
      window_refused_q <= 1'b0;
      frame_end_q      <= 1'b0;
      false_alarm_q    <= 1'b0;
    end else begin
      frame_start_q    <= frame_start && !clear;
      frame_early_q    <= frame_early;
      frame_intrude_q  <= frame_intrude;
      frame_moved_q    <= frame_moved;
      frame_slipped_q  <= frame_slipped && !clear;
      frame_refused_q  <= frame_refused && !clear;
      window_refused_q <= window_refused && !clear;
      frame_end_q      <= frame_end && !clear;
      false_alarm_q    <= false_alarm && !clear;
    end
  end

  always_comb begin
    cnt_inc                  = '0;
    cnt_inc[CNT_DETECT]      = det_valid && det_ready;
    cnt_inc[CNT_FALSE_ALARM] = false_alarm;
    cnt_inc[CNT_OVERRUN]     = overrun_cut;
    cnt_inc[CNT_FRAME_CUT]   = close_req && frame_open;
    cnt_inc[CNT_ERASED]      = sched_erased;
  end

  // strobes of the clear clocks come from units being cleared and count nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_inc <= '0;
    end else if (clear) begin
      counter_inc <= '0;
    end else begin
      counter_inc <= cnt_inc;
    end
  end


`ifndef SYNTHESIS
  a_search_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      search_req_valid && !search_req_ready |=> search_req_valid);

  a_xcorr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      xcorr_req_valid && !xcorr_req_ready |=> xcorr_req_valid && $stable(
      xcorr_req
  ));

  a_slipped_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n || clear) judge_reject |-> !frame_new &&
      false_alarm);

  a_refused_no_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear) hdr_refused |-> !len_valid);

  a_range_spoilt_no_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      range_spoilt && hdr_valid |-> !len_valid);

  a_range_flag_source :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $changed(
      range_spoilt
  ) && !$past(
      clear
  ) |-> $past(
      seed_done || sig_done
  ));

  logic sig_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_seen <= 1'b0;
    end else if (state == S_SIG_JOB) begin
      sig_seen <= 1'b0;
    end else if (sig_done) begin
      sig_seen <= 1'b1;
    end
  end

  a_header_after_signaling :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (state == S_HDR_WAIT) && hdr_valid |-> sig_seen);

  a_job_window_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      job_valid |-> job.start == ((state == S_PRE_JOB) ? coarse : sym_start - SIDX_W'(backoff)));

  a_job_window_buffered :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      job_valid && first_live |-> after_or_at(
      job.start, first_sidx
  ));

  a_desc_copy :
  assert property (@(posedge clk) disable iff (!rst_n) desc_copy == desc);

  a_shift_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      move_apply |-> (shift != {1'b0, {(SHIFT_W - 1) {1'b1}}}) &&
                     (shift != {1'b1, {(SHIFT_W - 1) {1'b0}}}));
`endif

endmodule
