package lgn_stage_pkg;

  // same order as lgn_stage::Stream of the sink
  typedef enum int {
    STAGE_GAIN,
    STAGE_PAIR,
    STAGE_PLATEAU,
    STAGE_DETECT,
    STAGE_INT_CFO,
    STAGE_XCORR,
    STAGE_NCO,
    STAGE_FREQ,
    STAGE_FFT_IN,
    STAGE_FFT_OUT,
    STAGE_FFT_DONE,
    STAGE_SLOT,
    STAGE_PASS,
    STAGE_PILOT,
    STAGE_CHEST,
    STAGE_CHEST_REQ,
    STAGE_WINDOW,
    STAGE_LOCK,
    STAGE_METRIC,
    STAGE_JOB,
    STAGE_SEARCH,
    STAGE_SEQ,
    STAGE_SUPERVISOR,
    STAGE_EVENT,
    STAGE_COUNT,
    STAGE_PASS_OUT
  } stage_stream_e;

  typedef enum int {
    DETECT_PUSH  = 0,
    DETECT_DROP  = 1,
    DETECT_POP   = 2,
    DETECT_FLUSH = 3
  } detect_op_e;

  typedef enum int {
    FREQ_CLEAR = 0,
    FREQ_SET   = 1,
    FREQ_SHIFT = 2,
    FREQ_TRACK = 3,
    FREQ_ERROR = 4
  } freq_op_e;

  typedef enum int {
    SEQ_CANDIDATE    = 0,
    SEQ_FALSE_ALARM  = 1,
    SEQ_HEADER       = 2,
    SEQ_FRAME_END    = 3,
    SEQ_OVERRUN_CUT  = 4,
    SEQ_HOLDOVER_CUT = 5,
    SEQ_OVERRUN      = 6,
    SEQ_PASS_DONE    = 7,
    SEQ_CLOSE_REQ    = 8,
    SEQ_CLOSE_DONE   = 9,
    SEQ_SYM_OUT      = 10,
    SEQ_CLEAR        = 11,
    SEQ_HOLD_TAKE    = 12,
    SEQ_EARLY_HELD   = 13
  } seq_op_e;

  typedef enum int {
    SUP_LOSS       = 0,
    SUP_RELOCK     = 1,
    SUP_RELEASE    = 2,
    SUP_HELD       = 3,
    SUP_WATCH      = 4,
    SUP_WATCH_STOP = 5
  } supervisor_op_e;

  // causes of a loss of lock, one bit each
  localparam int CAUSE_BAD_RUN = 1;
  localparam int CAUSE_JUMP = 2;
  localparam int CAUSE_HEADER = 4;
  localparam int CAUSE_POWER = 8;
  localparam int CAUSE_SLIP = 16;
  localparam int CAUSE_MISSED = 32;
  localparam int CAUSE_LATE_BAD = 64;

  import "DPI-C" function void lgn_stage_open(string prefix);
  import "DPI-C" function int lgn_stage_active();
  import "DPI-C" function void lgn_stage_close();
  import "DPI-C" function int lgn_stage_stream_count();
  import "DPI-C" function string lgn_stage_stream_name(int stream);
  import "DPI-C" function void lgn_stage_put(
    int stream,
    longint cycle,
    longint v0,
    longint v1,
    longint v2,
    longint v3,
    longint v4,
    longint v5,
    longint v6,
    longint v7,
    longint v8,
    longint v9,
    longint v10,
    longint v11,
    longint v12,
    longint v13,
    longint v14,
    longint v15,
    longint v16,
    longint v17
  );

  bit active = 1'b0;

  // call after registering a callback in the model once the run has started
  function automatic void refresh();
    active = lgn_stage_active() != 0;
  endfunction

  // the sink's stream table must match the enum above
  function automatic void check_streams();
    stage_stream_e stream;
    string name;
    if (lgn_stage_stream_count() != stream.num()) begin
      $error("stage sink has %0d streams, the probes %0d", lgn_stage_stream_count(), stream.num());
      return;
    end
    stream = stream.first();
    for (int index = 0; index < stream.num(); index++) begin
      name = stream.name();
      name = name.substr(6, name.len() - 1).tolower();
      if (name != lgn_stage_stream_name(index)) begin
        $error("stage stream %0d is %s in the probes and %s in the sink", index, name,
               lgn_stage_stream_name(index));
      end
      stream = stream.next();
    end
  endfunction

  function automatic void put(stage_stream_e stream, longint cycle, longint v0 = 0, longint v1 = 0,
                              longint v2 = 0, longint v3 = 0, longint v4 = 0, longint v5 = 0,
                              longint v6 = 0, longint v7 = 0, longint v8 = 0, longint v9 = 0,
                              longint v10 = 0, longint v11 = 0, longint v12 = 0, longint v13 = 0,
                              longint v14 = 0, longint v15 = 0, longint v16 = 0, longint v17 = 0);
    lgn_stage_put(int'(stream), cycle, v0, v1, v2, v3, v4, v5, v6, v7, v8, v9, v10, v11, v12, v13,
                  v14, v15, v16, v17);
  endfunction

