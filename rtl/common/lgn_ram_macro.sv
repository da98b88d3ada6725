module lgn_ram_macro #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS  = 64
) (
    input  logic                     clk,
    input  logic                     men,
    input  logic                     wen,
    input  logic                     ren,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [         BITS-1:0] din,
    input  logic [         BITS-1:0] bm,
    output logic [         BITS-1:0] dout
);

  localparam int unsigned AddrW = $clog2(WORDS);

  logic             tie_high;
  logic             tie_low;
  logic [AddrW-1:0] tie_addr;
  logic [ BITS-1:0] tie_data;

  assign tie_high = 1'b1;
  assign tie_low  = 1'b0;
  assign tie_addr = '0;
  assign tie_data = '0;

  // the delay setting is tied high as the datasheet recommends
  `define LGN_SRAM_PINS \
    .A_CLK      (clk), \
    .A_MEN      (men), \
    .A_WEN      (wen), \
    .A_REN      (ren), \
    .A_ADDR     (addr), \
    .A_DIN      (din), \
    .A_BM       (bm), \
    .A_DLY      (tie_high), \
    .A_DOUT     (dout), \
    .A_BIST_CLK (tie_low), \
    .A_BIST_EN  (tie_low), \
    .A_BIST_MEN (tie_low), \
    .A_BIST_WEN (tie_low), \
    .A_BIST_REN (tie_low), \
    .A_BIST_ADDR(tie_addr), \
    .A_BIST_DIN (tie_data), \
    .A_BIST_BM  (tie_data)

  if (WORDS == 64 && BITS == 64) begin : g_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 256 && BITS == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 512 && BITS == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 1024 && BITS == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 256 && BITS == 32) begin : g_256x32
    RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 512 && BITS == 32) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 1024 && BITS == 32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 256 && BITS == 16) begin : g_256x16
    RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 512 && BITS == 16) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else if (WORDS == 1024 && BITS == 16) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (`LGN_SRAM_PINS);
  end else begin : g_none
    $error("lgn_ram_macro: no SRAM macro of %0d x %0d", WORDS, BITS);
  end

  `undef LGN_SRAM_PINS

`ifndef SYNTHESIS
  one_operation :
  assert property (@(posedge clk) men |-> wen != ren)
  else $error("macro enabled with neither or both of read and write");

  access_known :
  assert property (@(posedge clk) men |-> !$isunknown({wen, ren, addr}))
  else $error("macro access with an unknown command or address");
`endif

endmodule
