module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic [63:0] A_BM,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    // the bist port is only checked for being off
    // verilator lint_off UNUSEDSIGNAL
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Words = 512;
  localparam int unsigned Bits = 64;

  logic [Bits-1:0] cells  [Words];
  logic [Bits-1:0] merged;

  assign merged = (cells[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // functional port only, the bist port is never enabled in this design
  always_ff @(posedge A_CLK) begin
    if ($isunknown(A_MEN) || (A_MEN && $isunknown({A_WEN, A_REN, A_ADDR}))) begin
      A_DOUT <= 'x;
    end else if (A_MEN && !A_BIST_EN) begin
      if (A_WEN) begin
        cells[A_ADDR] <= merged;
      end
      if (A_WEN && A_REN) begin
        A_DOUT <= merged;
      end else if (A_REN) begin
        A_DOUT <= cells[A_ADDR];
      end
    end
  end

`ifndef SYNTHESIS
  dly_tied_high :
  assert property (@(posedge A_CLK) A_DLY === 1'b1);
  bist_off :
  assert property (@(posedge A_CLK) A_BIST_EN === 1'b0);
`endif

endmodule
