module lgn_hdr_combiner_mutant_miter
  import lgn_pkg::*;
  import lgn_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic long_code,
    input logic soft_valid,
    input hdr_soft_t soft_bit
);

  logic soft_ready[2];
  logic word_valid[2];
  logic [CODE_LONG-1:0] word[2];

  lgn_hdr_combiner u_design (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (start),
      .long_code (long_code),
      .soft_valid(soft_valid),
      .soft_ready(soft_ready[0]),
      .soft_bit  (soft_bit),
      .word_valid(word_valid[0]),
      .word      (word[0])
  );

  lgn_hdr_combiner_mutant u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (start),
      .long_code (long_code),
      .soft_valid(soft_valid),
      .soft_ready(soft_ready[1]),
      .soft_bit  (soft_bit),
      .word_valid(word_valid[1]),
      .word      (word[1])
  );

  // reset in the first clock, free afterwards
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // a start has been taken since the last reset
  logic opened;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) opened <= 1'b0;
    else if (start) opened <= 1'b1;
  end

  // outputs, the word only where it is valid
  always_comb begin
    a_soft_ready : assert (soft_ready[0] == soft_ready[1]);
    a_word_valid : assert (word_valid[0] == word_valid[1]);
    a_word : assert (!word_valid[0] || word[0] == word[1]);
  end

  // registers with a reset
  always_comb begin
    a_accepting : assert (u_design.accepting == u_mutant.accepting);
    a_position : assert (u_design.position == u_mutant.position);
    a_copies : assert (u_design.copies == u_mutant.copies);
    a_stage_last : assert (u_design.stage_last == u_mutant.stage_last);
    a_word_valid_held : assert (u_design.word_valid == u_mutant.word_valid);
    a_stage_valid : assert (!opened || u_design.stage_valid == u_mutant.stage_valid);
    a_closed : assert (opened || !u_design.accepting && !u_design.stage_last &&
        !u_design.word_valid);
  end

  // registers without a reset start equal, which is assumed, and the sums may
  // part only before the first start
  always_comb begin
    if (!started) begin
      assume (u_design.stage_position == u_mutant.stage_position);
      assume (u_design.stage_value == u_mutant.stage_value);
    end else begin
      a_stage_position : assert (u_design.stage_position == u_mutant.stage_position);
      a_stage_value : assert (u_design.stage_value == u_mutant.stage_value);
    end
    for (int i = 0; i < CODE_LONG; i++) begin
      if (!started) assume (u_design.sum[i] == u_mutant.sum[i]);
      else assert (!opened || u_design.sum[i] == u_mutant.sum[i]);
    end
  end

endmodule
