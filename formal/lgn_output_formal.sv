module lgn_output_formal
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2N   = 5,
    parameter int unsigned MAX_LEN = 3
) (
    input logic clk,
    input logic rst_n,
    input logic offer,
    input logic begin_frame,
    input logic [1:0] length_choice,
    input const_e constellation_choice,
    input logic cut,
    input logic idle_close,
    input logic overrun,
    input logic m_axis_tready,
    input logic [7:0] tracked_choice
);

  localparam lgn_cfg_t Cfg = '{num_ant: 1, n_max: 1 << LOG2N, in_w: 12};
  localparam logic [CARRIER_W-1:0] LastCarrier = CARRIER_W'((3 << (LOG2N - 2)) - 1);
  localparam int unsigned PilotSpacing = 12;
  // A short FIFO whose depth is not a power of two, as the product's 48, keeps the proof small.
  localparam int unsigned FifoDepth = 12;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned WrapW = FifoPtrW + 3;

  // Index wrap by repeated subtraction, which the solver takes far faster than a remainder.
  function automatic logic [FifoPtrW-1:0] fifo_index(logic [WrapW-1:0] position);
    logic [WrapW-1:0] wrapped = position;
    for (int turn = 0; turn < 3; turn++) begin
      if (wrapped >= WrapW'(FifoDepth)) wrapped = wrapped - WrapW'(FifoDepth);
    end
    return FifoPtrW'(wrapped);
  endfunction

  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [CARRIER_W-1:0] carrier;
    logic [3:0] carrier_mod;
  } position_t;

  localparam position_t FirstPosition = '{
      sym: SYM_W'(1),
      carrier: CARRIER_W'(1),
      carrier_mod: 4'd1
  };

  // next data carrier in transmission order
  function automatic position_t next_position(position_t at);
    position_t next;
    next = at;
    next.carrier = at.carrier + 1'b1;
    next.carrier_mod = (at.carrier_mod == 4'(PilotSpacing - 1)) ? 4'd0 : at.carrier_mod + 1'b1;
    if (next.carrier_mod == 4'(3 * at.sym[1:0])) begin
      next.carrier = next.carrier + 1'b1;
      next.carrier_mod = (next.carrier_mod == 4'(PilotSpacing - 1)) ? 4'd0 : next.carrier_mod + 1'b1;
    end
    if (next.carrier > LastCarrier) begin
      next = FirstPosition;
      next.sym = at.sym + 1'b1;
    end
    return next;
  endfunction

  logic clear_next;
  logic in_valid;
  logic in_ready;
  llr_beat_t in;
  logic close_req;
  end_status_e close_status;
  logic close_done;
  logic frame_open;
  logic frame_sent;
  logic m_axis_tvalid;
  logic [OUT_TDATA_W-1:0] m_axis_tdata;
  logic [OUT_TUSER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;

  assign clear_next = 1'b0;

  lgn_output #(
      .CFG       (Cfg),
      .FIFO_DEPTH(FifoDepth)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_next   (clear_next),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in           (in),
      .frame_log2n  (LOG2N_W'(LOG2N)),
      .close_req    (close_req),
      .close_status (close_status),
      .close_done   (close_done),
      .frame_open   (frame_open),
      .frame_sent   (frame_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // one reset at the start
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // beat source in the specified order
  typedef enum logic [1:0] {
    SRC_IDLE,
    SRC_SEND,
    SRC_CLOSE
  } source_e;

  source_e source_state;
  position_t source_at;
  logic [1:0] source_length;
  const_e source_constellation;
  logic source_first;
  logic source_held;
  logic source_last;
  logic source_cut;
  position_t cut_at;
  logic cut_open;
  end_status_e cut_status;

  assign source_last = source_at.sym == SYM_W'(source_length) && source_at.carrier == LastCarrier;
  assign in_valid = source_state == SRC_SEND && (offer || source_held);
  assign source_cut = source_state == SRC_SEND && !source_held && cut;
  assign close_req = source_cut || (source_state == SRC_IDLE && idle_close);
  assign close_status = overrun ? END_CUT_OVERRUN : END_CUT_FLUSH;

  always_comb begin
    in = '0;
    in.sym = source_at.sym;
    in.carrier = source_at.carrier;
    in.constellation = source_constellation;
    in.frame_start = source_first;
    in.last = source_last;
    in.end_status = END_NORMAL;
  end

  always_comb begin
    assume (length_choice != 2'd0 && 32'(length_choice) <= MAX_LEN);
    assume (constellation_choice != CONST_BPSK);
    if (source_cut) assume (!offer);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_state <= SRC_IDLE;
      source_at <= FirstPosition;
      source_length <= 2'd1;
      source_constellation <= CONST_QPSK;
      source_first <= 1'b0;
      source_held <= 1'b0;
      cut_at <= FirstPosition;
      cut_open <= 1'b0;
      cut_status <= END_CUT_FLUSH;
    end else begin
      source_held <= in_valid && !in_ready;
      case (source_state)
        SRC_IDLE: begin
          if (close_req) begin
            source_state <= SRC_CLOSE;
            cut_open <= 1'b0;
          end else if (begin_frame) begin
            source_state <= SRC_SEND;
            source_at <= FirstPosition;
            source_length <= length_choice;
            source_constellation <= constellation_choice;
            source_first <= 1'b1;
          end
        end
        SRC_SEND: begin
          if (source_cut) begin
            source_state <= SRC_CLOSE;
            cut_at <= source_at;
            cut_open <= !source_first;
            cut_status <= close_status;
          end else if (in_valid && in_ready) begin
            source_first <= 1'b0;
            source_at <= next_position(source_at);
            if (source_last) source_state <= SRC_IDLE;
          end
        end
        default: begin
          if (close_done) source_state <= SRC_IDLE;
        end
      endcase
    end
  end

  // one tracked beat, chosen freely, stands for every beat
  localparam int unsigned CountW = 8;

  logic [CountW-1:0] tracked;
  logic [CountW-1:0] in_count;
  logic [CountW-1:0] out_count;
  logic [CountW-1:0] cut_count;
  logic recorded;
  logic [OUT_TUSER_W-1:0] recorded_tuser;
  logic recorded_tlast;
  logic out_take;
  logic out_closing;
  logic out_in_frame;
  logic closing_seen;

  assign out_take = m_axis_tvalid && m_axis_tready;
  assign out_closing = end_status_e'(m_axis_tuser[TUSER_END_LSB+:2]) != END_NORMAL;

  // taken during reset and held, so it is one free constant
  always_ff @(posedge clk) if (!rst_n) tracked <= tracked_choice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
      out_count <= '0;
      cut_count <= '0;
      recorded <= 1'b0;
      recorded_tuser <= '0;
      recorded_tlast <= 1'b0;
      out_in_frame <= 1'b0;
      closing_seen <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_count <= in_count + 1'b1;
        if (in_count == tracked) begin
          recorded <= 1'b1;
          recorded_tuser <= '0;
          recorded_tuser[TUSER_SYM_LSB+:SYM_W] <= in.sym;
          recorded_tuser[TUSER_CARRIER_LSB+:CARRIER_W] <= in.carrier;
          recorded_tuser[TUSER_CONST_LSB+:2] <= in.constellation;
          recorded_tuser[TUSER_FSTART_BIT] <= in.frame_start;
          recorded_tlast <= in.last;
        end
      end
      if (source_cut) cut_count <= in_count;
      if (out_take) begin
        out_in_frame <= !m_axis_tlast;
        if (!out_closing) out_count <= out_count + 1'b1;
        closing_seen <= out_closing;
      end
      if (close_req) closing_seen <= 1'b0;
    end
  end

  // the checks
  always_comb begin
    if (rst_n && out_take && !out_closing) begin
      a_beat_exists : assert (out_count != in_count);
      a_beat_in_place :
      assert (out_count != tracked ||
          (recorded && m_axis_tuser == recorded_tuser && m_axis_tlast == recorded_tlast));
    end
  end

  // inductive strengthening, the tracked beat inside the unit
  logic out_data;
  logic [CountW-1:0] pending_beats;
  logic [CountW-1:0] tracked_ahead;
  logic [FifoPtrW-1:0] tracked_slot;

  assign out_data = u_output.out_valid && !out_closing;
  assign pending_beats = in_count - out_count;
  assign tracked_ahead = tracked - out_count;
  assign tracked_slot = fifo_index(
      WrapW'(u_output.rd_ptr) + WrapW'(tracked_ahead) + WrapW'(FifoDepth) - WrapW'(out_data)
  );

  always_comb begin
    if (rst_n) begin
      // the unit's clear follows clear_next, which is held low
      a_no_clear : assert (!u_output.clear);
      a_counts : assert (pending_beats == CountW'(u_output.count) + CountW'(out_data));
      a_pointers :
      assert (32'(u_output.wr_ptr) == 32'(fifo_index(
          WrapW'(u_output.rd_ptr) + WrapW'(u_output.count)
      )));
      a_fill : assert (32'(u_output.count) <= FifoDepth);
      a_read_pointer : assert (32'(u_output.rd_ptr) < FifoDepth);
      a_closing_status :
      assert (3'(u_output.state) == 3'd0 || u_output.closing_status != END_NORMAL);
      if (tracked_ahead < pending_beats) begin
        a_tracked_recorded : assert (recorded);
        if (out_data && tracked_ahead == '0) begin
          a_tracked_out : assert (m_axis_tuser == recorded_tuser && m_axis_tlast == recorded_tlast);
        end else begin
          a_tracked_fifo :
          assert (u_output.fifo[tracked_slot].tuser == recorded_tuser &&
              u_output.fifo[tracked_slot].tlast == recorded_tlast);
        end
      end
    end
    for (int slot = 0; slot < FifoDepth; slot++) begin
      if (rst_n && 32'(slot) < 32'(u_output.count)) begin
        assert (u_output.fifo[fifo_index(WrapW'(u_output.rd_ptr)+WrapW'(slot))].tuser[
                TUSER_END_LSB+:2] == END_NORMAL);
      end
    end
  end

  // frame flags and the closing beat
`ifdef OUTPUT_CLOSE
  always_comb begin
    if (rst_n && out_take) begin
      a_start_flag : assert (out_in_frame != m_axis_tuser[TUSER_FSTART_BIT] || out_closing);
      a_closing_beat :
      assert (!out_closing || (m_axis_tlast && m_axis_tuser[TUSER_ERASE_BIT] &&
          out_in_frame && source_state == SRC_CLOSE && cut_open && out_count == cut_count &&
          end_status_e'(m_axis_tuser[TUSER_END_LSB+:2]) == cut_status &&
          m_axis_tuser[TUSER_SYM_LSB+:SYM_W] == cut_at.sym &&
          m_axis_tuser[TUSER_CARRIER_LSB+:CARRIER_W] == cut_at.carrier &&
          const_e'(m_axis_tuser[TUSER_CONST_LSB+:2]) == source_constellation));
    end
    if (rst_n && close_done && source_state == SRC_CLOSE) begin
      a_closed : assert (!out_in_frame && closing_seen == cut_open && out_count == in_count);
    end
  end

  // strengthening for the close, the unit's view of the frame against the source's
  function automatic logic valid_position(position_t at);
    return at.carrier >= CARRIER_W'(1) && at.carrier <= LastCarrier &&
        32'(at.carrier_mod) == 32'(at.carrier) % PilotSpacing &&
        at.carrier_mod != 4'(3 * at.sym[1:0]) && at.sym >= SYM_W'(1);
  endfunction

  position_t last_at;
  logic closing_held;
  logic chain_open;
  logic [CountW-1:0] chain_starts;
  logic expected_open;
  logic fresh_open;
  logic unit_empty;

  assign last_at = '{
          sym: u_output.last_sym,
          carrier: u_output.last_carrier,
          carrier_mod: 4'(32'(u_output.last_carrier) % PilotSpacing)
      };
  assign closing_held = 3'(u_output.state) == 3'd4;

  // after a cut the unit's open flag stays set, with the unit empty, until the next beat
  assign unit_empty = u_output.open_count == '0 && u_output.count == '0 && !u_output.out_valid &&
      3'(u_output.state) == 3'd0;

  always_comb begin
    case (source_state)
      SRC_SEND:  fresh_open = !source_first;
      SRC_CLOSE: fresh_open = cut_open;
      default:   fresh_open = 1'b0;
    endcase
  end

  always_comb begin
    case (source_state)
      SRC_SEND:  expected_open = !source_first;
      SRC_CLOSE: expected_open = cut_open && !closing_held && 3'(u_output.state) != 3'd0;
      default:   expected_open = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      a_state_legal : assert (3'(u_output.state) <= 3'd5);
      a_run_outside_close :
      assert (source_state == SRC_CLOSE || (3'(u_output.state) == 3'd0 && !close_done));
      a_done_in_run :
      assert (source_state != SRC_CLOSE || ((3'(u_output.state) == 3'd0) == close_done));
      a_open : assert (u_output.open_in == fresh_open || (u_output.open_in && unit_empty));
      a_source_valid :
      assert (source_state != SRC_SEND || (valid_position(
          source_at
      ) && source_at.sym <= SYM_W'(source_length) && source_length != 2'd0));
      if (fresh_open) begin
        a_last_valid :
        assert (valid_position(last_at) && u_output.last_constellation == source_constellation);
        a_last_send : assert (source_state != SRC_SEND || source_at == next_position(last_at));
        a_last_close : assert (source_state != SRC_CLOSE || cut_at == next_position(last_at));
      end
      if (3'(u_output.state) >= 3'd2) begin
        a_closing_empty : assert (u_output.count == '0);
        a_closing_next :
        assert (u_output.next_carrier == {1'b0, u_output.last_carrier} + 1'b1 &&
            32'(u_output.next_mod) == (32'(u_output.last_carrier) + 1) % PilotSpacing);
        a_closing_open : assert (u_output.open_in == (3'(u_output.state) != 3'd5));
        a_closing_held : assert (u_output.out_valid == closing_held);
      end
      if (closing_held) begin
        a_closing_beat_held :
        assert (u_output.out_beat.tuser == u_output.closing_beat.tuser && u_output.out_beat.tlast);
      end
      a_closing_only_held : assert (!(u_output.out_valid && out_closing) || closing_held);
      if (3'(u_output.state) != 3'd0 && cut_open) begin
        a_cut_status : assert (u_output.closing_status == cut_status);
      end
      a_cut_count : assert (source_state != SRC_CLOSE || !cut_open || cut_count == in_count);
      a_closing_seen :
      assert (source_state != SRC_CLOSE ||
          closing_seen == (3'(u_output.state) == 3'd0 && cut_open));
      a_chain_open : assert (chain_open == expected_open);
      a_chain_starts :
      assert (CountW'(u_output.open_count) == CountW'(out_in_frame) + chain_starts);
    end
  end

  // frame start and tlast along the beats in the unit, in order
  always_comb begin
    chain_open   = out_in_frame;
    chain_starts = '0;
    if (u_output.out_valid) begin
      if (rst_n) assert (u_output.out_beat.tuser[TUSER_FSTART_BIT] == !chain_open);
      chain_starts += CountW'(u_output.out_beat.tuser[TUSER_FSTART_BIT]);
      chain_open = !u_output.out_beat.tlast;
    end
    for (int slot = 0; slot < FifoDepth; slot++) begin
      if (32'(slot) < 32'(u_output.count)) begin
        if (rst_n) begin
          assert (u_output.fifo[fifo_index(WrapW'(u_output.rd_ptr)+WrapW'(slot))].tuser[
                  TUSER_FSTART_BIT] == !chain_open);
        end
        chain_starts += CountW'(u_output.fifo[fifo_index(
            WrapW'(u_output.rd_ptr)+WrapW'(slot)
        )].tuser[TUSER_FSTART_BIT]);
        chain_open = !u_output.fifo[FifoPtrW'((32'(u_output.rd_ptr)+slot)%FifoDepth)].tlast;
      end
    end
  end
`endif

endmodule
