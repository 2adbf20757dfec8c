# Seablite-DPD

Seablite-DPD is crest-factor reduction and digital predistortion for the four
transmit chains of a 200 MHz 5G NR radio unit. Each chain carries 983.04 Msps
as three samples a clock at 327.68 MHz through two stages of peak-cancellation
CFR and an eight-table memory-LUT actuator. One adaptation engine, shared by
the chains, captures the actuator output with the observation receiver,
solves for new coefficients and commits new tables, one chain at a time.

```
                  +----------------- one per chain (x4) -------------------+
 s_axis_tx ------>| input | CFR stage 1 | CFR stage 2 | actuator (8 LUTs) |----> m_dac
 (3 samples/clk)  |       | search+cancel search+cancel  bank A / bank B   |
                  +-------------------------------------------|------------+
                                                              | z, x
 s_axis_obs ----> capture + align -> correlator -> solver -> table generator
 m_obs_sel <----- sequencer                                   (shadow bank, commit)
 APB4, irq <----> registers
```

## Status

The transmit datapath of all four chains matches the NumPy reference model
bit for bit on OFDM, random and directed stimulus, including resets in every
CFR and actuator state. The adaptation engine closes the loop around the
bench PA on all four chains: after four iterations from identity tables the
ACLR is -46.05 dBc or better in both adjacent channels of every chain, and
eight iterations keep every chain at -45.11 dBc or better with no rollback
and no pivot failure. The refinement solves the loaded system, the factor and
the refinement are loaded by 8 after reset, the verify judges 4,096 samples
and checks that the feedback stayed steady, and every read port of the solver
is registered. The accumulators match the model bit for bit at the top level
for every lane rotation. The corner cases of the requirements (a commit during
a capture, peak overload, singular and TDD-off captures, clipped feedback, a
delay of 255.5 samples, stops, resets, unsteady feedback and verify failures in
every step) each have a case on the whole block, and constrained-random soak
cases mix them at the top level and in the closed loop. Cases written from the
interface specification and the adaptation description, and audits of where
requests meet, found seven faults that let wrong data reach the output or the
tables in use, and cases of resets in mid-transfer found two that lost an APB
write or returned a stale memory word. All are mended, each with its case.
This is not yet release 1.0: the layout of the block unit by unit is under way, the CFR-added EVM
misses its target, and the known issues below list what else is missing or
below target.

## Features

- Four chains, three samples a clock each, fixed latency of 148 cycles, no stall.
- Two-stage CFR: threshold and local-maximum search over a window of 1 to 4
  samples, one peak per two-beat block and stage, six generators per stage,
  a 128-tap pulse shared by both stages, drop and residual counters.
- Actuator: eight tables of 64 gain and slope entries per lane, any data and
  index taps from 0 to 3, index shift 0 to 7, linear interpolation, two banks
  with an atomic swap at a named (beat, lane) point, bypass of equal latency.
- Adaptation: capture of 8,193 samples with discard rules, delay search up to
  255 samples with a fractional part, gain and DC fit, exact 50-bit
  accumulators in 16 MAC lanes, 18-bit block-floating-point Cholesky with
  exact-residual conjugate-gradient refinement of the loaded system, table
  generation with a gain clamp, commit at a named point, verify over 4,096
  samples with a steadiness check in 16 segments, rollback, round-robin
  sequencing.
- APB4 register block with zero wait states, except one for a transfer held
  through a reset, one interrupt with nine kinds of source, and a C header
  (`include/sbd_regs.h`).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `sbd.f` (simulation build) and `sbd_asap7.f` (ASAP7 macro build) |
