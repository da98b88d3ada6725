module lgn_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wmask,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned AddrW = $clog2(WORDS);
  // the smallest macro holds 4,096 bits in a quarter of the area of as many flops
  localparam int unsigned MacroBitsMin = 4096;
  localparam int unsigned NumMacros = 10;

  // macro candidates, area in square microns from the datasheets
  function automatic int unsigned macro_words(int unsigned index);
    case (index)
      0: return 64;
      1: return 256;
      2: return 512;
      3: return 1024;
      4: return 256;
      5: return 512;
      6: return 1024;
      7: return 256;
      8: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned index);
    case (index)
      0, 1, 2, 3: return 64;
      4, 5, 6: return 32;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned index);
    case (index)
      0: return 50489;
      1: return 93181;
      2: return 150102;
      3: return 263946;
      4: return 49489;
      5: return 79720;
      6: return 140183;
      7: return 28127;
      8: return 45309;
      default: return 79674;
    endcase
  endfunction

  // smallest total area, then fewest macros
  function automatic int unsigned best_macro(int unsigned words, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_area = 0;
    int unsigned best_count = 0;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      int unsigned count;
      longint unsigned area;
      count = ((width + macro_bits(i) - 1) / macro_bits(i)) *
          ((words + macro_words(i) - 1) / macro_words(i));
      area = longint'(count) * macro_area(i);
      if (i == 0 || area < best_area || (area == best_area && count < best_count)) begin
        best = i;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (WORDS * WIDTH < MacroBitsMin) begin : g_flops

    logic [WIDTH-1:0] cells[WORDS];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wmask[b]) begin
            cells[addr][b] <= wdata[b];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= cells[addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned Pick = best_macro(WORDS, WIDTH);
    localparam int unsigned MacroWords = macro_words(Pick);
    localparam int unsigned MacroBits = macro_bits(Pick);
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Cols = (WIDTH + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (WORDS + MacroWords - 1) / MacroWords;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroBits;

    logic [MacroAddrW-1:0] macro_addr;
    logic [      RowW-1:0] row;
    logic [      PadW-1:0] din;
    logic [      PadW-1:0] bm;
    logic [      PadW-1:0] dout       [Rows];

    // pad the word out to whole macros, unused bits never written
    assign din = PadW'(wdata);
    assign bm  = PadW'(wmask);

    if (MacroAddrW >= AddrW) begin : g_one_row_addr
      assign macro_addr = MacroAddrW'(addr);
      assign row = '0;
    end else begin : g_row_addr
      assign macro_addr = addr[MacroAddrW-1:0];
      assign row = RowW'(addr[AddrW-1:MacroAddrW]);
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        lgn_ram_macro #(
            .WORDS(MacroWords),
            .BITS (MacroBits)
        ) u_macro (
            .clk (clk),
            .men (ce && (row == RowW'(r))),
            .wen (we),
            .ren (!we),
            .addr(macro_addr),
            .din (din[c*MacroBits+:MacroBits]),
            .bm  (bm[c*MacroBits+:MacroBits]),
            .dout(dout[r][c*MacroBits+:MacroBits])
        );
      end
    end

    if (Rows == 1) begin : g_one_row_read
      assign rdata = dout[0][WIDTH-1:0];
    end else begin : g_row_read
      logic [RowW-1:0] row_q;

      // remember which row drives rdata until the next read
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          row_q <= row;
        end
      end

      // a row number past the last row reads row 0, so no read leaves the array
      always_comb begin
        rdata = dout[0][WIDTH-1:0];
        for (int r = 1; r < Rows; r++) begin
          if (row_q == RowW'(r)) begin
            rdata = dout[r][WIDTH-1:0];
          end
        end
      end
    end

  end

`ifndef SYNTHESIS
  access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("RAM access with an unknown command or address");

  if (WORDS != 2 ** AddrW) begin : g_partial
    address_in_range :
    assert property (@(posedge clk) ce |-> addr <= AddrW'(WORDS - 1))
    else $error("RAM address %0d past the last word", addr);
  end
`endif

endmodule
