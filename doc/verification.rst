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
     - one allocation per stage and block, never a busy generator, busy window, enable per block, busy counters and start-up count
   * - ``sbd_sequencer_step_checker``
     - every state is left in the cycle after its unit answers or its commit flag clears, and timed states keep to their timer
   * - ``sbd_ownership_checker``
     - one writer per chain table, no software commit out of a capture window, no swap during a capture, writes to engine-owned resources refused and without effect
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

Formal proofs
-------------

``make formal`` runs five SymbiYosys proofs, each kept under five minutes.
Their properties are also in the bound checkers above, so the simulations
check them at full size.

.. list-table::
   :header-rows: 1

   * - Proof
     - Mode
     - What it shows
   * - ``actuator``
     - k-induction, depth 6
     - bank choice at the commit point for every lane, pending and late flags, writes only to the shadow bank
   * - ``cfr_search``
     - BMC from reset, depth 52
     - allocation, lowest free generator, offset and drops of stage 1 against a model up to a drop with all generators busy, with 2-bit samples and 3-bit thresholds
   * - ``cfr_alloc``
     - PDR, unbounded
     - lowest free generator, never a busy generator, block phase and busy windows of both stages, without the checks that need the datapath
   * - ``sequencer``
     - k-induction, depth 28
     - an iteration ends within 266 cycles of select and an initialise within 22, when the units answer within 4 cycles, the commit flags clear within 4, ``SETTLE`` and the hold-off are at most 3 and ``RETRY`` allows at most 2 tries
   * - ``ownership``
     - k-induction, depth 6
     - software and engine never write the tables of one chain in the same step, commits are held out of captures, and writes to engine-owned resources answer ``pslverr`` and change nothing

For other settings the bound of the sequencer proof is the sum of the longest
stays along the longest path, with every capture repeated once per try.
Select and the settle after the swap take at most 2 + ``SETTLE`` cycles, the
hold-off 2 + its count, the quiet wait 18 + the flag time, every unit step
1 + the unit time, every flag wait 1 + the flag time, and every other state
one cycle. The reductions and assumptions of each proof are listed in the
readme of the formal proofs.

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
