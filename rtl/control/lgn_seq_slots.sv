module lgn_seq_slots
  import lgn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 accept,
    input  logic [   SLOT_W-1:0] accept_slot,
    input  logic                 acq_free,
    input  logic [   SLOT_W-1:0] acq_free_slot,
    input  logic                 sched_free,
    input  logic [   SLOT_W-1:0] sched_free_slot,
    input  logic                 fft_done_valid,
    output logic [NUM_SLOTS-1:0] busy,
    output logic                 free_any,
    output logic [   SLOT_W-1:0] pick,
    output logic                 fft_idle,
    output logic                 fft_quiet,
    output logic                 claim_valid,
    output logic                 claim_take,
    output logic                 hold,
    output logic [   SLOT_W-1:0] hold_slot
);

  localparam int unsigned PENDING_W = 3;

  logic [PENDING_W-1:0] fft_pending;
  logic                 accept_early;
  logic [   SLOT_W-1:0] claim_slot;

  // slots taken in turn, each job the one after the last job's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= '0;
    end else if (clear) begin
      pick <= '0;
    end else if (accept) begin
      pick <= accept_slot + 1'b1;
    end
  end

  assign free_any = !busy[pick];

  // An early data job is accepted while its slot still holds the symbol in its passes. The slot
  // is claimed in the first clock in which it counts as free.
  assign accept_early = accept && busy[accept_slot];
  assign claim_take = claim_valid && !busy[claim_slot];
  assign hold = (accept && !accept_early) || claim_take;
  assign hold_slot = claim_take ? claim_slot : accept_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid <= 1'b0;
      claim_slot  <= '0;
    end else if (clear) begin
      claim_valid <= 1'b0;
    end else if (accept_early) begin
      claim_valid <= 1'b1;
      claim_slot  <= accept_slot;
    end else if (claim_take) begin
      claim_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else if (clear) begin
      busy <= '0;
    end else begin
      if (hold) begin
        busy[hold_slot] <= 1'b1;
      end
      if (acq_free) begin
        busy[acq_free_slot] <= 1'b0;
      end
      if (sched_free) begin
        busy[sched_free_slot] <= 1'b0;
      end
    end
  end

  // jobs issued and not yet transformed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pending <= '0;
    end else if (clear) begin
      fft_pending <= '0;
    end else begin
      fft_pending <= fft_pending + PENDING_W'(accept) -
          PENDING_W'(fft_done_valid && fft_pending != '0);
    end
  end

  assign fft_idle  = (fft_pending == '0) && !accept;
  assign fft_quiet = (fft_pending == '0);

`ifndef SYNTHESIS
  a_alloc_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || clear) accept |-> accept_slot == pick);

  a_hold_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) hold |-> !busy[hold_slot]);

  a_early_alone :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      accept_early |-> !claim_valid && fft_pending == '0);

  // a flush waits for the idle scheduler, which has freed the claimed slot
  a_no_claim_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !claim_valid);

  a_no_accept_while_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) claim_valid |-> !accept);

  a_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      sched_free |-> busy[sched_free_slot]);

  a_acq_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) acq_free |-> busy[acq_free_slot]);

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fft_pending <= PENDING_W'(NUM_SLOTS));
`endif

endmodule