| `include/` | C register header |
| `doc/` | interface specification, design description, adaptation description, testbench description, verification plan, design review |
| `dv/` | testbenches, checkers, reference models, test cases, unit testbenches, formal proofs, gate-level checks, mutant table |
| `syn/` | OpenROAD flow configuration, SDC, timing script and layout summary |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | Model checks, unit testbenches, top-level cases, closed-loop cases, the RTL reset check from X in Icarus and the target measurements, with the CPU time of each run at the end |
| `make test COVERAGE=1` | The same runs, each once, in the coverage build, with the verdicts and the coverage report of `make coverage` (what CI runs) |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the top-level cases, the unit testbenches and the `loop_*` suites of `make test` |
| `make formal` | SymbiYosys proofs (actuator bank selection, CFR search and allocation, sequencer bound and ownership) |
| `make mutants` | Runs every row of the mutant table on a copy of the RTL |
| `make synth SYN_TOP=sbd_chain` | ASAP7 synthesis of one module (here one chain) and timing at both corners |
| `make -j2 synth-full` | Bottom-up ASAP7 synthesis of the whole block: the chain and the engine once each, the top with both as black boxes, every layout unit kept as a module of its own so that no logic moves across a unit boundary, the netlists joined (four instances of the one chain netlist) and timed at both corners, with a summary that fails on any negative setup or hold slack at either corner. About 100 minutes here with the two units side by side and a layout running, and 13 GiB for the timing of the whole block |
| `make pnr` | Layout of the units listed in the Makefile, one after the other, and a summary of their reports |
| `make pnr-unit UNIT=regs PNR_STEP=synth`, `make pnr-sta UNIT=regs` | Synthesis of one layout unit, then setup and hold of its netlist at both corners before placement, with the worst slack of each kind of path (port to port, port to flop, flop to port, reset) |
| `make -j3 pnr-check` | The same two steps for every unit of `PNR_UNITS`, three units at a time, and one table of cells, worst slack and worst kind of path per unit. It fails if any unit misses or has no report. A unit is synthesized again only when the RTL, `syn/config.mk` or the clock period changes, so after a change of the SDC or the budget table the netlists are only timed again |
| `make budget-check` | Reads the port delays that the SDC sets on every layout unit and checks every unit-to-unit net bit of the block: the output delay of the driver and the input delay of each receiver add up to at least the cycle, and the hold points meet. Block ports must get the block budget and the reset the reset budget (what CI runs) |
| `make gates` | Gate-level reset check from X in Icarus, with the routed register block and sequencer where their layouts have finished and their synthesized netlists otherwise |
| `make gates-top GATES_TOP_UNIT=regs` | The case chosen for one layout unit in `dv/gates/gates.mk`, run with the unit's routed netlist in place of its RTL |
| `make gates-layouts` | The same for every unit found in `PNR_DIR`, with a verdict per unit and a count |

