Seablite-DPD adaptation description
===================================

One adaptation engine serves the four chains in turn. For the selected chain
it captures the actuator output ``z`` together with the observation receiver
output ``y``, aligns ``y`` to ``z``, forms the least-squares normal equations
of the postdistorter with exact accumulators, solves them in 18-bit block
floating point, damps the update, writes the tables of the new coefficients
into the shadow bank and commits them. A verify capture before and after the
commit decides whether the new tables stay or are rolled back.

This document specifies the engine exactly where a test compares bits
(capture buffers, accumulators, table contents) and by tolerance where it
does not (alignment estimates, the solver).

Iteration
---------

.. list-table::
   :header-rows: 1

   * - Step
     - What happens
     - Budget (cycles)
   * - select
     - ``m_obs_sel`` names the chain, then the engine waits ``SETTLE`` cycles
     - ``SETTLE`` + 2
   * - capture
     - 2,731 beats of ``z`` and ``y`` written in the same cycles
     - 2,756 a try
   * - align
     - integer delay, fraction, gain and DC
     - 15,000
   * - correlate
     - Gram pass over the 7,680-sample window, 22 cycles a sample
     - 169,200
   * - solve
     - conversion to block floating point, loading, Cholesky, substitutions
     - 7,000
   * - refine
     - preconditioned conjugate gradient with exact products
     - 22,400 for 12 steps
   * - generate
     - 8 tables x 65 points, clamp, shadow write
     - 2,000
   * - verify before
     - capture of 1,454 beats of ``x`` and ``y``, gain and DC, error and
       steadiness sums over 4,096 samples at 2 cycles a sample
     - 14,500
   * - commit
     - swap at beat counter plus ``COMMIT_LEAD``, then ``SETTLE`` cycles
     - ``COMMIT_LEAD`` + ``SETTLE`` + 8
   * - verify after
     - as verify before, on the new tables
     - 14,500
   * - decide
     - keep, or swap back and restore the previous coefficients
     - 210, or 210 + ``COMMIT_LEAD`` with the swap back
   * - total
     - target 250,000
     - 248,728 at the reset settings with a rollback

Each step meets its figure in the three iterations of ``loop_review_budget``
(``SETTLE`` and ``COMMIT_LEAD`` at reset, one try of each capture, and all 12
refinement steps in the first two). In those iterations correlate takes
169,123 cycles, the 12 refinement steps 22,301, decide 202, or 272 with the
swap back, and a whole iteration 240,726 to 244,872.

Capture
-------

Buffers
~~~~~~~

The ``z`` buffer holds 2,731 words of 96 bits (one actuator output beat of the
chain, packed as on ``m_dac_data``) and the ``y`` buffer 2,731 words of 84 bits
(one observation beat, three samples of 14-bit I and Q, lane 0 in the low 28
bits, I below Q). Word ``w`` of both buffers is written in the same cycle, so
sample ``3w + l`` of ``z`` and of ``y`` left the block and arrived at it in the
same cycle. In verify mode the ``z`` buffer holds the actuator input ``x`` of
the same beats instead (the beat that reaches ``m_dac_data`` in that cycle,
before the actuator), so ``x`` and ``z`` share a time base.

The buffers hold the last capture, whether it was kept or discarded, until
the next capture writes them. A ``y`` word of a capture cycle in which
``s_axis_obs_tvalid`` was low holds the ``s_axis_obs_tdata`` of that cycle,
as any other word does. A verify capture writes words 0 to 1,453 only,
so the later words still hold the main capture.

Discard rules
~~~~~~~~~~~~~

A capture is discarded, and the counter of its first reason incremented, when:

.. list-table::
   :header-rows: 1

   * - Reason
     - Rule
   * - TDD
     - a captured beat of the chain had ``m_dac_valid`` low, or a beat of a
       verify capture passed the actuator in bypass
   * - observation
     - ``s_axis_obs_tvalid`` was low in a capture cycle
   * - clipping
     - more than ``CLIP_MAX`` feedback samples have I or Q at -8192 or 8191
   * - low power
     - the mean ``|z|^2`` is below ``LOW_POWER``, taken as the sum over the
       capture shifted right by 13 for a main capture and by 12 for a
       capture shorter than 2,048 beats (the verify capture)

The first reason is the rule that fires at the earliest captured beat, and
the clipping rule fires at the beat that takes the count above ``CLIP_MAX``.
Rules that fire at the same beat are taken in the order of the table, and
low power counts only when no other rule has fired. For example, observation
valid low at beat 700 and a TDD gap at beat 701 count in ``DISCARD_OBS``.

A beat passes the actuator in bypass when ``ACT_CTRL`` bypass of the chain
is set in the cycle that gives the beat its name. After a write at ``C``
that sets bypass, this holds for the beats named ``C + 1`` or later. We discard these
captures because the verify compares ``y`` with ``x``, and a bypassed output
matches ``x`` whatever the tables hold, so the verify would keep any tables.
They are counted in ``DISCARD_TDD``. A main capture in bypass is valid, but
its iteration rolls back unless bypass is cleared before the verify
captures. A chain is therefore initialised, or loaded and taken out of
bypass, before its first iteration.

A discarded capture is retried after the hold-off in ``RETRY[31:16]``, at
most ``RETRY[3:0]`` times in all, after which the chain is marked skipped for
this round.

Alignment
---------

Integer delay
~~~~~~~~~~~~~

