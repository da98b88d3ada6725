`timescale 1ns / 1ps

module tb_top;
  import lgn_pkg::*;
  import lgn_tb_pkg::*;
  import lgn_tb_regs::*;

  parameter int NUM_ANT = 2;
  parameter int N_MAX = 1024;
  parameter int IN_W = 12;

  localparam lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: IN_W};

  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  lgn_ctl_if ctl (.clk(clk));
  lgn_in_if in_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  lgn_out_if out_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  lgn_apb_if apb_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  lgn_cofdm_rx #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (ctl.rst_n),
      .s_axis_tvalid(in_if.tvalid[NUM_ANT-1:0]),
      .s_axis_tready(in_if.tready[NUM_ANT-1:0]),
      .s_axis_tdata (in_if.tdata[NUM_ANT-1:0]),
      .gain_code    (in_if.gain_code[NUM_ANT-1:0]),
      .gain_update  (in_if.gain_update[NUM_ANT-1:0]),
      .m_axis_tvalid(out_if.tvalid),
      .m_axis_tready(out_if.tready),
      .m_axis_tdata (out_if.tdata),
      .m_axis_tuser (out_if.tuser),
      .m_axis_tlast (out_if.tlast),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .pready       (apb_if.pready),
      .prdata       (apb_if.prdata),
      .pslverr      (apb_if.pslverr),
      .irq          (ctl.irq)
  );

  // antenna 1 lanes are idle in a one-antenna build
  if (NUM_ANT < MAX_ANT) begin : g_one_antenna
    assign in_if.tready[MAX_ANT-1:NUM_ANT] = '0;
    assign in_if.gain_code[MAX_ANT-1:NUM_ANT] = '0;
    assign in_if.gain_update[MAX_ANT-1:NUM_ANT] = '0;
  end

  environment env;
  string test_name = "e2e_256";
  longint watchdog_clocks = 2_000_000;
  longint clock_count = 0;
  int failures = 0;
  string first_failure = "";
  int frames_in_test = 0;
  bit header_check = 1'b1;
  // cleared where the channel itself can flip header bits
  bit header_flips_only = 1'b1;
  // frames whose signaling symbol a test spoils, where the decoder may correct bits
  bit header_corrected_free[int];

  always @(posedge clk) clock_count <= clock_count + 1;

  // clock count of the stage probes, kept by the port monitor at the end
  longint port_cycle = 0;
  logic port_irq = 1'b0;

  // detections taken by the sequencer, the count the DETECT counter must match
  int detections_taken = 0;
  always @(negedge clk) begin
    if (ctl.rst_n !== 1'b1) detections_taken = 0;
    else if (dut.det_valid === 1'b1 && dut.det_ready === 1'b1) detections_taken++;
  end

  int model_headers = 0;
  int model_header_mismatches = 0;

  // header registers against the header the model decoded with the same frame count
  function automatic void check_model_header(const ref hdr_regs_t header);
    int index = lgn_rx_model_find_header(header.frame_count);
    int length;
    bit differs;
    model_headers++;
    if (index < 0) begin
      model_header_mismatches++;
      fail($sformatf(
           "header registers show frame count %0d, which the model did not decode",
           header.frame_count
           ));
      return;
    end
    length = lgn_rx_model_header_field(index, 7);
    differs = header.status != lgn_rx_model_header_field(index, 0) || header.corrected !=
        lgn_rx_model_header_field(index, 1) || header.constellation != lgn_rx_model_header_field(
        index, 2) || header.num_data != lgn_rx_model_header_field(index, 3) || header.fft_code !=
        lgn_rx_model_header_field(index, 4) || header.guard != lgn_rx_model_header_field(index, 5);
    // header bit i sits at information bit 151 - i, and the rest is zero
    for (int i = 0; i < 152; i++)
    differs |= header.info[151-i] != (i < length - 16 ? bit'(lgn_rx_model_header_field(
        index, 8 + i
    )) : 1'b0);
    if (differs) begin
      model_header_mismatches++;
      fail($sformatf(
           "header registers of frame count %0d: status %0d corrected %0d constellation %0d L %0d fft %0d guard %0d, model %0d %0d %0d %0d %0d %0d",
           header.frame_count,
           header.status,
           header.corrected,
           header.constellation,
           header.num_data,
           header.fft_code,
           header.guard,
           lgn_rx_model_header_field(
               index, 0
           ),
           lgn_rx_model_header_field(
               index, 1
           ),
           lgn_rx_model_header_field(
               index, 2
           ),
           lgn_rx_model_header_field(
               index, 3
           ),
           lgn_rx_model_header_field(
               index, 4
           ),
           lgn_rx_model_header_field(
               index, 5
           )
           ));
    end
  endfunction

  // The register check of the model compares every counter, event log,
  // STATUS and IRQ_STATUS read at the port, and the irq pin. At the end of a
  // test every counter is read and the log is read empty.
  task automatic check_model_counters();
    string line = "model: counters";
    for (int i = 0; i < 12; i++) begin
      counter_e index = counter_e'(i);
      int value;
      bit ok;
      env.regs.read_counter(index, value, ok);
      if (!ok) fail($sformatf("counter %s not read", index.name()));
      line = {line, $sformatf(" %s %0d", index.name(), value)};
    end
    $display("%s", line);
  endtask

  task automatic check_model_events();
    logic [APB_DATA_W-1:0] word;
    bit ok;
    int code, detail;
    env.apb.read(TB_REG_STATUS, word, ok);
    env.apb.read(TB_REG_IRQ_STATUS, word, ok);
    env.apb.read(TB_REG_EVENT_STATUS, word, ok);
    for (int i = 0; i < 20; i++) begin
      env.regs.read_event(code, detail, ok);
      if (!ok || code == 15) break;
    end
    env.apb.read(TB_REG_EVENT_STATUS, word, ok);
  endtask

  function automatic void check_model_registers();
    int mismatches = lgn_regs_finish(port_cycle);
    if (mismatches > 0)
      fail($sformatf(
           "%0d register reads differ from the model, first %s",
           mismatches,
           lgn_regs_first_mismatch()
           ));
  endfunction

  function automatic void check_model();
    longint compared, mismatches;
    lgn_rx_model_finish();
    compared   = lgn_rx_model_count(0);
    mismatches = lgn_rx_model_count(1);
    $display(
        "model: %0d beats compared, %0d mismatches (%0d not predicted, %0d modelled and not sent, %0d closing beats, %0d of them with the sequencer model's cut status), %0d modelled beats left at the end, %0d symbols and %0d headers modelled, %0d re-estimates compared with %0d mismatches",
        compared, mismatches, lgn_rx_model_count(2), lgn_rx_model_count(10), lgn_rx_model_count(3),
        lgn_rx_model_count(4), lgn_rx_model_count(5), lgn_rx_model_count(6), lgn_rx_model_count(7),
        lgn_rx_model_count(8), lgn_rx_model_count(9));
    $display("model: %0d header register reads compared, %0d mismatches", model_headers,
             model_header_mismatches);
    $display(
        "model: %0d data symbol descriptors compared with the model's count and header, %0d differ, %0d FFT input blocks from the front end model",
        lgn_rx_model_count(16), lgn_rx_model_count(17), lgn_rx_model_count(18));
    if (mismatches > 0)
      fail($sformatf("%0d output beats differ from the receiver model", mismatches));
    if (lgn_rx_model_count(19) > 0)
      fail($sformatf(
           "%0d sequencer decisions differ from the sequencer model", lgn_rx_model_count(19)));
  endfunction

  function automatic void fail(string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("check failed: %s", reason);
  endfunction

  // parameters of the e2e family of tests
  int log2n = 8;
  int guard = int'(GUARD_1_16);
  int iterations = 0;
  int time_interp = 1;
  int gain_settle = 0;
  int num_frames = 3;
  int fixed_num_data = 0;
  int fixed_const = -1;
  int lead_in = 3000;

  function automatic int pick_const();
    return fixed_const >= 0 ? fixed_const : $urandom_range(0, 2);
  endfunction

  function automatic int pick_num_data(int longest);
    return fixed_num_data > 0 ? fixed_num_data : $urandom_range(1, longest);
  endfunction

  task automatic setup_channel(int frame_log2n, int frame_guard);
    void'($value$plusargs("echo=%d", env.channel.max_echo));
    void'($value$plusargs("echo_db=%d", env.channel.max_echo_db));
    void'($value$plusargs("echo_min=%d", env.channel.min_echo));
    void'($value$plusargs("echo_db_span=%d", env.channel.echo_db_span));
    void'($value$plusargs("snr=%d", env.channel.min_snr_db));
    void'($value$plusargs("doppler=%d", env.channel.max_doppler_hz));
    env.channel.max_snr_db = env.channel.min_snr_db;
    if (!env.channel.randomize()) fail("channel randomization failed");
    begin
      int value;
      if ($value$plusargs("level=%d", value)) env.channel.level_db = value;
      if ($value$plusargs("cfo_milli=%d", value)) env.channel.cfo_milli = value;
    end
    env.channel.apply(NUM_ANT, frame_log2n);
    lgn_model_gain_stage(4, gain_settle);
    $display("channel: %s", env.channel.describe());
  endtask

  task automatic configure(int frame_log2n, int frame_guard);
    bit ok;
    logic [APB_DATA_W-1:0] id;
    env.apb.read(TB_REG_ID, id, ok);
    if (!ok || id != TB_ID_VALUE) fail($sformatf("identification register reads 0x%08h", id));
    env.regs.configure(frame_log2n, frame_guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("configuration write failed (%s)", env.apb.last_error));
  endtask

  // From a random start state the synchronized reset can already be low, and a
  // falling rst_n then gives the flops behind it no edge, so they would keep
  // random values until the first clock. rst_n is therefore held high for three
  // clocks with assertions off, which raises the synchronized reset, and its
  // fall then resets every flop at once, as the level does in silicon.
  task automatic reset_dut();
    $assertoff;
    ctl.rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1ps;
    ctl.rst_n = 1'b0;
    #1ps;
    $asserton;
    repeat (20) @(posedge clk);
    ctl.rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // reads the header registers after each frame start and compares them
  task automatic header_checker();
    longint seen = 0;
    forever begin
      @(posedge clk);
      if (env.board.frame_starts > seen && env.board.current >= 0) begin
        hdr_regs_t header;
        bit ok;
        int frame = env.board.current;
        int log2n_f, guard_f, cons, data, frame_count, header_errors;
        int first;
        seen = env.board.frame_starts;
        env.regs.read_header(header, ok);
        if (!ok) begin
          fail($sformatf("header read failed (%s)", env.apb.last_error));
          continue;
        end
        check_model_header(header);
        // The registers hold the last header decoded, which can already be a
        // later frame's when the output runs behind. The frame counter tells
        // which frame it is.
        // In random runs the scoreboard can take a frame start for a later
        // frame when the frame's bits are badly hit, so earlier frames are
        // searched as well.
        first = header_flips_only || frame < 4 ? frame : frame - 4;
        for (int later = first; later < frame + 4 && later < lgn_model_num_frames(); later++) begin
          lgn_model_frame_info(later, log2n_f, guard_f, cons, data, frame_count, header_errors);
          if (header.frame_count == frame_count) begin
            frame = later;
            break;
          end
        end
        lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
        if (!header_corrected_free.exists(
                frame
            ) && (header_flips_only ? header.corrected != header_errors :
                  header.corrected < header_errors))
          fail($sformatf(
               "frame %0d: %0d bits corrected, %0d flipped", frame, header.corrected, header_errors
               ));
        if (!header.captured || header.status != int'(HDR_OK) || header.constellation != cons ||
            header.num_data != data || header.fft_code != log2n_f - 8 ||
            header.guard != guard_f || header.frame_count != frame_count)
          fail($sformatf(
               "frame %0d: header registers captured %0d status %0d constellation %0d L %0d fft %0d guard %0d count %0d, sent %0d %0d %0d %0d %0d",
               frame,
               header.captured,
               header.status,
               header.constellation,
               header.num_data,
               header.fft_code,
               header.guard,
               header.frame_count,
               cons,
               data,
               log2n_f - 8,
               guard_f,
               frame_count
               ));
        // header bit i sits at information bit 151 - i, and the rest is zero
        for (int i = 0; i < 32 * TB_HDR_INFO_WORDS - 8; i++) begin
          int position = 151 - i;
          bit expected = i < lgn_model_header_length(
              frame
          ) - 16 ? bit'(lgn_model_header_bit(
              frame, i
          )) : 1'b0;
          if (position >= 0 && header.info[position] != expected) begin
            fail($sformatf(
                 "frame %0d: information bit %0d (header bit %0d) differs", frame, position, i));
            break;
          end
        end
      end
    end
  endtask

  // frozen over the signaling symbol, and in data symbols only near a guard start
  function automatic void check_gain_freeze();
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    foreach (env.board.delivered[i]) begin
      int frame = env.board.delivered[i];
      longint frozen_start, data_start, data_end, period, offset;
      int tolerance;
      lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
      period = longint'((1 << log2n_f) + guard_len(1 << log2n_f, guard_e'(guard_f)));
      tolerance = guard_len(1 << log2n_f, guard_e'(guard_f)) / 8 + 16;
      frozen_start = lgn_model_symbol_start(frame, 0);
      data_start = lgn_model_symbol_start(frame, 1);
      data_end = lgn_model_frame_end(frame);
      foreach (env.radio.gain_events[e]) begin
        longint sample = env.radio.gain_events[e].sample;
        if (sample >= frozen_start && sample < data_start)
          fail($sformatf(
               "frame %0d: gain update on antenna %0d at sample %0d inside the frozen window %0d to %0d",
               frame,
               env.radio.gain_events[e].ant,
               sample,
               frozen_start,
               data_start
               ));
        if (sample >= data_start && sample < data_end) begin
          offset = (sample - data_start) % period;
          if (offset > tolerance && period - offset > tolerance)
            fail($sformatf(
                 "frame %0d: gain update on antenna %0d at sample %0d, %0d samples from a guard start",
                 frame,
                 env.radio.gain_events[e].ant,
                 sample,
                 offset
                 ));
        end
      end
    end
  endfunction

  function automatic void check_delivery(bit require_all);
    int required[$];
    env.required_frames(required);
    foreach (required[i]) begin
      bit found = 0;
      foreach (env.board.delivered[d]) found |= env.board.delivered[d] == required[i];
      foreach (env.board.cut_frames[d]) found |= env.board.cut_frames[d] == required[i];
      if (!found && require_all) fail($sformatf("frame %0d not delivered", required[i]));
    end
    if (env.monitor.unknown_beats > 0)
      fail($sformatf(
           "%0d clocks with an output beat holding unknown bits", env.monitor.unknown_beats));
    if (env.board.current >= 0)
      fail($sformatf(
           "frame %0d open at the end (symbol %0d carrier index %0d)",
           env.board.current,
           env.board.sym,
           env.board.index
           ));
    if (env.board.errors > 0)
      fail($sformatf("%0d scoreboard errors, first: %s", env.board.errors, env.board.first_error));
  endfunction

  // Error rates at 25 dB that the floating-point receiver stays well inside on
  // the same channels. QPSK must be error free.
  function automatic real bit_error_limit(int constellation);
    case (constellation)
      0: return 0.0;
      1: return 1.0e-3;
      default: return NUM_ANT == 1 ? 2.0e-2 : 2.0e-3;
    endcase
  endfunction

  function automatic void check_bit_errors();
    for (int c = 0; c < 3; c++) begin
      longint bits = env.board.const_bits_checked[c];
      longint errors = env.board.const_bit_errors[c];
      if (bits > 0 && real'(errors) > bit_error_limit(c) * real'(bits))
        fail($sformatf("constellation %0d: %0d bit errors in %0d bits", c, errors, bits));
    end
  endfunction

  task automatic check_counters();
    int value;
    int taken_before;
    bit ok;
    if (!TB_REGS_BOUND) begin
      fail("counters not checked: register map not bound");
      return;
    end
    taken_before = detections_taken;
    env.regs.read_counter(CNT_DETECT, value, ok);
    if (!ok) fail("counter read failed");
    else if (value < taken_before || value > detections_taken)
      fail($sformatf(
           "DETECT counter %0d, %0d detections taken from the queue", value, detections_taken));
    env.regs.read_counter(CNT_FRAME_OUT, value, ok);
    if (!ok) fail("counter read failed");
    else if (value != env.board.delivered.size() + env.board.cut_frames.size())
      fail($sformatf(
           "FRAME_OUT counter %0d, %0d frames delivered and %0d cut",
           value,
           env.board.delivered.size(),
           env.board.cut_frames.size()
           ));
    env.regs.read_counter(CNT_HDR_OK, value, ok);
    if (ok && value < env.board.delivered.size())
      fail($sformatf(
           "header counter %0d below %0d frames delivered", value, env.board.delivered.size()));
  endtask

  // status, last header and counters, printed for the record of a run
  task automatic report_registers();
    logic [APB_DATA_W-1:0] value;
    bit ok;
    string line = "registers:";
    env.apb.read(TB_REG_STATUS, value, ok);
    line = {line, $sformatf(" STATUS %h", value)};
    env.apb.read(TB_REG_HDR_STATUS, value, ok);
    line = {line, $sformatf(" HDR_STATUS %h", value)};
    env.apb.read(TB_REG_IRQ_STATUS, value, ok);
    line = {line, $sformatf(" IRQ_STATUS %h", value)};
    for (int i = 0; i < int'(NUM_COUNTERS); i++) begin
      int count;
      env.regs.read_counter(counter_e'(i), count, ok);
      line = {line, $sformatf(" %0d", count)};
    end
    $display("%s", line);
  endtask

  function automatic void report_gain_events();
    foreach (env.radio.gain_events[i])
    if (i < 40)
      $display(
          "gain: clock %0d sample %0d antenna %0d code %0d",
          env.radio.gain_events[i].cycle,
          env.radio.gain_events[i].sample,
          env.radio.gain_events[i].ant,
          env.radio.gain_events[i].code
      );
  endfunction

  function automatic void report_error_spread();
    string line;
    if (env.board.bit_errors == 0) return;
    line = "bit errors by data symbol:";
    foreach (env.board.symbol_bit_errors[sym])
    line = {line, $sformatf(" %0d:%0d", sym, env.board.symbol_bit_errors[sym])};
    $display("%s", line);
    line = "bit errors by carrier/16:";
    foreach (env.board.carrier_bit_errors[group])
    line = {line, $sformatf(" %0d:%0d", group, env.board.carrier_bit_errors[group])};
    $display("%s", line);
  endfunction

  function automatic void report_stats();
    $display(
        "stats: %0d beats, %0d frames delivered, %0d cut, %0d bits checked, %0d bit errors, %0d erasures, qpsk mer %.1f dB",
        env.board.beats, env.board.delivered.size(), env.board.cut_frames.size(),
        env.board.bits_checked, env.board.bit_errors, env.board.erasures, env.board.qpsk_mer_db());
    $display("stats: input dropped %0d/%0d, clipped %0d/%0d, gain updates %0d",
             env.radio.dropped[0], env.radio.dropped[1], lgn_model_clipped(0), lgn_model_clipped(1
             ), env.radio.gain_events.size());
    begin
      string line = "stats: checked/wrong bits by |LLR|:";
      foreach (env.board.magnitude_bits[m])
      if (env.board.magnitude_bits[m] != 0)
        line = {line, $sformatf(" %0d:%0d/%0d", m, env.board.magnitude_bits[m],
                                env.board.magnitude_errors[m])};
      $display("%s", line);
    end
  endfunction

  // Silence, then a warm-up frame that no check requires, so that the test
  // frames meet an AGC already settled on the signal.
  task automatic add_lead_in();
    int warm_up;
    lgn_model_add_gap(lead_in);
    warm_up = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0);
    env.first_required_frame = warm_up + 1;
  endtask

  task automatic queue_frames(int count, int longest);
    for (int f = 0; f < count; f++)
      void'(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(longest), 0));
  endtask

  task automatic run_traffic();
    env.wait_samples(lgn_model_queued_end() + 2 * (1 << log2n));
    env.drain(40_000, 400_000);
  endtask

  // HDR_OK raises irq through IRQ_ENABLE, and writing 1 clears it
  task automatic check_irq();
    logic [APB_DATA_W-1:0] value;
    bit ok;
    env.apb.read(TB_REG_IRQ_STATUS, value, ok);
    if (!ok || !value[int'(EV_HDR_OK)] || !value[int'(EV_FRAME_END)])
      fail($sformatf("IRQ_STATUS 0x%08h after good frames", value));
    if (ctl.irq !== 1'b1) fail("irq low with HDR_OK pending and enabled");
    env.apb.write(TB_REG_IRQ_STATUS, 32'hffff_ffff, ok);
    repeat (2) @(posedge clk);
    if (ctl.irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");
    env.apb.read(TB_REG_IRQ_STATUS, value, ok);
    if (!ok || value[9:0] != '0) fail($sformatf("IRQ_STATUS 0x%08h after clearing", value));
  endtask

  task automatic test_e2e();
    bit ok;
    env.apb.write(TB_REG_IRQ_ENABLE, 32'(1) << int'(EV_HDR_OK), ok);
    if (!ok) fail("IRQ_ENABLE write failed");
    add_lead_in();
    queue_frames(num_frames, 8);
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_gain_freeze();
    check_counters();
    check_irq();
  endtask

  // a one-symbol output stall starting in the last symbol of frame A
  task automatic test_b2b();
    int frame_a, frame_b, frame_c, last_a;
    int symbol_clocks;
    add_lead_in();
    last_a = pick_num_data(4);
    frame_a = lgn_model_add_frame(log2n, guard, pick_const(), last_a, 0);
    frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 1, 0);
    frame_c = lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0);
    symbol_clocks = CLOCKS_PER_SAMPLE * ((1 << log2n) + guard_len(1 << log2n, guard_e'(guard)));
    fork
      begin
        while (!(env.board.current == frame_a && env.board.sym == last_a)) begin
          @(posedge clk);
          if (lgn_model_now() > lgn_model_queued_end()) break;
        end
        env.monitor.hold = 1;
        repeat (symbol_clocks) @(posedge clk);
        env.monitor.hold = 0;
      end
    join_none
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_gain_freeze();
  endtask

  // N changes from 256 to 512 while the first frame is in its data symbols
  task automatic test_cfg_midframe();
    int first, second;
    logic [APB_DATA_W-1:0] value;
    bit ok;
    add_lead_in();
    first = lgn_model_add_frame(8, guard, pick_const(), 8, 0);
    lgn_model_add_gap(4000);
    second = lgn_model_add_frame(9, guard, pick_const(), 3, 0);
    lgn_model_add_gap(1000);
    void'(lgn_model_add_frame(9, guard, pick_const(), 2, 0));
    env.wait_samples(lgn_model_symbol_start(first, 3));
    env.regs.configure(9, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("mid-frame configuration write failed (%s)", env.apb.last_error));
    env.regs.read_cfg(value, ok);
    if (!ok) fail("configuration read back failed");
    run_traffic();
    check_delivery(1'b1);
    begin
      bit found = 0;
      foreach (env.board.delivered[i]) if (env.board.delivered[i] == first) found = 1;
      if (!found) fail("the frame in flight at the configuration write was not delivered whole");
    end
    check_bit_errors();
  endtask

  // datapath reset while the output is stalled in the middle of a symbol
  task automatic test_dp_reset_stall();
    int frame;
    out_beat_t held;
    bit ok;
    bit beat_held;
    bit clear_seen = 0;
    bit watch_done = 0;
    int low_clocks = 0;
    int closing_before;
    add_lead_in();
    frame = lgn_model_add_frame(log2n, guard, pick_const(), 8, 0);
    lgn_model_add_gap(2000);
    void'(lgn_model_add_frame(log2n, guard, pick_const(), 3, 0));
    env.board.allow_cut = 1;

    while (!(env.board.current == frame && env.board.sym == 2 && env.board.index > 60) &&
           lgn_model_now() < lgn_model_frame_end(
        frame
    ) + 20_000)
      @(posedge clk);
    // Take a beat only once ready is already low at the edge. The monitor and
    // this task wake on the same edge in either order, so a beat seen with
    // ready still high could transfer in that clock.
    env.monitor.hold = 1;
    while (!(out_if.tvalid === 1'b1 && out_if.tready === 1'b0) &&
           lgn_model_now() < lgn_model_frame_end(
        frame
    ) + 20_000)
      @(posedge clk);
    beat_held = out_if.tvalid === 1'b1 && out_if.tready === 1'b0;
    if (!beat_held) fail("no beat presented to stall on");
    held = decode_beat(out_if.tdata, out_if.tuser, out_if.tlast);
    closing_before = env.board.cut_frames.size();

    // The clear shows as two clocks of input ready low. It can come within
    // the DP_RESET write when no frame is open, so it is watched from before
    // the write, and the watcher makes the access in the first clock after it.
    fork
      begin
        int waited = 0;
        logic [APB_DATA_W-1:0] id;
        bit read_ok;
        while (in_if.tready[0] === 1'b1 && waited < 40_000) begin
          @(posedge clk);
          waited++;
        end
        while (in_if.tready[0] !== 1'b1 && low_clocks < 100) begin
          @(posedge clk);
          low_clocks++;
        end
        clear_seen = waited < 40_000;
        if (clear_seen) begin
          longint start_clock = clock_count;
          env.apb.read(TB_REG_ID, id, read_ok);
          // setup clock, two access clocks (one wait state) and the driver's own clock
          if (!read_ok || id != TB_ID_VALUE || clock_count - start_clock > 4)
            fail($sformatf(
                 "ID read right after the clear: ok %0d value 0x%08h in %0d clocks",
                 read_ok,
                 id,
                 clock_count - start_clock
                 ));
        end
        watch_done = 1;
      end
    join_none

    env.regs.datapath_reset(ok);
    if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
    repeat (200) @(posedge clk);
    if (beat_held) begin
      out_beat_t now_beat = decode_beat(out_if.tdata, out_if.tuser, out_if.tlast);
      if (!env.monitor.presented_now) fail("presented beat withdrawn across the datapath reset");
      else if (now_beat.sym != held.sym || now_beat.carrier != held.carrier)
        fail("presented beat changed across the datapath reset");
    end
    env.monitor.hold = 0;

    wait (watch_done);
    if (!clear_seen) fail("no clear seen after the datapath reset");
    else if (low_clocks != 2)
      fail($sformatf("input ready low for %0d clocks in the clear", low_clocks));
    if (beat_held && env.board.cut_frames.size() == closing_before)
      fail("frame not closed with a closing beat after the datapath reset");

    run_traffic();
    check_delivery(1'b0);
    if (env.board.delivered.size() == 0) fail("no frame delivered after the datapath reset");
  endtask

  // hardware reset in mid-frame, then an access in the first cycle after it
  task automatic test_hw_reset_traffic();
    int first;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] expected;
    bit ok;
    add_lead_in();
    first = lgn_model_add_frame(log2n, guard, pick_const(), 6, 0);
    lgn_model_add_gap(1500);
    void'(lgn_model_add_frame(log2n, guard, pick_const(), 3, 0));
    lgn_model_add_gap(500);
    void'(lgn_model_add_frame(log2n, guard, pick_const(), 2, 0));
    env.wait_samples(lgn_model_symbol_start(first, 3) + 37);

    // the access starts its setup phase in the first clock after rst_n rises
    ctl.rst_n <= 1'b0;
    repeat (13) @(posedge clk);
    env.board.hardware_reset();
    ctl.rst_n <= 1'b1;
    env.last_reset_sample = lgn_model_now();
    expected = env.regs.cfg_word(log2n, guard, iterations, time_interp);
    begin
      longint start_clock = clock_count;
      env.apb.access(1'b1, TB_REG_CFG, expected, value, ok);
      if (!ok)
        fail($sformatf("write in the first cycle after reset failed (%s)", env.apb.last_error));
      else if (clock_count - start_clock > 6)
        fail($sformatf("write after reset took %0d clocks", clock_count - start_clock));
    end
    env.regs.read_cfg(value, ok);
    if (!ok || value != expected)
      fail($sformatf("configuration read back 0x%08h after reset, wrote 0x%08h", value, expected));
    configure(log2n, guard);

    run_traffic();
    check_delivery(1'b1);
    if (env.board.delivered.size() < 2) fail("frames after the hardware reset not delivered");
  endtask

  // headers sent with 0, 8 and 9 codeword bits flipped
  task automatic test_hdr_errors();
    int flips[4] = '{0, 8, 9, 0};
    int frames[4];
    int event_words[$];
    longint event_samples[$];
    int value;
    bit ok;
    bit done = 0;
    add_lead_in();
    foreach (flips[i]) begin
      frames[i] = lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(3), flips[i]);
      lgn_model_add_gap(600);
    end

    // The log holds 16 entries, so it is emptied while the frames arrive. An
    // event belongs to the last frame whose signaling symbol ended before it
    // was read, because reads are far closer together than frames.
    fork
      while (!done) begin
        int code, detail;
        bit read_ok;
        repeat (2000) @(posedge clk);
        do begin
          env.regs.read_event(code, detail, read_ok);
          if (read_ok && (code == int'(EV_HDR_OK) || code == int'(EV_HDR_FAIL))) begin
            event_words.push_back((code << 12) | detail);
            event_samples.push_back(lgn_model_now());
          end
        end while (read_ok && code != 15);
      end
    join_none
    run_traffic();
    done = 1;
    repeat (2100) @(posedge clk);

    check_delivery(1'b1);
    foreach (env.board.delivered[d])
      if (env.board.delivered[d] == frames[2]) fail("frame with 9 header bit errors delivered");
    check_bit_errors();
    env.regs.read_counter(CNT_HDR_FAIL, value, ok);
    if (!ok || value != 1) fail($sformatf("HDR_FAIL counter %0d, expected 1", value));

    foreach (frames[i]) begin
      int status, corrected, expected;
      int found = 0;
      lgn_header_model_frame(frames[i], log2n, guard, status, corrected);
      expected = ((status == int'(HDR_OK) ? int'(EV_HDR_OK) : int'(EV_HDR_FAIL)) << 12) |
          (status << 4) | corrected;
      foreach (event_words[e]) begin
        bit after_this = event_samples[e] >= lgn_model_symbol_start(frames[i], 1);
        bit before_next = i == 3 || event_samples[e] < lgn_model_symbol_start(frames[i+1], 1);
        if (!(after_this && before_next)) continue;
        found++;
        if (event_words[e] != expected)
          fail($sformatf(
               "frame %0d (%0d flips): header event code %0d status %0d corrected %0d, model %0d %0d %0d",
               frames[i],
               flips[i],
               event_words[e] >> 12,
               (event_words[e] >> 4) & 7,
               event_words[e] & 15,
               expected >> 12,
               status,
               corrected
               ));
      end
      if (found != 1)
        fail($sformatf("frame %0d (%0d flips): %0d header events", frames[i], flips[i], found));
    end
  endtask

  // fixed CFO from +cfo_milli, at the size given by +log2n
  task automatic test_cfo();
    $display("cfo: %0d/1000 spacing at N = %0d", env.channel.cfo_milli, 1 << log2n);
    add_lead_in();
    queue_frames(num_frames, 4);
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_counters();
  endtask

  // bit errors of each frame as it leaves, with its start modulo 128
  task automatic report_frame_errors();
    int reported = 0;
    longint errors_before = 0;
    longint bits_before = 0;
    forever begin
      @(posedge clk);
      while (reported < env.board.delivered.size()) begin
        int frame = env.board.delivered[reported];
        $display("frame %0d: start %0d (%0d mod 128), %0d bit errors in %0d bits", frame,
                 lgn_model_frame_start(frame), lgn_model_frame_start(frame) % 128,
                 env.board.bit_errors - errors_before, env.board.bits_checked - bits_before);
        errors_before = env.board.bit_errors;
        bits_before   = env.board.bits_checked;
        reported++;
      end
    end
  endtask

  // Integer CFO with the preamble at every sixteenth position modulo 128: the
  // noise gap before each frame is stretched so that its start lands there.
  task automatic test_preamble_seed();
    $display("cfo: %0d/1000 spacing at N = %0d", env.channel.cfo_milli, 1 << log2n);
    add_lead_in();
    for (int i = 0; i < 8; i++) begin
      int target = 16 * i + 5;
      int position = int'((lgn_model_queued_end() + 400) % 128);
      lgn_model_add_gap(400 + (target - position + 128) % 128);
      void'(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(3), 0));
    end
    fork
      report_frame_errors();
    join_none
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_counters();
  endtask

  task automatic wait_delivered(int frame, longint until_sample);
    bit done = 0;
    while (!done && lgn_model_now() < until_sample) begin
      @(posedge clk);
      foreach (env.board.delivered[i]) done |= env.board.delivered[i] == frame;
    end
  endtask

  // empties the event log, listing the codes in the order logged
  task automatic drain_events(output string codes, output int rejected, output int good);
    int code, detail;
    bit ok;
    codes = "";
    rejected = 0;
    good = 0;
    forever begin
      env.regs.read_event(code, detail, ok);
      if (!ok || code == 15) break;
      codes = {codes, $sformatf(" %0d", code)};
      if (code == int'(EV_FALSE_ALARM) || code == int'(EV_HDR_FAIL)) rejected++;
      if (code == int'(EV_HDR_OK)) good++;
    end
  endtask

  // N = 256 frames, then N = 512 written while the receiver searches
  task automatic test_cfg_idle();
    int last_small, first_large;
    logic [APB_DATA_W-1:0] value;
    bit ok;
    bit delivered = 0;
    add_lead_in();
    void'(lgn_model_add_frame(8, guard, pick_const(), 3, 0));
    last_small = lgn_model_add_frame(8, guard, pick_const(), 2, 0);
    lgn_model_add_gap(4000);
    first_large = lgn_model_add_frame(9, guard, pick_const(), 2, 0);
    lgn_model_add_gap(600);
    void'(lgn_model_add_frame(9, guard, pick_const(), 2, 0));

    // the write waits for the last small frame to leave the output
    wait_delivered(last_small, lgn_model_frame_end(last_small) + 3000);
    foreach (env.board.delivered[i]) delivered |= env.board.delivered[i] == last_small;
    env.wait_samples(lgn_model_frame_end(last_small) + 300);
    if (!delivered) $display("note: frame %0d not out before the size write", last_small);
    env.regs.configure(9, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("configuration write failed (%s)", env.apb.last_error));
    env.regs.read_cfg(value, ok);
    if (!ok || value != env.regs.cfg_word(9, guard, iterations, time_interp))
      fail($sformatf("configuration read back 0x%08h", value));
    if (lgn_model_now() >= lgn_model_frame_start(first_large))
      fail("size write came after the first N = 512 frame had started");
    $display("cfg: N = 512 written at sample %0d, %0d after the last N = 256 frame",
             lgn_model_now(), lgn_model_now() - lgn_model_frame_end(last_small));

    log2n = 9;
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_counters();
  endtask

  // A preamble cut after five eighths of its useful part, and one whose
  // second half is negated, each followed after N/2 samples of noise by a frame.
  task automatic test_false_alarm();
    int size = 1 << log2n;
    int prefix = guard_len(size, guard_e'(guard));
    int frames[2];
    string codes;
    int rejected, good;
    add_lead_in();
    lgn_model_add_gap(1500);
    lgn_model_add_partial_preamble(log2n, guard, prefix + size / 2 + size / 8, 0);
    lgn_model_add_gap(size / 2);
    frames[0] = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);
    lgn_model_add_gap(1500);
    lgn_model_add_partial_preamble(log2n, guard, prefix + size, 1);
    lgn_model_add_gap(size / 2);
    frames[1] = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);

    // The log is emptied after each frame leaves, while the next partial
    // preamble is still 1,500 samples away and no header read is running.
    wait_delivered(env.first_required_frame - 1, lgn_model_frame_start(frames[0]));
    drain_events(codes, rejected, good);
    $display("events before the first partial preamble:%s", codes);
    foreach (frames[i]) begin
      if (i == 0) wait_delivered(frames[0], lgn_model_frame_end(frames[0]) + 1000);
      else run_traffic();
      drain_events(codes, rejected, good);
      $display("events of partial preamble %0d and frame %0d:%s", i, frames[i], codes);
      if (rejected == 0)
        $display("note: partial preamble %0d drew no false alarm or failed header", i);
    end
    check_delivery(1'b1);
    check_bit_errors();
    check_counters();
  endtask

  // Frames at the set SNR, each with a 20 dB step of the received signal at a
  // random sample of the frame, up and down in turn. A frame counts as
  // acquired when a header result is logged for it.
  task automatic test_detect_rate();
    int frames[$];
    longint steps[$];
    longint event_samples[$];
    int acquired = 0;
    bit done = 0;
    add_lead_in();
    for (int f = 0; f < num_frames; f++) begin
      longint start = lgn_model_queued_end();
      longint at;
      frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(2), 0));
      at = start + longint'($urandom_range(0, int'(lgn_model_queued_end() - start) - 1));
      for (int a = 0; a < NUM_ANT; a++) lgn_model_step(a, at, (f % 2 == 0) ? 20.0 : -20.0);
      steps.push_back(at);
    end

    fork
      while (!done) begin
        int code, detail;
        bit read_ok;
        repeat (2000) @(posedge clk);
        do begin
          env.regs.read_event(code, detail, read_ok);
          if (read_ok && (code == int'(EV_HDR_OK) || code == int'(EV_HDR_FAIL)))
            event_samples.push_back(lgn_model_now());
        end while (read_ok && code != 15);
      end
    join_none
    run_traffic();
    done = 1;
    repeat (2100) @(posedge clk);

    // an event belongs to the last frame whose signaling symbol ended before it was read
    foreach (frames[i]) begin
      longint from = lgn_model_symbol_start(frames[i], 1);
      longint limit = (i + 1 < frames.size()) ? lgn_model_symbol_start(frames[i+1], 1) : -1;
      bit found = 0;
      foreach (event_samples[e])
      if (event_samples[e] >= from && (limit < 0 || event_samples[e] < limit)) found = 1;
      if (found) acquired++;
      else
        $display(
            "detect rate: frame %0d not acquired, step of %0d dB at sample %0d",
            frames[i],
            (i % 2 == 0) ? 20 : -20,
            steps[i]
        );
    end
    $display("detect rate: %0d of %0d frames acquired", acquired, frames.size());
    if (100 * acquired < 99 * frames.size())
      fail($sformatf("%0d of %0d frames acquired, below 99%%", acquired, frames.size()));
  endtask

  // frames A (L = 12), B (L = 1) and C, the output held one symbol period at A's end
  task automatic test_b2b_boundary_stall();
    int frame_a, last_a;
    int symbol_clocks;
    env.monitor.stall_per_mille = 0;
    add_lead_in();
    last_a  = 12;
    frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), last_a, 0);
    void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 1, 0));
    void'(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0));
    symbol_clocks = CLOCKS_PER_SAMPLE * ((1 << log2n) + guard_len(1 << log2n, guard_e'(guard)));
    fork
      begin
        bit boundary = 0;
        while (!boundary && lgn_model_now() < lgn_model_queued_end()) begin
          @(posedge clk);
          boundary = env.board.current == frame_a && env.board.sym == last_a &&
              env.board.index >= env.board.count - 2;
          foreach (env.board.delivered[i]) boundary |= env.board.delivered[i] == frame_a;
        end
        env.monitor.hold = 1;
        $display("stall: output held at clock %0d", clock_count);
        repeat (symbol_clocks) @(posedge clk);
        env.monitor.hold = 0;
      end
    join_none
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
    check_gain_freeze();
    check_counters();
  endtask

  // frames A (L = 4) and B, the output held for 256 clocks with A's last beat presented
  task automatic test_frame_end_stall();
    int frame_a;
    int last_a = 4;
    int held = 0;
    env.monitor.stall_per_mille = 0;
    add_lead_in();
    frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), last_a, 0);
    void'(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 2, 0));
    fork
      begin
        while (!(env.board.current == frame_a && env.board.sym == last_a) &&
               lgn_model_now() < lgn_model_queued_end())
        @(posedge clk);

        // The hold changes at falling edges, so the monitor reads it at the next rising edge.
        // It is let go for a single rising edge, and only while a beat other than the last is
        // presented with tready low, so at most that beat is taken and the last one is first
        // presented with tready low.
        @(negedge clk);
        env.monitor.hold = 1;
        while (held == 0 && lgn_model_now() < lgn_model_queued_end()) begin
          @(negedge clk);
          if (!env.monitor.hold) env.monitor.hold = 1;
          else if (out_if.tvalid === 1'b1 && out_if.tready === 1'b0) begin
            if (out_if.tlast === 1'b1) begin
              $display("stall: last beat of frame %0d held at clock %0d", frame_a, clock_count);
              repeat (256) @(negedge clk);
              held = 1;
            end else env.monitor.hold = 0;
          end
        end
        env.monitor.hold = 0;
      end
    join_none
    run_traffic();
    if (held == 0) fail($sformatf("the last beat of frame %0d was never held", frame_a));
    check_delivery(1'b1);
    check_bit_errors();
    check_gain_freeze();
    check_counters();
  endtask

  // output stall long enough to overrun the sample buffer in the middle of a frame
  task automatic test_output_overrun();
    int frame_a, frame_b;
    int symbol_clocks;
    int closing_status = -1;
    int closing_beats = 0;
    int value;
    bit ok;
    bit found;
    add_lead_in();
    frame_a = lgn_model_add_frame(log2n, guard, pick_const(), 12, 0);
    lgn_model_add_gap(4000);
    frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);
    env.board.allow_cut = 1;
    symbol_clocks = CLOCKS_PER_SAMPLE * ((1 << log2n) + guard_len(1 << log2n, guard_e'(guard)));

    // sampled at the falling edge, where the beat of the next transfer is settled
    fork
      forever begin
        @(negedge clk);
        if (out_if.tvalid === 1'b1 && out_if.tready === 1'b1 && out_if.tlast === 1'b1) begin
          out_beat_t beat = decode_beat(out_if.tdata, out_if.tuser, out_if.tlast);
          if (beat.end_status != int'(END_NORMAL)) begin
            closing_status = beat.end_status;
            closing_beats++;
          end
        end
      end
    join_none

    while (!(env.board.current == frame_a && env.board.sym == 2) &&
           lgn_model_now() < lgn_model_frame_end(
        frame_a
    ) + 20_000)
      @(posedge clk);
    if (env.board.current != frame_a) fail("frame to stall on not reached");
    env.monitor.hold = 1;
    repeat (14 * symbol_clocks) @(posedge clk);
    env.monitor.hold = 0;

    run_traffic();
    check_delivery(1'b0);
    found = 0;
    foreach (env.board.cut_frames[i]) found |= env.board.cut_frames[i] == frame_a;
    if (!found) fail("stalled frame not closed with a closing beat");
    if (closing_beats != 1 || closing_status != int'(END_CUT_OVERRUN))
      fail($sformatf("%0d closing beats, last status %0d", closing_beats, closing_status));
    found = 0;
    foreach (env.board.delivered[i]) found |= env.board.delivered[i] == frame_b;
    if (!found) fail("frame after the overrun not delivered whole");
    env.regs.read_counter(CNT_OVERRUN, value, ok);
    if (!ok || value != 1) fail($sformatf("OVERRUN counter %0d after one overrun", value));
    env.regs.read_counter(CNT_FRAME_CUT, value, ok);
    if (!ok || value != 1) fail($sformatf("FRAME_CUT counter %0d after one overrun", value));
  endtask

  task automatic test_builds();
    add_lead_in();
    void'(lgn_model_add_frame(log2n, guard, pick_const(), 2, 0));
    run_traffic();
    check_delivery(1'b1);
    check_bit_errors();
  endtask

  `include "tb_tests_budget.svh"
  `include "tb_tests_lock.svh"
  `include "tb_tests_acq.svh"
  `include "tb_tests_random.svh"
  `include "tb_tests_sync.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_frame_end.svh"
  `include "tb_tests_drift.svh"
  `include "tb_tests_chest.svh"
  `include "tb_tests_range.svh"
  `include "tb_tests_zeros.svh"
  `include "tb_tests_gap.svh"
  `include "tb_tests_level.svh"
  `include "tb_tests_quiet_spell.svh"
  `include "tb_tests_quiet.svh"
  `include "tb_tests_antoff.svh"
  `include "tb_tests_level_step.svh"

  initial begin
    int seed;
    bit handled;
    int errors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "e2e_256";
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom & 32'h7fff_ffff);
    void'($value$plusargs("log2n=%d", log2n));
    void'($value$plusargs("guard=%d", guard));
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("time_interp=%d", time_interp));
    void'($value$plusargs("gain_settle=%d", gain_settle));
    void'($value$plusargs("frames=%d", num_frames));
    void'($value$plusargs("num_data=%d", fixed_num_data));
    void'($value$plusargs("const=%d", fixed_const));
    void'($value$plusargs("watchdog=%d", watchdog_clocks));
    if (test_name == "e2e_256_long" || $test$plusargs("long")) begin
      fixed_num_data = 255;
      num_frames = 1;
      watchdog_clocks = 2_000_000;
    end
    $display("test %s seed %0d build NUM_ANT %0d N_MAX %0d IN_W %0d", test_name, seed, NUM_ANT,
             N_MAX, IN_W);

    lgn_model_init(seed, NUM_ANT, IN_W);
    errors = lgn_model_selftest();
    if (errors != 0) fail($sformatf("radio model self-test: %0d errors", errors));
    errors = lgn_pass_model_selftest(0);
    if (errors != 0) fail($sformatf("pass model self-test: %0d errors", errors));
    errors = lgn_header_model_selftest();
    if (errors != 0) fail($sformatf("header model self-test: %0d errors", errors));
    errors = lgn_regs_selftest();
    if (errors != 0) fail($sformatf("register check self-test: %0d errors", errors));

    lgn_rx_model_build(NUM_ANT, N_MAX);
    // +model_probe_estimates feeds the back end the design's own pilot reports and estimates
    if ($test$plusargs("model_probe_estimates")) lgn_rx_model_probe_estimates(1);
    env = new(ctl, in_if, out_if, apb_if, NUM_ANT, N_MAX, IN_W);
    begin
      string log_path;
      if ($value$plusargs("sample_log=%s", log_path)) lgn_model_log(log_path);
      if ($value$plusargs("channel_log=%s", log_path)) lgn_model_channel_log(log_path);
    end
    env.monitor.ready_duty = 70;
    if (test_name.substr(0, 9) == "b2b_frames") env.monitor.stall_per_mille = 0;
    env.monitor.stall_max = CLOCKS_PER_SAMPLE *
        ((1 << log2n) + guard_len(1 << log2n, guard_e'(guard)));
    env.monitor.stall_gap = 10 * env.monitor.stall_max;
    setup_channel(log2n, guard);
    if (test_name.substr(0, 9) == "idle_start" || $test$plusargs("input_after_cfg"))
      env.radio.running = 0;

    reset_dut();
    env.start();
    configure(log2n, guard);
    // headers at 0 dB carry channel errors that the header checker would count as wrong
    if (header_check && test_name != "detect_rate")
      fork
        header_checker();
      join_none

    // a test name may carry a suffix naming its variant
    if (test_name.substr(0, 3) == "e2e_") test_e2e();
    else if (test_name.substr(0, 9) == "b2b_frames") test_b2b();
    else if (test_name == "cfg_midframe") test_cfg_midframe();
    else if (test_name == "dp_reset_stall") test_dp_reset_stall();
    else if (test_name == "hw_reset_traffic") test_hw_reset_traffic();
    else if (test_name == "hdr_errors") test_hdr_errors();
    else if (test_name.substr(0, 3) == "cfo_") test_cfo();
    else if (test_name.substr(0, 12) == "preamble_seed") test_preamble_seed();
    else if (test_name == "cfg_idle") test_cfg_idle();
    else if (test_name == "false_alarm") test_false_alarm();
    else if (test_name == "b2b_boundary_stall") test_b2b_boundary_stall();
    else if (test_name == "frame_end_stall") test_frame_end_stall();
    else if (test_name == "detect_rate") test_detect_rate();
    else if (test_name == "output_overrun") test_output_overrun();
    else if (test_name.substr(0, 10) == "hdr_errors_") test_hdr_errors();
    else if (test_name.substr(0, 5) == "builds") test_builds();
    else begin
      handled = 1'b0;
      if (!handled) run_budget_test(handled);
      if (!handled) run_lock_test(handled);
      if (!handled) run_acq_test(handled);
      if (!handled) run_random_test(handled);
      if (!handled) run_sync_test(handled);
      if (!handled) run_regs_test(handled);
      if (!handled) run_frame_end_test(handled);
      if (!handled) run_drift_test(handled);
      if (!handled) run_chest_test(handled);
      if (!handled) run_range_test(handled);
      if (!handled) run_zeros_test(handled);
      if (!handled) run_gap_test(handled);
      if (!handled) run_level_test(handled);
      if (!handled) run_quiet_spell_test(handled);
      if (!handled) run_quiet_test(handled);
      if (!handled) run_antoff_test(handled);
      if (!handled) run_level_step_test(handled);
      if (!handled) fail($sformatf("unknown test %s", test_name));
    end

    check_model();
    if (ctl.rst_n === 1'b1) begin
      check_model_counters();
      check_model_events();
    end
    report_stats();
    report_error_spread();
    report_registers();
    check_model_registers();
    if ($test$plusargs("show_gain")) report_gain_events();
    begin
      string record_path;
      if ($value$plusargs("record=%s", record_path)) lgn_model_write_record(record_path);
    end
    if (failures == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s %s", test_name, first_failure);
      $error("%0d checks failed", failures);
    end
    $finish;
  end

  // watchdog
  initial begin
    #1;
    wait (clock_count >= watchdog_clocks);
    report_stats();
    $display("FAIL %s watchdog after %0d clocks", test_name, watchdog_clocks);
    $error("watchdog after %0d clocks", watchdog_clocks);
    $finish;
  end

  // The receiver model sees the resets and the register writes as the ports
  // do. This block stays after the other processes of the module, so that
  // their random seeds are those they had before it was added. Its clock
  // count is that of the stage probes, and a transfer acts in the clock
  // before the one that completes it.
  always @(posedge clk) begin
    port_cycle++;
    if (ctl.rst_n !== 1'b1) begin
      lgn_regs_reset(port_cycle);
      port_irq = 1'b0;
    end else begin
      if (apb_if.psel && apb_if.penable && apb_if.pready === 1'b1)
        lgn_regs_transfer(port_cycle - 1, int'(apb_if.pwrite), int'(apb_if.paddr),
                          apb_if.pwrite ? apb_if.pwdata : apb_if.prdata, int'(apb_if.pstrb));
      if (ctl.irq !== port_irq) begin
        port_irq = ctl.irq;
        lgn_regs_irq(port_cycle, int'(port_irq === 1'b1));
      end
      if (out_if.tvalid === 1'b1 && out_if.tready === 1'b1 && out_if.tlast === 1'b1)
        lgn_regs_frame_out(port_cycle);
    end
    if (ctl.rst_n !== 1'b1) lgn_rx_model_hardware_reset();
    else if (apb_if.psel && apb_if.penable && apb_if.pready === 1'b1 && apb_if.pwrite &&
             apb_if.paddr == TB_REG_CFG)
      lgn_rx_model_iterations(int'(apb_if.pwdata[TB_CFG_ITER_LSB+:PASS_W]));
    else if (apb_if.psel && apb_if.penable && apb_if.pready === 1'b1 && apb_if.pwrite &&
             apb_if.paddr == TB_REG_CTRL && apb_if.pwdata[lgn_cofdm_regs_pkg::LGN_CONTROL_CNT_CLEAR_LSB])
      lgn_rx_model_clear_counters();
  end

  // register writes reach the sequencer model in their first access clock, counted as the stage
  // probes count clocks
  logic apb_setup_seen = 1'b0;
  always @(posedge clk) begin
    if (ctl.rst_n === 1'b1 && apb_if.psel && apb_if.penable && apb_if.pwrite && apb_setup_seen)
      lgn_rx_model_register_write(clock_count + 1, int'(apb_if.paddr), apb_if.pwdata,
                                  int'(apb_if.pstrb));
    apb_setup_seen <= apb_if.psel && !apb_if.penable;
  end

  // after every other process, so that the tests' random stimulus is unchanged
  lgn_front_monitor #(
      .NUM_ANT(NUM_ANT),
      .N_MAX  (N_MAX),
      .IN_W   (IN_W)
  ) front_monitor (
      .clk        (clk),
      .rst_n      (ctl.rst_n),
      .tvalid     (in_if.tvalid),
      .tready     (in_if.tready),
      .tdata      (in_if.tdata),
      .gain_code  (in_if.gain_code),
      .gain_update(in_if.gain_update),
      .psel       (apb_if.psel),
      .penable    (apb_if.penable),
      .pwrite     (apb_if.pwrite),
      .paddr      (apb_if.paddr),
      .pwdata     (apb_if.pwdata),
      .pstrb      (apb_if.pstrb)
  );

endmodule
