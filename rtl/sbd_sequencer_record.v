`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Iteration record of the sequencer. We hold the verify sums of the captures
// before and after the swap and compare them in decide, keep the cycle count
// of the last completed iteration and the chains skipped in the last round,
// and place the swap point a commit lead ahead of the beat counter.
module sbd_sequencer_record (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        read_e,
    input  wire                        read_x,
    input  wire                        before_swap,
    input  wire [ `SBD_ACC_DATA_W-1:0] acc_rd_data,
    input  wire                        compare_start,
    input  wire [                15:0] verify_margin,
    output wire                        compare_done,
    output wire                        compare_rollback,
    input  wire                        iteration_start,
    input  wire                        iteration_end,
    output wire [                31:0] iter_cycles,
    input  wire [`SBD_CHAIN_SEL_W-1:0] chain,
    input  wire                        gave_up,
    input  wire                        round_end,
    output wire [     `SBD_CHAINS-1:0] skipped,
    input  wire [ `SBD_BEAT_CNT_W-1:0] beat_count,
    input  wire [                 8:0] commit_lead,
    output wire [ `SBD_BEAT_CNT_W-1:0] commit_beat
);

  localparam CH = `SBD_CHAINS;
  localparam SUM_W = `SBD_VERIFY_SUM_W;
  localparam CYCLE_W = 32;

  // Verify sums
  reg [SUM_W-1:0] e_old_reg;
  reg [SUM_W-1:0] x_old_reg;
  reg [SUM_W-1:0] e_new_reg;
  reg [SUM_W-1:0] x_new_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_old_reg <= {SUM_W{1'b0}};
      x_old_reg <= {SUM_W{1'b0}};
      e_new_reg <= {SUM_W{1'b0}};
      x_new_reg <= {SUM_W{1'b0}};
    end else begin
      if (read_e) begin
        if (before_swap) begin
          e_old_reg <= acc_rd_data[SUM_W-1:0];
        end else begin
          e_new_reg <= acc_rd_data[SUM_W-1:0];
        end
      end
      if (read_x) begin
        if (before_swap) begin
          x_old_reg <= acc_rd_data[SUM_W-1:0];
        end else begin
          x_new_reg <= acc_rd_data[SUM_W-1:0];
        end
      end
    end
  end

  wire unused_acc = &{1'b0, acc_rd_data[`SBD_ACC_DATA_W-1:SUM_W]};

  // Decision
  wire compare_busy;

  sbd_verify_compare u_compare (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (compare_start),
      .e_old   (e_old_reg),
      .x_old   (x_old_reg),
      .e_new   (e_new_reg),
      .x_new   (x_new_reg),
      .margin  (verify_margin),
      .busy    (compare_busy),
      .done    (compare_done),
      .rollback(compare_rollback)
  );

  wire unused_compare = &{1'b0, compare_busy};

  // Iteration cycles and skipped chains
  reg [CYCLE_W-1:0] count_reg;
  reg [CYCLE_W-1:0] iter_cycles_reg;
  reg [CH-1:0] skipped_round_reg;
  reg [CH-1:0] skipped_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg         <= {CYCLE_W{1'b0}};
      iter_cycles_reg   <= {CYCLE_W{1'b0}};
      skipped_round_reg <= {CH{1'b0}};
      skipped_last_reg  <= {CH{1'b0}};
    end else begin
      count_reg <= count_reg + 1'b1;
      if (iteration_start) begin
        count_reg <= {CYCLE_W{1'b0}};
      end
      if (iteration_end) begin
        iter_cycles_reg <= count_reg;
      end
      if (gave_up) begin
        skipped_round_reg[chain] <= 1'b1;
      end
      if (round_end) begin
        skipped_last_reg  <= skipped_round_reg;
        skipped_round_reg <= {CH{1'b0}};
      end
    end
  end

  // Swap point, a cycle ahead so that it is the counter plus the lead in the request cycle
  reg [`SBD_BEAT_CNT_W-1:0] commit_point_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_point_reg <= {`SBD_BEAT_CNT_W{1'b0}};
    end else begin
      commit_point_reg <= beat_count + {{(`SBD_BEAT_CNT_W - 9) {1'b0}}, commit_lead} + 1'b1;
    end
  end

  assign iter_cycles = iter_cycles_reg;
  assign skipped = skipped_last_reg;
  assign commit_beat = commit_point_reg;

endmodule
