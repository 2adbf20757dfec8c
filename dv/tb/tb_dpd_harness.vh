// Ports of sbd_dpd and its instance dut, for the Icarus benches. The bench
// declares CH before it includes this file.
  reg                          clk;
  reg                          rst_n;
  reg  [   CH*`SBD_BEAT_W-1:0] s_axis_tx_tdata;
  reg  [               CH-1:0] s_axis_tx_tvalid;
  reg  [      `SBD_BEAT_W-1:0] s_axis_obs_tdata;
  reg                          s_axis_obs_tvalid;
  reg                          s_apb_psel;
  reg                          s_apb_penable;
  reg                          s_apb_pwrite;
  reg  [  `SBD_APB_ADDR_W-1:0] s_apb_paddr;
  reg  [  `SBD_APB_DATA_W-1:0] s_apb_pwdata;
  reg  [`SBD_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg  [                  2:0] s_apb_pprot;

  wire [               CH-1:0] s_axis_tx_tready;
  wire [   CH*`SBD_BEAT_W-1:0] m_dac_data;
  wire [               CH-1:0] m_dac_valid;
  wire                         s_axis_obs_tready;
  wire [ `SBD_CHAIN_SEL_W-1:0] m_obs_sel;
  wire [  `SBD_APB_DATA_W-1:0] s_apb_prdata;
  wire                         s_apb_pready;
  wire                         s_apb_pslverr;
  wire                         irq;

  sbd_dpd dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .m_dac_data       (m_dac_data),
      .m_dac_valid      (m_dac_valid),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .m_obs_sel        (m_obs_sel),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );
