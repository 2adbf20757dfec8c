+incdir+rtl
rtl/sbd_ram_1r1w.v
rtl/sbd_ram_sp.v
rtl/sbd_cordic.v
rtl/sbd_cfr_peak.v
rtl/sbd_cfr_alpha.v
rtl/sbd_cfr_search_ctrl.v
rtl/sbd_cfr_alloc.v
rtl/sbd_cfr_search.v
rtl/sbd_cfr_gen.v
rtl/sbd_cfr_pulse.v
rtl/sbd_cfr_subtract.v
rtl/sbd_cfr_cancel_ctrl.v
rtl/sbd_cfr_cancel.v
rtl/sbd_act_lane.v
rtl/sbd_act_bank.v
rtl/sbd_act_history.v
rtl/sbd_act_output.v
rtl/sbd_actuator.v
rtl/sbd_regs_chain.v
rtl/sbd_regs.v
rtl/sbd_chain_input.v
rtl/sbd_chain.v
rtl/sbd_divider.v
rtl/sbd_xcorr.v
rtl/sbd_align_taps.v
rtl/sbd_align_fit_sums.v
rtl/sbd_align_fit_gain.v
rtl/sbd_align_fit_result.v
rtl/sbd_align_fit.v
rtl/sbd_align_ctrl.v
rtl/sbd_align.v
rtl/sbd_farrow.v
rtl/sbd_reader.v
rtl/sbd_stream.v
rtl/sbd_capture_rules.v
rtl/sbd_capture_ctrl.v
rtl/sbd_capture.v
rtl/sbd_isqrt.v
rtl/sbd_basis_rule.v
rtl/sbd_corr_basis.v
rtl/sbd_corr_lane.v
rtl/sbd_corr_schedule.v
rtl/sbd_corr_sums.v
rtl/sbd_corr_steady.v
rtl/sbd_corr_tree.v
rtl/sbd_corr_operands.v
rtl/sbd_corr_rotate.v
rtl/sbd_corr_lanes.v
rtl/sbd_corr_readback.v
rtl/sbd_corr_control.v
rtl/sbd_corr_z_term.v
rtl/sbd_correlator.v
rtl/sbd_rsqrt_seed.v
rtl/sbd_rsqrt.v
rtl/sbd_solver_shift.v
rtl/sbd_solver_len.v
rtl/sbd_solver_norm.v
rtl/sbd_solver_exp_min.v
rtl/sbd_solver_load.v
rtl/sbd_solver_mac.v
rtl/sbd_solver_cache.v
rtl/sbd_solver_ctrl.v
rtl/sbd_solver_vec.v
rtl/sbd_solver_update.v
rtl/sbd_solver_pass_scale.v
rtl/sbd_solver_pass_mul.v
rtl/sbd_solver_pass_sum.v
rtl/sbd_solver_pass_core.v
rtl/sbd_solver_pass.v
rtl/sbd_solver_refine_ctrl.v
rtl/sbd_solver_refine.v
rtl/sbd_solver_route.v
rtl/sbd_solver.v
rtl/sbd_sqrt_rom.v
rtl/sbd_tablegen_terms.v
rtl/sbd_tablegen_norm.v
rtl/sbd_tablegen_clamp.v
rtl/sbd_tablegen.v
rtl/sbd_coef_store.v
rtl/sbd_verify_compare.v
rtl/sbd_sequencer_record.v
rtl/sbd_sequencer.v
rtl/sbd_engine_regs.v
rtl/sbd_engine_select.v
rtl/sbd_engine.v
rtl/sbd_top_glue.v
rtl/sbd_dpd.v
