module lgn_fft_delay #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 33
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  // A line goes to the RAM wrapper only where the wrapper gives it macros,
  // because a shift register needs no write decode or read multiplexer.
  localparam int unsigned MacroBitsMin = 4096;
  localparam bit UseRam = (DEPTH >= 4) && (DEPTH * WIDTH >= MacroBitsMin);

  if (!UseRam) begin : g_shift

    // the shift register holds data only, so the reset goes unused here
    logic unused_reset;
    assign unused_reset = rst_n;

    logic [WIDTH-1:0] line[DEPTH];

    always_ff @(posedge clk) begin
      if (advance) begin
        line[0] <= din;
        for (int i = 1; i < DEPTH; i++) begin
          line[i] <= line[i-1];
        end
      end
    end

    assign dout = line[DEPTH-1];

  end else begin : g_ram

    localparam int unsigned Words = DEPTH / 2;
    localparam int unsigned AddrW = $clog2(Words);
    localparam int unsigned PhaseW = $clog2(DEPTH);

    logic [PhaseW-1:0] phase;
    logic [PhaseW-1:0] read_phase;
    logic [WIDTH-1:0] held;
    logic [2*WIDTH-1:0] pair;
    logic [2*WIDTH-1:0] fetched;
    logic [2*WIDTH-1:0] rdata;
    logic read_issued;
    logic ram_ce;
    logic ram_we;
    logic [AddrW-1:0] ram_addr;

    // even beats read the pair due two beats later, odd beats write the pair just completed
    assign read_phase = phase + PhaseW'(2);
    assign ram_ce = advance;
    assign ram_we = phase[0];
    assign ram_addr = phase[0] ? AddrW'(phase >> 1) : AddrW'(read_phase >> 1);

    lgn_ram_sp #(
        .WORDS(Words),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wmask({(2 * WIDTH) {1'b1}}),
        .wdata({din, held}),
        .rdata(rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase       <= '0;
        read_issued <= 1'b0;
      end else begin
        read_issued <= advance && !phase[0];
        if (advance) begin
          phase <= phase + PhaseW'(1);
        end
      end
    end

    // the wrapper's read data is only taken the clock after a read, so it is kept here
    always_ff @(posedge clk) begin
      if (read_issued) begin
        fetched <= rdata;
      end
      if (advance && !phase[0]) begin
        held <= din;
      end
      if (advance && phase[0]) begin
        pair <= read_issued ? rdata : fetched;
      end
    end

    assign dout = phase[0] ? pair[2*WIDTH-1:WIDTH] : pair[WIDTH-1:0];

  end

`ifndef SYNTHESIS
  if (UseRam) begin : g_ram_checks
    // the reset only disables the assertion here, it is not sampled as data
    /* verilator lint_off SYNCASYNCNET */
    read_before_write :
    assert property (@(posedge clk) disable iff (!rst_n) g_ram.read_issued |-> g_ram.phase[0])
    else $error("pair read did not land ahead of its write beat");
    /* verilator lint_on SYNCASYNCNET */

    if (DEPTH % 2 != 0) begin : g_odd
      $error("lgn_fft_delay: a RAM line needs an even depth, got %0d", DEPTH);
    end
  end
`endif

endmodule
