module lgn_sequencer
  import lgn_pkg::*;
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
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear_req,
    output logic                           clear,
    output logic                           clear_next,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  rx_cfg_t                        cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           cfg_error,
    input  logic                           pair_valid,
    input  logic        [      SIDX_W-1:0] pair_sidx,
    output logic        [     LOG2N_W-1:0] search_log2n,
    output logic                           det_enable,
    input  logic                           det_valid,
    output logic                           det_ready,
    input  detect_t                        det,
    output logic                           cfo_set_valid,
    output detect_t                        cfo_set,
    output logic                           search_req_valid,
    input  logic                           search_req_ready,
    output logic        [      SLOT_W-1:0] search_slot,
    output frame_ctx_t                     search_ctx,
    input  logic                           search_done_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  int_cfo_t                       search_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           xcorr_req_valid,
    input  logic                           xcorr_req_ready,
    output xcorr_req_t                     xcorr_req,
    input  logic                           xcorr_rsp_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  xcorr_rsp_t                     xcorr_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           track_enable,
    output logic                           job_valid,
    input  logic                           job_ready,
    output fft_job_t                       job,
    input  logic                           fft_done_valid,
    input  logic                           report_valid,
    input  logic        [      SLOT_W-1:0] report_slot,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  fft_done_t                      fft_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           overrun,
    output logic                           desc_wr_valid,
    output logic        [      SLOT_W-1:0] desc_wr_slot,
    output slot_desc_t                     desc_wr,
    input  slot_desc_t  [   NUM_SLOTS-1:0] desc,
    output logic        [   NUM_SLOTS-1:0] slot_busy,
    output logic                           pass_valid,
    input  logic                           pass_ready,
    output pass_req_t                      pass,
    input  logic                           pass_done,
    input  logic                           sym_out,
    output logic                           hdr_start,
    output frame_ctx_t                     hdr_ctx,
    input  logic                           hdr_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_result_t                    hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           holdover,
    input  logic                           released,
    input  logic                           last_bad,
    input  logic                           quiet_valid,
    input  logic        [      SIDX_W-1:0] quiet_until,
    input  logic                           move_valid,
    input  logic                           move_late,
    input  logic                           skew_error,
    output logic                           agc_freeze,
    output logic                           agc_step_enable,
    output logic        [     LOG2N_W-1:0] out_log2n,
    output logic                           close_req,
    output end_status_e                    close_status,
    input  logic                           close_done,
    input  logic                           frame_open,
    output logic                           frame_start,
    output logic        [      SIDX_W-1:0] frame_position,
    output logic                           frame_early,
    output logic                           frame_slipped,
    output logic        [      SIDX_W-1:0] frame_end_sidx,
    output logic        [    PERIOD_W-1:0] frame_period,
    output logic                           frame_end,
    output logic                           frame_lost,
    output logic        [       SYM_W-1:0] timeline_sym,
    output logic                           false_alarm,
    output logic                           cut,
    output logic        [NUM_COUNTERS-1:0] counter_inc
);

  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned DEPTH = sample_depth(CFG);
  localparam int unsigned MIN_LOG2N = (CFG.n_max < 256) ? 5 : 8;
  localparam int unsigned CLEAR_CYCLES = 2;
  localparam int unsigned LEN_W = LOG2_NMAX + 2;
  localparam int unsigned STOP_W = PERIOD_W + SYM_W;

  // samples kept clear of the write pointer when a job is issued
  localparam int unsigned OVERRUN_MARGIN = 64;

  // refinement error and window-move lag allowed before a candidate counts as early
  localparam int unsigned SLIP_MARGIN = 16;

  typedef enum logic [3:0] {
    S_SEARCH,
    S_TAKE,
    S_PRE_WAIT,
    S_PRE_JOB,
    S_PRE_FFT,
    S_CFO_REQ,
    S_CFO_WAIT,
    S_XC_REQ,
    S_XC_WAIT,
    S_XC_HOLD,
    S_SIG_WAIT,
    S_SIG_JOB,
    S_HDR_WAIT,
    S_DATA_WAIT,
    S_DATA_JOB,
    S_REJECT
  } acq_state_e;

  typedef enum logic [2:0] {
    F_RUN,
    F_DRAIN,
    F_CLOSE,
    F_CLOSE_WAIT,
    F_CLEAR
  } flush_state_e;

  acq_state_e                      state;
  acq_state_e                      state_q;
  flush_state_e                    flush_state;

  // configuration in use
  logic         [     LOG2N_W-1:0] active_log2n;
  guard_e                          active_guard;
  logic                            cfg_valid;
  logic                            acquiring;

  // frame being acquired or received
  frame_ctx_t                      ctx;
  logic                            parity;
  logic         [      SIDX_W-1:0] coarse;
  logic         [      SIDX_W-1:0] sym_start;
  logic         [      SIDX_W-1:0] sig_end;
  logic         [       SYM_W-1:0] sym;
  logic signed  [     SHIFT_W-1:0] shift;
  logic         [      SIDX_W-1:0] step_point;
  logic         [       SYM_W-1:0] step_sym;
  logic         [      SLOT_W-1:0] pre_slot;
  logic         [      SLOT_W-1:0] job_slot;
  detect_t                         cand;
  logic         [             2:0] fft_pending;
  logic                            fft_idle;
  logic         [             1:0] parity_busy;

  // lengths of the frame in flight, set when its candidate is taken
  logic         [       LEN_W-1:0] n_len;
  logic         [       LEN_W-1:0] g_len;
  logic         [       LEN_W-1:0] backoff;
  logic         [    PERIOD_W-1:0] period;
  logic         [       LEN_W-1:0] data_after;
  frame_ctx_t                      next_ctx;
  logic         [       LEN_W-1:0] take_n;
  logic         [       LEN_W-1:0] take_g;
  logic         [       LEN_W-1:0] take_backoff;
  logic         [      SIDX_W-1:0] data_lost_after;

  // end of the frame by its count, one product stage behind the header
  logic         [             1:0] stop_stage;
  logic         [      SIDX_W-1:0] stop_base;
  logic         [       SYM_W-1:0] stop_count;
  logic         [      STOP_W-1:0] stop_product;
  logic         [      SIDX_W-1:0] frame_stop;
  logic                            stop_rule;
  logic                            stop_known;
  logic                            after_header;
  logic                            hold_rule;
  logic         [      SIDX_W-1:0] slip_limit;
  logic         [      SIDX_W-1:0] held_position;
  logic         [      SIDX_W-1:0] xc_position;
  logic                            xc_judge;
  logic         [      SLOT_W-1:0] mark_slot;
  logic                            mark_hit;
  logic                            mark_wait;

  // window of the next job, registered from the timeline
  logic         [      SIDX_W-1:0] win_start;
  logic         [      SIDX_W-1:0] in_limit;
  logic         [      SIDX_W-1:0] lost_limit;
  logic         [      SIDX_W-1:0] sig_next;
  logic         [      SIDX_W-1:0] stop_next;
  logic                            moved_q;
  logic                            moved_q2;
  logic signed  [     SHIFT_W-1:0] move_step_q;
  logic                            fresh;

  // slots
  logic         [   NUM_SLOTS-1:0] busy;
  logic                            slot_free_any;
  logic         [      SLOT_W-1:0] slot_pick;
  logic                            alloc;
  logic                            acq_free;
  logic         [      SLOT_W-1:0] acq_free_slot;
  logic                            sched_free;
  logic         [      SLOT_W-1:0] sched_free_slot;

  // samples
  logic         [      SIDX_W-1:0] last_sidx;
  logic                            any_sample;
  logic                            job_samples_in;
  logic                            job_samples_lost;
  logic         [      SIDX_W-1:0] old_offset;
  logic         [      SIDX_W-1:0] stale_margin;
  logic                            det_stale;
  logic                            det_too_old;

  // holdover ending and window moves
  logic                            in_data;
  logic                            hold_take;
  logic                            ending;
  logic         [      SIDX_W-1:0] end_limit;
  logic                            end_cut;
  logic                            move_pending;
  logic                            move_dir;
  logic                            move_apply;
  logic signed  [     SHIFT_W-1:0] move_step;

  // scheduler hand-over
  logic                            push_ready;
  logic                            sched_drained;
  logic                            sched_close_req;
  end_status_e                     sched_close_status;
  logic                            sched_erased;
  logic                            hold_passes;
  logic                            sched_push;
  logic                            frame_new;
  logic                            len_valid;
  logic                            cut_valid;
  logic                            overrun_cut;
  logic                            overrun_seen;
  logic                            wait_cut;
  logic         [       SYM_W-1:0] cut_sym;
  end_status_e                     cut_status;

  logic         [NUM_COUNTERS-1:0] cnt_inc;

  // flush
  logic         [             1:0] clear_count;
  logic                            flush_close;

  function automatic logic after_or_at(logic [SIDX_W-1:0] a, logic [SIDX_W-1:0] b);
    logic [SIDX_W-1:0] diff;
    diff = a - b;
    return !diff[SIDX_W-1];
  endfunction

  // configuration check, and its use while searching
  always_comb begin
    cfg_valid = (cfg.guard != GUARD_RSVD) &&
        (cfg.log2n >= LOG2N_W'(MIN_LOG2N)) && (cfg.log2n <= LOG2N_W'(LOG2_NMAX));
  end

  assign acquiring = (state != S_SEARCH) || det_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_log2n <= LOG2N_W'(MIN_LOG2N);
      active_guard <= GUARD_1_16;
      cfg_error    <= 1'b0;
    end else begin
      // a valid write while idle applies at once, so a changed link is found again
      if (!acquiring) begin
        cfg_error <= !cfg_valid;
        if (cfg_valid) begin
          active_log2n <= cfg.log2n;
          active_guard <= cfg.guard;
        end
      end
    end
  end

  assign search_log2n = active_log2n;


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

  // the detector stops for a datapath reset
  assign det_enable = cfg.enable && !cfg_error && (flush_state == F_RUN);

  // newest sample written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sidx  <= '0;
      any_sample <= 1'b0;
    end else if (pair_valid) begin
      last_sidx  <= pair_sidx;
      any_sample <= 1'b1;
    end
  end

  // The window limits are one clock behind the timeline, so a wait state decides only in its
  // second clock and after a window move.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_start  <= '0;
      in_limit   <= '0;
      lost_limit <= '0;
      sig_next   <= '0;
      stop_next  <= '0;
      state_q    <= S_SEARCH;
    end else begin
      state_q   <= state;
      sig_next  <= sym_start + SIDX_W'(n_len);
      stop_next <= sym_start - SIDX_W'(g_len);
      case (state)
        S_PRE_WAIT, S_PRE_JOB: begin
          win_start  <= coarse;
          in_limit   <= coarse + SIDX_W'(n_len) + SIDX_W'(1);
          lost_limit <= coarse + SIDX_W'(DEPTH - OVERRUN_MARGIN);
        end
        default: begin
          win_start  <= sym_start - SIDX_W'(backoff);
          in_limit   <= sym_start + SIDX_W'(data_after);
          lost_limit <= sym_start + data_lost_after;
        end
      endcase
    end
  end

  assign fresh = (state == state_q) && !moved_q && !moved_q2;

  // the pair after a block's last sample must have arrived
  assign job_samples_in = fresh && any_sample && after_or_at(last_sidx, in_limit);
  assign job_samples_lost = fresh && any_sample && after_or_at(last_sidx, lost_limit);

  // detections no longer buffered, or before the end of the last frame received locked
  assign det_too_old = any_sample && after_or_at(last_sidx, det.position + old_offset);
  assign in_data = (state == S_DATA_WAIT) || (state == S_DATA_JOB);

  // The boundary rule holds during a locked frame and after one whose latest mark is good, and
  // the holdover rule while a frame runs in holdover. In
  // holdover a detection is taken only while the frame's latest mark is bad, because detections
  // on data symbols would otherwise end frames that are about to relock.
  assign after_header = stop_rule && !holdover && !(last_bad && !in_data);
  assign hold_rule = holdover && in_data;

  assign det_stale = det_too_old || (after_header && !after_or_at(
      det.position + stale_margin, frame_stop
  )) || (hold_rule && !after_or_at(
      det.position, sig_end
  )) || (hold_rule && quiet_valid && !after_or_at(
      det.position, quiet_until
  )) || (hold_rule && !last_bad);

  // slot allocation, lowest free first
  always_comb begin
    slot_free_any = 1'b0;
    slot_pick     = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!busy[s]) begin
        slot_free_any = 1'b1;
        slot_pick     = SLOT_W'(s);
      end
    end
  end

  assign slot_busy = busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else if (clear) begin
      busy <= '0;
    end else begin
      if (alloc) begin
        busy[job_slot] <= 1'b1;
      end
      if (acq_free) begin
        busy[acq_free_slot] <= 1'b0;
      end
      if (sched_free) begin
        busy[sched_free_slot] <= 1'b0;
      end
    end
  end

  assign alloc = job_valid && job_ready;

  // jobs issued and not yet transformed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pending <= '0;
    end else if (clear) begin
      fft_pending <= '0;
    end else begin
      fft_pending <= fft_pending + 3'(alloc) - 3'(fft_done_valid && fft_pending != '0);
    end
  end

  assign fft_idle = (fft_pending == '0) && !alloc;

  // a detection in holdover ends the frame at the first symbol whose window ends after it
  assign hold_take = holdover && in_data && det_valid && !det_stale && !ending &&
      (flush_state == F_RUN);
  assign end_cut = ending && fresh && !after_or_at(end_limit, in_limit);

  // A window move is decided between data jobs and applied in the next clock, and the window
  // limits follow one clock after that.
  assign move_apply = move_pending && (state == S_DATA_WAIT) && fresh && (stop_stage == '0) &&
      !overrun_seen && !job_samples_lost && !end_cut && !job_samples_in;
  assign move_step = move_dir ? SHIFT_W'(1) : -SHIFT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pending <= 1'b0;
      move_dir     <= 1'b0;
      moved_q      <= 1'b0;
      moved_q2     <= 1'b0;
      move_step_q  <= '0;
    end else if (clear || !in_data) begin
      move_pending <= 1'b0;
      moved_q      <= 1'b0;
      moved_q2     <= 1'b0;
    end else begin
      moved_q  <= move_apply;
      moved_q2 <= moved_q;
      if (move_apply) begin
        move_step_q <= move_step;
      end
      if (move_valid && move_pending && !move_apply && (move_late != move_dir)) begin
        move_pending <= 1'b0;
      end else if (move_valid && !move_pending) begin
        move_pending <= 1'b1;
        move_dir     <= move_late;
      end else if (move_apply) begin
        move_pending <= 1'b0;
      end
    end
  end

  // context and lengths of the next candidate
  always_comb begin
    next_ctx        = '0;
    next_ctx.log2n  = active_log2n;
    next_ctx.guard  = active_guard;
    next_ctx.parity = parity ? 1'b0 : 1'b1;
  end

  assign take_n = LEN_W'(1) << active_log2n;
  assign take_g = take_n >> (2 + active_guard);
  assign take_backoff = take_n >> (5 + active_guard);

  // acquisition and frame timeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= S_SEARCH;
      ctx             <= '0;
      parity          <= 1'b0;
      coarse          <= '0;
      sym_start       <= '0;
      sig_end         <= '0;
      sym             <= '0;
      shift           <= '0;
      pre_slot        <= '0;
      job_slot        <= '0;
      cand            <= '0;
      n_len           <= '0;
      g_len           <= '0;
      backoff         <= '0;
      period          <= '0;
      data_after      <= '0;
      data_lost_after <= '0;
      ending          <= 1'b0;
      end_limit       <= '0;
    end else if (clear) begin
      state  <= S_SEARCH;
      ending <= 1'b0;
    end else begin
      if (hold_take) begin
        ending    <= 1'b1;
        cand      <= det;
        end_limit <= det.position + SIDX_W'(1);
      end

      if (moved_q) begin
        sym_start <= sym_start + SIDX_W'(move_step_q);
        shift     <= shift + move_step_q;
      end

      case (state)
        S_SEARCH: begin
          if (det_valid && !det_stale && flush_state == F_RUN) begin
            cand  <= det;
            state <= S_TAKE;
          end
        end

        S_TAKE: begin
          ctx             <= next_ctx;
          coarse          <= cand.position;
          shift           <= '0;
          n_len           <= take_n;
          g_len           <= take_g;
          backoff         <= take_backoff;
          period          <= PERIOD_W'(take_n) + PERIOD_W'(take_g);
          data_after      <= take_n + LEN_W'(1) - take_backoff;
          data_lost_after <= SIDX_W'(DEPTH - OVERRUN_MARGIN) - SIDX_W'(take_backoff);
          ending          <= 1'b0;
          state           <= S_PRE_WAIT;
        end

        // the previous frame's transforms finish before the nco moves to this one
        S_PRE_WAIT: begin
          if (job_samples_lost) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any && fft_idle && !parity_busy[ctx.parity]) begin
            pre_slot <= slot_pick;
            job_slot <= slot_pick;
            state    <= S_PRE_JOB;
          end
        end

        S_PRE_JOB: begin
          if (job_ready) begin
            state <= S_PRE_FFT;
          end
        end

        S_PRE_FFT: begin
          if (fft_done_valid && fft_done.slot == pre_slot) begin
            state <= S_CFO_REQ;
          end
        end

        S_CFO_REQ: begin
          if (search_req_ready) begin
            state <= S_CFO_WAIT;
          end
        end

        S_CFO_WAIT: begin
          if (search_done_valid) begin
            state <= search_done.ok ? S_XC_REQ : S_REJECT;
          end
        end

        S_XC_REQ: begin
          if (xcorr_req_ready) begin
            state <= S_XC_WAIT;
          end
        end

        // an early candidate waits for the last frame's last mark before it is judged
        S_XC_WAIT, S_XC_HOLD: begin
          if (state == S_XC_WAIT && xcorr_rsp_valid && !xcorr_rsp.ok) begin
            state <= S_REJECT;
          end else if (state == S_XC_WAIT && xcorr_rsp_valid && !xc_judge) begin
            held_position <= xcorr_rsp.position;
            state         <= S_XC_HOLD;
          end else if (frame_new) begin
            parity    <= ctx.parity;
            sym_start <= xc_position + SIDX_W'(period);
            sym       <= '0;
            state     <= S_SIG_WAIT;
          end else if (frame_slipped) begin
            state <= S_REJECT;
          end
        end

        S_SIG_WAIT: begin
          if (job_samples_lost) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any && push_ready) begin
            job_slot <= slot_pick;
            sig_end  <= sig_next;
            state    <= S_SIG_JOB;
          end
        end

        S_SIG_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + SIDX_W'(period);
            sym       <= SYM_W'(1);
            state     <= S_HDR_WAIT;
          end
        end

        S_HDR_WAIT: begin
          if (hdr_valid) begin
            if (hdr.status == HDR_OK) begin
              ctx.constellation <= hdr.constellation;
              ctx.num_data      <= hdr.num_data;
              state             <= S_DATA_WAIT;
            end else begin
              state <= S_REJECT;
            end
          end
        end

        // a cut or a holdover ending that has already taken its candidate judges it next
        S_DATA_WAIT: begin
          if (overrun_seen || job_samples_lost || end_cut) begin
            ending <= 1'b0;
            state  <= (ending || hold_take) ? S_TAKE : S_SEARCH;
          end else if (job_samples_in && slot_free_any && push_ready) begin
            job_slot <= slot_pick;
            state    <= S_DATA_JOB;
          end
        end

        S_DATA_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + SIDX_W'(period);
            if (sym == ctx.num_data) begin
              ending <= 1'b0;
              state  <= (ending || hold_take) ? S_TAKE : S_SEARCH;
            end else begin
              sym   <= sym + 1'b1;
              state <= S_DATA_WAIT;
            end
          end
        end

        S_REJECT: begin
          state <= S_SEARCH;
        end

        default: state <= S_SEARCH;
      endcase
    end
  end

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

  // end of the frame by its count, in three stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_stage   <= '0;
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
        stop_base  <= stop_next;
        stop_count <= hdr.num_data;
      end
      if (stop_stage[0]) begin
        stop_product <= STOP_W'(period) * STOP_W'(stop_count);
      end

      if (stop_stage[1]) begin
        frame_stop <= stop_base + SIDX_W'(stop_product);
      end else if (moved_q) begin
        frame_stop <= frame_stop + SIDX_W'(move_step_q);
      end

      if (stop_stage[1]) begin
        stop_known <= 1'b1;
      end

      if (released) begin
        stop_known <= 1'b0;
      end

      // detections after a frame that ended in holdover or a transmission are all judged
      if (holdover || released) begin
        stop_rule <= 1'b0;
      end else if (stop_stage[1] || (stop_known && in_data)) begin
        stop_rule <= 1'b1;
      end
    end
  end

  // detections are taken in order, stale ones dropped
  assign det_ready = det_valid &&
      (det_stale || (state == S_SEARCH && flush_state == F_RUN) || hold_take);

  assign cfo_set_valid = (state == S_PRE_WAIT) && !job_samples_lost && job_samples_in &&
      slot_free_any && fft_idle && !parity_busy[ctx.parity];
  assign cfo_set = cand;

  // The preamble slot is released once its spectrum has been searched. A flush leaves it to the
  // clear, because the transform may still be writing it.
  assign acq_free = (state == S_CFO_WAIT) && search_done_valid;
  assign acq_free_slot = pre_slot;

  // fft jobs
  always_comb begin
    job_valid = 1'b0;
    job       = '0;
    job.slot  = job_slot;
    job.ctx   = ctx;
    job.shift = shift;
    job.start = win_start;
    job.sym   = sym;
    case (state)
      S_PRE_JOB: begin
        job_valid = 1'b1;
        job.kind  = SYM_PREAMBLE;
        job.sym   = '0;
        job.shift = '0;
      end
      S_SIG_JOB: begin
        job_valid = 1'b1;
        job.kind  = SYM_SIGNALING;
        job.sym   = '0;
      end
      S_DATA_JOB: begin
        job_valid = 1'b1;
        job.kind  = SYM_DATA;
      end
      default: ;
    endcase
  end

  // descriptor written with the allocation
  always_comb begin
    desc_wr             = '0;
    desc_wr.kind        = job.kind;
    desc_wr.sym         = job.sym;
    desc_wr.pilot_phase = job.sym[1:0];
    desc_wr.shift       = job.shift;
    desc_wr.ctx         = job.ctx;
  end

  assign desc_wr_valid    = alloc;
  assign desc_wr_slot     = job_slot;

  // signaling and data symbols queue for passes
  assign sched_push       = alloc && (job.kind != SYM_PREAMBLE);

  // search and cross-correlation requests
  assign search_req_valid = (state == S_CFO_REQ);
  assign search_slot      = pre_slot;
  assign search_ctx       = ctx;

  always_comb begin
    xcorr_req          = '0;
    xcorr_req.position = coarse;
    xcorr_req.ctx      = ctx;
  end

  assign xcorr_req_valid = (state == S_XC_REQ);

  // frame bookkeeping toward the scheduler
  assign frame_new = xc_judge && !frame_slipped;
  assign len_valid = (state == S_HDR_WAIT) && hdr_valid && (hdr.status == HDR_OK);
  assign overrun_cut = (state == S_DATA_WAIT) && (overrun_seen || job_samples_lost);
  assign wait_cut = (state == S_DATA_WAIT) && (overrun_seen || job_samples_lost || end_cut);
  assign cut_valid = overrun_cut || ((state == S_DATA_WAIT) && end_cut);
  assign cut_sym = overrun_seen ? sym - 1'b1 : sym;
  assign cut_status = overrun_cut ? END_CUT_OVERRUN : END_LOST_LOCK;

  assign track_enable = in_data;

  // agc: frozen from detection to the end of the signaling symbol
  always_comb begin
    agc_freeze = det_valid && !det_stale;
    case (state)
      S_TAKE, S_PRE_WAIT, S_PRE_JOB, S_PRE_FFT, S_CFO_REQ, S_CFO_WAIT, S_XC_REQ, S_XC_WAIT, S_XC_HOLD,
      S_SIG_WAIT, S_SIG_JOB:
      agc_freeze = 1'b1;
      S_HDR_WAIT: agc_freeze = agc_freeze || !after_or_at(last_sidx, sig_end);
      default: ;
    endcase
  end

  // gain steps in data symbols only at the start of a guard interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_point <= '0;
      step_sym   <= '0;
    end else if (clear || state == S_TAKE) begin
      step_sym <= '0;
    end else if (len_valid) begin
      step_point <= sig_end;
      step_sym   <= SYM_W'(1);
    end else if (pair_valid && step_sym != '0 && after_or_at(pair_sidx, step_point)) begin
      step_point <= step_point + SIDX_W'(period);
      step_sym   <= (step_sym == ctx.num_data) ? '0 : step_sym + 1'b1;
    end
  end

  always_comb begin
    agc_step_enable = 1'b0;
    if (!agc_freeze) begin
      if (state == S_SEARCH) begin
        agc_step_enable = 1'b1;
      end else if (step_sym != '0 && pair_valid && pair_sidx == step_point) begin
        agc_step_enable = 1'b1;
      end
    end
  end

  // pass scheduling
  assign hold_passes = (flush_state != F_RUN);

  lgn_pass_scheduler #(
      .slot_desc_t(slot_desc_t),
      .pass_req_t (pass_req_t),
      .frame_ctx_t(frame_ctx_t)
  ) u_pass_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .iterations      (cfg.iterations),
      .time_interp     (cfg.time_interp),
      .push_valid      (sched_push),
      .push_ready      (push_ready),
      .push_slot       (job_slot),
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
      .desc            (desc),
      .hold            (hold_passes),
      .sym_out         (sym_out),
      .pass_valid      (pass_valid),
      .pass_ready      (pass_ready),
      .pass            (pass),
      .pass_done       (pass_done),
      .hdr_start       (hdr_start),
      .hdr_ctx         (hdr_ctx),
      .free_valid      (sched_free),
      .free_slot       (sched_free_slot),
      .close_req       (sched_close_req),
      .close_status    (sched_close_status),
      .close_done      (close_done),
      .out_log2n       (out_log2n),
      .erased          (sched_erased),
      .drained         (sched_drained),
      .parity_busy     (parity_busy)
  );

  // datapath reset and skew flush: close the open frame, then clear everything
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state <= F_RUN;
      clear_count <= '0;
    end else begin
      case (flush_state)
        F_RUN: begin
          if (clear_req || skew_error) begin
            flush_state <= F_DRAIN;
          end
        end

        F_DRAIN: begin
          if (sched_drained) begin
            flush_state <= F_CLOSE;
          end
        end

        F_CLOSE: begin
          flush_state <= F_CLOSE_WAIT;
        end

        F_CLOSE_WAIT: begin
          if (close_done) begin
            flush_state <= F_CLEAR;
            clear_count <= 2'(CLEAR_CYCLES - 1);
          end
        end

        F_CLEAR: begin
          if (clear_count == '0) begin
            flush_state <= F_RUN;
          end else begin
            clear_count <= clear_count - 1'b1;
          end
        end

        default: flush_state <= F_RUN;
      endcase
    end
  end

  assign clear = (flush_state == F_CLEAR);
  assign flush_close = (flush_state == F_CLOSE);

  // clear of the next clock, for the registered readies
  assign clear_next = (flush_state == F_CLOSE_WAIT && close_done) ||
      (flush_state == F_CLEAR && clear_count != '0);

  assign close_req = sched_close_req || flush_close;
  assign close_status = flush_close ? END_CUT_FLUSH : sched_close_status;

  // supervisor events
  assign frame_start = frame_new;
  assign frame_position = coarse;
  assign frame_end_sidx = frame_stop;

  // A following preamble's useful part cannot start before the last frame's end by its count
  // unless samples were lost. The limit is registered from the timeline to keep the response's
  // compare to one subtraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_limit <= '0;
    end else begin
      slip_limit <= frame_stop - SIDX_W'(SLIP_MARGIN);
    end
  end

  assign xc_position = (state == S_XC_HOLD) ? held_position : xcorr_rsp.position;
  assign frame_early = stop_known && !after_or_at(xc_position, slip_limit);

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
        mark_slot <= job_slot;
        mark_wait <= 1'b1;
      end else if (mark_hit) begin
        mark_wait <= 1'b0;
      end
    end
  end

  // a passed candidate is judged at once unless it is early and the last mark is still due
  assign xc_judge = ((state == S_XC_WAIT) && xcorr_rsp_valid && xcorr_rsp.ok &&
                     !(frame_early && mark_wait)) || ((state == S_XC_HOLD) && !mark_wait);

  // while the boundary rule holds, an early candidate is not acquired, because the lost samples
  // may include the start of its own preamble
  assign frame_slipped = xc_judge && after_header && frame_early;
  assign timeline_sym = sym;
  assign frame_period = period;
  assign frame_end = (state == S_DATA_JOB) && job_ready && (sym == ctx.num_data);
  assign frame_lost = (state == S_DATA_WAIT) && end_cut && !overrun_cut;
  assign false_alarm = (state == S_CFO_WAIT && search_done_valid && !search_done.ok) ||
                       (state == S_XC_WAIT && xcorr_rsp_valid && !xcorr_rsp.ok) || frame_slipped;
  assign cut = overrun_cut;

  always_comb begin
    cnt_inc                  = '0;
    cnt_inc[CNT_DETECT]      = det_valid && det_ready;
    cnt_inc[CNT_FALSE_ALARM] = false_alarm;
    cnt_inc[CNT_OVERRUN]     = overrun_cut;
    cnt_inc[CNT_FRAME_CUT]   = close_req && frame_open;
    cnt_inc[CNT_ERASED]      = sched_erased;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_inc <= '0;
    end else begin
      counter_inc <= cnt_inc;
    end
  end

`ifndef SYNTHESIS
  a_clear_next :
  assert property (@(posedge clk) disable iff (!rst_n) clear_next |=> clear);
  a_clear_announced :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> $past(clear_next));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) alloc |-> !busy[job_slot]);

  a_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      sched_free |-> busy[sched_free_slot]);

  a_search_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      search_req_valid && !search_req_ready |=> search_req_valid);

  a_xcorr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      xcorr_req_valid && !xcorr_req_ready |=> xcorr_req_valid && $stable(
      xcorr_req
  ));

  a_no_step_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) agc_freeze |-> !agc_step_enable);

  // a holdover ending is used up by the candidate it took
  a_one_context :
  assert property (@(posedge clk) disable iff (!rst_n || clear) state == S_TAKE |-> !ending);

  a_slipped_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n || clear) frame_slipped |-> !frame_new &&
      false_alarm);

  a_job_window_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      job_valid |-> job.start == ((job.kind == SYM_PREAMBLE) ? coarse :
                                  sym_start - SIDX_W'(backoff)));

  a_shift_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      move_apply |-> (shift != {1'b0, {(SHIFT_W - 1) {1'b1}}}) &&
                     (shift != {1'b1, {(SHIFT_W - 1) {1'b0}}}));
`endif

endmodule
