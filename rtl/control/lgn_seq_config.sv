module lgn_seq_config
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type rx_cfg_t = lgn_pkg::rx_cfg_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t,
    parameter int unsigned LEN_W = 12
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  rx_cfg_t                  cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     acquiring,
    input  logic                     parity,
    output logic                     cfg_error,
    output logic       [LOG2N_W-1:0] active_log2n,
    output frame_ctx_t               next_ctx,
    output logic       [  LEN_W-1:0] take_n,
    output logic       [  LEN_W-1:0] take_g,
    output logic       [  LEN_W-1:0] take_backoff,
    output logic       [  LEN_W-1:0] search_period
);

  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned MIN_LOG2N = (CFG.n_max < 256) ? 5 : 8;

  guard_e             active_guard;
  logic               cfg_valid;
  logic   [LEN_W-1:0] cfg_n;

  assign cfg_valid = (cfg.guard != GUARD_RSVD) && (cfg.log2n >= LOG2N_W'(MIN_LOG2N)) &&
      (cfg.log2n <= LOG2N_W'(LOG2_NMAX));

  assign cfg_n = LEN_W'(1) << cfg.log2n;

  // a valid write while idle applies at once, so a changed link is found again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_log2n  <= LOG2N_W'(MIN_LOG2N);
      active_guard  <= GUARD_1_16;
      search_period <= LEN_W'((1 << MIN_LOG2N) + (1 << (MIN_LOG2N - 4)));
      cfg_error     <= 1'b0;
    end else if (!acquiring) begin
      cfg_error <= !cfg_valid;
      if (cfg_valid) begin
        active_log2n  <= cfg.log2n;
        active_guard  <= cfg.guard;
        search_period <= cfg_n + (cfg_n >> (2 + cfg.guard));
      end
    end
  end

  // context and lengths of the next candidate
  always_comb begin
    next_ctx        = '0;
    next_ctx.log2n  = active_log2n;
    next_ctx.guard  = active_guard;
    next_ctx.parity = parity ? 1'b0 : 1'b1;
  end

  assign take_n = LEN_W'(1) << active_log2n;
  assign take_g = take_n >> (2 + active_guard);
  assign take_backoff = take_n >> (5 + active_guard);

`ifndef SYNTHESIS
  a_size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active_log2n >= LOG2N_W'(MIN_LOG2N)) && (active_log2n <= LOG2N_W'(LOG2_NMAX)));

  a_search_period :
  assert property (@(posedge clk) disable iff (!rst_n) search_period == take_n + take_g);

  a_guard_valid :
  assert property (@(posedge clk) disable iff (!rst_n) active_guard != GUARD_RSVD);

  a_held_while_acquiring :
  assert property (@(posedge clk) disable iff (!rst_n) acquiring |=> $stable(
      active_log2n
  ) && $stable(
      active_guard
  ) && $stable(
      cfg_error
  ));
`endif

endmodule
