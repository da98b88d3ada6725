module lgn_cofdm_rx
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input  logic [CFG.num_ant-1:0]                 s_axis_tvalid,
    output logic [CFG.num_ant-1:0]                 s_axis_tready,
    input  logic [CFG.num_ant-1:0][IN_TDATA_W-1:0] s_axis_tdata,

    output logic [CFG.num_ant-1:0][GAIN_W-1:0] gain_code,
    output logic [CFG.num_ant-1:0]             gain_update,

    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [OUT_TDATA_W-1:0] m_axis_tdata,
    output logic [OUT_TUSER_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic irq
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned POWER_RUN_W = 12;
  localparam int unsigned PILOT_SPACING = 12;

  // reset
  logic rst_sync_n;
  logic rst_early_n;
  logic clear;
  logic clear_next;

  lgn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_out_n  (rst_sync_n),
      .rst_early_n(rst_early_n)
  );

  // registers
  rx_cfg_t                        rx_cfg;
  rx_status_t                     rx_status;
  logic                           clear_req;
  logic                           hdr_valid;
  hdr_result_t                    hdr_result;
  logic        [NUM_COUNTERS-1:0] cnt_inc;
  logic        [NUM_COUNTERS-1:0] unit_cnt_inc;
  logic                           event_valid;
  event_t                         event_entry;
  logic                           cfg_error;

  lgn_regs #(
      .CFG         (CFG),
      .rx_cfg_t    (rx_cfg_t),
      .rx_status_t (rx_status_t),
      .hdr_result_t(hdr_result_t),
      .event_t     (event_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .cfg        (rx_cfg),
      .clear_req  (clear_req),
      .status     (rx_status),
      .hdr_valid  (hdr_valid),
      .hdr        (hdr_result),
      .cnt_inc    (cnt_inc),
      .event_valid(event_valid),
      .event_entry(event_entry),
      .irq        (irq)
  );

  // input pairing
  logic               pair_valid;
  pair_t              pair_raw;
  logic  [SIDX_W-1:0] pair_sidx;
  logic               skew_error;

  lgn_input_pair #(
      .CFG   (CFG),
      .pair_t(pair_t)
  ) u_input_pair (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .rst_early_n  (rst_early_n),
      .clear        (clear),
      .clear_next   (clear_next),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .pair_valid   (pair_valid),
      .pair         (pair_raw),
      .pair_sidx    (pair_sidx),
      .skew_error   (skew_error)
  );

  // agc, one loop per antenna
  logic                            agc_freeze;
  logic                            agc_step_enable;
  logic                            det_busy;
  logic  [NA-1:0]                  agc_blank;
  logic  [NA-1:0][     GAIN_W-1:0] agc_tag;
  logic  [NA-1:0]                  agc_level_valid;
  logic  [NA-1:0][AGC_LEVEL_W-1:0] agc_level;
  logic  [NA-1:0][AGC_LEVEL_W-1:0] agc_peak;
  pair_t                           pair_tagged;

  for (genvar a = 0; a < NA; a++) begin : g_agc
    lgn_agc #(
        .CFG   (CFG),
        .cplx_t(cplx_t)
    ) u_agc (
        .clk         (clk),
        .rst_n       (rst_sync_n),
        .clear       (clear),
        .cfg         (rx_cfg.agc),
        .sample_valid(pair_valid),
        .sample      (pair_raw.sample[a]),
        .freeze      (agc_freeze || det_busy),
        .step_enable (agc_step_enable),
        .gain_code   (gain_code[a]),
        .gain_update (gain_update[a]),
        .tag         (agc_tag[a]),
        .blank       (agc_blank[a]),
        .level_valid (agc_level_valid[a]),
        .level       (agc_level[a]),
        .peak        (agc_peak[a])
    );
  end

  always_comb begin
    pair_tagged = pair_raw;
    pair_tagged.tag = '0;
    for (int a = 0; a < NA; a++) begin
      pair_tagged.tag[a] = agc_tag[a];
    end
  end

  // sample buffer
  logic                      tap_valid;
  pair_t                     tap_cur;
  pair_t                     tap_half;
  pair_t                     tap_full;
  logic        [ SIDX_W-1:0] tap_sidx;
  logic        [LOG2N_W-1:0] tap_log2n;
  logic        [LOG2N_W-1:0] search_log2n;
  guard_e                    search_guard;

  logic                      buf_req_valid;
  logic                      buf_req_ready;
  burst_req_t                buf_req;
  logic                      buf_beat_valid;
  logic                      buf_beat_ready;
  burst_beat_t               buf_beat;
  logic                      overrun;

  lgn_sample_buffer #(
      .CFG         (CFG),
      .pair_t      (pair_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t)
  ) u_sample_buffer (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rst_early_n    (rst_early_n),
      .clear_next     (clear_next),
      .wr_valid       (pair_valid),
      .wr_pair        (pair_tagged),
      .wr_sidx        (pair_sidx),
      .skew_error     (skew_error),
      .log2n          (search_log2n),
      .tap_valid      (tap_valid),
      .tap_cur        (tap_cur),
      .tap_half       (tap_half),
      .tap_full       (tap_full),
      .tap_sidx       (tap_sidx),
      .tap_log2n      (tap_log2n),
      .burst_req_valid(buf_req_valid),
      .burst_req_ready(buf_req_ready),
      .burst_req      (buf_req),
      .burst_valid    (buf_beat_valid),
      .burst_ready    (buf_beat_ready),
      .burst          (buf_beat),
      .overrun        (overrun)
  );

  // burst request arbitration, fft first
  logic       fft_req_valid;
  logic       fft_req_ready;
  burst_req_t fft_req;
  logic       xc_req_valid;
  logic       xc_req_ready;
  burst_req_t xc_req;

  lgn_burst_arbiter #(
      .burst_req_t(burst_req_t)
  ) u_burst_arbiter (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .clear    (clear),
      .a_valid  (fft_req_valid),
      .a_ready  (fft_req_ready),
      .a_req    (fft_req),
      .b_valid  (xc_req_valid),
      .b_ready  (xc_req_ready),
      .b_req    (xc_req),
      .out_valid(buf_req_valid),
      .out_ready(buf_req_ready),
      .out_req  (buf_req)
  );

  // preamble detector
  det_cfg_t    det_cfg;
  logic        det_run;
  logic        det_valid;
  logic        det_ready;
  detect_t     det;
  logic        xcorr_req_valid;
  logic        xcorr_req_ready;
  xcorr_req_t  xcorr_req;
  logic        xcorr_rsp_valid;
  xcorr_rsp_t  xcorr_rsp;
  logic        xc_beat_valid;
  logic        xc_beat_ready;
  burst_beat_t xc_beat;

  assign det_cfg = rx_cfg.det;

  lgn_preamble_detector #(
      .CFG         (CFG),
      .pair_t      (pair_t),
      .detect_t    (detect_t),
      .xcorr_req_t (xcorr_req_t),
      .xcorr_rsp_t (xcorr_rsp_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t)
  ) u_preamble_detector (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .clear          (clear),
      .cfg            (det_cfg),
      .enable         (rx_cfg.enable && det_run),
      .log2n          (search_log2n),
      .guard          (search_guard),
      .blank          (|agc_blank),
      .agc_target     (rx_cfg.agc.target),
      .tap_valid      (tap_valid),
      .tap_cur        (tap_cur),
      .tap_half       (tap_half),
      .tap_full       (tap_full),
      .tap_sidx       (tap_sidx),
      .tap_log2n      (tap_log2n),
      .busy           (det_busy),
      .det_valid      (det_valid),
      .det_ready      (det_ready),
      .det            (det),
      .xcorr_req_valid(xcorr_req_valid),
      .xcorr_req_ready(xcorr_req_ready),
      .xcorr_req      (xcorr_req),
      .xcorr_rsp_valid(xcorr_rsp_valid),
      .xcorr_rsp      (xcorr_rsp),
      .burst_req_valid(xc_req_valid),
      .burst_req_ready(xc_req_ready),
      .burst_req      (xc_req),
      .burst_valid    (xc_beat_valid),
      .burst_ready    (xc_beat_ready),
      .burst          (xc_beat)
  );

  // frequency recovery
  logic                        cfo_set_valid;
  detect_t                     cfo_set;
  logic                        search_req_valid;
  logic                        search_req_ready;
  logic          [ SLOT_W-1:0] search_slot;
  frame_ctx_t                  search_ctx;
  logic                        search_done_valid;
  int_cfo_t                    search_done;
  logic                        fft_beat_in_valid;
  logic                        fft_beat_in_ready;
  logic                        fft_in_held;
  logic                        fft_hold;
  burst_beat_t                 fft_beat_in;
  logic                        fft_beat_clip;
  logic                        rd_b_valid;
  logic                        rd_b_ready;
  symbuf_req_t                 rd_b;
  logic                        rsp_b_valid;
  symbuf_rsp_t                 rsp_b;
  logic                        report_valid;
  pilot_report_t               report;
  logic                        track_enable;
  logic signed   [PHASE_W-1:0] cfo_word;

  lgn_freq_recovery #(
      .CFG           (CFG),
      .burst_beat_t  (burst_beat_t),
      .detect_t      (detect_t),
      .int_cfo_t     (int_cfo_t),
      .pilot_report_t(pilot_report_t),
      .symbuf_req_t  (symbuf_req_t),
      .symbuf_rsp_t  (symbuf_rsp_t),
      .frame_ctx_t   (frame_ctx_t)
  ) u_freq_recovery (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .clear            (clear),
      .cfo_init         (rx_cfg.cfo_init),
      .track_gain       (rx_cfg.track_gain),
      .set_valid        (cfo_set_valid),
      .set              (cfo_set),
      .in_valid         (buf_beat_valid),
      .in_ready         (buf_beat_ready),
      .in               (buf_beat),
      .clip_level       (rx_cfg.agc.clip_level),
      .fft_valid        (fft_beat_in_valid),
      .fft_ready        (fft_beat_in_ready && !fft_in_held),
      .fft              (fft_beat_in),
      .fft_clip         (fft_beat_clip),
      .xcorr_valid      (xc_beat_valid),
      .xcorr_ready      (xc_beat_ready),
      .xcorr            (xc_beat),
      .search_req_valid (search_req_valid),
      .search_req_ready (search_req_ready),
      .search_slot      (search_slot),
      .search_ctx       (search_ctx),
      .search_done_valid(search_done_valid),
      .search_done      (search_done),
      .rd_valid         (rd_b_valid),
      .rd_ready         (rd_b_ready),
      .rd               (rd_b),
      .rsp_valid        (rsp_b_valid),
      .rsp              (rsp_b),
      .track_enable     (track_enable),
      .report_valid     (report_valid),
      .report           (report),
      .cfo              (cfo_word)
  );

  // An early data job stops before the last beat of its antenna-0 block until its slot is taken.
  // The pipeline then holds no output of the job, because its latency exceeds N - 1 beats.
  assign fft_in_held = fft_hold && fft_beat_in.last && !fft_beat_in.ant;

  // fft
  logic      job_valid;
  logic      job_ready;
  fft_job_t  job;
  logic      fft_out_valid;
  fft_beat_t fft_out;
  fft_job_t  fft_out_job;
  logic      fft_done_valid;
  fft_done_t fft_done;
  logic      fft_sat;

  lgn_fft #(
      .CFG         (CFG),
      .fft_job_t   (fft_job_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t),
      .fft_beat_t  (fft_beat_t),
      .fft_done_t  (fft_done_t)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .clear_next     (clear_next),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .burst_req_valid(fft_req_valid),
      .burst_req_ready(fft_req_ready),
      .burst_req      (fft_req),
      .in_valid       (fft_beat_in_valid && !fft_in_held),
      .in_ready       (fft_beat_in_ready),
      .in             (fft_beat_in),
      .in_clip        (fft_beat_clip),
      .out_valid      (fft_out_valid),
      .out            (fft_out),
      .out_job        (fft_out_job),
      .done_valid     (fft_done_valid),
      .done           (fft_done),
      .saturated      (fft_sat)
  );

  // symbol buffer
  logic                        desc_wr_valid;
  logic        [   SLOT_W-1:0] desc_wr_slot;
  slot_desc_t                  desc_wr;
  slot_desc_t  [NUM_SLOTS-1:0] desc;
  logic        [NUM_SLOTS-1:0] slot_busy;
  logic                        rd_a_valid;
  logic                        rd_a_ready;
  symbuf_req_t                 rd_a;
  logic                        rsp_a_valid;
  symbuf_rsp_t                 rsp_a;

  lgn_symbol_buffer #(
      .CFG           (CFG),
      .fft_beat_t    (fft_beat_t),
      .fft_job_t     (fft_job_t),
      .fft_done_t    (fft_done_t),
      .slot_desc_t   (slot_desc_t),
      .pilot_report_t(pilot_report_t),
      .symbuf_req_t  (symbuf_req_t),
      .symbuf_rsp_t  (symbuf_rsp_t)
  ) u_symbol_buffer (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .clear_next   (clear_next),
      .wr_valid     (fft_out_valid),
      .wr           (fft_out),
      .wr_job       (fft_out_job),
      .done_valid   (fft_done_valid),
      .done         (fft_done),
      .report_valid (report_valid),
      .report       (report),
      .desc_wr_valid(desc_wr_valid),
      .desc_wr_slot (desc_wr_slot),
      .desc_wr      (desc_wr),
      .desc         (desc),
      .slot_busy    (slot_busy),
      .rd_a_valid   (rd_a_valid),
      .rd_a_ready   (rd_a_ready),
      .rd_a         (rd_a),
      .rsp_a_valid  (rsp_a_valid),
      .rsp_a        (rsp_a),
      .rd_b_valid   (rd_b_valid),
      .rd_b_ready   (rd_b_ready),
      .rd_b         (rd_b),
      .rsp_b_valid  (rsp_b_valid),
      .rsp_b        (rsp_b)
  );

  // frame cut from the sequencer
  logic                    frame_cut_valid;
  logic                    frame_cut_bank;
  logic        [SYM_W-1:0] frame_cut_sym;

  // pilot estimator
  logic                    level_step;
  logic                    level_step_bank;
  logic                    window_move_valid;
  logic                    window_move_later;
  logic                    chest_req_valid;
  logic                    chest_req_ready;
  chest_req_t              chest_req;
  logic                    chest_valid;
  logic                    chest_ready;
  chest_beat_t             chest;

  lgn_pilot_estimator #(
      .CFG           (CFG),
      .fft_beat_t    (fft_beat_t),
      .fft_job_t     (fft_job_t),
      .fft_done_t    (fft_done_t),
      .chest_req_t   (chest_req_t),
      .chest_beat_t  (chest_beat_t),
      .pilot_report_t(pilot_report_t),
      .int_cfo_t     (int_cfo_t),
      .xcorr_rsp_t   (xcorr_rsp_t)
  ) u_pilot_estimator (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .clear            (clear),
      .time_interp      (rx_cfg.time_interp),
      .snr_low          (rx_cfg.lock.snr_low),
      .phase_jump       (rx_cfg.lock.phase_jump),
      .fft_valid        (fft_out_valid),
      .fft              (fft_out),
      .fft_job          (fft_out_job),
      .fft_done_valid   (fft_done_valid),
      .fft_done         (fft_done),
      .int_cfo_valid    (search_done_valid),
      .int_cfo          (search_done),
      .xcorr_valid      (xcorr_rsp_valid),
      .xcorr            (xcorr_rsp),
      .cut_valid        (frame_cut_valid),
      .cut_bank         (frame_cut_bank),
      .cut_sym          (frame_cut_sym),
      .level_step       (level_step),
      .level_step_bank  (level_step_bank),
      .chest_req_valid  (chest_req_valid),
      .chest_req_ready  (chest_req_ready),
      .chest_req        (chest_req),
      .chest_valid      (chest_valid),
      .chest_ready      (chest_ready),
      .chest            (chest),
      .report_valid     (report_valid),
      .report           (report),
      .window_move_valid(window_move_valid),
      .window_move_later(window_move_later)
  );

  // pass pipeline
  logic      pass_valid;
  logic      pass_ready;
  pass_req_t pass;
  logic      pass_done;
  logic      llr_valid;
  logic      llr_ready;
  llr_beat_t llr;
  logic      soft_valid;
  logic      soft_ready;
  hdr_soft_t soft_bit;
  logic      llr_sat;

  lgn_reestimator #(
      .CFG         (CFG),
      .pass_req_t  (pass_req_t),
      .chest_req_t (chest_req_t),
      .chest_beat_t(chest_beat_t),
      .symbuf_req_t(symbuf_req_t),
      .symbuf_rsp_t(symbuf_rsp_t),
      .llr_beat_t  (llr_beat_t),
      .hdr_soft_t  (hdr_soft_t)
  ) u_reestimator (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .clear_next     (clear_next),
      .iterations     (rx_cfg.iterations),
      .pass_valid     (pass_valid),
      .pass_ready     (pass_ready),
      .pass           (pass),
      .pass_done      (pass_done),
      .chest_req_valid(chest_req_valid),
      .chest_req_ready(chest_req_ready),
      .chest_req      (chest_req),
      .chest_valid    (chest_valid),
      .chest_ready    (chest_ready),
      .chest          (chest),
      .rd_valid       (rd_a_valid),
      .rd_ready       (rd_a_ready),
      .rd             (rd_a),
      .rsp_valid      (rsp_a_valid),
      .rsp            (rsp_a),
      .out_valid      (llr_valid),
      .out_ready      (llr_ready),
      .out            (llr),
      .soft_valid     (soft_valid),
      .soft_ready     (soft_ready),
      .soft_bit       (soft_bit),
      .llr_saturated  (llr_sat)
  );

  // header decoder
  logic       hdr_start;
  frame_ctx_t hdr_ctx;

  lgn_header_decoder #(
      .hdr_soft_t  (hdr_soft_t),
      .hdr_result_t(hdr_result_t),
      .frame_ctx_t (frame_ctx_t)
  ) u_header_decoder (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .clear       (clear),
      .start       (hdr_start),
      .ctx         (hdr_ctx),
      .soft_valid  (soft_valid),
      .soft_ready  (soft_ready),
      .soft_bit    (soft_bit),
      .result_valid(hdr_valid),
      .result      (hdr_result)
  );

  // output
  logic        [LOG2N_W-1:0] out_log2n;
  logic                      close_req;
  end_status_e               close_status;
  logic                      close_done;
  logic                      frame_open;
  logic                      frame_sent;

  lgn_output #(
      .CFG       (CFG),
      .llr_beat_t(llr_beat_t)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .clear_next   (clear_next),
      .in_valid     (llr_valid),
      .in_ready     (llr_ready),
      .in           (llr),
      .frame_log2n  (out_log2n),
      .close_req    (close_req),
      .close_status (close_status),
      .close_done   (close_done),
      .frame_open   (frame_open),
      .frame_sent   (frame_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // lock supervisor
  lock_state_e                    lock_state;
  logic                           last_bad;
  logic                           lock_released;
  logic                           quiet_valid;
  logic        [      SIDX_W-1:0] quiet_until;
  logic                           sym_out;
  logic                           seq_frame_start;
  logic        [ POWER_RUN_W-1:0] seq_frame_period;
  logic        [ POWER_RUN_W-1:0] seq_search_period;
  logic                           seq_frame_end_update;
  logic                           seq_frame_end;
  logic                           seq_frame_lost;
  logic                           seq_frame_early;
  logic                           seq_frame_intrude;
  logic                           seq_frame_moved;
  logic                           seq_candidate_taken;
  logic                           seq_candidate_before_end;
  logic                           tail_wait;
  logic                           tail_erase;
  logic                           seq_frame_slipped;
  logic                           seq_frame_refused;
  logic                           seq_window_refused;
  logic        [      SIDX_W-1:0] seq_acq_start;
  logic        [      SIDX_W-1:0] seq_acq_end;
  logic        [      SIDX_W-1:0] seq_acq_late;
  logic                           acq_spoilt;
  logic                           range_spoilt;
  logic        [      SIDX_W-1:0] seq_frame_end_sidx;
  logic        [       SYM_W-1:0] seq_timeline_sym;
  logic                           seq_false_alarm;
  logic                           seq_cut;
  logic        [NUM_COUNTERS-1:0] sup_cnt_inc;
  logic        [NUM_COUNTERS-1:0] seq_cnt_inc;
  logic                           mark_valid;

  // quality marks of data symbols, from their own pilot reports
  assign mark_valid = report_valid && (desc[report.slot].kind == SYM_DATA);

  lgn_lock_supervisor #(
      .CFG         (CFG),
      .hdr_result_t(hdr_result_t),
      .event_t     (event_t),
      .LEVEL_W     (AGC_LEVEL_W),
      .POWER_RUN_W (POWER_RUN_W)
  ) u_lock_supervisor (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .clear               (clear),
      .cfg                 (rx_cfg.lock),
      .period              (seq_frame_period),
      .search_period       (seq_search_period),
      .pair_valid          (pair_valid),
      .pair_sidx           (pair_sidx),
      .level_valid         (agc_level_valid),
      .level               (agc_level),
      .peak                (agc_peak),
      .frame_start         (seq_frame_start),
      .frame_early         (seq_frame_early),
      .frame_intrude       (seq_frame_intrude),
      .frame_moved         (seq_frame_moved),
      .candidate_taken     (seq_candidate_taken),
      .candidate_before_end(seq_candidate_before_end),
      .frame_slipped       (seq_frame_slipped),
      .frame_refused       (seq_frame_refused),
      .window_refused      (seq_window_refused),
      .acq_start           (seq_acq_start),
      .acq_end             (seq_acq_end),
      .acq_late            (seq_acq_late),
      .frame_end_sidx      (seq_frame_end_sidx),
      .frame_end_update    (seq_frame_end_update),
      .frame_end           (seq_frame_end),
      .frame_lost          (seq_frame_lost),
      .false_alarm         (seq_false_alarm),
      .cut                 (seq_cut),
      .cfg_error           (cfg_error),
      .skew_error          (skew_error),
      .hdr_valid           (hdr_valid),
      .hdr                 (hdr_result),
      .timeline_sym        (seq_timeline_sym),
      .mark_valid          (mark_valid),
      .mark_sym            (report.sym),
      .mark_bad            (report.bad),
      .mark_jump           (report.jump),
      .lock_state          (lock_state),
      .last_bad            (last_bad),
      .released            (lock_released),
      .tail_wait           (tail_wait),
      .tail_erase          (tail_erase),
      .range_spoilt        (range_spoilt),
      .acq_spoilt          (acq_spoilt),
      .quiet_valid         (quiet_valid),
      .quiet_until         (quiet_until),
      .cnt_inc             (sup_cnt_inc),
      .event_valid         (event_valid),
      .event_entry         (event_entry)
  );

  // input level of the seeding window against the first data symbol's
  lgn_level_step #(
      .CFG     (CFG),
      .LEVEL_W (AGC_LEVEL_W),
      .PERIOD_W(POWER_RUN_W)
  ) u_level_step (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .clear      (clear),
      .period     (seq_frame_period),
      .frame_start(seq_frame_start),
      .frame_bank (frame_cut_bank),
      .acq_start  (seq_acq_start),
      .acq_end    (seq_acq_end),
      .pair_sidx  (pair_sidx),
      .level_valid(agc_level_valid),
      .level      (agc_level),
      .gain_code  (gain_code),
      .step       (level_step),
      .step_bank  (level_step_bank)
  );

  // sequencer
  lgn_sequencer #(
      .CFG         (CFG),
      .rx_cfg_t    (rx_cfg_t),
      .detect_t    (detect_t),
      .xcorr_req_t (xcorr_req_t),
      .xcorr_rsp_t (xcorr_rsp_t),
      .int_cfo_t   (int_cfo_t),
      .fft_job_t   (fft_job_t),
      .fft_done_t  (fft_done_t),
      .slot_desc_t (slot_desc_t),
      .pass_req_t  (pass_req_t),
      .hdr_result_t(hdr_result_t),
      .frame_ctx_t (frame_ctx_t),
      .PERIOD_W    (POWER_RUN_W)
  ) u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .clear_req           (clear_req),
      .clear               (clear),
      .clear_next          (clear_next),
      .cfg                 (rx_cfg),
      .cfg_error           (cfg_error),
      .pair_valid          (pair_valid),
      .pair_sidx           (pair_sidx),
      .search_log2n        (search_log2n),
      .search_guard        (search_guard),
      .det_run             (det_run),
      .det_valid           (det_valid),
      .det_ready           (det_ready),
      .det                 (det),
      .cfo_set_valid       (cfo_set_valid),
      .cfo_set             (cfo_set),
      .search_req_valid    (search_req_valid),
      .search_req_ready    (search_req_ready),
      .search_slot         (search_slot),
      .search_ctx          (search_ctx),
      .search_done_valid   (search_done_valid),
      .search_done         (search_done),
      .xcorr_req_valid     (xcorr_req_valid),
      .xcorr_req_ready     (xcorr_req_ready),
      .xcorr_req           (xcorr_req),
      .xcorr_rsp_valid     (xcorr_rsp_valid),
      .xcorr_rsp           (xcorr_rsp),
      .track_enable        (track_enable),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job                 (job),
      .fft_done_valid      (fft_done_valid),
      .fft_done            (fft_done),
      .report_valid        (report_valid),
      .report_slot         (report.slot),
      .report_bad          (report.bad),
      .report_slope        (report.slope),
      .report_snr          (report.snr),
      .report_noise_var    (report.noise_var),
      .overrun             (overrun),
      .desc_wr_valid       (desc_wr_valid),
      .desc_wr_slot        (desc_wr_slot),
      .desc_wr             (desc_wr),
      .desc                (desc),
      .slot_busy           (slot_busy),
      .fft_hold            (fft_hold),
      .pass_valid          (pass_valid),
      .pass_ready          (pass_ready),
      .pass                (pass),
      .pass_done           (pass_done),
      .sym_out             (sym_out),
      .hdr_start           (hdr_start),
      .hdr_ctx             (hdr_ctx),
      .hdr_valid           (hdr_valid),
      .hdr                 (hdr_result),
      .holdover            (lock_state == LOCK_HOLDOVER),
      .released            (lock_released),
      .last_bad            (last_bad),
      .tail_wait           (tail_wait),
      .tail_erase          (tail_erase),
      .quiet_valid         (quiet_valid),
      .quiet_until         (quiet_until),
      .move_valid          (window_move_valid),
      .move_late           (window_move_later),
      .skew_error          (skew_error),
      .agc_freeze          (agc_freeze),
      .agc_step_enable     (agc_step_enable),
      .out_log2n           (out_log2n),
      .close_req           (close_req),
      .close_status        (close_status),
      .close_done          (close_done),
      .frame_open          (frame_open),
      .frame_start_q       (seq_frame_start),
      .frame_early_q       (seq_frame_early),
      .frame_intrude_q     (seq_frame_intrude),
      .frame_moved_q       (seq_frame_moved),
      .candidate_taken     (seq_candidate_taken),
      .candidate_before_end(seq_candidate_before_end),
      .frame_slipped_q     (seq_frame_slipped),
      .frame_refused_q     (seq_frame_refused),
      .window_refused_q    (seq_window_refused),
      .acq_start           (seq_acq_start),
      .acq_end             (seq_acq_end),
      .acq_late            (seq_acq_late),
      .acq_spoilt          (acq_spoilt),
      .range_spoilt        (range_spoilt),
      .frame_end_sidx      (seq_frame_end_sidx),
      .frame_end_update    (seq_frame_end_update),
      .frame_period        (seq_frame_period),
      .search_period       (seq_search_period),
      .frame_end_q         (seq_frame_end),
      .frame_lost          (seq_frame_lost),
      .timeline_sym        (seq_timeline_sym),
      .false_alarm_q       (seq_false_alarm),
      .cut                 (seq_cut),
      .frame_cut_valid     (frame_cut_valid),
      .frame_cut_bank      (frame_cut_bank),
      .frame_cut_sym       (frame_cut_sym),
      .counter_inc         (seq_cnt_inc)
  );

  // last data carrier of a symbol taken by the output (carrier K - 2 is never a pilot)
  assign sym_out = llr_valid && llr_ready &&
      (llr.carrier == CARRIER_W'(((3 << out_log2n) >> 2) - 1));

  // counters, the units' own strobes registered here
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      unit_cnt_inc <= '0;
    end else begin
      unit_cnt_inc              <= '0;
      unit_cnt_inc[CNT_SKEW]    <= skew_error;
      unit_cnt_inc[CNT_FFT_SAT] <= fft_sat;
      unit_cnt_inc[CNT_LLR_SAT] <= llr_sat;
    end
  end

  // the output unit registers its frame strobe itself
  always_comb begin
    cnt_inc = sup_cnt_inc | seq_cnt_inc | unit_cnt_inc;
    cnt_inc[CNT_FRAME_OUT] = cnt_inc[CNT_FRAME_OUT] | frame_sent;
  end

  // status
  always_comb begin
    rx_status = '0;
    rx_status.lock_state = lock_state;
    rx_status.cfg_error = cfg_error;
    rx_status.cfo = cfo_word;
    rx_status.snr = report.snr;
    for (int a = 0; a < NA; a++) begin
      rx_status.gain[a] = gain_code[a];
    end
  end

`ifndef SYNTHESIS
  // Output order. Every frame starts at symbol 1, carrier 1 and runs through the data carriers in
  // order, an erased symbol is erased whole, and a closing beat is the next data carrier. Only a
  // datapath reset or skew flush may close a frame in the middle of a symbol.
  logic                        out_take;
  logic                        out_closing;
  end_status_e                 out_status;
  logic        [    SYM_W-1:0] out_sym;
  logic        [CARRIER_W-1:0] out_carrier;
  logic                        out_in_frame;
  logic        [  LOG2N_W-1:0] out_frame_log2n;
  logic        [    SYM_W-1:0] out_next_sym;
  logic        [CARRIER_W-1:0] out_next_carrier;
  logic                        out_symbol_erased;
  logic        [CARRIER_W-1:0] out_last_carrier;
  logic        [  LOG2N_W-1:0] out_log2n_now;

  assign out_take = m_axis_tvalid && m_axis_tready;
  assign out_status = end_status_e'(m_axis_tuser[TUSER_END_LSB+:2]);
  assign out_closing = out_status != END_NORMAL;
  assign out_sym = m_axis_tuser[TUSER_SYM_LSB+:SYM_W];
  assign out_carrier = m_axis_tuser[TUSER_CARRIER_LSB+:CARRIER_W];
  assign out_log2n_now = out_in_frame ? out_frame_log2n : out_log2n;
  assign out_last_carrier = CARRIER_W'(((3 << out_log2n_now) >> 2) - 1);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_in_frame      <= 1'b0;
      out_frame_log2n   <= '0;
      out_next_sym      <= '0;
      out_next_carrier  <= '0;
      out_symbol_erased <= 1'b0;
    end else if (out_take) begin
      out_in_frame      <= !m_axis_tlast;
      out_frame_log2n   <= out_log2n_now;
      out_symbol_erased <= m_axis_tuser[TUSER_ERASE_BIT];
      out_next_sym      <= out_sym;
      out_next_carrier  <= out_carrier + CARRIER_W'(1);
      if ((int'(out_carrier) + 1) % PILOT_SPACING == 3 * (int'(out_sym) % 4)) begin
        out_next_carrier <= out_carrier + CARRIER_W'(2);
      end
      if (out_carrier >= out_last_carrier) begin
        out_next_sym     <= out_sym + 1'b1;
        out_next_carrier <= CARRIER_W'(1);
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_out_frame_start :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && !out_in_frame |->
      m_axis_tuser[TUSER_FSTART_BIT] && !out_closing && out_sym == SYM_W'(1) &&
      out_carrier == CARRIER_W'(1));

  a_out_next_carrier :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && out_in_frame |->
      !m_axis_tuser[TUSER_FSTART_BIT] && out_sym == out_next_sym &&
      out_carrier == out_next_carrier);

  a_out_last_carrier :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && m_axis_tlast &&
      !out_closing |-> out_carrier == out_last_carrier);

  a_out_closing_beat :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && out_closing |->
      m_axis_tlast && m_axis_tuser[TUSER_ERASE_BIT] && m_axis_tdata == '0 &&
      m_axis_tuser[TUSER_CSI_LSB+:CSI_W] == '0);

  a_out_whole_symbols :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && out_closing &&
      out_status != END_CUT_FLUSH |-> out_carrier == CARRIER_W'(1));

  a_out_erasure :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take &&
      m_axis_tuser[TUSER_ERASE_BIT] |-> m_axis_tdata == '0 &&
      m_axis_tuser[TUSER_CSI_LSB+:CSI_W] == '0);

  a_out_erased_whole :
  assert property (@(posedge clk) disable iff (!rst_sync_n) out_take && out_in_frame &&
      !out_closing && out_carrier != CARRIER_W'(1) |->
      m_axis_tuser[TUSER_ERASE_BIT] == out_symbol_erased);

  a_fft_writes_held_slot :
  assert property (@(posedge clk) disable iff (!rst_sync_n || clear)
      fft_out_valid |-> slot_busy[fft_out_job.slot]);

  // a close waits until no data symbol is on its way to the output
  a_close_not_at_first_beat :
  assert property (@(posedge clk) disable iff (!rst_sync_n) close_req |->
      !(llr_valid && llr_ready && llr.frame_start));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
