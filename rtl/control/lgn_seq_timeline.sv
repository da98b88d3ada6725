module lgn_seq_timeline
  import lgn_pkg::*;
  import lgn_seq_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type detect_t = lgn_pkg::detect_t,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t,
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t,
    parameter int unsigned PERIOD_W = 12,
    parameter int unsigned LEN_W = 12
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       flush_run,
    input  logic                       det_valid,
    input  detect_t                    det,
    input  logic                       det_stale,
    input  logic                       hold_take,
    input  frame_ctx_t                 next_ctx,
    input  logic        [   LEN_W-1:0] take_n,
    input  logic        [   LEN_W-1:0] take_g,
    input  logic        [   LEN_W-1:0] take_backoff,
    input  logic                       moved,
    input  logic signed [ SHIFT_W-1:0] moved_step,
    input  logic                       job_samples_in,
    input  logic                       job_samples_lost,
    input  logic                       window_early,
    input  logic                       first_live,
    input  logic        [  SIDX_W-1:0] first_sidx,
    input  logic        [  SIDX_W-1:0] sig_next,
    input  logic                       slot_free_any,
    input  logic        [  SLOT_W-1:0] slot_pick,
    input  logic                       fft_idle,
    input  logic        [         1:0] parity_busy,
    input  logic                       push_ready,
    input  logic                       job_early,
    input  logic                       job_ready,
    input  logic                       fft_done_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  fft_done_t                  fft_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       search_req_ready,
    input  logic                       search_done_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  int_cfo_t                   search_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       xcorr_req_ready,
    input  logic                       xcorr_rsp_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  xcorr_rsp_t                 xcorr_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       xc_judge,
    input  logic                       frame_new,
    input  logic                       frame_slipped,
    input  logic                       hdr_valid,
    input  logic                       hdr_refuse,
    input  logic        [ MAX_ANT-1:0] ant_off,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_result_t                hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       overrun_seen,
    input  logic                       end_cut,
    output acq_state_e                 state,
    output frame_ctx_t                 ctx,
    output logic                       parity,
    output detect_t                    cand,
    output logic        [  SIDX_W-1:0] coarse,
    output logic        [  SIDX_W-1:0] xc_position,
    output logic        [  SIDX_W-1:0] sym_start,
    output logic        [  SIDX_W-1:0] sig_end,
    output logic        [   SYM_W-1:0] sym,
    output logic signed [ SHIFT_W-1:0] shift,
    output logic        [  SLOT_W-1:0] pre_slot,
    output logic                       seed_half,
    output logic        [  SLOT_W-1:0] job_slot,
    output logic        [   LEN_W-1:0] n_len,
    output logic        [   LEN_W-1:0] g_len,
    output logic        [   LEN_W-1:0] backoff,
    output logic        [PERIOD_W-1:0] period,
    output logic        [   LEN_W-1:0] data_after,
    output logic        [  SIDX_W-1:0] data_lost_after,
    output logic                       ending,
    output logic        [  SIDX_W-1:0] end_limit
);

  localparam int unsigned DEPTH = sample_depth(CFG);

  // samples kept clear of the write pointer when a job is issued
  localparam int unsigned OVERRUN_MARGIN = 64;

  logic [SIDX_W-1:0] held_position;

  // an early candidate judged from the hold takes the position it was held with
  assign xc_position = (state == S_XC_HOLD) ? held_position : xcorr_rsp.position;

  // a first preamble window that started outside the cyclic prefix is transformed again
  logic [SIDX_W-1:0] xc_offset;
  logic seed_needed;

  assign xc_offset   = xc_position - coarse;
  assign seed_needed = xc_offset[SIDX_W-1] || (xc_offset > SIDX_W'(g_len));

  // a detection before the first buffered sample starts its windows there
  logic [SIDX_W-1:0] take_position;

  assign take_position = (first_live && !after_or_at(
      cand.position, first_sidx
  )) ? first_sidx : cand.position;

  // a seeding transform out of range is followed by one half seed job
  logic pre_over;
  logic seed_over;

  assign seed_over = fft_done.overrange != '0;

  // acquisition and frame timeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= S_SEARCH;
      ctx             <= '0;
      parity          <= 1'b0;
      coarse          <= '0;
      sym_start       <= '0;
      sig_end         <= '0;
      sym             <= '0;
      shift           <= '0;
      pre_slot        <= '0;
      seed_half       <= 1'b0;
      pre_over        <= 1'b0;
      job_slot        <= '0;
      cand            <= '0;
      n_len           <= '0;
      g_len           <= '0;
      backoff         <= '0;
      period          <= '0;
      data_after      <= '0;
      data_lost_after <= '0;
      ending          <= 1'b0;
      end_limit       <= '0;
    end else if (clear) begin
      state  <= S_SEARCH;
      ending <= 1'b0;
    end else begin
      if (hold_take) begin
        ending    <= 1'b1;
        cand      <= det;
        end_limit <= det.position + SIDX_W'(1);
      end

      if (moved) begin
        sym_start <= sym_start + SIDX_W'(moved_step);
        shift     <= shift + moved_step;
      end

      case (state)
        S_SEARCH: begin
          if (det_valid && !det_stale && flush_run) begin
            cand  <= det;
            state <= S_TAKE;
          end
        end

        S_TAKE: begin
          ctx             <= next_ctx;
          coarse          <= take_position;
          shift           <= '0;
          n_len           <= take_n;
          g_len           <= take_g;
          backoff         <= take_backoff;
          period          <= PERIOD_W'(take_n) + PERIOD_W'(take_g);
          data_after      <= take_n + LEN_W'(1) - take_backoff;
          data_lost_after <= SIDX_W'(DEPTH - OVERRUN_MARGIN) - SIDX_W'(take_backoff);
          ending          <= 1'b0;
          seed_half       <= 1'b0;
          pre_over        <= 1'b0;
          state           <= S_PRE_WAIT;
        end

        // the previous frame's transforms finish before the nco moves to this one
        S_PRE_WAIT: begin
          if (job_samples_lost) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any && fft_idle && !parity_busy[ctx.parity]) begin
            pre_slot <= slot_pick;
            job_slot <= slot_pick;
            state    <= S_PRE_JOB;
          end
        end

        S_PRE_JOB: begin
          if (job_ready) begin
            state <= S_PRE_FFT;
          end
        end

        S_PRE_FFT: begin
          if (fft_done_valid && fft_done.slot == pre_slot) begin
            pre_over <= seed_over;
            state    <= S_CFO_REQ;
          end
        end

        S_CFO_REQ: begin
          if (search_req_ready) begin
            state <= S_CFO_WAIT;
          end
        end

        S_CFO_WAIT: begin
          if (search_done_valid) begin
            state <= search_done.ok ? S_XC_REQ : S_REJECT;
          end
        end

        S_XC_REQ: begin
          if (xcorr_req_ready) begin
            state <= S_XC_WAIT;
          end
        end

        // an early candidate waits for the last frame's last mark before it is judged
        S_XC_WAIT, S_XC_HOLD: begin
          if (state == S_XC_WAIT && xcorr_rsp_valid && !xcorr_rsp.ok) begin
            state <= S_REJECT;
          end else if (state == S_XC_WAIT && xcorr_rsp_valid && !xc_judge) begin
            held_position <= xcorr_rsp.position;
            state         <= S_XC_HOLD;
          end else if (frame_new) begin
            parity <= ctx.parity;
            sym    <= '0;
            if (seed_needed || pre_over) begin
              sym_start <= xc_position;
              seed_half <= !seed_needed;
              state     <= S_SEED_WAIT;
            end else begin
              sym_start <= xc_position + SIDX_W'(period);
              state     <= S_SIG_WAIT;
            end
          end else if (frame_slipped) begin
            state <= S_REJECT;
          end
        end

        // second preamble transform at the refined position, which the pilot estimator seeds from
        S_SEED_WAIT: begin
          if (job_samples_lost || window_early) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any) begin
            pre_slot <= slot_pick;
            job_slot <= slot_pick;
            state    <= S_SEED_JOB;
          end
        end

        S_SEED_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + SIDX_W'(period);
            state     <= S_SEED_FFT;
          end
        end

        S_SEED_FFT: begin
          if (fft_done_valid && fft_done.slot == pre_slot) begin
            if (seed_over && !seed_half) begin
              sym_start <= sym_start - SIDX_W'(period);
              seed_half <= 1'b1;
              state     <= S_SEED_WAIT;
            end else begin
              state <= S_SIG_WAIT;
            end
          end
        end

        S_SIG_WAIT: begin
          if (job_samples_lost) begin
            state <= S_REJECT;
          end else if (job_samples_in && slot_free_any && push_ready) begin
            job_slot <= slot_pick;
            sig_end  <= sig_next;
            state    <= S_SIG_JOB;
          end
        end

        S_SIG_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + SIDX_W'(period);
            sym       <= SYM_W'(1);
            state     <= S_HDR_WAIT;
          end
        end

        S_HDR_WAIT: begin
          if (hdr_valid) begin
            if (hdr.status == HDR_OK && !hdr_refuse) begin
              ctx.constellation <= hdr.constellation;
              ctx.num_data      <= hdr.num_data;
              ctx.ant_off       <= ant_off;
              state             <= S_DATA_WAIT;
            end else begin
              state <= S_REJECT;
            end
          end
        end

        // a cut or a holdover ending that has already taken its candidate judges it next
        S_DATA_WAIT: begin
          if (overrun_seen || job_samples_lost || end_cut) begin
            ending <= 1'b0;
            state  <= (ending || hold_take) ? S_TAKE : S_SEARCH;
          end else if (job_samples_in && ((slot_free_any && push_ready) || job_early)) begin
            job_slot <= slot_pick;
            state    <= S_DATA_JOB;
          end
        end

        S_DATA_JOB: begin
          if (job_ready) begin
            sym_start <= sym_start + SIDX_W'(period);
            if (sym == ctx.num_data) begin
              ending <= 1'b0;
              state  <= (ending || hold_take) ? S_TAKE : S_SEARCH;
            end else begin
              sym   <= sym + 1'b1;
              state <= S_DATA_WAIT;
            end
          end
        end

        S_REJECT: begin
          state <= S_SEARCH;
        end

        default: state <= S_SEARCH;
      endcase
    end
  end


`ifndef SYNTHESIS
  // a holdover ending is used up by the candidate it took
  a_one_context :
  assert property (@(posedge clk) disable iff (!rst_n || clear) state == S_TAKE |-> !ending);
`endif

endmodule
