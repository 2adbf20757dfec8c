`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Seablite-DPD top: four transmit chains, the adaptation engine, the register
// block and the glue between them. The datapath never stalls, so tready only
// drops in reset and in the first cycle after it. The glue merges the table
// writes and commits of the engine with those of software, which the
// registers refuse for the chain the engine owns.
module sbd_dpd (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] s_axis_tx_tdata,
    input wire [`SBD_CHAINS-1:0] s_axis_tx_tvalid,
    output wire [`SBD_CHAINS-1:0] s_axis_tx_tready,
    output wire [`SBD_CHAINS*`SBD_BEAT_W-1:0] m_dac_data,
    output wire [`SBD_CHAINS-1:0] m_dac_valid,
    input wire [`SBD_BEAT_W-1:0] s_axis_obs_tdata,
    input wire s_axis_obs_tvalid,
    output wire s_axis_obs_tready,
    output wire [`SBD_CHAIN_SEL_W-1:0] m_obs_sel,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`SBD_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`SBD_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [`SBD_APB_DATA_W/8-1:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [`SBD_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq
);

  localparam CH = `SBD_CHAINS;
  localparam EN_W = `SBD_CFR_CTRL_EN_W;
  localparam WIN_W = `SBD_CFR_CTRL_WIN_W;
  localparam BUSY_W = `SBD_CFR_CTRL_EN_W * `SBD_CFR_GENS;
  localparam INC_W = $clog2(`SBD_LANES + 1);
  localparam TAP_ADDR_W = $clog2(`SBD_CFR_TAPS);
  localparam TAPS_W = `SBD_TABLES * 2 * `SBD_TAP_W;
  localparam LANE_W = `SBD_COMMIT_LANE_W;
  localparam TABLE_SEL_W = $clog2(`SBD_TABLES);
  localparam BOUND_SQ_W = 2 * (`SBD_SAMPLE_W + 1);

  // Chain and register connections
  wire [CH*EN_W-1:0] cfr_enable;
  wire [CH*WIN_W-1:0] cfr_win;
  wire [CH*`SBD_SAMPLE_W-1:0] cfr_thr1;
  wire [CH*`SBD_SAMPLE_W-1:0] cfr_thr2;
  wire [CH*`SBD_CFR_GAIN_W-1:0] cfr_gain1;
  wire [CH*`SBD_CFR_GAIN_W-1:0] cfr_gain2;
  wire [CH*BUSY_W-1:0] gen_busy;
  wire [CH*INC_W-1:0] drop1_inc;
  wire [CH*INC_W-1:0] drop2_inc;
  wire [CH-1:0] pulse_wr_en;
  wire [TAP_ADDR_W-1:0] pulse_addr;
  wire [`SBD_CSAMPLE_W-1:0] pulse_wr_data;
  wire [CH*`SBD_CSAMPLE_W-1:0] pulse_rd_data;
  wire [CH-1:0] act_bypass;
  wire [CH*`SBD_SHIFT_W-1:0] act_shift;
  wire [CH*TAPS_W-1:0] act_taps;
  wire [CH-1:0] commit_req;
  wire [CH*`SBD_BEAT_CNT_W-1:0] commit_beat;
  wire [CH*LANE_W-1:0] commit_lane;
  wire [CH-1:0] commit_busy;
  wire [CH-1:0] active_bank;
  wire [CH-1:0] commit_pending;
  wire [CH-1:0] commit_late;
  wire [CH-1:0] tbl_wr_en;
  wire [TABLE_SEL_W-1:0] tbl_wr_table;
  wire [`SBD_INDEX_W-1:0] tbl_wr_entry;
  wire [`SBD_TABLE_WORD_W-1:0] tbl_wr_data;
  wire [CH*BOUND_SQ_W-1:0] resid_bound_sq;
  wire [CH*INC_W-1:0] resid_inc;
  wire [CH-1:0] sat_pulse;
  wire [CH*`SBD_BEAT_W-1:0] chain_data;
  wire [CH-1:0] chain_valid;
  wire [CH*`SBD_BEAT_W-1:0] act_in_data;

  // Engine connections
  wire [CH-1:0] owned;
  wire [CH-1:0] commit_lock;
  wire [CH-1:0] capture_window;
  wire [CH-1:0] engine_tbl_wr_en;
  wire [TABLE_SEL_W-1:0] engine_tbl_wr_table;
  wire [`SBD_INDEX_W-1:0] engine_tbl_wr_entry;
  wire [`SBD_TABLE_WORD_W-1:0] engine_tbl_wr_data;
  wire [CH-1:0] engine_commit_req;
  wire [`SBD_BEAT_CNT_W-1:0] engine_commit_beat;
  wire [CH-1:0] init_done;
  wire [CH-1:0] shadow_drop;
  wire [`SBD_IRQ_W-`SBD_IRQ_ITER_DONE-1:0] engine_irq_event;
  wire [`SBD_APB_ADDR_W-1:0] engine_setup_addr;
  wire [`SBD_APB_DATA_W-1:0] engine_setup_wdata;
  wire engine_hit;
  wire [`SBD_APB_DATA_W-1:0] engine_rdata;
  wire [`SBD_APB_ADDR_W-1:0] engine_access_addr;
  wire [`SBD_APB_DATA_W-1:0] engine_access_wdata;
  wire engine_access_write;
  wire engine_err;
  wire engine_wr_en;
  wire engine_rd_en;

  // Top-level glue
  wire [`SBD_BEAT_CNT_W-1:0] beat_count;
  wire [CH-1:0] tx_valid;
  wire obs_valid;
  wire [`SBD_CHAIN_SEL_W-1:0] obs_sel;
  wire [CH-1:0] chain_tbl_wr_en;
  wire [CH*TABLE_SEL_W-1:0] chain_tbl_wr_table;
  wire [CH*`SBD_INDEX_W-1:0] chain_tbl_wr_entry;
  wire [CH*`SBD_TABLE_WORD_W-1:0] chain_tbl_wr_data;
  wire [CH-1:0] chain_commit_req;
  wire [CH*`SBD_BEAT_CNT_W-1:0] chain_commit_beat;
  wire [CH*LANE_W-1:0] chain_commit_lane;

  sbd_top_glue u_glue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .beat_count           (beat_count),
      .s_axis_tx_tvalid     (s_axis_tx_tvalid),
      .s_axis_tx_tready     (s_axis_tx_tready),
      .s_axis_obs_tvalid    (s_axis_obs_tvalid),
      .s_axis_obs_tready    (s_axis_obs_tready),
      .s_apb_pprot          (s_apb_pprot),
      .tx_valid             (tx_valid),
      .obs_valid            (obs_valid),
      .chain_data           (chain_data),
      .chain_valid          (chain_valid),
      .m_dac_data           (m_dac_data),
      .m_dac_valid          (m_dac_valid),
      .obs_sel              (obs_sel),
      .m_obs_sel            (m_obs_sel),
      .software_tbl_wr_en   (tbl_wr_en),
      .software_tbl_wr_table(tbl_wr_table),
      .software_tbl_wr_entry(tbl_wr_entry),
      .software_tbl_wr_data (tbl_wr_data),
      .software_commit_req  (commit_req),
      .software_commit_beat (commit_beat),
      .software_commit_lane (commit_lane),
      .engine_tbl_wr_en     (engine_tbl_wr_en),
      .engine_tbl_wr_table  (engine_tbl_wr_table),
      .engine_tbl_wr_entry  (engine_tbl_wr_entry),
      .engine_tbl_wr_data   (engine_tbl_wr_data),
      .engine_commit_req    (engine_commit_req),
      .engine_commit_beat   (engine_commit_beat),
      .chain_tbl_wr_en      (chain_tbl_wr_en),
      .chain_tbl_wr_table   (chain_tbl_wr_table),
      .chain_tbl_wr_entry   (chain_tbl_wr_entry),
      .chain_tbl_wr_data    (chain_tbl_wr_data),
      .chain_commit_req     (chain_commit_req),
      .chain_commit_beat    (chain_commit_beat),
      .chain_commit_lane    (chain_commit_lane)
  );

  // Chains
  genvar k;
  generate
    for (k = 0; k < CH; k = k + 1) begin : g_chain
      sbd_chain u_chain (
          .clk(clk),
          .rst_n(rst_n),
          .beat_count(beat_count),
          .s_data(s_axis_tx_tdata[k*`SBD_BEAT_W+:`SBD_BEAT_W]),
          .s_valid(tx_valid[k]),
          .m_data(chain_data[k*`SBD_BEAT_W+:`SBD_BEAT_W]),
          .m_valid(chain_valid[k]),
          .act_in_data(act_in_data[k*`SBD_BEAT_W+:`SBD_BEAT_W]),
          .cfr_enable(cfr_enable[k*EN_W+:EN_W]),
          .cfr_win(cfr_win[k*WIN_W+:WIN_W]),
          .cfr_thr1(cfr_thr1[k*`SBD_SAMPLE_W+:`SBD_SAMPLE_W]),
          .cfr_thr2(cfr_thr2[k*`SBD_SAMPLE_W+:`SBD_SAMPLE_W]),
          .cfr_gain1(cfr_gain1[k*`SBD_CFR_GAIN_W+:`SBD_CFR_GAIN_W]),
          .cfr_gain2(cfr_gain2[k*`SBD_CFR_GAIN_W+:`SBD_CFR_GAIN_W]),
          .gen_busy(gen_busy[k*BUSY_W+:BUSY_W]),
          .drop1_inc(drop1_inc[k*INC_W+:INC_W]),
          .drop2_inc(drop2_inc[k*INC_W+:INC_W]),
          .pulse_wr_en(pulse_wr_en[k]),
          .pulse_addr(pulse_addr),
          .pulse_wr_data(pulse_wr_data),
          .pulse_rd_data(pulse_rd_data[k*`SBD_CSAMPLE_W+:`SBD_CSAMPLE_W]),
          .act_bypass(act_bypass[k]),
          .act_shift(act_shift[k*`SBD_SHIFT_W+:`SBD_SHIFT_W]),
          .act_taps(act_taps[k*TAPS_W+:TAPS_W]),
          .commit_req(chain_commit_req[k]),
          .commit_beat(chain_commit_beat[k*`SBD_BEAT_CNT_W+:`SBD_BEAT_CNT_W]),
          .commit_lane(chain_commit_lane[k*LANE_W+:LANE_W]),
          .active_bank(active_bank[k]),
          .commit_pending(commit_pending[k]),
          .commit_late(commit_late[k]),
          .tbl_wr_en(chain_tbl_wr_en[k]),
          .tbl_wr_table(chain_tbl_wr_table[k*TABLE_SEL_W+:TABLE_SEL_W]),
          .tbl_wr_entry(chain_tbl_wr_entry[k*`SBD_INDEX_W+:`SBD_INDEX_W]),
          .tbl_wr_data(chain_tbl_wr_data[k*`SBD_TABLE_WORD_W+:`SBD_TABLE_WORD_W]),
          .resid_bound_sq(resid_bound_sq[k*BOUND_SQ_W+:BOUND_SQ_W]),
          .resid_inc(resid_inc[k*INC_W+:INC_W]),
          .sat_pulse(sat_pulse[k])
      );
    end
  endgenerate

  // Adaptation engine
  sbd_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_count    (beat_count),
      .dac_data      (chain_data),
      .dac_valid     (chain_valid),
      .act_in_data   (act_in_data),
      .act_bypass    (act_bypass),
      .s_obs_data    (s_axis_obs_tdata),
      .s_obs_valid   (obs_valid),
      .act_taps      (act_taps),
      .act_shift     (act_shift),
      .act_pending   (commit_pending),
      .commit_busy   (commit_busy),
      .obs_sel       (obs_sel),
      .owned         (owned),
      .commit_lock   (commit_lock),
      .capture_window(capture_window),
      .tbl_wr_en     (engine_tbl_wr_en),
      .tbl_wr_table  (engine_tbl_wr_table),
      .tbl_wr_entry  (engine_tbl_wr_entry),
      .tbl_wr_data   (engine_tbl_wr_data),
      .commit_req    (engine_commit_req),
      .commit_beat   (engine_commit_beat),
      .init_done     (init_done),
      .shadow_drop   (shadow_drop),
      .irq_event     (engine_irq_event),
      .setup_addr    (engine_setup_addr),
      .setup_wdata   (engine_setup_wdata),
      .reg_hit       (engine_hit),
      .reg_rdata     (engine_rdata),
      .access_addr   (engine_access_addr),
      .access_wdata  (engine_access_wdata),
      .access_write  (engine_access_write),
      .reg_err       (engine_err),
      .reg_wr_en     (engine_wr_en),
      .reg_rd_en     (engine_rd_en)
  );

  // Registers
  sbd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_count         (beat_count),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfr_enable         (cfr_enable),
      .cfr_win            (cfr_win),
      .cfr_thr1           (cfr_thr1),
      .cfr_thr2           (cfr_thr2),
      .cfr_gain1          (cfr_gain1),
      .cfr_gain2          (cfr_gain2),
      .gen_busy           (gen_busy),
      .drop1_inc          (drop1_inc),
      .drop2_inc          (drop2_inc),
      .pulse_wr_en        (pulse_wr_en),
      .pulse_addr         (pulse_addr),
      .pulse_wr_data      (pulse_wr_data),
      .pulse_rd_data      (pulse_rd_data),
      .act_bypass         (act_bypass),
      .act_shift          (act_shift),
      .act_taps           (act_taps),
      .commit_req         (commit_req),
      .commit_beat        (commit_beat),
      .commit_lane        (commit_lane),
      .commit_busy        (commit_busy),
      .active_bank        (active_bank),
      .commit_pending     (commit_pending),
      .commit_late        (commit_late),
      .tbl_wr_en          (tbl_wr_en),
      .tbl_wr_table       (tbl_wr_table),
      .tbl_wr_entry       (tbl_wr_entry),
      .tbl_wr_data        (tbl_wr_data),
      .resid_bound_sq     (resid_bound_sq),
      .resid_inc          (resid_inc),
      .sat_pulse          (sat_pulse),
      .owned              (owned),
      .commit_lock        (commit_lock),
      .capture_window     (capture_window),
      .engine_tbl_wr_en   (engine_tbl_wr_en),
      .init_done          (init_done),
      .shadow_drop        (shadow_drop),
      .engine_irq_event   (engine_irq_event),
      .engine_setup_addr  (engine_setup_addr),
      .engine_setup_wdata (engine_setup_wdata),
      .engine_hit         (engine_hit),
      .engine_rdata       (engine_rdata),
      .engine_access_addr (engine_access_addr),
      .engine_access_wdata(engine_access_wdata),
      .engine_access_write(engine_access_write),
      .engine_err         (engine_err),
      .engine_wr_en       (engine_wr_en),
      .engine_rd_en       (engine_rd_en)
  );

endmodule
