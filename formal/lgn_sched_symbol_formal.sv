module lgn_sched_symbol_formal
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
    input logic                 out_ready,
    input logic                 out_open_choice,
    input logic                 close_step
);

  localparam int unsigned TagW = 3;
  localparam int unsigned Tags = 1 << TagW;
  localparam int unsigned PipeDepth = 2;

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

  // pass pipeline of free latency, in order, holding up to two symbols
  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [TagW-1:0]  tag;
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
  pipe_entry_t       pipe_front;
  logic              in_valid;
  logic              in_ready;
  logic              take;

  assign pass_ready = !pipe_busy && !clear && pipe_count < 2'(PipeDepth);
  assign pipe_push = pass_valid && pass_ready && pass.final_pass && pass.kind == SYM_DATA;

  // A pass finishes only once every symbol handed over before it has left the pipeline. The
  // pipeline holds fewer beats than a symbol has carriers at every supported size, so the
  // reads of a pass cannot all return while an earlier symbol's beats still wait for the output.
  assign pipe_finish = pipe_busy && pass_step && pipe_count <= 2'(pipe_own);
  assign pipe_front = pipe_queue[pipe_head];
  assign in_valid = !clear && pipe_count != '0 && beat_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_head  <= '0;
      pipe_tail  <= '0;
      pipe_count <= '0;
      pipe_busy  <= 1'b0;
      pipe_own   <= 1'b0;
      pass_done  <= 1'b0;
    end else if (clear) begin
      pipe_head  <= '0;
      pipe_tail  <= '0;
      pipe_count <= '0;
      pipe_busy  <= 1'b0;
      pipe_own   <= 1'b0;
      pass_done  <= 1'b0;
    end else begin
      pass_done <= pipe_finish;
      if (pipe_finish) pipe_busy <= 1'b0;
      if (pass_valid && pass_ready) begin
        pipe_busy <= 1'b1;
        pipe_own  <= pipe_push;
      end
      if (pipe_push) pipe_tail <= pipe_tail + 1'b1;
      if (take) pipe_head <= pipe_head + 1'b1;
      pipe_count <= pipe_count + 2'(pipe_push) - 2'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_push) begin
      pipe_queue[pipe_tail] <= '{
          sym: pass.desc.sym,
          tag: pass.desc.shift[TagW-1:0],
          erase: pass.erase,
          frame_start: pass.frame_start,
          frame_end: pass.frame_end
      };
    end
  end

  // output unit at symbol level: takes a symbol's beats while running, closes on request
  typedef enum logic [1:0] {
    OUT_RUN,
    OUT_CLOSE,
    OUT_DONE
  } out_state_e;

  out_state_e              out_state;
  logic                    close_req;
  end_status_e             close_status;
  logic                    open_in;
  logic        [SYM_W-1:0] last_sym;
  logic        [ TagW-1:0] open_tag;
  logic                    closing_beat;
  logic                    tail_inside;
  logic                    close_accept;

  assign close_req = sched_close_req || flush_close;
  assign close_status = flush_close ? END_CUT_FLUSH : sched_close_status;
  assign in_ready = out_state == OUT_RUN && !clear && out_ready;
  assign take = in_valid && in_ready;
  assign sym_out = take;
  assign close_accept = out_state == OUT_RUN && close_req && !clear;

  // A frame whose last beat is still inside the unit counts as open too, until that beat leaves
  // at a free time. A close then waits for it but sends no closing beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state    <= OUT_RUN;
      close_done   <= 1'b0;
      open_in      <= 1'b0;
      last_sym     <= '0;
      open_tag     <= '0;
      closing_beat <= 1'b0;
      tail_inside  <= 1'b0;
    end else if (clear) begin
      out_state   <= OUT_RUN;
      close_done  <= 1'b0;
      open_in     <= 1'b0;
      tail_inside <= 1'b0;
    end else begin
      close_done <= 1'b0;
      if (!out_open_choice) tail_inside <= 1'b0;
      case (out_state)
        OUT_RUN: begin
          if (close_accept && (open_in || tail_inside)) begin
            closing_beat <= open_in;
            out_state    <= OUT_CLOSE;
          end else if (close_accept) begin
            close_done <= 1'b1;
          end
        end
        OUT_CLOSE: begin
          if (close_step) begin
            open_in     <= 1'b0;
            tail_inside <= 1'b0;
            out_state   <= OUT_DONE;
          end
        end
        default: begin
          close_done <= 1'b1;
          out_state  <= OUT_RUN;
        end
      endcase
      if (take) begin
        open_in <= !pipe_front.frame_end;
        if (pipe_front.frame_end) tail_inside <= 1'b1;
        last_sym <= pipe_front.sym;
        if (!open_in) open_tag <= pipe_front.tag;
      end
    end
  end

  // the checks, on each symbol taken in and on each close
  always_comb begin
    if (rst_n && take) begin
      if (!open_in) begin
        a_start : assert (pipe_front.frame_start && pipe_front.sym == SYM_W'(1));
      end else begin
        a_next :
        assert (!pipe_front.frame_start && pipe_front.sym == last_sym + 1'b1 &&
            pipe_front.tag == open_tag);
      end
      a_frame_good : assert (record_good[pipe_front.tag]);
      a_length :
      assert (pipe_front.sym <= record_len[pipe_front.tag] &&
          pipe_front.frame_end == (pipe_front.sym == record_len[pipe_front.tag]));
      if (pipe_front.sym <= SYM_W'(3) && record_bad[pipe_front.tag][pipe_front.sym[1:0]]) begin
        a_erased_by_mark : assert (pipe_front.erase);
      end
    end
    if (rst_n && close_accept) begin
      a_close_drained : assert (pipe_count == '0 && !pipe_push);
      if (open_in && close_status != END_CUT_FLUSH) begin
        a_close_cut : assert (record_cut[open_tag] && record_cut_status[open_tag] == close_status);
      end
    end
    if (rst_n && open_in && record_cut[open_tag] && last_sym + 1'b1 >= record_cut_sym[open_tag] &&
        pipe_count == '0 && out_state == OUT_RUN) begin
      a_cut_closing : assert (u_scheduler.close_wait);
    end
    if (rst_n && clear) begin
      a_flushed : assert (!open_in && pipe_count == '0 && out_state == OUT_RUN);
    end
  end

`ifdef SCHED_ORDER_WITNESS
  // steer towards a cut that arrives while the close of the frame before is still pending
  always_comb begin
    assume (seq_step && !seq_reject && header_good && fft_step && report_step && !report_bad);
    assume (!tail_wait && !clear_req && !skew_error && iterations == '0 && !time_interp);
    assume (pass_step && beat_step);
  end
`endif

`ifdef SCHED_ORDER_COVER
  always_comb begin
    if (rst_n) begin
      c_taken : cover (take);
      c_erased : cover (take && pipe_front.erase);
      c_frame_end : cover (take && pipe_front.frame_end);
      c_second_frame : cover (take && pipe_front.frame_start && pipe_front.tag == TagW'(2));
      c_close_cut : cover (close_accept && open_in && close_status != END_CUT_FLUSH);
      c_close_flush : cover (close_accept && open_in && close_status == END_CUT_FLUSH);
      c_cut_in_close : cover (cut_valid && 3'(u_scheduler.state) == 3'd4 && !close_done);
      c_tail_held :
      cover (u_scheduler.head_tail && u_scheduler.head_ready_q && tail_wait &&
          u_scheduler.state == 3'd0 && take);
    end
  end
`endif

endmodule
