module lgn_pilot_flatness
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                          seed_valid,
    input logic                          seed_bank,
    input logic  [$clog2(CFG.n_max)-2:0] seed_column,
    input logic  [  $clog2(MAX_ANT)-1:0] seed_ant,
    input logic  [$clog2(CFG.n_max)-2:0] last_column,
    input chan_t                         seed_value,

    output logic   level_valid,
    output logic   level_bank,
    output level_t level_value
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned COL_W = $clog2(CFG.n_max) - 1;
  localparam int unsigned RESIDUAL_W = CH_W + 2;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned POS_W = $clog2(SUM_W);
  localparam int unsigned LOG_W = 16;

  typedef logic signed [RESIDUAL_W-1:0] residual_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [LOG_W-1:0] log_t;

  function automatic logic [RESIDUAL_W-1:0] magnitude(residual_t value);
    return value < 0 ? RESIDUAL_W'(-value) : RESIDUAL_W'(value);
  endfunction

  function automatic logic [POS_W-1:0] leading(sum_t value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int i = 0; i < SUM_W; i++) if (value[i]) position = POS_W'(i);
    return position;
  endfunction

  // deviation of the middle value from the line through its neighbours 12 carriers apart
  chan_t [MAX_ANT-1:0] middle;
  chan_t [MAX_ANT-1:0] outer;
  logic term_valid;
  residual_t term_re;
  residual_t term_im;
  chan_t term_middle;
  logic walk_first;
  logic walk_last;
  logic sum_last;
  logic sum_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
      walk_first <= 1'b0;
      walk_last  <= 1'b0;
    end else if (clear) begin
      term_valid <= 1'b0;
      walk_first <= 1'b0;
      walk_last  <= 1'b0;
    end else begin
      term_valid <= seed_valid && seed_column >= COL_W'(4);
      walk_first <= seed_valid && seed_column == '0 && seed_ant == '0;
      walk_last  <= seed_valid && seed_column == last_column && 32'(seed_ant) == NA - 1;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_valid) begin
      outer[seed_ant] <= middle[seed_ant];
      middle[seed_ant] <= seed_value;
      term_re <= RESIDUAL_W'(middle[seed_ant].re) -
          ((RESIDUAL_W'(outer[seed_ant].re) + RESIDUAL_W'(seed_value.re)) >>> 1);
      term_im <= RESIDUAL_W'(middle[seed_ant].im) -
          ((RESIDUAL_W'(outer[seed_ant].im) + RESIDUAL_W'(seed_value.im)) >>> 1);
      term_middle <= middle[seed_ant];
      sum_bank <= seed_bank;
    end
  end

  // sums of magnitudes
  sum_t residual_sum;
  sum_t value_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_last <= 1'b0;
    end else if (clear) begin
      sum_last <= 1'b0;
    end else begin
      sum_last <= walk_last;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_first) begin
      residual_sum <= '0;
      value_sum <= '0;
    end else if (term_valid) begin
      residual_sum <= residual_sum + sum_t'(magnitude(term_re)) + sum_t'(magnitude(term_im));
      value_sum <= value_sum + sum_t'(magnitude(
          RESIDUAL_W'(term_middle.re)
      )) + sum_t'(magnitude(
          RESIDUAL_W'(term_middle.im)
      ));
    end
  end

  // twice the difference of the logarithms, leading one first and table next
  logic [2:0] finish;
  logic [POS_W-1:0] residual_top;
  logic [POS_W-1:0] value_top;
  log_t residual_log;
  log_t value_log;
  logic value_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish <= '0;
    end else if (clear) begin
      finish <= '0;
    end else begin
      finish <= {finish[1:0], sum_last};
    end
  end

  always_ff @(posedge clk) begin
    residual_top <= leading(residual_sum);
    value_top <= leading(value_sum);
    value_zero <= value_sum == '0;
    residual_log <= log_t'({residual_top, 8'd0}) +
        log_t'(LOG2_TABLE[4'({residual_sum, 4'd0} >> residual_top)]);
    value_log <= log_t'({value_top, 8'd0}) + log_t'(LOG2_TABLE[4'({value_sum, 4'd0}>>value_top)]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
      level_bank  <= 1'b0;
      level_value <= '0;
    end else if (clear) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= finish[2];
      if (finish[2]) begin
        level_bank <= sum_bank;
        level_value <= value_zero ? level_t'(2 ** (LEVEL_W - 1) - 1) :
            level_t'((residual_log - value_log) <<< 1);
      end
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n || clear) seed_valid |=> !seed_valid);

endmodule
