module lgn_reest_error
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned G_W = 21,
    localparam int unsigned NA = CFG.num_ant
) (
    input  logic                            clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            clear,
    input  logic                            in_valid,
    input  logic                            in_first,
    input  logic                            in_interior,
    input  logic                            in_last,
    input  chan_t [     NA-1:0]             in_h,
    input  logic  [     NA-1:0][ 2*G_W-1:0] in_g,
    input  logic  [     NA-1:0][NVAR_W-1:0] pass_noise_var,
    input  logic  [LOG2N_W-1:0]             pass_log2n,
    input  logic                            pass_phase_zero,
    output logic  [     NA-1:0][NVAR_W-1:0] next_noise_var,
    output logic                            next_valid
);

  localparam int unsigned DIFF_W = G_W + 1;
  localparam int unsigned SQUARE_W = 2 * CH_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned MEAN_IN_W = 24;
  localparam int unsigned SCALE_W = 17;
  localparam int unsigned PROD_W = MEAN_IN_W + SCALE_W;
  localparam logic signed [DIFF_W-1:0] E_MAX = DIFF_W'(32767);
  localparam logic signed [DIFF_W-1:0] E_MIN = -DIFF_W'(32768);
  localparam logic [NVAR_W-1:0] NVAR_MAX = '1;

  typedef logic signed [CH_W-1:0] error_t;

  // round(2^16 / interior pilot count)
  function automatic logic [SCALE_W-1:0] mean_scale(logic [LOG2N_W-1:0] log2n, logic phase_zero);
    case (log2n)
      4'd5:    return phase_zero ? SCALE_W'(65536) : SCALE_W'(32768);
      4'd6:    return phase_zero ? SCALE_W'(21845) : SCALE_W'(16384);
      4'd7:    return phase_zero ? SCALE_W'(9362) : SCALE_W'(8192);
      4'd8:    return phase_zero ? SCALE_W'(4369) : SCALE_W'(4096);
      4'd9:    return phase_zero ? SCALE_W'(2114) : SCALE_W'(2048);
      default: return phase_zero ? SCALE_W'(1040) : SCALE_W'(1024);
    endcase
  endfunction

  function automatic error_t clamp_error(logic signed [CH_W-1:0] h, logic signed [G_W-1:0] g);
    logic signed [DIFF_W-1:0] diff;
    diff = DIFF_W'(h) - DIFF_W'(g);
    if (diff > E_MAX) return CH_W'(E_MAX);
    if (diff < E_MIN) return CH_W'(E_MIN);
    return CH_W'(diff);
  endfunction

  // difference to the pilot's own value
  logic   [2:1] valid;
  logic   [2:1] first;
  logic   [2:1] interior;
  logic   [3:1] last_seen;
  error_t       e1_re     [NA];
  error_t       e1_im     [NA];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid     <= '0;
      last_seen <= '0;
    end else if (clear) begin
      valid     <= '0;
      last_seen <= '0;
    end else begin
      valid     <= {valid[1], in_valid};
      last_seen <= {last_seen[2:1], in_valid && in_last};
    end
  end

  always_ff @(posedge clk) begin
    first    <= {first[1], in_first};
    interior <= {interior[1], in_interior};
    for (int a = 0; a < NA; a++) begin
      e1_re[a] <= clamp_error(in_h[a].re, $signed(in_g[a][G_W-1:0]));
      e1_im[a] <= clamp_error(in_h[a].im, $signed(in_g[a][2*G_W-1:G_W]));
    end
  end

  // squared magnitude
  logic [SQUARE_W:0] e2_power[NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      e2_power[a] <= (SQUARE_W + 1)'(SQUARE_W'(e1_re[a] * e1_re[a]))
                     + (SQUARE_W + 1)'(SQUARE_W'(e1_im[a] * e1_im[a]));
    end
  end

  // sum over the interior pilots, restarted by the pass's first carrier
  logic [ACC_W-1:0] error_sum[NA];

  always_ff @(posedge clk) begin
    if (valid[2]) begin
      for (int a = 0; a < NA; a++) begin
        if (first[2]) error_sum[a] <= '0;
        else if (interior[2]) error_sum[a] <= error_sum[a] + ACC_W'(e2_power[a]);
      end
    end
  end

  // mean in the noise variance's unit
  logic [PROD_W-1:0] mean_product[NA];
  logic [NVAR_W-1:0] mean_error  [NA];
  logic [NVAR_W-1:0] next_var    [NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      logic [ACC_W-9:0] reduced;
      reduced = error_sum[a][ACC_W-1:8];
      mean_product[a] <= PROD_W'((reduced > (ACC_W - 8)'((1 << MEAN_IN_W) - 1)) ? MEAN_IN_W'((1 << MEAN_IN_W) - 1)
                                                                                : MEAN_IN_W'(reduced))
                         * PROD_W'(mean_scale(
          pass_log2n, pass_phase_zero
      ));
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      logic [PROD_W-17:0] mean;
      mean = mean_product[a][PROD_W-1:16];
      mean_error[a] <= (mean > (PROD_W - 16)'(NVAR_MAX)) ? NVAR_MAX : NVAR_W'(mean);
    end
  end

  // noise variance of the next pass, the error less one pilot's noise
  always_comb begin
    for (int a = 0; a < NA; a++) begin
      logic [NVAR_W+4:0] nine;
      logic [  NVAR_W:0] total;
      logic [NVAR_W-1:0] pilot_noise;
      nine        = ((NVAR_W + 5)'(pass_noise_var[a]) << 3) + (NVAR_W + 5)'(pass_noise_var[a]);
      pilot_noise = NVAR_W'(nine >> 4);
      total       = (NVAR_W + 1)'(pass_noise_var[a]);
      if (mean_error[a] > pilot_noise) total = total + (NVAR_W + 1)'(mean_error[a] - pilot_noise);
      next_var[a] = total[NVAR_W] ? NVAR_MAX : total[NVAR_W-1:0];
    end
  end

  // the last interior pilot can be three carriers before the last one, so the
  // variance is taken three clocks after the last write, when its sum has settled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_noise_var <= '0;
      next_valid     <= 1'b0;
    end else begin
      next_valid <= last_seen[3] && !clear;
      if (last_seen[3] && !clear) begin
        for (int a = 0; a < NA; a++) next_noise_var[a] <= next_var[a];
      end
    end
  end

`ifndef SYNTHESIS
  logic [3:0] since_interior;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_interior <= '1;
    else if (valid[2] && interior[2]) since_interior <= '0;
    else if (since_interior != '1) since_interior <= since_interior + 1'b1;
  end

  a_error_settled :
  assert property (@(posedge clk) disable iff (!rst_n) last_seen[3] && !clear |-> since_interior >= 4'd2);
`endif

endmodule
