module lgn_input_pair
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pair_t = lgn_pkg::pair_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    rst_early_n,
    input  logic                                    clear,
    input  logic                                    clear_next,
    input  logic  [CFG.num_ant-1:0]                 s_axis_tvalid,
    output logic  [CFG.num_ant-1:0]                 s_axis_tready,
    input  logic  [CFG.num_ant-1:0][IN_TDATA_W-1:0] s_axis_tdata,
    output logic                                    pair_valid,
    output pair_t                                   pair,
    output logic  [     SIDX_W-1:0]                 pair_sidx,
    output logic                                    skew_error
);

  localparam int unsigned NumAnt = CFG.num_ant;
  localparam int unsigned InW = CFG.in_w;
  localparam int unsigned Depth = 9;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PairSpacing = 8;
  localparam int unsigned SpacingW = $clog2(PairSpacing);

  typedef struct packed {
    logic signed [InW-1:0] im;
    logic signed [InW-1:0] re;
  } raw_t;

  // per-antenna skew fifo, one deeper than the skew limit for the sample that arrives with
  // the partner of the oldest one
  raw_t [  NumAnt-1:0][ Depth-1:0] fifo;
  logic [  NumAnt-1:0][  PtrW-1:0] wr_ptr;
  logic [  NumAnt-1:0][  PtrW-1:0] rd_ptr;
  logic [  NumAnt-1:0][CountW-1:0] count;

  // sample index of the next accepted sample per antenna, and of the next pair
  logic [  NumAnt-1:0][SIDX_W-1:0] in_sidx;
  logic [  SIDX_W-1:0]             next_sidx;

  logic [  NumAnt-1:0]             accept;
  logic [  NumAnt-1:0]             behind;
  logic [  NumAnt-1:0]             push;
  logic [  NumAnt-1:0]             overflow;
  logic [  NumAnt-1:0]             not_empty;
  logic                            pop;
  logic [SpacingW-1:0]             spacing;
  logic [  SIDX_W-1:0]             lead_sidx;
  logic [  SIDX_W-1:0]             overflow_sidx;

  raw_t [  NumAnt-1:0]             in_raw;

  // Ready is loaded one clock ahead from the reset stage before rst_n and from the clear of the
  // next clock, so it is low in exactly the clocks of reset and clear.
  logic                            ready;

  always_ff @(posedge clk or negedge rst_early_n) begin
    if (!rst_early_n) begin
      ready <= 1'b0;
    end else begin
      ready <= !clear_next;
    end
  end

  assign s_axis_tready = {NumAnt{ready}};

  // lane unpacking
  for (genvar a = 0; a < NumAnt; a++) begin : g_lane
    assign in_raw[a].re = s_axis_tdata[a][InW-1:0];
    assign in_raw[a].im = s_axis_tdata[a][IN_LANE_W+InW-1:IN_LANE_W];
  end

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // accept, discard and overflow
  always_comb begin
    pop = (spacing == '0);
    for (int a = 0; a < NumAnt; a++) begin
      not_empty[a] = (count[a] != '0);
      pop = pop && not_empty[a];
    end
    overflow_sidx = '0;
    for (int a = 0; a < NumAnt; a++) begin
      accept[a] = s_axis_tvalid[a] && ready;
      behind[a] = $signed(in_sidx[a] - next_sidx) < 0;
      overflow[a] = accept[a] && !behind[a] && (count[a] == CountW'(Depth)) && !pop;
      push[a] = accept[a] && !behind[a];
      if (overflow[a]) begin
        overflow_sidx = in_sidx[a];
      end
    end
  end

  // index of the stream that is ahead, where pairing resumes after a clear
  always_comb begin
    lead_sidx = in_sidx[0];
    for (int a = 1; a < NumAnt; a++) begin
      if ($signed(in_sidx[a] - lead_sidx) > 0) begin
        lead_sidx = in_sidx[a];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sidx <= '0;
    end else begin
      for (int a = 0; a < NumAnt; a++) begin
        if (accept[a]) begin
          in_sidx[a] <= in_sidx[a] + 1'b1;
        end
      end
    end
  end

  // An overflow empties both fifos and restarts pairing after the lost sample, so the
  // stream that is behind drops its samples until the indices meet again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      next_sidx <= '0;
    end else if (clear) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      next_sidx <= lead_sidx;
    end else if (|overflow) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      next_sidx <= overflow_sidx + 1'b1;
    end else begin
      for (int a = 0; a < NumAnt; a++) begin
        if (push[a]) begin
          wr_ptr[a] <= next_ptr(wr_ptr[a]);
        end
        if (pop) begin
          rd_ptr[a] <= next_ptr(rd_ptr[a]);
        end
        count[a] <= count[a] + CountW'(push[a]) - CountW'(pop);
      end
      if (pop) begin
        next_sidx <= next_sidx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAnt; a++) begin
      if (push[a]) begin
        fifo[a][wr_ptr[a]] <= in_raw[a];
      end
    end
  end

  // Pairs leave at least eight clocks apart, as the units behind expect, so a source
  // that jitters within its sample slot waits in the skew queues.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing <= '0;
    end else if (clear) begin
      spacing <= '0;
    end else if (pop && !(|overflow)) begin
      spacing <= SpacingW'(PairSpacing - 1);
    end else if (spacing != '0) begin
      spacing <= spacing - 1'b1;
    end
  end

  // The pointers never pass Depth - 1, and the read is held in range so that no netlist
  // depends on a value the queue does not have.
  logic [NumAnt-1:0][PtrW-1:0] head_ptr;
  raw_t [NumAnt-1:0]           head;

  always_comb begin
    for (int a = 0; a < NumAnt; a++) begin
      head_ptr[a] = (rd_ptr[a] < PtrW'(Depth)) ? rd_ptr[a] : '0;
      head[a] = fifo[a][head_ptr[a]];
    end
  end

  // pair register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pair_sidx  <= '0;
      pair       <= '0;
      skew_error <= 1'b0;
    end else begin
      pair_valid <= pop && !clear && !(|overflow);
      skew_error <= |overflow && !clear;
      if (pop) begin
        pair_sidx <= next_sidx;
        pair      <= '0;
        for (int a = 0; a < NumAnt; a++) begin
          pair.sample[a].re <= DATA_W'(head[a].re);
          pair.sample[a].im <= DATA_W'(head[a].im);
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar a = 0; a < NumAnt; a++) begin : g_assert
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count[a] <= CountW'(Depth));
    ready_outside_reset_and_clear :
    assert property (@(posedge clk) s_axis_tready[a] == (rst_n && !clear));
  end
  pair_is_pulse_or_stream :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |=> !pair_valid || $past(pop));
  index_advances :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pair_valid && $past(
      pair_valid
  ) && !$past(
      clear, 2
  ) |-> pair_sidx == $past(
      pair_sidx
  ) + 1'b1);
  skew_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) skew_error |=> !skew_error || $past(
      |overflow
  ));
`endif

endmodule