endpackage

module lgn_stage_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
#(
    parameter int unsigned NUM_ANT = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pair_valid,
    input pair_t                              pair,
    input logic          [        SIDX_W-1:0] pair_sidx,
    input logic          [       NUM_ANT-1:0] gain_update,
    input logic          [NUM_ANT*GAIN_W-1:0] gain_code,
    input logic          [       LOG2N_W-1:0] search_log2n,
    input logic                               det_valid,
    input logic                               det_ready,
    input detect_t                            det,
    input logic                               search_req_valid,
    input logic                               search_req_ready,
    input logic          [        SLOT_W-1:0] search_slot,
    input frame_ctx_t                         search_ctx,
    input logic                               search_done_valid,
    input int_cfo_t                           search_done,
    input logic                               xcorr_req_valid,
    input logic                               xcorr_req_ready,
    input xcorr_req_t                         xcorr_req,
    input logic                               xcorr_rsp_valid,
    input xcorr_rsp_t                         xcorr_rsp,
    input logic                               job_valid,
    input logic                               job_ready,
    input fft_job_t                           job,
    input logic                               fft_out_valid,
    input fft_beat_t                          fft_out,
    input fft_job_t                           fft_out_job,
    input logic                               fft_done_valid,
    input fft_done_t                          fft_done,
    input logic                               desc_wr_valid,
    input logic          [        SLOT_W-1:0] desc_wr_slot,
    input slot_desc_t                         desc_wr,
    input logic                               pass_valid,
    input logic                               pass_ready,
    input pass_req_t                          pass,
    input logic                               report_valid,
    input pilot_report_t                      report,
    input logic                               chest_req_valid,
    input logic                               chest_req_ready,
    input chest_req_t                         chest_req,
    input logic [1:0]                         time_interp,
    input logic                               window_move_valid,
    input logic                               window_move_later,
    input lock_state_e                        lock_state,
    input logic                               event_valid,
    input event_t                             event_entry,
    input logic          [  NUM_COUNTERS-1:0] cnt_inc
);

  string prefix;
  longint cycle = 0;
  longint last_sidx = -1;
  lock_state_e last_lock = LOCK_SEARCHING;
  bit was_reset = 1'b0;
  int search_slot_q = 0;
  int search_log2n_q = 0;
  int xcorr_log2n_q = 0;
  int report_slot = -1;
  int report_sym = -1;
  int last_search = -1;

  initial begin
    check_streams();
    if ($value$plusargs("stage_log=%s", prefix)) lgn_stage_open(prefix);
    refresh();
  end

  final lgn_stage_close();

  always @(posedge clk) begin
    cycle++;
    if (cycle % 256 == 0 || (rst_n && was_reset)) refresh();
    was_reset = !rst_n;

    if (rst_n === 1'b1 && pair_valid) last_sidx = longint'(pair_sidx);

    if (active && rst_n === 1'b1) begin
      // front end
      for (int a = 0; a < NUM_ANT; a++) begin
        if (gain_update[a]) put(STAGE_GAIN, cycle, a, gain_code[a*GAIN_W+:GAIN_W], last_sidx);
      end
      if (pair_valid) begin
        put(STAGE_PAIR, cycle, pair_sidx, $signed(pair.sample[0].re), $signed(pair.sample[0].im),
            pair.tag[0], NUM_ANT > 1 ? $signed(pair.sample[1].re) : 0, NUM_ANT > 1 ? $signed(
            pair.sample[1].im) : 0, NUM_ANT > 1 ? pair.tag[1] : 0);
      end

      // acquisition
      if (int'(search_log2n) != last_search) put(STAGE_SEARCH, cycle, search_log2n, last_sidx);
      if (det_valid && det_ready) begin
        put(STAGE_DETECT, cycle, DETECT_POP, det.position, $signed(det.frac_cfo), det.halves_best);
      end
      if (search_req_valid && search_req_ready) begin
        search_slot_q  = int'(search_slot);
        search_log2n_q = int'(search_ctx.log2n);
      end
      if (search_done_valid) begin
        put(STAGE_INT_CFO, cycle, search_slot_q, search_log2n_q, search_done.ok, $signed(
            search_done.offset));
      end
      if (xcorr_req_valid && xcorr_req_ready) begin
        xcorr_log2n_q = int'(xcorr_req.ctx.log2n);
        put(STAGE_XCORR, cycle, 0, xcorr_req.position, xcorr_req.ctx.log2n, 0, 0, 0, 0,
            xcorr_req.halves_best);
      end
      if (xcorr_rsp_valid) begin
        put(STAGE_XCORR, cycle, 1, xcorr_rsp.position, xcorr_log2n_q, xcorr_rsp.ok, $signed(
            xcorr_rsp.offset), xcorr_rsp.halves_known, xcorr_rsp.halves_whole, 0,
            xcorr_rsp.halves_level);
      end

      // fft and symbol buffer
      if (job_valid && job_ready) begin
        put(STAGE_JOB, cycle, job.slot, job.kind, job.sym, job.start, $signed(job.shift),
            job.ctx.log2n, job.ctx.guard, job.ctx.constellation, job.ctx.num_data, job.ctx.parity,
            job.half, job.ctx.ant_off);
      end
      if (fft_out_valid) begin
        put(STAGE_FFT_OUT, cycle, fft_out_job.slot, fft_out_job.sym, fft_out_job.kind, fft_out.ant,
            fft_out.bin, $signed(fft_out.data.re), $signed(fft_out.data.im), $signed(
            fft_out.exponent), fft_out.first, fft_out.last, $signed(fft_out_job.shift),
            fft_out_job.ctx.log2n, fft_out_job.ctx.guard, fft_out_job.ctx.num_data,
            fft_out_job.ctx.parity);
      end
      if (fft_done_valid) begin
        put(STAGE_FFT_DONE, cycle, fft_done.slot, $signed(fft_done.exponent[0]),
            NUM_ANT > 1 ? $signed(fft_done.exponent[1]) : 0, fft_done.saturated);
      end
      if (desc_wr_valid) begin
        put(STAGE_SLOT, cycle, desc_wr_slot, desc_wr.kind, desc_wr.sym, desc_wr.pilot_phase,
            $signed(desc_wr.exponent[0]), NUM_ANT > 1 ? $signed(desc_wr.exponent[1]) : 0, $signed(
            desc_wr.shift), desc_wr.noise_var[0], NUM_ANT > 1 ? desc_wr.noise_var[1] : 0,
            desc_wr.bad, desc_wr.ctx.log2n, desc_wr.ctx.guard, desc_wr.ctx.constellation,
            desc_wr.ctx.num_data, desc_wr.ctx.parity, desc_wr.ctx.ant_off);
      end

      // sequencer and pilot estimator
      if (pass_valid && pass_ready) begin
        put(STAGE_PASS, cycle, pass.slot, pass.pass, pass.final_pass, pass.erase, pass.kind,
            pass.desc.sym, pass.frame_start, pass.frame_end, pass.desc.ctx.log2n,
            pass.desc.ctx.constellation);
      end
      if (report_valid) begin
        report_slot = int'(report.slot);
        report_sym  = int'(report.sym);
        put(STAGE_PILOT, cycle, report.slot, report.sym, report.bad, report.jump, $signed(report.cpe
            ), $signed(report.slope), report.snr, report.noise_var[0],
            NUM_ANT > 1 ? report.noise_var[1] : 0);
      end
      if (chest_req_valid && chest_req_ready) begin
        put(STAGE_CHEST_REQ, cycle, chest_req.slot, chest_req.sym, time_interp,
            chest_req.desc.ctx.num_data, $signed(chest_req.desc.shift));
      end
      if (window_move_valid) begin
        put(STAGE_WINDOW, cycle, window_move_later, report_slot, report_sym);
      end

      // lock supervisor and register block
      if (lock_state != last_lock) put(STAGE_LOCK, cycle, lock_state, last_lock, last_sidx);
      if (event_valid) put(STAGE_EVENT, cycle, event_entry.code, event_entry.detail);
      for (int i = 0; i < NUM_COUNTERS; i++) if (cnt_inc[i]) put(STAGE_COUNT, cycle, i);
    end

    if (rst_n !== 1'b1) begin
      last_lock   = LOCK_SEARCHING;
      last_sidx   = -1;
      last_search = -1;
    end else begin
      last_lock   = lock_state;
      last_search = int'(search_log2n);
    end
  end

endmodule

module lgn_stage_detect_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
#(
    parameter int unsigned ACC_W = 35,
    parameter int unsigned RUN_W = 12,
    parameter int unsigned SUM_W = 48
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     metric_valid,
    input logic                     metric_above,
    input logic                     metric_full,
    input logic                     metric_blank,
    input logic signed [ ACC_W-1:0] metric_re,
    input logic signed [ ACC_W-1:0] metric_im,
    input logic        [SIDX_W-1:0] metric_sidx,
    input logic                     run_end,
    input logic        [SIDX_W-1:0] run_start,
    input logic        [ RUN_W-1:0] run_len,
    input logic        [ RUN_W-1:0] used_len,
    input logic signed [ SUM_W-1:0] run_re,
    input logic signed [ SUM_W-1:0] run_im,
    input logic                     found_valid,
    input detect_t                  found,
    input logic                     fifo_full
);

  longint cycle = 0;
  bit clear_q = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (active && rst_n === 1'b1) begin
      if (metric_valid) begin
        put(STAGE_METRIC, cycle, metric_sidx, metric_re, metric_im, metric_above, metric_full,
            metric_blank);
      end
      if (run_end) put(STAGE_PLATEAU, cycle, run_start, run_len, used_len, run_re, run_im);
      if (found_valid) begin
        put(STAGE_DETECT, cycle, fifo_full ? DETECT_DROP : DETECT_PUSH, found.position, $signed(
            found.frac_cfo));
      end
      if (clear && !clear_q) put(STAGE_DETECT, cycle, DETECT_FLUSH);
    end
    clear_q = clear === 1'b1;
  end

endmodule

module lgn_stage_nco_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic                      advance,
    input logic                      in_valid,
    input logic                      valid_p2,
    input burst_beat_t               beat_p2,
    input logic        [PHASE_W-1:0] phase_next,
    input logic        [PHASE_W-1:0] base_p2,
    input logic signed [PHASE_W-1:0] freq_p2,
    input logic signed [PHASE_W-1:0] freq_q,
    input logic        [ SIDX_W-1:0] anchor_index,
    input logic        [PHASE_W-1:0] anchor_phase,
    input logic                      apply_track,
    input logic signed [PHASE_W-1:0] track_delta,
    input logic                      set_valid,
    input logic                      shift_valid,
    input logic                      track_valid,
    input logic signed [ANGLE_W-1:0] track_error
);

  longint cycle = 0;
  longint anchor_p1 = 0;
  longint anchor_p2 = 0;
  int pending = -1;
  longint pending_delta = 0;
  longint freq_before = 0;

  always @(posedge clk) begin
    cycle++;
    if (active && rst_n === 1'b1) begin
      // register values after last cycle's change
      if (pending >= 0) begin
        put(STAGE_FREQ, cycle, pending, freq_q, anchor_index, anchor_phase,
            pending == FREQ_TRACK ? pending_delta : longint'(freq_q) - freq_before);
      end

      if (advance && valid_p2 && beat_p2.first) begin
        put(STAGE_NCO, cycle, beat_p2.sidx, beat_p2.ant, beat_p2.dest, phase_next,
            apply_track ? freq_q + track_delta : freq_p2, anchor_p2, base_p2);
      end
      if (track_valid)
        put(STAGE_FREQ, cycle, FREQ_ERROR, freq_q, anchor_index, anchor_phase, 0, track_error);
    end

    pending = -1;
    if (clear) pending = FREQ_CLEAR;
    else if (set_valid) pending = FREQ_SET;
    else if (shift_valid) pending = FREQ_SHIFT;
    else if (apply_track) pending = FREQ_TRACK;
    pending_delta = longint'(track_delta);
    freq_before   = longint'(freq_q);

    if (advance) begin
      anchor_p2 = anchor_p1;
      anchor_p1 = longint'(anchor_index);
    end
  end

endmodule

module lgn_stage_fft_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    advance,
    input logic                    take,
    input logic                    block_start,
    input logic                    block_ant,
    input logic signed [EXP_W-1:0] block_exponent,
    input fft_job_t                block_job,
    input burst_beat_t             in,
    input cplx_t                   out_data,
    input logic                    out_sat
);

  localparam int unsigned LATENCY = 5;

  typedef struct {
    bit     valid;
    int     slot;
    int     sym;
    int     kind;
    int     ant;
    int     index;
    longint sidx;
    int     exponent;
    int     raw_re;
    int     raw_im;
    int     tag;
  } entry_t;

  longint cycle = 0;
  entry_t pipe[LATENCY];
  entry_t entry;
  int count = 0;
  int exponent_q = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1 || clear === 1'b1) begin
      foreach (pipe[i]) pipe[i].valid = 1'b0;
    end else if (advance) begin
      // the sample leaving the input stage is taken by the first butterfly now
      if (active && pipe[LATENCY-1].valid) begin
        put(STAGE_FFT_IN, cycle, pipe[LATENCY-1].slot, pipe[LATENCY-1].sym, pipe[LATENCY-1].kind,
            pipe[LATENCY-1].ant, pipe[LATENCY-1].index, pipe[LATENCY-1].sidx, $signed(out_data.re),
            $signed(out_data.im), pipe[LATENCY-1].exponent, out_sat, pipe[LATENCY-1].raw_re,
            pipe[LATENCY-1].raw_im, pipe[LATENCY-1].tag);
      end

      entry = '{default: 0};
      if (take) begin
        if (block_start) begin
          count = 0;
          exponent_q = int'(block_exponent);
        end
        entry.valid = 1'b1;
        entry.slot = int'(block_job.slot);
        entry.sym = int'(block_job.sym);
        entry.kind = int'(block_job.kind);
        entry.ant = int'(block_ant);
        entry.index = count;
        entry.sidx = longint'(in.sidx);
        entry.exponent = exponent_q;
        entry.raw_re = int'($signed(in.sample.re));
        entry.raw_im = int'($signed(in.sample.im));
        entry.tag = int'(in.tag);
        count++;
      end
      for (int i = LATENCY - 1; i > 0; i--) pipe[i] = pipe[i-1];
      pipe[0] = entry;
    end
  end

endmodule

module lgn_stage_pass_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
#(
    parameter int unsigned NUM_ANT = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                                 pass_valid,
    input logic                                 pass_ready,
    input pass_req_t                            pass,
    input logic                                 join_fire,
    input logic      [               SYM_W-1:0] sym,
    input logic      [           CARRIER_W-1:0] carrier,
    input logic                                 pilot,
    input logic      [NUM_ANT*2*CH_W+EXP_W-1:0] estimate,
    input logic      [    NUM_ANT*2*DATA_W-1:0] y,
    input logic      [       NUM_ANT*EXP_W-1:0] y_exponent,
    input logic                                 demap_fire,
    input logic                                 demap_final,
    input logic                                 demap_last,
    input logic                                 out_enter,
    input logic      [               SYM_W-1:0] out_sym,
    input logic      [           CARRIER_W-1:0] out_carrier,
    input logic                                 out_saturated
);

  typedef struct {
    int slot;
    int pass;
    int final_pass;
    int left;
  } pass_entry_t;

  longint cycle = 0;
  pass_entry_t passes[$];

  // slots of the final data passes whose beats have not all left the demapper
  int out_slots[$];

  function automatic longint field(logic [127:0] word, int index, int width);
    logic [63:0] bits;
    bits = 64'(word >> (index * width));
    return longint'(bits << (64 - width)) >>> (64 - width);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1 || clear === 1'b1) begin
      passes.delete();
      out_slots.delete();
    end else begin
      if (out_enter && active) begin
        put(STAGE_PASS_OUT, cycle, out_slots.size() > 0 ? out_slots[0] : -1, out_sym, out_carrier,
            out_saturated);
      end
      if (demap_fire && demap_final && demap_last && out_slots.size() > 0) begin
        void'(out_slots.pop_front());
      end

      // joins of one pass can trail the acceptance of the next, so passes are queued
      if (join_fire && passes.size() > 0) begin
        if (active) begin
          put(STAGE_CHEST, cycle, passes[0].slot, sym, passes[0].pass, passes[0].final_pass,
              carrier, pilot, field(estimate, 0, EXP_W), field(128'(estimate) >> EXP_W, 0, CH_W),
              field(128'(estimate) >> EXP_W, 1, CH_W), NUM_ANT > 1 ? field(
              128'(estimate) >> EXP_W, 2, CH_W) : 0, NUM_ANT > 1 ? field(
              128'(estimate) >> EXP_W, 3, CH_W) : 0, field(y, 0, DATA_W), field(y, 1, DATA_W),
              NUM_ANT > 1 ? field(y, 2, DATA_W) : 0, NUM_ANT > 1 ? field(y, 3, DATA_W) : 0, field(
              y_exponent, 0, EXP_W), NUM_ANT > 1 ? field(y_exponent, 1, EXP_W) : 0);
        end
        passes[0].left--;
        if (passes[0].left <= 0) void'(passes.pop_front());
      end
      if (pass_valid && pass_ready) begin
        passes.push_back('{int'(pass.slot), int'(pass.pass), int'(pass.final_pass),
                         int'(num_active(1 << pass.desc.ctx.log2n))});
        if (pass.final_pass && pass.kind == SYM_DATA) out_slots.push_back(int'(pass.slot));
      end
    end
  end

endmodule

module lgn_stage_seq_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
#(
    parameter int unsigned PERIOD_W = 12
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       pair_valid,
    input logic        [  SIDX_W-1:0] pair_sidx,
    input logic                       frame_start,
    input logic        [  SIDX_W-1:0] coarse,
    input logic        [PERIOD_W-1:0] period,
    input logic                       frame_early,
    input logic                       frame_slipped,
    input logic                       false_alarm,
    input logic                       hdr_valid,
    input hdr_result_t                hdr,
    input logic                       frame_end,
    input logic        [  SIDX_W-1:0] frame_stop,
    input logic        [   SYM_W-1:0] sym,
    input logic                       overrun_cut,
    input logic                       frame_lost,
    input logic        [   SYM_W-1:0] cut_sym,
    input logic        [  SIDX_W-1:0] end_limit,
    input logic                       hold_take,
    input logic        [  SIDX_W-1:0] det_position,
    input logic                       overrun,
    input logic                       pass_done,
    input logic        [  SLOT_W-1:0] pass_slot,
    input logic                       close_req,
    input end_status_e                close_status,
    input logic                       close_done,
    input logic                       frame_open,
    input logic                       sym_out,
    input logic                       early_held
);

  longint cycle = 0;
  longint last_sidx = -1;
  bit clear_q = 1'b0;
  bit held_q = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && pair_valid) last_sidx = longint'(pair_sidx);
    if (active && rst_n === 1'b1) begin
      if (early_held && !held_q) begin
        put(STAGE_SEQ, cycle, SEQ_EARLY_HELD, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, last_sidx);
      end
      if (frame_start) begin
        put(STAGE_SEQ, cycle, SEQ_CANDIDATE, coarse, period, frame_early, 0, 0, 0, 0, 0, 0, 0,
            last_sidx);
      end
      if (false_alarm) begin
        put(STAGE_SEQ, cycle, SEQ_FALSE_ALARM, 0, 0, frame_slipped, 0, 0, 0, 0, 0, 0, 0, last_sidx);
      end
      if (hdr_valid) begin
        put(STAGE_SEQ, cycle, SEQ_HEADER, 0, 0, 0, hdr.status, 0, 0, hdr.status == HDR_OK,
            hdr.constellation, hdr.num_data, 0, last_sidx);
      end
      if (frame_end) begin
        put(STAGE_SEQ, cycle, SEQ_FRAME_END, frame_stop, period, 0, 0, sym, 0, 0, 0, 0, 0,
            last_sidx);
      end
      if (overrun_cut) begin
        put(STAGE_SEQ, cycle, SEQ_OVERRUN_CUT, 0, 0, 0, END_CUT_OVERRUN, cut_sym, 0, 0, 0, 0, 0,
            last_sidx);
      end
      if (frame_lost) begin
        put(STAGE_SEQ, cycle, SEQ_HOLDOVER_CUT, end_limit - 1, 0, 0, END_LOST_LOCK, cut_sym, 0, 0,
            0, 0, 0, last_sidx);
      end
      if (overrun) put(STAGE_SEQ, cycle, SEQ_OVERRUN, 0, 0, 0, 0, sym, 0, 0, 0, 0, 0, last_sidx);
      if (pass_done) begin
        put(STAGE_SEQ, cycle, SEQ_PASS_DONE, 0, 0, 0, 0, 0, pass_slot, 0, 0, 0, 0, last_sidx);
      end
      if (close_req) begin
        put(STAGE_SEQ, cycle, SEQ_CLOSE_REQ, 0, 0, 0, close_status, 0, 0, 0, 0, 0, frame_open,
            last_sidx);
      end
      if (close_done)
        put(STAGE_SEQ, cycle, SEQ_CLOSE_DONE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, last_sidx);
      if (sym_out) put(STAGE_SEQ, cycle, SEQ_SYM_OUT, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, last_sidx);
      if (clear && !clear_q)
        put(STAGE_SEQ, cycle, SEQ_CLEAR, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, last_sidx);
      if (hold_take) begin
        put(STAGE_SEQ, cycle, SEQ_HOLD_TAKE, det_position, 0, 0, 0, sym, 0, 0, 0, 0, 0, last_sidx);
      end
    end
    clear_q = clear === 1'b1;
    held_q  = early_held === 1'b1;
    if (rst_n !== 1'b1) last_sidx = -1;
  end

endmodule

module lgn_stage_lock_probe
  import lgn_pkg::*;
  import lgn_stage_pkg::*;
#(
    parameter int unsigned RUN_COUNT_W = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pair_valid,
    input logic        [     SIDX_W-1:0] pair_sidx,
    input lock_state_e                   state,
    input logic                          loss,
    input logic                          mark_valid,
    input logic                          mark_bad,
    input logic                          mark_jump,
    input logic        [RUN_COUNT_W-1:0] bad_count,
    input logic        [RUN_COUNT_W-1:0] good_count,
    input logic        [RUN_COUNT_W-1:0] bad_limit,
    input logic                          header_failed,
    input logic                          power_loss,
    input logic                          slipped,
    input logic                          frame_missing,
    input logic                          late_bad,
    input logic                          relock,
    input logic                          transmission_end,
    input logic                          linked,
    input logic                          watch
);

  longint cycle = 0;
  longint last_sidx = -1;
  bit linked_q = 1'b0;
  bit watch_q = 1'b0;
  int cause;

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && pair_valid) last_sidx = longint'(pair_sidx);
    if (active && rst_n === 1'b1) begin
      if (loss) begin
        cause = 0;
        if (mark_valid && mark_bad && (RUN_COUNT_W'(bad_count + 1'b1) >= bad_limit))
          cause |= CAUSE_BAD_RUN;
        if (mark_valid && mark_jump) cause |= CAUSE_JUMP;
        if (header_failed) cause |= CAUSE_HEADER;
        if (power_loss) cause |= CAUSE_POWER;
        if (slipped) cause |= CAUSE_SLIP;
        if (frame_missing) cause |= CAUSE_MISSED;
        if (late_bad) cause |= CAUSE_LATE_BAD;
        put(STAGE_SUPERVISOR, cycle, SUP_LOSS, cause, state, bad_count, good_count, last_sidx);
      end
      if (relock)
        put(STAGE_SUPERVISOR, cycle, SUP_RELOCK, 0, state, bad_count, good_count, last_sidx);
      if (transmission_end && linked && !loss) begin
        put(STAGE_SUPERVISOR, cycle, SUP_RELEASE, 0, state, bad_count, good_count, last_sidx);
      end
      if (linked && !linked_q) begin
        put(STAGE_SUPERVISOR, cycle, SUP_HELD, 0, state, bad_count, good_count, last_sidx);
      end
      if (watch != watch_q) begin
        put(STAGE_SUPERVISOR, cycle, watch ? SUP_WATCH : SUP_WATCH_STOP, 0, state, bad_count,
            good_count, last_sidx);
      end
    end
    linked_q = linked === 1'b1;
    watch_q  = watch === 1'b1;
    if (rst_n !== 1'b1) last_sidx = -1;
  end

endmodule

bind lgn_cofdm_rx lgn_stage_probe #(
    .NUM_ANT(NA)
) u_stage_probe (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .pair_valid       (pair_valid),
    .pair             (pair_tagged),
    .pair_sidx        (pair_sidx),
    .gain_update      (gain_update),
    .gain_code        (gain_code),
    .search_log2n     (search_log2n),
    .det_valid        (det_valid),
    .det_ready        (det_ready),
    .det              (det),
    .search_req_valid (search_req_valid),
    .search_req_ready (search_req_ready),
    .search_slot      (search_slot),
    .search_ctx       (search_ctx),
    .search_done_valid(search_done_valid),
    .search_done      (search_done),
    .xcorr_req_valid  (xcorr_req_valid),
    .xcorr_req_ready  (xcorr_req_ready),
    .xcorr_req        (xcorr_req),
    .xcorr_rsp_valid  (xcorr_rsp_valid),
    .xcorr_rsp        (xcorr_rsp),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job              (job),
    .fft_out_valid    (fft_out_valid),
    .fft_out          (fft_out),
    .fft_out_job      (fft_out_job),
    .fft_done_valid   (fft_done_valid),
    .fft_done         (fft_done),
    .desc_wr_valid    (desc_wr_valid),
    .desc_wr_slot     (desc_wr_slot),
    .desc_wr          (desc_wr),
    .pass_valid       (pass_valid),
    .pass_ready       (pass_ready),
    .pass             (pass),
    .report_valid     (report_valid),
    .report           (report),
    .chest_req_valid  (chest_req_valid),
    .chest_req_ready  (chest_req_ready),
    .chest_req        (chest_req),
    .time_interp      (rx_cfg.time_interp),
    .window_move_valid(window_move_valid),
    .window_move_later(window_move_later),
    .lock_state       (lock_state),
    .event_valid      (event_valid),
    .event_entry      (event_entry),
    .cnt_inc          (cnt_inc)
);

bind lgn_preamble_detector lgn_stage_detect_probe #(
    .ACC_W(ACC_W),
    .RUN_W(RUN_W),
    .SUM_W(SUM_W)
) u_stage_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .metric_valid(metric_valid),
    .metric_above(metric_above),
    .metric_full (metric_full),
    .metric_blank(metric_blank),
    .metric_re   (metric_re),
    .metric_im   (metric_im),
    .metric_sidx (metric_sidx),
    .run_end     (run_end),
    .run_start   (run_start),
    .run_len     (run_len),
    .used_len    (used_len),
    .run_re      (run_re),
    .run_im      (run_im),
    .found_valid (found_valid),
    .found       (found),
    .fifo_full   (fifo_full)
);

bind lgn_nco lgn_stage_nco_probe u_stage_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .advance     (advance),
    .in_valid    (in_valid),
    .valid_p2    (valid_p2),
    .beat_p2     (beat_p2),
    .phase_next  (phase_next),
    .base_p2     (base_p2),
    .freq_p2     (freq_p2),
    .freq_q      (freq_q),
    .anchor_index(anchor_index),
    .anchor_phase(anchor_phase),
    .apply_track (apply_track),
    .track_delta (track_delta),
    .set_valid   (set_valid),
    .shift_valid (shift_valid),
    .track_valid (track_valid),
    .track_error (track_error)
);

bind lgn_fft lgn_stage_fft_probe u_stage_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .advance       (advance),
    .take          (take),
    .block_start   (block_start),
    .block_ant     (block_ant),
    .block_exponent(block_exponent),
    .block_job     (block_job),
    .in            (in),
    .out_data      (chain_data[0]),
    .out_sat       (chain_sat[0])
);

