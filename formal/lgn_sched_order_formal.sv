module lgn_sched_order_formal
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2N   = 5,
    parameter int unsigned MAX_LEN = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear_req,
    input logic                 skew_error,
    input logic                 seq_step,
    input logic                 seq_reject,
    input logic                 header_good,
    input logic   [        1:0] length_choice,
    input const_e               constellation_choice,
    input logic                 cut,
    input logic                 cut_back,
    input logic                 cut_overrun,
    input logic                 fft_step,
    input logic                 report_step,
    input logic                 report_bad,
    input logic   [ANGLE_W-1:0] report_slope,
    input logic   [ NVAR_W-1:0] report_snr,
    input logic   [ NVAR_W-1:0] snr_low,
    input logic   [ANGLE_W-1:0] phase_jump,
    input logic   [ PASS_W-1:0] iterations,
    input logic                 time_interp,
    input logic                 tail_wait,
    input logic                 tail_erase,
    input logic                 pass_step,
    input logic                 beat_step,
    input logic                 m_axis_tready
);

  localparam lgn_cfg_t Cfg = '{num_ant: 1, n_max: 1 << LOG2N, in_w: 12};
  localparam logic [CARRIER_W-1:0] LastCarrier = CARRIER_W'((3 << (LOG2N - 2)) - 1);
  localparam int unsigned PilotSpacing = 12;
  localparam int unsigned TagW = 3;
  localparam int unsigned Tags = 1 << TagW;
  localparam int unsigned PipeDepth = 2;

  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [CARRIER_W-1:0] carrier;
    logic [3:0] carrier_mod;
  } position_t;

  localparam position_t FirstPosition = '{
      sym: SYM_W'(1),
      carrier: CARRIER_W'(1),
      carrier_mod: 4'd1
  };

  // next data carrier in transmission order
  function automatic position_t next_position(position_t at);
    position_t next;
    next = at;
    next.carrier = at.carrier + 1'b1;
    next.carrier_mod = (at.carrier_mod == 4'(PilotSpacing - 1)) ? 4'd0 : at.carrier_mod + 1'b1;
    if (next.carrier_mod == 4'(3 * at.sym[1:0])) begin
      next.carrier = next.carrier + 1'b1;
      next.carrier_mod = (next.carrier_mod == 4'(PilotSpacing - 1)) ? 4'd0 : next.carrier_mod + 1'b1;
    end
    if (at.carrier == LastCarrier) begin
      next = FirstPosition;
      next.sym = at.sym + 1'b1;
    end
    return next;
  endfunction

  // one reset at the start
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  always_comb begin
    assume (length_choice != 2'd0 && 32'(length_choice) <= MAX_LEN);
    assume (constellation_choice != CONST_BPSK);
  end

  // Only the window-move erasure reads the pilot slope and SNR, and it can only add erasures,
  // so two values of each are enough.
  always_comb begin
    assume (report_slope == '0 || report_slope == ANGLE_W'(1 << (ANGLE_W - 1)));
    assume (report_snr == '0 || report_snr == '1);
    assume (snr_low == NVAR_W'(1) && phase_jump == ANGLE_W'(1 << (ANGLE_W - 2)));
  end

  // datapath reset and flush
  logic clear;
  logic clear_next;
  logic flush_run;
  logic flush_close;
  logic sched_drained;
  logic close_done;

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

  // pass scheduler
  logic                        push_ready;
  logic                        frame_new;
  logic                        frame_len_valid;
  logic                        cut_valid;
  logic        [    SYM_W-1:0] cut_sym;
  end_status_e                 cut_status;
  logic                        report_valid;
  logic        [   SLOT_W-1:0] report_slot;
  slot_desc_t  [NUM_SLOTS-1:0] desc;
  logic                        pass_valid;
  logic                        pass_ready;
  pass_req_t                   pass;
  logic                        pass_done;
  logic                        hdr_start;
  frame_ctx_t                  hdr_ctx;
  logic                        sched_close_req;
  end_status_e                 sched_close_status;
  logic        [  LOG2N_W-1:0] out_log2n;
  logic                        erased;
  logic        [          1:0] parity_busy;
  logic                        sym_out;
  logic                        push;
  logic        [   SLOT_W-1:0] pick;
  logic        [NUM_SLOTS-1:0] busy;
  logic        [    SYM_W-1:0] frame_len;
  logic                        env_parity;
  logic                        cand_parity;
  logic                        free_valid;
  logic        [   SLOT_W-1:0] free_slot;
  logic                        fft_done_valid;
  logic        [   SLOT_W-1:0] fft_slot;

  lgn_pass_scheduler u_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .iterations      (iterations),
      .time_interp     (time_interp),
      .push_valid      (push),
      .push_ready      (push_ready),
      .push_slot       (pick),
      .frame_new       (frame_new),
      .frame_new_parity(cand_parity),
      .frame_len_valid (frame_len_valid),
      .frame_len_parity(env_parity),
      .frame_len       (frame_len),
      .cut_valid       (cut_valid),
      .cut_parity      (env_parity),
      .cut_sym         (cut_sym),
      .cut_status      (cut_status),
      .fft_done_valid  (fft_done_valid),
      .fft_done_slot   (fft_slot),
      .report_valid    (report_valid),
      .report_slot     (report_slot),
      .report_bad      (report_bad),
      .report_slope    (report_slope),
      .report_snr      (report_snr),
      .snr_low         (snr_low),
      .phase_jump      (phase_jump),
      .desc            (desc),
      .hold            (!flush_run),
      .tail_wait       (tail_wait),
      .tail_erase      (tail_erase),
      .sym_out         (sym_out),
      .pass_valid      (pass_valid),
      .pass_ready      (pass_ready),
      .pass            (pass),
      .pass_done       (pass_done),
      .hdr_start       (hdr_start),
      .hdr_ctx         (hdr_ctx),
      .free_valid      (free_valid),
      .free_slot       (free_slot),
      .close_req       (sched_close_req),
      .close_status    (sched_close_status),
      .close_done      (close_done),
      .out_log2n       (out_log2n),
      .erased          (erased),
      .drained         (sched_drained),
      .parity_busy     (parity_busy),
      .run_valid       (),
      .run_slot        ()
  );

  // output unit
  logic                          in_valid;
  logic                          in_ready;
  llr_beat_t                     in;
  logic                          close_req;
  end_status_e                   close_status;
  logic                          frame_open;
  logic                          frame_sent;
  logic                          m_axis_tvalid;
  logic        [OUT_TDATA_W-1:0] m_axis_tdata;
  logic        [OUT_TUSER_W-1:0] m_axis_tuser;
  logic                          m_axis_tlast;

  assign close_req = sched_close_req || flush_close;
  assign close_status = flush_close ? END_CUT_FLUSH : sched_close_status;

  lgn_output #(
      .CFG(Cfg)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_next   (clear_next),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in           (in),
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

  assign sym_out = in_valid && in_ready && (in.carrier == CARRIER_W'(((3 << out_log2n) >> 2) - 1));

  // sequencer, transforms and pilot reports
  logic        [TagW-1:0]            new_tag;
  logic        [Tags-1:0]            record_good;
  logic        [Tags-1:0][SYM_W-1:0] record_len;
  const_e      [Tags-1:0]            record_constellation;
  logic        [Tags-1:0][      3:0] record_bad;
  logic        [Tags-1:0]            record_cut;
  end_status_e [Tags-1:0]            record_cut_status;
  logic        [Tags-1:0]            record_parity;
  logic        [Tags-1:0][SYM_W-1:0] record_cut_sym;

  lgn_sched_env #(
      .LOG2N  (LOG2N),
      .MAX_LEN(MAX_LEN),
      .TagW   (TagW)
  ) u_env (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .flush_run           (flush_run),
      .seq_step            (seq_step),
      .seq_reject          (seq_reject),
      .header_good         (header_good),
      .length_choice       (length_choice),
      .constellation_choice(constellation_choice),
      .cut                 (cut),
      .cut_back            (cut_back),
      .cut_overrun         (cut_overrun),
      .fft_step            (fft_step),
      .report_step         (report_step),
      .report_bad          (report_bad),
      .push_ready          (push_ready),
      .parity_busy         (parity_busy),
      .hdr_start           (hdr_start),
      .pass_done           (pass_done),
      .free_valid          (free_valid),
      .free_slot           (free_slot),
      .push                (push),
      .pick                (pick),
      .busy                (busy),
      .frame_new           (frame_new),
      .cand_parity         (cand_parity),
      .env_parity          (env_parity),
      .frame_len_valid     (frame_len_valid),
      .frame_len           (frame_len),
      .cut_valid           (cut_valid),
      .cut_sym             (cut_sym),
      .cut_status          (cut_status),
      .fft_done_valid      (fft_done_valid),
      .fft_slot            (fft_slot),
      .report_valid        (report_valid),
      .report_slot         (report_slot),
      .desc                (desc),
      .new_tag             (new_tag),
      .record_good         (record_good),
      .record_len          (record_len),
      .record_constellation(record_constellation),
      .record_bad          (record_bad),
      .record_cut          (record_cut),
      .record_cut_status   (record_cut_status),
      .record_parity       (record_parity),
      .record_cut_sym      (record_cut_sym)
  );

  // pass pipeline of free latency, in order, holding up to two symbols' beats
  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [TagW-1:0]  tag;
    const_e           constellation;
    logic             erase;
    logic             frame_start;
    logic             frame_end;
  } pipe_entry_t;

  pipe_entry_t       pipe_queue  [PipeDepth];
  logic              pipe_head;
  logic              pipe_tail;
  logic        [1:0] pipe_count;
  logic              pipe_busy;
  logic              pipe_own;
  logic              pipe_finish;
  logic              pipe_push;
  logic              pipe_pop;
  position_t         beat_at;
  logic              beat_held;
  pipe_entry_t       pipe_front;

  assign pass_ready = !pipe_busy && !clear && pipe_count < 2'(PipeDepth);
  assign pipe_push = pass_valid && pass_ready && pass.final_pass && pass.kind == SYM_DATA;

  // A pass finishes only once every symbol handed over before it has left the pipeline. The
  // pipeline holds fewer beats than a symbol has carriers at every supported size, so the
  // reads of a pass cannot all return while an earlier symbol's beats still wait for the output.
  assign pipe_finish = pipe_busy && pass_step && pipe_count <= 2'(pipe_own);
  assign pipe_front = pipe_queue[pipe_head];
  assign in_valid = !clear && pipe_count != '0 && (beat_step || beat_held);
  assign pipe_pop = in_valid && in_ready && beat_at.carrier == LastCarrier;

  always_comb begin
    in               = '0;
    in.sym           = pipe_front.sym;
    in.carrier       = beat_at.carrier;
    in.csi           = CSI_W'(pipe_front.tag);
    in.constellation = pipe_front.constellation;
    in.frame_start   = pipe_front.frame_start && beat_at.carrier == CARRIER_W'(1);
    in.erasure       = pipe_front.erase;
    in.last          = pipe_front.frame_end && beat_at.carrier == LastCarrier;
    in.end_status    = END_NORMAL;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_head  <= '0;
      pipe_tail  <= '0;
      pipe_count <= '0;
      pipe_busy  <= 1'b0;
      pipe_own   <= 1'b0;
      pass_done  <= 1'b0;
      beat_at    <= FirstPosition;
      beat_held  <= 1'b0;
    end else if (clear) begin
      pipe_head  <= '0;
      pipe_tail  <= '0;
      pipe_count <= '0;
      pipe_busy  <= 1'b0;
      pipe_own   <= 1'b0;
      pass_done  <= 1'b0;
      beat_at    <= FirstPosition;
      beat_held  <= 1'b0;
    end else begin
      pass_done <= pipe_finish;
      if (pipe_finish) pipe_busy <= 1'b0;
      if (pass_valid && pass_ready) begin
        pipe_busy <= 1'b1;
        pipe_own  <= pipe_push;
      end
      if (pipe_push) pipe_tail <= pipe_tail + 1'b1;
      beat_held <= in_valid && !in_ready;
      if (in_valid && in_ready) begin
        beat_at <= next_position(beat_at);
        if (pipe_pop) beat_at <= FirstPosition;
      end
      if (pipe_pop) pipe_head <= pipe_head + 1'b1;
      pipe_count <= pipe_count + 2'(pipe_push) - 2'(pipe_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_push) begin
      pipe_queue[pipe_tail] <= '{
          sym: pass.desc.sym,
          tag: pass.desc.shift[TagW-1:0],
          constellation: pass.desc.ctx.constellation,
          erase: pass.erase,
          frame_start: pass.frame_start,
          frame_end: pass.frame_end
      };
    end
  end

  // the output stream
  logic                        out_take;
  end_status_e                 out_status;
  logic                        out_closing;
  logic        [    SYM_W-1:0] out_sym;
  logic        [CARRIER_W-1:0] out_carrier;
  logic        [     TagW-1:0] out_tag;
  logic                        out_erase;
  logic                        out_start;
  const_e                      out_constellation;
  logic                        open;
  position_t                   expected;
  logic        [     TagW-1:0] open_tag;
  logic                        symbol_erase;

  assign out_take = m_axis_tvalid && m_axis_tready;
  assign out_status = end_status_e'(m_axis_tuser[TUSER_END_LSB+:2]);
  assign out_closing = out_status != END_NORMAL;
  assign out_sym = m_axis_tuser[TUSER_SYM_LSB+:SYM_W];
  assign out_carrier = m_axis_tuser[TUSER_CARRIER_LSB+:CARRIER_W];
  assign out_tag = m_axis_tuser[TUSER_CSI_LSB+:TagW];
  assign out_erase = m_axis_tuser[TUSER_ERASE_BIT];
  assign out_start = m_axis_tuser[TUSER_FSTART_BIT];
  assign out_constellation = const_e'(m_axis_tuser[TUSER_CONST_LSB+:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open         <= 1'b0;
      expected     <= FirstPosition;
      open_tag     <= '0;
      symbol_erase <= 1'b0;
    end else if (out_take) begin
      open         <= !m_axis_tlast;
      expected     <= next_position(open ? expected : FirstPosition);
      symbol_erase <= out_erase;
      if (!open) open_tag <= out_tag;
    end
  end

  // a tag is given again only when no beat of its last frame can still come
  logic tag_in_use;

  always_comb begin
    tag_in_use = open && open_tag == new_tag;
    for (int entry = 0; entry < PipeDepth; entry++) begin
      if (2'(entry) < pipe_count && pipe_queue[1'(pipe_head+1'(entry))].tag == new_tag) begin
        tag_in_use = 1'b1;
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (busy[slot] && desc[slot].kind == SYM_DATA && desc[slot].shift[TagW-1:0] == new_tag) begin
        tag_in_use = 1'b1;
      end
    end
    for (int slot = 0; slot < 32; slot++) begin
      if (6'(slot) < u_output.count &&
          u_output.fifo[5'(u_output.rd_ptr+5'(slot))].tuser[TUSER_CSI_LSB+:TagW] == new_tag) begin
        tag_in_use = 1'b1;
      end
    end
    if (u_output.out_valid && u_output.out_beat.tuser[TUSER_END_LSB+:2] == END_NORMAL &&
        u_output.out_beat.tuser[TUSER_CSI_LSB+:TagW] == new_tag) begin
      tag_in_use = 1'b1;
    end
  end

  // the checks
  always_comb begin
    if (rst_n && out_take) begin
      if (!open) begin
        a_start :
        assert (out_start && !out_closing && out_sym == SYM_W'(1) && out_carrier == CARRIER_W'(1));
      end else begin
        a_next : assert (!out_start && out_sym == expected.sym && out_carrier == expected.carrier);
      end
      if (!out_closing) begin
        a_frame_good :
        assert (record_good[out_tag] && (!open || out_tag == open_tag) &&
            out_constellation == record_constellation[out_tag]);
        a_length :
        assert (out_sym <= record_len[out_tag] && m_axis_tlast ==
            (out_sym == record_len[out_tag] && out_carrier == LastCarrier));
        if (out_sym <= SYM_W'(3) && record_bad[out_tag][out_sym[1:0]]) begin
          a_erased_by_mark : assert (out_erase);
        end
        if (open && out_carrier != CARRIER_W'(1)) begin
          a_erased_whole : assert (out_erase == symbol_erase);
        end
      end else begin
        a_closing :
        assert (m_axis_tlast && out_erase && out_constellation == record_constellation[open_tag]);
        if (out_status == END_CUT_FLUSH) begin
          a_closing_flush : assert (3'(u_flush.flush_state) == 3'd3);
        end else begin
          a_closing_cut :
          assert (record_cut[open_tag] && record_cut_status[open_tag] == out_status &&
              out_carrier == CARRIER_W'(1));
        end
      end
    end
    if (rst_n && clear) begin
      a_flushed : assert (!open && pipe_count == '0 && u_output.count == '0 && !u_output.out_valid);
    end
    if (rst_n && frame_len_valid) begin
      a_tag_free : assert (!tag_in_use);
    end
  end

`ifdef SCHED_ORDER_COVER
  always_comb begin
    if (rst_n) begin
      c_first_beat : cover (out_take);
      c_erased : cover (out_take && !out_closing && out_erase);
      c_frame_end : cover (out_take && m_axis_tlast && !out_closing);
      c_closing_cut : cover (out_take && out_closing && out_status != END_CUT_FLUSH);
      c_closing_flush : cover (out_take && out_closing && out_status == END_CUT_FLUSH);
    end
  end
`endif

endmodule
