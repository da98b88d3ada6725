module lgn_seq_slots
  import lgn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 alloc,
    input  logic [   SLOT_W-1:0] alloc_slot,
    input  logic                 acq_free,
    input  logic [   SLOT_W-1:0] acq_free_slot,
    input  logic                 sched_free,
    input  logic [   SLOT_W-1:0] sched_free_slot,
    input  logic                 fft_done_valid,
    output logic [NUM_SLOTS-1:0] busy,
    output logic                 free_any,
    output logic [   SLOT_W-1:0] pick,
    output logic                 fft_idle
);

  localparam int unsigned PENDING_W = 3;

  logic [PENDING_W-1:0] fft_pending;

  // slots taken in turn, each job the one after the last job's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= '0;
    end else if (clear) begin
      pick <= '0;
    end else if (alloc) begin
      pick <= alloc_slot + 1'b1;
    end
  end

  assign free_any = !busy[pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else if (clear) begin
      busy <= '0;
    end else begin
      if (alloc) begin
        busy[alloc_slot] <= 1'b1;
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
      fft_pending <= fft_pending + PENDING_W'(alloc) -
          PENDING_W'(fft_done_valid && fft_pending != '0);
    end
  end

  assign fft_idle = (fft_pending == '0) && !alloc;

`ifndef SYNTHESIS
  a_alloc_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || clear) alloc |-> alloc_slot == pick);

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) alloc |-> !busy[alloc_slot]);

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