CI runs `.ci/run`, which installs the Python packages, and `ccache` and
Icarus Verilog when they are missing, then
calls `make lint`, `make elab`, `make budget-check`, `make -j formal`, `make mutants` and
`make test COVERAGE=1`, and prints the time of each. The test target prints
its closing count last. `JOBS` (test and coverage) and `MUTANT_JOBS` default
to the number of cores. Synthesis, layout and the gate-level checks need the
OpenROAD flow and run outside CI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transmit datapath against the model | bit-exact | bit-exact, 90 top-level cases | `make test` |
| PAPR at 0.01 % CCDF after CFR, every chain of 32 records | 7.5 dB or less | 7.469 to 7.479 dB at thresholds 7.43 dB above the input RMS, every record at least 0.02 dB under the target | `make test` (`cfr_records_*`) |
| CFR-added EVM on the subcarriers, worse carrier of every chain of 32 records | 2.5 % rms or less | 2.371 to 2.774 % (2.389 to 2.788 % over the whole band), 2.595 % on the record of `cfr_target` | `make test` (`cfr_records_*`, `cfr_target_figures`) |
| Adjacent-channel power of the CFR output, 32 records | -55 dBc or better (design description, 10 dB inside the -45 dBc at the PA output) | -57.4 to -55.6 dBc | `make test` (`cfr_records_*`) |
| Accumulators at the top level against the model | bit-exact | bit-exact, all 16 lane rotations identical | `make test` (`adapt_checks`, `loop_control_rotations`) |
| One iteration for one chain, 12 refinement steps | 250,000 cycles or less | 244,872 cycles with every refinement step, 240,726 at the reset refinement threshold | `make test` (`loop_review_budget`, `adapt_checks`) |
| Refined solver error, condition number up to 1e6 | -60 dB or better | at zero refined loading against the float64 solution of A·x = b: -93.1 dB at 1e6 (unrefined -0.5 dB), -140.3 dB at 1e4 (unrefined -33.4 dB). At the reset loadings of 8 against the loaded system: -114.3 dB at 1e6 (unrefined -4.9 dB) | `make test` (`unit_solver`) |
| ACLR at the PA output without DPD | none | -30.4 to -30.8 dBc | `make test` (`loop_baseline`) |
| ACLR after four iterations, worst chain and side | -45 dBc or better | -46.05 dBc (all chains -46.05 to -46.90 dBc) | `make test` (`loop_adapt`) |
| ACLR after eight iterations, worst chain and side | -45 dBc or better, at most one rollback per chain after the fourth | -45.11 dBc (all chains -45.11 to -46.12 dBc), no rollback, no pivot failure | `make test` (`loop_adapt`) |
| One iteration in the closed loop | 250,000 cycles or less | 233,502 cycles at most | `make test` (`loop_adapt`) |
| RTL line and branch coverage | 90 % | 99.3 % lines, 99.1 % branches, 51 of 51 cover points | `make test COVERAGE=1` |
| Mutants | 30 rows, at most two waived | 26 killed, 2 proved equivalent by eqy, 2 waived, and the 2 rows chosen by hand killed | `make mutants` |
| CI run (`.ci/run`) on a clean clone with an empty HOME | about 30 minutes on 8 cores, under 100 on 2 | 28 min on 8 cores (lint 0:17, elab 0:14, budget-check 0:22, formal 0:59, mutants 4:20, test 21:37, 139.2 CPU minutes in the test step), every case once, 231 passed and 1 known failure, with a whole-block synthesis running beside it on two cores. Not run on 2 cores with the present tree; an earlier tree took 78 min pinned to 2 cores with 130.5 CPU minutes in the test step | `.ci/run` |
| Formal proofs | every proof passes | 5 of 5, four by k-induction and the CFR allocation checks unbounded by PDR (depths in the verification plan) | `make -j formal` |
| Random soak, four top-level and four closed-loop seeds | no mismatch, no hang | no mismatch, every iteration back to idle within its bound | `make test` (`soak_*`, `loop_soak_*`) |
| Whole block, ASAP7, 327.68 MHz, before placement, setup | no negative setup slack at either corner | +45.5 ps at the slow corner (from `rst_n` through the register block, the engine registers, the sequencer, the engine select and the correlator schedule into a correlator lane file), +1,139.3 ps at the fast corner, 3,924,691 cells, 537,643 um2 with 184 macros, with every layout unit kept as a module | `make synth-full` |
| Same, hold | no negative hold slack at either corner | +32.6 ps at the slow corner, -1.5 ps at the fast corner at the write-data inputs of the CFR delay-line macros, before hold repair | `make synth-full` |
| One chain alone, same run, with the unit budgets at its ports | no negative slack | setup -413.1 ps at the slow corner and -195.9 ps at the fast corner on paths that cross the chain from port to port (`pulse_addr` to `pulse_rd_data`), which the half-cycle point leaves no time, hold +5.9 and -1.5 ps (the same macro inputs), 675,910 cells, 90,171 um2 with 28 macros | `make synth-full` |
| Adaptation engine alone, same run, with the unit budgets at its ports | no negative slack | setup -1,092.4 ps at the slow corner and -521.3 ps at the fast corner (from the engine register address `access_addr` through the sequencer to its `shadow_drop` output, port to port), hold +5.9 and +4.5 ps, 1,204,714 cells, 174,881 um2 with 72 macros | `make synth-full` |
| Solver, ASAP7, slow corner, before placement | no negative setup slack | worst setup slack +1,047 ps, hold +29 ps at the fast corner, 229,202 cells, with the earlier budgets of 900 ps on every port; not run again | `make synth SYN_TOP=sbd_solver` |
| Layout units before placement | no negative setup or hold slack at either corner | 30 of 60 units pass (table in Layout). 21 min for all 60 with three units side by side and a layout and a whole-block synthesis running beside them, 3.5 min to time the netlists again after an SDC change | `make -j3 pnr-check` |
| Layout unit by unit at 327.68 MHz | routed, no DRC, no negative setup or hold slack at either corner | 30 units laid out with the composed budgets at the present RTL, 28 pass (table in Layout); `cfr_subtract` ends at -1.6 ps of hold at the fast corner and `pass_sum` at -0.3 ps at the slow corner after hold repair; 30 units miss the budgets before placement, and `solver_update`, which meets them, is not laid out | `make pnr` |
| Gate-level reset from X | every control output known | pass at the present RTL with synthesized netlists of the top level, register block, actuator and sequencer (no routed register block or sequencer exists under the present budgets), and the 7 scenarios of `reset_from_x` with the synthesized engine registers in the RTL of the block | `make gates` |
| Top-level case with a routed unit netlist in place of its RTL | bit-exact | 14 of the units laid out with the present budgets at full size pass their case one at a time with their routed netlist (`act_history`, `cfr_alloc`, `cfr_alpha`, `chain_input`, `corr_steady`, `corr_z_term`, `divider`, `pass_scale`, `ram_sp`, `refine_ctrl`, `solver_load`, `tablegen_clamp`, `tablegen_norm`, `tablegen_terms`). The run for `align_taps` fails because its case (`adapt_tap_sets`) changes the unit's outputs only 3 times, too few to count as running it; the others were not run. The synthesized register block at the present RTL passes `dir_registers`, `dir_register_walk`, `dir_apb_in_reset` and `dir_apb_held_reset` (`make gates-top-synth GATES_TOP_UNIT=regs`), and the synthesized engine registers pass `control_reset_capture` and `dir_mem_mid_reset` (`make gates-top-synth GATES_TOP_UNIT=engine_regs`) | `make gates-top` |

