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

  select_e    select;
  select_e    held_select;
  logic       held;
  logic       a_pending;
  logic       b_pending;
  burst_req_t a_stored;
  burst_req_t b_stored;
  logic       a_take;
  logic       b_take;

  // one request per source is registered, so no input port reaches an output port in one clock
  assign a_ready = !a_pending;
  assign b_ready = !b_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending <= 1'b0;
      b_pending <= 1'b0;
    end else if (clear) begin
      a_pending <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      a_pending <= a_pending ? !a_take : a_valid;
      b_pending <= b_pending ? !b_take : b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_ready) a_stored <= a_req;
    if (b_valid && b_ready) b_stored <= b_req;
  end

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
    end else if (a_pending) begin
      select = SEL_A;
    end else begin
      select = b_pending ? SEL_B : SEL_A;
    end
  end

  assign out_valid = (select == SEL_A) ? a_pending : b_pending;
  assign out_req   = (select == SEL_A) ? a_stored : b_stored;
  assign a_take    = out_valid && out_ready && (select == SEL_A);
  assign b_take    = out_valid && out_ready && (select == SEL_B);

`ifndef SYNTHESIS
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) a_valid && !a_ready |=> a_valid && $stable(
      a_req
  ));
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) b_valid && !b_ready |=> b_valid && $stable(
      b_req
  ));
  // a clear drops the registered requests in the clock after it
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready && !clear |=> out_valid && $stable(out_req));
  out_registered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (a_pending || b_pending));
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_take && b_take));
  a_first :
  assert property (@(posedge clk) disable iff (!rst_n) a_pending && !held |-> !b_take);
`endif

endmodule