bind lgn_reestimator lgn_stage_pass_probe #(
    .NUM_ANT(NA)
) u_stage_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .pass_valid   (pass_valid),
    .pass_ready   (pass_ready),
    .pass         (pass),
    .join_fire    (join_fire),
    .sym          (head_info.beat.sym),
    .carrier      (head_info.beat.carrier),
    .pilot        (head_info.beat.pilot),
    .estimate     (chest_head),
    .y            (join_y),
    .y_exponent   (head_info.exponent),
    .demap_fire   (demap_valid && demap_ready),
    .demap_final  (demap_tag.beat.final_pass && !demap_tag.beat.signaling),
    .demap_last   (demap_tag.beat.last_carrier),
    .out_enter    (demap_valid && to_output && out_fifo_ready),
    .out_sym      (demap_tag.beat.sym),
    .out_carrier  (demap_tag.beat.carrier),
    .out_saturated(demap_saturated)
);

bind lgn_sequencer lgn_stage_seq_probe #(
    .PERIOD_W(PERIOD_W)
) u_stage_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .pair_valid   (pair_valid),
    .pair_sidx    (pair_sidx),
    .frame_start  (frame_start),
    .coarse       (coarse),
    .period       (period),
    .frame_early  (frame_early),
    .frame_slipped(frame_slipped),
    .false_alarm  (false_alarm),
    .hdr_valid    (hdr_valid),
    .hdr          (hdr),
    .frame_end    (frame_end),
    .frame_stop   (frame_stop),
    .sym          (sym),
    .overrun_cut  (overrun_cut),
    .frame_lost   (frame_lost),
    .cut_sym      (cut_sym),
    .end_limit    (end_limit),
    .hold_take    (hold_take),
    .det_position (det.position),
    .overrun      (overrun),
    .pass_done    (pass_done),
    .pass_slot    (pass.slot),
    .close_req    (close_req),
    .close_status (close_status),
    .close_done   (close_done),
    .frame_open   (frame_open),
    .sym_out      (sym_out),
    .early_held   (state == S_XC_HOLD)
);

bind lgn_lock_supervisor lgn_stage_lock_probe #(
    .RUN_COUNT_W(RUN_COUNT_W)
) u_stage_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .pair_valid      (pair_valid),
    .pair_sidx       (pair_sidx),
    .state           (state),
    .loss            (loss),
    .mark_valid      (mark_valid_q),
    .mark_bad        (mark_bad_q),
    .mark_jump       (mark_jump_q),
    .bad_count       (bad_count),
    .good_count      (good_count),
    .bad_limit       (bad_limit),
    .header_failed   (header_failed),
    .power_loss      (power_loss),
    .slipped         (slipped),
    .frame_missing   (frame_missing),
    .late_bad        (late_bad),
    .relock          (relock),
    .transmission_end(transmission_end),
    .linked          (linked),
    .watch           (watch)
);
