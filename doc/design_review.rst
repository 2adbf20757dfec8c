Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan later added
the last four rows. Each row gives the failing case, its severity, the fix
now in the specification, and the test or run that covers it. Test names are
the case names of ``make test``.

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
   * - The refinement converged to the unloaded least-squares solution, which
       is very large along the near-null directions of a real Gram matrix.
       After convergence coefficient parts reached the 18-bit limit, and 7 of
       the 12 later iterations of ``loop_adapt`` rolled back.
     - Target missed
     - The refinement solves ``(A + lambda_r·S^-2)·dc = b`` with the new
       register ``REFINED_LOADING``, whose reset value equals that of
       ``LOADING``. Zero refines ``A`` alone.
     - ``loop_adapt`` (eight iterations per chain, ``kept_after_convergence``
       with at most one rollback per chain after the fourth), and
       ``unit_solver`` at the reset refined loading.
   * - One loading in unscaled coordinates loads columns whose powers lie up
       to 64 times apart very unevenly, and missed -60 dB in 21 of 40
       matrices at condition number 1e6.
     - Target missed
     - The loading is applied in the column-scaled coordinates of the
       factor. Each correlator result gets 15 more fraction bits and the term
       ``REFINED_LOADING·V_i·2^(2·h_i)``, so the loaded products stay exact.
     - ``unit_solver``: every loaded correlator result against the model bit
       for bit, and -60 dB at 1e6 at zero refined loading.
   * - A write to ``LOADING`` or ``REFINED_LOADING`` during solve or refine
       would load the factor and the refinement differently within one
       solve.
     - Target missed
     - Both loadings are taken with the column shifts in the first cycle of
       solve and held until it ends.
     - ``settings_solve`` for ``LOADING``, and the closed-loop loading
       cases (``loop_loading``) for both registers.
   * - The solver's solution read port was combinational (a 24-way select, a
       shift and a saturation), the solver's worst path before placement, and
       after a pivot failure the ``dc`` items held partial substitutions.
     - Timing, wrong data read
     - The port is registered and the register block addresses it a cycle
       ahead. ``dc`` reads zero after a pivot failure, as ``x0`` does.
     - ``unit_solver`` (``dc`` and ``x0`` zero after a pivot failure),
       ``adapt_solution`` and the register cases of memory 6.
   * - A gain step of the observation path inside the verify capture before
       the commit raised ``E_old``, so tables that the model finds 3.1 times
       worse were kept and driven to the DAC. A wider margin is no fix, as
       at ``1 + margin = 2.4`` such tables pass 19 % of the time.
     - Data corruption
     - Each verify capture covers 4,096 samples, and the error pass sums
       ``g_k = conj(x)·(ỹ - x)`` and ``X_k = |x|^2`` over 16 segments of 256.
       A segment with ``|g_k| > rho·X_k`` (``STEADY_RHO``) makes the try
       unsteady. It is retried before the commit and rolled back at once
       after it.
     - ``loop_guard_feedback_step``, the ``steady_*`` closed-loop cases
       (steps of -1 dB and -10 dB and dropouts at the start, middle and end
       of each verify capture, a short dropout, a step after the commit,
       every try unsteady, software tables 2 and 3 times worse), and
       ``unit_correlator`` (verdicts on either side of the threshold, exact
       against the model).
   * - The chain with index shift 1 needed a verify margin of 1.40 for three
       standard deviations of its spread, which ``VERIFY_MARGIN`` cannot
       hold, so converged tables on that chain were rolled back at random.
     - Target missed
     - The 4,096-sample window narrows the spread. Re-measured with the
       loaded solution on every chain setting of the bench, three standard
       deviations of that chain need 0.861, and the reset margin is 0.578
       from the pooled spread.
     - ``loop_verify`` (``--spread`` in the model), ``loop_adapt``.
   * - A steadiness threshold set from the spread at convergence alone
       (below 0.005) discards every verify capture of the identity tables,
       whose PA compression moves ``|g_k|/X_k`` up to 0.04, so a chain would
       never start to adapt.
     - Hang or target missed
     - The reset threshold is 1.25 times the largest value on identity
       tables, 0.0498, which a step of -1 dB in the middle of the window
       still exceeds. Software can lower it once the loop has converged.
     - ``loop_verify`` (``--spread``, false discards on identity and
       converged tables), ``loop_adapt`` from identity tables.
