module lgn_output
  import lgn_pkg::*;
#(
    // the output is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type llr_beat_t = lgn_pkg::llr_beat_t,
    // 48 beats of 81 bits stay in flops, below the size that goes onto SRAM macros
    parameter int unsigned FIFO_DEPTH = 48
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear_next,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  llr_beat_t                     in,
    input  logic        [    LOG2N_W-1:0] frame_log2n,
    input  logic                          close_req,
    input  end_status_e                   close_status,
    output logic                          close_done,
    output logic                          frame_open,
    output logic                          frame_sent,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic        [OUT_TDATA_W-1:0] m_axis_tdata,
    output logic        [OUT_TUSER_W-1:0] m_axis_tuser,
    output logic                          m_axis_tlast
);

  // The unit registers its own clear from the clear of the next clock, so that no path from a
  // port passes through it and the clear port drives one flop.
  logic clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b0;
    end else begin
      clear <= clear_next;
    end
  end

  localparam int unsigned Depth = FIFO_DEPTH;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned OpenW = $clog2(Depth + 2);
  localparam int unsigned PilotSpacing = 12;
  localparam int unsigned ModW = $clog2(PilotSpacing);

  typedef struct packed {
    logic [OUT_TDATA_W-1:0] tdata;
    logic [OUT_TUSER_W-1:0] tuser;
    logic                   tlast;
  } axis_beat_t;

  typedef enum logic [2:0] {
    ST_RUN,
    ST_DRAIN,
    ST_NEXT,
    ST_PICK,
    ST_SEND,
    ST_DONE
  } state_e;

  state_e state;

  // constellation to number of llr lanes in use
  function automatic int unsigned bits_per_carrier(const_e constellation);
    case (constellation)
      CONST_QPSK:  return 2;
      CONST_16QAM: return 4;
      CONST_64QAM: return 6;
      default:     return 1;
    endcase
  endfunction

  function automatic axis_beat_t format_beat(llr_beat_t beat);
    axis_beat_t formatted;
    formatted = '0;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      if (lane < bits_per_carrier(beat.constellation)) begin
        formatted.tdata[lane*LANE_W+:LANE_W] = {
          {(LANE_W - LLR_W) {beat.llr[lane][LLR_W-1]}}, beat.llr[lane]
        };
      end
    end
    formatted.tuser[TUSER_SYM_LSB+:SYM_W] = beat.sym;
    formatted.tuser[TUSER_CARRIER_LSB+:CARRIER_W] = beat.carrier;
    formatted.tuser[TUSER_CSI_LSB+:CSI_W] = beat.csi;
    formatted.tuser[TUSER_CONST_LSB+:$bits(const_e)] = beat.constellation;
    formatted.tuser[TUSER_FSTART_BIT] = beat.frame_start;
    formatted.tuser[TUSER_ERASE_BIT] = beat.erasure;
    formatted.tuser[TUSER_END_LSB+:$bits(end_status_e)] = beat.last ? beat.end_status : END_NORMAL;
    formatted.tlast = beat.last;
    return formatted;
  endfunction

  // constant-modulus reduction by conditional subtraction, no divider
  function automatic logic [ModW-1:0] mod_twelve(logic [CARRIER_W:0] value);
    logic [CARRIER_W:0] rest;
    rest = value;
    for (int shift = CARRIER_W - 3; shift >= 0; shift--) begin
      if (rest >= ((CARRIER_W + 1)'(PilotSpacing) << shift)) begin
        rest = rest - ((CARRIER_W + 1)'(PilotSpacing) << shift);
      end
    end
    return rest[ModW-1:0];
  endfunction

  // fifo
  axis_beat_t                  fifo               [Depth];
  logic        [     PtrW-1:0] wr_ptr;
  logic        [     PtrW-1:0] rd_ptr;
  logic        [   CountW-1:0] count;
  logic                        fifo_empty;
  logic                        fifo_full;
  logic                        push;
  logic                        pop;

  // output register
  axis_beat_t                  out_beat;
  logic                        out_valid;
  logic                        out_take;
  logic                        out_load;

  // input side view of the open frame
  logic                        open_in;
  logic        [    SYM_W-1:0] last_sym;
  logic        [CARRIER_W-1:0] last_carrier;
  const_e                      last_constellation;
  logic        [    OpenW-1:0] open_count;
  logic                        open_now;
  end_status_e                 closing_status;

  // closing beat
  logic        [  CARRIER_W:0] next_carrier;
  logic        [     ModW-1:0] next_mod;
  logic        [  CARRIER_W:0] edge_carrier;
  logic        [     ModW-1:0] pilot_offset;
  logic        [    SYM_W-1:0] closing_sym;
  logic        [CARRIER_W-1:0] closing_carrier;
  axis_beat_t                  closing_beat;
  llr_beat_t                   closing_llr;

  assign fifo_empty = (count == '0);
  assign fifo_full = (count == CountW'(Depth));
  assign in_ready = (state == ST_RUN) && !fifo_full && !clear;
  assign push = in_valid && in_ready;
  assign out_take = out_valid && m_axis_tready;
  assign out_load = (!out_valid || m_axis_tready) && !clear;
  assign pop = out_load && !fifo_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PtrW'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PtrW'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[wr_ptr] <= format_beat(in);
    end
  end

  // A presented beat is never withdrawn, also not by clear, because AXI4-Stream forbids
  // it. Only the hardware reset drops tvalid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= '0;
    end else if (out_load) begin
      if (pop) begin
        out_valid <= 1'b1;
        out_beat  <= fifo[rd_ptr];
      end else if (state == ST_PICK) begin
        out_valid <= 1'b1;
        out_beat  <= closing_beat;
      end else begin
        out_valid <= 1'b0;
      end
    end else if (clear && out_take) begin
      out_valid <= 1'b0;
    end
  end

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_beat.tdata;
  assign m_axis_tuser  = out_beat.tuser;
  assign m_axis_tlast  = out_beat.tlast;
  // The port shows the open count alone, to keep in_valid and in off an output. The close
  // also takes a first beat of the same clock, which the sequencer never sends with a request.
  assign frame_open    = (open_count != '0);
  assign open_now      = frame_open || (push && in.frame_start);

  // The frame count strobe leaves from a register, so that m_axis_tready does not pass straight
  // to the counters. It is not cleared, as the tlast handshake is counted in every clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_sent <= 1'b0;
    end else begin
      frame_sent <= out_take && out_beat.tlast;
    end
  end

  // open frames between input acceptance and the tlast handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else if (clear) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + OpenW'(push && in.frame_start) -
          OpenW'(out_take && out_beat.tlast && (open_count != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_in            <= 1'b0;
      last_sym           <= '0;
      last_carrier       <= '0;
      last_constellation <= CONST_QPSK;
    end else if (clear) begin
      open_in <= 1'b0;
    end else if (push) begin
      open_in            <= !in.last && (open_in || in.frame_start);
      last_sym           <= in.sym;
      last_carrier       <= in.carrier;
      last_constellation <= in.constellation;
    end
  end

  // close sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_RUN;
      closing_status <= END_NORMAL;
      close_done     <= 1'b0;
    end else if (clear) begin
      state      <= ST_RUN;
      close_done <= 1'b0;
    end else begin
      close_done <= 1'b0;
      case (state)
        ST_RUN: begin
          if (close_req && open_now) begin
            closing_status <= close_status;
            state          <= ST_DRAIN;
          end else if (close_req) begin
            close_done <= 1'b1;
          end
        end
        ST_DRAIN: begin
          if (fifo_empty && (!out_valid || out_take)) begin
            state <= open_in ? ST_NEXT : ST_DONE;
          end
        end
        ST_NEXT: state <= ST_PICK;
        ST_PICK: begin
          if (out_load) begin
            state <= ST_SEND;
          end
        end
        ST_SEND: begin
          if (out_take) begin
            close_done <= 1'b1;
            state      <= ST_RUN;
          end
        end
        default: begin
          close_done <= 1'b1;
          state      <= ST_RUN;
        end
      endcase
    end
  end

  // next data carrier after the last one taken in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_carrier <= '0;
      next_mod     <= '0;
    end else if (state == ST_DRAIN) begin
      next_carrier <= {1'b0, last_carrier} + 1'b1;
      next_mod     <= mod_twelve({1'b0, last_carrier} + 1'b1);
    end
  end

  assign edge_carrier = (CARRIER_W + 1)'(3) << (frame_log2n - 2);
  assign pilot_offset = ModW'(3 * last_sym[1:0]);

  always_comb begin
    closing_sym     = last_sym;
    closing_carrier = next_carrier[CARRIER_W-1:0];
    if (next_carrier > edge_carrier) begin
      closing_sym     = last_sym + 1'b1;
      closing_carrier = CARRIER_W'(1);
    end else if (next_mod == pilot_offset || next_carrier == edge_carrier) begin
      if (next_carrier + 1'b1 > edge_carrier) begin
        closing_sym     = last_sym + 1'b1;
        closing_carrier = CARRIER_W'(1);
      end else begin
        closing_carrier = next_carrier[CARRIER_W-1:0] + 1'b1;
      end
    end
  end

  always_comb begin
    closing_llr               = '0;
    closing_llr.sym           = closing_sym;
    closing_llr.carrier       = closing_carrier;
    closing_llr.constellation = last_constellation;
    closing_llr.erasure       = 1'b1;
    closing_llr.last          = 1'b1;
    closing_llr.end_status    = closing_status;
    closing_beat              = format_beat(closing_llr);
  end

`ifndef SYNTHESIS
  fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_full && push && !pop));
  presented_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));
  input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in.frame_start, in.last, in.constellation, in.sym, in.carrier}
  ));
  input_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_valid && !in_ready |=> in_valid);
  end_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tlast |->
      m_axis_tuser[TUSER_END_LSB+:2] == END_NORMAL);
  close_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) close_done |=> !close_done);
  open_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= OpenW'(Depth + 1));
`endif

endmodule
