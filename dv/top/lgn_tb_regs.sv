package lgn_tb_regs;

  // Every register access of the testbench goes through these names. They
  // follow the register map of the Registers section, and are to be replaced
  // by the generated register package once it is in the repository.
  localparam logic [11:0] TB_REG_ID = 12'h000;
  localparam logic [11:0] TB_REG_CTRL = 12'h008;
  localparam logic [11:0] TB_REG_CFG = 12'h010;
  localparam logic [11:0] TB_REG_STATUS = 12'h040;
  localparam logic [11:0] TB_REG_IRQ_STATUS = 12'h050;
  localparam logic [11:0] TB_REG_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] TB_REG_HDR_STATUS = 12'h080;
  localparam logic [11:0] TB_REG_HDR_FRAME = 12'h084;
  localparam logic [11:0] TB_REG_HDR_INFO0 = 12'h088;
  localparam logic [11:0] TB_REG_COUNTER0 = 12'h100;

  localparam logic [31:0] TB_ID_VALUE = 32'h4C47_0100;

  localparam int TB_CTRL_ENABLE_BIT = 0;
  localparam int TB_CTRL_DP_RESET_BIT = 1;

  localparam int TB_CFG_LOG2N_LSB = 0;
  localparam int TB_CFG_GUARD_LSB = 4;
  localparam int TB_CFG_ITER_LSB = 8;
  localparam int TB_CFG_TIME_INTERP_BIT = 12;

  localparam int TB_HDR_STATUS_LSB = 0;
  localparam int TB_HDR_CONST_LSB = 4;
  localparam int TB_HDR_FFT_LSB = 8;
  localparam int TB_HDR_GUARD_LSB = 12;
  localparam int TB_HDR_CORRECTED_LSB = 16;
  localparam int TB_HDR_NUM_DATA_LSB = 24;

  // info bit j is header bit j, in word j / 32 at bit j mod 32
  localparam int TB_HDR_INFO_WORDS = 5;

  localparam bit TB_REGS_BOUND = 1'b1;

endpackage
