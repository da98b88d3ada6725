module lgn_xcorr_score
  import lgn_pkg::*;
#(
    parameter int unsigned POW_W = 36,
    parameter int unsigned ENERGY_W = 33,
    parameter int unsigned SGN_POW_W = 15,
    parameter int unsigned COMB_W = 37,
    parameter int unsigned SUM_ENERGY_W = 34,
    parameter int unsigned SGN_COMB_W = 16,
    parameter int unsigned CAND_W = 8,
    parameter int unsigned LOG_W = 16,
    parameter logic signed [LOG_W-1:0] SignBias = '0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                 valid_c3,
    input logic                 combine,
    input logic [   CAND_W-1:0] index_c3,
    input logic [    POW_W-1:0] power_c3,
    input logic [ ENERGY_W-1:0] energy_c3,
    input logic [SGN_POW_W-1:0] sgn_power_c3,
    input logic [    POW_W-1:0] stored_power,
    input logic [ ENERGY_W-1:0] stored_energy,
    input logic [SGN_POW_W-1:0] stored_sgn_power,

    output logic                     valid_c8,
    output logic        [CAND_W-1:0] index_c8,
    output logic signed [ LOG_W-1:0] score_c8
);

  localparam int unsigned COMB_MSB_W = $clog2(COMB_W);
  localparam int unsigned ENERGY_MSB_W = $clog2(SUM_ENERGY_W);
  localparam int unsigned SGN_MSB_W = $clog2(SGN_COMB_W);
  localparam logic signed [LOG_W-1:0] NoLog = {1'b1, {(LOG_W - 1) {1'b0}}};

  // c4: combined power and energy
  logic valid_c4;
  logic [CAND_W-1:0] index_c4;
  logic [COMB_W-1:0] comb_c4;
  logic [SUM_ENERGY_W-1:0] energy_c4;
  logic [SGN_COMB_W-1:0] sgn_comb_c4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c4 <= 1'b0;
    end else begin
      valid_c4 <= !clear && valid_c3 && combine;
    end
  end

  always_ff @(posedge clk) begin
    index_c4 <= index_c3;
    comb_c4 <= COMB_W'(power_c3) + COMB_W'(stored_power);
    energy_c4 <= SUM_ENERGY_W'(energy_c3) + SUM_ENERGY_W'(stored_energy);
    sgn_comb_c4 <= SGN_COMB_W'(sgn_power_c3) + SGN_COMB_W'(stored_sgn_power);
  end

  // c5: leading ones
  logic valid_c5;
  logic [CAND_W-1:0] index_c5;
  logic [COMB_W-1:0] comb_c5;
  logic [SUM_ENERGY_W-1:0] energy_c5;
  logic [COMB_MSB_W-1:0] comb_msb;
  logic [ENERGY_MSB_W-1:0] energy_msb;
  logic [COMB_MSB_W-1:0] comb_msb_c5;
  logic [ENERGY_MSB_W-1:0] energy_msb_c5;
  logic zero_c5;
  logic [SGN_COMB_W-1:0] sgn_comb_c5;
  logic [SGN_MSB_W-1:0] sgn_msb;
  logic [SGN_MSB_W-1:0] sgn_msb_c5;
  logic sgn_zero_c5;

  always_comb begin
    comb_msb = '0;
    for (int b = 1; b < COMB_W; b++) begin
      if (comb_c4[b]) comb_msb = COMB_MSB_W'(b);
    end
    energy_msb = '0;
    for (int b = 1; b < SUM_ENERGY_W; b++) begin
      if (energy_c4[b]) energy_msb = ENERGY_MSB_W'(b);
    end
    sgn_msb = '0;
    for (int b = 1; b < SGN_COMB_W; b++) begin
      if (sgn_comb_c4[b]) sgn_msb = SGN_MSB_W'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c5 <= 1'b0;
    end else begin
      valid_c5 <= !clear && valid_c4;
    end
  end

  always_ff @(posedge clk) begin
    index_c5      <= index_c4;
    comb_c5       <= comb_c4;
    energy_c5     <= energy_c4;
    comb_msb_c5   <= comb_msb;
    energy_msb_c5 <= energy_msb;
    zero_c5       <= (comb_c4 == '0) || (energy_c4 == '0);
    sgn_comb_c5   <= sgn_comb_c4;
    sgn_msb_c5    <= sgn_msb;
    sgn_zero_c5   <= sgn_comb_c4 == '0;
  end

  // c6: mantissas, the bits just below each leading one
  logic valid_c6;
  logic [CAND_W-1:0] index_c6;
  // only the bits just below each leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COMB_W-1:0] comb_normalized;
  logic [SUM_ENERGY_W-1:0] energy_normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOG_MANT_W-1:0] comb_mant_c6;
  logic [LOG_MANT_W-1:0] energy_mant_c6;
  logic [COMB_MSB_W-1:0] comb_msb_c6;
  logic [ENERGY_MSB_W-1:0] energy_msb_c6;
  logic zero_c6;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SGN_COMB_W-1:0] sgn_normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOG_MANT_W-1:0] sgn_mant_c6;
  logic [SGN_MSB_W-1:0] sgn_msb_c6;
  logic sgn_zero_c6;

  assign comb_normalized = comb_c5 << (COMB_MSB_W'(COMB_W - 1) - comb_msb_c5);
  assign energy_normalized = energy_c5 << (ENERGY_MSB_W'(SUM_ENERGY_W - 1) - energy_msb_c5);
  assign sgn_normalized = sgn_comb_c5 << (SGN_MSB_W'(SGN_COMB_W - 1) - sgn_msb_c5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c6 <= 1'b0;
    end else begin
      valid_c6 <= !clear && valid_c5;
    end
  end

  always_ff @(posedge clk) begin
    index_c6       <= index_c5;
    comb_mant_c6   <= comb_normalized[COMB_W-2-:LOG_MANT_W];
    energy_mant_c6 <= energy_normalized[SUM_ENERGY_W-2-:LOG_MANT_W];
    comb_msb_c6    <= comb_msb_c5;
    energy_msb_c6  <= energy_msb_c5;
    zero_c6        <= zero_c5;
    sgn_mant_c6    <= sgn_normalized[SGN_COMB_W-2-:LOG_MANT_W];
    sgn_msb_c6     <= sgn_msb_c5;
    sgn_zero_c6    <= sgn_zero_c5;
  end

  // c7: log2 of power over energy, 8 fraction bits
  logic valid_c7;
  logic [CAND_W-1:0] index_c7;
  logic signed [LOG_W-1:0] ratio_c7;
  logic signed [LOG_W-1:0] comb_log;
  logic signed [LOG_W-1:0] energy_log;
  logic signed [LOG_W-1:0] sgn_log;
  logic signed [LOG_W-1:0] sgn_ratio_c7;

  assign comb_log   = LOG_W'({comb_msb_c6, LOG_FRAC_W'(0)}) + LOG_W'(log2_frac(comb_mant_c6));
  assign energy_log = LOG_W'({energy_msb_c6, LOG_FRAC_W'(0)}) + LOG_W'(log2_frac(energy_mant_c6));
  assign sgn_log    = LOG_W'({sgn_msb_c6, LOG_FRAC_W'(0)}) + LOG_W'(log2_frac(sgn_mant_c6));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c7 <= 1'b0;
    end else begin
      valid_c7 <= !clear && valid_c6;
    end
  end

  always_ff @(posedge clk) begin
    index_c7 <= index_c6;
    ratio_c7 <= zero_c6 ? NoLog : comb_log - energy_log;
    sgn_ratio_c7 <= sgn_zero_c6 ? NoLog : sgn_log - SignBias;
  end

  // c8: score, the larger of the two ratios

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c8 <= 1'b0;
    end else begin
      valid_c8 <= !clear && valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    index_c8 <= index_c7;
    score_c8 <= (sgn_ratio_c7 > ratio_c7) ? sgn_ratio_c7 : ratio_c7;
  end

`ifndef SYNTHESIS
  a_empty_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_c6 && zero_c6 && sgn_zero_c6 |-> ##2 score_c8 == NoLog);
`endif

endmodule
