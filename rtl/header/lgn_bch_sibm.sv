module lgn_bch_sibm
  import lgn_bch_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                load,
    input  gf_t                 syndrome[ NUM_SYND],
    output logic                done,
    output gf_t                 locator [BCH_T + 1],
    output logic [DEGREE_W-1:0] degree,
    output logic                overflow
);

  localparam int unsigned STEP_W = $clog2(BCH_T);
  localparam int K_LIMIT = 2 * BCH_T;
  localparam int unsigned K_W = $clog2(K_LIMIT + 1) + 1;

  logic busy;
  logic [STEP_W-1:0] step;
  logic signed [K_W-1:0] k;
  gf_t gamma;
  gf_t delta[SIBM_CELLS];
  gf_t theta[SIBM_CELLS];
  gf_t delta_next[SIBM_CELLS];
  gf_t theta_next[SIBM_CELLS];
  logic swap;

  // one step stands for an even iteration and the odd one after it, whose discrepancy is zero
  assign swap = (delta[0] != '0) && (k >= 0);

  for (genvar i = 0; i < SIBM_CELLS; i++) begin : g_cell
    if (i + 2 < SIBM_CELLS) begin : g_full
      assign delta_next[i] = gf_mul(gamma, delta[i+2]) ^ gf_mul(delta[0], theta[i+1]);
      assign theta_next[i] = delta[i+1];
    end else if (i + 1 < SIBM_CELLS) begin : g_edge
      assign delta_next[i] = gf_mul(delta[0], theta[i+1]);
      assign theta_next[i] = delta[i+1];
    end else begin : g_top
      assign delta_next[i] = '0;
      assign theta_next[i] = '0;
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
      k    <= '0;
    end else if (clear) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
      k    <= '0;
    end else if (load) begin
      busy <= 1'b1;
      step <= '0;
      done <= 1'b0;
      k    <= '0;
    end else begin
      done <= busy && (step == STEP_W'(BCH_T - 1));
      if (busy) begin
        step <= step + 1'b1;
        if (step == STEP_W'(BCH_T - 1)) busy <= 1'b0;
        k <= swap ? -k : k + K_W'(2);
      end
    end
  end

  // cells
  always_ff @(posedge clk) begin
    if (load) begin
      gamma <= gf_t'(1);
      for (int i = 0; i < SIBM_CELLS; i++) begin
        if (i < NUM_SYND) begin
          delta[i] <= syndrome[i];
          theta[i] <= syndrome[i];
        end else if (i == SIBM_CELLS - 1) begin
          delta[i] <= gf_t'(1);
          theta[i] <= gf_t'(1);
        end else begin
          delta[i] <= '0;
          theta[i] <= '0;
        end
      end
    end else if (busy) begin
      delta <= delta_next;
      if (swap) begin
        gamma <= delta[0];
        theta <= theta_next;
      end
    end
  end

  // locator and its degree
  always_comb begin
    for (int i = 0; i <= BCH_T; i++) locator[i] = delta[BCH_T+i];
    degree = '0;
    for (int i = 1; i <= BCH_T; i++) begin
      if (locator[i] != '0) degree = DEGREE_W'(i);
    end
    overflow = 1'b0;
    for (int i = 2 * BCH_T + 1; i < SIBM_CELLS; i++) begin
      if (delta[i] != '0) overflow = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // assertions
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) load |-> !busy);

  a_k_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(k) <= K_LIMIT && int'(k) >= -K_LIMIT);
`endif

endmodule
