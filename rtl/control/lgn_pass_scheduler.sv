module lgn_pass_scheduler
  import lgn_pkg::*;
#(
    parameter type slot_desc_t = lgn_pkg::slot_desc_t,
    parameter type pass_req_t  = lgn_pkg::pass_req_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [PASS_W-1:0] iterations,
    input logic              time_interp,

    input  logic              push_valid,
    output logic              push_ready,
    input  logic [SLOT_W-1:0] push_slot,

    input logic                    frame_new,
    input logic                    frame_new_parity,
    input logic                    frame_len_valid,
    input logic                    frame_len_parity,
    input logic        [SYM_W-1:0] frame_len,
    input logic                    cut_valid,
    input logic                    cut_parity,
    input logic        [SYM_W-1:0] cut_sym,
    input end_status_e             cut_status,

    input logic                       fft_done_valid,
    input logic       [   SLOT_W-1:0] fft_done_slot,
    input logic                       report_valid,
    input logic       [   SLOT_W-1:0] report_slot,
    input logic                       report_bad,
    input logic       [  ANGLE_W-1:0] report_slope,
    input logic       [   NVAR_W-1:0] report_snr,
    input logic       [   NVAR_W-1:0] snr_low,
    input logic       [  ANGLE_W-1:0] phase_jump,
    input slot_desc_t [NUM_SLOTS-1:0] desc,

    input logic hold,
    input logic tail_wait,
    input logic tail_erase,
    input logic sym_out,

    output logic      pass_valid,
    input  logic      pass_ready,
    output pass_req_t pass,
    input  logic      pass_done,

    output logic       hdr_start,
    output frame_ctx_t hdr_ctx,

    output logic              free_valid,
    output logic [SLOT_W-1:0] free_slot,

    output logic                      close_req,
    output end_status_e               close_status,
    input  logic                      close_done,
    output logic        [LOG2N_W-1:0] out_log2n,
    output logic                      erased,
    output logic                      drained,
    output logic        [        1:0] parity_busy,
    output logic                      run_valid,
    output logic        [ SLOT_W-1:0] run_slot
);

  localparam int unsigned QUEUE_DEPTH = NUM_SLOTS;
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned IN_FLIGHT_W = 3;

  typedef enum logic [2:0] {
    P_IDLE,
    P_ISSUE,
    P_RUN,
    P_FREE,
    P_CLOSE
  } pass_state_e;

  pass_state_e                                state;

  // symbol queue in processing order
  logic        [QUEUE_DEPTH-1:0][ SLOT_W-1:0] queue;
  logic        [     QPTR_W-1:0]              head;
  logic        [     QPTR_W-1:0]              tail;
  logic        [       QPTR_W:0]              count;
  logic                                       pop;

  // per-frame progress, indexed by frame parity
  logic        [            1:0]              reported_any;
  logic        [            1:0][  SYM_W-1:0] reported_sym;
  logic        [            1:0]              len_known;
  logic        [            1:0][  SYM_W-1:0] len;
  logic        [            1:0]              cut_known;
  logic        [            1:0][  SYM_W-1:0] cut_at;
  logic        [  NUM_SLOTS-1:0]              slot_done;
  logic        [  NUM_SLOTS-1:0]              slot_reported;

  // head symbol
  logic        [     SLOT_W-1:0]              head_slot;
  slot_desc_t                                 head_desc;
  logic                                       head_parity;
  logic        [      SYM_W-1:0]              head_sym;
  logic                                       head_is_data;
  logic                                       head_dropped;
  logic        [      SYM_W-1:0]              head_last;
  logic        [        SYM_W:0]              head_need;
  logic                                       head_ready;
  logic                                       head_ready_q;
  logic                                       head_settled;
  logic                                       head_final_sym;

  logic        [     PASS_W-1:0]              pass_index;
  logic        [     PASS_W-1:0]              pass_last;
  logic        [     PASS_W-1:0]              symbol_iterations;
  logic                                       head_tail;
  logic                                       symbol_erase;

  // the previous data report of each frame, for the successor rule
  logic                                       report_data;
  logic                                       report_parity;
  logic        [            1:0]              prev_valid;
  logic        [            1:0][  SYM_W-1:0] prev_sym;
  logic        [            1:0][ SLOT_W-1:0] prev_slot;
  logic        [            1:0][ANGLE_W-1:0] prev_slope;
  logic                                       step_valid;
  logic        [     SLOT_W-1:0]              step_slot;
  logic        [    ANGLE_W-1:0]              step;
  logic        [      ANGLE_W:0]              step_size;
  logic        [  NUM_SLOTS-1:0]              moved_after;
  logic                                       close_wait;
  logic                                       close_again;
  logic                                       cut_new;
  logic                                       close_parity;
  logic                                       close_now;
  logic        [IN_FLIGHT_W-1:0]              in_flight;
  logic                                       data_issue;

  assign push_ready = (count < (QPTR_W + 1)'(QUEUE_DEPTH));
  assign cut_new = cut_valid && !cut_known[cut_parity];

  assign head_slot = queue[head];
  assign head_desc = desc[head_slot];
  assign head_parity = head_desc.ctx.parity;
  assign head_sym = head_desc.sym;
  assign head_is_data = (head_desc.kind == SYM_DATA);

  // symbols at or past a cut never run
  assign head_dropped = head_is_data && cut_known[head_parity] && (head_sym >= cut_at[head_parity]);

  // last symbol that will be transformed for this frame
  always_comb begin
    head_last = len[head_parity];
    if (cut_known[head_parity] && (cut_at[head_parity] - 1'b1) < head_last) begin
      head_last = cut_at[head_parity] - 1'b1;
    end
  end

  // Time interpolation needs pilots up to three symbols ahead, and every symbol waits for the
  // next one's report, which shows whether the window moved at its end.
  always_comb begin
    head_need = {1'b0, head_sym} + (time_interp ? (SYM_W + 1)'(3) : (SYM_W + 1)'(1));
    if (head_need > {1'b0, head_last}) begin
      head_need = {1'b0, head_last};
    end
    if (head_need < {1'b0, head_sym}) begin
      head_need = {1'b0, head_sym};
    end
  end

  // The pilot report fills the descriptor's mark and noise variance, and the pilot estimator
  // needs the marks of the lookahead symbols, so progress is counted in reports.
  // A good last data symbol of a frame that ended locked waits until the next frame's preamble,
  // or its absence, shows whether a slip put samples of it into the symbol's window.
  assign head_ready = slot_done[head_slot] && slot_reported[head_slot] &&
      (!head_is_data ||
       (len_known[head_parity] && reported_any[head_parity] &&
        ({1'b0, reported_sym[head_parity]} >= head_need))) &&
      !(head_tail && !head_desc.bad && tail_wait);

  assign head_final_sym = head_is_data && len_known[head_parity] && (head_sym == head_last);
  assign head_tail = head_final_sym && !cut_known[head_parity];

  // An erased symbol needs no re-estimation. The count and the erasure are taken when the
  // symbol's first pass is issued, so a register write cannot change a request that is waiting
  // or skip the final pass.
  assign pass_last = (head_is_data && !symbol_erase) ? symbol_iterations : '0;

  // queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue <= '0;
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else if (clear) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push_valid && push_ready) begin
        queue[tail] <= push_slot;
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + (QPTR_W + 1)'(push_valid && push_ready) - (QPTR_W + 1)'(pop);
    end
  end

  // frame progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_any  <= '0;
      reported_sym  <= '0;
      len_known     <= '0;
      len           <= '0;
      cut_known     <= '0;
      cut_at        <= '0;
      slot_done     <= '0;
      slot_reported <= '0;
    end else if (clear) begin
      reported_any <= '0;
      len_known <= '0;
      cut_known <= '0;
      slot_done <= '0;
      slot_reported <= '0;
    end else begin
      if (frame_new) begin
        reported_any[frame_new_parity] <= 1'b0;
        len_known[frame_new_parity] <= 1'b0;
        cut_known[frame_new_parity] <= 1'b0;
      end
      if (frame_len_valid) begin
        len_known[frame_len_parity] <= 1'b1;
        len[frame_len_parity]       <= frame_len;
      end
      if (cut_new) begin
        cut_known[cut_parity] <= 1'b1;
        cut_at[cut_parity]    <= cut_sym;
      end
      if (fft_done_valid) begin
        slot_done[fft_done_slot] <= 1'b1;
      end
      if (report_valid) begin
        slot_reported[report_slot] <= 1'b1;
        if (desc[report_slot].kind == SYM_DATA) begin
          reported_any[desc[report_slot].ctx.parity] <= 1'b1;
          reported_sym[desc[report_slot].ctx.parity] <= desc[report_slot].sym;
        end
      end
      if (free_valid) begin
        slot_done[free_slot] <= 1'b0;
        slot_reported[free_slot] <= 1'b0;
      end
    end
  end

  // The readiness of the head symbol is registered, so a new head is judged from its second
  // clock at the head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q <= 1'b0;
      head_settled <= 1'b0;
    end else if (clear) begin
      head_ready_q <= 1'b0;
      head_settled <= 1'b0;
    end else begin
      head_ready_q <= head_ready;
      head_settled <= !pop && !(push_valid && push_ready && count == '0);
    end
  end

  // a cut frame closes once none of its symbols is left to run
  assign close_now = close_wait && (in_flight == '0) &&
      ((count == '0) || (head_parity != close_parity) || !head_is_data);

  // A report whose mark is bad with a pilot slope turned from its predecessor's by more than the
  // jump limit shows a window that moved between the two, which a slip near the predecessor's end
  // does without spoiling its mark. The predecessor is then erased too. The compare takes a
  // second clock, which the registered readiness covers.
  assign report_data = desc[report_slot].kind == SYM_DATA;
  assign report_parity = desc[report_slot].ctx.parity;
  assign step_size = step[ANGLE_W-1] ? -{1'b1, step} : {1'b0, step};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid  <= '0;
      prev_sym    <= '0;
      prev_slot   <= '0;
      prev_slope  <= '0;
      step_valid  <= 1'b0;
      step_slot   <= '0;
      step        <= '0;
      moved_after <= '0;
    end else if (clear) begin
      prev_valid  <= '0;
      step_valid  <= 1'b0;
      moved_after <= '0;
    end else begin
      // a window past a cut may have been read after it was overwritten
      step_valid <= report_valid && report_data && prev_valid[report_parity] &&
          (prev_sym[report_parity] + 1'b1 == desc[report_slot].sym) && report_bad &&
          (report_snr >= snr_low) &&
          !(cut_known[report_parity] && desc[report_slot].sym >= cut_at[report_parity]);
      step_slot <= prev_slot[report_parity];
      step <= report_slope - prev_slope[report_parity];

      if (frame_new) begin
        prev_valid[frame_new_parity] <= 1'b0;
      end
      if (report_valid && report_data) begin
        prev_valid[report_parity] <= 1'b1;
        prev_sym[report_parity]   <= desc[report_slot].sym;
        prev_slot[report_parity]  <= report_slot;
        prev_slope[report_parity] <= report_slope;
      end

      if (free_valid) begin
        moved_after[free_slot] <= 1'b0;
      end
      if (step_valid && (step_size > {1'b0, phase_jump})) begin
        moved_after[step_slot] <= 1'b1;
      end
    end
  end

  // pass issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= P_IDLE;
      pass_index        <= '0;
      symbol_iterations <= '0;
      symbol_erase      <= 1'b0;
      close_wait        <= 1'b0;
      close_parity      <= 1'b0;
      close_status      <= END_CUT_OVERRUN;
      out_log2n         <= '0;
    end else if (clear) begin
      state      <= P_IDLE;
      pass_index <= '0;
      close_wait <= 1'b0;
    end else begin
      if (cut_new) begin
        close_wait   <= 1'b1;
        close_parity <= cut_parity;
        close_status <= cut_status;
      end

      case (state)
        P_IDLE: begin
          if (close_now) begin
            state <= P_CLOSE;
          end else if (count != '0 && !hold) begin
            if (head_dropped) begin
              // a late pilot report must not land in the slot's next symbol
              if (slot_done[head_slot] && slot_reported[head_slot]) begin
                state <= P_FREE;
              end
            end else if (head_ready_q && head_settled) begin
              pass_index <= '0;
              symbol_iterations <= iterations;
              symbol_erase      <= head_is_data && (head_desc.bad || moved_after[head_slot] ||
                                                    (head_tail && tail_erase));
              state <= P_ISSUE;
            end
          end
        end

        P_ISSUE: begin
          if (pass_ready) begin
            state <= P_RUN;
            if (pass.final_pass && head_is_data) begin
              out_log2n <= head_desc.ctx.log2n;
            end
          end
        end

        P_RUN: begin
          if (pass_done) begin
            if (pass_index == pass_last) begin
              state <= P_FREE;
            end else begin
              pass_index <= pass_index + 1'b1;
              state      <= P_ISSUE;
            end
          end
        end

        P_FREE: begin
          state <= P_IDLE;
        end

        P_CLOSE: begin
          if (close_done) begin
            close_wait <= close_again || cut_new;
            state      <= P_IDLE;
          end
        end

        default: state <= P_IDLE;
      endcase
    end
  end

  // A cut that arrives while the output sends the closing beat of the frame before needs a close
  // of its own, so it keeps the wait set when the earlier close is done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_again <= 1'b0;
    end else if (clear || state != P_CLOSE) begin
      close_again <= 1'b0;
    end else if (cut_new) begin
      close_again <= 1'b1;
    end
  end

  // data symbols handed to the pipeline and not yet complete at the output
  assign data_issue = (state == P_ISSUE) && pass_ready && pass.final_pass && head_is_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (clear) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + IN_FLIGHT_W'(data_issue) - IN_FLIGHT_W'(sym_out && in_flight != '0);
    end
  end

  assign pop        = (state == P_FREE);
  assign free_valid = (state == P_FREE);
  assign free_slot  = head_slot;

  always_comb begin
    pass             = '0;
    pass.slot        = head_slot;
    pass.pass        = pass_index;
    pass.final_pass  = (pass_index == pass_last);
    pass.erase       = symbol_erase;
    pass.kind        = head_desc.kind;
    pass.frame_start = head_is_data && (head_sym == SYM_W'(1));
    pass.frame_end   = head_tail;
    pass.desc        = head_desc;
    // a cut frame ends at its last transformed symbol for the estimator too
    if (head_is_data && len_known[head_parity]) begin
      pass.desc.ctx.num_data = head_last;
    end
  end

  assign pass_valid = (state == P_ISSUE);

  assign hdr_start  = (state == P_ISSUE) && pass_ready && (head_desc.kind == SYM_SIGNALING);
  assign hdr_ctx    = head_desc.ctx;

  assign close_req  = (state == P_IDLE) && close_now;
  assign erased     = (state == P_ISSUE) && pass_ready && pass.final_pass && pass.erase;

  // frames that still have symbols queued
  always_comb begin
    parity_busy = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if ((QPTR_W + 1)'(e) < count) begin
        parity_busy[desc[queue[head+QPTR_W'(e)]].ctx.parity] = 1'b1;
      end
    end
  end
  assign drained   = (state == P_IDLE) && (in_flight == '0);

  // Once the head's first pass is decided, every pass runs and its slot is freed without another
  // decision, also during a flush.
  assign run_valid = (state == P_ISSUE) || (state == P_RUN) || (state == P_FREE);
  assign run_slot  = head_slot;

`ifndef SYNTHESIS
  // assertions
  a_pass_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_valid && !pass_ready |=> pass_valid && $stable(
      pass
  ));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (QPTR_W + 1)'(QUEUE_DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear) push_valid |-> push_ready);

  a_tail_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      state == P_ISSUE && head_tail && !head_desc.bad |-> !tail_wait);

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pass_done |-> state == P_RUN);
`endif

endmodule
