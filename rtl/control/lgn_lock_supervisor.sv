module lgn_lock_supervisor
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type event_t = lgn_pkg::event_t,
    parameter int unsigned LEVEL_W = 8,
    parameter int unsigned POWER_RUN_W = 12
) (
    input  logic                                        clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        clear,
    // the pilot thresholds serve the pilot estimator
    // verilator lint_off UNUSEDSIGNAL
    input  lock_cfg_t                                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ POWER_RUN_W-1:0]              period,
    input  logic        [ POWER_RUN_W-1:0]              search_period,
    input  logic                                        pair_valid,
    input  logic        [      SIDX_W-1:0]              pair_sidx,
    input  logic        [ CFG.num_ant-1:0]              level_valid,
    input  logic        [ CFG.num_ant-1:0][LEVEL_W-1:0] level,
    input  logic        [ CFG.num_ant-1:0][LEVEL_W-1:0] peak,
    input  logic                                        frame_start,
    input  logic                                        frame_early,
    input  logic                                        frame_intrude,
    input  logic                                        frame_moved,
    input  logic                                        candidate_taken,
    input  logic                                        candidate_before_end,
    input  logic                                        frame_slipped,
    input  logic                                        frame_refused,
    input  logic                                        window_refused,
    input  logic        [      SIDX_W-1:0]              acq_start,
    input  logic        [      SIDX_W-1:0]              acq_end,
    input  logic        [      SIDX_W-1:0]              acq_late,
    input  logic        [      SIDX_W-1:0]              frame_end_sidx,
    input  logic                                        frame_end_update,
    input  logic                                        frame_end,
    input  logic                                        frame_lost,
    input  logic                                        false_alarm,
    input  logic                                        cut,
    input  logic                                        cfg_error,
    input  logic                                        skew_error,
    input  logic                                        hdr_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_result_t                                 hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [       SYM_W-1:0]              timeline_sym,
    input  logic                                        mark_valid,
    input  logic        [       SYM_W-1:0]              mark_sym,
    input  logic                                        mark_bad,
    input  logic                                        mark_jump,
    output lock_state_e                                 lock_state,
    output logic                                        last_bad,
    output logic                                        released,
    output logic                                        tail_wait,
    output logic                                        tail_erase,
    input  logic                                        range_spoilt,
    output logic                                        acq_spoilt,
    output logic                                        quiet_valid,
    output logic        [      SIDX_W-1:0]              quiet_until,
    output logic        [NUM_COUNTERS-1:0]              cnt_inc,
    output logic                                        event_valid,
    output event_t                                      event_entry
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EPTR_W = $clog2(EVENT_DEPTH);
  localparam int unsigned NUM_SOURCES = 9;
  localparam int unsigned RUN_COUNT_W = 4;
  localparam logic [LEVEL_W-1:0] PAUSE_MARGIN = LEVEL_W'(36);
  localparam logic [LEVEL_W-1:0] DIP_MARGIN = LEVEL_W'(44);
  localparam int unsigned STOP_CLOCKS = 512;
  localparam int unsigned STOP_W = $clog2(STOP_CLOCKS) + 1;
  localparam int unsigned ZERO_REACH = 15;
  localparam int unsigned RUNNING_W = LEVEL_W + 2;
  localparam logic [RUNNING_W:0] FALL_MARGIN = (RUNNING_W + 1)'(80);
  localparam logic [RUNNING_W:0] SILENT_MARGIN = (RUNNING_W + 1)'(224);
  localparam int unsigned BLOCK_W = 8;
  localparam logic [LEVEL_W:0] RETURN_RISE = (LEVEL_W + 1)'(40);
  localparam int unsigned DEPTH = sample_depth(CFG);

  typedef enum int unsigned {
    SRC_HDR = 0,
    SRC_FALSE_ALARM = 1,
    SRC_FRAME_END = 2,
    SRC_CUT = 3,
    SRC_CFG = 4,
    SRC_SKEW = 5,
    SRC_DETECT = 6,
    SRC_LOSS = 7,
    SRC_RELOCK = 8
  } source_e;

  lock_state_e                   state;

  // strobes of the other units, one clock late
  logic                          candidate_taken_q;
  logic                          candidate_before_end_q;
  logic                          hdr_refused_q;
  logic                          range_refused_q;
  logic                          hdr_good;
  logic                          span_valid;
  logic        [     SIDX_W-1:0] span_first;
  logic        [     SIDX_W-1:0] span_last;
  logic                          span_near;
  logic        [     SIDX_W-1:0] span_lapse;
  logic                          span_in_acq;
  logic        [         NA-1:0] risen;
  logic                          drop_back;
  logic                          all_risen_q;
  logic        [     SIDX_W-1:0] back_sidx;
  logic                          back_in_acq;
  logic                          frame_lost_q;
  logic                          cut_q;
  logic                          cfg_error_q;
  logic                          skew_error_q;
  logic                          hdr_valid_q;
  logic                          hdr_ok_q;
  logic        [            2:0] hdr_status_q;
  logic        [            3:0] hdr_corrected_q;
  logic                          mark_valid_q;
  logic                          mark_bad_q;
  logic                          mark_jump_q;
  logic        [      SYM_W-1:0] mark_sym_q;
  logic        [      SYM_W-1:0] recover_from;
  logic                          mark_counts;

  // lock held since a good header, and lost in the frame being acquired
  logic                          linked;
  logic                          lost_in_frame;
  logic                          watch;
  logic        [POWER_RUN_W-1:0] watch_period;
  logic        [POWER_RUN_W+1:0] watch_count;
  logic        [POWER_RUN_W+1:0] watch_limit;
  logic        [POWER_RUN_W+1:0] pause_limit;
  logic        [POWER_RUN_W+1:0] gap_limit;
  logic        [POWER_RUN_W+1:0] short_limit;
  logic                          pause_seen;
  logic                          watch_stop;
  logic                          taken_seen;
  logic                          taken_early_seen;
  logic                          tail_spoilt;
  logic        [     SIDX_W-1:0] hold_start;
  logic        [     SIDX_W-1:0] hold_limit;
  logic        [POWER_RUN_W+3:0] idle_clocks;
  logic                          hold_done;
  logic        [  POWER_RUN_W:0] quiet_count;
  logic                          transmission_end;
  logic                          frame_missing;
  logic                          in_flight;

  // quality mark runs
  logic        [RUN_COUNT_W-1:0] bad_count;
  logic        [RUN_COUNT_W-1:0] good_count;
  logic        [RUN_COUNT_W-1:0] bad_limit;
  logic        [RUN_COUNT_W-1:0] good_limit;
  logic                          mark_loss;
  logic                          recovered;

  // input power
  logic        [         NA-1:0] below;
  logic                          all_below;
  logic        [POWER_RUN_W-1:0] run;
  logic                          drop;
  logic                          drop_q;
  logic                          drop_hit;
  logic                          drop_end;
  logic                          drop_long;
  logic        [     SIDX_W-1:0] drop_start;
  logic                          run_first;
  logic                          date_fixed;
  logic                          date_at_fall;
  logic        [     SIDX_W-1:0] drop_date;
  logic        [     SIDX_W-1:0] drop_from;
  logic                          drop_in_frame;
  logic                          long_seen;
  logic                          drop_recent;
  logic                          power_loss;

  // drops judged once the header gives the frame's end
  logic        [     SIDX_W-1:0] first_end;
  logic                          end_known;
  logic                          late_hit;
  logic                          late_seen;
  logic        [     SIDX_W-1:0] late_start;
  logic                          late_loss;

  // transmitter pause between frames
  logic        [    LEVEL_W-1:0] pause_level;
  logic        [         NA-1:0] paused;
  logic                          all_paused;
  logic        [POWER_RUN_W-1:0] pause_run;
  logic                          pause;

  // dips of one antenna, which a gap or a signal dropout shows
  logic        [    LEVEL_W-1:0] dip_level;
  logic        [         NA-1:0] dipped;
  logic                          any_dipped;
  logic        [POWER_RUN_W-1:0] dip_run;
  logic                          dip;
  logic                          dip_seen;

  // input stops, which a slip shows
  logic        [     STOP_W-1:0] idle_run;
  logic                          stop_seen;
  logic        [     SIDX_W-1:0] stop_sidx;
  logic        [     SIDX_W-1:0] tail_from;
  logic                          stop_counts;
  logic        [POWER_RUN_W-1:0] guard_size;
  logic        [     SIDX_W-1:0] window_end;
  logic                          tail_slip;

  // zeros over the end of the last data symbol
  logic        [         NA-1:0] silent;
  logic                          all_silent;
  logic                          all_below_q;
  logic                          fall;
  logic                          tail_reach;
  logic                          fall_in_tail;
  logic                          tail_zero;

  // falls of the signal against its running level, in sixteenths of a decibel
  logic        [         NA-1:0] running_known;
  logic        [         NA-1:0] fallen;
  logic                          all_fallen;
  logic                          all_fallen_q;
  logic                          fall_begins;
  logic        [     SIDX_W-1:0] fall_sidx;
  logic        [     SIDX_W-1:0] fall_from;
  logic                          fall_at_end;
  logic                          fall_recorded;
  logic                          fall_loss;
  logic                          fall_declared;

  logic                          loss;
  logic                          slipped;
  logic                          header_failed;
  logic                          late_bad;
  logic                          relock;

  // event sources of this cycle
  logic        [NUM_SOURCES-1:0] raise;
  event_t      [NUM_SOURCES-1:0] raised;

  // event queue
  logic                          queue_ready;
  // the fill level is not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic        [       EPTR_W:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                          push;
  event_t                        push_entry;
  logic                          pick_any;
  logic        [NUM_SOURCES-1:0] pending;
  logic        [NUM_SOURCES-1:0] sources;
  logic        [NUM_SOURCES-1:0] chosen;

  // payloads of waiting events
  event_t      [NUM_SOURCES-1:0] held;

  function automatic logic [NUM_SOURCES-1:0] pick_mask(logic [NUM_SOURCES-1:0] request);
    logic [NUM_SOURCES-1:0] mask;
    mask = '0;
    for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
      if (request[i]) begin
        mask    = '0;
        mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  // input strobes
  assign hdr_good = hdr_valid && !clear && (hdr.status == HDR_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_taken_q      <= 1'b0;
      candidate_before_end_q <= 1'b0;
      hdr_refused_q          <= 1'b0;
      range_refused_q        <= 1'b0;
      frame_lost_q           <= 1'b0;
      cut_q                  <= 1'b0;
      cfg_error_q            <= 1'b0;
      skew_error_q           <= 1'b0;
      hdr_valid_q            <= 1'b0;
      hdr_ok_q               <= 1'b0;
      hdr_status_q           <= '0;
      hdr_corrected_q        <= '0;
      mark_valid_q           <= 1'b0;
      mark_bad_q             <= 1'b0;
      mark_jump_q            <= 1'b0;
      mark_sym_q             <= '0;
    end else begin
      candidate_taken_q      <= candidate_taken && !clear;
      candidate_before_end_q <= candidate_before_end;
      hdr_refused_q          <= hdr_good && (acq_spoilt || range_spoilt);
      range_refused_q        <= hdr_good && !acq_spoilt && range_spoilt;
      frame_lost_q           <= frame_lost && !clear;
      cut_q                  <= cut && !clear;
      cfg_error_q            <= cfg_error;
      skew_error_q           <= skew_error;
      hdr_valid_q            <= hdr_valid && !clear;
      hdr_ok_q               <= hdr.status == HDR_OK;
      hdr_status_q           <= hdr.status;
      hdr_corrected_q        <= hdr.corrected;
      mark_valid_q           <= mark_valid && !clear;
      mark_bad_q             <= mark_bad;
      mark_jump_q            <= mark_jump;
      mark_sym_q             <= mark_sym;
    end
  end

  // runs of quality marks
  assign bad_limit  = (cfg.bad_run == '0) ? RUN_COUNT_W'(1) : cfg.bad_run;
  assign good_limit = (cfg.recover_run == '0) ? RUN_COUNT_W'(1) : cfg.recover_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_count  <= '0;
      good_count <= '0;
    end else if (clear || hdr_valid_q) begin
      bad_count  <= '0;
      good_count <= '0;
    end else if (loss) begin
      good_count <= '0;
    end else if (mark_valid_q) begin
      if (mark_bad_q) begin
        good_count <= '0;
        if (bad_count != '1) begin
          bad_count <= bad_count + 1'b1;
        end
      end else begin
        bad_count <= '0;
        if (good_count != '1 && mark_counts) begin
          good_count <= good_count + 1'b1;
        end
      end
    end
  end

  assign mark_loss = mark_valid_q &&
      (mark_jump_q || (mark_bad_q && (bad_count + 1'b1 >= bad_limit)));
  assign recovered = mark_counts && !mark_bad_q && (good_count + 1'b1 >= good_limit);

  // latest quality mark of the frame, good until its first report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bad <= 1'b0;
    end else if (clear || hdr_valid_q) begin
      last_bad <= 1'b0;
    end else if (mark_valid_q) begin
      last_bad <= mark_bad_q;
    end
  end

  // A power drop is seen before the symbols already in flight report, so their good marks do
  // not count towards recovery.
  assign mark_counts = mark_valid_q && (mark_sym_q >= recover_from);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_from <= '0;
    end else if (clear || hdr_valid_q) begin
      recover_from <= '0;
    end else if (loss && power_loss) begin
      recover_from <= timeline_sym;
    end
  end

  // input power below the floor on every antenna
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below <= '0;
    end else if (clear) begin
      below <= '0;
    end else begin
      for (int a = 0; a < NA; a++) begin
        if (level_valid[a]) begin
          below[a] <= level[a] > cfg.power_floor;
        end
      end
    end
  end

  assign all_below = &below;

  // weakest level over the previous and the current block of pairs
  typedef struct packed {
    logic [LEVEL_W-1:0] previous;
    logic [LEVEL_W-1:0] current;
  } blocks_t;

  function automatic blocks_t age_blocks(blocks_t kept, logic restart, blocks_t start, logic turn,
                                         logic [LEVEL_W-1:0] level_now);
    blocks_t next;
    if (restart) begin
      next = start;
    end else if (turn) begin
      next.previous = kept.current;
      next.current  = level_now;
    end else begin
      next.previous = kept.previous;
      next.current  = (level_now > kept.current) ? level_now : kept.current;
    end
    return next;
  endfunction

  function automatic logic [LEVEL_W-1:0] blocks_weakest(blocks_t blocks);
    return (blocks.previous > blocks.current) ? blocks.previous : blocks.current;
  endfunction

  // pair blocks that age the weakest level
  logic [BLOCK_W-1:0] block_count;
  logic               block_turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
    end else if (clear) begin
      block_count <= '0;
    end else if (pair_valid) begin
      block_count <= block_count + 1'b1;
    end
  end

  assign block_turn = pair_valid && (block_count == '1);

  // The weakest level of each antenna over the current and the previous block since the latest drop
  // began, so that neither a quieter gap before a step down nor the AGC's slow rise after it makes
  // a return. A run becomes a drop only at its RUN-th pair, so the run keeps its own blocks from its
  // first pair and hands them to the drop.
  for (genvar a = 0; a < NA; a++) begin : g_return
    logic    [LEVEL_W-1:0] level_q;
    blocks_t               run_blocks;
    blocks_t               run_blocks_next;
    blocks_t               drop_blocks;
    blocks_t               drop_blocks_next;
    logic    [LEVEL_W-1:0] weakest;

    // run blocks from the run's first pair
    assign run_blocks_next = age_blocks(
        run_blocks, all_below && run == '0, '{previous: '0, current: level_q}, block_turn, level_q
    );

    // drop blocks, taken over from the run when the drop begins
    assign drop_blocks_next = age_blocks(
        drop_blocks, drop_hit, run_blocks_next, block_turn, level_q
    );

    assign weakest = drop_hit ? blocks_weakest(run_blocks) : blocks_weakest(drop_blocks);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q     <= '0;
        run_blocks  <= '0;
        drop_blocks <= '0;
      end else if (clear) begin
        level_q     <= '0;
        run_blocks  <= '0;
        drop_blocks <= '0;
      end else begin
        if (level_valid[a]) level_q <= level[a];
        run_blocks <= run_blocks_next;
        if (drop_hit || span_valid) drop_blocks <= drop_blocks_next;
      end
    end

    assign risen[a] = ({1'b0, level_q} + RETURN_RISE <= {1'b0, weakest});
  end

  // the latest drop came back on every antenna, and the pair where it last began to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_risen_q <= 1'b0;
      drop_back   <= 1'b0;
      back_sidx   <= '0;
    end else if (clear) begin
      all_risen_q <= 1'b0;
      drop_back   <= 1'b0;
    end else begin
      all_risen_q <= &risen;
      if (drop_hit) begin
        drop_back <= 1'b0;
      end else if (&risen && !all_risen_q) begin
        drop_back <= 1'b1;
        back_sidx <= pair_sidx;
      end
    end
  end

  // A pause between frames is judged 9 dB above the floor, because its noise lies only the
  // antenna's SNR below the AGC target and stays above the floor on an antenna under about 14 dB.
  // It must last a power run, because single windows of the signal dip that far.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused    <= '0;
      pause_run <= '0;
      dipped    <= '0;
      dip_run   <= '0;
    end else if (clear) begin
      paused    <= '0;
      pause_run <= '0;
      dipped    <= '0;
      dip_run   <= '0;
    end else begin
      for (int a = 0; a < NA; a++) begin
        if (level_valid[a]) begin
          paused[a] <= level[a] > pause_level;
          dipped[a] <= level[a] > dip_level;
        end
      end

      if (!all_paused) begin
        pause_run <= '0;
      end else if (pair_valid && pause_run != '1) begin
        pause_run <= pause_run + 1'b1;
      end

      if (!any_dipped) begin
        dip_run <= '0;
      end else if (pair_valid && dip_run != '1) begin
        dip_run <= dip_run + 1'b1;
      end
    end
  end

  assign pause_level = (cfg.power_floor > PAUSE_MARGIN) ? cfg.power_floor - PAUSE_MARGIN : '0;
  assign all_paused  = &paused;
  assign pause       = all_paused && (pause_run >= cfg.power_run);

  assign dip_level   = (cfg.power_floor > DIP_MARGIN) ? cfg.power_floor - DIP_MARGIN : '0;
  assign any_dipped  = |dipped;
  assign dip         = any_dipped && (dip_run >= cfg.power_run);

  // A slip stops the input for as long as its lost samples last, which no steady stream does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run  <= '0;
      stop_seen <= 1'b0;
      stop_sidx <= '0;
    end else if (clear) begin
      idle_run  <= '0;
      stop_seen <= 1'b0;
    end else if (pair_valid) begin
      idle_run <= '0;
      if (idle_run >= STOP_W'(STOP_CLOCKS)) begin
        stop_seen <= 1'b1;
        stop_sidx <= pair_sidx;
      end
    end else if (idle_run < STOP_W'(STOP_CLOCKS)) begin
      idle_run <= idle_run + 1'b1;
    end
  end

  assign tail_from   = frame_end_sidx - SIDX_W'(period);
  assign stop_counts = stop_seen && after_or_at(stop_sidx, tail_from);

  // G is N + G less its highest power of two, since G < N
  always_comb begin
    guard_size = '0;
    for (int b = 0; b < POWER_RUN_W; b++) begin
      if (period[b]) begin
        guard_size = period & ((POWER_RUN_W'(1) << b) - 1'b1);
      end
    end
  end

  assign window_end = frame_end_sidx - SIDX_W'(guard_size >> 3);

  assign all_silent = &silent;
  assign fall = all_below && !all_below_q;
  assign tail_reach = after_or_at(
      pair_sidx, tail_from
  ) && !after_or_at(
      pair_sidx, frame_end_sidx + SIDX_W'(ZERO_REACH)
  );

  // A level stepped down before the last data symbol keeps its fall outside the reach, although
  // the peaks of its windows move about the floor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_in_tail <= 1'b0;
    end else if (clear) begin
      fall_in_tail <= 1'b0;
    end else if (fall) begin
      fall_in_tail <= tail_reach;
    end
  end

  // Each antenna's running level follows a quarter of every step. A window is silent when every
  // sample lies below the floor and 14 dB below the running level, so a weak signal's own samples
  // near the floor do not pass for zeros.
  for (genvar a = 0; a < NA; a++) begin : g_running
    logic        [RUNNING_W-1:0] running;
    logic        [RUNNING_W-1:0] running_before;
    logic        [RUNNING_W-1:0] level_fine;
    logic        [RUNNING_W-1:0] peak_fine;
    logic signed [  RUNNING_W:0] step;

    assign level_fine = {level[a], 2'b00};
    assign peak_fine = {peak[a], 2'b00};
    assign running_before = running_known[a] ? running : level_fine;
    assign step = $signed({1'b0, level_fine}) - $signed({1'b0, running});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        silent[a] <= 1'b0;
      end else if (clear) begin
        silent[a] <= 1'b0;
      end else if (level_valid[a]) begin
        silent[a] <= (peak[a] > cfg.power_floor) &&
            ({1'b0, peak_fine} > {1'b0, running_before} + SILENT_MARGIN);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running_known[a] <= 1'b0;
        fallen[a]        <= 1'b0;
        running          <= '0;
      end else if (clear) begin
        running_known[a] <= 1'b0;
        fallen[a]        <= 1'b0;
      end else if (level_valid[a]) begin
        running_known[a] <= 1'b1;
        if (!running_known[a]) begin
          fallen[a] <= 1'b0;
          running   <= level_fine;
        end else begin
          fallen[a] <= {1'b0, level_fine} > {1'b0, running} + FALL_MARGIN;
          running   <= RUNNING_W'($signed({1'b0, running}) + (step >>> 2));
        end
      end
    end
  end

  assign all_fallen = &fallen;
  assign fall_begins = all_fallen && !all_fallen_q;
  assign fall_from = fall_begins ? pair_sidx : fall_sidx;

  // A fall that begins in the last data symbol's period and reaches below the floor is a dropout
  // over the frame's end, however late the level crosses the floor. It waits for the watch so
  // that the tail check erases the last symbol in the clock that declares it.
  assign fall_at_end = all_fallen && all_below && end_known && after_or_at(
      fall_from, tail_from
  ) && !after_or_at(
      fall_from, frame_end_sidx
  );
  assign fall_loss = watch && fall_declared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_fallen_q  <= 1'b0;
      fall_sidx     <= '0;
      fall_recorded <= 1'b0;
      fall_declared <= 1'b0;
    end else if (clear) begin
      all_fallen_q  <= 1'b0;
      fall_recorded <= 1'b0;
      fall_declared <= 1'b0;
    end else begin
      all_fallen_q <= all_fallen;
      fall_sidx    <= fall_from;
      if (frame_start) begin
        fall_recorded <= 1'b0;
        fall_declared <= 1'b0;
      end else begin
        if (fall_at_end) begin
          fall_recorded <= 1'b1;
        end
        fall_declared <= fall_recorded;
      end
    end
  end

  // Past the fall, only the peak shows zeros. The newest pair is the window's last sample or the
  // next one when every antenna shows it, so silence seen before the reach began before the end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_below_q <= 1'b0;
      tail_zero   <= 1'b0;
      tail_slip   <= 1'b0;
    end else if (clear) begin
      all_below_q <= 1'b0;
      tail_zero   <= 1'b0;
      tail_slip   <= 1'b0;
    end else begin
      all_below_q <= all_below;
      if (hdr_valid_q) begin
        tail_slip <= 1'b0;
      end else if (pair_valid && (idle_run >= STOP_W'(STOP_CLOCKS)) && after_or_at(
              pair_sidx, tail_from
          ) && !after_or_at(
              pair_sidx, window_end
          )) begin
        tail_slip <= 1'b1;
      end
      if (hdr_valid_q && !fall_at_end) begin
        tail_zero <= 1'b0;
      end else if (fall_at_end || (all_silent && tail_reach && (fall || fall_in_tail))) begin
        tail_zero <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run        <= '0;
      drop_q     <= 1'b0;
      drop_start <= '0;
    end else if (clear) begin
      run    <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop;
      if (all_below && run == '0) begin
        drop_start <= pair_sidx;
      end
      if (!all_below) begin
        run <= '0;
      end else if (pair_valid && run != '1) begin
        run <= run + 1'b1;
      end
    end
  end

  // A run is dated from the fall of the signal that holds at its first pair or begins during it,
  // because the level lags a drop and a weak signal's window can dip below the floor just before one.
  assign run_first = pair_valid && all_below && run == '0;
  assign date_at_fall = all_below && run != '0 && !date_fixed && fall_begins;
  assign drop_from = date_at_fall ? pair_sidx : drop_date;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      date_fixed <= 1'b0;
      drop_date  <= '0;
    end else if (clear) begin
      date_fixed <= 1'b0;
    end else if (run_first) begin
      date_fixed <= all_fallen;
      drop_date  <= all_fallen ? fall_from : pair_sidx;
    end else if (date_at_fall) begin
      date_fixed <= 1'b1;
      drop_date  <= pair_sidx;
    end
  end

  assign drop      = all_below && (cfg.power_run != '0) && (run >= cfg.power_run);
  assign drop_hit  = drop && !drop_q;
  assign drop_end  = drop_q && !drop;
  assign drop_long = drop && (run >= period);

  // end by count of a frame with one data symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_end <= '0;
    end else begin
      first_end <= acq_end + SIDX_W'(period) + SIDX_W'(guard_size >> 3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_known <= 1'b0;
    end else if (clear || frame_start) begin
      end_known <= 1'b0;
    end else if (frame_end_update) begin
      end_known <= 1'b1;
    end
  end

  // A short frame's header can come after its last sample, so a drop that may lie after the end
  // waits for the end that the header gives. The earliest such drop is kept.
  assign late_hit = drop_hit && (((state == LOCK_HEADER) && after_or_at(
      drop_from, first_end
  )) || ((state == LOCK_LOCKED) && !end_known));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_seen  <= 1'b0;
      late_start <= '0;
    end else if (clear || frame_start || end_known || state == LOCK_SEARCHING) begin
      late_seen <= 1'b0;
    end else if (late_hit && !late_seen) begin
      late_seen  <= 1'b1;
      late_start <= drop_from;
    end
  end

  // A drop's run completes RUN samples and the level's lag after the drop began, so the run of a
  // pause that ended before the candidate's preamble can complete after its coarse position. Only
  // a drop that reaches into the acquisition span belongs to the candidate's frame.
  assign drop_recent = drop_q || (span_near && (after_or_at(
      span_first, acq_start
  ) || after_or_at(
      span_last, acq_late
  )));

  // The timeline ends when the last data job is issued, which can be after its samples, so a drop
  // that starts at or after the frame's end by its count is left to the watch between frames.
  assign drop_in_frame = ((state == LOCK_HEADER) && !after_or_at(
      drop_from, first_end
  )) || ((state == LOCK_LOCKED || state == LOCK_SEARCHING) && end_known && !after_or_at(
      drop_from, frame_end_sidx
  ));
  assign late_loss = late_seen && end_known && (state == LOCK_LOCKED) && !after_or_at(
      late_start, frame_end_sidx
  );
  assign power_loss = (drop_hit && drop_in_frame) || late_loss || (frame_start && drop_recent);

  // first and latest pairs of the last input power drop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid <= 1'b0;
      span_first <= '0;
      span_last  <= '0;
    end else if (clear) begin
      span_valid <= 1'b0;
    end else if (drop) begin
      span_valid <= 1'b1;
      span_last  <= pair_sidx;
      if (drop_hit) span_first <= drop_start;
    end
  end

  // No candidate's span can start a buffer depth before the newest pair, so an older drop lapses
  // before its pairs can wrap into a span by modular difference.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_near  <= 1'b0;
      span_lapse <= '0;
    end else if (clear) begin
      span_near <= 1'b0;
    end else if (drop) begin
      span_near  <= 1'b1;
      span_lapse <= pair_sidx + SIDX_W'(DEPTH);
    end else if (after_or_at(pair_sidx, span_lapse)) begin
      span_near <= 1'b0;
    end
  end

  // A drop that starts between the guard of a candidate's preamble and the end of its signaling
  // window spoils the estimate that its data start from. A drop that started earlier counts only
  // when it lasts past the start of the useful part by more than the level's lag, because the
  // level of a window reads the silence before it for a few samples.
  assign span_in_acq = span_near && !after_or_at(
      span_first, acq_end
  ) && (after_or_at(
      span_first, acq_start
  ) || after_or_at(
      span_last, acq_late
  ));

  // A level step down holds its drop with no rise, because the gain is held from the detector's run
  // to the header result, so only a drop over the span that came back spoils the acquisition. A
  // step's drop can outlast a frame, so a return before the span belongs to an earlier one.
  assign back_in_acq = drop_back && after_or_at(back_sidx, acq_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_spoilt <= 1'b0;
    end else if (clear) begin
      acq_spoilt <= 1'b0;
    end else if (frame_start) begin
      acq_spoilt <= span_in_acq && back_in_acq;
    end else if (state == LOCK_HEADER && span_in_acq && back_in_acq) begin
      acq_spoilt <= 1'b1;
    end
  end

  // The detector's windows can rise where the signal returns after a dropout, so detections up
  // to one and a half symbol periods after a short drop are not taken in holdover.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_valid <= 1'b0;
      quiet_until <= '0;
    end else if (clear) begin
      quiet_valid <= 1'b0;
    end else if (drop_end && !long_seen) begin
      quiet_valid <= 1'b1;
      quiet_until <= pair_sidx + SIDX_W'(period) + SIDX_W'(period >> 1);
    end
  end

  // With the input power up, the next frame must pass the cross-correlation within three and a
  // half symbol periods of the last one's end, or three after a pause of the transmitter, or a
  // frame was missed. A symbol period paused in all ends the transmission.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_count <= '0;
      quiet_count <= '0;
    end else begin
      if (!watch || pause) begin
        watch_count <= '0;
      end else if (pair_valid && watch_count != '1) begin
        watch_count <= watch_count + 1'b1;
      end

      // a level that flickers about the pause level must not hide the end of a transmission
      if (!watch) begin
        quiet_count <= '0;
      end else if (pair_valid && pause && quiet_count != '1) begin
        quiet_count <= quiet_count + 1'b1;
      end
    end
  end

  // A frame write during the frame sets the next acquisition's size once the sequencer registers
  // it, and that frame's candidate comes in periods of its own size.
  assign watch_period = search_period;
  assign watch_limit = (POWER_RUN_W + 2)'(watch_period) + ((POWER_RUN_W + 2)'(watch_period) << 1) +
      (POWER_RUN_W + 2)'(watch_period >> 1);
  assign pause_limit = (POWER_RUN_W + 2)'(watch_period) + ((POWER_RUN_W + 2)'(watch_period) << 1);
  assign short_limit = ((POWER_RUN_W + 2)'(watch_period) << 1) +
      (POWER_RUN_W + 2)'(watch_period >> 1);
  assign gap_limit = pause_seen ? pause_limit : watch_limit;

  // a dip, a pause and a candidate in flight during the watch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dip_seen   <= 1'b0;
      pause_seen <= 1'b0;
      in_flight  <= 1'b0;
    end else if (!watch || clear) begin
      dip_seen   <= 1'b0;
      pause_seen <= 1'b0;
      in_flight  <= 1'b0;
    end else begin
      if (dip) begin
        dip_seen <= 1'b1;
      end
      if (pause) begin
        pause_seen <= 1'b1;
      end
      if (candidate_taken_q) begin
        in_flight <= 1'b1;
      end else if (false_alarm) begin
        in_flight <= 1'b0;
      end
    end
  end

  // candidates taken during the watch, and whether any lay before the last frame's end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seen       <= 1'b0;
      taken_early_seen <= 1'b0;
    end else if (!watch || clear) begin
      taken_seen       <= 1'b0;
      taken_early_seen <= 1'b0;
    end else if (candidate_taken_q) begin
      taken_seen       <= 1'b1;
      taken_early_seen <= taken_early_seen || candidate_before_end_q;
    end
  end

  // After a stop the next preamble was either seen within the shorter count or hidden by the slip.
  assign frame_missing = watch && !pause && !transmission_end &&
      ((watch_count >= gap_limit) ||
       ((watch_count >= short_limit) && stop_counts && !in_flight && !candidate_taken_q));
  assign transmission_end = watch && (quiet_count >= (POWER_RUN_W + 1)'(period));

  // The release leaves from a register, one clock after the transmission ends, so that the
  // frame period from the sequencer does not pass straight back to it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= transmission_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_seen <= 1'b0;
    end else if (clear || !all_below) begin
      long_seen <= 1'b0;
    end else if (drop_long) begin
      long_seen <= 1'b1;
    end
  end

  // A candidate that passes more than the path margin before the last frame's timing puts it
  // lost samples even when it is not early, which a slip within a long guard does.
  assign slipped = (frame_start && (frame_early || frame_moved)) || frame_slipped;
  assign header_failed = hdr_valid_q && !hdr_ok_q && (state == LOCK_HEADER);
  // No later symbol can complete a run once the timeline has ended, and the next preamble is
  // judged before the last symbol reports, so a bad mark reported then is declared at once.
  assign late_bad = watch && mark_valid_q && mark_bad_q;
  // a refused header while lock is still held, after a drop that declared nothing or a spoilt seed
  assign loss = linked && (mark_loss || power_loss || fall_loss || frame_missing || slipped ||
                           header_failed || late_bad || hdr_refused_q);

  // a frame event in the same clock takes precedence over recovery
  assign relock = (state == LOCK_HOLDOVER) && recovered && !frame_end && !cut_q &&
      !frame_lost_q && !frame_start;

  // lock held across frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked        <= 1'b0;
      lost_in_frame <= 1'b0;
      watch         <= 1'b0;
    end else if (clear) begin
      linked        <= 1'b0;
      lost_in_frame <= 1'b0;
      watch         <= 1'b0;
    end else begin
      if (frame_start) begin
        lost_in_frame <= linked && power_loss;
      end else if (loss && power_loss && state == LOCK_HEADER) begin
        lost_in_frame <= 1'b1;
      end

      if (frame_end && state == LOCK_LOCKED) begin
        watch <= 1'b1;
      end else if (frame_start || loss || transmission_end) begin
        watch <= 1'b0;
      end

      if (loss || transmission_end) begin
        linked <= 1'b0;
      end else if ((state == LOCK_HEADER && hdr_valid_q && hdr_ok_q && !hdr_refused_q &&
                    !lost_in_frame) || relock) begin
        linked <= 1'b1;
      end
    end
  end

  // Only evidence of lost samples spoils the last symbol: a candidate placed inside its window, or
  // no next preamble at all while the input runs, or only ones that lay before the end. A power
  // drop or a bad mark after the end leaves it to its own mark.
  assign tail_spoilt = (frame_start && frame_intrude) ||
      (loss && (slipped || (frame_missing && (!taken_seen || taken_early_seen))));

  // The last data symbol of a frame that ended locked waits for the watch, and is erased when
  // the watch ends with a loss of lock or with a candidate whose guard reaches into its window.
  // A signal dropout dips the level and can refine the next candidate early without a sample
  // lost, so after a dip only a stop lets the slip evidence count.
  assign watch_stop = frame_start || loss || transmission_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_erase <= 1'b0;
    end else if (clear || frame_end) begin
      tail_erase <= 1'b0;
    end else if (watch && linked && ((tail_spoilt && (!dip_seen || stop_counts)) ||
                                     (watch_stop && (tail_zero || tail_slip)))) begin
      tail_erase <= 1'b1;
    end
  end

  // The hold has its own bound, which no pause can restart and which also ends when the input
  // stops: four and a half periods of input after the watch starts, or one period at the top
  // rate with no pair.
  assign hold_limit = hold_start + SIDX_W'(watch_period << 2) + SIDX_W'(watch_period >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_start  <= '0;
      idle_clocks <= '0;
      hold_done   <= 1'b0;
    end else begin
      if (!watch) begin
        hold_start <= pair_sidx;
      end
      if (pair_valid || !watch) begin
        idle_clocks <= '0;
      end else if (idle_clocks != '1) begin
        idle_clocks <= idle_clocks + 1'b1;
      end
      if (clear || !watch) begin
        hold_done <= 1'b0;
      end else if (after_or_at(
              pair_sidx, hold_limit
          ) || (idle_clocks >= ((POWER_RUN_W + 4)'(watch_period) << 3))) begin
        hold_done <= 1'b1;
      end
    end
  end

  assign tail_wait = watch && linked && !hold_done;

  // lock state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOCK_SEARCHING;
    end else if (clear) begin
      state <= LOCK_SEARCHING;
    end else begin
      case (state)
        LOCK_SEARCHING: begin
          if (frame_start) begin
            state <= LOCK_HEADER;
          end
        end
        LOCK_HEADER: begin
          if (hdr_valid_q) begin
            if (!hdr_ok_q || hdr_refused_q) begin
              state <= LOCK_SEARCHING;
            end else if (lost_in_frame || (loss && power_loss)) begin
              state <= LOCK_HOLDOVER;
            end else begin
              state <= LOCK_LOCKED;
            end
          end else if (cut_q || frame_lost_q || window_refused) begin
            state <= LOCK_SEARCHING;
          end
        end
        LOCK_LOCKED: begin
          if (frame_end || cut_q || frame_lost_q) begin
            state <= LOCK_SEARCHING;
          end else if (frame_start) begin
            state <= LOCK_HEADER;
          end else if (loss) begin
            state <= LOCK_HOLDOVER;
          end
        end
        LOCK_HOLDOVER: begin
          if (frame_end || cut_q || frame_lost_q) begin
            state <= LOCK_SEARCHING;
          end else if (frame_start) begin
            state <= LOCK_HEADER;
          end else if (relock) begin
            state <= LOCK_LOCKED;
          end
        end
        default: state <= LOCK_SEARCHING;
      endcase
    end
  end

  assign lock_state = state;

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc                <= '0;
      cnt_inc[CNT_HDR_OK]    <= hdr_valid_q && hdr_ok_q;
      cnt_inc[CNT_HDR_FAIL]  <= hdr_valid_q && !hdr_ok_q;
      cnt_inc[CNT_LOCK_LOSS] <= loss;
    end
  end

  // events raised this cycle
  always_comb begin
    raise = '0;
    raised = '0;

    raise[SRC_HDR] = hdr_valid_q;
    raised[SRC_HDR].code = hdr_ok_q ? EV_HDR_OK : EV_HDR_FAIL;
    raised[SRC_HDR].detail = {5'd0, hdr_status_q, hdr_corrected_q};

    raise[SRC_FALSE_ALARM] = false_alarm;
    raised[SRC_FALSE_ALARM].code = EV_FALSE_ALARM;
    raised[SRC_FALSE_ALARM].detail = frame_slipped ? 12'd1 : frame_refused ? 12'd2 :
        range_refused_q ? 12'd4 : hdr_refused_q ? 12'd3 : window_refused ? 12'd5 : 12'd0;

    raise[SRC_FRAME_END] = frame_end;
    raised[SRC_FRAME_END].code = EV_FRAME_END;

    raise[SRC_CUT] = cut_q || frame_lost_q;
    raised[SRC_CUT].code = EV_FRAME_CUT;
    raised[SRC_CUT].detail = 12'(cut_q ? END_CUT_OVERRUN : END_LOST_LOCK);

    raise[SRC_CFG] = cfg_error && !cfg_error_q;
    raised[SRC_CFG].code = EV_CFG_ERROR;

    raise[SRC_SKEW] = skew_error_q;
    raised[SRC_SKEW].code = EV_SKEW;

    raise[SRC_DETECT] = frame_start;
    raised[SRC_DETECT].code = EV_DETECT;

    raise[SRC_LOSS] = loss;
    raised[SRC_LOSS].code = EV_LOCK_LOSS;

    raise[SRC_RELOCK] = relock;
    raised[SRC_RELOCK].code = EV_RELOCK;
  end

  // events that meet in one cycle wait their turn
  // A datapath reset drops no event, so the waiting ones and those raised in its clear clocks
  // are logged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= (pending | raise) & ~({NUM_SOURCES{push}} & pick_mask(pending | raise));
    end
  end

  assign sources  = pending | raise;
  assign chosen   = pick_mask(sources);
  assign pick_any = |sources;

  always_comb begin
    push_entry = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (chosen[i]) begin
        push_entry = (raise[i] && !pending[i]) ? raised[i] : held[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (raise[i] && !pending[i]) begin
          held[i] <= raised[i];
        end
      end
    end
  end

  // the register block takes one entry per clock
  lgn_fifo #(
      .T    (event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pick_any),
      .in_ready (queue_ready),
      .in       (push_entry),
      .out_valid(event_valid),
      .out_ready(1'b1),
      .out      (event_entry),
      .count    (queue_count)
  );

  assign push = pick_any && queue_ready;

`ifndef SYNTHESIS
  a_tail_verdict_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(tail_erase) |-> $fell(watch));

  a_lock_after_header :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      state == LOCK_LOCKED
  ) |-> $past(
      (hdr_valid_q && hdr_ok_q && !hdr_refused_q) || relock
  ));

  a_refused_alarm :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      hdr_refused_q || frame_refused || window_refused |-> false_alarm);

  a_holdover_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      state == LOCK_HOLDOVER
  ) |-> $past(
      loss || lost_in_frame
  ));

  a_loss_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) loss |=> !linked);

  a_range_refusal :
  assert property (@(posedge clk) disable iff (!rst_n || clear) range_refused_q |-> hdr_refused_q);

  a_spoilt_after_return :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      acq_spoilt
  ) |-> $past(
      drop_back && span_valid
  ));

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> all_below);

  a_silent_below :
  assert property (@(posedge clk) disable iff (!rst_n || clear) all_silent |-> all_below);

  a_zero_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      tail_zero
  ) |-> $past(
      fall_at_end || (all_silent && (fall || fall_in_tail))
  ));

  a_fall_recorded_in_tail :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      fall_recorded
  ) |-> $past(
      all_fallen && all_below && end_known
  ));

  a_fall_erases :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fall_loss && linked |=> tail_erase);

  a_below_paused :
  assert property (@(posedge clk) disable iff (!rst_n || clear) all_below |-> all_paused);

  a_pause_run :
  assert property (@(posedge clk) disable iff (!rst_n) pause |-> all_paused);

  a_pause_is_dip :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pause |-> dip);

  a_short_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      frame_missing && (watch_count < gap_limit) |-> stop_counts && !in_flight);

  a_header_drop_judged :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      drop_hit && (state == LOCK_HEADER) |-> drop_in_frame || late_hit);

  a_near_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear) span_near |-> span_valid);

  a_count_idle_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pause |=> watch_count == '0);
`endif

endmodule
