module lgn_det_fifo #(
    parameter type item_t = logic,
    parameter int unsigned DEPTH = 4
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  push,
    input  item_t push_data,
    output logic  full,
    output logic  pop_valid,
    input  logic  pop_ready,
    output item_t pop_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  item_t entries[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W:0] count;
  logic do_push;
  logic do_pop;

  assign full      = (count == (PTR_W + 1)'(DEPTH));
  assign pop_valid = (count != '0);
  assign pop_data  = entries[read_ptr];
  assign do_push   = push && !full;
  assign do_pop    = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (do_push) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      if (do_pop) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      count <= count + (PTR_W + 1)'(do_push) - (PTR_W + 1)'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) entries[write_ptr] <= push_data;
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (PTR_W + 1)'(DEPTH));
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pop_valid && !pop_ready && !clear |=> pop_valid && $stable(
      pop_data
  ));
`endif

endmodule
