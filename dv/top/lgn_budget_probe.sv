// Symbol budget records, written by probes bound to the FFT and the pass
// pipeline at their specified ports and read by the budget tests.
package lgn_budget_pkg;
  import lgn_pkg::*;

  typedef struct {
    int     sym;
    int     log2n;
    int     guard;
    longint period;
    longint fft_clocks;
    longint pass_clocks;
    longint first_pass;
    longint lag;
    longint held;
  } symbol_budget_t;

  int num_ant = 2;
  symbol_budget_t symbols[$];
  int unmatched = 0;

  // data-symbol FFT input time per slot, from job acceptance to the last input beat
  longint fft_accept[NUM_SLOTS];
  longint fft_clocks[NUM_SLOTS];
  int fft_sym[NUM_SLOTS];
  bit fft_data[NUM_SLOTS];

  // clocks from a data job's due clock to its acceptance, and clocks its input waited for the slot
  longint job_lag[NUM_SLOTS];
  longint fft_held[NUM_SLOTS];

  function automatic longint symbol_period(int log2n, int guard);
    int size = 1 << log2n;
    return 64'(8 * (size + (size >> (2 + guard))));
  endfunction

  function automatic void clear();
    symbols.delete();
    unmatched = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      fft_clocks[slot] = -1;
      fft_data[slot]   = 1'b0;
      job_lag[slot]    = 0;
      fft_held[slot]   = 0;
    end
  endfunction
endpackage

module lgn_budget_fft_probe
  import lgn_pkg::*;
  import lgn_budget_pkg::*;
(
    input logic        clk,
    input logic        job_valid,
    input logic        job_ready,
    input fft_job_t    job,
    input logic        in_valid,
    input logic        in_ready,
    input burst_beat_t in_beat
);

  longint cycle = 0;
  int blocks_left = 0;
  int slot = 0;
  int size = 0;
  int beats = 0;
  longint held = 0;

  // A data job taken before its slot is free waits with the last beat of its first block until
  // the slot is taken. That wait belongs to the previous symbol's passes, so it is not counted.
  always @(posedge clk) begin
    cycle++;
    if (job_valid === 1'b1 && job_ready === 1'b1) begin
      slot = int'(job.slot);
      fft_accept[slot] = cycle;
      fft_clocks[slot] = -1;
      fft_sym[slot] = int'(job.sym);
      fft_data[slot] = job.kind == SYM_DATA;
      blocks_left = num_ant;
      size = 1 << int'(job.ctx.log2n);
      beats = 0;
      held = 0;
    end
    if (blocks_left == num_ant && beats == size - 1 && in_ready === 1'b1 && in_valid !== 1'b1)
      held++;
    if (in_valid === 1'b1 && in_ready === 1'b1 && blocks_left > 0) beats++;
    if (in_valid === 1'b1 && in_ready === 1'b1 && in_beat.last === 1'b1 && blocks_left > 0) begin
      blocks_left--;
      if (blocks_left == 0) begin
        fft_clocks[slot] = cycle - fft_accept[slot] + 1 - held;
        fft_held[slot]   = held;
      end
    end
  end

endmodule

module lgn_budget_pass_probe
  import lgn_pkg::*;
  import lgn_budget_pkg::*;
(
    input logic      clk,
    input logic      pass_valid,
    input logic      pass_ready,
    input pass_req_t pass,
    input logic      pass_done
);

  longint cycle = 0;
  longint first_pass[NUM_SLOTS];
  longint symbol_fft[NUM_SLOTS];
  longint symbol_lag[NUM_SLOTS];
  longint symbol_held[NUM_SLOTS];
  pass_req_t current;
  bit busy = 1'b0;

  always @(posedge clk) begin
    cycle++;

    // one pass at a time: pass_done ends the pass accepted last
    if (pass_done === 1'b1 && busy) begin
      busy = 1'b0;
      if (current.final_pass && current.kind == SYM_DATA) begin
        automatic int slot = int'(current.slot);
        automatic symbol_budget_t record;
        if (symbol_fft[slot] < 0) begin
          unmatched++;
          $display("budget probe: final pass of symbol %0d in slot %0d has no FFT job",
                   current.desc.sym, slot);
        end else begin
          record.sym = int'(current.desc.sym);
          record.log2n = int'(current.desc.ctx.log2n);
          record.guard = int'(current.desc.ctx.guard);
          record.period = symbol_period(record.log2n, record.guard);
          record.fft_clocks = symbol_fft[slot];
          record.pass_clocks = cycle - first_pass[slot] + 1;
          record.first_pass = first_pass[slot];
          record.lag = symbol_lag[slot];
          record.held = symbol_held[slot];
          symbols.push_back(record);
        end
      end
    end

    if (pass_valid === 1'b1 && pass_ready === 1'b1) begin
      current = pass;
      busy = 1'b1;
      if (pass.pass == '0) begin
        automatic int slot = int'(pass.slot);
        first_pass[slot] = cycle;
        symbol_fft[slot] = (fft_data[slot] && fft_sym[slot] == int'(pass.desc.sym)) ?
            fft_clocks[slot] : -1;
        symbol_lag[slot] = job_lag[slot];
        symbol_held[slot] = fft_held[slot];
        if (symbol_fft[slot] < 0 && pass.kind == SYM_DATA)
          $display(
              "budget probe: pass 0 of symbol %0d in slot %0d: FFT job of symbol %0d kind %0d, %0d clocks",
              pass.desc.sym,
              slot,
              fft_sym[slot],
              fft_data[slot],
              fft_clocks[slot]
          );
      end
    end
  end

endmodule

module lgn_budget_job_probe
  import lgn_pkg::*;
  import lgn_budget_pkg::*;
(
    input logic              clk,
    input logic              pair_valid,
    input logic [SIDX_W-1:0] pair_sidx,
    input logic              job_valid,
    input logic              job_ready,
    input fft_job_t          job
);

  localparam int unsigned RING = 1 << 16;

  longint cycle = 0;
  longint pair_clock[RING];
  logic [SIDX_W-1:0] pair_index[RING];

  // A data job is due in the clock that presents the pair after its window's last sample plus
  // one (window start + N + 1).
  always @(posedge clk) begin
    cycle++;
    if (pair_valid === 1'b1) begin
      pair_clock[int'(pair_sidx % RING)] = cycle;
      pair_index[int'(pair_sidx % RING)] = pair_sidx;
    end
    if (job_valid === 1'b1 && job_ready === 1'b1 && job.kind == SYM_DATA) begin
      automatic logic [SIDX_W-1:0] due = job.start + SIDX_W'(1 << int'(job.ctx.log2n)) + 1'b1;
      automatic int entry = int'(due % RING);
      job_lag[int'(job.slot)] = (pair_index[entry] === due) ? cycle - pair_clock[entry] : -1;
    end
  end

endmodule
