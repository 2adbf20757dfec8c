Design review
=============

Each row below is a fault found in the plan, by review against the
requirements, on the closed-loop bench, in the model or in synthesis. A row
gives the failing case, its severity, the fix in the specification or the
reason for none, and the test or run that covers it. Test names are the case
names of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Eight tables on four data taps give two equal order-0 columns, so the
       Gram matrix is singular and the sign of a rounding leftover decides
       between an abort and a huge update.
     - Hang or target missed
     - The lowest table on a data tap uses orders 0 to 2 and the others 1 to
       3. A repeated ``(m, l)`` pair is masked. Model, basis and table
       generator share the rule.
     - ``adapt_tap_sets`` (three tables on one data tap and a masked pair),
       the correlator unit bench tap sets, and ``loop_adapt``, whose reset
       tap set puts two tables on every data tap.
   * - At condition number 1e6 an 18-bit factor shrinks the error of plain
       refinement by only 0.74 to 0.87 a step, so about 50 solves would be
       needed.
     - Target missed
     - Conjugate gradient on the exact system, preconditioned by the narrow
       factor, with exact residuals and products from the correlation engine.
     - ``unit_solver`` (condition numbers 1e2, 1e4 and 1e6 and the review
       matrix, refined and unrefined errors) and ``adapt_solution``.
   * - Table index points ignored the index shift, so with shift 1 entry 32
       was evaluated at 0.5 instead of 0.25.
     - Data corruption
     - Index points follow the shift, ``u_i = i·2^(-6-s)``, from a ROM of
       ``sqrt(i/64)`` and ``sqrt(i/128)``.
     - ``unit_tablegen`` for every shift, and ``loop_adapt``, where one
       chain runs with shift 1 and reaches its ACLR target.
   * - The CORDIC gain was not compensated, so a peak at 1.2T was cancelled
       eightfold.
     - Targets missed
     - ``K·T`` is subtracted after vectoring and ``1/K^2`` is folded into the
       stage gain.
     - ``dir_isolated_peak``, every CFR case bit-exact.
   * - Initialise wrote the active bank under traffic, so about 1,500 samples
       mixed old and new tables.
     - Data corruption
     - Software and the engine write only the shadow bank, and swaps happen
       at a named point.
     - ``dir_table_traffic`` and the bank checker, and ``loop_adapt``, where
       one chain is initialised by the engine in traffic.
   * - A stop during generate left the current coefficients ahead of the
       tables, so a later rollback restored a vector that never ran.
     - Data corruption
     - The damped update goes to a pending vector that becomes current only
       when its swap is requested.
     - ``control_stop_early``, ``control_stop_late`` and
       ``control_stop_decide``, with a stop in every step and the
       coefficients, the active bank and the DAC output compared with the
       model.
   * - Two overlapping stage 2 pulses can leave a sample 0.9 dB above the
       threshold with nothing counted.
     - Invariant untestable
     - The CFR bound is stated and every residual sample above it is
       counted, in ``CFR_RESID`` and in ``CFR_DROP2``.
     - ``dir_overlap``, ``dir_drops`` and the testbench bound check.
   * - ``U^H e`` was formed one sample later than the Gram window.
     - Bit-exactness lost
     - The error pipeline is primed one sample early.
     - ``adapt_accumulators``, bit-exact at the top level, and the correlator
       unit bench.
   * - The coefficient store was one 6,912-bit array, which the flow refuses.
     - Flow failure
     - One 1,728-bit array per chain.
     - ``make elab``, and ``make synth SYN_TOP=sbd_engine``, which
       synthesizes with 2,304 bits as the largest inferred memory.
   * - The CFR main path was estimated at 45 beats but needs about 52.
     - Memory sizing
     - The stage latency is fixed at 68 cycles with 64-beat delay lines.
     - ``dir_windows`` with peaks in every lane position.
   * - Verify compared ``u(y)^T c`` with ``z``, so wrong tables built from good
       coefficients were kept.
     - Data corruption
     - Verify captures the actuator input ``x`` before and after the commit
       and compares ``sum |ỹ - x|^2`` against it.
     - ``verify_captures_x`` shows that the verify capture holds the
       actuator input. ``verify_gain_clamp`` (two tables on one data tap,
       one clamped) and ``verify_wrong_table`` (coefficients written with
       the wrong sign of Q) both roll back.
   * - Taps or the index shift changed during an iteration, so the tables of
       both banks no longer matched the indices.
     - Data corruption
     - Taps and shift change only in bypass, mark both banks not loaded, and
       bypass stays on until a loaded bank is active.
     - ``dir_bypass_switch``.
   * - Two allocated, overlapping peaks could leave the output above the bound
       while both dropped-peak counters read zero.
     - Invariant untestable
     - A residual sample above the bound also counts in ``CFR_DROP2``, and
       the check uses the dropped-peak counters.
     - ``dir_overlap`` and the testbench bound check.
   * - Tables written by software could never become active, because only
       the shadow bank is writable and nothing swapped it in.
     - Feature missing
     - ``COMMIT`` swaps at a named point, and bypass cannot be cleared before
       a loaded bank is active.
     - ``dir_bank_swap``, ``dir_bypass_switch`` and ``commit_during_capture``.
   * - Refinement of the unloaded Gram matrix converged to its least-squares
       solution, which is very large along the near-null directions of a
       real capture (condition number about 2e9 unscaled on the bench PA).
       Once the loop had converged, coefficient parts reached the 18-bit
       limit, and 7 of the 12 later iterations of ``loop_adapt`` rolled back.
     - Target missed
     - The refinement solves the loaded system ``(A + lambda_r·S^-2)·dc = b``
       of the adaptation description (section Refinement), with
       ``lambda_r`` from the register ``REFINED_LOADING``. Its reset
       value equals that of ``LOADING``, so the factor approximates the
       very system that the refinement solves. In the loop model any value
       from 1 to 16 keeps the converged iterations and zero keeps none.
       Zero refines ``A`` alone.
     - ``loop_adapt`` (``kept_after_convergence``, at most one rollback per
       chain after the fourth iteration).
   * - A factor loading of 2 leaves the rounded Gram matrix of a real
       capture too little margin. With that loading, eight iterations of
       ``loop_adapt`` end chain 2 in ``PIVOT_FAIL`` in its seventh
       iteration, where the pivot of row 21 comes out at -11.1 mantissa
       steps.
     - Target missed
     - The reset value of ``LOADING`` and ``REFINED_LOADING`` is 8, which
       leaves at least 6 steps of eigenvalue and 25 steps of pivot on every
       Gram matrix of the bench and the model (adaptation description,
       section Loading after reset).
     - ``loop_adapt`` (eight iterations per chain, no pivot failure) and
       ``python3 dv/unit/solver/loading_sweep.py``.
   * - Judging the solver target against the loaded solution would rewrite
       the target. The loaded solution lies -27 dB from the float64
       least-squares solution at condition number 1e4 and -2.4 dB at 1e6,
       where the requirement asks -60 dB.
     - Target rewritten
     - The -60 dB target is measured at a ``REFINED_LOADING`` of zero
       against the float64 solution of ``A·x = b``. The error at the reset
       refined loading, against the float64 solution of the loaded system,
       is reported beside it.
     - ``unit_solver`` (condition numbers 1e2, 1e4 and 1e6 at both refined
       loadings, the target judged at zero).
   * - One loading in unscaled coordinates loads columns whose powers lie up
       to 64 times apart (diagonals of 2^40 and 2^34) very unevenly, and
       missed -60 dB in 21 of 40 matrices at condition number 1e6 in the
       review model.
     - Target missed
     - The loading term is ``lambda_r·S^-2``, where ``S`` holds the column
       scales ``2^-h_i`` of the factor, so every column is loaded as
       ``LOADING`` loads it in the scaled coordinates of the factor. The
       refinement keeps its vectors unscaled and adds the term exactly. Each
       correlator result gets 15 more fraction bits and
       ``REFINED_LOADING·V_i·2^(2·h_i)``. This is the same system as
       shifting ``p`` by the column shifts and loading every column alike,
       which the review proposed.
     - ``unit_solver`` (every loaded correlator result bit for bit against
       the model). Its refined error at the reset refined loading is only
       required to be no worse than the first solve.
   * - A write to ``LOADING`` or ``REFINED_LOADING`` during solve or refine
       would load the factor and the refinement differently within one
       solve.
     - Target missed
     - Both loadings are taken with the column shifts in the first cycle of
       solve and held until it ends.
     - ``settings_solve`` for ``LOADING``, and ``loading_solve``,
       ``loading_refine``, ``refined_loading_solve`` and
       ``refined_loading_refine``, each against an untouched run bit for bit.
   * - The vector and solution read ports of the solver were combinational.
       The solution port (a 24-way select, a shift by the exponent and a
       saturation) ran on into the register block and was the solver's
       worst path before placement. After a pivot failure the ``dc`` items
       also held partial substitutions.
     - Timing, wrong data read
     - The solution port is registered, and the register block addresses it
       a cycle ahead. ``dc`` reads zero after a pivot failure, as ``x0``
       does. The vector port to the correlator is registered too, and the
       operand file addresses entry ``k + 1`` while it captures entry ``k``,
       so no cycle is added. The MAC's operand port of the vector file is
       registered and addressed with the issue index.
     - ``unit_solver`` (registered readback, the early operand read checked
       on every issue, ``dc`` and ``x0`` zero after a pivot failure),
       ``unit_correlator``, ``solution_pivot_zero``, ``review_readback``,
       ``adapt_solution``, ``edge_mem_end`` and ``engine_refused_read``.
       Timing: ``make synth SYN_TOP=sbd_solver`` (+1,047 ps setup at the
       slow corner before placement, with 900 ps budgets on every port).
   * - A verify without a steadiness check keeps bad tables after a gain
       step. A -10 dB step of the observation path inside the capture before
       the commit raises ``E_old``, so tables that the model finds 3.1 times
       worse are kept and driven to the DAC. A check that compares the two
       halves of the window misses a step centred on its middle.
     - Data corruption
     - Each verify capture covers 4,096 samples, and the error pass sums
       ``g_k = conj(x)·(ỹ - x)`` and ``X_k = |x|^2`` over 16 segments of 256.
       A segment with ``|g_k| > rho·X_k`` (``STEADY_RHO``) makes the try
       unsteady, and an unsteady try before the commit is discarded and
       retried (adaptation description, section Steadiness).
     - ``loop_guard_feedback_step`` (the tables roll back, with one count
       in ``DISCARD_UNSTEADY`` before the commit), the ``steady_*_before`` cases (steps of
       -1 dB and -10 dB and dropouts at 1/8, 1/2 and 7/8 of the window) and
       ``steady_dropout_short``, and ``unit_correlator`` (verdicts on either
       side of the threshold, exact against the model).
   * - Retrying an unsteady capture after the commit favours the captures
       that miss the peaks on which the new tables are bad. Tables bad only
       on rare peak clusters were kept 13.5 % of the time with one capture
       and 23 % with three retries.
     - Data corruption
     - An unsteady capture after the commit rolls the iteration back at once.
       Retries stay for the capture before the commit.
     - ``steady_after_at_once`` and the ``steady_*_after`` cases, in which
       the disturbed try stays in the buffers and no retry follows.
   * - A margin wide enough for the spread of the verify error keeps bad
       tables. With the 2,048-sample window, three standard deviations of
       the chain with index shift 1 needed ``1 + margin = 2.4``, at which
       tables 3.1 times worse pass 19 % of the time and tables twice as bad
       73 %. With the narrower margin that ``VERIFY_MARGIN`` can hold,
       converged tables on that chain were rolled back at random.
     - Data corruption
     - The margin stays below 1 and the spread is narrowed instead, by the
       4,096-sample window. The reset margin is three pooled standard
       deviations (adaptation description, section Verify margin, which
       also gives the rates at which worse and unchanged tables pass).
     - ``python3 dv/tests/loop_verify.py --spread`` (the model, every chain
       setting of the bench), ``steady_worse_2x`` and ``steady_worse_3x``
       (software tables 2 and 3 times worse roll back through the compare on
       chain 0 and on the chain with index shift 1), ``settings_margin`` and
       ``loop_adapt``.
   * - A steadiness threshold set from the spread at convergence alone
       (below 0.005) discards every verify capture of the identity tables,
       whose PA compression moves ``|g_k|/X_k`` up to 0.04, so a chain would
       never start to adapt.
     - Hang or target missed
     - The reset threshold is 1.25 times the largest value on identity
       tables, 0.0498, which a step of -1 dB in the middle of the window
       still exceeds. Software can lower it once the loop has converged.
     - ``python3 dv/tests/loop_verify.py --spread`` (no false discard in
       4,000 captures of identity tables and 40,000 of converged ones), and
       ``loop_adapt`` from identity tables.
   * - An APB transfer whose access phase is held through a reset, set up
       before the reset or in any reset cycle but the last, in resets of 1 to
       4 cycles, completed with ``pready`` high and ``pslverr`` low in the
       first cycle after reset and was dropped. Writes of ``IRQ_ENABLE``,
       ``CFR_THR1`` and ``SETTLE`` were lost, and an ``ID`` read returned
       zero.
     - Data corruption
     - Such a transfer gets one wait state. It is decoded in the first cycle
       after reset with ``pready`` low and completes in the second. Any
       access phase outside reset that does not directly follow its setup
       phase gets the same wait state (interface specification, APB).
     - ``dir_apb_held_reset``, ``dir_apb_held_sweep_1`` to
       ``dir_apb_held_sweep_4``, and ``a_wait_state`` of ``sbd_apb_checker``
       in every top-level and closed-loop run.
   * - A ``MEM_DATA`` read set up in the first cycle after a one-cycle reset,
       held through it, or set up in the last cycle of a two-cycle reset
       returned the word at the address from before the reset instead of
       word 0 of memory 0. After a one-cycle reset that cut an iteration, it
       returned an older word without ``pslverr``.
     - Data corruption
     - A read of memories 0, 1, 2, 5 or 6 set up in the last reset cycle or
       in the first cycle after reset, or held through a reset, is refused
       (interface specification, Engine access rules).
     - ``loop_boundary_mem_reset``, ``loop_boundary_mem_reset_busy``,
       ``loop_boundary_mem_reset_cut``, ``dir_mem_mid_reset`` and
       ``dir_apb_held_reset``.
   * - From power-up with every flop unknown, a ``MEM_DATA`` read set up in
       the last cycle of a one- or two-cycle reset, or in the first cycle
       after a one-cycle reset, completed with an unknown ``pslverr`` and
       ``prdata``, because the two flops that delay ``busy`` for the refusal
       had no reset.
     - Data corruption
     - Both flops reset to busy, which gives the rule of the row above for a
       reset of any length.
     - ``reset_from_x`` (RTL in Icarus from X, and with the synthesized
       engine registers in ``make gates``), ``dir_mem_power_on1_cycle0_1``
       to ``dir_mem_power_on2_cycle2_3``.
   * - Flops without reset that a reset did not clear: after a reset the
       pending coefficients (memory 5 of ``MEM_DATA``) returned the vector
       from before it, or unknown values after power-up, and the neighbours
       of an edge peak in the delay search decided from their power-up value
       whether the fraction division ran, which moved the failure of the
       alignment by 16 cycles.
     - Data corruption
     - The pending coefficients, the two neighbour flops of the peak tracker
       and the write enable of the solver's row cache reset. Every other
       flop without reset is used only under a valid or state flop that
       resets, or is written before it is read.
     - ``unit_capture_edges`` (peaks at lags -1 and 257 after a one-cycle
       reset) and ``loop_reset`` (memories 5 and 6 read as zero after a reset
       in every sequencer step and after an idle reset that follows a solve).
   * - The PAPR, EVM and CFR output ACLR of the CFR target shared one
       verdict, so the known EVM miss hid a missed PAPR or ACLR. The
       thresholds were set on one record, and on other records the PAPR
       reached the target.
     - Target missed
     - PAPR and ACLR are judged apart on every chain of 32 records, and only
       the EVM target is a known failure, with a ceiling at the listed
       figure. The thresholds are 7.43 dB above the input RMS, which keeps
       every record at least 0.02 dB under the PAPR target.
     - ``cfr_records_0`` to ``cfr_records_3``, ``cfr_target_figures``,
       ``cfr_target``.
   * - A one-cycle reset in the cycle after a late ``COMMIT`` made ``a_late``
       of the actuator checker fire in the cycle after the reset
       (``commit_late 0``), on every chain, while the ports matched the
       specification.
     - False alarm of a checker
     - A commit request in a reset cycle takes nothing for ``a_late``
       (interface specification, Reset and Commit), and every checker takes
       the last reset cycle at its reset values.
     - ``reset_after_late_commit``, ``dir_late_commit_reset``.
   * - Port budgets of 900 ps on every unit port let a path that leaves one
       unit through logic and enters the next through logic take 2,152 ps in
       each, 4,304 ps in all, while both layouts pass. The block's worst path
       before placement crossed four units.
     - Timing missed
     - Every boundary between two units shares one point of the cycle, half
       the cycle for setup and 20 ps after the clock for hold. Block ports
       keep the block's budget, the reset has 500 ps for its tree, and every
       port has a driving cell and a load. Every timing summary judges setup
       and hold at both corners. A path that crosses a unit from port to port
       has no time under these budgets, which is why most of the units that
       miss them before placement fail (README, Known issues).
     - ``make pnr-sta`` for every unit, ``make synth-full`` (the whole block
       with its own port budgets), ``make pnr``.