Envelopes are rounded to 16 bits: ``ez(n) = (|z(n)|^2 + 2^14) >> 15`` and
``ey(n) = (|y(n)|^2 + 2^11) >> 12``, both saturated to 65,535. The
cross-correlation

``R(d) = sum over n = 0..2047 of ez(n)·ey(n + d)``, for ``d = -1 .. 257``,

is computed exactly (``ey(-1)`` counts as zero). The peak ``d*`` is the lag of
the largest ``R``, the smallest lag on a tie. Alignment fails when ``d*`` is
-1 or 257, or when ``16·259·R(d*) < ALIGN_RATIO·sum of R(d)`` over all lags.

Fraction
~~~~~~~~

With ``r0 = R(d* - 1)``, ``r1 = R(d*)`` and ``r2 = R(d* + 1)``, the parabola
vertex is ``delta = (r0 - r2) / (2·(r0 - 2·r1 + r2))``, computed as a 16-bit
fraction ``q = min(floor(|r0 - r2|·2^15 / |r0 - 2·r1 + r2|), 2^15)`` with the
sign of ``(r0 - r2)·(r0 - 2·r1 + r2)`` and ``q = 0`` when the denominator is
zero. The delay is ``D = d* + delta``, split into ``D_int`` (0 to 255) and
``mu = D - D_int`` in [0, 1) as a 16-bit fraction. A ``D_int`` outside 0 to
255 fails the delay search, even after a passing peak test (``D_int`` = 256
when ``d*`` = 256 and ``delta`` is not negative).

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

``y'(n)`` estimates ``y(n + D)`` by four-tap cubic Lagrange interpolation over
``y(n + D_int + k)``, ``k = -1 .. 2``. Samples outside the capture read as
zero. The coefficients are computed once per
capture from ``mu`` (``t = mu / 2^16``):

.. list-table::
   :header-rows: 1

   * - Tap ``k``
     - Coefficient
   * - -1
     - ``-t(t - 1)(t - 2)/6``
   * - 0
     - ``(t + 1)(t - 1)(t - 2)/2``
   * - 1
     - ``-(t + 1)t(t - 2)/2``
   * - 2
     - ``(t + 1)t(t - 1)/6``

Each coefficient is held as an 18-bit value in Q2.16 and is readable. The
taps go through intermediate roundings, and a run of ``sbd_align_taps`` over
all 65,536 values of ``mu`` puts a held tap at most 0.5018 LSB from its exact
value. For 205 of these values one or two taps are one LSB off the nearest
Q2.16 value, which is the value the adaptation model holds. The
interpolated sample keeps two fractional bits of the feedback counts,
``y'(n) = (sum of h_k·y(n + D_int + k) + 2^13) >> 14`` per part, as an 18-bit
value.

Gain and DC
~~~~~~~~~~~

``G`` and ``d`` minimise ``sum |y'(n) - G·z(n) - d|^2`` over the 4,096 samples
``n = 8 .. 4103``, from the exact sums of ``z``, ``y'``, ``|z|^2`` and
``conj(z)·y'``. ``G`` is held with 18-bit parts in Q2.16, in units of ``y'``
counts per ``z`` count, and ``d`` with 18-bit parts in ``y'`` counts. The
reader needs ``1/G``, which is held as ``W`` with 18-bit parts and a shift
``S``, so that ``W·2^-S`` estimates ``1/G``, with ``S`` chosen so the
larger part of ``W`` lies in [2^15, 2^16). The three values are computed
with the shared divider and are checked against a float64 fit of the same
samples (relative error below 2^-12, and for ``d`` at most one count where
that is larger).

The alignment fails when the held ``G`` has ``|G| < 1/8`` (``|G|^2`` below
2^26 in Q2.16 units), which includes a fit of zero. Below this bound the 16
fractional bits of ``G`` cannot give ``1/G`` to 2^-12, and an iteration on a
wrongly scaled ``ỹ`` would change the gain of the chain rather than its
distortion. A receiver that gives no signal, or one more than about 18 dB
below the actuator output, therefore raises ``ALIGN_FAIL`` just as a failed
delay search does. For every gain that passes, ``S`` lies in 12 to 17.
For example, ``|G| = 1/8`` gives ``S = 12`` and a gain close to 2 in both
parts gives ``S = 17``.

``ALIGN_DELAY`` and the Farrow coefficients are updated when the delay
search passes, and ``G``, ``d``, ``W`` and ``S`` together when the gain
check passes as well. After a failed gain check the block therefore reads
back the new delay with the fit of the last alignment that passed, or zero
when none has.

Aligned reader
~~~~~~~~~~~~~~

The reader streams ``(z(n), ỹ(n))`` pairs under valid/ready, where

