module lgn_burst_arbiter
  import lgn_pkg::*;
#(
    parameter type burst_req_t = lgn_pkg::burst_req_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       clear,
    input  logic       a_valid,
    output logic       a_ready,
    input  burst_req_t a_req,
    input  logic       b_valid,
    output logic       b_ready,
    input  burst_req_t b_req,
    output logic       out_valid,
    input  logic       out_ready,
    output burst_req_t out_req
);

  typedef enum logic {
    SEL_A = 1'b0,
    SEL_B = 1'b1
  } select_e;

  select_e select;
  select_e held_select;
  logic    held;

  // a request presented and not yet taken keeps the grant, so a late a never replaces a waiting b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= 1'b0;
      held_select <= SEL_A;
    end else if (clear) begin
      held        <= 1'b0;
      held_select <= SEL_A;
    end else begin
      held        <= out_valid && !out_ready;
      held_select <= select;
    end
  end

  always_comb begin
    if (held) begin
      select = held_select;
    end else if (a_valid) begin
      select = SEL_A;
    end else begin
      select = b_valid ? SEL_B : SEL_A;
    end
  end

  assign out_valid = (select == SEL_A) ? a_valid : b_valid;
  assign out_req   = (select == SEL_A) ? a_req : b_req;
  assign a_ready   = out_ready && (select == SEL_A);
  assign b_ready   = out_ready && (select == SEL_B);

`ifndef SYNTHESIS
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) a_valid && !a_ready |=> a_valid && $stable(
      a_req
  ));
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) b_valid && !b_ready |=> b_valid && $stable(
      b_req
  ));
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ));
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_ready && b_ready));
  a_first :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && !held |-> !b_ready);
`endif

endmodule
