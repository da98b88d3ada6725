module lgn_pilot_book
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic seed_valid,
    input logic seed_bank,

    input logic   level_valid,
    input logic   level_bank,
    input logic   level_flat,
    input level_t level_value,
    input level_t level_curve,

    input logic             cut_valid,
    input logic             cut_bank,
    input logic [SYM_W-1:0] cut_sym,

    input logic step,
    input logic step_bank,

    input logic                      mark_valid,
    input logic                      mark_bank,
    input logic        [  SYM_W-1:0] mark_sym,
    input logic                      mark_entry,
    input logic                      mark_bad,
    input logic                      mark_jump,
    input logic                      mark_kept,
    input logic signed [ANGLE_W-1:0] mark_cpe,
    input logic signed [ANGLE_W-1:0] mark_step,
    input logic signed [ANGLE_W-1:0] mark_advance,
    input logic                      mark_advance_ok,
    input logic                      mark_level_ok,
    input level_t                    mark_level,
    input level_t                    mark_residual,

    output book_t [1:0] book
);

  // a reset leaves nothing pending, so a request without a seed is never held
  function automatic book_t book_at_reset();
    book_t value;
    value = '0;
    value.reported = tag_t'(2 ** SYM_W - 1);
    return value;
  endfunction

  // the seed takes entry 1 of every column as symbol p - 4
  function automatic book_t book_at_seed();
    book_t value;
    value = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      value.tag[p][0]  = tag_t'(p - 8);
      value.tag[p][1]  = tag_t'(p - 4);
      value.seed[p][1] = 1'b1;
      value.newest[p]  = 1'b1;
    end
    value.reported = -tag_t'(1);
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book[0] <= book_at_reset();
      book[1] <= book_at_reset();
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (seed_valid && seed_bank == 1'(b)) begin
          book[b] <= book_at_seed();
          book[b].time_level <= book[b].time_level;
          book[b].residual_level <= book[b].residual_level;
          book[b].time_valid <= book[b].time_valid;
        end else if (mark_valid && mark_bank == 1'(b)) begin
          book[b].tag[mark_sym[1:0]][mark_entry] <= tag_t'({1'b0, mark_sym});
          book[b].seed[mark_sym[1:0]][mark_entry] <= 1'b0;
          book[b].reported <= tag_t'({1'b0, mark_sym});
          book[b].advance[mark_sym[2:0]] <= mark_advance;
          book[b].advance_ok[mark_sym[2:0]] <= mark_advance_ok;
          // a jump symbol's pilots are sound, so they become the phase's
          // reference; its advance is unknown, so the rate starts again from 0
          // a gap on any antenna leaves the phase's newest pilots in place
          if ((!mark_bad || mark_jump) && !mark_kept) begin
            book[b].newest[mark_sym[1:0]] <= mark_entry;
            book[b].newest_cpe[mark_sym[1:0]] <= mark_jump ? '0 : mark_cpe;
          end
          if (!mark_bad && !mark_kept) book[b].rate <= mark_cpe;
          else if (mark_jump) book[b].rate <= '0;
          if (mark_jump) begin
            book[b].jump_valid <= 1'b1;
            book[b].jump_sym   <= tag_t'({1'b0, mark_sym});
            book[b].jump_angle <= mark_step;
          end
        end
        // the time level is the channel's, so both banks keep one value across frames
        if (mark_valid && mark_level_ok) begin
          book[b].time_level <= book[mark_bank].time_valid ? level_t'(book[mark_bank].time_level +
              level_t'(((LEVEL_W + 1)'(mark_level) - (LEVEL_W + 1)'(book[mark_bank].time_level))
              >>> 1)) : mark_level;
          book[b].residual_level <= book[mark_bank].time_valid ? level_t'(
              book[mark_bank].residual_level + level_t'(((LEVEL_W + 1)'(mark_residual) -
              (LEVEL_W + 1)'(book[mark_bank].residual_level)) >>> 1)) : mark_residual;
          book[b].time_valid <= 1'b1;
        end
        // only the first cut of a frame counts, as in the pass scheduler
        if (cut_valid && cut_bank == 1'(b) && !book[b].cut_valid &&
            !(seed_valid && seed_bank == 1'(b))) begin
          book[b].cut_valid <= 1'b1;
          book[b].cut_sym   <= cut_sym;
        end
        // held from before the seed walk or after it, so that either order books the step
        if (step && step_bank == 1'(b) && !(seed_valid && seed_bank == 1'(b))) begin
          book[b].level_step <= 1'b1;
        end
        // the level comes some clocks after the seed walk has reset the book
        if (level_valid && level_bank == 1'(b)) begin
          book[b].freq_flat   <= level_flat;
          book[b].freq_level  <= level_value;
          book[b].curve_level <= level_curve;
        end
      end
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) mark_jump && mark_valid |-> mark_bad);
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_valid && !(seed_valid && seed_bank == mark_bank) |->
      mark_entry != book[mark_bank].newest[mark_sym[1:0]]);

endmodule
