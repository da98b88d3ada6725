module lgn_seq_window
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned LEN_W = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      pair_valid,
    input  logic        [ SIDX_W-1:0] pair_sidx,
    input  logic                      state_held,
    input  logic                      preamble,
    input  logic                      in_data,
    input  logic                      data_wait,
    input  logic        [ SIDX_W-1:0] coarse,
    input  logic        [ SIDX_W-1:0] sym_start,
    input  logic        [  LEN_W-1:0] n_len,
    input  logic        [  LEN_W-1:0] g_len,
    input  logic        [  LEN_W-1:0] backoff,
    input  logic        [  LEN_W-1:0] data_after,
    input  logic        [ SIDX_W-1:0] data_lost_after,
    input  logic                      ending,
    input  logic        [ SIDX_W-1:0] end_limit,
    input  logic                      stop_idle,
    input  logic                      issue_ready,
    input  logic                      overrun_seen,
    input  logic                      move_valid,
    input  logic                      move_late,
    output logic        [ SIDX_W-1:0] last_sidx,
    output logic                      any_sample,
    output logic                      first_live,
    output logic        [ SIDX_W-1:0] first_sidx,
    output logic                      win_early,
    output logic        [ SIDX_W-1:0] win_start,
    output logic        [ SIDX_W-1:0] sig_next,
    output logic        [ SIDX_W-1:0] stop_next,
    output logic                      samples_in,
    output logic                      samples_lost,
    output logic                      end_cut,
    output logic                      move_apply,
    output logic                      moved,
    output logic signed [SHIFT_W-1:0] moved_step
);

  localparam int unsigned DEPTH = sample_depth(CFG);

  // samples kept clear of the write pointer when a job is issued
  localparam int unsigned OVERRUN_MARGIN = 64;

  logic        [ SIDX_W-1:0] in_limit;
  logic        [ SIDX_W-1:0] lost_limit;
  logic                      moved_q2;
  logic                      fresh;
  logic                      move_pending;
  logic                      move_dir;
  logic signed [SHIFT_W-1:0] move_step;

  // newest sample written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sidx  <= '0;
      any_sample <= 1'b0;
    end else if (pair_valid) begin
      last_sidx  <= pair_sidx;
      any_sample <= 1'b1;
    end
  end

  // First pair taken since reset or clear. Its bound is dropped once the buffer has wrapped,
  // because every window older than that is stale by then.
  logic                       first_known;
  logic [$clog2(DEPTH+1)-1:0] first_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_known <= 1'b0;
      first_sidx  <= '0;
      first_count <= '0;
    end else if (clear) begin
      first_known <= 1'b0;
      first_count <= '0;
    end else if (pair_valid) begin
      if (!first_known) begin
        first_sidx <= pair_sidx;
      end
      first_known <= 1'b1;
      if (first_count != $bits(first_count)'(DEPTH)) begin
        first_count <= first_count + 1'b1;
      end
    end
  end

  assign first_live = first_known && (first_count != $bits(first_count)'(DEPTH));

  // The window limits are one clock behind the timeline, so a wait state decides only in its
  // second clock and after a window move.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_start  <= '0;
      in_limit   <= '0;
      lost_limit <= '0;
      sig_next   <= '0;
      stop_next  <= '0;
    end else begin
      sig_next  <= sym_start + SIDX_W'(n_len);
      stop_next <= sym_start - SIDX_W'(g_len);
      if (preamble) begin
        win_start  <= coarse;
        in_limit   <= coarse + SIDX_W'(n_len) + SIDX_W'(1);
        lost_limit <= coarse + SIDX_W'(DEPTH - OVERRUN_MARGIN);
      end else begin
        win_start  <= sym_start - SIDX_W'(backoff);
        in_limit   <= sym_start + SIDX_W'(data_after);
        lost_limit <= sym_start + data_lost_after;
      end
    end
  end

  assign fresh = state_held && !moved && !moved_q2;

  // the pair after a block's last sample must have arrived
  assign samples_in = fresh && any_sample && after_or_at(last_sidx, in_limit);
  assign samples_lost = fresh && any_sample && after_or_at(last_sidx, lost_limit);
  assign win_early = fresh && first_live && !after_or_at(win_start, first_sidx);

  // a holdover ending stops at the first symbol whose window ends after its detection
  assign end_cut = ending && fresh && !after_or_at(end_limit, in_limit);

  // A window move is decided between data jobs and applied in the next clock, and the window
  // limits follow one clock after that. A due job that waits for its slot or the pass queue
  // takes the move, because a slot-bound frame may otherwise never apply one.
  assign move_apply = move_pending && data_wait && fresh && stop_idle && !overrun_seen &&
      !samples_lost && !end_cut && !(samples_in && issue_ready);
  assign move_step = move_dir ? SHIFT_W'(1) : -SHIFT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pending <= 1'b0;
      move_dir     <= 1'b0;
      moved        <= 1'b0;
      moved_q2     <= 1'b0;
      moved_step   <= '0;
    end else if (clear || !in_data) begin
      move_pending <= 1'b0;
      moved        <= 1'b0;
      moved_q2     <= 1'b0;
    end else begin
      moved    <= move_apply;
      moved_q2 <= moved;
      if (move_apply) begin
        moved_step <= move_step;
      end
      if (move_valid && move_pending && !move_apply && (move_late != move_dir)) begin
        move_pending <= 1'b0;
      end else if (move_valid && !move_pending) begin
        move_pending <= 1'b1;
        move_dir     <= move_late;
      end else if (move_apply) begin
        move_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_move_in_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear) move_apply |-> data_wait);

  a_moves_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || clear) move_apply |=> !move_apply);

  a_stale_after_move :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      moved |-> !samples_in && !samples_lost);
`endif

endmodule
