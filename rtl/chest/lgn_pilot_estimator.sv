module lgn_pilot_estimator
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type fft_beat_t = lgn_pkg::fft_beat_t,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t,
    parameter type chest_req_t = lgn_pkg::chest_req_t,
    parameter type chest_beat_t = lgn_pkg::chest_beat_t,
    parameter type pilot_report_t = lgn_pkg::pilot_report_t,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic          [TIME_INTERP_W-1:0] time_interp,
    input  logic          [       NVAR_W-1:0] snr_low,
    input  logic          [      ANGLE_W-1:0] phase_jump,
    input  logic                              fft_valid,
    input  fft_beat_t                         fft,
    input  fft_job_t                          fft_job,
    input  logic                              fft_done_valid,
    input  fft_done_t                         fft_done,
    input  logic                              int_cfo_valid,
    input  int_cfo_t                          int_cfo,
    input  logic                              xcorr_valid,
    input  xcorr_rsp_t                        xcorr,
    input  logic                              cut_valid,
    input  logic                              cut_bank,
    input  logic          [        SYM_W-1:0] cut_sym,
    input  logic                              level_step,
    input  logic                              level_step_bank,
    input  logic                              chest_req_valid,
    output logic                              chest_req_ready,
    input  chest_req_t                        chest_req,
    output logic                              chest_valid,
    input  logic                              chest_ready,
    output chest_beat_t                       chest,
    output logic                              report_valid,
    output pilot_report_t                     report,
    output logic                              window_move_valid,
    output logic                              window_move_later
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned ADDR_W = $clog2(CFG.n_max / 4);
  localparam int unsigned WORD_W = 2 * NA * ENTRY_W;
  localparam int unsigned ANT_W = $clog2(MAX_ANT);

  // pilot writes and preamble seed
  exponent_t [1:0] exponent_ref;
  logic exponent_ref_valid;
  logic exponent_ref_bank;
  logic signed [EXP_W-1:0] exponent_ref_value;
  logic wr_valid;
  logic wr_bank;
  logic [ADDR_W-1:0] wr_addr;
  logic [WORD_W-1:0] wr_mask;
  logic [WORD_W-1:0] wr_data;
  logic edge_wr_valid;
  logic edge_wr_bank;
  logic [1:0] edge_wr_symbol;
  logic edge_wr_side;
  logic [ANT_W-1:0] edge_wr_ant;
  chan_t edge_wr_value;
  logic report_start;
  logic report_bank;
  logic report_entry;
  logic report_final;
  logic seed_start;
  book_t [1:0] book;
  logic [SYM_W-1:0] report_sym;
  logic [SLOT_W-1:0] report_slot;
  logic [LOG2N_W-1:0] report_log2n;
  logic seed_busy;
  logic seed_out_valid;
  logic seed_out_bank;
  logic [ADDR_W:0] seed_out_column;
  logic [$clog2(MAX_ANT)-1:0] seed_out_ant;
  logic seed_out_counted;
  logic [ADDR_W:0] seed_last_column;
  chan_t seed_out_value;

  lgn_pilot_write #(
      .CFG        (CFG),
      .fft_beat_t (fft_beat_t),
      .fft_job_t  (fft_job_t),
      .int_cfo_t  (int_cfo_t),
      .xcorr_rsp_t(xcorr_rsp_t),
      .fft_done_t (fft_done_t)
  ) u_write (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .fft_valid         (fft_valid),
      .fft               (fft),
      .fft_job           (fft_job),
      .fft_done_valid    (fft_done_valid),
      .fft_done          (fft_done),
      .int_cfo_valid     (int_cfo_valid),
      .int_cfo           (int_cfo),
      .xcorr_valid       (xcorr_valid),
      .xcorr             (xcorr),
      .exponent_ref      (exponent_ref),
      .book              (book),
      .exponent_ref_valid(exponent_ref_valid),
      .exponent_ref_bank (exponent_ref_bank),
      .exponent_ref_value(exponent_ref_value),
      .bank_wr_valid     (wr_valid),
      .bank_wr_bank      (wr_bank),
      .bank_wr_addr      (wr_addr),
      .bank_wr_mask      (wr_mask),
      .bank_wr_data      (wr_data),
      .edge_wr_valid     (edge_wr_valid),
      .edge_wr_bank      (edge_wr_bank),
      .edge_wr_symbol    (edge_wr_symbol),
      .edge_wr_side      (edge_wr_side),
      .edge_wr_ant       (edge_wr_ant),
      .edge_wr_value     (edge_wr_value),
      .report_start      (report_start),
      .report_bank       (report_bank),
      .report_entry      (report_entry),
      .report_sym        (report_sym),
      .report_slot       (report_slot),
      .report_log2n      (report_log2n),
      .report_final      (report_final),
      .seed_busy         (seed_busy),
      .seed_start        (seed_start),
      .seed_out_valid    (seed_out_valid),
      .seed_out_bank     (seed_out_bank),
      .seed_out_column   (seed_out_column),
      .seed_out_ant      (seed_out_ant),
      .seed_out_counted  (seed_out_counted),
      .seed_last_column  (seed_last_column),
      .seed_out_value    (seed_out_value)
  );

  // flatness of the preamble estimate for the choice of time interpolation
  logic   level_valid;
  logic   level_bank;
  logic   level_flat;
  level_t level_value;
  level_t level_curve;

  lgn_pilot_flatness #(
      .CFG(CFG)
  ) u_flatness (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .seed_valid  (seed_out_valid),
      .seed_bank   (seed_out_bank),
      .seed_column (seed_out_column),
      .seed_ant    (seed_out_ant),
      .seed_counted(seed_out_counted),
      .last_column (seed_last_column),
      .seed_value  (seed_out_value),
      .level_valid (level_valid),
      .level_bank  (level_bank),
      .level_flat  (level_flat),
      .level_value (level_value),
      .level_curve (level_curve)
  );

  // reference exponent per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_ref <= '0;
    end else if (exponent_ref_valid) begin
      exponent_ref[exponent_ref_bank] <= exponent_ref_value;
    end
  end

  // edge pilots, by bank, symbol mod 4, side and antenna
  chan_t [1:0][3:0][1:0][MAX_ANT-1:0] edge_value;

  always_ff @(posedge clk) begin
    if (edge_wr_valid) begin
      edge_value[edge_wr_bank][edge_wr_symbol][edge_wr_side][edge_wr_ant] <= edge_wr_value;
    end
  end

  // pilot memory banks, writes first, then the report walk, then the stream
  logic rep_rd_valid;
  logic rep_rd_bank;
  logic [ADDR_W-1:0] rep_rd_addr;
  logic rep_rd_grant;
  logic int_rd_valid;
  logic int_rd_bank;
  logic [ADDR_W-1:0] int_rd_addr;
  logic int_rd_grant;
  logic [1:0][WORD_W-1:0] rd_data;

  always_comb begin
    rep_rd_grant = rep_rd_valid && !(wr_valid && wr_bank == rep_rd_bank);
    int_rd_grant = int_rd_valid && !(wr_valid && wr_bank == int_rd_bank) &&
                   !(rep_rd_valid && rep_rd_bank == int_rd_bank);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic ce;
    logic we;
    logic [ADDR_W-1:0] addr;

    always_comb begin
      we = wr_valid && wr_bank == 1'(b);
      ce = we || (rep_rd_grant && rep_rd_bank == 1'(b)) || (int_rd_grant && int_rd_bank == 1'(b));
      if (we) addr = wr_addr;
      else if (rep_rd_grant && rep_rd_bank == 1'(b)) addr = rep_rd_addr;
      else addr = int_rd_addr;
    end

    lgn_ram_sp #(
        .WORDS(CFG.n_max / 4),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wmask(wr_mask),
        .wdata(wr_data),
        .rdata(rd_data[b])
    );
  end

  // Antennas left out of the frame in each bank, from the jobs snooped. Their pilots of the seed
  // and the signaling symbol were stored before the decision, so every read of the bank takes
  // them as zero.
  logic [1:0][MAX_ANT-1:0] bank_off;
  logic [1:0][WORD_W-1:0] kept_data;
  chan_t [1:0][3:0][1:0][MAX_ANT-1:0] kept_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_off <= '0;
    end else if (clear) begin
      bank_off <= '0;
    end else if (fft_valid) begin
      bank_off[fft_job.ctx.parity] <= fft_job.ctx.ant_off & MAX_ANT'((1 << NA) - 1);
    end
  end

  always_comb begin
    kept_data = rd_data;
    kept_edge = edge_value;
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < NA; a++) begin
        if (bank_off[b][a]) begin
          for (int e = 0; e < 2; e++) kept_data[b][(e*NA+a)*ENTRY_W+:ENTRY_W] = '0;
          for (int q = 0; q < 4; q++) begin
            kept_edge[b][q][0][a] = '0;
            kept_edge[b][q][1][a] = '0;
          end
        end
      end
    end
  end

  // per-symbol report and mark
  logic report_out_bank;
  logic report_out_entry;
  logic signed [ANGLE_W-1:0] report_out_step;
  logic signed [ANGLE_W-1:0] report_out_advance;
  logic report_out_advance_ok;
  logic report_out_level_ok;
  logic report_out_kept;
  level_t report_out_level;
  level_t report_out_residual;
  logic [LOG2N_W-1:0] report_out_log2n;
  logic report_out_final;

  // gap flags of each slot's transform, read by its report
  logic [NUM_SLOTS-1:0][MAX_ANT-1:0] slot_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_gap <= '0;
    end else if (fft_done_valid) begin
      slot_gap[fft_done.slot] <= fft_done.gap;
    end
  end

  lgn_pilot_report #(
      .CFG           (CFG),
      .pilot_report_t(pilot_report_t)
  ) u_report (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .snr_low          (snr_low),
      .phase_jump       (phase_jump),
      .start            (report_start),
      .start_bank       (report_bank),
      .start_entry      (report_entry),
      .start_sym        (report_sym),
      .start_slot       (report_slot),
      .start_log2n      (report_log2n),
      .start_final      (report_final),
      .rd_valid         (rep_rd_valid),
      .rd_bank          (rep_rd_bank),
      .rd_addr          (rep_rd_addr),
      .rd_grant         (rep_rd_grant),
      .rd_data          (kept_data),
      .bank_off         (bank_off),
      .book             (book),
      .slot_gap         (slot_gap),
      .report_valid     (report_valid),
      .report           (report),
      .report_bank      (report_out_bank),
      .report_entry     (report_out_entry),
      .report_step      (report_out_step),
      .report_advance   (report_out_advance),
      .report_advance_ok(report_out_advance_ok),
      .report_level_ok  (report_out_level_ok),
      .report_kept      (report_out_kept),
      .report_level     (report_out_level),
      .report_residual  (report_out_residual),
      .report_log2n     (report_out_log2n),
      .report_final     (report_out_final)
  );

  // A symbol at or past its frame's cut is never delivered, and its window may have been
  // read after the sample buffer overwrote it, so it is booked as a bad symbol.
  logic past_cut;
  logic book_bad;
  logic book_jump;

  assign past_cut  = book[report_out_bank].cut_valid && report.sym >= book[report_out_bank].cut_sym;
  assign book_bad  = report.bad || past_cut;
  assign book_jump = report.jump && !past_cut;

  // pilot memory bookkeeping
  lgn_pilot_book u_book (
      .clk            (clk),
      .rst_n          (rst_n),
      .seed_valid     (seed_start),
      .seed_bank      (exponent_ref_bank),
      .level_valid    (level_valid),
      .level_bank     (level_bank),
      .level_flat     (level_flat),
      .level_value    (level_value),
      .level_curve    (level_curve),
      .cut_valid      (cut_valid),
      .cut_bank       (cut_bank),
      .cut_sym        (cut_sym),
      .step           (level_step),
      .step_bank      (level_step_bank),
      .mark_valid     (report_valid),
      .mark_bank      (report_out_bank),
      .mark_sym       (report.sym),
      .mark_entry     (report_out_entry),
      .mark_bad       (book_bad),
      .mark_jump      (book_jump),
      .mark_kept      (report_out_kept),
      .mark_cpe       (report.cpe),
      .mark_step      (report_out_step),
      .mark_advance   (report_out_advance),
      .mark_advance_ok(report_out_advance_ok && !past_cut),
      .mark_level_ok  (report_valid && report_out_level_ok && !past_cut),
      .mark_level     (report_out_level),
      .mark_residual  (report_out_residual),
      .book           (book)
  );

  // sampling-clock tracking
  drift_t [1:0] drift_rate;
  logic         drift_busy;

  lgn_pilot_timing u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .seed_valid  (seed_start),
      .seed_bank   (exponent_ref_bank),
      .report_valid(report_valid),
      .report_bank (report_out_bank),
      .report_sym  (report.sym),
      .report_bad  (book_bad),
      .report_slope(report.slope),
      .report_log2n(report_out_log2n),
      .report_final(report_out_final),
      .move_valid  (window_move_valid),
      .move_later  (window_move_later),
      .drift_rate  (drift_rate),
      .drift_busy  (drift_busy)
  );

  // estimate stream
  lgn_pilot_interp #(
      .CFG         (CFG),
      .chest_req_t (chest_req_t),
      .chest_beat_t(chest_beat_t)
  ) u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .time_interp (time_interp),
      .req_valid   (chest_req_valid),
      .req_ready   (chest_req_ready),
      .req         (chest_req),
      .exponent_ref(exponent_ref),
      .book        (book),
      .edge_value  (kept_edge),
      .drift_rate  (drift_rate),
      .drift_busy  (drift_busy),
      .rd_valid    (int_rd_valid),
      .rd_bank     (int_rd_bank),
      .rd_addr     (int_rd_addr),
      .rd_grant    (int_rd_grant),
      .rd_data     (kept_data),
      .chest_valid (chest_valid),
      .chest_ready (chest_ready),
      .chest       (chest)
  );

  // checks
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_busy |-> !(fft_valid && fft_job.ctx.parity == exponent_ref_bank && fft_job.kind != SYM_PREAMBLE))
  else $error("pilot beats of the seeded bank arrived before the seed walk ended");
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid && !chest_ready |=> chest_valid && $stable(
      chest
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    cut_valid && !book[cut_bank].cut_valid |-> book[cut_bank].reported < tag_t'({1'b0, cut_sym}))
  else $error("a frame was cut after the pilot report of its cut symbol");

endmodule
