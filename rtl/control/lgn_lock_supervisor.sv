module lgn_lock_supervisor
  import lgn_pkg::*;
#(
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type event_t = lgn_pkg::event_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           frame_start,
    input  logic                           frame_end,
    input  logic                           false_alarm,
    input  logic                           cut,
    input  logic                           cfg_error,
    input  logic                           skew_error,
    input  logic                           hdr_valid,
    // shared struct, the other fields serve other units
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_result_t                    hdr,
    // verilator lint_on UNUSEDSIGNAL
    output lock_state_e                    lock_state,
    output logic                           erase,
    output logic        [NUM_COUNTERS-1:0] cnt_inc,
    output logic                           event_valid,
    output event_t                         event_entry
);

  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EPTR_W = $clog2(EVENT_DEPTH);
  localparam int unsigned NUM_SOURCES = 7;

  typedef enum int unsigned {
    SRC_HDR = 0,
    SRC_FALSE_ALARM = 1,
    SRC_FRAME_END = 2,
    SRC_CUT = 3,
    SRC_CFG = 4,
    SRC_SKEW = 5,
    SRC_DETECT = 6
  } source_e;

  lock_state_e                   state;
  logic                          hdr_ok;
  logic                          cfg_error_q;

  // event sources of this cycle
  logic        [NUM_SOURCES-1:0] raise;
  event_t      [NUM_SOURCES-1:0] raised;

  // event queue
  logic                          queue_ready;
  // the fill level is not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic        [       EPTR_W:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                          push;
  event_t                        push_entry;
  logic                          pick_any;
  logic        [NUM_SOURCES-1:0] pending;
  logic        [NUM_SOURCES-1:0] sources;
  logic        [NUM_SOURCES-1:0] chosen;

  // payloads of waiting events
  event_t      [NUM_SOURCES-1:0] held;

  function automatic logic [NUM_SOURCES-1:0] pick_mask(logic [NUM_SOURCES-1:0] request);
    logic [NUM_SOURCES-1:0] mask;
    mask = '0;
    for (int i = NUM_SOURCES - 1; i >= 0; i--) begin
      if (request[i]) begin
        mask    = '0;
        mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  assign hdr_ok = (hdr.status == HDR_OK);

  // lock state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOCK_SEARCHING;
    end else if (clear) begin
      state <= LOCK_SEARCHING;
    end else begin
      case (state)
        LOCK_SEARCHING: begin
          if (frame_start) begin
            state <= LOCK_HEADER;
          end
        end
        LOCK_HEADER: begin
          if (hdr_valid) begin
            state <= hdr_ok ? LOCK_LOCKED : LOCK_SEARCHING;
          end else if (cut) begin
            state <= LOCK_SEARCHING;
          end
        end
        LOCK_LOCKED, LOCK_HOLDOVER: begin
          if (frame_end || cut) begin
            state <= LOCK_SEARCHING;
          end else if (frame_start) begin
            state <= LOCK_HEADER;
          end
        end
        default: state <= LOCK_SEARCHING;
      endcase
    end
  end

  assign lock_state = state;
  assign erase      = 1'b0;

  // counters
  always_comb begin
    cnt_inc               = '0;
    cnt_inc[CNT_HDR_OK]   = hdr_valid && hdr_ok;
    cnt_inc[CNT_HDR_FAIL] = hdr_valid && !hdr_ok;
  end

  // events raised this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_error_q <= 1'b0;
    end else begin
      cfg_error_q <= cfg_error;
    end
  end

  always_comb begin
    raise                        = '0;
    raised                       = '0;

    raise[SRC_HDR]               = hdr_valid;
    raised[SRC_HDR].code         = hdr_ok ? EV_HDR_OK : EV_HDR_FAIL;
    raised[SRC_HDR].detail       = {5'd0, hdr.status, hdr.corrected};

    raise[SRC_FALSE_ALARM]       = false_alarm;
    raised[SRC_FALSE_ALARM].code = EV_FALSE_ALARM;

    raise[SRC_FRAME_END]         = frame_end;
    raised[SRC_FRAME_END].code   = EV_FRAME_END;

    raise[SRC_CUT]               = cut;
    raised[SRC_CUT].code         = EV_FRAME_CUT;

    raise[SRC_CFG]               = cfg_error && !cfg_error_q;
    raised[SRC_CFG].code         = EV_CFG_ERROR;

    raise[SRC_SKEW]              = skew_error;
    raised[SRC_SKEW].code        = EV_SKEW;

    raise[SRC_DETECT]            = frame_start;
    raised[SRC_DETECT].code      = EV_DETECT;
  end

  // events that meet in one cycle wait their turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (clear) begin
      pending <= '0;
    end else begin
      pending <= (pending | raise) & ~({NUM_SOURCES{push}} & pick_mask(pending | raise));
    end
  end


  assign sources  = pending | raise;
  assign chosen   = pick_mask(sources);
  assign pick_any = |sources;

  always_comb begin
    push_entry = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (chosen[i]) begin
        push_entry = (raise[i] && !pending[i]) ? raised[i] : held[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (raise[i] && !pending[i]) begin
          held[i] <= raised[i];
        end
      end
    end
  end

  // the register block takes one entry per clock
  lgn_fifo #(
      .T    (event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pick_any),
      .in_ready (queue_ready),
      .in       (push_entry),
      .out_valid(event_valid),
      .out_ready(1'b1),
      .out      (event_entry),
      .count    (queue_count)
  );

  assign push = pick_any && queue_ready;

  // assertions
  a_lock_after_header :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      state == LOCK_LOCKED
  ) |-> $past(
      hdr_valid && hdr_ok
  ));

endmodule
