Verification plan
=================

The block is verified against one NumPy reference model of the transmit
datapath (``dv/model/sbd_model.py``) and one of the adaptation engine
(``dv/model/sbd_adapt_model.py``), both written from the specification by
people who did not read the RTL. The SystemVerilog testbench
(``dv/tb/tb_top.sv``) plays a case folder into ``sbd_dpd`` and compares every
output cycle, every APB response and ``irq`` with the model. Every test starts
from random initial state with assertions on, and the bound checkers in
``dv/checkers`` run in every top-level test. ``make test`` runs all of it.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - Checker
     - Rules
   * - ``sbd_apb_checker``
     - APB4 response timing, no ``pready`` in reset, known read data
   * - ``sbd_axis_checker``
     - ``tready`` and ``m_dac_valid`` in and after reset, zero data when not valid
   * - ``sbd_actuator_checker``
     - no sample mixes two banks, swap exactly at the point, pending timing, no write to the active bank
   * - ``sbd_cfr_search_checker``
     - one allocation per stage and block, never a busy generator, busy window, enable per block
   * - ``sbd_cfr_cancel_checker``
     - 128 taps per allocation, no allocation on a playing generator, no pulse write while playing
   * - Testbench bound check
     - every output sample above the CFR bound is counted in ``CFR_RESID`` and ``CFR_DROP2``
   * - Unit checkers
     - stream handshakes and operation order of capture, correlation engine, solver and table generator

Top-level cases
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``stream_bypass_tdd``
     - bypass is an exact delay of 148 cycles through TDD gaps
   * - ``stream_identity``
     - identity tables loaded over APB, committed, bypass cleared, OFDM through
   * - ``stream_smooth_tables``
     - random smooth tables with several tables on one data tap
   * - ``stream_cfr_ofdm``
     - both CFR stages on NR-like OFDM with the bound check
   * - ``stream_full_scale``
     - full-scale and saturating input
   * - ``stream_random``
     - random beats with random ``tvalid``
   * - ``stream_throughput``
     - every chain valid on every cycle, output on every cycle
   * - ``dir_bank_swap``
     - swaps at every lane, late commits, far-future points
   * - ``dir_bypass_switch``
     - bypass switching in traffic and the tap, shift and bypass rules
   * - ``dir_tdd_cfr``
     - TDD gaps in the middle of pulses of both stages
   * - ``dir_isolated_peak``
     - an isolated peak lands within 4 LSB of the threshold
   * - ``dir_drops``
     - more peaks than generators, closer than a pulse, with exact drop counts
   * - ``dir_windows``
     - windows 1 to 4, peaks in every lane position, ties
   * - ``dir_overlap``
     - two allocated peaks seven samples apart leave residual samples, all counted
   * - ``dir_pulse_busy``
     - pulse writes at the edges of the busy window
   * - ``dir_table_traffic``
     - shadow-table writes in traffic, refused while a commit is pending
   * - ``dir_reset_traffic``
     - reset with pulses playing and a commit pending, then an APB and an AXI access in the first cycle
   * - ``dir_registers``
     - reset values, access types, strobes, unmapped addresses
   * - ``dir_counters_irq``
     - counter clears and status clears in the cycle of an event
   * - ``dir_act_edges``
     - index limit at shifts 0 and 7, tap sums at their clamp
   * - ``dir_enable_edges``
     - CFR enable boundaries of both stages and of the residual check
   * - ``dir_header_map``
     - every register read at the offsets of the C header, with its reset value
   * - ``cfr_target``
     - both CFR stages on 2 x 100 MHz OFDM, bit-exact, with PAPR and EVM
       measured apart in ``cfr_target_figures``
   * - ``cfr_overload_random_*``
     - dense random peak trains with TDD gaps, counters matched to the model
   * - ``cfr_overload_lanes``
     - the winning peak in every block offset while every generator is busy

Unit testbenches
----------------

The hardest units have their own testbenches, each compared with the
adaptation model: ``dv/unit/tablegen`` (every shift, clamps, repeated taps),
``dv/unit/capture`` (buffers, discard reasons, delay search, fraction, fit,
reader), ``dv/unit/correlator`` (exact sums for two lane rotations, product
modes) and ``dv/unit/solver`` (first solve against SciPy, pivot failure,
damped update).

Adaptation cases
----------------

The closed-loop bench (``dv/tb/tb_loop.sv``) puts four PA models and the
observation receiver model of the testbench description around ``sbd_dpd``.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``loop_baseline``
     - the PA and receiver models reproduce the NumPy baseline
   * - ``loop_adapt``
     - four iterations per chain in continuous mode, one chain initialised by
       command and one with index shift 1, ACLR against the target
   * - ``adapt_accumulators``
     - capture buffers, alignment and accumulators read back and matched
       bit for bit, two lane rotations identical
   * - ``adapt_solution``
     - first solve and refinement against SciPy, pending coefficients exact
   * - ``adapt_time``
     - cycles of one iteration with refinement on
   * - ``adapt_tap_sets``
     - three tables on one data tap, a masked pair and shift 1, bit for bit
   * - ``verify_captures_x``
     - the verify capture holds the actuator input, not its output
   * - ``commit_during_capture``
     - a software commit is held until the capture window has passed

