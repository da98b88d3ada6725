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
    input logic                          seed_counted,
    input logic  [$clog2(CFG.n_max)-2:0] last_column,
    input chan_t                         seed_value,

    output logic   level_valid,
    output logic   level_bank,
    output logic   level_flat,
    output level_t level_value,
    output level_t level_curve
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned COL_W = $clog2(CFG.n_max) - 1;
  localparam int unsigned RESIDUAL_W = CH_W + 2;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned POS_W = $clog2(SUM_W);
  localparam int unsigned LOG_W = 16;
  localparam int unsigned HISTORY_W = 4;

  typedef logic signed [RESIDUAL_W-1:0] residual_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [LOG_W-1:0] log_t;

  typedef enum logic [1:0] {
    NEAR_RESIDUAL,
    NEAR_VALUE,
    WIDE_RESIDUAL,
    WIDE_VALUE
  } sum_e;

  function automatic logic [RESIDUAL_W-1:0] magnitude(residual_t value);
    return value < 0 ? RESIDUAL_W'(-value) : RESIDUAL_W'(value);
  endfunction

  function automatic logic [POS_W-1:0] leading(sum_t value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int i = 0; i < SUM_W; i++) if (value[i]) position = POS_W'(i);
    return position;
  endfunction

  function automatic log_t log_of(sum_t value, logic [POS_W-1:0] position);
    return log_t'({position, 8'd0}) + log_t'(LOG2_TABLE[4'({value, 4'd0}>>position)]);
  endfunction

  function automatic residual_t deviation(chan_t centre, chan_t left, chan_t right,
                                          logic imaginary);
    if (imaginary) begin
      return RESIDUAL_W'(centre.im) - ((RESIDUAL_W'(left.im) + RESIDUAL_W'(right.im)) >>> 1);
    end
    return RESIDUAL_W'(centre.re) - ((RESIDUAL_W'(left.re) + RESIDUAL_W'(right.re)) >>> 1);
  endfunction

  // deviation of a value from the line through its neighbours 12 and 24 carriers apart
  chan_t [MAX_ANT-1:0][HISTORY_W-1:0] history;
  logic near_valid;
  logic wide_valid;
  residual_t [1:0] near_term;
  residual_t [1:0] wide_term;
  chan_t near_centre;
  chan_t wide_centre;
  logic walk_first;
  logic walk_last;
  logic sum_last;
  logic sum_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_valid <= 1'b0;
      wide_valid <= 1'b0;
      walk_first <= 1'b0;
      walk_last  <= 1'b0;
    end else if (clear) begin
      near_valid <= 1'b0;
      wide_valid <= 1'b0;
      walk_first <= 1'b0;
      walk_last  <= 1'b0;
    end else begin
      near_valid <= seed_valid && seed_counted && seed_column >= COL_W'(4);
      wide_valid <= seed_valid && seed_counted && seed_column >= COL_W'(8);
      walk_first <= seed_valid && seed_column == '0 && seed_ant == '0;
      walk_last  <= seed_valid && seed_column == last_column && 32'(seed_ant) == NA - 1;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_valid) begin
      history[seed_ant] <= {history[seed_ant][HISTORY_W-2:0], seed_value};
      for (int part = 0; part < 2; part++) begin
        near_term[part] <= deviation(
            history[seed_ant][0], history[seed_ant][1], seed_value, 1'(part)
        );
        wide_term[part] <= deviation(
            history[seed_ant][1], history[seed_ant][3], seed_value, 1'(part)
        );
      end
      near_centre <= history[seed_ant][0];
      wide_centre <= history[seed_ant][1];
      sum_bank <= seed_bank;
    end
  end

  // sums of magnitudes, each pair of magnitudes added a clock before its sum
  sum_t [3:0] sums;
  sum_t [3:0] pairs;
  logic pair_first;
  logic pair_near;
  logic pair_wide;
  logic pair_last;
  logic carry_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_first <= 1'b0;
      pair_near  <= 1'b0;
      pair_wide  <= 1'b0;
      pair_last  <= 1'b0;
      carry_last <= 1'b0;
      sum_last   <= 1'b0;
    end else if (clear) begin
      pair_first <= 1'b0;
      pair_near  <= 1'b0;
      pair_wide  <= 1'b0;
      pair_last  <= 1'b0;
      carry_last <= 1'b0;
      sum_last   <= 1'b0;
    end else begin
      pair_first <= walk_first;
      pair_near  <= near_valid;
      pair_wide  <= wide_valid;
      pair_last  <= walk_last;
      carry_last <= pair_last;
      sum_last   <= carry_last;
    end
  end

  always_ff @(posedge clk) begin
    pairs[NEAR_RESIDUAL] <= sum_t'(magnitude(near_term[0])) + sum_t'(magnitude(near_term[1]));
    pairs[NEAR_VALUE] <= sum_t'(magnitude(
        RESIDUAL_W'(near_centre.re)
    )) + sum_t'(magnitude(
        RESIDUAL_W'(near_centre.im)
    ));
    pairs[WIDE_RESIDUAL] <= sum_t'(magnitude(wide_term[0])) + sum_t'(magnitude(wide_term[1]));
    pairs[WIDE_VALUE] <= sum_t'(magnitude(
        RESIDUAL_W'(wide_centre.re)
    )) + sum_t'(magnitude(
        RESIDUAL_W'(wide_centre.im)
    ));
  end

  // each sum in two halves, whole one clock after its last pair
  localparam int unsigned PAIR_W = RESIDUAL_W + 2;

  logic [3:0] pair_add;
  logic signed [3:0][SUM_W-1:0] halves;

  assign pair_add = {pair_wide, pair_wide, pair_near, pair_near};

  for (genvar i = 0; i < 4; i++) begin : g_sum
    lgn_pilot_acc #(
        .IN_W (PAIR_W),
        .ACC_W(SUM_W)
    ) u_sum (
        .clk   (clk),
        .rst_n (rst_n),
        .clear (clear || pair_first),
        .add   (pair_add[i]),
        .addend($signed(pairs[i][PAIR_W-1:0])),
        .sum   (halves[i])
    );
    assign sums[i] = sum_t'(halves[i]);
  end

  // logarithms, leading one first and table next
  logic [2:0] finish;
  logic [3:0][POS_W-1:0] tops;
  log_t [3:0] logs;
  logic near_zero;
  logic wide_zero;
  log_t near_level;
  log_t wide_level;
  log_t near_floor;
  logic signed [LOG_W:0] curve_gap;
  logic signed [LOG_W:0] curve_sum;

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
    for (int i = 0; i < 4; i++) begin
      tops[i] <= leading(sums[i]);
      logs[i] <= log_of(sums[i], tops[i]);
    end
    near_zero  <= sums[NEAR_VALUE] == '0;
    wide_zero  <= sums[WIDE_VALUE] == '0;
    near_level <= (logs[NEAR_RESIDUAL] - logs[NEAR_VALUE]) <<< 1;
    wide_level <= ((logs[WIDE_RESIDUAL] - logs[WIDE_VALUE]) <<< 1) - log_t'(WIDE_TO_NEAR);
    near_floor <= ((logs[NEAR_RESIDUAL] - logs[NEAR_VALUE]) <<< 1) - log_t'(NEAR_TO_ERROR);
  end

  // Curvature across 24 carriers without the preamble's noise. The noise enters both
  // residuals alike, so the near one's power is taken off the wide one's.
  always_comb begin
    curve_gap = (LOG_W + 1)'(wide_level) + (LOG_W + 1)'(WIDE_TO_NEAR) - (LOG_W + 1)'(near_level);
    curve_sum = (LOG_W + 1)'(wide_level) + (LOG_W + 1)'(WIDE_TO_NEAR) + (LOG_W + 1)'(CURVE_RESTORE);
    if (curve_gap < (LOG_W + 1)'(2048)) begin
      curve_sum = curve_sum + (LOG_W + 1)'(LOG_SUB_TABLE[curve_gap[10:5]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
      level_bank  <= 1'b0;
      level_flat  <= 1'b0;
      level_value <= '0;
      level_curve <= '0;
    end else if (clear) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= finish[2];
      if (finish[2]) begin
        level_bank <= sum_bank;
        level_flat <= !near_zero && near_level < log_t'(FREQ_GATE);
        // a longer echo turns too far over 24 carriers for the scale of 16
        if (wide_zero) level_value <= level_t'(2 ** (LEVEL_W - 1) - 1);
        else if (!near_zero && near_floor > wide_level) level_value <= level_t'(near_floor);
        else level_value <= level_t'(wide_level);
        if (near_zero || wide_zero || curve_gap <= 0) level_curve <= level_t'(CURVE_NONE);
        else if (curve_sum > 0) level_curve <= '0;
        else level_curve <= level_t'(curve_sum);
      end
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n || clear) seed_valid |=> !seed_valid);

endmodule
