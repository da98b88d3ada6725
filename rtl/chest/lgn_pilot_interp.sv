module lgn_pilot_interp
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type chest_req_t = lgn_pkg::chest_req_t,
    parameter type chest_beat_t = lgn_pkg::chest_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [TIME_INTERP_W-1:0] time_interp,

    input  logic       req_valid,
    output logic       req_ready,
    input  chest_req_t req,

    input exponent_t [1:0]                        exponent_ref,
    input book_t     [1:0]                        book,
    input chan_t     [1:0][3:0][1:0][MAX_ANT-1:0] edge_value,
    input drift_t    [1:0]                        drift_rate,
    input logic                                   drift_busy,

    output logic                                                        rd_valid,
    output logic                                                        rd_bank,
    output logic [$clog2(CFG.n_max / 4)-1:0]                            rd_addr,
    input  logic                                                        rd_grant,
    input  logic [                      1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    output logic        chest_valid,
    input  logic        chest_ready,
    output chest_beat_t chest
);

  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned ANCHOR_DEPTH = 12;
  localparam int unsigned ANCHOR_COUNT_W = $clog2(ANCHOR_DEPTH + 1);

  typedef struct packed {
    logic [COL_W-1:0] column;
    chan_t [MAX_ANT-1:0] h;
  } anchor_t;

  // stream context
  logic busy;
  logic bank;
  logic [LOG2N_W-1:0] log2n;
  logic [1:0] phase;
  logic [SYM_W-1:0] sym;
  logic data_symbol;
  logic interpolate;
  logic signed [SHIFT_W-1:0] shift;
  logic [CARRIER_W-1:0] back_off;
  logic signed [EXP_W-1:0] exponent;
  logic [COL_W-1:0] last_column;
  logic [CARRIER_W-1:0] half_span;
  logic stream_end;
  logic accept;
  logic req_interp;
  lgn_pilot_pkg::tag_t req_needed;
  logic req_reported;

  // a data symbol waits for the marks of the symbols it interpolates towards
  always_comb begin
    req_interp = time_interp != TIME_INTERP_NONE && req.desc.kind == SYM_DATA;
    if (req_interp && req.desc.sym + SYM_W'(3) <= req.desc.ctx.num_data &&
        req.desc.sym <= SYM_W'(2 ** SYM_W - 4)) begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.sym}) + lgn_pilot_pkg::tag_t'(3);
    end else if (req_interp) begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.ctx.num_data});
    end else begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.sym});
    end
    req_reported = book[req.desc.ctx.parity].reported >= req_needed;
  end

  assign accept = req_valid && req_ready && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
    end else if (clear) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= req_valid && !req_ready && !busy && req_reported && !drift_busy;
    end
  end

  assign last_column = COL_W'(((CARRIER_W + 1)'(1) << log2n) >> 2);
  assign half_span   = CARRIER_W'(((CARRIER_W + 2)'(3) << log2n) >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      bank <= 1'b0;
      log2n <= '0;
      phase <= '0;
      sym <= '0;
      data_symbol <= 1'b0;
      shift <= '0;
      back_off <= '0;
      exponent <= '0;
    end else if (clear) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
      bank <= req.desc.ctx.parity;
      log2n <= req.desc.ctx.log2n;
      phase <= req.desc.pilot_phase;
      sym <= req.desc.sym;
      data_symbol <= req.desc.kind == SYM_DATA;
      shift <= req.desc.shift;
      back_off <= CARRIER_W'(((CARRIER_W + 1)'(1) << req.desc.ctx.log2n) >> (5 + 32'(req.desc.ctx.guard)));
      exponent <= exponent_ref[req.desc.ctx.parity];
    end else if (stream_end) begin
      busy <= 1'b0;
    end
  end

  // per-phase plan: entries, weights and phasors
  logic plan_done;
  logic drift_on;
  phase_plan_t [NUM_PHASES-1:0] plan;

  lgn_pilot_plan u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (accept),
      .start_mode    (time_interp),
      .start_data    (req.desc.kind == SYM_DATA),
      .start_sym     (req.desc.sym),
      .start_num_data(req.desc.ctx.num_data),
      .start_drift   (drift_rate[req.desc.ctx.parity]),
      .book          (book[bank]),
      .done          (plan_done),
      .linear        (interpolate),
      .drift_on      (drift_on),
      .plan          (plan)
  );

  // anchor walk
  logic issuing;
  logic issue_done;
  logic [COL_W-1:0] issue_column;
  logic [COL_W-1:0] next_column;
  logic issue_edge;
  logic issue_ok;
  logic issue_skip;
  logic issue;
  logic issued;
  logic [ANCHOR_COUNT_W-1:0] anchor_credit;
  logic anchor_pop;

  always_comb begin
    issue_edge = issue_column == '0 || issue_column == last_column;
    if (!data_symbol || interpolate) begin
      next_column = issue_column + 1'b1;
    end else if (issue_column == '0) begin
      next_column = (phase == '0) ? COL_W'(4) : COL_W'(phase);
    end else if (issue_column + COL_W'(4) > last_column) begin
      next_column = last_column;
    end else begin
      next_column = issue_column + COL_W'(4);
    end
    // a column with nothing but the seed is bridged by frequency interpolation
    issue_skip = issuing && !issue_done && !issue_edge && plan[issue_column[1:0]].skip;
    // the anchor path's rotator takes the two entries of a column in two clocks
    issue_ok = issuing && !issue_done && !issue_skip && !(issued && drift_on) &&
        anchor_credit < ANCHOR_COUNT_W'(ANCHOR_DEPTH);
    rd_valid = issue_ok && !issue_edge;
    rd_bank = bank;
    rd_addr = ADDR_W'(issue_column);
    issue = issue_ok && (issue_edge || rd_grant);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_done <= 1'b0;
      issue_column <= '0;
      issued <= 1'b0;
      anchor_credit <= '0;
    end else if (clear) begin
      issuing <= 1'b0;
      issue_done <= 1'b0;
      issue_column <= '0;
      issued <= 1'b0;
      anchor_credit <= '0;
    end else begin
      issued <= issue;
      if (accept) begin
        issuing <= 1'b0;
        issue_done <= 1'b0;
        issue_column <= '0;
      end else if (plan_done && busy) begin
        issuing <= 1'b1;
      end else if (issue || issue_skip) begin
        if (issue_column == last_column) begin
          issue_done <= 1'b1;
          issuing <= 1'b0;
        end
        issue_column <= next_column;
      end
      anchor_credit <= anchor_credit + ANCHOR_COUNT_W'(issue) - ANCHOR_COUNT_W'(anchor_pop);
    end
  end

  // time interpolation into the anchor queue
  anchor_t anchor_head;
  logic [ANCHOR_COUNT_W-1:0] anchor_count;

  lgn_pilot_anchor #(
      .CFG         (CFG),
      .anchor_t    (anchor_t),
      .ANCHOR_DEPTH(ANCHOR_DEPTH)
  ) u_anchor (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .issue       (issue),
      .issue_column(issue_column),
      .issue_edge  (issue_edge),
      .half_span   (half_span),
      .drift_on    (drift_on),
      .bank        (bank),
      .edge_phase  (sym[1:0]),
      .plan        (plan),
      .edge_value  (edge_value),
      .rd_data     (rd_data),
      .anchor_pop  (anchor_pop),
      .anchor_head (anchor_head),
      .anchor_count(anchor_count)
  );

  // frequency interpolation, window ramp and output queue
  lgn_pilot_freq #(
      .CFG         (CFG),
      .anchor_t    (anchor_t),
      .chest_beat_t(chest_beat_t),
      .ANCHOR_DEPTH(ANCHOR_DEPTH)
  ) u_freq (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .accept      (accept),
      .busy        (busy),
      .log2n       (log2n),
      .phase       (phase),
      .shift       (shift),
      .back_off    (back_off),
      .half_span   (half_span),
      .last_column (last_column),
      .exponent    (exponent),
      .anchor_head (anchor_head),
      .anchor_count(anchor_count),
      .anchor_pop  (anchor_pop),
      .chest_valid (chest_valid),
      .chest_ready (chest_ready),
      .chest       (chest),
      .stream_end  (stream_end)
  );

  logic unused_inputs;
  assign unused_inputs = ^{req.sym, req.slot, sym[SYM_W-1:2], req.desc.exponent, req.desc.noise_var, req.desc.bad,
                           req.desc.ctx.constellation};

`ifndef SYNTHESIS
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    req_valid && req_ready |-> !chest_valid);

  // stream progress, so a stream that stops short is caught here rather than as a hung pass
  localparam int unsigned STALL_LIMIT = 16 * CFG.n_max;
  localparam int unsigned STALL_W = $clog2(STALL_LIMIT + 1);

  logic [STALL_W-1:0] stall_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= '0;
    end else if (clear || !busy || chest_valid) begin
      stall_count <= '0;
    end else if (stall_count != STALL_W'(STALL_LIMIT)) begin
      stall_count <= stall_count + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || clear)
    stall_count != STALL_W'(STALL_LIMIT))
  else $error("estimate stream gave no beat for %0d clocks", STALL_LIMIT);
`endif

endmodule
