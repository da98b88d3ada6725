package lgn_tb_regs;
  import lgn_cofdm_regs_pkg::*;

  localparam logic [11:0] TB_REG_ID = LGN_REG_ID;
  localparam logic [11:0] TB_REG_CTRL = LGN_REG_CONTROL;
  localparam logic [11:0] TB_REG_CFG = LGN_REG_FRAME;
  localparam logic [11:0] TB_REG_STATUS = LGN_REG_STATUS;
  localparam logic [11:0] TB_REG_IRQ_STATUS = LGN_REG_IRQ_STATUS;
  localparam logic [11:0] TB_REG_IRQ_ENABLE = LGN_REG_IRQ_ENABLE;
  localparam logic [11:0] TB_REG_EVENT = LGN_REG_EVENT;
  localparam logic [11:0] TB_REG_EVENT_TIME = LGN_REG_EVENT_TIME;
  localparam logic [11:0] TB_REG_EVENT_STATUS = LGN_REG_EVENT_STATUS;
  localparam logic [11:0] TB_REG_HDR_STATUS = LGN_REG_HDR_STATUS;
  localparam logic [11:0] TB_REG_HDR_FRAME = LGN_REG_HDR_FRAME;
  localparam logic [11:0] TB_REG_HDR_INFO0 = LGN_REG_HDR_INFO_0;
  localparam logic [11:0] TB_REG_COUNTER0 = LGN_REG_COUNTER_DETECT;

  localparam logic [31:0] TB_ID_VALUE = LGN_ID_RESET;

  localparam int TB_CTRL_ENABLE_BIT = LGN_CONTROL_ENABLE_LSB;
  localparam int TB_CTRL_DP_RESET_BIT = LGN_CONTROL_DP_RESET_LSB;
  localparam int TB_CTRL_CNT_CLEAR_BIT = LGN_CONTROL_CNT_CLEAR_LSB;
  localparam int TB_EVENT_OVERFLOW_BIT = LGN_EVENT_STATUS_OVERFLOW_LSB;

  localparam int TB_CFG_LOG2N_LSB = LGN_FRAME_LOG2N_LSB;
  localparam int TB_CFG_GUARD_LSB = LGN_FRAME_GUARD_LSB;
  localparam int TB_CFG_ITER_LSB = LGN_FRAME_ITERATIONS_LSB;
  localparam int TB_CFG_TIME_INTERP_BIT = LGN_FRAME_TIME_INTERP_LSB;

  localparam int TB_HDR_STATUS_LSB = LGN_HDR_STATUS_STATUS_LSB;
  localparam int TB_HDR_CAPTURED_BIT = LGN_HDR_STATUS_CAPTURED_LSB;
  localparam int TB_HDR_CONST_LSB = LGN_HDR_STATUS_CONSTELLATION_LSB;
  localparam int TB_HDR_FFT_LSB = LGN_HDR_STATUS_FFT_CODE_LSB;
  localparam int TB_HDR_GUARD_LSB = LGN_HDR_STATUS_GUARD_LSB;
  localparam int TB_HDR_CORRECTED_LSB = LGN_HDR_STATUS_CORRECTED_LSB;
  localparam int TB_HDR_NUM_DATA_LSB = LGN_HDR_STATUS_NUM_DATA_LSB;

  // information bit j is in word j / 32 at bit j mod 32
  localparam int TB_HDR_INFO_WORDS = 5;

  localparam bit TB_REGS_BOUND = 1'b1;

  // register checks against the model's predictions
  import "DPI-C" function void lgn_regs_reset(longint cycle);
  import "DPI-C" function void lgn_regs_transfer(
    longint cycle,
    int write,
    int addr,
    int unsigned data,
    int strobe
  );
  import "DPI-C" function void lgn_regs_irq(
    longint cycle,
    int level
  );
  import "DPI-C" function void lgn_regs_frame_out(longint cycle);
  import "DPI-C" function int lgn_regs_finish(longint cycle);
  import "DPI-C" function string lgn_regs_first_mismatch();
  import "DPI-C" function int lgn_regs_selftest();

endpackage
