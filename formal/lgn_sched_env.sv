module lgn_sched_env
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2N   = 5,
    parameter int unsigned MAX_LEN = 3,
    parameter int unsigned TagW    = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   flush_run,
    input  logic                                   seq_step,
    input  logic                                   seq_reject,
    input  logic                                   header_good,
    input  logic        [          1:0]            length_choice,
    input  const_e                                 constellation_choice,
    input  logic                                   cut,
    input  logic                                   cut_back,
    input  logic                                   cut_overrun,
    input  logic                                   fft_step,
    input  logic                                   report_step,
    input  logic                                   report_bad,
    input  logic                                   push_ready,
    input  logic        [          1:0]            parity_busy,
    input  logic                                   hdr_start,
    input  logic                                   pass_done,
    input  logic                                   free_valid,
    input  logic        [   SLOT_W-1:0]            free_slot,
    output logic                                   push,
    output logic        [   SLOT_W-1:0]            pick,
    output logic        [NUM_SLOTS-1:0]            busy,
    output logic                                   frame_new,
    output logic                                   cand_parity,
    output logic                                   env_parity,
    output logic                                   frame_len_valid,
    output logic        [    SYM_W-1:0]            frame_len,
    output logic                                   cut_valid,
    output logic        [    SYM_W-1:0]            cut_sym,
    output end_status_e                            cut_status,
    output logic                                   fft_done_valid,
    output logic        [   SLOT_W-1:0]            fft_slot,
    output logic                                   report_valid,
    output logic        [   SLOT_W-1:0]            report_slot,
    output slot_desc_t  [NUM_SLOTS-1:0]            desc,
    output logic        [     TagW-1:0]            new_tag,
    output logic        [(1<<TagW)-1:0]            record_good,
    output logic        [(1<<TagW)-1:0][SYM_W-1:0] record_len,
    output const_e      [(1<<TagW)-1:0]            record_constellation,
    output logic        [(1<<TagW)-1:0][      3:0] record_bad,
    output logic        [(1<<TagW)-1:0]            record_cut,
    output end_status_e [(1<<TagW)-1:0]            record_cut_status,
    output logic        [(1<<TagW)-1:0]            record_parity,
    output logic        [(1<<TagW)-1:0][SYM_W-1:0] record_cut_sym
);

  localparam logic [LOG2N_W-1:0] Log2n = LOG2N_W'(LOG2N);

  // slots, taken in turn
  logic              alloc;
  logic              acq_free;
  logic [SLOT_W-1:0] pre_slot;
  logic              free_any;
  logic              fft_idle;

  lgn_seq_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .accept         (alloc),
      .accept_slot    (pick),
      .acq_free       (acq_free),
      .acq_free_slot  (pre_slot),
      .sched_free     (free_valid),
      .sched_free_slot(free_slot),
      .fft_done_valid (fft_done_valid),
      .busy           (busy),
      .free_any       (free_any),
      .pick           (pick),
      .fft_idle       (fft_idle),
      .claim_valid    (),
      .claim_take     (),
      .hold           (),
      .hold_slot      ()
  );

  // sequencer: candidate, preamble, judgment, signaling, header, data symbols, cut
  typedef enum logic [2:0] {
    E_IDLE,
    E_PRE_WAIT,
    E_PRE_FFT,
    E_JUDGE,
    E_SIG_WAIT,
    E_HDR,
    E_DATA
  } env_e;

  env_e                   env_state;
  logic   [    SYM_W-1:0] env_sym;
  logic   [    SYM_W-1:0] env_len;
  const_e                 env_constellation;
  logic   [     TagW-1:0] env_tag;
  logic                   hdr_started;
  logic                   hdr_decoded;
  logic                   preamble_alloc;
  logic                   signaling_alloc;
  logic                   data_alloc;
  logic                   header_done;
  logic                   pre_transformed;
  logic   [NUM_SLOTS-1:0] fft_pending;

  assign cand_parity = !env_parity;
  assign pre_transformed = !fft_pending[pre_slot];

  // the preamble waits for every earlier transform, as fft_idle shows outside an allocation
  assign preamble_alloc = env_state == E_PRE_WAIT && seq_step && !seq_reject && free_any &&
      fft_pending == '0 && !parity_busy[cand_parity];
  assign signaling_alloc = env_state == E_SIG_WAIT && seq_step && !seq_reject && free_any &&
      push_ready;
  assign data_alloc = env_state == E_DATA && seq_step && !cut && free_any && push_ready;
  assign alloc = !clear && (preamble_alloc || signaling_alloc || data_alloc);
  assign push = !clear && (signaling_alloc || data_alloc);

  assign acq_free = !clear && env_state == E_PRE_FFT && seq_step && pre_transformed;
  assign frame_new = !clear && env_state == E_JUDGE && seq_step && !seq_reject;
  // the header is decoded from the soft bits, which all come after the signaling pass is done
  assign header_done = !clear && env_state == E_HDR && seq_step && hdr_decoded;
  assign frame_len_valid = header_done && header_good;
  assign frame_len = SYM_W'(length_choice);
  assign cut_valid = !clear && env_state == E_DATA && seq_step && cut;
  assign cut_sym = cut_back ? env_sym - 1'b1 : env_sym;
  assign cut_status = cut_overrun ? END_CUT_OVERRUN : END_LOST_LOCK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_state         <= E_IDLE;
      env_parity        <= 1'b0;
      env_sym           <= '0;
      env_len           <= '0;
      env_constellation <= CONST_QPSK;
      env_tag           <= '0;
      hdr_started       <= 1'b0;
      hdr_decoded       <= 1'b0;
      pre_slot          <= '0;
    end else if (clear) begin
      env_state <= E_IDLE;
    end else begin
      case (env_state)
        E_IDLE: begin
          if (seq_step && flush_run) begin
            env_state <= E_PRE_WAIT;
          end
        end
        E_PRE_WAIT: begin
          if (seq_step && seq_reject) begin
            env_state <= E_IDLE;
          end else if (preamble_alloc) begin
            pre_slot  <= pick;
            env_state <= E_PRE_FFT;
          end
        end
        E_PRE_FFT: begin
          if (acq_free) begin
            env_state <= seq_reject ? E_IDLE : E_JUDGE;
          end
        end
        E_JUDGE: begin
          if (seq_step) begin
            env_state <= seq_reject ? E_IDLE : E_SIG_WAIT;
            if (!seq_reject) env_parity <= cand_parity;
          end
        end
        E_SIG_WAIT: begin
          if (seq_step && seq_reject) begin
            env_state <= E_IDLE;
          end else if (signaling_alloc) begin
            hdr_started <= 1'b0;
            hdr_decoded <= 1'b0;
            env_state   <= E_HDR;
          end
        end
        E_HDR: begin
          if (hdr_start) hdr_started <= 1'b1;
          if (hdr_started && pass_done) hdr_decoded <= 1'b1;
          if (header_done) begin
            if (header_good) begin
              env_len           <= frame_len;
              env_sym           <= SYM_W'(1);
              env_constellation <= constellation_choice;
              env_tag           <= env_tag + 1'b1;
              env_state         <= E_DATA;
            end else begin
              env_state <= E_IDLE;
            end
          end
        end
        E_DATA: begin
          if (cut_valid) begin
            env_state <= E_IDLE;
          end else if (data_alloc) begin
            env_sym <= env_sym + 1'b1;
            if (env_sym == env_len) env_state <= E_IDLE;
          end
        end
        default: env_state <= E_IDLE;
      endcase
    end
  end

  // slot descriptors, written with the allocation and marked by the report
  slot_desc_t written;

  always_comb begin
    written = '0;
    written.kind = preamble_alloc ? SYM_PREAMBLE : (signaling_alloc ? SYM_SIGNALING : SYM_DATA);
    written.sym = data_alloc ? env_sym : '0;
    written.pilot_phase = written.sym[1:0];
    written.shift = SHIFT_W'(env_tag);
    written.ctx.log2n = Log2n;
    written.ctx.parity = preamble_alloc ? cand_parity : env_parity;
    written.ctx.constellation = env_constellation;
    written.ctx.num_data = data_alloc ? env_len : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc <= '0;
    end else if (clear) begin
      desc <= '0;
    end else begin
      if (alloc) desc[pick] <= written;
      if (report_valid) desc[report_slot].bad <= report_bad;
    end
  end

  // transforms in job order, pilot reports in transform order, none for a preamble
  logic [SLOT_W-1:0] report_queue [NUM_SLOTS];
  logic [SLOT_W-1:0] report_head;
  logic [SLOT_W-1:0] report_tail;
  logic [  SLOT_W:0] report_count;

  assign fft_done_valid = !clear && fft_step && fft_pending[fft_slot];
  assign report_valid = !clear && report_step && report_count != '0;
  assign report_slot = report_queue[report_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pending  <= '0;
      fft_slot     <= '0;
      report_head  <= '0;
      report_tail  <= '0;
      report_count <= '0;
    end else if (clear) begin
      fft_pending  <= '0;
      fft_slot     <= '0;
      report_head  <= '0;
      report_tail  <= '0;
      report_count <= '0;
    end else begin
      if (alloc) fft_pending[pick] <= 1'b1;
      if (fft_done_valid) begin
        fft_pending[fft_slot] <= 1'b0;
        fft_slot <= fft_slot + 1'b1;
        if (desc[fft_slot].kind != SYM_PREAMBLE) report_tail <= report_tail + 1'b1;
      end
      if (report_valid) report_head <= report_head + 1'b1;
      report_count <= report_count +
          (SLOT_W + 1)'(fft_done_valid && desc[fft_slot].kind != SYM_PREAMBLE) -
          (SLOT_W + 1)'(report_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (fft_done_valid && desc[fft_slot].kind != SYM_PREAMBLE)
      report_queue[report_tail] <= fft_slot;
  end

  // what each frame told the receiver: length, constellation, marks and cut
  slot_desc_t reported;

  assign new_tag  = env_tag + 1'b1;
  assign reported = desc[report_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_good          <= '0;
      record_len           <= '0;
      record_constellation <= '0;
      record_bad           <= '0;
      record_cut           <= '0;
      record_cut_status    <= '0;
      record_parity        <= '0;
      record_cut_sym       <= '0;
    end else begin
      if (frame_len_valid) begin
        record_good[new_tag]          <= 1'b1;
        record_len[new_tag]           <= frame_len;
        record_constellation[new_tag] <= constellation_choice;
        record_bad[new_tag]           <= '0;
        record_cut[new_tag]           <= 1'b0;
        record_parity[new_tag]        <= env_parity;
      end
      if (report_valid && reported.kind == SYM_DATA && reported.sym <= SYM_W'(3)) begin
        record_bad[reported.shift[TagW-1:0]][reported.sym[1:0]] <= report_bad;
      end
      if (cut_valid) begin
        record_cut[env_tag]        <= 1'b1;
        record_cut_status[env_tag] <= cut_status;
        record_cut_sym[env_tag]    <= cut_sym;
      end
    end
  end

endmodule
