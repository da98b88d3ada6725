module lgn_frame_order_check
  import lgn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          pass_valid,
    input logic                          pass_ready,
    input pass_req_t                     pass,
    input logic                          len_valid,
    input logic                          len_parity,
    input logic        [      SYM_W-1:0] len,
    input logic                          cut_valid,
    input logic                          cut_parity,
    input end_status_e                   cut_status,
    input logic                          flushing,
    input logic        [    LOG2N_W-1:0] frame_log2n,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic        [OUT_TUSER_W-1:0] m_axis_tuser,
    input logic                          m_axis_tlast
);

  localparam int unsigned PilotSpacing = 12;

  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [SYM_W-1:0] len;
    logic parity;
    logic erase;
    logic bad;
    logic frame_end;
  } symbol_t;

  // data symbols handed to the pass pipeline for their final pass, in order
  symbol_t                                handed           [$];
  symbol_t                                current;
  logic                                   current_valid;
  logic                                   handed_empty;
  logic        [          1:0][SYM_W-1:0] frame_len;
  logic        [          1:0]            cut_known;
  end_status_e [          1:0]            cut_end;

  logic                                   take;
  logic                                   closing;
  end_status_e                            status;
  logic        [    SYM_W-1:0]            sym;
  logic        [CARRIER_W-1:0]            carrier;
  logic                                   erasure;
  logic        [CARRIER_W-1:0]            last_carrier;
  logic                                   open;
  logic                                   open_parity;
  logic                                   symbol_erase;
  logic        [    SYM_W-1:0]            expected_sym;
  logic        [CARRIER_W-1:0]            expected_carrier;

  assign take = m_axis_tvalid && m_axis_tready;
  assign status = end_status_e'(m_axis_tuser[TUSER_END_LSB+:2]);
  assign closing = status != END_NORMAL;
  assign sym = m_axis_tuser[TUSER_SYM_LSB+:SYM_W];
  assign carrier = m_axis_tuser[TUSER_CARRIER_LSB+:CARRIER_W];
  assign erasure = m_axis_tuser[TUSER_ERASE_BIT];
  assign last_carrier = CARRIER_W'(((3 << frame_log2n) >> 2) - 1);

  always_comb begin
    current_valid = handed.size() != 0;
    handed_empty = !current_valid;
    current = current_valid ? handed[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed.delete();
      frame_len <= '0;
      cut_known <= '0;
      cut_end   <= '{default: END_NORMAL};
    end else if (clear) begin
      handed.delete();
    end else begin
      if (take && !closing && current_valid && carrier == last_carrier) begin
        void'(handed.pop_front());
      end
      if (pass_valid && pass_ready && pass.final_pass && pass.kind == SYM_DATA) begin
        handed.push_back('{sym: pass.desc.sym, len: frame_len[pass.desc.ctx.parity],
                         parity: pass.desc.ctx.parity, erase: pass.erase, bad: pass.desc.bad,
                         frame_end: pass.frame_end});
      end
      if (len_valid) begin
        frame_len[len_parity] <= len;
        cut_known[len_parity] <= 1'b0;
      end
      if (cut_valid && !cut_known[cut_parity]) begin
        cut_known[cut_parity] <= 1'b1;
        cut_end[cut_parity]   <= cut_status;
      end
    end
  end

  // position of the next beat, and the frame and erasure of the one before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open             <= 1'b0;
      open_parity      <= 1'b0;
      symbol_erase     <= 1'b0;
      expected_sym     <= SYM_W'(1);
      expected_carrier <= CARRIER_W'(1);
    end else if (take) begin
      open             <= !m_axis_tlast;
      symbol_erase     <= erasure;
      expected_sym     <= sym;
      expected_carrier <= carrier + CARRIER_W'(1);
      if ((int'(carrier) + 1) % PilotSpacing == 3 * (int'(sym) % 4)) begin
        expected_carrier <= carrier + CARRIER_W'(2);
      end
      if (carrier >= last_carrier) begin
        expected_sym     <= sym + 1'b1;
        expected_carrier <= CARRIER_W'(1);
      end
      if (!open) open_parity <= current.parity;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n) take && !open |->
      m_axis_tuser[TUSER_FSTART_BIT] && !closing && sym == SYM_W'(1) && carrier == CARRIER_W'(1));

  a_frame_next :
  assert property (@(posedge clk) disable iff (!rst_n) take && open |->
      !m_axis_tuser[TUSER_FSTART_BIT] && sym == expected_sym && carrier == expected_carrier);

  a_frame_handed :
  assert property (@(posedge clk) disable iff (!rst_n) take && !closing |->
      current_valid && sym == current.sym && erasure == current.erase &&
      (!open || current.parity == open_parity));

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) take && !closing |->
      sym <= current.len && m_axis_tlast == (current.frame_end && carrier == last_carrier) &&
      (!m_axis_tlast || sym == current.len));

  a_frame_erased_mark :
  assert property (@(posedge clk) disable iff (!rst_n) take && !closing && current.bad |-> erasure);

  a_frame_erased_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !closing && open && carrier != CARRIER_W'(1) |-> erasure == symbol_erase);

  a_frame_closing :
  assert property (@(posedge clk) disable iff (!rst_n) take && closing |->
      m_axis_tlast && erasure && open);

  a_frame_closing_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && closing && status != END_CUT_FLUSH |->
      carrier == CARRIER_W'(1) && cut_known[open_parity] && cut_end[open_parity] == status);

  a_frame_closing_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && status == END_CUT_FLUSH |-> flushing);

  a_frame_closed_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !open && handed_empty);
  /* verilator lint_on SYNCASYNCNET */

endmodule
