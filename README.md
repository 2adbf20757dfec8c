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
bit for bit on OFDM, random and directed stimulus. The adaptation engine
(capture and alignment, correlation engine, solver with conjugate-gradient
refinement, table generator, sequencer) closes the loop around the bench PA
on all four chains: after four iterations from identity tables the ACLR is
-45.6 dBc or better in both adjacent channels of every chain. Its
accumulators match the model bit for bit at the top level. The known issues
below list what is missing or below target.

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
  exact-residual conjugate-gradient refinement, table generation with a gain
  clamp, commit at a named point, verify and rollback, round-robin sequencing.
- APB4 register block with zero wait states, one interrupt, and a C header
  (`include/sbd_regs.h`).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `sbd.f` (simulation build) and `sbd_asap7.f` (ASAP7 macro build) |
| `include/` | C register header |
| `doc/` | interface specification, design description, adaptation engine, testbench models, verification plan, design review |
| `dv/` | testbenches, checkers, reference models, test cases, unit testbenches, mutant table |
| `syn/` | OpenROAD flow configuration, SDC and timing script |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | Model checks, unit testbenches, top-level cases, closed-loop cases and the target measurements |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the same tests |
| `make formal` | SymbiYosys proofs of the actuator bank selection and the CFR allocation |
| `make mutants` | Runs every row of the mutant table on a copy of the RTL |
| `make synth SYN_TOP=sbd_chain` | ASAP7 synthesis of one chain and timing at both corners |

CI runs `.ci/run`, which installs the Python packages it needs and calls
`make lint elab formal mutants coverage test`. The test target prints its
closing count last.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transmit datapath against the model | bit-exact | bit-exact, 22 top-level cases and 5 CFR cases | `make test` |
| PAPR at 0.01 % CCDF after CFR, worst chain | 7.5 dB or less | 7.49 dB | `make test` (`cfr_target_figures`) |
| CFR-added EVM, worst chain | 2.5 % rms or less | 2.52 % (chains 1.96 to 2.52 %) | `make test` (`cfr_target_figures`) |
| Accumulators at the top level against the model | bit-exact | bit-exact, two lane rotations identical | `make test` (`adapt_checks`) |
| One iteration for one chain | 250,000 cycles or less | 238,356 cycles | `make test` (`adapt_checks`) |
| Refined solver error, condition number up to 1e6 | -60 dB or better | -93.1 dB at 1e6, -140 dB at 1e4 | `make test` (`unit_solver`) |
| ACLR at the PA output without DPD | none | -30.4 to -30.8 dBc | `make test` (`loop_baseline`) |
| RTL line and branch coverage | 90 % | 98.8 % lines, 97.8 % branches, 46 of 46 cover points | `make coverage` |
| Mutants | 30 rows, at most two waived | 26 killed, 2 proved equivalent by eqy, 2 waived | `make mutants` |
| One chain, ASAP7, slow corner, 327.68 MHz, before placement | no negative setup slack | worst setup slack +656 ps, 676,630 cells, 90,048 um2 with 28 macros | `make synth SYN_TOP=sbd_chain` |
| Same, hold at the fast corner | no negative hold slack | -1.5 ps at the delay-line macro inputs, before hold repair | `make synth SYN_TOP=sbd_chain` |
| ACLR after four iterations, worst chain and side | -45 dBc or better | -45.59 dBc (all chains -45.59 to -47.06 dBc) | `make test` (`loop_adapt`) |
| One iteration in the closed loop | 250,000 cycles or less | 238,356 cycles (238,426 with a rollback) | `make test` (`loop_adapt`) |

## Known issues

| Issue | Reason |
|---|---|
| Rollbacks after convergence | Once the loop has converged, 7 of 16 iterations of the closed-loop case are rolled back, because the verify error over 2,048 samples varies by more than the 5 % margin. The tables in use stay good, but the later iterations gain nothing. |
| Corner-case tests not written | Stop in every step, a singular or TDD-off capture, clipped feedback with retries and skip, a delay of 255.5 samples at the top level, a verify that keeps failing, and every lane rotation at the top level. |
| Reset and interrupt tests at the top level | Reset is not yet asserted in every sequencer step, and not every interrupt source is raised by a top-level case. The register map is read through the C header's offsets (`dir_header_map`), but writes through the header are not. |
| Full-block synthesis and layout | Only one chain has been synthesized and timed, before placement. The hold figure at the fast corner is before the flow's hold repair. No layout has been run. |
| Formal depth of the CFR allocation | The allocation proof is bounded at 48 cycles, so it reaches only the first allocations of stage 1. The register and reader proofs are not written. |
| CFR-added EVM 2.52 % on the worst chain | Target 2.5 %. A sweep of thresholds, stage gains, windows and pulse widths found no setting with PAPR at or below 7.5 dB and a worst-chain EVM below 2.5 %. |
| Refinement step of 1,824 cycles | The plan allows about 1,400. The substitutions wait on the MAC and reciprocal latency row by row. The iteration still meets its budget. |
| Outputs gated by the reset input | `s_axis_tx_tready`, `m_dac_valid`, `m_dac_data`, `s_apb_pready` and `irq` are ANDed with `rst_n` so that they are quiet from the first reset cycle. This puts a combinational path from `rst_n` to those outputs. |
| Capture length not guarded | A capture longer than the 2,731-word buffers wraps the buffer address. The sequencer only asks for 2,731 or 776 beats. |
| Solver readback paths | The solver's vector and solution read ports are combinational (a 24-way select, a shift and a rounding add), which the full-block timing has yet to confirm. After a pivot failure the `x0` readback holds the previous solve. |
| Actuator tables cannot be read back | The table RAMs have one read port, which the datapath uses on every cycle. |