Layout runs each unit alone from `syn/config.mk` and `syn/constraint.sdc`.
A unit port that is also a port of the block keeps the block's budget of
900 ps outside the block for setup and 50 ps for hold. At every other port
the two units share one point of the cycle. The driving unit must settle its
output by half the cycle (1,526 ps) and hold it until 20 ps after the clock,
and the receiving unit may use the rest. So when every unit passes, a path
through several units still fits one cycle, but a path that crosses a unit
from port to port without a flop has no time of its own. The reset reaches a
unit 1,400 ps into the cycle at the latest: 900 ps outside the block and
500 ps for its buffer tree. Every input is driven by a BUFx2 and every output
carries 4 fF. Port delays count from the clock as it reaches one of the
unit's own flops, because the neighbouring units sit on the same clock tree.
A module past about 40,000 cells is laid out at a reduced size or through
its sub-modules (Makefile, comment above `PNR_UNIT`). The containers (top,
chain, actuator, CFR search and cancellation, capture, alignment,
correlator, solver, table generator and engine) hold only instances and
wires, except the solver's matrix RAM (`sbd_ram_1r1w`), which sits in the
solver container outside every unit, and `sqrt_rom`, which is laid out alone
but sits inside `tablegen_terms` in the block. `make budget-check` names both
and does not check their nets.

Before placement (`make -j3 pnr-check`), 30 of the 60 units meet these
budgets at both corners: `act_history`, `align_sums`, `align_taps`,
`capture_rules`, `cfr_alloc`, `cfr_alpha`, `cfr_gen`, `cfr_peak`,
`chain_input`, `cordic`, `corr_basis`, `corr_lane`, `corr_steady`,
`corr_tree`, `corr_z_term`, `divider`, `pass_mul`, `pass_scale`, `pass_sum`,
`ram_sp`, `reader`, `refine_ctrl`, `rsqrt`, `solver_load`, `solver_mac`,
`solver_update`, `tablegen_clamp`, `tablegen_norm`, `tablegen_terms` and
`xcorr`. The other 30 miss as below. Slack is in ps, the worst setup at the
slow corner and the worst hold at either corner, and the worst path is named
by its start and end ports.

| Unit | Cells | Setup WC | Hold | Worst path |
|---|---|---|---|---|
| `engine_regs` | 7,481 | -1,004.7 | +18.5 | port to port (`setup_addr` to `rdata`) |
| `pass_core` | 31,116 | -773.5 | +7.8 | port to port (`row_shift` to `z_shift`), port to flop -39.8 |
| `stream` | 1,254 | -667.8 | +26.4 | port to port (`limit` to `ram_en`) |
| `solver_vec` | 16,331 | -652.5 | +26.9 | port to port (`block` to `result_exp`) |
| `solver_cache` | 16,219 | -649.8 | +5.9 | port to port (`recip_shift` to `mac_a_q`) |
| `regs` | 15,898 | -589.4 | +26.9 | port to port (`commit_pending` to `pulse_wr_en`), port to flop -0.6 |
| `sequencer` | 6,826 | -582.0 | +19.0 | port to port (`acc_rd_data` to `shadow_drop`) |
| `coef_store` | 27,098 | -574.4 | +40.2 | port to port (`mem_index` to `mem_rd_data`) |
| `align_result` | 16,852 | -507.5 | +27.2 | port to port (`recip_i` to `recip_num`) |
| `corr_schedule` | 3,157 | -496.1 | +34.3 | port to port (`loc_addr` to `loc_word`) |
| `capture_ctrl` | 899 | -413.4 | +17.9 | port to port (`rd_first` to `y_first`) |
| `corr_rotate` | 11,777 | -369.7 | +23.7 | port to port (`rot` to `lane_a`) |
| `cfr_pulse` | 18,196 | -340.3 | +32.3 | port to port (`pulse_addr` to `pulse_rd_data`) |
| `sqrt_rom` | 422 | -295.5 | +48.7 | port to port (`point` to `r128`) |
| `solver_route` | 424 | -290.0 | +15.8 | port to port (`rsqrt_mant` to `recip_new`) |
| `corr_readback` | 3,280 | -280.6 | +17.4 | port to port (`ver_x` to `rd_data`) |
| `engine_select` | 4,951 | -271.9 | +17.8 | port to port (`chain` to `tx_beat`) |
| `align_ctrl` | 7,228 | -270.7 | +18.8 | port to port (`stream_busy` to `stream_y_first`) |
| `align_gain` | 21,703 | -244.3 | +18.5 | port to port, port to flop -193.8, flop to port -33.0 |
| `corr_operands` | 18,815 | -226.3 | +8.1 | port to port (`count` to `vec_addr`) |
| `top_glue` | 1,532 | -211.8 | +17.8 | port to port (`engine_tbl_wr_en` to `chain_tbl_wr_data`) |
| `cfr_search_ctrl` | 119 | -177.1 | +22.2 | port to port (`block_first` to `cordic_data`) |
| `corr_control` | 756 | -169.0 | +20.8 | port to port (`slot` to `tag_err0`) |
| `act_bank` | 667 | -119.4 | +17.4 | port to port (`tbl_wr_table` to `table_wr_en`) |
| `cfr_cancel_ctrl` | 73 | -117.8 | +22.1 | port to port (`alloc_valid` to `gen_start`) |
| `solver_ctrl` | 4,064 | -83.2 | +26.9 | port to port (`start` to `load_start`) |
| `act_lane` | 25,306 | -78.4 | -22.8 | flop to port, port to flop -19.2, hold at a table macro input |
| `act_output` | 905 | -1.9 | +26.9 | reset to port (the reset gating of `m_data`) |
| `corr_sums` | 19,103 | +353.6 | -10.7 | hold at a macro input (`rd_addr`) |
| `cfr_subtract` | 4,189 | +888.0 | -22.8 | hold at the delay-line macro input (`s_data`) |

