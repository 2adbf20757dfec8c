// Commit point and bank rules of sbd_actuator against a model of the spec
`include "sbd_defs.vh"

module fv_actuator (
    input logic                         clk,
    input logic                         rst_n,
    input logic [      `SBD_BEAT_W-1:0] s_data,
    input logic                         s_valid,
    input logic                         bypass,
    input logic [     `SBD_SHIFT_W-1:0] shift,
    input logic [    `SBD_TABLES*4-1:0] taps,
    input logic                         commit_req,
    input logic [  `SBD_BEAT_CNT_W-1:0] commit_beat,
    input logic [                  1:0] commit_lane,
    input logic                         tbl_wr_en,
    input logic [                  2:0] tbl_wr_table,
    input logic [     `SBD_INDEX_W-1:0] tbl_wr_entry,
    input logic [`SBD_TABLE_WORD_W-1:0] tbl_wr_data,
    input logic                         resid_en,
    input logic [  2*`SBD_SAMPLE_W+1:0] resid_bound_sq
);

  localparam int LANES = `SBD_LANES;
  localparam int TABLES = `SBD_TABLES;
  localparam int CNT_W = `SBD_BEAT_CNT_W;
  localparam int ADDR_W = `SBD_TABLE_ADDR_W;
  localparam int READ_DELAY = 3;

  // The beat counter starts anywhere, so wrap-around is covered
  logic [CNT_W-1:0] beat_count;

  always_ff @(posedge clk) beat_count <= beat_count + 1'b1;

  logic active_bank;
  logic commit_pending;
  logic commit_late;

  sbd_actuator dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_count    (beat_count),
      .s_data        (s_data),
      .s_valid       (s_valid),
      .bypass        (bypass),
      .shift         (shift),
      .taps          (taps),
      .commit_req    (commit_req),
      .commit_beat   (commit_beat),
      .commit_lane   (commit_lane),
      .active_bank   (active_bank),
      .commit_pending(commit_pending),
      .commit_late   (commit_late),
      .tbl_wr_en     (tbl_wr_en),
      .tbl_wr_table  (tbl_wr_table),
      .tbl_wr_entry  (tbl_wr_entry),
      .tbl_wr_data   (tbl_wr_data),
      .resid_en      (resid_en),
      .resid_bound_sq(resid_bound_sq),
      .resid_inc     (),
      .sat_pulse     (),
      .m_data        (),
      .m_valid       ()
  );

  // Register block behaviour
  logic first = 1'b1;
  logic pending_before;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    pending_before <= commit_pending;
  end

  // A request registered in the cycle before a reset is still high in the
  // reset's first cycle, so requests are left free in reset.
  always_comb begin
    if (first) assume (!rst_n && !commit_req);
    if (!rst_n || first) assume (!tbl_wr_en);
    if (commit_req) assume (!pending_before && commit_lane != 2'd3);
    if (tbl_wr_en) assume (!commit_pending);
  end

  // Spec model. A point is pending from its request until the sample at
  // lane 2 of the current beat has reached it.
  logic model_bank;
  logic model_wait;
  logic [CNT_W-1:0] model_beat;
  logic [1:0] model_lane;
  logic [1:0] swap_age;

  logic request_late;
  logic point_wait;
  logic [CNT_W-1:0] point_beat;
  logic [1:0] point_lane;
  logic [CNT_W-1:0] past_point;
  logic beat_reached;
  logic [LANES-1:0] lane_after;
  logic [LANES-1:0] model_lane_bank;

  assign request_late = (commit_beat - beat_count) >= 32'h8000_0000;
  assign point_wait = commit_req || model_wait;
  assign point_beat = commit_req ? (request_late ? beat_count : commit_beat) : model_beat;
  assign point_lane = commit_req ? (request_late ? 2'd0 : commit_lane) : model_lane;
  assign past_point = beat_count - point_beat;
  assign beat_reached = past_point < 32'h8000_0000;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_after[lane] = point_wait && beat_reached
          && !(past_point == '0 && lane < point_lane);
      model_lane_bank[lane] = model_bank ^ lane_after[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_bank <= 1'b0;
      model_wait <= 1'b0;
      swap_age   <= 2'd3;
    end else begin
      model_wait <= point_wait && !lane_after[LANES-1];
      model_beat <= point_beat;
      model_lane <= point_lane;
      if (lane_after[LANES-1]) begin
        model_bank <= !model_bank;
        swap_age   <= 2'd0;
      end else if (swap_age != 2'd3) begin
        swap_age <= swap_age + 2'd1;
      end
    end
  end

  // Bank every lane must read when its beat reaches the tables
  logic [LANES-1:0] expected_bank[1:READ_DELAY];
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    expected_bank[1] <= model_lane_bank;
    for (int stage = 2; stage <= READ_DELAY; stage++) expected_bank[stage] <= expected_bank[stage-1];
    if (!rst_n) settled <= '0;
    else if (settled != 2'd3) settled <= settled + 2'd1;
  end

  logic [TABLES*ADDR_W-1:0] read_addr[LANES];

  assign read_addr[0] = dut.g_lane[0].u_lane.table_rd_addr;
  assign read_addr[1] = dut.g_lane[1].u_lane.table_rd_addr;
  assign read_addr[2] = dut.g_lane[2].u_lane.table_rd_addr;

  logic [LANES-1:0] read_bad;
  logic [LANES-1:0] read_clash;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_bad[lane] = 1'b0;
      read_clash[lane] = 1'b0;
      for (int table_num = 0; table_num < TABLES; table_num++) begin
        if (read_addr[lane][table_num*ADDR_W+ADDR_W-1] != expected_bank[READ_DELAY][lane])
          read_bad[lane] = 1'b1;
        if (read_addr[lane][table_num*ADDR_W+ADDR_W-1] == dut.table_wr_addr[ADDR_W-1])
          read_clash[lane] = 1'b1;
      end
    end
  end

  // Checks
  logic checking;
  logic late_before;

  assign checking = rst_n && !first;

  always_ff @(posedge clk) late_before <= rst_n && commit_req && request_late;

  always_comb begin
    if (checking) begin
      if (settled == 2'd3) a_read_bank : assert (read_bad == '0);
      a_active_bank : assert (active_bank == model_bank);
      a_pending : assert (commit_pending == (point_wait || swap_age != 2'd3));
      a_late : assert (commit_late == late_before);
      if (tbl_wr_en) a_write_shadow : assert (dut.table_wr_addr[ADDR_W-1] == !active_bank);
      if (tbl_wr_en && settled == 2'd3) a_no_clash : assert (read_clash == '0);
    end
  end

  // Invariants that make the proof inductive
  logic [2:0] model_drain;

  assign model_drain = swap_age == 2'd3 ? 3'b000 : 3'b001 << swap_age;

  always_comb begin
    if (checking) begin
      i_wait : assert (dut.u_bank.wait_reg == model_wait);
      if (model_wait) i_point : assert (dut.u_bank.point_beat_reg == model_beat
          && dut.u_bank.point_lane_reg == model_lane && model_lane != 2'd3
          && model_beat - beat_count < 32'h7FFF_FFFF);
      i_drain : assert (dut.u_bank.drain_reg == model_drain);
      if (settled >= 2'd1) i_bank_1 : assert (dut.u_bank.bank_delay_reg[1] == expected_bank[1]);
      if (settled >= 2'd2) i_bank_2 : assert (dut.u_bank.bank_delay_reg[2] == expected_bank[2]);
    end
  end

endmodule
