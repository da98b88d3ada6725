module ram_checker #(
    parameter int unsigned WORDS  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned AddrW = $clog2(WORDS);

  logic             ce;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wmask;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  lgn_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference array, with the bits written so far
  logic [WIDTH-1:0] model[WORDS];
  logic [WIDTH-1:0] known[WORDS];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic drive_random(int unsigned mode);
    ce <= ($urandom_range(0, 9) < 7);
    we <= ($urandom_range(0, 1) == 1);
    // mode 0 sweeps the low and high ends where the row decode changes
    if (mode == 0 && $urandom_range(0, 3) == 0) begin
      addr <=
          AddrW'($urandom_range(0, 1) ? WORDS - 1 - $urandom_range(0, 3) : $urandom_range(0, 3));
    end else begin
      addr <= AddrW'($urandom_range(0, WORDS - 1));
    end
    wmask <= ($urandom_range(0, 3) == 0) ? '1 : random_word();
    wdata <= random_word();
  endtask

  initial begin
    errors = 0;
    done   = 0;
    ce     = 0;
    we     = 0;
    addr   = '0;
    wmask  = '0;
    wdata  = '0;
    for (int i = 0; i < WORDS; i++) begin
      known[i] = '0;
      model[i] = '0;
    end
    expected_known = '0;
    expected = '0;
    wait (start);

    // fill part of the array, then random traffic
    for (int i = 0; i < CYCLES; i++) begin
      @(posedge clk);
      if (ce && we) begin
        model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
        known[addr] = known[addr] | wmask;
      end else if (ce) begin
        expected       = model[addr];
        expected_known = known[addr];
      end
      #1;
      if (((rdata ^ expected) & expected_known) != '0 || $isunknown(rdata & expected_known)) begin
        if (errors < 5) begin
          $display("ram %0dx%0d: cycle %0d rdata %h expected %h (known %h)", WORDS, WIDTH, i,
                   rdata, expected, expected_known);
        end
        errors++;
      end
      drive_random(i % 2);
    end
    @(posedge clk);
    ce <= 0;
    done = 1;
  end

endmodule
