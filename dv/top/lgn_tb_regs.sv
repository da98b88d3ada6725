package lgn_tb_regs;

  // Register addresses and fields as the testbench uses them. The values are
  // placeholders until the generated register header exists, and every access
  // in the testbench goes through these names so that binding is one edit here.
  localparam logic [11:0] TB_REG_CTRL = 12'h000;
  localparam logic [11:0] TB_REG_CFG = 12'h004;
  localparam logic [11:0] TB_REG_STATUS = 12'h010;
  localparam logic [11:0] TB_REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] TB_REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] TB_REG_HDR_STATUS = 12'h040;
  localparam logic [11:0] TB_REG_HDR_WORD0 = 12'h044;
  localparam logic [11:0] TB_REG_COUNTER0 = 12'h100;

  localparam int TB_CTRL_ENABLE_BIT = 0;
  localparam int TB_CTRL_DP_RESET_BIT = 1;

  localparam int TB_CFG_LOG2N_LSB = 0;
  localparam int TB_CFG_GUARD_LSB = 4;
  localparam int TB_CFG_ITER_LSB = 6;
  localparam int TB_CFG_TIME_INTERP_BIT = 8;

  // header word i holds header bits 32 i to 32 i + 31, bit 0 first
  localparam int TB_HDR_WORDS = 6;
  localparam int TB_HDR_STATUS_LSB = 0;

  localparam bit TB_REGS_BOUND = 1'b0;

endpackage