Planned tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it must show
   * - Verify sees wrong tables
     - tables 0 and 1 on one data tap with a gain limit that clamps one of them: verify against ``x`` rolls the commit back
   * - Singular matrix
     - an all-zero or TDD-off capture is skipped, and without the low-power rule the pivot failure aborts cleanly
   * - Clipped feedback, delay of 255.5 samples, stop in every step
     - retries and skips, alignment at the longest delay, stops before and after the commit
   * - Resets
     - reset in every sequencer step, each interrupt source raised at the top level

Adaptation corner cases
-----------------------

``dv/tests/loop_corners.py`` runs the corner cases of the adaptation engine
in the closed-loop bench. Each case writes its own stimulus files and
receiver plusargs, reads back the engine state and compares it with the
adaptation model and with the rules of the adaptation description. The
engine interrupt sources are enabled, and every ``IRQ_STATUS`` read is also
matched against the ``irq`` pin.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``corner_singular``
     - an all-zero capture, a capture at -46 dBFS and a TDD transmit-off
       capture, one chain each. With ``LOW_POWER`` at its reset value the
       first two are discarded for low power and the third for TDD, three
       tries each, then ``SKIPPED`` and the chain's skip bit. With
       ``LOW_POWER`` at zero the zero capture fails alignment, the low-level
       capture is aligned and accumulated bit for bit and ends in
       ``PIVOT_FAIL``, and the TDD capture is still skipped. The
       coefficients read back as written, and both banks of the low-level
       chain still give the actuator output of the tables written. In
       continuous mode the sequencer moves past the skipped TDD chain to a
       finished iteration on the next one, and the skip field names only
       the TDD chain.
   * - ``corner_feedback``
     - the receiver overdriven by 10 dB: four tries, discarded for clipping
       one hold-off plus one capture apart, then skipped, and a single try
       when ``RETRY`` holds zero tries. In another iteration only the first
       try clips, and the retry is kept with no feedback sample at a rail.
       In the last, ``s_axis_obs_tvalid`` drops for 20 cycles inside the
       first capture, which is discarded for the observation reason and
       retried.
   * - ``corner_delay_255``
     - a loop delay of 255.5 samples: integer delay and fraction exact
       against the model on the read-back buffers and within 0.1 sample of
       the set delay in every iteration, exact accumulators, and the ACLR
       target of ``loop_adapt`` after four iterations of one chain
   * - ``corner_delay_256``, ``corner_delay_257``
     - loop delays of 256.3 and 256.6 samples: the peak at lag 256 gives a
       ``D_int`` of 256 and the peak at lag 257 is at the end of the
       search, and both end in ``ALIGN_FAIL``, as the model predicts from
       the read-back buffers, with the coefficients and banks unchanged
   * - ``corner_tdd_capture``
     - a 40-beat TDD gap inside a capture and a gap that is still running
       when the capture starts: one TDD discard each, a retry one hold-off
       later, and a kept ``z`` buffer equal to the model output over valid
       beats
   * - ``corner_rule_edges``
     - a constant drive whose capture mean is exactly ``LOW_POWER`` is kept
       and is skipped with ``LOW_POWER`` one higher, and a capture with
       exactly 18 samples at a rail is kept with ``CLIP_MAX`` at 18 and
       discarded with 17
   * - ``corner_verify_discard``
     - ``LOW_POWER`` raised during generate and again during the commit, so
       that the verify capture before and then after the commit is
       discarded on every try: ``ROLLBACK`` and ``ITER_DONE``, the
       coefficients and the active bank as before the iteration, and the
       actuator output of the original tables
   * - ``dir_tdd_pulse_edges``
     - a top-level case: TDD gaps of 1, 3 and 8 beats with their edges at
       every offset from 24 beats before to 24 beats after an isolated
       peak, with stage 1 alone, stage 2 alone, both stages and a weak
       stage 1, compared with the model in every cycle

Note that an all-zero capture never reaches the solver. With the low-power
rule off, every lag of its correlation is zero, so the peak is taken at lag
-1 and alignment fails first. The singular matrix therefore comes from the
low-level capture. Its aligned samples stay below about 800 counts, so
``a2·a`` and ``ỹ·a2`` round to zero and every column of orders 2 and 3 is
empty, while the envelopes still carry enough for the delay search.

The specification does not say whether a verify capture that is discarded
on every try also marks the chain skipped. The engine raises ``SKIPPED`` and
sets the skip bit along with ``ROLLBACK``, and ``corner_verify_discard``
accepts either.