``ỹ(n) = clamp18(((y'(n) - d)·W + 2^(S-1)) >> S)``

with an exact complex product and the rounding applied per part. ``ỹ`` is
then in ``z`` counts (Q2.15, full scale 1.0 = 32,768). Given the values of
``D_int``, the Farrow coefficients, ``d``, ``W`` and ``S`` read back from the
block, the reader output is exact.

Correlation engine
------------------

Basis
~~~~~

For each table ``t`` with taps ``(m_t, l_t)`` the basis has three columns
``u_(t,p)(n) = ỹ(n - m_t)·a(n - l_t)^p``. The lowest-numbered table on each
data tap uses ``p = 0, 1, 2`` and every other table on that tap uses
``p = 1, 2, 3``. A table whose ``(m, l)`` pair repeats that of a
lower-numbered table is masked. Column ``3t + j`` holds the ``j``-th order of
table ``t``.

Magnitudes and products are integers in Q2.15:

- ``a(n) = min(isqrt(ỹ.I^2 + ỹ.Q^2), 2^17 - 1)`` (floor square root)
- ``a2 = min((a·a + 2^14) >> 15, 2^17 - 1)``, ``a3 = min((a2·a + 2^14) >> 15, 2^17 - 1)``
- ``u = clamp18((ỹ·a^p + 2^14) >> 15)`` per part, with ``a^p`` one of 1,
  ``a``, ``a2``, ``a3`` (``p = 0`` gives ``ỹ`` itself)

Sums
~~~~

Over the window ``W`` of the 7,680 samples ``n = 8 .. 7687``:

- ``e(n) = clamp18((sum over j of u_j(n)·c_j - z(n)·2^14 + 2^13) >> 14)``,
  with the current coefficients ``c`` (18-bit Q4.14 parts), where the sum
  leaves out the columns of masked tables
- ``A_ij = sum over W of conj(u_i(n))·u_j(n)`` for ``i <= j`` (300 entries)
- ``b_i = sum over W of conj(u_i(n))·e(n)``
- ``Ee = sum over W of |e(n)|^2`` and ``Ez = sum over W of |z(n)|^2``

Every sum is exact. Real and imaginary parts are 50-bit two's complement, so
no lane order can change a bit. For a masked table the three rows and
columns of ``A`` are zero except the diagonal, which is ``7680·2^30``, and
its ``b`` entries are zero.

Solver
------

The solver scales ``A`` symmetrically by powers of two so that every
diagonal entry has the same exponent, rounds the result to 18-bit mantissas,
adds ``LOADING`` mantissa steps of the largest diagonal entry to the
diagonal, and factors it as ``L·L^H`` with one complex MAC and one pipelined
reciprocal square root. A pivot that is not positive aborts the iteration
with ``PIVOT_FAIL`` and leaves tables and coefficients untouched. Forward and
back substitution give the first solution ``x0`` of ``A·dc = b``. Every solve
clears ``x0`` when it starts, so after a pivot failure both ``x0`` and ``dc``
read back as zero rather than as the previous solution or a partial one.

Refinement
~~~~~~~~~~

The refinement runs preconditioned conjugate gradient on the loaded system

``(A + lambda_r·S^-2)·dc = b``, with ``lambda_r = REFINED_LOADING·2^-15``,

for ``REFINE`` steps or until the residual norm falls below
``REFINE_THRESHOLD``. ``S`` is the diagonal of the column scales
``s_i = 2^-h_i`` that the solver picks when it loads ``A``, with
``A_ii·2^(-2·h_i)`` in [1, 4). In the column-scaled coordinates of the
factor, ``y = S^-1·dc``, the system reads ``(S·A·S + lambda_r·I)·y = S·b``,
so every column carries the loading that ``LOADING`` gives the factor, and
with equal settings the refinement converges to the float64 solution of the
loaded system that the factor approximates. The preconditioner is the
factor, as for the first solve. A ``REFINED_LOADING`` of zero refines ``A``
alone and converges to the unloaded least-squares solution.

The loading term is ``lambda_r·S^-2`` rather than ``lambda_r·I`` because one
loading in unscaled coordinates would load columns whose powers lie up to 64
times apart very unevenly, and it misses -60 dB on about half of the
matrices at condition number 1e6 (design review). The refinement keeps its
vectors unscaled and adds the term exactly, as below, which solves the same
system as a refinement in the scaled coordinates.

Residuals and products are exact. The correlation engine returns
``b·2^F - A·V`` for ``V = x0·2^F`` and ``A·V`` for the direction ``V = p``,
both from the unscaled accumulators. The solver gives each result entry 15
more fraction bits and adds the loading term of its column:

``q_i·2^15 = (A·V)_i·2^15 + REFINED_LOADING·V_i·2^(2·h_i)``

for the product, and subtracts the same term for the residual. The term is
an 8-bit product and one shift by twice the column shift, so the sum is
exact for every ``h_i``. These loaded results are the values that the unit
bench compares with the model (``loaded_product`` and ``loaded_residual``).

``LOADING`` and ``REFINED_LOADING`` are taken in the first cycle of solve,
the column shifts are formed from the diagonal as the load starts, and all
of them are held until the solve ends. A write to either register during
solve or refine therefore takes effect at the next iteration.

The unrefined error ``|x0 - x_final| / |x_final|`` is reported.

The pending coefficients are ``c_pending = c - (MU / 2^15)·dc``, rounded to
the nearest Q4.14 step with halves rounded up, then saturated to 18 bits.
They become current only when their swap is requested, and the previous
current vector is kept for rollback. A stop before the commit discards them.

The first solve agrees with a float64 solution of the same scaled
and loaded system to within ``kappa·2^-15`` relative norm error, where
``kappa`` is the condition number of that system, because the 18-bit
mantissas of ``A`` alone allow about ``kappa·2^-17``. With
``REFINED_LOADING`` at zero, the refined solution agrees with the float64
solution of ``A·x = b`` to -60 dB for every condition number up to 1e6.
With a refined loading above zero it converges to the float64 solution of
the loaded system instead. The refinement stops early when ``r^H·z`` has fallen below
``REFINE_THRESHOLD·2^-32`` times its value at ``x0``. A diagonal entry of ``A``
that is zero or negative before loading counts as a pivot failure.

The unit bench (``make test``, case ``unit_solver``) measures the relative
norm error after 12 refinement steps on random matrices with column powers
up to 2^12 apart. The target is met at zero refined loading against the
float64 solution of ``A·x = b``, where the factor is loaded by 4. At the
reset loadings (8 for both the factor and the refinement) the reference is
the float64 solution of the loaded system. The unrefined error is that of
``x0`` against the same reference.

.. list-table::
   :header-rows: 1

   * - Condition number
     - ``REFINED_LOADING`` 0, refined
     - ``REFINED_LOADING`` 0, unrefined
     - Reset loadings, refined
     - Reset loadings, unrefined
   * - 1e2
     - -151.5 dB
     - -62.7 dB
     - -152.0 dB
     - -62.2 dB
   * - 1e4
     - -140.3 dB
     - -33.4 dB
     - -143.2 dB
     - -37.3 dB
   * - 1e6
     - -93.1 dB
     - -0.5 dB
     - -114.3 dB
     - -4.9 dB

Each refinement step runs five passes over the 24 entries (the lengths of
``q``, ``p^H·q``, the updates of ``x`` and ``r``, ``r^H·z`` and the new
direction ``p``), besides one correlator request and one pair of
substitutions. A pass issues one entry a cycle into a 16-stage pipeline in
which every shift and saturation, every normalisation and every product has
its own stage, so it takes 40 cycles. The correlator loads the vector of its
request from a registered read port of the solver, one entry a cycle, and
addresses each entry a cycle before it captures it, so the register costs
the request no cycle. The unit bench
(``python3 dv/unit/solver/run.py``) measures 1,886 cycles a step with its
360-cycle correlator, of which about 200 are the passes and most of the rest
are the substitutions.

The first step also forms ``r = b - A·x0`` with a correlator request of its
own and writes it with a length and an update pass, which is why it takes
about 620 cycles longer than the others on the closed-loop bench (1,809
cycles a step). Every step but the last ends with the substitutions and
``r^H·z`` of its new residual, and the early exit is tested there, so an
exit never leaves partway through a step. An exit after ``k`` steps gives
the solution of ``REFINE = k``, but solve takes about 1,280 cycles longer,
because the last step by ``REFINE`` skips those substitutions.

Loading after reset
~~~~~~~~~~~~~~~~~~~

The Gram matrix of a real capture can be far worse conditioned than 1e6
(about 2e9 unscaled on the bench PA with the reset tap set, and about 3e8
after the column scaling). Its unloaded least-squares solution is then very
large along the near-null directions, and coefficients that follow it reach
the 18-bit limit. Tables built from them are many times worse than the ones
in use, so a loop that refines ``A`` alone rolls back most of its iterations
once it has converged. The loading keeps those directions small, which is
why the refinement must solve a loaded system in the loop.

The same directions decide whether the 18-bit factor exists. In the 96
solves of the closed-loop bench that we logged, the smallest eigenvalue of
``S·A·S`` lies between 0.004 and 0.006 mantissa steps. Rounding the entries
to Q2.15 moves it to between -0.12 and -1.98 steps, so the rounded matrix is
indefinite in every solve and only the loading makes it positive definite.
The factor then loses a few more steps to the rounding of its own entries
(in the model, ``U^H·U`` differs from the loaded matrix by up to about 4.5
steps in an entry). For example, the unit bench matrix at condition number
1e6 keeps a smallest eigenvalue of 1.95 steps after rounding and a loading
of 2, yet its factor fails in row 23.

A loading of 2 leaves too little margin. With it, eight iterations of
``loop_adapt`` end the seventh iteration of chain 2 in ``PIVOT_FAIL``. The
rounded matrix of that solve has a smallest eigenvalue of 0.02 steps with
its loading, and the pivot of row 21 comes out at -11.1 steps. The
adaptation model gives the same failure from the accumulators of that
solve. It also matches every loaded mantissa and every factor entry of the
96 logged solves (64 at a loading of 2 and 32 at 8), so the factor
arithmetic is not at fault.

We chose the reset values of ``LOADING`` and ``REFINED_LOADING`` on the
Gram matrices of the closed loop (``python3 dv/unit/solver/loading_sweep.py``).
With ``--gram`` it reads the solver log that ``loop_adapt`` writes (the
accumulators, the loaded mantissas, the factor and the outcome of every
solve), checks the model against it and factors every matrix again at other
loadings. The bench figures below come from the 64 solves of two runs at a
loading of 2. With ``--model`` it runs the four chains of ``loop_adapt`` in
the NumPy loop model, eight iterations from identity tables under the verify
rule at the reset margin, with the 18-bit factor of the model and the
float64 solution of the loaded system in place of the refinement, for four
seeds (128 iterations a loading). Both registers take the same value in
every row. The error of ``x0`` against the loaded solution is for the
float64 substitutions of the model factor.

.. list-table::
   :header-rows: 1

   * - ``LOADING`` and ``REFINED_LOADING``
     - Factor failures, bench and model
     - Smallest eigenvalue of the rounded loaded matrix, bench and model
     - Smallest pivot, bench and model
     - Largest error of ``x0``, bench
     - Worst ACLR of the model after 4 and 8 iterations
   * - 1
     - 45 of 64, 95 of 128
     - -0.98, -0.87 steps
     - -132, -6,717 steps
     - none (most factors fail)
     - -30.41, -30.61 dBc
   * - 2
     - 1 of 64, 0 of 128
     - 0.02, 0.19 steps
     - -11.1, 8.0 steps
     - +9.4 dB
     - -45.58, -45.23 dBc
   * - 3
     - 0, 0
     - 1.02, 1.06 steps
     - 11.5, 10.7 steps
     - +2.9 dB
     - -45.61, -45.23 dBc
   * - 4
     - 0, 0
     - 2.02, 2.20 steps
     - 14.3, 15.9 steps
     - -3.0 dB
     - -45.63, -45.24 dBc
   * - 8
     - 0, 0
     - 6.02, 5.85 steps
     - 25.0, 25.1 steps
     - -14.2 dB
     - -45.65, -45.32 dBc
   * - 16
     - 0, 0
     - 14.02, 14.18 steps
     - 43.2, 43.2 steps
     - -18.0 dB
     - -45.67, -45.54 dBc
   * - 32
     - 0, 0
     - 30.02, 29.92 steps
     - 74.7, 74.4 steps
     - -23.7 dB
     - -45.57, -45.71 dBc

No loading from 2 to 32 rolled back an iteration after the fourth in the
model. Every loading from 3 up factors all these matrices, but at 3 and 4
the rounded matrix keeps only 1 to 2 steps, which is less than the factor
can lose to its own rounding. The reset value of both registers is
therefore 8. It leaves at least 6 steps of eigenvalue and 25 steps of pivot
on every matrix of the bench and the model, costs no ACLR in the model (2
to 32 lie within 0.1 dB of one another after four iterations, and 64 is
0.3 dB worse at -45.36 dBc), and brings the first solve from +9.4 dB to
-14.2 dB of the loaded solution. A refinement of ``A`` alone under a factor
loaded by 8 rolled back 111 of the 128 model iterations and left the worst
ACLR at -43.70 dBc.

With equal loadings the factor approximates the very system that the
refinement solves, which makes it a close preconditioner. A mismatch costs
steps: at condition number 1e6 the unit bench reaches -114.3 dB in 12 steps
at the reset loadings and -113.0 dB with the factor loaded by 4, but only
-43.6 dB with the factor loaded by 2 and the refinement by 64. On the
closed-loop bench, eight iterations per chain at the reset settings rolled
back no iteration and left the ACLR at -46.05 dBc or better on every chain
and side after four iterations, and at -45.11 dBc or better after eight
(``loop_adapt``). Every iteration took 231,696 to 233,502 cycles.

``UNREFINED_ERR`` reads between 0.06 and 0.18 in the iterations of
``loop_adapt`` (3,765 to 11,528), against 0.24 to 1.0 at a loading of 2.
The loaded system of a real capture stays ill conditioned, and the 18-bit
first solve is allowed an error of ``kappa·2^-15``, which can exceed one.
The register is a measure of the solver, not of the health of the loop.

Table generator
---------------

For chain shift ``s`` the index points are ``u_i = i·2^(-6-s)`` of full-scale
power, ``i = 0 .. 64``, and their amplitudes come from a constant ROM:

- ``R64[i] = round(sqrt(i/64)·2^15)`` and ``R128[i] = round(sqrt(i/128)·2^15)``
- ``a_i = R64[i] >> (s/2)`` for even ``s``, ``a_i = R128[i] >> ((s-1)/2)`` for odd ``s``

With ``a2 = (a·a + 2^14) >> 15`` and ``a3 = (a2·a + 2^14) >> 15``, table
``t`` gets ``G_i = (S + 2^14) >> 15`` per part, where ``S`` is the exact sum in
Q29 of the table's terms: ``c_0·2^15``, ``c_1·a``, ``c_2·a2`` and ``c_3·a3``, of
which a table has orders 0 to 2 or 1 to 3 by the basis rule. When ``|G_i|^2 > GAIN_LIMIT^2`` the value is scaled
back onto the limit with a reciprocal square root, and the result must have
``|G_i| <= GAIN_LIMIT`` and lie within 2 LSB of ``GAIN_LIMIT·G/|G|``. Entries
``i = 0 .. 63`` are written as ``(G_i, G_(i+1) - G_i)`` into the shadow bank
of all three lanes. A masked table is written with zeros.

Commit, verify and decide
-------------------------

The swap is requested at the beat counter plus ``COMMIT_LEAD`` (at most 256)
under the capture hold rule of the design description (section Commit and
capture). Each verify capture stores ``x`` and ``y`` for 1,454 beats, which
holds the 4,096-sample window ``n = 8 .. 4103`` at the longest delay (the
last tap reads ``y(4103 + 255 + 2)``, sample 4,360). The capture is aligned
with the integer delay and fraction of the main capture, and gain and DC are
fitted over the same window as for a main capture. The error pass then reads
one pair ``(x(n), ỹ(n))`` every 2 cycles and forms

- ``E = sum |ỹ(n) - x(n)|^2`` and ``X = sum |x(n)|^2`` over the window, and
- for each of the 16 segments ``k = 0 .. 15`` of 256 samples
  (``n = 8 + 256k .. 263 + 256k``), ``g_k = sum conj(x(n))·(ỹ(n) - x(n))``
  and ``X_k = sum |x(n)|^2``.

``x`` has 16-bit parts and ``ỹ`` 18-bit parts, both in ``z`` counts, and every
sum is an exact integer (``E`` and ``X`` below 2^49, the parts of ``g_k``
below 2^42 and ``X_k`` at most 2^39).

Steadiness
~~~~~~~~~~

The rollback test compares two captures and assumes that the feedback gain
is the same in every sample of each. A gain step or a dropout of the
observation path inside a capture breaks that. The fit then finds a gain
between the two levels, and the error of the capture grows by the step
rather than by the tables. A step in the capture before the commit makes
``E_old`` large, so worse tables pass, and a step after the commit rolls good
tables back.

After the fit over the whole window, ``g_k/X_k`` is close to the gain of
segment ``k`` relative to the fitted gain, minus one. On steady feedback it
stays near zero, because the residual distortion of a converged loop is
nearly uncorrelated with ``x`` over 256 samples. A step of -1 dB in the middle
of the window gives about +6 % before the step and -6 % after it, and a
dropout of 20 beats inside one segment gives about -23 % there.

Segment ``k`` is unsteady when

``2^32·(Re(g_k)^2 + Im(g_k)^2) > (STEADY_RHO·X_k)^2``,

which is ``|g_k| > rho·X_k`` with ``rho = STEADY_RHO / 2^16``, evaluated
exactly. A capture with at least one unsteady segment is unsteady.
``STEADY_RHO`` = 0 turns the check off. The value is taken once, at the start
of the error pass of each try.

An unsteady capture is never compared, and it counts in
``DISCARD_UNSTEADY``. Before the commit it is discarded like a capture that
breaks a discard rule, so the next try follows after the hold-off in
``RETRY[31:16]``, and after the last try the chain is skipped as for any
verify capture that is still discarded then. After the commit the
iteration rolls back at once, as it does after a failed compare, without a
further try, and the chain is not skipped. The interface specification
gives the tables, status bits and ``ITER_CYCLES`` of each outcome (section
Engine access rules).

The threshold must pass steady captures of every set of tables that the
loop runs on, and the spread of ``g_k/X_k`` is largest on the identity tables
at the start of adaptation, where the PA compression in a segment depends
on the peaks it holds. In the model of the bench, the largest ``|g_k|/X_k``
of a steady capture stays below 0.005 once the loop has converged, but
reaches 0.040 on identity tables. A threshold set from the converged spread
alone would discard every verify capture of the first iteration, so the
chain would never adapt. The reset value of ``STEADY_RHO`` is 1.25 times
the largest value on identity tables, rounded up to a multiple of 2^-10,
which is 51/1024 = 0.0498 (3,264). A step of -1 dB in the middle of the
window still exceeds it by about 15 %. Software that starts from converged tables can
lower the threshold to about 0.01, which catches a step of -1 dB that
leaves 21 or more samples of the window at the other gain.

The check cannot tell a gain step from a gain that follows the drive level.
Tables far from the inverse of the PA, such as tables with a strong
compression term, move ``g_k/X_k`` with the power of each segment. In the
model, tables with ``E/X`` of -17 dB (a coefficient of order 2 at -12,000)
give a largest ``|g_k|/X_k`` of 0.027 to 0.095 per capture. After the commit
such tables roll back at once, which is the right outcome. Before the commit
they are the tables in use, so every try can be unsteady and the chain is
then skipped. Software that starts the loop from tables worse than the
identity tables raises ``STEADY_RHO``, or writes zero, for the first
iterations.

The tries of a verify step are shared by all reasons, so a try discarded
for TDD and one found unsteady each use one. An unsteady try has passed the
discard rules, so it counts in ``DISCARD_UNSTEADY`` alone, and
``DISCARD_OBS`` still means that the observation valid went low. Software
that sees ``DISCARD_UNSTEADY`` climb while the other counters stay at zero
is looking at gain steps or dropouts of the receiver, or at tables
compressed enough to read as unsteady. A verify-after try that follows a
discarded one is checked like the first. The interface specification gives
the register fields and the event timing.

Decide
~~~~~~

With ``E_old, X_old`` from the kept capture before the commit and
``E_new, X_new`` from the one after it, the unit rolls back when
``E_new·X_old > E_old·X_new·(1 + VERIFY_MARGIN / 2^16)``. It then swaps back
at a new point and restores the previous coefficients. A verify capture
that is still discarded after its last try rolls back too, and so does a
verify capture whose gain fails the check of the gain and DC fit, as it does
when the feedback holds only the receiver DC. Bypass that stays set through
every try of a verify capture therefore ends in a rollback. Whenever an
iteration ends without keeping the tables it generated, the shadow bank is
marked not loaded (interface specification, section Actuator tables).

Verify margin
~~~~~~~~~~~~~

A verify capture sees 4,096 samples, so two captures of the same tables
give different values of ``E/X``. Once the loop has converged, most of ``E``
is the residual distortion of the PA, which is concentrated on the signal
peaks, and the number and height of the peaks in a window of about 4 µs vary
a lot. The receiver noise at -70 dBFS lies about 17 dB below this floor. The
margin has to cover the spread, or converged iterations are rolled back at
random. With a 2,048-sample window, a margin of 0.05 rolls back 7 of the 16
iterations of the closed-loop bench.

We measured the spread in the NumPy model of the bench
(``python3 dv/tests/loop_verify.py --spread``). It uses the stimulus and PA
of the bench, a receiver with the bench's delay, gain, DC and noise, and the
table generator, alignment, reader and verify sums of the adaptation model.
The tables come from the float64 solution of the loaded system at a
``LOADING`` of 2, which is where the refinement converges at that loading.
The spread has not been measured at the reset loading of 8. Each chain is
adapted from identity tables for three iterations. Each of the next four
iterations then gives a set of tables that is held for 2,500 verify
captures at random points of the stimulus, each with its own receiver
noise. The ratio ``q = (E_2/X_2) / (E_1/X_1)`` of two captures is the
quantity that the rule compares with ``1 + VERIFY_MARGIN / 2^16``, and we
form it from 5,000 disjoint pairs per chain.

.. list-table::
   :header-rows: 1

   * - Chain
     - Index shift
     - ``E/X`` at convergence
     - Standard deviation of ``ln q``
     - ``q`` at 1 %, 99 %, 99.9 %
     - Largest ``q``
     - Pairs above the reset margin
   * - 0
     - 0
     - -41.5 dB
     - 0.126
     - 0.74, 1.33, 1.45
     - 1.60
     - 0.02 %
   * - 1
     - 0
     - -41.4 dB
     - 0.137
     - 0.72, 1.40, 1.49
     - 1.57
     - 0 %
   * - 2
     - 0
     - -41.6 dB
     - 0.121
     - 0.74, 1.37, 1.53
     - 1.79
     - 0.08 %
   * - 3
     - 1
     - -42.3 dB
     - 0.207
     - 0.63, 1.62, 1.87
     - 2.00
     - 1.42 %

The median of ``q`` is within 0.1 % of one on every chain, and ``ln q`` is
close to normal. Over the four chains together its standard deviation is
``sigma = 0.152``, against 0.204 with the 2,048-sample window. The spread
also depends on the tables. For single sets of tables, the standard
deviation ranged from 0.10 to 0.22.

The reset value of ``VERIFY_MARGIN`` is ``exp(3·sigma) - 1`` rounded up to a
multiple of 2^-8, which is 0.578 (37,888 in Q0.16). For a pair of captures
of unchanged tables, ``q`` exceeds it in 0.38 % of the pairs over all
chains, 0.03 % on chains 0 to 2 and 1.42 % on chain 3. Chain 3 spreads more
because its index shift of 1 sends every sample above half of full-scale
power to the last table entry, so its floor error is concentrated even more
on the peaks. Three standard deviations of chain 3 alone need a margin of
0.861, which the 16-bit field can hold. We keep the pooled rule, because a
margin of 0.861 would keep tables twice as bad on chains 0 to 2 in about
30 % of the iterations. The rule should be applied again when the verify
window, the receiver noise or the drive level changes.

With the same pairs standing for the noise of a verify, tables twice as bad
as the ones in use are kept in 2.9 to 4.5 % of the iterations on chains 0 to
2 and in 12.6 % on chain 3, and tables three times as bad in none of the
pairs on chains 0 to 2 and 0.10 % on chain 3.

The steadiness check costs nothing on steady feedback at the reset
threshold. Over the same 40,000 captures of converged tables the largest
``|g_k|/X_k`` was 0.0049 and over 4,000 captures of identity tables 0.039,
so no capture was discarded in either set (a false-discard rate below
0.003 % on converged tables and below 0.03 % on identity tables).

.. list-table::
   :header-rows: 1

   * - Tables
     - Captures
     - Largest ``|g_k|/X_k``, median, 99 %, largest
     - False discards at ``STEADY_RHO`` = 0.0498
   * - identity, chains 0 to 3
     - 4 x 1,000
     - 0.021, 0.034, 0.039
     - 0
   * - converged, chains 0 to 3
     - 4 x 10,000
     - 0.0019, 0.0036, 0.0049
     - 0

After convergence the tables themselves still change from one iteration to
the next, because every main capture sees a different set of peaks. In the
model, the true error of the new tables differs from that of the old ones by
13 to 16 % rms (each averaged over 16 captures), with the largest change
+36 %. Changes of this size lie within the spread of a single verify pair, so
the verify step keeps them. With the reset margin, the model rolled back 1 of
240 iterations after convergence (``python3 dv/tests/loop_verify.py
--follow``). Note that the model uses the float64 solution of the loaded
system instead of the refined one. It reaches the same ACLR as the bench
(about -46 dBc).

With the refined loading at zero, the refinement converges to the unloaded
solution instead. In ``verify_refined_tables`` (six single iterations on
chain 0) with a refinement of ``A`` alone, every iteration after the second
drove some coefficient parts into saturation at -2^17, and three of these
four sets of tables were 31 to 57 times worse than the old ones in the
model. The verify rolled them back, as it should. At the reset refined
loading the same case keeps all six iterations, the new tables are at most
1.3 dB worse than the old ones in the model, and the largest coefficient
part is 35,661.

Sequencer
---------

The sequencer runs the steps above for each enabled chain in round-robin
order. Its modes are idle, a single iteration on one chain, and continuous.
Continuous mode starts with the lowest chain of the mask.
Initialise writes the tables of the current coefficients into the shadow
bank, swaps, then writes the new shadow bank, so both banks end equal and
the active bank is never written. A stop request takes effect at the next
step boundary. The exceptions are three waits that can be long: the wait for
the chain to be quiet before a capture try and the wait at the start of
generate for a pending commit of the chain to pass, both of which a software
commit can stretch to 2^31 - 1 beats (about 6.5 s), and the hold-off between
capture tries. A stop ends any of these waits at once, and a try that was
waiting never starts. Before the commit the busy bit of ``SEQ_STATUS`` then
reads clear from cycle ``C + 3`` after a stop written at ``C``, and a
software commit stays pending and swaps at its own point. A stop before the
commit discards the pending coefficients, and a stop after the commit rolls
the iteration back. A stop that arrives in decide also rolls back once the
compare has finished, even when the compare would keep the new tables. A
change of mask or mode applies from the next chain selection.

An iteration never changes its chain, whatever is written to ``SEQ_CTRL``
while it runs. When a continuous iteration ends and the mode reads single,
the engine runs one single iteration on the chain field of that cycle and
then goes idle, and a single iteration always ends in idle, whatever the mode
then reads.

Units
-----

``sbd_engine`` sits beside the chains in ``sbd_dpd``. Its select unit picks
the streams and settings of the chain in work and delays the actuator input
``x`` by the actuator latency, so that ``x`` meets the ``z`` beat of the same
input beat at the capture. The engine, the capture unit and the solver
contain only instances and wires, so all of their logic is in the layout
units of their leaves. The modules are listed below, indented under the
module that instantiates them.

.. code-block:: text

   sbd_engine                     adaptation engine
     sbd_engine_select            chain select, x delay, correlator requests
     sbd_engine_regs              engine registers and chain gain limits
     sbd_sequencer                step machine
       sbd_sequencer_record       verify sums, cycle count, skips, swap point
         sbd_verify_compare       exact rollback test
     sbd_coef_store               current and previous coefficients
     sbd_capture                  capture, alignment, aligned reads
       sbd_capture_ctrl           beat counters, read mode, buffer ports, readback
       sbd_capture_rules          write pipeline, power sum, discard rules
       sbd_ram_sp                 z buffer, y buffer (x2)
       sbd_stream                 sample stream of one buffer (x2)
       sbd_align                  alignment
         sbd_align_ctrl           run control, peak test, fraction
         sbd_xcorr                envelope cross-correlation and peak tracker
         sbd_align_taps           Farrow taps from mu
         sbd_divider              serial divider of the three divisions
         sbd_align_fit            gain, DC and reciprocal fit
           sbd_align_fit_sums     exact sums of the fit window
           sbd_align_fit_gain     numerator and denominator of G
           sbd_align_fit_result   G, d, W and S
       sbd_reader                 aligned reader with its skid buffer
         sbd_farrow               four-tap interpolator
     sbd_correlator               correlation engine
       sbd_corr_control           phases, settings, row steps and issue tags
         sbd_basis_rule           masked tables and order-0 tables of the taps
       sbd_corr_schedule          product schedule ROM
       sbd_corr_operands          sample slots and operand selection
       sbd_corr_basis             basis columns
         sbd_isqrt                floor square root
       sbd_corr_z_term            z term of e(n)
       sbd_corr_lanes             MAC lanes and lane sum
         sbd_corr_rotate          lane rotation and tag delay
         sbd_corr_lane            one MAC lane and its accumulators (x16)
         sbd_corr_tree            lane-sum adder tree
       sbd_corr_sums              e(n), VERIFY sums, product-mode row sums
       sbd_corr_steady            segment sums and steadiness test of VERIFY
       sbd_corr_readback          accumulator readback
     sbd_solver                   block-floating-point solver
       sbd_solver_ctrl            Cholesky and substitution steps
       sbd_solver_load            scaling and rounding of A and b
       sbd_ram_1r1w               matrix RAM
       sbd_solver_vec             vector file of the substitutions
       sbd_solver_cache           operand stage, row cache and sum buffer
       sbd_solver_mac             complex MAC
       sbd_rsqrt                  pivot reciprocal square root
       sbd_solver_update          damped update and x0 readback
       sbd_solver_refine          conjugate-gradient refinement of the loaded system
         sbd_solver_refine_ctrl   step order and scalar arithmetic
         sbd_solver_pass          vector passes
           sbd_solver_pass_core   vectors x, p and r, stage control, write-back
           sbd_solver_pass_scale  operand scaling
           sbd_solver_pass_mul    the four products
           sbd_solver_pass_sum    increments, sums, inner product term
       sbd_solver_route           shared ports, MAC result decode, pivot rounding
     sbd_tablegen                 table generator
       sbd_tablegen_terms         run control and order terms
         sbd_basis_rule           masked tables and order-0 tables of the taps
         sbd_sqrt_rom             amplitude ROM
       sbd_tablegen_norm          G and |G|^2 of a point
       sbd_rsqrt                  reciprocal square root of the clamp
       sbd_tablegen_clamp         clamp and entry write

Every ``sbd_rsqrt`` holds its seed ROM ``sbd_rsqrt_seed``. The solver units
share four small helpers, which the tree leaves out: ``sbd_solver_len``
(signed length), ``sbd_solver_norm`` (normalisation), ``sbd_solver_shift``
(saturating shift) and ``sbd_solver_exp_min`` (smallest exponent of a vector
file). The correlator control and the table generator share the basis rule
of the taps, ``sbd_basis_rule``, so both agree on the masked and order-0 tables. The
correlation lanes, the correlation sums and the pass core keep their arrays
in ``sbd_ram_1r1w`` as well. ``sbd_corr_schedule``,
``sbd_sqrt_rom`` and ``sbd_rsqrt_seed`` are generated by the scripts in
``dv/gen`` and must not be edited by hand.

Size parameters
~~~~~~~~~~~~~~~

As in the chain, a few modules take size parameters, so that a reduced copy
can be laid out as a unit of its own. The engine instantiates them at their
defaults, and only the defaults are simulated and shipped.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Sets
   * - ``sbd_coef_store``
     - ``CHAINS``
     - 4
     - chains whose coefficients are held
   * - ``sbd_xcorr``
     - ``MACS``
     - 64
     - lags of one correlation pass, set through ``XCORR_MACS`` of
       ``sbd_align``, which also sets the number of passes (five at the
       default)

The layout units also reduce ``LANES``, ``COLUMNS``, ``SLOTS`` and
``ENTRY_W`` of ``sbd_corr_operands`` and the vector length ``N`` of
``sbd_solver_pass_core``.
