package lgn_tb_pkg;
  import lgn_pkg::*;
  import lgn_tb_regs::*;

  // radio model
  import "DPI-C" function int lgn_model_selftest();
  import "DPI-C" function int lgn_pass_model_selftest(int verbose);
  import "DPI-C" function int lgn_header_model_selftest();
  import "DPI-C" function void lgn_header_model_frame(
    int frame,
    int log2n,
    int guard,
    output int status,
    output int corrected
  );
  import "DPI-C" function void lgn_model_init(
    int seed,
    int num_ant,
    int in_w
  );
  import "DPI-C" function void lgn_model_channel(
    int  ant,
    real snr_db,
    real level_db
  );
  import "DPI-C" function void lgn_model_clear_paths(int ant);
  import "DPI-C" function void lgn_model_add_path(
    int  ant,
    int  delay,
    real gain_db,
    real phase,
    real doppler_hz
  );
  import "DPI-C" function void lgn_model_path_fading(
    int  ant,
    int  path,
    real max_doppler_hz
  );
  import "DPI-C" function void lgn_model_cfo(real cycles_per_sample);
  import "DPI-C" function void lgn_model_gain_stage(
    int delay,
    int settle
  );
  import "DPI-C" function void lgn_model_dropout(
    int ant,
    longint start,
    longint length
  );
  import "DPI-C" function void lgn_model_step(
    int ant,
    longint start,
    real step_db
  );
  import "DPI-C" function void lgn_model_clock_offset(
    real    ppm,
    longint from
  );
  import "DPI-C" function void lgn_model_phase_jump(
    longint start,
    real    degrees
  );
  import "DPI-C" function void lgn_model_burst(
    int     ant,
    longint start,
    longint length,
    real    level_db,
    int     keep_signal
  );
  import "DPI-C" function void lgn_model_slip(
    longint start,
    longint length
  );
  import "DPI-C" function void lgn_model_zeros(
    longint start,
    longint length
  );
  import "DPI-C" function void lgn_model_zeros_ant(
    int ant,
    longint start,
    longint length
  );
  import "DPI-C" function int lgn_model_pair_lost();
  import "DPI-C" function void lgn_model_truncate_last_frame(int sent_data);
  import "DPI-C" function void lgn_model_log(string path);
  import "DPI-C" function void lgn_model_write_record(string path);
  import "DPI-C" function void lgn_model_channel_log(string path);
  import "DPI-C" function void lgn_model_add_gap(int samples);
  import "DPI-C" function void lgn_model_add_partial_preamble(
    int log2n,
    int guard,
    int length,
    int negate_second_half
  );
  import "DPI-C" function int lgn_model_add_frame(
    int log2n,
    int guard,
    int constellation,
    int num_data,
    int header_errors
  );
  import "DPI-C" function void lgn_model_set_gain(
    int ant,
    int code
  );
  import "DPI-C" function void lgn_model_force_gain(
    int ant,
    int code
  );
  import "DPI-C" function void lgn_model_next_pair(
    output int re0,
    output int im0,
    output int re1,
    output int im1
  );
  import "DPI-C" function longint lgn_model_now();
  import "DPI-C" function longint lgn_model_queued_end();
  import "DPI-C" function longint lgn_model_clipped(int ant);
  import "DPI-C" function int lgn_model_num_frames();
  import "DPI-C" function void lgn_model_frame_info(
    int frame,
    output int log2n,
    output int guard,
    output int constellation,
    output int num_data,
    output int frame_count,
    output int header_errors
  );
  import "DPI-C" function longint lgn_model_frame_start(int frame);
  import "DPI-C" function longint lgn_model_frame_end(int frame);
  import "DPI-C" function longint lgn_model_symbol_start(
    int frame,
    int symbol
  );
  import "DPI-C" function int lgn_model_header_bit(
    int frame,
    int index
  );
  import "DPI-C" function int lgn_model_header_length(int frame);
  import "DPI-C" function int lgn_model_data_count(
    int frame,
    int symbol
  );
  import "DPI-C" function int lgn_model_data_carrier(
    int frame,
    int symbol,
    int index
  );
  import "DPI-C" function int lgn_model_data_bits(
    int frame,
    int symbol,
    int index
  );

  import "DPI-C" function void lgn_rx_model_build(
    int num_ant,
    int n_max
  );
  import "DPI-C" function void lgn_rx_model_hardware_reset();
  import "DPI-C" function void lgn_rx_model_iterations(int iterations);
  import "DPI-C" function void lgn_rx_model_clear_counters();
  import "DPI-C" function void lgn_rx_model_register_write(
    longint cycle,
    int address,
    int unsigned data,
    int strobe
  );
  import "DPI-C" function void lgn_rx_model_probe_estimates(int on);
  import "DPI-C" function void lgn_rx_model_port_beat(
    int llr0,
    int llr1,
    int llr2,
    int llr3,
    int llr4,
    int llr5,
    int sym,
    int carrier,
    int csi,
    int constellation,
    int frame_start,
    int erasure,
    int last,
    int end_status,
    longint cycle
  );
  import "DPI-C" function void lgn_rx_model_finish();
  import "DPI-C" function int lgn_rx_model_find_header(int frame_count);
  import "DPI-C" function int lgn_rx_model_header_field(
    int index,
    int which
  );
  import "DPI-C" function longint lgn_rx_model_count(int which);

  localparam int CLOCKS_PER_SAMPLE = 8;

  // input lane format: I in the low half, Q in the high half, sign-extended
  function automatic logic [IN_TDATA_W-1:0] pack_sample(int re, int im);
    logic [IN_LANE_W-1:0] lane_re;
    logic [IN_LANE_W-1:0] lane_im;
    lane_re = IN_LANE_W'(re);
    lane_im = IN_LANE_W'(im);
    return {lane_im, lane_re};
  endfunction

  typedef struct {
    int llr[LLR_LANES];
    int sym;
    int carrier;
    int csi;
    int constellation;
    bit frame_start;
    bit erasure;
    bit last;
    int end_status;
    longint cycle;
  } out_beat_t;

  function automatic out_beat_t decode_beat(logic [OUT_TDATA_W-1:0] tdata,
                                            logic [OUT_TUSER_W-1:0] tuser, logic tlast);
    out_beat_t beat;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      logic signed [LLR_W-1:0] value;
      value = tdata[lane*LANE_W+:LLR_W];
      beat.llr[lane] = int'(value);
    end
    beat.sym = int'(tuser[TUSER_SYM_LSB+:SYM_W]);
    beat.carrier = int'(tuser[TUSER_CARRIER_LSB+:CARRIER_W]);
    beat.csi = int'(tuser[TUSER_CSI_LSB+:CSI_W]);
    beat.constellation = int'(tuser[TUSER_CONST_LSB+:2]);
    beat.frame_start = tuser[TUSER_FSTART_BIT];
    beat.erasure = tuser[TUSER_ERASE_BIT];
    beat.end_status = int'(tuser[TUSER_END_LSB+:2]);
    beat.last = tlast;
    return beat;
  endfunction

  typedef struct {
    int status;
    bit captured;
    int constellation;
    int fft_code;
    int guard;
    int corrected;
    int num_data;
    int frame_count;
    bit info[32 * TB_HDR_INFO_WORDS];
  } hdr_regs_t;

  class channel_cfg;
    rand int snr_db;
    rand int level_db;
    rand int second_delay;
    rand int second_gain_db;
    rand int doppler_hz;
    rand int cfo_milli;
    int min_snr_db = 25;
    int max_snr_db = 25;
    int max_cfo_milli = 450;

    constraint c_snr {snr_db inside {[min_snr_db : max_snr_db]};}
    constraint c_level {level_db inside {[-60 : -40]};}
    int min_echo = 1;
    int max_echo = 2;
    int max_echo_db = -6;
    int echo_db_span = 4;
    constraint c_delay {second_delay inside {[min_echo : max_echo]};}
    constraint c_gain {second_gain_db inside {[max_echo_db - echo_db_span : max_echo_db]};}
    int max_doppler_hz = 0;
    constraint c_doppler {doppler_hz inside {[0 : max_doppler_hz]};}
    constraint c_cfo {cfo_milli inside {[-max_cfo_milli : max_cfo_milli]};}
    // maximum Doppler of the Jakes fading on every path, 0 for none
    int fading_hz = 0;

    function void apply(int num_ant, int log2n);
      void'($value$plusargs("fading=%d", fading_hz));
      for (int ant = 0; ant < num_ant; ant++) begin
        lgn_model_channel(ant, real'(snr_db), real'(level_db));
        lgn_model_clear_paths(ant);
        lgn_model_add_path(ant, 0, 0.0, real'($urandom_range(0, 6283)) / 1000.0, real'(doppler_hz));
        lgn_model_add_path(ant, second_delay, real'(second_gain_db), real'($urandom_range(0, 6283
                           )) / 1000.0, -real'(doppler_hz));
        if (fading_hz > 0)
          for (int path = 0; path < 2; path++) lgn_model_path_fading(ant, path, real'(fading_hz));
      end
      lgn_model_cfo(real'(cfo_milli) / 1000.0 / real'(1 << log2n));
    endfunction

    function string describe();
      return $sformatf(
          "snr %0d dB, level %0d dBFS, echo %0d samples at %0d dB, doppler %0d Hz, fading %0d Hz, cfo %0d/1000 spacing",
          snr_db,
          level_db,
          second_delay,
          second_gain_db,
          doppler_hz,
          fading_hz,
          cfo_milli
      );
    endfunction
  endclass

  typedef struct {
    longint cycle;
    longint sample;
    int ant;
    int code;
  } gain_event_t;

  class radio_driver;
    virtual lgn_in_if vif;
    virtual lgn_ctl_if ctl;
    int num_ant;
    int max_skew = 3;
    int skew_fixed = -1;
    // a muted antenna offers none of its samples
    bit mute[MAX_ANT];
    bit running = 1'b1;
    bit resume_now = 1'b0;
    longint accepted[MAX_ANT];
    longint dropped[MAX_ANT];
    longint slipped = 0;
    longint cycle;
    gain_event_t gain_events[$];

    function new(virtual lgn_in_if vif, virtual lgn_ctl_if ctl, int num_ant);
      this.vif = vif;
      this.ctl = ctl;
      this.num_ant = num_ant;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        accepted[ant] = 0;
        dropped[ant]  = 0;
        mute[ant]     = 0;
      end
      vif.tvalid = '0;
      vif.tdata  = '0;
    endfunction

    // the radio never waits: a sample that finds its lane still busy is lost
    task run();
      bit presented[MAX_ANT];
      bit queued[MAX_ANT];
      int countdown[MAX_ANT];
      logic [IN_TDATA_W-1:0] data[MAX_ANT];
      int phase = 0;
      bit was_reset = 1'b1;
      int re0, im0, re1, im1;

      for (int ant = 0; ant < MAX_ANT; ant++) begin
        presented[ant] = 0;
        queued[ant] = 0;
        countdown[ant] = 0;
      end

      forever begin
        @(posedge vif.clk);
        cycle++;

        if (!ctl.rst_n) was_reset = 1'b1;
        else if (was_reset) begin
          was_reset = 1'b0;
          for (int ant = 0; ant < num_ant; ant++)
          lgn_model_force_gain(ant, int'(vif.gain_code[ant]));
        end

        for (int ant = 0; ant < num_ant; ant++) begin
          if (presented[ant] && vif.tready[ant]) begin
            presented[ant] = 0;
            accepted[ant]++;
          end
          if (ctl.rst_n && vif.gain_update[ant]) begin
            lgn_model_set_gain(ant, int'(vif.gain_code[ant]));
            gain_events.push_back('{cycle, lgn_model_now(), ant, int'(vif.gain_code[ant])});
          end
        end

        // a resume after a pause takes its sample at once
        if (resume_now) begin
          resume_now = 1'b0;
          phase = 0;
        end

        // a slipped pair is made by the radio but never offered
        if (running && phase == 0) lgn_model_next_pair(re0, im0, re1, im1);
        if (running && phase == 0 && lgn_model_pair_lost() != 0) slipped++;
        else if (running && phase == 0) begin
          for (int ant = 0; ant < num_ant; ant++) begin
            if (mute[ant]) continue;
            if (presented[ant] || queued[ant]) dropped[ant]++;
            else begin
              queued[ant] = 1;
              data[ant]   = ant == 0 ? pack_sample(re0, im0) : pack_sample(re1, im1);
              // one skew per run: jitter per sample would break the eight-clock spacing
              if (skew_fixed < 0) skew_fixed = $urandom_range(0, max_skew);
              countdown[ant] = ant == 0 ? 0 : skew_fixed;
            end
          end
        end
        phase = (phase + 1) % CLOCKS_PER_SAMPLE;

        for (int ant = 0; ant < num_ant; ant++) begin
          if (queued[ant] && countdown[ant] == 0) begin
            queued[ant] = 0;
            presented[ant] = 1;
            vif.tdata[ant] <= data[ant];
          end else if (queued[ant]) countdown[ant]--;
          vif.tvalid[ant] <= presented[ant];
        end
      end
    endtask
  endclass

  class apb_driver;
    virtual lgn_apb_if vif;
    std::semaphore bus = new(1);
    int timeout = 64;
    int failures = 0;
    string last_error = "";

    function new(virtual lgn_apb_if vif);
      this.vif = vif;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      vif.abort = 0;
    endfunction

    // starts the setup phase at the next clock edge
    task access (bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                 output logic [APB_DATA_W-1:0] rdata, output bit ok);
      int waited = 0;
      // tests poll the event log while the header checker reads
      bus.get(1);
      @(posedge vif.clk);
      vif.abort <= 0;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? '1 : '0;
      vif.pprot <= '0;
      @(posedge vif.clk);
      vif.penable <= 1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.pready !== 1'b1 && waited < timeout);
      rdata = vif.prdata;
      ok = vif.pready === 1'b1 && vif.pslverr === 1'b0 && (write || !$isunknown(vif.prdata));
      if (vif.pready !== 1'b1) begin
        vif.abort <= 1;
        @(posedge vif.clk);
      end
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      bus.put(1);
      if (!ok) begin
        failures++;
        if (vif.pready !== 1'b1)
          last_error = $sformatf("apb %s of 0x%03h timed out", write ? "write" : "read", addr);
        else if (vif.pslverr !== 1'b0)
          last_error = $sformatf("apb %s of 0x%03h gave pslverr", write ? "write" : "read", addr);
        else last_error = $sformatf("apb read of 0x%03h returned 0x%08h", addr, vif.prdata);
        $display("apb: %s", last_error);
      end
    endtask

    task write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata, output bit ok);
      logic [APB_DATA_W-1:0] unused;
      access (1'b1, addr, wdata, unused, ok);
    endtask

    task read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata, output bit ok);
      access (1'b0, addr, '0, rdata, ok);
    endtask
  endclass

  // every register access of the testbench goes through here
  class reg_access;
    apb_driver apb;

    function new(apb_driver apb);
      this.apb = apb;
    endfunction

    function logic [APB_DATA_W-1:0] cfg_word(int log2n, int guard, int iterations, int time_interp);
      logic [APB_DATA_W-1:0] word = '0;
      word[TB_CFG_LOG2N_LSB+:LOG2N_W] = LOG2N_W'(log2n);
      word[TB_CFG_GUARD_LSB+:2] = 2'(guard);
      word[TB_CFG_ITER_LSB+:PASS_W] = PASS_W'(iterations);
      word[TB_CFG_TIME_INTERP_BIT+:TIME_INTERP_W] = TIME_INTERP_W'(time_interp);
      return word;
    endfunction

    task configure(int log2n, int guard, int iterations, int time_interp, output bit ok);
      bit write_ok;
      bit enable_ok;
      apb.write(TB_REG_CFG, cfg_word(log2n, guard, iterations, time_interp), write_ok);
      apb.write(TB_REG_CTRL, 32'(1) << TB_CTRL_ENABLE_BIT, enable_ok);
      ok = write_ok && enable_ok;
    endtask

    task datapath_reset(output bit ok);
      apb.write(TB_REG_CTRL, (32'(1) << TB_CTRL_ENABLE_BIT) | (32'(1) << TB_CTRL_DP_RESET_BIT), ok);
    endtask

    task read_cfg(output logic [APB_DATA_W-1:0] value, output bit ok);
      apb.read(TB_REG_CFG, value, ok);
    endtask

    task read_header(output hdr_regs_t header, output bit ok);
      logic [APB_DATA_W-1:0] word;
      bit read_ok;
      ok = 1;
      apb.read(TB_REG_HDR_STATUS, word, read_ok);
      ok &= read_ok;
      header.status = int'(word[TB_HDR_STATUS_LSB+:3]);
      header.captured = word[TB_HDR_CAPTURED_BIT];
      header.constellation = int'(word[TB_HDR_CONST_LSB+:2]);
      header.fft_code = int'(word[TB_HDR_FFT_LSB+:2]);
      header.guard = int'(word[TB_HDR_GUARD_LSB+:2]);
      header.corrected = int'(word[TB_HDR_CORRECTED_LSB+:4]);
      header.num_data = int'(word[TB_HDR_NUM_DATA_LSB+:8]);
      apb.read(TB_REG_HDR_FRAME, word, read_ok);
      ok &= read_ok;
      header.frame_count = int'(word[15:0]);
      for (int i = 0; i < TB_HDR_INFO_WORDS; i++) begin
        apb.read(TB_REG_HDR_INFO0 + 12'(4 * i), word, read_ok);
        ok &= read_ok;
        for (int b = 0; b < 32; b++) header.info[32*i+b] = word[b];
      end
    endtask

    // Pops one event log entry, code 15 when the log is empty. The time stamp
    // is read right after every entry, so that the model compares it.
    task read_event(output int code, output int detail, output bit ok);
      logic [APB_DATA_W-1:0] word;
      bit time_ok;
      apb.read(TB_REG_EVENT, word, ok);
      code   = int'(word[3:0]);
      detail = int'(word[15:4]);
      if (!ok || code == 15) return;
      apb.read(TB_REG_EVENT_TIME, word, time_ok);
      ok &= time_ok;
    endtask

    task read_counter(counter_e index, output int value, output bit ok);
      logic [APB_DATA_W-1:0] word;
      apb.read(TB_REG_COUNTER0 + 12'(4 * int'(index)), word, ok);
      value = int'(word);
    endtask
  endclass

  class out_monitor;
    virtual lgn_out_if vif;
    virtual lgn_ctl_if ctl;
    out_beat_t beats[$];
    int ready_duty = 70;
    int stall_per_mille = 1;
    int stall_min = 50;
    int stall_max = 2000;
    int stall_gap = 20_000;
    bit hold = 0;
    longint cycle = 0;
    longint accepted = 0;
    longint last_accept_cycle = 0;
    bit presented_now = 0;
    longint unknown_beats = 0;

    function new(virtual lgn_out_if vif, virtual lgn_ctl_if ctl);
      this.vif   = vif;
      this.ctl   = ctl;
      vif.tready = 0;
    endfunction

    // stalls stay within the absorbed figure: at most one symbol period, and
    // far enough apart for the sample buffer to drain in between
    task run();
      int stall = 0;
      int since_stall = 0;
      bit ready;
      forever begin
        @(posedge vif.clk);
        cycle++;
        presented_now = ctl.rst_n && vif.tvalid === 1'b1;

        // counted here rather than asserted, so that a stream of them stays one line each
        if (presented_now && $isunknown({vif.tdata, vif.tuser, vif.tlast})) begin
          unknown_beats++;
          if (unknown_beats <= 3)
            $display(
                "monitor: beat with unknown bits at clock %0d: tdata %h tuser %h tlast %b",
                cycle,
                vif.tdata,
                vif.tuser,
                vif.tlast
            );
        end
        if (ctl.rst_n && vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          out_beat_t beat;
          beat = decode_beat(vif.tdata, vif.tuser, vif.tlast);
          beat.cycle = cycle;
          beats.push_back(beat);
          accepted++;
          last_accept_cycle = cycle;
        end

        since_stall++;
        if (hold) ready = 0;
        else if (stall > 0) begin
          stall--;
          ready = 0;
          since_stall = 0;
        end else if (since_stall > stall_gap && $urandom_range(0, 999) < stall_per_mille) begin
          stall = $urandom_range(stall_min, stall_max);
          ready = 0;
        end else ready = $urandom_range(0, 99) < ready_duty;
        vif.tready <= ready;
      end
    endtask
  endclass

  class scoreboard;
    int num_ant;
    bit check_bits = 1;
    bit allow_cut = 0;
    bit allow_erasure = 0;
    bit report_bit_errors = 0;

    // per-frame rules of the lock tests: symbols that may leave as erasures,
    // symbols whose bits are not judged, and frames that may end by lost lock
    bit may_erase[int][int];
    bit unjudged[int][int];
    bit may_lose_lock[int];

    // what the output carried: erased symbols and closing beats
    int erased_frame[$];
    int erased_sym[$];
    int closing_frame[$];
    int closing_sym[$];
    int closing_status[$];
    int symbol_erased_beats = 0;
    longint frame_symbol_bits[int][int];
    longint frame_symbol_errors[int][int];
    // wrong bits with |LLR| at or above confident_llr
    longint frame_symbol_confident[int][int];
    int confident_llr = 20;
    // checked bits and wrong bits by |LLR|, for the calibration runs
    longint magnitude_bits[32];
    longint magnitude_errors[32];
    int max_reports = 12;

    int errors = 0;
    string first_error = "";
    int reports = 0;

    int next_frame = 0;
    int current = -1;
    int sym;
    int index;
    int count;
    int num_data;
    int constellation;
    int bits_per_carrier;

    localparam int PROBE_BEATS = 24;
    int probe_left = 0;
    int probe_candidates[$];
    int probe_errors[$];
    int probe_bits = 0;

    int delivered[$];
    int cut_frames[$];
    longint beats = 0;
    longint bit_errors = 0;
    longint bits_checked = 0;
    longint const_bit_errors[3] = '{0, 0, 0};
    int symbol_bit_errors[int];
    int carrier_bit_errors[int];
    longint const_bits_checked[3] = '{0, 0, 0};
    longint erasures = 0;
    real mer_error_sum = 0.0;
    longint mer_count = 0;
    real mer_scale_sum = 0.0;
    longint frame_starts = 0;

    function void error(string text);
      errors++;
      if (first_error == "") first_error = text;
      if (reports < max_reports) begin
        reports++;
        $display("scoreboard: %s", text);
      end
    endfunction

    function void begin_frame(int frame);
      int log2n, guard, frame_count, header_errors;
      lgn_model_frame_info(frame, log2n, guard, constellation, num_data, frame_count,
                           header_errors);
      current = frame;
      sym = 1;
      index = 0;
      count = lgn_model_data_count(frame, 1);
      bits_per_carrier = 2 * (constellation + 1);
    endfunction

    function bit bits_match(int frame, const ref out_beat_t beat);
      int bits = lgn_model_data_bits(frame, 1, 0);
      int log2n, guard, cons, data, frame_count, header_errors;
      lgn_model_frame_info(frame, log2n, guard, cons, data, frame_count, header_errors);
      if (cons != beat.constellation) return 0;
      if (!check_bits || beat.erasure) return 1;
      for (int lane = 0; lane < 2 * (cons + 1); lane++)
      if ((beat.llr[lane] < 0) != bit'((bits >> lane) & 1)) return 0;
      return 1;
    endfunction

    // picks the transmitted frame that a frame-start beat belongs to
    function int match_frame(const ref out_beat_t beat);
      int frames = lgn_model_num_frames();
      for (int f = next_frame; f < frames && f < next_frame + 4; f++)
      if (bits_match(f, beat)) return f;
      // bits too noisy to tell, so the constellation picks
      for (int f = next_frame; f < frames && f < next_frame + 4; f++) begin
        int log2n, guard, cons, data, frame_count, header_errors;
        lgn_model_frame_info(f, log2n, guard, cons, data, frame_count, header_errors);
        if (cons == beat.constellation) return f;
      end
      return next_frame < frames ? next_frame : -1;
    endfunction

    // Frames of one size look alike, so the frame is confirmed on the hard
    // bits of its first beats against every candidate before bit errors count.
    function void start_probe(int constellation_seen);
      int frames = lgn_model_num_frames();
      probe_candidates.delete();
      probe_errors.delete();
      probe_bits = 0;
      for (int f = next_frame; f < frames && f < next_frame + 4; f++) begin
        int log2n, guard, cons, data, frame_count, header_errors;
        lgn_model_frame_info(f, log2n, guard, cons, data, frame_count, header_errors);
        if (cons == constellation_seen) begin
          probe_candidates.push_back(f);
          probe_errors.push_back(0);
        end
      end
      if (probe_candidates.size() == 0) begin
        probe_candidates.push_back(current);
        probe_errors.push_back(0);
      end
      probe_left = check_bits ? PROBE_BEATS : 0;
    endfunction

    function void probe_beat(const ref out_beat_t beat);
      foreach (probe_candidates[c]) begin
        int bits = lgn_model_data_bits(probe_candidates[c], sym, index);
        for (int lane = 0; lane < bits_per_carrier; lane++)
        if (beat.llr[lane] == 0 || (beat.llr[lane] < 0) != bit'((bits >> lane) & 1))
          probe_errors[c]++;
      end
      probe_bits += bits_per_carrier;
      probe_left--;
      if (probe_left == 0) resolve_probe();
    endfunction

    function void resolve_probe();
      int best = 0;
      int keep_sym = sym;
      int keep_index = index;
      int keep_count = count;
      if (probe_bits == 0) begin
        probe_left = 0;
        return;
      end
      foreach (probe_errors[c]) if (probe_errors[c] < probe_errors[best]) best = c;
      if (probe_candidates[best] != current) begin
        $display("scoreboard: frame start taken as frame %0d instead of %0d on its first bits",
                 probe_candidates[best], current);
        begin_frame(probe_candidates[best]);
        sym   = keep_sym;
        index = keep_index;
        count = keep_count;
      end
      bits_checked += probe_bits;
      bit_errors += probe_errors[best];
      const_bits_checked[constellation] += probe_bits;
      const_bit_errors[constellation] += probe_errors[best];
      if (probe_errors[best] > 0) symbol_bit_errors[1] += probe_errors[best];
      probe_left = 0;
      probe_bits = 0;
    endfunction

    function void close_frame(bit cut);
      if (probe_left > 0) resolve_probe();
      symbol_erased_beats = 0;
      if (cut) cut_frames.push_back(current);
      else delivered.push_back(current);
      next_frame = current + 1;
      current = -1;
    endfunction

    function void hardware_reset();
      probe_left = 0;
      if (current >= 0) begin
        $display("scoreboard: frame %0d open at hardware reset, dropped", current);
        next_frame = current + 1;
      end
      current = -1;
    endfunction

    function void check_beat(const ref out_beat_t beat);
      int expected_carrier;
      bit expected_last;
      beats++;

      if (beat.frame_start) begin
        int frame;
        frame_starts++;
        if (probe_left > 0) resolve_probe();
        if (current >= 0)
          error($sformatf(
                "frame %0d: new frame start at symbol %0d carrier %0d",
                current,
                beat.sym,
                beat.carrier
                ));
        frame = match_frame(beat);
        if (frame < 0) begin
          error("frame start with no transmitted frame left");
          return;
        end
        for (int f = next_frame; f < frame; f++) $display("scoreboard: frame %0d not delivered", f);
        begin_frame(frame);
        start_probe(beat.constellation);
        if (frame_starts <= 4)
          $display(
              "scoreboard: frame %0d starts at clock %0d: symbol %0d carrier %0d constellation %0d csi %0d erasure %0d llr %0d %0d %0d %0d %0d %0d",
              frame,
              beat.cycle,
              beat.sym,
              beat.carrier,
              beat.constellation,
              beat.csi,
              beat.erasure,
              beat.llr[0],
              beat.llr[1],
              beat.llr[2],
              beat.llr[3],
              beat.llr[4],
              beat.llr[5]
          );
      end else if (current < 0) begin
        error($sformatf("beat outside a frame: symbol %0d carrier %0d", beat.sym, beat.carrier));
        return;
      end

      if (sym > num_data) begin
        error($sformatf(
              "frame %0d: beat at symbol %0d carrier %0d after the last symbol without tlast",
              current,
              beat.sym,
              beat.carrier
              ));
        next_frame = current + 1;
        current = -1;
        return;
      end

      // closing beat of a cut frame
      if (beat.end_status != int'(END_NORMAL)) begin
        bit lost_lock_ok;
        expected_carrier = lgn_model_data_carrier(current, sym, index);
        lost_lock_ok = beat.end_status == int'(END_LOST_LOCK) && may_lose_lock.exists(current);
        if (!allow_cut && !lost_lock_ok)
          error($sformatf("frame %0d cut with status %0d", current, beat.end_status));
        if (index != 0 && beat.end_status != int'(END_CUT_FLUSH))
          error($sformatf(
                "frame %0d: closing beat of status %0d inside symbol %0d at index %0d, after a partial symbol",
                current,
                beat.end_status,
                sym,
                index
                ));
        closing_frame.push_back(current);
        closing_sym.push_back(sym);
        closing_status.push_back(beat.end_status);
        if (!beat.last || !beat.erasure || beat.sym != sym || beat.carrier != expected_carrier)
          error($sformatf(
                "frame %0d: closing beat at symbol %0d carrier %0d, expected %0d/%0d with tlast and erasure",
                current,
                beat.sym,
                beat.carrier,
                sym,
                expected_carrier
                ));
        close_frame(1'b1);
        return;
      end

      expected_carrier = lgn_model_data_carrier(current, sym, index);
      expected_last = sym == num_data && index == count - 1;
      if (beat.sym != sym || beat.carrier != expected_carrier) begin
        error($sformatf(
              "frame %0d: beat at symbol %0d carrier %0d, expected symbol %0d carrier %0d",
              current,
              beat.sym,
              beat.carrier,
              sym,
              expected_carrier
              ));
        resync(beat);
        expected_last = sym == num_data && index == count - 1;
      end
      if (beat.constellation != constellation)
        error($sformatf(
              "frame %0d symbol %0d: constellation %0d, expected %0d",
              current,
              sym,
              beat.constellation,
              constellation
              ));
      if (beat.frame_start != (sym == 1 && index == 0))
        error($sformatf(
              "frame %0d symbol %0d carrier %0d: frame start flag %0d",
              current,
              sym,
              beat.carrier,
              beat.frame_start
              ));
      if (beat.last != expected_last)
        error($sformatf(
              "frame %0d symbol %0d carrier %0d: tlast %0d, expected %0d",
              current,
              sym,
              beat.carrier,
              beat.last,
              expected_last
              ));

      if (beat.erasure) begin
        erasures++;
        symbol_erased_beats++;
        if (!allow_erasure && !(may_erase.exists(current) && may_erase[current].exists(sym)))
          error($sformatf("frame %0d symbol %0d carrier %0d: erasure", current, sym, beat.carrier));
        if (beat.csi != 0 || beat.llr.or() != 0)
          error($sformatf(
                "frame %0d symbol %0d carrier %0d: erasure with CSI %0d or LLRs not 0",
                current,
                sym,
                beat.carrier,
                beat.csi
                ));
      end else if (unjudged.exists(current) && unjudged[current].exists(sym)) begin
      end else if (probe_left > 0) probe_beat(beat);
      else if (check_bits) check_llrs(beat);

      index++;
      if (index == count) begin
        // the mark belongs to the whole symbol, so every beat of it is erased or none
        if (symbol_erased_beats == count) begin
          erased_frame.push_back(current);
          erased_sym.push_back(sym);
        end else if (symbol_erased_beats != 0)
          error($sformatf(
                "frame %0d symbol %0d: %0d of %0d beats erased",
                current,
                sym,
                symbol_erased_beats,
                count
                ));
        symbol_erased_beats = 0;
        index = 0;
        sym++;
        if (sym <= num_data) count = lgn_model_data_count(current, sym);
      end
      if (beat.last) close_frame(1'b0);
    endfunction

    function void resync(const ref out_beat_t beat);
      if (beat.sym < 1 || beat.sym > num_data) return;
      sym   = beat.sym;
      count = lgn_model_data_count(current, sym);
      for (int i = 0; i < count; i++)
      if (lgn_model_data_carrier(current, sym, i) == beat.carrier) begin
        index = i;
        return;
      end
    endfunction

    function void check_llrs(const ref out_beat_t beat);
      int bits = lgn_model_data_bits(current, sym, index);
      int wrong = 0;
      for (int lane = 0; lane < bits_per_carrier; lane++) begin
        bit sent = bit'((bits >> lane) & 1);
        bit decided = beat.llr[lane] < 0;
        int magnitude = beat.llr[lane] < 0 ? -beat.llr[lane] : beat.llr[lane];
        if (magnitude > 31) magnitude = 31;
        bits_checked++;
        magnitude_bits[magnitude]++;
        if (beat.llr[lane] == 0 || decided != sent) begin
          wrong++;
          magnitude_errors[magnitude]++;
          if (beat.llr[lane] >= confident_llr || beat.llr[lane] <= -confident_llr)
            frame_symbol_confident[current][sym]++;
        end
      end
      bit_errors += wrong;
      frame_symbol_bits[current][sym] += bits_per_carrier;
      frame_symbol_errors[current][sym] += wrong;
      const_bits_checked[constellation] += bits_per_carrier;
      const_bit_errors[constellation] += wrong;
      if (wrong > 0) begin
        symbol_bit_errors[sym] += wrong;
        carrier_bit_errors[beat.carrier/16] += wrong;
      end
      if (wrong > 0 && bit_errors <= 4 && report_bit_errors)
        error($sformatf(
              "frame %0d symbol %0d carrier %0d: %0d bit errors", current, sym, beat.carrier, wrong
              ));

      // soft decisions are only linear in the received point for QPSK
      if (constellation == int'(CONST_QPSK))
        for (int lane = 0; lane < 2; lane++) begin
          real ideal = ((bits >> lane) & 1) ? -1.0 : 1.0;
          mer_scale_sum += real'(beat.llr[lane]) * ideal;
          mer_error_sum += real'(beat.llr[lane] * beat.llr[lane]);
          mer_count++;
        end
    endfunction

    // mer of the qpsk llrs after a least-squares scale
    function real qpsk_mer_db();
      real scale, error_power;
      if (mer_count == 0 || mer_scale_sum <= 0.0) return 0.0;
      scale = mer_scale_sum / mer_count;
      error_power = mer_error_sum / mer_count - scale * scale;
      if (error_power <= 0.0) return 99.0;
      return 10.0 * $log10(scale * scale / error_power);
    endfunction
  endclass

  class environment;
    virtual lgn_ctl_if ctl;
    radio_driver radio;
    apb_driver apb;
    reg_access regs;
    out_monitor monitor;
    scoreboard board;
    channel_cfg channel;
    int num_ant;
    int n_max;
    int in_w;
    longint last_reset_sample = 0;
    int first_required_frame = 0;

    function new(virtual lgn_ctl_if ctl, virtual lgn_in_if in_vif, virtual lgn_out_if out_vif,
                 virtual lgn_apb_if apb_vif, int num_ant, int n_max, int in_w);
      this.ctl = ctl;
      this.num_ant = num_ant;
      this.n_max = n_max;
      this.in_w = in_w;
      radio = new(in_vif, ctl, num_ant);
      apb = new(apb_vif);
      regs = new(apb);
      monitor = new(out_vif, ctl);
      board = new();
      board.num_ant = num_ant;
      channel = new();
    endfunction

    task start();
      fork
        radio.run();
        monitor.run();
        score();
      join_none
    endtask

    task score();
      out_beat_t beat;
      forever begin
        wait (monitor.beats.size() > 0);
        beat = monitor.beats.pop_front();
        lgn_rx_model_port_beat(beat.llr[0], beat.llr[1], beat.llr[2], beat.llr[3], beat.llr[4],
                               beat.llr[5], beat.sym, beat.carrier, beat.csi, beat.constellation,
                               int'(beat.frame_start), int'(beat.erasure), int'(beat.last),
                               beat.end_status, beat.cycle);
        board.check_beat(beat);
      end
    endtask

    task hardware_reset(int cycles);
      ctl.rst_n <= 0;
      repeat (cycles) @(posedge ctl.clk);
      board.hardware_reset();
      ctl.rst_n <= 1;
      last_reset_sample = lgn_model_now();
    endtask

    task wait_samples(longint sample);
      while (lgn_model_now() < sample) @(posedge ctl.clk);
    endtask

    // waits until the output has been quiet for the given number of clocks
    task drain(int quiet_clocks, longint limit_clocks);
      longint start = monitor.cycle;
      while (monitor.cycle - monitor.last_accept_cycle < quiet_clocks &&
             monitor.cycle - start < limit_clocks)
        @(posedge ctl.clk);
    endtask

    // frames sent whole after the last hardware reset with a clean header
    function void required_frames(output int frames[$]);
      int log2n, guard, cons, data, frame_count, header_errors;
      frames.delete();
      for (int f = 0; f < lgn_model_num_frames(); f++) begin
        lgn_model_frame_info(f, log2n, guard, cons, data, frame_count, header_errors);
        if (f >= first_required_frame && header_errors <= 8 && lgn_model_frame_start(
                f
            ) >= last_reset_sample && lgn_model_frame_end(
                f
            ) <= lgn_model_now())
          frames.push_back(f);
      end
    endfunction
  endclass

endpackage
