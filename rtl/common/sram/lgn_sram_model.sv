module lgn_sram_model #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned BITS  = 16
) (
    input  logic                     clk,
    input  logic                     men,
    input  logic                     wen,
    input  logic                     ren,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [         BITS-1:0] din,
    input  logic [         BITS-1:0] bm,
    input  logic                     dly,
    input  logic                     bist_en,
    output logic [         BITS-1:0] dout
);

  logic [BITS-1:0] cells  [WORDS];
  logic [BITS-1:0] merged;

  assign merged = (cells[addr] & ~bm) | (din & bm);

  // functional port only, the bist port is never enabled in this design
  always_ff @(posedge clk) begin
    if (men && !bist_en) begin
      if (wen) begin
        cells[addr] <= merged;
      end
      if (wen && ren) begin
        dout <= merged;
      end else if (ren) begin
        dout <= cells[addr];
      end
    end
`ifndef SYNTHESIS
    // unknown controls corrupt the read port in simulation only, because
    // synthesis takes the library cell and would pass a written x on to the reader
    if ($isunknown(men) || (men && $isunknown({wen, ren, addr}))) begin
      dout <= 'x;
    end
`endif
  end

`ifndef SYNTHESIS
  dly_tied_high :
  assert property (@(posedge clk) dly === 1'b1);
  bist_off :
  assert property (@(posedge clk) bist_en === 1'b0);
`endif

endmodule
