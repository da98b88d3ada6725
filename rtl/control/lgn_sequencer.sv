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
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear_req,
    output logic                           clear,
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
    input  logic                           erase,
    input  logic                           skew_error,
    output logic                           agc_freeze,
    output logic                           agc_step_enable,
    output logic        [     LOG2N_W-1:0] out_log2n,
    output logic                           close_req,
    output end_status_e                    close_status,
    input  logic                           close_done,
    input  logic                           frame_open,
    output logic                           frame_start,
    output logic                           frame_end,
    output logic                           false_alarm,
    output logic                           cut,
    output logic        [NUM_COUNTERS-1:0] cnt_inc
);

  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned DEPTH = sample_depth(CFG);
  localparam int unsigned MIN_LOG2N = (CFG.n_max < 256) ? 5 : 8;
  localparam int unsigned CLEAR_CYCLES = 2;

  // samples kept clear of the write pointer when a job is issued
  localparam int unsigned OVERRUN_MARGIN = 64;

  typedef enum logic [3:0] {
    S_SEARCH,
    S_PRE_WAIT,
    S_PRE_JOB,
    S_PRE_FFT,
    S_CFO_REQ,
    S_CFO_WAIT,
    S_XC_REQ,
    S_XC_WAIT,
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

  acq_state_e                   state;
  flush_state_e                 flush_state;

  // configuration in use
  logic         [  LOG2N_W-1:0] active_log2n;
  guard_e                       active_guard;
  logic                         cfg_valid;
  logic                         acquiring;

  // frame being acquired or received
  frame_ctx_t                   ctx;
  logic                         parity;
  logic         [   SIDX_W-1:0] coarse;
  logic         [   SIDX_W-1:0] sym_start;
  logic         [   SIDX_W-1:0] sig_end;
  logic         [   SIDX_W-1:0] frame_stop;
  logic         [    SYM_W-1:0] sym;
  logic         [   SIDX_W-1:0] step_point;
  logic         [    SYM_W-1:0] step_sym;
  logic         [   SLOT_W-1:0] pre_slot;
  logic         [   SLOT_W-1:0] job_slot;
  detect_t                      cand;
  logic                         after_header;
  logic         [          2:0] fft_pending;
  logic                         fft_idle;
  logic         [          1:0] parity_busy;

  // derived lengths of the frame in flight
  logic         [   SIDX_W-1:0] n_len;
  logic         [   SIDX_W-1:0] g_len;
  logic         [   SIDX_W-1:0] backoff;
  logic         [   SIDX_W-1:0] period;

  // slots
  logic         [NUM_SLOTS-1:0] busy;
  logic                         slot_free_any;
  logic         [   SLOT_W-1:0] slot_pick;
  logic                         alloc;
  logic                         acq_free;
  logic         [   SLOT_W-1:0] acq_free_slot;
  logic                         sched_free;
  logic         [   SLOT_W-1:0] sched_free_slot;

  // samples
  logic         [   SIDX_W-1:0] last_sidx;
  logic                         any_sample;
  logic         [   SIDX_W-1:0] job_start;
  logic                         job_samples_in;
  logic                         job_samples_lost;
  logic                         det_stale;
  logic                         det_too_old;
  logic         [   SIDX_W-1:0] stale_margin;

  // scheduler hand-over
  logic                         push_valid;
  logic                         push_ready;
  logic                         sched_drained;
  logic                         sched_close_req;
  logic                         sched_erased;
  logic                         hold_passes;
  logic                         sched_push;
  logic                         frame_new;
  logic                         len_valid;
  logic                         cut_valid;
  logic                         overrun_seen;

  // flush
  logic         [          1:0] clear_count;
  logic                         flush_close;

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
  assign det_enable = cfg.enable && !cfg_error && (flush_state == F_RUN);

  // frame lengths from the captured context
  assign n_len = SIDX_W'(1) << ctx.log2n;
  assign g_len = n_len >> (2 + ctx.guard);
  assign backoff = g_len >> 3;
  assign period = n_len + g_len;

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

  // the pair after a block's last sample must have arrived
  always_comb begin
    case (state)
      S_PRE_WAIT, S_PRE_JOB: job_start = coarse;
      default:               job_start = sym_start - backoff;
    endcase
  end

  assign job_samples_in = any_sample && after_or_at(last_sidx, job_start + n_len + SIDX_W'(1));
  assign job_samples_lost = any_sample && after_or_at(
      last_sidx, job_start + SIDX_W'(DEPTH) - SIDX_W'(OVERRUN_MARGIN)
  );

  // detections before the end of the frame in flight, or no longer buffered
  assign det_too_old = any_sample && after_or_at(
      last_sidx,
      det.position + SIDX_W'(DEPTH) - (SIDX_W'(1) << active_log2n) - SIDX_W'(OVERRUN_MARGIN)
  );
  // a coarse position can fall a little before the frame end it follows, so allow N/8
  assign stale_margin = (SIDX_W'(1) << active_log2n) >> 3;
  assign det_stale = det_too_old || (after_header && !after_or_at(
      det.position + stale_margin, frame_stop
  ));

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

  // acquisition and frame timeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= S_SEARCH;
      ctx          <= '0;
      parity       <= 1'b0;
      coarse       <= '0;
      sym_start    <= '0;
      sig_end      <= '0;
      frame_stop   <= '0;
      sym          <= '0;
      pre_slot     <= '0;
      job_slot     <= '0;
      cand         <= '0;
      after_header <= 1'b0;
      overrun_seen <= 1'b0;
    end else if (clear) begin
      state        <= S_SEARCH;
      after_header <= 1'b0;
      overrun_seen <= 1'b0;
    end else begin
      if (overrun && (state == S_DATA_WAIT || state == S_DATA_JOB)) begin
        overrun_seen <= 1'b1;
      end

      case (state)
        S_SEARCH: begin
          if (det_valid && !det_stale && flush_state == F_RUN) begin
            ctx        <= '0;
            ctx.log2n  <= active_log2n;
            ctx.guard  <= active_guard;
            ctx.parity <= !parity;
            coarse     <= det.position;
            cand       <= det;
            state      <= S_PRE_WAIT;
          end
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

        S_XC_WAIT: begin
          if (xcorr_rsp_valid) begin
            if (xcorr_rsp.ok) begin
              parity    <= ctx.parity;
              sym_start <= xcorr_rsp.position + period;
              sig_end   <= xcorr_rsp.position + period + n_len;
              sym       <= '0;
              state     <= S_SIG_WAIT;
            end else begin
              state <= S_REJECT;
            end
          end
        end

        S_SIG_WAIT: begin
          if (job_samples_lost) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any && push_ready) begin
            job_slot <= slot_pick;
            state    <= S_SIG_JOB;
          end
        end

        S_SIG_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + period;
            sym       <= SYM_W'(1);
            state     <= S_HDR_WAIT;
          end
        end

        S_HDR_WAIT: begin
          if (hdr_valid) begin
            if (hdr.status == HDR_OK) begin
              ctx.constellation <= hdr.constellation;
              ctx.num_data      <= hdr.num_data;
              frame_stop        <= sym_start + period * SIDX_W'(hdr.num_data) - g_len;
              after_header      <= 1'b1;
              state             <= S_DATA_WAIT;
            end else begin
              state <= S_REJECT;
            end
          end
        end

        S_DATA_WAIT: begin
          if (overrun_seen || job_samples_lost) begin
            overrun_seen <= 1'b0;
            state        <= S_SEARCH;
          end else if (job_samples_in && slot_free_any && push_ready) begin
            job_slot <= slot_pick;
            state    <= S_DATA_JOB;
          end
        end

        S_DATA_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + period;
            if (sym == ctx.num_data) begin
              state <= S_SEARCH;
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

  // detections are taken in order, stale ones dropped
  assign det_ready = det_valid && (det_stale || (state == S_SEARCH && flush_state == F_RUN));

  assign cfo_set_valid = (state == S_PRE_WAIT) && !job_samples_lost && job_samples_in &&
      slot_free_any && fft_idle && !parity_busy[ctx.parity];
  assign cfo_set = cand;

  // preamble slot is released once its spectrum has been searched
  assign acq_free      = ((state == S_CFO_WAIT) && search_done_valid) ||
                         ((state == S_PRE_FFT) && (flush_state != F_RUN));
  assign acq_free_slot = pre_slot;

  // fft jobs
  always_comb begin
    job_valid = 1'b0;
    job       = '0;
    job.slot  = job_slot;
    job.ctx   = ctx;
    job.shift = '0;
    job.start = job_start;
    job.sym   = sym;
    case (state)
      S_PRE_JOB: begin
        job_valid = 1'b1;
        job.kind  = SYM_PREAMBLE;
        job.sym   = '0;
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
  assign push_valid       = alloc && (job.kind != SYM_PREAMBLE);
  assign sched_push       = push_valid;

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
  assign frame_new = (state == S_XC_WAIT) && xcorr_rsp_valid && xcorr_rsp.ok;
  assign len_valid = (state == S_HDR_WAIT) && hdr_valid && (hdr.status == HDR_OK);
  assign cut_valid = (state == S_DATA_WAIT) && (overrun_seen || job_samples_lost);

  assign track_enable = after_header && (state == S_DATA_WAIT || state == S_DATA_JOB);

  // agc: frozen from detection to the end of the signaling symbol
  always_comb begin
    agc_freeze = det_valid && !det_stale;
    case (state)
      S_PRE_WAIT, S_PRE_JOB, S_PRE_FFT, S_CFO_REQ, S_CFO_WAIT, S_XC_REQ, S_XC_WAIT, S_SIG_WAIT,
      S_SIG_JOB:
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
    end else if (clear) begin
      step_sym <= '0;
    end else if (len_valid) begin
      step_point <= sig_end;
      step_sym   <= SYM_W'(1);
    end else if (pair_valid && step_sym != '0 && after_or_at(pair_sidx, step_point)) begin
      step_point <= step_point + period;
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
      .cut_sym         (overrun_seen ? sym - 1'b1 : sym),
      .fft_done_valid  (fft_done_valid),
      .fft_done_slot   (fft_done.slot),
      .report_valid    (report_valid),
      .report_slot     (report_slot),
      .desc            (desc),
      .hold            (hold_passes),
      .erase           (erase),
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

  assign close_req = sched_close_req || flush_close;
  assign close_status = flush_close ? END_CUT_FLUSH : END_CUT_OVERRUN;

  // supervisor events
  assign frame_start = frame_new;
  assign frame_end = (state == S_DATA_JOB) && job_ready && (sym == ctx.num_data);
  assign false_alarm = (state == S_CFO_WAIT && search_done_valid && !search_done.ok) ||
                       (state == S_XC_WAIT && xcorr_rsp_valid && !xcorr_rsp.ok);
  assign cut = cut_valid;

  always_comb begin
    cnt_inc                  = '0;
    cnt_inc[CNT_DETECT]      = det_valid && det_ready;
    cnt_inc[CNT_FALSE_ALARM] = false_alarm;
    cnt_inc[CNT_OVERRUN]     = cut_valid;
    cnt_inc[CNT_FRAME_CUT]   = close_req && frame_open;
    cnt_inc[CNT_ERASED]      = sched_erased;
  end

  // assertions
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

endmodule
