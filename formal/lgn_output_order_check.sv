module lgn_output_order_check
  import lgn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [    LOG2N_W-1:0] frame_log2n,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [OUT_TUSER_W-1:0] m_axis_tuser,
    input logic                   m_axis_tlast
);

  localparam int unsigned PilotSpacing = 12;

  logic take;
  logic closing;
  logic [SYM_W-1:0] sym;
  logic [CARRIER_W-1:0] carrier;
  logic [CARRIER_W-1:0] last_carrier;
  logic in_frame;
  logic [SYM_W-1:0] expected_sym;
  logic [CARRIER_W-1:0] expected_carrier;

  assign take = m_axis_tvalid && m_axis_tready;
  assign closing = m_axis_tuser[TUSER_END_LSB+:2] != END_NORMAL;
  assign sym = m_axis_tuser[TUSER_SYM_LSB+:SYM_W];
  assign carrier = m_axis_tuser[TUSER_CARRIER_LSB+:CARRIER_W];
  assign last_carrier = CARRIER_W'(((3 << frame_log2n) >> 2) - 1);

  // next data carrier after the beat taken now
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      expected_sym <= SYM_W'(1);
      expected_carrier <= CARRIER_W'(1);
    end else if (take) begin
      in_frame <= !m_axis_tlast;
      expected_sym <= sym;
      expected_carrier <= carrier + CARRIER_W'(1);
      if ((int'(carrier) + 1) % PilotSpacing == 3 * (int'(sym) % 4)) begin
        expected_carrier <= carrier + CARRIER_W'(2);
      end
      if (carrier >= last_carrier) begin
        expected_sym <= sym + 1'b1;
        expected_carrier <= CARRIER_W'(1);
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_order_start :
  assert property (@(posedge clk) disable iff (!rst_n) take && !in_frame |->
      m_axis_tuser[TUSER_FSTART_BIT] && !closing && sym == SYM_W'(1) && carrier == CARRIER_W'(1));

  a_order_next :
  assert property (@(posedge clk) disable iff (!rst_n) take && in_frame |->
      !m_axis_tuser[TUSER_FSTART_BIT] && sym == expected_sym && carrier == expected_carrier);

  a_order_last :
  assert property (@(posedge clk) disable iff (!rst_n) take && m_axis_tlast && !closing |->
      carrier == last_carrier);

  a_order_closing :
  assert property (@(posedge clk) disable iff (!rst_n) take && closing |->
      m_axis_tlast && m_axis_tuser[TUSER_ERASE_BIT]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
