module lgn_seq_agc
  import lgn_pkg::*;
#(
    parameter int unsigned PERIOD_W = 12
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                pair_valid,
    input  logic [  SIDX_W-1:0] pair_sidx,
    input  logic [  SIDX_W-1:0] last_sidx,
    input  logic                det_live,
    input  logic                searching,
    input  logic                take,
    input  logic                acquire_steps,
    input  logic                hdr_wait,
    input  logic                len_valid,
    input  logic [  SIDX_W-1:0] sig_end,
    input  logic [PERIOD_W-1:0] period,
    input  logic [   SYM_W-1:0] num_data,
    output logic                agc_freeze,
    output logic                agc_step_enable
);

  logic [SIDX_W-1:0] step_point;
  logic [ SYM_W-1:0] step_sym;

  // frozen from detection to the end of the signaling symbol
  assign agc_freeze = det_live || acquire_steps || (hdr_wait && !after_or_at(last_sidx, sig_end));

  // gain steps in data symbols only at the start of a guard interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_point <= '0;
      step_sym   <= '0;
    end else if (clear || take) begin
      step_sym <= '0;
    end else if (len_valid) begin
      step_point <= sig_end;
      step_sym   <= SYM_W'(1);
    end else if (pair_valid && step_sym != '0 && after_or_at(pair_sidx, step_point)) begin
      step_point <= step_point + SIDX_W'(period);
      step_sym   <= (step_sym == num_data) ? '0 : step_sym + 1'b1;
    end
  end

  always_comb begin
    agc_step_enable = 1'b0;
    if (!agc_freeze) begin
      if (searching) begin
        agc_step_enable = 1'b1;
      end else if (step_sym != '0 && pair_valid && pair_sidx == step_point) begin
        agc_step_enable = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_step_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) agc_freeze |-> !agc_step_enable);

  a_step_at_guard :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      agc_step_enable && !searching |-> step_sym != '0);
`endif

endmodule
