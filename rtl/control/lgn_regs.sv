module lgn_regs
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type rx_cfg_t = lgn_pkg::rx_cfg_t,
    parameter type rx_status_t = lgn_pkg::rx_status_t,
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type event_t = lgn_pkg::event_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [  APB_ADDR_W-1:0] paddr,
    input  logic        [  APB_DATA_W-1:0] pwdata,
    input  logic        [APB_DATA_W/8-1:0] pstrb,
    // protection attributes carry no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           pready,
    output logic        [  APB_DATA_W-1:0] prdata,
    output logic                           pslverr,
    output rx_cfg_t                        cfg,
    output logic                           clear_req,
    input  rx_status_t                     status,
    input  logic                           hdr_valid,
    input  hdr_result_t                    hdr,
    input  logic        [NUM_COUNTERS-1:0] cnt_inc,
    input  logic                           event_valid,
    input  event_t                         event_entry,
    output logic                           irq
);

  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam int unsigned NumEvents = 10;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogPtrW = $clog2(LogDepth);
  localparam int unsigned LogCountW = LogPtrW + 1;
  localparam int unsigned InfoWords = (HDR_INFO_LONG + APB_DATA_W - 1) / APB_DATA_W;
  localparam logic [3:0] EventEmpty = 4'hF;
  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4C47_0100;

  // word addresses
  localparam logic [WordW-1:0] AddrId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] AddrBuild = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] AddrControl = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] AddrFrame = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] AddrCfoInit = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] AddrTrack = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] AddrAgcLevel = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] AddrAgcTiming = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] AddrDet = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] AddrXcorr = WordW'('h02C >> 2);
  localparam logic [WordW-1:0] AddrLockLevel = WordW'('h030 >> 2);
  localparam logic [WordW-1:0] AddrLockRun = WordW'('h034 >> 2);
  localparam logic [WordW-1:0] AddrLockPower = WordW'('h038 >> 2);
  localparam logic [WordW-1:0] AddrStatus = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] AddrCfo = WordW'('h044 >> 2);
  localparam logic [WordW-1:0] AddrSnr = WordW'('h048 >> 2);
  localparam logic [WordW-1:0] AddrTime = WordW'('h04C >> 2);
  localparam logic [WordW-1:0] AddrIrqStatus = WordW'('h050 >> 2);
  localparam logic [WordW-1:0] AddrIrqEnable = WordW'('h054 >> 2);
  localparam logic [WordW-1:0] AddrEvent = WordW'('h058 >> 2);
  localparam logic [WordW-1:0] AddrEventTime = WordW'('h05C >> 2);
  localparam logic [WordW-1:0] AddrEventStatus = WordW'('h060 >> 2);
  localparam logic [WordW-1:0] AddrHdrStatus = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] AddrHdrFrame = WordW'('h084 >> 2);
  localparam logic [WordW-1:0] AddrHdrInfo = WordW'('h088 >> 2);
  localparam logic [WordW-1:0] AddrCounter = WordW'('h100 >> 2);

  // configuration reset values
  localparam logic [APB_DATA_W-1:0] FrameReset = 32'h0000_2328;
  localparam logic [APB_DATA_W-1:0] TrackReset = 32'h0000_0014;
  localparam logic [APB_DATA_W-1:0] AgcLevelReset = 32'h8416_7840;
  localparam logic [APB_DATA_W-1:0] AgcTimingReset = 32'h0020_4010;
  // one antenna needs a higher threshold for the same false-alarm rate
  localparam logic [APB_DATA_W-1:0] DetReset = (CFG.num_ant == 1) ? 32'h0020_004D : 32'h0020_0033;
  localparam logic [APB_DATA_W-1:0] XcorrReset = 32'h0000_7980;
  localparam logic [APB_DATA_W-1:0] LockLevelReset = 32'h2000_0600;
  localparam logic [APB_DATA_W-1:0] LockRunReset = 32'h0000_0024;
  localparam logic [APB_DATA_W-1:0] LockPowerReset = 32'h0060_0078;

  // writable bits of each configuration word
  localparam logic [APB_DATA_W-1:0] FrameMask = 32'h0000_333F;
  localparam logic [APB_DATA_W-1:0] TrackMask = 32'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] AgcTimingMask = 32'h003F_FFFF;
  localparam logic [APB_DATA_W-1:0] DetMask = 32'h03FF_00FF;
  localparam logic [APB_DATA_W-1:0] XcorrMask = 32'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] LockRunMask = 32'h0000_00FF;
  localparam logic [APB_DATA_W-1:0] LockPowerMask = 32'h0FFF_00FF;

  // APB request, captured in its first clock and decoded in the next
  logic idle;
  logic start;
  logic decode;
  logic req_write;
  logic [WordW-1:0] word;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [APB_DATA_W/8-1:0] req_strb;
  logic req_read;
  logic req_writes;
  logic mapped;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] byte_mask;

  // registers are whole words, so the byte offset is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] byte_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign byte_offset = paddr[1:0];

  // A transfer starts in the first clock of psel outside a transfer, which is
  // its setup clock, or the first clock after reset for an access held across
  // the reset. It acts in the next clock and pready follows, so each transfer
  // has one wait state.
  assign idle = !decode && !pready;
  assign start = psel && idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode <= 1'b0;
    end else begin
      decode <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      req_write <= pwrite;
      word      <= paddr[APB_ADDR_W-1:2];
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end
  end

  assign req_read   = decode && !req_write;
  assign req_writes = decode && req_write;

  // response, from flip-flops only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= decode;
      pslverr <= decode && !mapped;
      prdata  <= (req_read && mapped) ? read_data : '0;
    end
  end

  // write data and strobes
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{req_strb[b]}};
    end
  end

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value,
                                                  logic [APB_DATA_W-1:0] mask);
    return (old_value & ~(byte_mask & mask)) | (req_wdata & byte_mask & mask);
  endfunction

  function automatic logic written(logic [WordW-1:0] address);
    return req_writes && (word == address);
  endfunction

  // configuration words
  logic                  enable;
  logic [APB_DATA_W-1:0] frame_word;
  logic [APB_DATA_W-1:0] cfo_init_word;
  logic [APB_DATA_W-1:0] track_word;
  logic [APB_DATA_W-1:0] agc_level_word;
  logic [APB_DATA_W-1:0] agc_timing_word;
  logic [APB_DATA_W-1:0] det_word;
  logic [APB_DATA_W-1:0] xcorr_word;
  logic [APB_DATA_W-1:0] lock_level_word;
  logic [APB_DATA_W-1:0] lock_run_word;
  logic [APB_DATA_W-1:0] lock_power_word;
  logic [ NumEvents-1:0] irq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable          <= 1'b1;
      frame_word      <= FrameReset;
      cfo_init_word   <= '0;
      track_word      <= TrackReset;
      agc_level_word  <= AgcLevelReset;
      agc_timing_word <= AgcTimingReset;
      det_word        <= DetReset;
      xcorr_word      <= XcorrReset;
      lock_level_word <= LockLevelReset;
      lock_run_word   <= LockRunReset;
      lock_power_word <= LockPowerReset;
      irq_enable      <= '0;
    end else begin
      if (written(AddrControl) && req_strb[0]) enable <= req_wdata[0];
      if (written(AddrFrame)) frame_word <= merge(frame_word, FrameMask);
      if (written(AddrCfoInit)) cfo_init_word <= merge(cfo_init_word, '1);
      if (written(AddrTrack)) track_word <= merge(track_word, TrackMask);
      if (written(AddrAgcLevel)) agc_level_word <= merge(agc_level_word, '1);
      if (written(AddrAgcTiming)) agc_timing_word <= merge(agc_timing_word, AgcTimingMask);
      if (written(AddrDet)) det_word <= merge(det_word, DetMask);
      if (written(AddrXcorr)) xcorr_word <= merge(xcorr_word, XcorrMask);
      if (written(AddrLockLevel)) lock_level_word <= merge(lock_level_word, '1);
      if (written(AddrLockRun)) lock_run_word <= merge(lock_run_word, LockRunMask);
      if (written(AddrLockPower)) lock_power_word <= merge(lock_power_word, LockPowerMask);
      if (written(AddrIrqEnable)) begin
        irq_enable <= NumEvents'(merge(APB_DATA_W'(irq_enable), (APB_DATA_W'(1) << NumEvents) - 1));
      end
    end
  end

  always_comb begin
    cfg                     = '0;
    cfg.enable              = enable;
    cfg.log2n               = frame_word[3:0];
    cfg.guard               = guard_e'(frame_word[5:4]);
    cfg.iterations          = frame_word[9:8];
    cfg.time_interp         = frame_word[13:12];
    cfg.cfo_init            = cfo_init_word;
    cfg.track_gain          = track_word[15:0];
    cfg.agc.target          = agc_level_word[7:0];
    cfg.agc.clip_level      = agc_level_word[15:8];
    cfg.agc.attack_step     = agc_level_word[19:16];
    cfg.agc.decay_step      = agc_level_word[23:20];
    cfg.agc.window_log2     = agc_level_word[31:24];
    cfg.agc.settle          = agc_timing_word[11:0];
    cfg.agc.delay           = agc_timing_word[15:12];
    cfg.agc.init_gain       = agc_timing_word[21:16];
    cfg.det.threshold       = det_word[7:0];
    cfg.det.plateau_min     = det_word[25:16];
    cfg.det.xcorr_threshold = xcorr_word[7:0];
    cfg.det.xcorr_window    = xcorr_word[15:8];
    cfg.lock.snr_low        = lock_level_word[15:0];
    cfg.lock.phase_jump     = lock_level_word[31:16];
    cfg.lock.recover_run    = lock_run_word[3:0];
    cfg.lock.bad_run        = lock_run_word[7:4];
    cfg.lock.power_floor    = lock_power_word[7:0];
    cfg.lock.power_run      = lock_power_word[27:16];
  end

  // control pulses
  logic counter_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_req     <= 1'b0;
      counter_clear <= 1'b0;
    end else begin
      clear_req     <= written(AddrControl) && req_strb[0] && req_wdata[1];
      counter_clear <= written(AddrControl) && req_strb[0] && req_wdata[2];
    end
  end

  // free-running time stamp
  logic [APB_DATA_W-1:0] time_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_count <= '0;
    end else begin
      time_count <= time_count + 1'b1;
    end
  end

  // Saturating counters, where an increment in the clock of a clear leaves 1.
  // The increments are registered first, because the event strobes are
  // decoded late in the clock by the units that raise them.
  logic [NUM_COUNTERS-1:0][APB_DATA_W-1:0] counter;
  logic [NUM_COUNTERS-1:0]                 counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted <= '0;
      counter <= '0;
    end else begin
      counted <= cnt_inc;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (counter_clear) begin
          counter[i] <= APB_DATA_W'(counted[i]);
        end else if (counted[i] && counter[i] != '1) begin
          counter[i] <= counter[i] + 1'b1;
        end
      end
    end
  end

  // last header
  hdr_result_t hdr_q;
  logic        hdr_captured;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q        <= '0;
      hdr_captured <= 1'b0;
    end else if (hdr_valid) begin
      hdr_q        <= hdr;
      hdr_captured <= 1'b1;
    end
  end

  // event log
  event_t [  LogDepth-1:0]                 log_entry;
  logic   [  LogDepth-1:0][APB_DATA_W-1:0] log_time;
  logic   [   LogPtrW-1:0]                 log_wr;
  logic   [   LogPtrW-1:0]                 log_rd;
  logic   [ LogCountW-1:0]                 log_count;
  logic                                    log_full;
  logic                                    log_empty;
  logic                                    log_pop;
  logic                                    log_overflow;
  logic   [APB_DATA_W-1:0]                 popped_time;

  assign log_full  = (log_count == LogCountW'(LogDepth));
  assign log_empty = (log_count == '0);
  assign log_pop   = req_read && (word == AddrEvent) && !log_empty;

  // A push into a full log without a pop drops the oldest entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wr    <= '0;
      log_rd    <= '0;
      log_count <= '0;
    end else begin
      if (event_valid) begin
        log_wr <= log_wr + 1'b1;
      end
      if (log_pop || (event_valid && log_full)) begin
        log_rd <= log_rd + 1'b1;
      end
      if (event_valid && !log_pop && !log_full) begin
        log_count <= log_count + 1'b1;
      end else if (log_pop && !event_valid) begin
        log_count <= log_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      log_entry[log_wr] <= event_entry;
      log_time[log_wr]  <= time_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_time <= '0;
    end else if (log_pop) begin
      popped_time <= log_time[log_rd];
    end
  end

  // sticky flags, where a set wins over a clear in the same clock
  logic [NumEvents-1:0] irq_status;
  logic [NumEvents-1:0] irq_set;
  logic [NumEvents-1:0] irq_clear;
  logic                 overflow_set;

  assign overflow_set = event_valid && log_full && !log_pop;

  always_comb begin
    irq_set = '0;
    if (event_valid && (APB_DATA_W'(event_entry.code) < NumEvents)) begin
      irq_set[event_entry.code] = 1'b1;
    end
    irq_clear = '0;
    if (written(AddrIrqStatus)) begin
      irq_clear = NumEvents'(req_wdata & byte_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status   <= '0;
      log_overflow <= 1'b0;
      irq          <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (overflow_set) begin
        log_overflow <= 1'b1;
      end else if (written(AddrEventStatus) && req_strb[1] && req_wdata[8]) begin
        log_overflow <= 1'b0;
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // read mux
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    case (word)
      AddrId:        read_data = IdValue;
      AddrBuild: begin
        read_data[1:0]  = 2'(CFG.num_ant);
        read_data[7:4]  = 4'(log2_n_max(CFG));
        read_data[12:8] = 5'(CFG.in_w);
      end
      AddrControl:   read_data[0] = enable;
      AddrFrame:     read_data = frame_word;
      AddrCfoInit:   read_data = cfo_init_word;
      AddrTrack:     read_data = track_word;
      AddrAgcLevel:  read_data = agc_level_word;
      AddrAgcTiming: read_data = agc_timing_word;
      AddrDet:       read_data = det_word;
      AddrXcorr:     read_data = xcorr_word;
      AddrLockLevel: read_data = lock_level_word;
      AddrLockRun:   read_data = lock_run_word;
      AddrLockPower: read_data = lock_power_word;
      AddrStatus: begin
        read_data[1:0]   = status.lock_state;
        read_data[4]     = status.cfg_error;
        read_data[13:8]  = status.gain[0];
        read_data[21:16] = (CFG.num_ant > 1) ? status.gain[1] : '0;
      end
      AddrCfo:       read_data = APB_DATA_W'(status.cfo);
      AddrSnr:       read_data = APB_DATA_W'(status.snr);
      AddrTime:      read_data = time_count;
      AddrIrqStatus: read_data = APB_DATA_W'(irq_status);
      AddrIrqEnable: read_data = APB_DATA_W'(irq_enable);
      AddrEvent: begin
        if (log_empty) begin
          read_data[3:0] = EventEmpty;
        end else begin
          read_data[3:0]  = log_entry[log_rd].code;
          read_data[15:4] = log_entry[log_rd].detail;
        end
      end
      AddrEventTime: read_data = popped_time;
      AddrEventStatus: begin
        read_data[4:0] = 5'(log_count);
        read_data[8]   = log_overflow;
      end
      AddrHdrStatus: begin
        read_data[2:0]   = hdr_q.status;
        read_data[3]     = hdr_captured;
        read_data[5:4]   = hdr_q.constellation;
        read_data[9:8]   = hdr_q.fft_code;
        read_data[13:12] = hdr_q.guard;
        read_data[19:16] = hdr_q.corrected;
        read_data[31:24] = hdr_q.num_data;
      end
      AddrHdrFrame:  read_data = APB_DATA_W'(hdr_q.frame_count);
      default: begin
        mapped = 1'b0;
        for (int i = 0; i < InfoWords; i++) begin
          if (word == AddrHdrInfo + WordW'(i)) begin
            mapped    = 1'b1;
            read_data = APB_DATA_W'(hdr_q.info >> (APB_DATA_W * i));
          end
        end
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (word == AddrCounter + WordW'(i)) begin
            mapped    = 1'b1;
            read_data = counter[i];
          end
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> psel && penable && $stable(paddr));
  access_held :
  assert property (@(posedge clk) disable iff (!rst_n) decode |-> psel && penable);
  ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LogCountW'(LogDepth));
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> !log_empty);
  clear_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clear_req |=> !clear_req || $past(
      written(AddrControl)
  ));
  no_error_on_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> !mapped);
  set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> |(irq_status & $past(irq_set)));
`endif

endmodule
