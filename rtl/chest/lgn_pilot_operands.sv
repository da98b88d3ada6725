module lgn_pilot_operands
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                             load_column,
    input logic                             load_ref,
    input logic [2*CFG.num_ant*ENTRY_W-1:0] column_data,
    input logic                             entry,
    input logic                             ref_entry,

    input logic                              sum_valid,
    input report_op_e                        sum_kind,
    input logic        [$clog2(MAX_ANT)-1:0] sum_ant,
    input report_sum_t                       sum_re,
    input report_sum_t                       sum_im,

    input logic  take_slope_phasor,
    input logic  take_cpe_phasor,
    input logic  turn_done,
    input cplx_t turn_phasor,

    input logic                             issue,
    input report_op_e                       op,
    input logic       [$clog2(MAX_ANT)-1:0] op_ant,
    input logic       [                1:0] seen,
    input logic                             step_column,

    output logic                                  op_valid,
    output report_op_e                            op_kind,
    output logic            [$clog2(MAX_ANT)-1:0] op_kind_ant,
    output report_operand_t                       op_a_re,
    output report_operand_t                       op_a_im,
    output report_operand_t                       op_b_re,
    output report_operand_t                       op_b_im
);

  localparam int unsigned NA = CFG.num_ant;

  typedef report_operand_t operand_t;
  typedef report_sum_t sum_t;

  // column values
  chan_t [MAX_ANT-1:0] fresh;
  chan_t [MAX_ANT-1:0] stale;
  chan_t [MAX_ANT-1:0] fresh_prev;
  chan_t [MAX_ANT-1:0] neighbour;
  chan_t [MAX_ANT-1:0] neighbour_prev;
  operand_t [MAX_ANT-1:0][1:0] turned_down;
  operand_t [MAX_ANT-1:0][2:0][1:0] turned_up;
  operand_t [MAX_ANT-1:0][1:0][1:0] turned_old;
  cplx_t slope_phasor;
  cplx_t cpe_phasor;

  always_ff @(posedge clk) begin
    if (load_column) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        if (a < NA) begin
          fresh[a] <= column_data[(32'(entry)*NA+a)*ENTRY_W+:ENTRY_W];
          stale[a] <= column_data[(32'(!entry)*NA+a)*ENTRY_W+:ENTRY_W];
        end else begin
          fresh[a] <= '0;
          stale[a] <= '0;
        end
        fresh_prev[a]    <= fresh[a];
        turned_up[a][2]  <= turned_up[a][1];
        turned_up[a][1]  <= turned_up[a][0];
        turned_old[a][1] <= turned_old[a][0];
      end
    end
    if (sum_valid) begin
      unique case (sum_kind)
        OP_DOWN: begin
          turned_down[sum_ant][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_down[sum_ant][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        OP_UP: begin
          turned_up[sum_ant][0][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_up[sum_ant][0][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        OP_OLD: begin
          turned_old[sum_ant][0][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_old[sum_ant][0][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        default: ;
      endcase
    end
    if (take_slope_phasor && turn_done) slope_phasor <= turn_phasor;
    if (take_cpe_phasor && turn_done) cpe_phasor <= turn_phasor;
    if (load_ref) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        neighbour[a] <= (a < NA) ? column_data[(32'(ref_entry)*NA+a)*ENTRY_W+:ENTRY_W] : '0;
        neighbour_prev[a] <= neighbour[a];
      end
    end
  end

  // operands of the complex product, one per clock
  operand_t residual_re;
  operand_t residual_im;
  operand_t drift_re;
  operand_t drift_im;
  operand_t guess_re;
  operand_t guess_im;
  logic step_term;

  always_comb begin
    // neighbours turned towards the middle pilot by the symbol's own slope
    residual_re = operand_t'(fresh_prev[op_ant].re) -
                  ((turned_up[op_ant][2][0] + turned_down[op_ant][0]) >>> 1);
    residual_im = operand_t'(fresh_prev[op_ant].im) -
                  ((turned_up[op_ant][2][1] + turned_down[op_ant][1]) >>> 1);
    // the same pilot against the older pilot of its carrier turned by the advance
    drift_re = operand_t'(fresh_prev[op_ant].re) - turned_old[op_ant][1][0];
    drift_im = operand_t'(fresh_prev[op_ant].im) - turned_old[op_ant][1][1];
    // previous symbol at the pilot before, three quarters from its column below
    guess_re = operand_t'(neighbour_prev[op_ant].re) +
               ((operand_t'(neighbour[op_ant].re) - operand_t'(neighbour_prev[op_ant].re)) >>> 2);
    guess_im = operand_t'(neighbour_prev[op_ant].im) +
               ((operand_t'(neighbour[op_ant].im) - operand_t'(neighbour_prev[op_ant].im)) >>> 2);
    step_term = seen != '0 && step_column;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (clear) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue && (op == OP_CPE || (op == OP_SLOPE && seen != '0) ||
                                        (op == OP_STEP && step_term) || op == OP_DOWN ||
                                        op == OP_UP || op == OP_OLD || seen == 2'd2);
    end
  end

  always_ff @(posedge clk) begin
    op_kind <= op;
    op_kind_ant <= op_ant;
    unique case (op)
      OP_CPE: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(stale[op_ant].re);
        op_b_im <= operand_t'(stale[op_ant].im);
      end
      OP_SLOPE: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(fresh_prev[op_ant].re);
        op_b_im <= operand_t'(fresh_prev[op_ant].im);
      end
      OP_STEP: begin
        op_a_re <= operand_t'(fresh_prev[op_ant].re);
        op_a_im <= operand_t'(fresh_prev[op_ant].im);
        op_b_re <= guess_re;
        op_b_im <= guess_im;
      end
      OP_DOWN: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(slope_phasor.re);
        op_b_im <= operand_t'(slope_phasor.im);
      end
      OP_UP: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(slope_phasor.re);
        op_b_im <= -operand_t'(slope_phasor.im);
      end
      OP_OLD: begin
        op_a_re <= operand_t'(stale[op_ant].re);
        op_a_im <= operand_t'(stale[op_ant].im);
        op_b_re <= operand_t'(cpe_phasor.re);
        op_b_im <= -operand_t'(cpe_phasor.im);
      end
      OP_NOISE: begin
        op_a_re <= residual_re;
        op_a_im <= residual_im;
        op_b_re <= residual_re;
        op_b_im <= residual_im;
      end
      OP_TIME: begin
        op_a_re <= drift_re;
        op_a_im <= drift_im;
        op_b_re <= drift_re;
        op_b_im <= drift_im;
      end
      default: begin
        op_a_re <= operand_t'(fresh_prev[op_ant].re);
        op_a_im <= operand_t'(fresh_prev[op_ant].im);
        op_b_re <= operand_t'(fresh_prev[op_ant].re);
        op_b_im <= operand_t'(fresh_prev[op_ant].im);
      end
    endcase
  end

`ifndef SYNTHESIS
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_column && load_ref));
  a_antenna_built :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> 32'(op_ant) < NA);
`endif

endmodule