The layouts below are made with these budgets at the present RTL. Slack is
in ps at both corners. Hold repair aims at zero slack, except in `ram_sp`,
where it aims at 30 ps (`PNR_HOLD_MARGIN` in the Makefile), because the
routed clock of its 33 macros arrives later than the clock of its flops and
its routed hold at the fast corner otherwise ended at -10.8 ps on a
write-data input of a macro.

| Unit | Top | Size | Cells | Macros | Area (um2) | Unrouted nets | DRC | Setup WC | Hold WC | Setup BC | Hold BC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `corr_z_term` | `sbd_corr_z_term` | full | 335 | 0 | 35 | 0 | 0 | +1,181.4 | +32.4 | +1,369.0 | +27.6 | pass |
| `cfr_alloc` | `sbd_cfr_alloc` | full | 452 | 0 | 60 | 0 | 0 | +1,338.1 | +14.0 | +1,442.9 | +17.5 | pass |
| `chain_input` | `sbd_chain_input` | full | 833 | 0 | 131 | 0 | 0 | +1,184.6 | +64.7 | +1,380.8 | +42.8 | pass |
| `divider` | `sbd_divider` | full | 1,297 | 0 | 152 | 0 | 0 | +1,080.7 | +40.8 | +1,320.6 | +30.1 | pass |
| `act_history` | `sbd_act_history` | full | 2,268 | 0 | 515 | 0 | 0 | +1,348.2 | +4.2 | +1,449.3 | +12.7 | pass |
| `ram_sp` | `sbd_ram_sp` | `DEPTH` 2731 `WIDTH` 96 `ADDR_W` 12 | 5,542 | 33 | 12,050 | 0 | 0 | +440.3 | +103.1 | +883.4 | +25.5 | pass |
| `cfr_subtract` | `sbd_cfr_subtract` | `GENS` 2 | 5,657 | 2 | 1,245 | 0 | 0 | +830.1 | +37.6 | +1,203.4 | -1.6 | FAIL |
| `cfr_alpha` | `sbd_cfr_alpha` | full | 5,365 | 0 | 621 | 0 | 0 | +43.9 | +18.9 | +815.2 | +23.7 | pass |
| `corr_steady` | `sbd_corr_steady` | full | 5,784 | 0 | 760 | 0 | 0 | +403.1 | +66.0 | +1,020.9 | +39.5 | pass |
| `solver_load` | `sbd_solver_load` | full | 6,432 | 0 | 823 | 0 | 0 | +1,168.7 | +4.2 | +1,365.6 | +6.7 | pass |
| `tablegen_norm` | `sbd_tablegen_norm` | full | 9,480 | 0 | 1,159 | 0 | 0 | +48.3 | +16.1 | +845.9 | +19.1 | pass |
| `refine_ctrl` | `sbd_solver_refine_ctrl` | full | 8,912 | 0 | 1,083 | 0 | 0 | +788.6 | +22.8 | +1,194.4 | +18.6 | pass |
| `tablegen_clamp` | `sbd_tablegen_clamp` | full | 10,594 | 0 | 1,323 | 0 | 0 | +135.9 | +5.6 | +881.1 | +9.9 | pass |
| `tablegen_terms` | `sbd_tablegen_terms` | full | 11,685 | 0 | 1,413 | 0 | 0 | +1,117.9 | +45.4 | +1,346.2 | +28.5 | pass |
| `solver_mac` | `sbd_solver_mac` | full | 12,273 | 0 | 1,560 | 0 | 0 | +1,235.2 | +8.9 | +1,417.1 | +9.5 | pass |
| `capture_rules` | `sbd_capture_rules` | full | 12,849 | 0 | 1,569 | 0 | 0 | +406.3 | +13.0 | +1,013.5 | +14.6 | pass |
| `xcorr` | `sbd_xcorr` | `MACS` 4 | 16,383 | 0 | 2,027 | 0 | 0 | +81.8 | +28.6 | +863.2 | +22.4 | pass |
| `corr_tree` | `sbd_corr_tree` | full | 16,435 | 0 | 1,987 | 0 | 0 | +403.9 | +61.2 | +964.7 | +35.7 | pass |
| `pass_sum` | `sbd_solver_pass_sum` | full | 16,216 | 0 | 2,178 | 0 | 0 | +445.0 | -0.3 | +1,014.2 | +7.2 | FAIL |
| `cfr_peak` | `sbd_cfr_peak` | full | 16,312 | 0 | 2,134 | 0 | 0 | +55.1 | +39.6 | +842.0 | +25.6 | pass |
| `rsqrt` | `sbd_rsqrt` | `IN_W` 34 | 16,938 | 0 | 2,090 | 0 | 0 | +1,131.0 | +10.9 | +1,342.5 | +12.1 | pass |
| `pass_mul` | `sbd_solver_pass_mul` | full | 16,917 | 0 | 2,011 | 0 | 0 | +896.7 | +24.4 | +1,249.6 | +14.2 | pass |
| `cordic` | `sbd_cordic` | `USER_W` 5 | 17,114 | 0 | 2,144 | 0 | 0 | +278.4 | +4.8 | +952.4 | +10.3 | pass |
| `align_sums` | `sbd_align_fit_sums` | full | 14,981 | 0 | 1,864 | 0 | 0 | +30.1 | +28.9 | +805.1 | +20.9 | pass |
| `align_taps` | `sbd_align_taps` | full | 22,524 | 0 | 2,651 | 0 | 0 | +901.6 | +50.2 | +1,236.0 | +35.1 | pass |
| `pass_scale` | `sbd_solver_pass_scale` | full | 19,010 | 0 | 2,420 | 0 | 0 | +663.8 | +1.5 | +1,121.2 | +8.3 | pass |
| `corr_lane` | `sbd_corr_lane` | full | 22,978 | 0 | 3,089 | 0 | 0 | +685.0 | +11.5 | +1,130.3 | +12.6 | pass |
| `corr_basis` | `sbd_corr_basis` | full | 29,740 | 0 | 3,932 | 0 | 0 | +818.9 | +10.7 | +1,177.0 | +14.3 | pass |
| `reader` | `sbd_reader` | full | 30,798 | 0 | 3,760 | 0 | 0 | +33.9 | +39.0 | +819.1 | +25.9 | pass |
| `cfr_gen` | `sbd_cfr_gen` | full | 26,001 | 0 | 3,167 | 0 | 0 | +1,037.5 | +81.2 | +1,313.3 | +37.6 | pass |

