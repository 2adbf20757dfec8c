// Functional cover points of the verification plan

// Bank swaps, late commits, residual samples and saturation
module sbd_actuator_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       commit_req,
    input logic [1:0] commit_lane,
    input logic       commit_late,
    input logic       active_bank,
    input logic [1:0] resid_inc,
    input logic       sat_pulse
);

  // A late commit swaps at lane 0 whatever lane was written, so it is kept apart.
  // A reset that clears the active bank is no swap.
  logic [1:0] swap_lane;
  logic bank_before;
  logic running_before;
  logic swap;

  always_ff @(posedge clk) begin
    bank_before <= active_bank;
    running_before <= rst_n;
    if (commit_req) begin
      swap_lane <= commit_lane;
    end
  end

  assign swap = running_before && (active_bank != bank_before) && !commit_late;

  c_swap_lane0 : cover property (@(posedge clk) disable iff (!rst_n) swap && swap_lane == 2'd0);
  c_swap_lane1 : cover property (@(posedge clk) disable iff (!rst_n) swap && swap_lane == 2'd1);
  c_swap_lane2 : cover property (@(posedge clk) disable iff (!rst_n) swap && swap_lane == 2'd2);
  c_late_commit : cover property (@(posedge clk) disable iff (!rst_n) commit_late);
  c_residual : cover property (@(posedge clk) disable iff (!rst_n) resid_inc != 2'd0);
  c_saturation : cover property (@(posedge clk) disable iff (!rst_n) sat_pulse);

endmodule

// Generator allocation and drops of both CFR stages
module sbd_cfr_search_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc1_valid,
    input logic [2:0] alloc1_gen,
    input logic [1:0] drop1_inc,
    input logic       alloc2_valid,
    input logic [2:0] alloc2_gen,
    input logic [1:0] drop2_inc
);

  logic [5:0] used1;
  logic [5:0] used2;

  assign used1 = alloc1_valid ? 6'd1 << alloc1_gen : 6'd0;
  assign used2 = alloc2_valid ? 6'd1 << alloc2_gen : 6'd0;

  // Generate loops are not used: Verilator merges their cover points into one
  c_stage1_gen0 : cover property (@(posedge clk) disable iff (!rst_n) used1[0]);
  c_stage1_gen1 : cover property (@(posedge clk) disable iff (!rst_n) used1[1]);
  c_stage1_gen2 : cover property (@(posedge clk) disable iff (!rst_n) used1[2]);
  c_stage1_gen3 : cover property (@(posedge clk) disable iff (!rst_n) used1[3]);
  c_stage1_gen4 : cover property (@(posedge clk) disable iff (!rst_n) used1[4]);
  c_stage1_gen5 : cover property (@(posedge clk) disable iff (!rst_n) used1[5]);
  c_stage2_gen0 : cover property (@(posedge clk) disable iff (!rst_n) used2[0]);
  c_stage2_gen1 : cover property (@(posedge clk) disable iff (!rst_n) used2[1]);
  c_stage2_gen2 : cover property (@(posedge clk) disable iff (!rst_n) used2[2]);
  c_stage2_gen3 : cover property (@(posedge clk) disable iff (!rst_n) used2[3]);
  c_stage2_gen4 : cover property (@(posedge clk) disable iff (!rst_n) used2[4]);
  c_stage2_gen5 : cover property (@(posedge clk) disable iff (!rst_n) used2[5]);

  // A drop next to an allocation is a second peak of the block, without one
  // every generator of the stage was busy
  c_drop1_block : cover property (@(posedge clk) disable iff (!rst_n)
      drop1_inc != 2'd0 && alloc1_valid);
  c_drop1_busy : cover property (@(posedge clk) disable iff (!rst_n)
      drop1_inc != 2'd0 && !alloc1_valid);
  c_drop2_block : cover property (@(posedge clk) disable iff (!rst_n)
      drop2_inc != 2'd0 && alloc2_valid);
  c_drop2_busy : cover property (@(posedge clk) disable iff (!rst_n)
      drop2_inc != 2'd0 && !alloc2_valid);

endmodule

// Discarded captures by reason
module sbd_capture_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       cap_done,
    input logic       cap_discard,
    input logic [1:0] cap_reason
);

  logic discard;

  assign discard = cap_done && cap_discard;

  c_discard_tdd : cover property (@(posedge clk) disable iff (!rst_n)
      discard && cap_reason == 2'd0);
  c_discard_obs : cover property (@(posedge clk) disable iff (!rst_n)
      discard && cap_reason == 2'd1);
  c_discard_clip : cover property (@(posedge clk) disable iff (!rst_n)
      discard && cap_reason == 2'd2);
  c_discard_low_power : cover property (@(posedge clk) disable iff (!rst_n)
      discard && cap_reason == 2'd3);

endmodule

// Sequencer steps and rollback
module sbd_sequencer_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] step,
    input logic       rollback_event,
    input logic       unsteady_seen,
    input logic [1:0] phase,
    input logic       last_try
);

  c_step_idle : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd0);
  c_step_select : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd1);
  c_step_capture : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd2);
  c_step_align : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd3);
  c_step_correlate : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd4);
  c_step_solve : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd5);
  c_step_generate : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd6);
  c_step_verify_before : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd7);
  c_step_commit : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd8);
  c_step_verify_after : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd9);
  c_step_decide : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd10);
  c_step_init : cover property (@(posedge clk) disable iff (!rst_n) step == 4'd11);
  c_rollback : cover property (@(posedge clk) disable iff (!rst_n) rollback_event);
  c_unsteady_retry : cover property (@(posedge clk) disable iff (!rst_n)
      unsteady_seen && phase == 2'd1 && !last_try);
  c_unsteady_gave_up : cover property (@(posedge clk) disable iff (!rst_n)
      unsteady_seen && phase == 2'd1 && last_try);
  c_unsteady_after : cover property (@(posedge clk) disable iff (!rst_n)
      unsteady_seen && phase == 2'd2);

endmodule

bind sbd_actuator sbd_actuator_cover u_actuator_cover (
    .clk(clk),
    .rst_n(rst_n),
    .commit_req(commit_req),
    .commit_lane(commit_lane),
    .commit_late(commit_late),
    .active_bank(active_bank),
    .resid_inc(resid_inc),
    .sat_pulse(sat_pulse)
);

bind sbd_cfr_search sbd_cfr_search_cover u_cfr_search_cover (
    .clk(clk),
    .rst_n(rst_n),
    .alloc1_valid(alloc1_valid),
    .alloc1_gen(alloc1_gen),
    .drop1_inc(drop1_inc),
    .alloc2_valid(alloc2_valid),
    .alloc2_gen(alloc2_gen),
    .drop2_inc(drop2_inc)
);

bind sbd_capture sbd_capture_cover u_capture_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cap_done(cap_done),
    .cap_discard(cap_discard),
    .cap_reason(cap_reason)
);

bind sbd_sequencer sbd_sequencer_cover u_sequencer_cover (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .rollback_event(rollback_event),
    .unsteady_seen(unsteady_seen),
    .phase(phase_reg),
    .last_try(last_try)
);
