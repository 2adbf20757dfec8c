`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Top-level glue: the beat counter, the stream handshakes, the reset gating
// of the top outputs, and the merge of the engine's table writes and commits
// with those of software. The engine has priority on its own chain and always
// commits at lane 0.
module sbd_top_glue (
    input  wire                                       clk,
    input  wire                                       rst_n,
    output wire [                `SBD_BEAT_CNT_W-1:0] beat_count,
    input  wire [                    `SBD_CHAINS-1:0] s_axis_tx_tvalid,
    output wire [                    `SBD_CHAINS-1:0] s_axis_tx_tready,
    input  wire                                       s_axis_obs_tvalid,
    output wire                                       s_axis_obs_tready,
    input  wire [                                2:0] s_apb_pprot,
    output wire [                    `SBD_CHAINS-1:0] tx_valid,
    output wire                                       obs_valid,
    input  wire [        `SBD_CHAINS*`SBD_BEAT_W-1:0] chain_data,
    input  wire [                    `SBD_CHAINS-1:0] chain_valid,
    output wire [        `SBD_CHAINS*`SBD_BEAT_W-1:0] m_dac_data,
    output wire [                    `SBD_CHAINS-1:0] m_dac_valid,
    input  wire [               `SBD_CHAIN_SEL_W-1:0] obs_sel,
    output wire [               `SBD_CHAIN_SEL_W-1:0] m_obs_sel,
    input  wire [                    `SBD_CHAINS-1:0] software_tbl_wr_en,
    input  wire [            $clog2(`SBD_TABLES)-1:0] software_tbl_wr_table,
    input  wire [                   `SBD_INDEX_W-1:0] software_tbl_wr_entry,
    input  wire [              `SBD_TABLE_WORD_W-1:0] software_tbl_wr_data,
    input  wire [                    `SBD_CHAINS-1:0] software_commit_req,
    input  wire [    `SBD_CHAINS*`SBD_BEAT_CNT_W-1:0] software_commit_beat,
    input  wire [ `SBD_CHAINS*`SBD_COMMIT_LANE_W-1:0] software_commit_lane,
    input  wire [                    `SBD_CHAINS-1:0] engine_tbl_wr_en,
    input  wire [            $clog2(`SBD_TABLES)-1:0] engine_tbl_wr_table,
    input  wire [                   `SBD_INDEX_W-1:0] engine_tbl_wr_entry,
    input  wire [              `SBD_TABLE_WORD_W-1:0] engine_tbl_wr_data,
    input  wire [                    `SBD_CHAINS-1:0] engine_commit_req,
    input  wire [                `SBD_BEAT_CNT_W-1:0] engine_commit_beat,
    output wire [                    `SBD_CHAINS-1:0] chain_tbl_wr_en,
    output wire [`SBD_CHAINS*$clog2(`SBD_TABLES)-1:0] chain_tbl_wr_table,
    output wire [       `SBD_CHAINS*`SBD_INDEX_W-1:0] chain_tbl_wr_entry,
    output wire [  `SBD_CHAINS*`SBD_TABLE_WORD_W-1:0] chain_tbl_wr_data,
    output wire [                    `SBD_CHAINS-1:0] chain_commit_req,
    output wire [    `SBD_CHAINS*`SBD_BEAT_CNT_W-1:0] chain_commit_beat,
    output wire [ `SBD_CHAINS*`SBD_COMMIT_LANE_W-1:0] chain_commit_lane
);

  localparam CH = `SBD_CHAINS;
  localparam CNT_W = `SBD_BEAT_CNT_W;
  localparam LANE_W = `SBD_COMMIT_LANE_W;
  localparam TABLE_SEL_W = $clog2(`SBD_TABLES);
  localparam ENTRY_W = `SBD_INDEX_W;
  localparam WORD_W = `SBD_TABLE_WORD_W;

  // Beat counter
  reg [CNT_W-1:0] beat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {CNT_W{1'b0}};
    end else begin
      beat_count_reg <= beat_count_reg + 1'b1;
    end
  end

  assign beat_count = beat_count_reg;

  // Stream handshakes
  reg ready_reg;

  always @(posedge clk) begin
    ready_reg <= rst_n;
  end

  // The synchronous reset reaches the output registers only at the first
  // edge, so the outputs that must be quiet in reset are also gated with
  // rst_n to cover the first reset cycle.
  wire ready = ready_reg & rst_n;

  assign s_axis_tx_tready = {CH{ready}};
  assign s_axis_obs_tready = ready;
  assign tx_valid = s_axis_tx_tvalid & {CH{ready}};
  assign obs_valid = s_axis_obs_tvalid & ready;

  assign m_dac_data = chain_data & {CH * `SBD_BEAT_W{rst_n}};
  assign m_dac_valid = chain_valid & {CH{rst_n}};
  assign m_obs_sel = obs_sel & {`SBD_CHAIN_SEL_W{rst_n}};

  // The register map ignores pprot
  wire unused_inputs = &{1'b0, s_apb_pprot};

  // Table writes and commits of every chain
  genvar k;
  generate
    for (k = 0; k < CH; k = k + 1) begin : g_chain
      wire engine_write = engine_tbl_wr_en[k];
      wire engine_commit = engine_commit_req[k];

      assign chain_tbl_wr_en[k] = software_tbl_wr_en[k] | engine_write;
      assign chain_tbl_wr_table[k*TABLE_SEL_W+:TABLE_SEL_W] =
          engine_write ? engine_tbl_wr_table : software_tbl_wr_table;
      assign chain_tbl_wr_entry[k*ENTRY_W+:ENTRY_W] =
          engine_write ? engine_tbl_wr_entry : software_tbl_wr_entry;
      assign chain_tbl_wr_data[k*WORD_W+:WORD_W] =
          engine_write ? engine_tbl_wr_data : software_tbl_wr_data;

      assign chain_commit_req[k] = software_commit_req[k] | engine_commit;
      assign chain_commit_beat[k*CNT_W+:CNT_W] =
          engine_commit ? engine_commit_beat : software_commit_beat[k*CNT_W+:CNT_W];
      assign chain_commit_lane[k*LANE_W+:LANE_W] =
          engine_commit ? {LANE_W{1'b0}} : software_commit_lane[k*LANE_W+:LANE_W];
    end
  endgenerate

endmodule