## Known issues

| Issue | Reason |
|---|---|
| CFR-added EVM 2.78 % on the worst carrier | Target 2.5 %, judged on the demodulated subcarriers. Over 32 records of the CFR target signal on all four chains, with thresholds 7.43 dB above the input RMS that keep the PAPR of every record at least 0.02 dB under 7.5 dB, the worst carrier reaches 2.774 % (2.788 % over the band), and every record has a carrier above 2.5 %. `cfr_records_*` fail above 2.78 %. Three attempts: a sweep of thresholds, gains, windows and pulse widths, a least-squares pulse for the two carriers, and an EVM budget against a float counterpart of the same cancellation (design description, section CFR cancellation, EVM budget; `python3 dv/tests/cases_cfr.py --budget`). The budget puts almost all of the error in the floor of peak cancellation at the threshold: float cancellation with unlimited generators and a pulse kept inside the carriers gives 2.60 % on the worst carrier of the `cfr_target` record, and the search, allocation and arithmetic of the block add 0.003 %² to the squared EVM. So no change of the search or allocation can reach the target. A wider pulse (99.2/114 MHz) still gives 2.53 % on the sweep records at a CFR output ACLR of -46.4 dBc, and only a 99.2/120 MHz pulse reaches 2.46 %, with the CFR output already at -44.5 dBc. `cfr_target_figures` (the 2.5 % target on the `cfr_target` record, 2.595 %) is a known failure. |
| Verify spread on a chain with index shift 1 | With the 4,096-sample verify window, unchanged tables exceed the reset margin of 0.578 in 0.38 % of verify pairs over all chains and in 1.42 % on the chain with index shift 1, whose three standard deviations need 0.861 (the field holds it). Tables two times worse pass the verify 2.9 to 4.5 % of the time on the other chains and 12.6 % on that chain (adaptation description, Verify margin; `python3 dv/tests/loop_verify.py --spread`). The spread model runs at a `LOADING` of 2, the reset value before the loading was raised to 8, and has not been run at 8. |
| ACLR margin after eight iterations | Chain 2 ends eight iterations at -45.11 dBc in its lower adjacent channel, 0.11 dB inside the target, so a small change of the bench or the loop can make that check of `loop_adapt` fail. After four iterations every chain has at least 1.05 dB of margin. |
| Loading of the closed-loop control cases | The configure step shared by most closed-loop control cases writes `LOADING` 2, not the reset value of 8, so those cases run the factor at 2 and the refinement at the reset 8. They judge control outcomes against the model at those settings, but carry the pivot risk of a loading of 2 that the reset value removes. |
| Checks weaker than their figures | `unit_solver` prints the refined error at the reset loadings against the loaded system (-114.3 dB at 1e6) but only checks that refinement does not make it worse. `verify_refined_tables` checks that each rollback is justified and cannot fail on a refinement of the unloaded matrix. `adapt_solution` checks the refinement figure on its last run only. `settings_margin` prints the error ratios of its two runs without checking them again. The `loop_review_worse_*` cases take the capture before the commit to be the same in their two runs, which they check only through the alignment registers and the step times. In the review cases whose capture after the commit is steady the compare itself is not judged, the edge runs place a disturbance 96 samples into the first or last segment only, and the partial solution reads all start at even word indices. The saturation of `DISCARD_UNSTEADY` and a write that meets a count are not tested directly (the counter shares its logic with the other four). Only the closed-loop cases show that the solver's vector is in place in the cycle the correlator starts. |
| Refinement step of 1,886 cycles | The plan allows about 1,400. On the closed-loop bench 12 steps take 22,301 cycles, which the adaptation description budgets at 22,400 (section Iteration). The substitutions wait on the MAC and reciprocal latency row by row. The iteration still meets its budget. The unit solver bench reports it as the known failing check `step_budget` of `unit_solver`. |
| Farrow taps against the model | The taps go through intermediate roundings, and for 205 of the 65,536 values of `mu` one or two taps are one LSB off the nearest Q2.16 value, which the adaptation model holds (adaptation description, Farrow interpolator). The closed-loop checks `*/farrow` and `first/farrow` compare the read taps with the model exactly, so a capture whose fraction lands on one of those values fails them although the block is right. `unit_capture` allows one LSB. |
| Layout under the composed budgets | Target: every unit laid out with no negative setup or hold slack at both corners. Unit budgets compose at every boundary (`make budget-check`), but before placement 30 of the 60 units miss the half-cycle point (table in Layout, `make pnr-check`), 26 of them on paths that cross the unit from port to port, which the shared point leaves no time. Two attempts: the half-cycle points, and points derived from the whole-block timing for the units that miss them (`make budgets`, moved units in `syn/budget_units.txt`, each boundary of a moved unit at the middle between arrival and required time). The derived table of the present netlist puts 26,423 of 41,061 boundary net bits at derived points, but it does not compose at 68 net bits (for example sequencer event outputs into the register block, and `row_shift` from `solver_load` to `solver_update`), because one module carries one delay per port bit for all its instances, up to 670 ps apart (`cfr_subtract`), and nets that meet logic outside the units keep the half cycle. So no table is committed, the flow uses the half-cycle points, and the units that miss them were neither re-timed nor laid out under derived points. Of the 30 units that meet the half-cycle points, 29 are laid out and 28 pass (table in Layout); `solver_update` is not laid out. The whole block before placement, with every unit kept as a module, has +45.5 ps of setup slack at the slow corner, so wires between the units have almost no margin. A layout of 10,000 to 30,000 cells takes 10 to 60 minutes here and only one runs at a time. Units with many ports for their cells need a larger die for their pins (`PNR_UTIL` in the Makefile). |
| Hold at macro inputs | The whole block has -1.5 ps of hold slack at the fast corner on the write-data inputs of the CFR delay-line macros, which a flop drives directly. Synthesis leaves hold to the layout. With the 20 ps hold point at unit ports, `corr_sums`, `cfr_subtract` and `act_lane` miss hold by 11 to 23 ps at macro inputs before placement, and after hold repair the `cfr_subtract` layout (`GENS` 2) still ends at -1.6 ps at the fast corner and `pass_sum` at -0.3 ps at the slow corner. The whole block has not been laid out. |
| Formal depth | The sequencer bound of 296 cycles is proven at reduced settings (units answer within 4 cycles, settle and hold-off at most 3, at most 2 tries, the unsteady retry included), and the ownership proof abstracts the actuator. The CFR search proof narrows samples to 2 bits, so compares of large powers, and alpha values or settings that change while a stage runs, are checked in simulation only. |
| Gate-level checks | They run at zero delay. A unit laid out at a reduced size matches no instance of the block, so its netlist cannot stand in for the RTL (`gates-layouts` names these as not run). A case checks only what it reads out, so a fault in a routed netlist that the case does not reach passes (the register block also runs `dir_register_walk` and `dir_apb_in_reset`, each of which caught 10 of 12 random one-line faults drawn in the register RTL, against 9 for `dir_registers`). Checker binds that read inside the replaced unit are left out of its run. Verilator mishandles the ASAP7 flip-flop models, so those runs use the project's own flip-flop models. The `sbd_rsqrt` of the table generator (`IN_W` 44) has no layout unit, so its RTL always stays in place. |
| Reset in the timing | `s_axis_tx_tready`, `s_axis_obs_tready`, `m_dac_valid`, `m_dac_data` and `m_obs_sel` are ANDed with `rst_n` in `sbd_top_glue` and `sbd_act_output`, and `s_apb_pready` and `irq` in `sbd_regs`, and the synchronous reset also reaches the write logic of the register block. Before placement the reset is timed with an ideal driver, because its tree is only built in layout. The worst path of the whole block (+45.5 ps) starts at `rst_n` with the block's 900 ps input delay and no tree delay, so the reset tree of a layout of the whole block has no room, and a unit sees the reset 1,400 ps into the cycle, which `act_output` misses by 1.9 ps before placement on its gated output. |
| Feedback transient during a verify | The verify checks that the feedback is steady over its 16 segments of 256 samples, so a gain step or dropout inside a verify capture before the commit is discarded and retried, and one after the commit rolls back at once (`loop_steady_*`, `loop_review_*`, `loop_guard_feedback_step`). Unsteady tries count in `DISCARD_UNSTEADY` alone. At the reset `STEADY_RHO` a -1 dB step that leaves fewer than about 105 samples of the window at the other gain is not caught, and a -1 dB step 96 samples into the first or last segment reads as steady (`loop_review_step_1db_*`). Strongly compressed tables also read as unsteady, so a chain started from poor tables can be skipped before the commit unless software raises or clears `STEADY_RHO` (adaptation description, Steadiness). |
| Capture held by a distant commit point | A software commit whose point lies up to 2^31 - 1 beats ahead holds the capture of its chain back until the point passes (about 6.5 s), and in continuous mode the other chains wait meanwhile. A stop ends this wait, the hold-off between tries and the wait of generate for such a commit at once (`loop_guard_commit_wait`, `loop_edge_stop_holdoff`, `loop_guard_commit_stop`). |
| Capture length not guarded | A capture longer than the 2,731-word buffers wraps the buffer address. The sequencer only asks for 2,731 or 1,454 beats. |
| Test rebuilds | The test runner rebuilds a testbench only when a source is newer than its binary, so an RTL edit made while a build runs can be missed. CI builds from a clean clone. The check does not see the options that the coverage wrapper adds, so a coverage build left from an older wrapper can be reused. |
| Register read set up in a one-cycle reset | A transfer whose setup phase is in the last reset cycle takes its read data in that cycle, so after a reset of one cycle it returns the value that the register held before the reset, unknown at power-up (interface specification, APB). `pready` and `pslverr` are known, and `MEM_DATA` reads of the RAMs are refused there. |
| Edge peak of the delay search | The neighbours of a peak at lag -1 or 257 are the last values that the correlator scanned, which may come from an earlier stream (they reset to zero). Such an alignment fails as specified, but whether its fraction division runs, and so the cycle of the failure, can depend on that earlier stream by 16 cycles. |
| Macro build simulated in part | `make test` runs five suites in the ASAP7 macro build: the closed-loop cases `buffers_whole` and `buffers_align_stop`, which check the capture buffers, the alignment and (in the first) the accumulators against the model, and the unit benches of the capture unit (two runs) and the correlator. The actuator tables, CFR delay lines and solver matrix are macros there too, but no suite of `make test` checks them in that build: the closed-loop cases compare the captured words with the DAC output of the same run and stop before the solver. The other top-level and closed-loop cases run in the macro build only by hand (`python3 dv/tests/run.py --macros`, `SBD_LOOP_MACROS=1` or the `--macros` option of a script, and `--macros` of the solver bench). The Icarus reset check from X runs only in the default build, so the X that the macro models give after a disabled edge is seen by no suite. |
| Actuator tables cannot be read back | The table RAMs have one read port, which the datapath uses on every cycle. |
| CFR figures from the model output | `cfr_target_figures` measures the model's DAC output, which `cfr_target` shows equal to the RTL's DAC bus in every cycle of the same record. `cfr_records_0` shows that output equal, sample for sample, to the two CFR stages of the model run alone, and the other 31 records are measured that way. The RTL output itself is not dumped for the figures. |
