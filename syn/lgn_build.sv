module lgn_build #(
  parameter int unsigned NUM_ANT = 2,
  parameter int unsigned N_MAX = 1024,
  parameter int unsigned IN_W = 12
) (
  input  logic                                            clk,
  input  logic                                            rst_n,
  input  logic [NUM_ANT-1:0]                              s_axis_tvalid,
  output logic [NUM_ANT-1:0]                              s_axis_tready,
  input  logic [NUM_ANT-1:0][lgn_pkg::IN_TDATA_W-1:0]     s_axis_tdata,
  output logic [NUM_ANT-1:0][lgn_pkg::GAIN_W-1:0]         gain_code,
  output logic [NUM_ANT-1:0]                              gain_update,
  output logic                                            m_axis_tvalid,
  input  logic                                            m_axis_tready,
  output logic [lgn_pkg::OUT_TDATA_W-1:0]                 m_axis_tdata,
  output logic [lgn_pkg::OUT_TUSER_W-1:0]                 m_axis_tuser,
  output logic                                            m_axis_tlast,
  input  logic                                            psel,
  input  logic                                            penable,
  input  logic                                            pwrite,
  input  logic [lgn_pkg::APB_ADDR_W-1:0]                  paddr,
  input  logic [lgn_pkg::APB_DATA_W-1:0]                  pwdata,
  input  logic [lgn_pkg::APB_DATA_W/8-1:0]                pstrb,
  input  logic [2:0]                                      pprot,
  output logic                                            pready,
  output logic [lgn_pkg::APB_DATA_W-1:0]                  prdata,
  output logic                                            pslverr,
  output logic                                            irq
);

  localparam lgn_pkg::lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: IN_W};

  lgn_cofdm_rx #(
    .CFG(CFG)
  ) u_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .gain_code    (gain_code),
    .gain_update  (gain_update),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .irq          (irq)
  );

endmodule
