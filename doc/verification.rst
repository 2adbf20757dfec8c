Verification plan
=================

The block is verified against one NumPy reference model of the transmit
datapath (``dv/model/sbd_model.py``) and one of the adaptation engine
(``dv/model/sbd_adapt_model.py``), both written from the specification by
people who did not read the RTL. The SystemVerilog testbench
(``dv/tb/tb_top.sv``) plays a case folder into ``sbd_dpd`` and compares every
output cycle, every APB response and ``irq`` with the model. Every Verilator
test starts from random initial state with assertions on, and the bound
checkers in ``dv/checkers`` run in every top-level Verilator test.
``make test`` runs all of it.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - Checker
     - Rules
   * - ``sbd_apb_checker``
     - APB4 response timing, one wait state only in the first cycle of an access phase outside reset that does not directly follow its setup phase, transfers held through reset and through the wait state, no ``pready`` in reset, known read data
   * - ``sbd_axis_checker``
     - ``tready`` and ``m_dac_valid`` in and after reset, zero data when not valid
   * - ``sbd_actuator_checker``
     - no sample mixes two banks, swap exactly at the point, pending timing, no write to the active bank
   * - ``sbd_cfr_search_checker``
     - one allocation per stage and block, never a busy generator, busy window, enable per block, busy counters and start-up count
   * - ``sbd_sequencer_step_checker``
     - every state is left in the cycle after its unit answers or its commit flag clears, a stop ends the quiet wait and the hold-off of a capture and the wait before generate in the next cycle, and timed states keep to their timer
   * - ``sbd_sequencer_checker``
     - step order, one owned chain, engine commits only for the owned chain in commit, decide or initialise, engine table writes only to the owned chain and not while its swap is pending, verify after only once the swap has passed
   * - ``sbd_ownership_checker``
     - one writer per chain table, no software commit out of a capture window, no swap during a capture, writes to engine-owned resources refused and without effect
   * - ``sbd_cfr_cancel_checker``
     - 128 taps per allocation, no allocation on a playing generator, no pulse write while playing
   * - Testbench bound check
     - every output sample above the CFR bound is counted in ``CFR_RESID`` and ``CFR_DROP2``
   * - Unit checkers
     - stream handshakes and operation order of capture, correlation engine, solver and table generator

A check that looks at the cycle before, or at a history kept in the
checker, takes the last reset cycle at its reset values. A request or a busy
flag still high in a one-cycle reset therefore fails no check, and the first
cycle after the reset is checked as any other.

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
     - both CFR stages on the CFR target signal, bit-exact, with the figures
       judged apart in ``cfr_target_figures`` and ``cfr_records_*`` (see below)
   * - ``cfr_overload_random_*``
     - dense random peak trains with TDD gaps, counters matched to the model
   * - ``cfr_overload_lanes``
     - the winning peak in every block offset while every generator is busy
   * - ``dir_swap_taps``
     - swaps in lanes 0, 1 and 2 with index taps 0 to 3, a ``COMMIT`` refused at
       ``n + 3`` and taken late at ``n + 4``, a table write at ``n + 4`` into the
       bank just freed, a new ``COMMIT_BEAT`` while a swap is pending, and bypass
       set over the beat of a swap
   * - ``dir_commit_edges``
     - bypass cleared in the swap cycle (refused) and one cycle later (taken),
       swaps at lanes 1 and 2 of the earliest beat, points exactly 2^31 and
       2^31 - 1 beats ahead, and taps written in bypass while a commit is pending
   * - ``dir_taps_in_flight``
     - ``ACT_TAPS`` and shift changes written two to four cycles after bypass is
       set, while unbypassed beats are still in the actuator
   * - ``dir_gap_events``
     - pulses that overshoot into TDD gaps, so that non-accepted beats carry
       samples above the bound and saturating actuator outputs, none of them
       counted in ``CFR_RESID``, ``CFR_DROP2`` or ``ACT_SAT``
   * - ``dir_counter_collide``
     - stage 2 drops and residual samples in the same cycle, counter clears in
       such a cycle, and a stage 2 drop read one cycle before and in the first
       cycle it is visible
   * - ``dir_bound_change``
     - ``CFR_THR2`` raised or lowered just before stage 2 is enabled, with the
       bound taken from the value at the actuator input
   * - ``dir_bound_actuator``
     - residual samples judged at the actuator input while tables halve or
       raise the output, and a pulse write for a chain whose CFR is off
   * - ``dir_threshold_range``
     - thresholds of 0x8000 and above, with ``T^2`` at 32 bits and ``B^2`` past
       32 bits on loud and full-scale input
   * - ``dir_enable_toggle``
     - stage enables of all four chains toggled every few cycles in dense peaks
   * - ``dir_settings_after_disable``
     - thresholds and gains written exactly 40 cycles after each stage is
       disabled, with a peak in the last enabled block
   * - ``dir_pulse_read_busy``
     - every pulse tap of every chain read, and a write refused, while the
       generators play
   * - ``dir_pulse_alloc_write``
     - a pulse write in the allocation cycle to tap 0, 1, 2 or 3, the first taps
       the generator plays, of either stage
   * - ``dir_window_after_disable``
     - both stages disabled, the window changed two cycles later and both
       stages enabled again two cycles after that, for windows 1 to 4 in both
       directions and with every generator of both stages busy on two chains.
       The first enabled blocks hold pairs of peaks that the two windows
       qualify differently, and an enable written together with a new window
       is refused
   * - ``dir_window_in_search``
     - the same change with a peak in the last enabled block that windows 1
       and 4 qualify differently, expected with the window the block was
       enabled with
   * - ``dir_alpha_extremes``
     - full-scale corners at threshold 0 and gain 0xFFFF, so that ``alpha``
       reaches its largest parts, and six generators of a pulse at
       (32767, -32768) whose sum passes 2^35 and saturates the stage output
   * - ``dir_qualify_edges``
     - a larger or equal sample exactly W samples away, in a disabled block,
       at an enable and at a disable of either stage, for windows 1 to 4
   * - ``dir_pulse_alloc_both``
     - both stages disabled at once, so that their last enabled blocks
       allocate in the same cycle, and a pulse write in that cycle which
       both generators play, or one cycle later, which is refused
   * - ``dir_shadow_refusals``
     - after a reset that keeps known tables in both banks, bank 1 alone is
       loaded and committed. With bypass clear a ``COMMIT`` is refused and
       changes nothing, and one table write into bank 0 lets the next one
       through. A ``COMMIT`` to the unloaded bank is taken in bypass, and
       clearing bypass is then refused until the swap. With one entry loaded
       before the same ``COMMIT`` the clear is taken. Every chain's output is
       matched with the actuator reference of its swaps and bypass changes

An ``ACT_TAPS`` write two cycles after bypass is set at ``C`` must leave the
unbypassed beats named ``C - 3`` to ``C``, still in the actuator, on the old
taps. With table 0 moved to data tap 1, a design that takes the new taps
early sends those beats out one sample late. ``dir_commit_edges`` meets the
same write in its last step. A design that delays only the data taps and
takes the index taps at the input also fails ``dir_taps_in_flight``, so the
case covers both uses of the taps.

A window change is accepted two cycles after both stages are disabled, while
the last enabled block of each stage is still in the search. The interface
specification (Access rules and timing, CFR settings) gives that block the
window it was enabled with, as for the enable bit, and so does the reference
model. ``dir_window_in_search`` fails on a search that reads the window
several cycles after the block's entry, so the window is carried with the
block, and the search proof has a helper invariant for it.
``dir_window_after_disable`` keeps the last enabled blocks to peaks that
both windows treat alike, so it cannot tell the two apart. With a copy of
the model that reads the samples of disabled blocks as zero, the checks of
``dir_qualify_edges`` and ``dir_window_in_search`` against the design
description fail, so both cases catch a search that loses the neighbours of
an enabled block.

CFR target
----------

The case ``cfr_target`` plays the CFR target signal into all four chains with
both CFR stages on and the actuator in bypass, using the recommended pulse
and settings of the design description (section Recommended pulse and settings). The
testbench matches every DAC output cycle of the RTL with the model, and
``cfr_target_figures`` measures that same DAC output against the input, so a
missed target never hides a mismatch.

Every chain carries two NR carriers at -50 and +50 MHz, each with 273
resource blocks of 30 kHz subcarriers, 256-QAM on chains 0 and 2 and 64-QAM
on chains 1 and 3. The record is filtered to the carriers, passed once
through a clip at 0.95 of full scale and the same filter, and set to an RMS
of 0.32 of full scale. It is 176,000 beats long, so every carrier has at
least one slot of 14 whole symbols in it.

.. list-table::
   :header-rows: 1

   * - Figure, per chain
     - Definition
     - Target
   * - PAPR
     - The 0.01 % point of the CCDF of ``|y|^2`` of the DAC output, relative
       to its own mean.
     - 7.5 dB or less
   * - EVM on the subcarriers, per carrier
     - Input and output are demodulated with one 32,768-point FFT per whole
       symbol, starting at the end of the cyclic prefix. Every output
       subcarrier is divided by the equaliser, the least-squares ratio of
       output to input over all symbols and the 19 subcarriers around it.
       The EVM is the RMS error over the RMS input across the 3,276
       subcarriers of all whole symbols.
     - 2.5 % or less
   * - EVM over the band
     - The RMS error of the whole output record at 983.04 Msps against the
       input, after one least-squares complex gain.
     - reported
   * - ACLR
     - The adjacent-channel power of the CFR output, measured as in the
       adaptation cases.
     - -45 dBc or better in both adjacent channels

The figures are judged on 32 records of this signal on all four chains, and
record 0 is the record of ``cfr_target``. ``cfr_records_0`` to
``cfr_records_3`` take eight records each. They fail when any chain of any
record has a PAPR above 7.48 dB (the target less a margin of 0.02 dB), an
EVM on the subcarriers above 2.78 % (the listed miss) or a CFR output ACLR
above -55 dBc. ``cfr_records_0`` also checks that the model's DAC output in
``cfr_target`` equals the two CFR stages of the model run alone, which is
how the other records are measured. ``cfr_target_figures`` judges the 2.5 %
EVM target on the record of ``cfr_target`` and is a known failure.

The reference is the CFR input, not the ideal constellation, so both EVM
figures hold only what the CFR adds. The 2.5 % target is judged on the EVM
on the subcarriers of every carrier, because the requirement is stated for
an NR signal, and NR defines EVM on the equalised subcarriers of each carrier
(3GPP TS 38.104). The 3GPP test procedure averages its equaliser over the
measurement interval and then over 19 subcarriers, as we do here. That is
also what a receiver sees. Cancellation noise outside the carriers never
reaches a subcarrier. It is limited by the ACLR requirement instead, and the
figure over the band, which counts it, is printed beside the other one. With
a pulse kept inside the carriers, the two EVM figures differ by less than
0.1 %.

Unit testbenches
----------------

The hardest units have their own testbenches, each compared with the
adaptation model and each a suite of ``make test``:

.. list-table::
   :header-rows: 1

   * - Suite
     - What it shows
   * - ``unit_tablegen``
     - every shift, clamps, repeated taps
   * - ``unit_capture``
     - buffers, discard reasons, delay search, fraction, fit, gains just
       above and below the bound of the gain check, reader
   * - ``unit_capture_edges``
     - a peak at lag -1, and one at lag 257 with every lag a new best, each
       captured after a power-on reset of one cycle under six seeds of the
       random initial values, and again after a passing alignment and a
       second reset of one cycle. The alignment must fail and publish
       nothing, and every run must give the same results, reader pairs and
       cycle of the failure. A check that the seeds give different buffer
       contents after the reset comes first
   * - ``unit_correlator``
     - exact sums for two lane rotations, product modes, and the verify sums
       with the steadiness verdict, with the threshold one step either side
       of the largest segment ratio
   * - ``unit_solver``
     - first solve against SciPy, pivot failure with ``dc`` and ``x0`` read
       as zero, damped update, every loaded correlator result of the
       refinement bit for bit, and the -60 dB target at a ``REFINED_LOADING``
       of zero. At the reset refined loading the refined error is printed
       and only required to be no worse than that of the first solve. The
       refinement step length is the known failing check ``step_budget``

The suites ``unit_capture_asap7``, ``unit_capture_edges_asap7`` and
``unit_correlator_asap7`` run the first three benches again in the ASAP7
macro build, with the macro models that leave the read word unknown after
an edge with the enable low (testbench description). They hold the capture
buffers and the correlator result rows in macros, so they show that the
stream and the result readback take no word from a macro after such an
edge.

The capture rules and delays of ``unit_capture_edges`` are described with
the capture window edges below.

``unit_capture`` checks the Farrow taps within one LSB of the model. The
bound of 0.5018 LSB against the exact Lagrange values (adaptation
description, Farrow interpolator) comes from a run of ``sbd_align_taps`` over
every value of ``mu`` outside the suite.

Adaptation cases
----------------

The closed-loop bench (``dv/tb/tb_loop.sv``) puts four PA models and the
observation receiver model of the testbench description around ``sbd_dpd``.
The cases after ``loop_adapt`` form the suite ``adapt_checks``
(``dv/tests/loop_cases.py``).

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``loop_baseline``
     - the PA and receiver models reproduce the NumPy baseline
   * - ``loop_adapt``
     - eight iterations per chain in continuous mode from identity tables,
       one chain initialised by command and one with index shift 1. Every
       iteration must end without a skip or a failure and within the
       iteration budget, the ACLR is judged against the target after four
       and after eight iterations of every chain, and at most one rollback
       per chain is allowed after the fourth (``kept_after_convergence``)
   * - ``adapt_accumulators``
     - capture buffers, alignment and accumulators read back and matched
       bit for bit, two lane rotations identical
   * - ``adapt_solution``
     - first solve against SciPy, refinement at a ``REFINED_LOADING`` of
       zero to -60 dB of the unloaded solution where the capture's
       condition number is 1e6 or less, pending coefficients exact
   * - ``adapt_time``
     - cycles of one iteration with refinement on
   * - ``adapt_tap_sets``
     - three tables on one data tap, a masked pair and shift 1, bit for bit
   * - ``verify_captures_x``
     - the verify capture holds the actuator input, not its output
   * - ``commit_during_capture``
     - a software commit is held until the capture window has passed

The case ``buffers_whole`` (``dv/tests/loop_buffers.py``) runs in the ASAP7
macro build of the closed-loop bench as the suite ``loop_asap7_buffers``,
where each capture buffer is 11 rows of 256 items in RAM macros. Chain 1
runs one single iteration with ``SETTLE`` at 100 and one try, and a stop
written 20,000 cycles after the start, inside correlate, ends it once the
accumulators are complete. The stop needs no wait on a step, so an
iteration that fails early still leaves the reads to be checked. All 8,193
words of memories 0 and 1 are then read. From the cycle ``M`` in which
``m_obs_sel`` took the chain, the first captured beat is on ``m_dac_data``
in cycle ``M + SETTLE + 20`` (interface specification, Observation
stream), so every ``z`` word must equal the dumped ``m_dac_data`` of its
cycle and every ``y`` word the 14-bit fields of ``s_axis_obs_tdata`` in the
same cycle, packed as the adaptation description gives (Capture, Buffers).
A wrong word is reported with its item row. The alignment results and
the accumulators are then matched to the adaptation model as in
``adapt_accumulators``, which shows that align and correlate streamed the
same words as software read. Under the deliberate test bug of row ``r01``
of the mutant table, where the row select of the macro tiling in
``sbd_ram_sp`` is registered on a low enable instead of a high one, 7,425
``z`` words and 7,680 ``y`` words read back wrong, and the alignment,
receiver delay and accumulator checks fail as well. The actuator tables
and CFR delay lines are macros on the path too, but their output is both
the stimulus and the expected ``z``, so the case does not check them. It
stops in correlate, so the solver matrix is not reached. Correlate reads
the buffers through stalls of the stream, so a word taken from a macro
after an edge with its read disabled shows in the accumulators even where
the alignment is right.

The case ``buffers_align_stop`` (suite ``loop_asap7_align_stop``, same
file and same bench build) checks the alignment alone, with the stop
placed in align. After the bench reset it writes ``CLIP_MAX`` 0xFFFF,
``SETTLE`` 360, ``IRQ_ENABLE`` 0x1F0000 and ``SEQ_CTRL`` 0x01 (single
mode, chain 0), and starts the engine. Every chain is driven with complex
Gaussian noise of 5,000 rms and a valid beat in every cycle. The receiver
sees chain 0 through the default PA, 71 samples after its DAC output
(``orx_delay`` 65 plus the six samples of the PA and receiver registers,
fraction zero), with the default gain, phase and DC offset and a noise of
-75 dBFS, which is about 1 LSB rms. Once ``SEQ_STATUS`` reads align, a stop
is written, and the engine goes idle at the end of align. Because
``m_obs_sel`` stays at zero, the bench logs no select, and the capture
window is placed from the start write instead (select from the cycle after
its access phase, ``M`` one cycle later). Both buffers are then read and
compared word by word as in ``buffers_whole``, and the alignment registers
must equal the model's delay search and fit on those words. The model gives
``ALIGN_DELAY`` 0x00370047 for this noise (delay 71, fraction 0x0037). The
stop is seen by a poll, so it lands up to 16 cycles into align rather than
at once. Align does not stall the stream, so this case sees the lanes
that the stream takes from a held word, and ``buffers_whole`` the stalls.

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
     - k-induction, depth 4
     - allocation, lowest free generator, offset and drops of both stages against a model from reset on, over every busy window, with 2-bit samples, 3-bit thresholds and helper invariants on the pipeline
   * - ``cfr_alloc``
     - PDR, unbounded
     - lowest free generator, never a busy generator, block phase and busy windows of both stages, without the checks that need the datapath and without helpers
   * - ``sequencer``
     - k-induction, depth 28
     - an iteration ends within 296 cycles of select and an initialise within 22, when the units answer within 4 cycles, the commit flags clear within 4, ``SETTLE`` and the hold-off are at most 3 and ``RETRY`` allows at most 2 tries. A stop pending in the quiet wait or the hold-off of a capture, or in the wait before generate, leads in the next cycle to finish, or to the rollback wait after the swap
   * - ``ownership``
     - k-induction, depth 6
     - software and engine never write the tables of one chain in the same step, commits are held out of captures, and writes to engine-owned resources answer ``pslverr`` and change nothing

For other settings the bound of the sequencer proof is the sum of the longest
stays along the longest path, with every capture repeated once per try.
Select and the settle after the swap take at most 2 + ``SETTLE`` cycles, the
hold-off 2 + its count, the quiet wait 18 + the flag time, every unit step
1 + the unit time, every flag wait 1 + the flag time, and every other state
one cycle. The reductions and assumptions of each proof are listed in the
document "Formal proofs", section Reductions and assumptions.

Loop control cases
------------------

``dv/tests/loop_control.py`` holds these cases, each run as a suite of its
own (``loop_`` and the case name, and ``loop_stop_decide`` for
``control_stop_decide``), on the closed-loop bench with the receiver noise
off. They use chain 0 with near-identity coefficients whose tables are
loaded in both banks. A stop is written
at most 18 cycles after its step begins, and the shortest step (decide) lasts
about 200 cycles, so every stop lands in the step it names. Each case reads
the current, previous and pending coefficients back and compares the DAC beats
of a dump with the actuator model of the tables of the old coefficients.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``control_stop_early``
     - a stop in select, capture, align, correlate and solve (refinement
       included) leaves the coefficients, the active bank and the DAC output
       as they were, and raises no engine status bit
   * - ``control_stop_late``
     - a stop in generate or verify before discards the pending coefficients
       and raises no engine bit, and a stop in commit or verify after rolls
       the commit back with ``ROLLBACK`` alone, with the DAC output back on
       the old tables. ``ITER_CYCLES`` stays zero
   * - ``control_stop_decide``
     - a stop in decide, which comes after the commit, rolls it back as well,
       with ``ROLLBACK`` and ``ITER_DONE`` and a new ``ITER_CYCLES``
   * - ``control_mask_mode``
     - a mask change during the capture of one chain applies at the next
       selection, and idle mode written during an iteration lets it finish and
       starts no other
   * - ``control_rotations``
     - all 16 lane rotations give the same alignment and accumulators, equal
       bit for bit to the model of the capture
   * - ``control_verify_discard``
     - every verify-after capture below ``LOW_POWER`` rolls back with
       ``ROLLBACK`` and ``ITER_DONE`` after exactly the ``RETRY`` tries
   * - ``control_verify_before_discard``
     - every verify-before capture below ``LOW_POWER`` leaves the tables and
       coefficients as they were, after exactly the ``RETRY`` tries
   * - ``control_verify_error``
     - with ``VERIFY_MARGIN`` at 5 %, CFR switched off in the commit step
       raises the verify error (which the NumPy PA model confirms first), so
       the iteration rolls back, and the DAC output before and after matches
       the model
   * - ``control_reset_capture``, ``control_reset_correlate``,
       ``control_reset_commit``
     - a reset in that step, with a read set up in the first cycle after it, returns
       the registers and the beat counter to their reset values, and every
       chain then passes its input through

Verify margin and rollback
--------------------------

The suite ``loop_verify`` (``dv/tests/loop_verify.py``) runs three
closed-loop cases. The first two set
``MU`` to zero, so the engine writes exactly the tables of the coefficients
that software wrote, and compare the rollback, the active bank, the current,
previous and pending coefficients, the verify sums and the DAC output with
the adaptation model.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``verify_gain_clamp``
     - tables 0 and 1 on data tap 0 with a gain limit of 1.0 that clamps only
       table 0, so the verify after the commit sees the higher error and rolls
       back
   * - ``verify_wrong_table``
     - coefficients written with Q negated, which are rolled back
   * - ``verify_refined_tables``
     - six single iterations on chain 0 at the reset settings. Every
       iteration must end without a failure, the current coefficients must
       follow the decision, and every rollback must be justified by a model
       error of the new tables above that of the old ones by more than the
       margin. How many iterations are kept is printed, not judged

Registers, interrupts and reset
-------------------------------

These cases take their register offsets, field masks and reset values from
the C register header, which the cases read and evaluate, so a header that
drifts from the register map fails them. Expected read values and ``pslverr``
come from the register tables of the interface specification and are also
checked against the reference model. The ``sbd_irq_checker`` bound into
``sbd_dpd`` follows the accepted ``IRQ_ENABLE`` writes at the APB port and,
at every read of ``IRQ_STATUS``, requires ``irq`` in the setup cycle to equal
the OR of the status read and the enable in force. It runs in every
top-level and closed-loop case.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``dir_header_fields``
     - every writable field of every register written alone and all together
       through the header names, with ones in the unused bits, and read back,
       the limits of ``REFINE``, ``COMMIT_LEAD`` and ``GAIN_LIMIT``, the RC
       clears, the table and pulse address steps and a commit through the
       lane field
   * - ``dir_gain_limit_upper``
     - a ``GAIN_LIMIT`` write above 16 bits is refused as above the limit
   * - ``dir_register_walk``
     - every register of the map at its header offset: the reset value, then
       all ones, all zeros, alternating bits, a walking one and a walking zero,
       each written at a rotating byte offset and read back against the
       register tables, with the rules of ``CFR_CTRL``, ``ACT_CTRL`` and
       ``SEQ_CTRL`` and the limits judged for each pattern. Read-only registers
       and counters keep their value, ``IRQ_STATUS`` clears only the late
       commit bits written as one, ``SEQ_CMD`` takes a stop alone and refuses
       start with initialise, and ``TBL_SLOPE``, ``PULSE_DATA`` and ``MEM_DATA``
       store every pattern and step their address. A partial write to each
       register changes nothing. Every unmapped word below 0x500, and every
       address at 0x500 or above that differs from a register in one of bits
       8 to 15, answers ``pslverr`` with zero data. A last read of every
       register finds the value it was left with
   * - ``dir_apb_in_reset``
     - every writable register written in reset with ``psel`` and
       ``penable`` high for one to five cycles, in resets of 3 to 80 cycles.
       ``pready`` stays low, and after the reset every register reads its reset
       value, the engine is idle after a start or initialise written in reset,
       no commit is pending and the pulse tap written before the reset is kept
   * - ``dir_late_commit_clear``
     - a W1C of ``LATE_COMMIT`` one cycle before, in and one cycle after the
       cycle of its event, on every chain. The bit stays set in the first two
       and is clear in the third, with ``irq`` compared in every cycle
   * - ``dir_late_commit_reset``
     - a late ``COMMIT`` written in the cycle before a one-cycle reset, on every
       chain, with the bound assertions on. There is no swap and no
       ``LATE_COMMIT``, ``ACT_STATUS`` and ``IRQ_STATUS`` read their reset
       values, and a late commit after the resets still raises its bit
   * - ``dir_apb_held_reset``
     - twenty transfers, each held through resets of 1 to 4 cycles from the
       cycle before the reset and from every reset cycle but the last. Writes
       of ``IRQ_ENABLE``, ``CFR_THR1``, ``SETTLE``, ``GAIN_LIMIT``,
       ``SEQ_CTRL``, ``TBL_SLOPE``, ``PULSE_DATA``, ``COMMIT``, ``MEM_DATA``
       and ``MEM_ADDR`` take effect in the second cycle after reset. A partial
       write, a write to ``ID``, an unmapped read and the ``MEM_DATA`` read
       are refused, and ``MEM_ADDR`` stays 0 after the read. The other reads
       return the value of the first cycle after reset (``BEAT_COUNT`` zero),
       and ``pready`` is low in every held cycle and high at completion
   * - ``dir_apb_held_sweep_1`` to ``dir_apb_held_sweep_4``
     - fourteen transfers, each held through a reset of 1, 2, 3 or 4 cycles
       from the cycle before the reset and from every reset cycle but the
       last, and the same set up in the last reset cycle as a zero-wait
       control. ``IRQ_ENABLE``, ``CFR_THR1``, ``CFR_THR2``, ``SETTLE``,
       ``MU`` and ``RETRY`` are moved off their reset values first. Held
       writes of ``IRQ_ENABLE`` (0x5), ``CFR_THR1``, ``SETTLE`` and ``MU``
       read back, held reads of those registers, ``RETRY``, ``ID`` and
       ``BEAT_COUNT`` return the value of the first cycle after reset, a
       write to ``ID``, a partial write to ``CFR_THR2`` and an unmapped read
       answer ``pslverr`` after the wait state, and a late ``COMMIT`` shows
       in ``ACT_STATUS`` in the next transfer and in ``LATE_COMMIT`` three
       cycles later. Every register is read after each transfer
   * - ``reset_from_x``
     - the RTL in Icarus from X, with a ``MEM_DATA`` read around a power-on
       reset of one or two cycles, set up in the last reset cycle, in the
       first or second cycle after reset, or held through the reset from its
       first cycle. Only the read set up in the second cycle after reset is
       accepted and steps ``MEM_ADDR`` to 1. Every other one answers
       ``pslverr`` with zero data and leaves ``MEM_ADDR`` at 0. Every control
       output is then 0 or 1 in each of the next 100 cycles
   * - ``dir_mem_power_on1_cycle0_1`` to ``dir_mem_power_on2_cycle2_3``
     - a ``MEM_DATA`` read after a power-on reset of one or two cycles
       (``+init_reset``), with its access phase in cycle 0, 1 or 2, so its
       setup phase is in the last reset cycle, the first cycle after reset or
       the second. Each of the six runs under three names, so the random
       initial state of the testbench differs. The first two are refused
       with zero data and leave ``MEM_ADDR`` at 0, the third is accepted
       (its data is not known after power-up) and steps ``MEM_ADDR`` to 1, and
       a later read is accepted in every run. The testbench holds ``rst_n``
       low from time zero, so the clock edge that opens the first reset cycle
       already resets the block, and a one-cycle power-on reset shows reset
       values in its cycle, not random ones
   * - ``dir_mem_mid_reset``
     - the same three reads after resets of one and two cycles in mid-run,
       each after a read of a far word of memory 0, 1, 2, 5 or 6, so that a
       read set up in a one-cycle reset sees ``MEM_ADDR`` pointing there
   * - ``reset_after_late_commit``
     - a late ``COMMIT`` followed by a one-cycle reset one, two or three
       cycles later, or a two-cycle reset in the next cycle, on every chain in
       traffic, with the bound assertions on. ``ACT_STATUS`` of every chain,
       ``IRQ_STATUS`` (also after the cycle in which ``LATE_COMMIT`` would
       have shown) and ``COMMIT_BEAT`` read their reset values, and ``irq``
       stays low with the late commit bits enabled again
   * - ``reset_before_commit_point``
     - the same with a commit whose point is 0, 1, 2, 3 or 16 beats after the
       first beat that can take it, and resets from the cycle after the write
       to the cycle before the point (at the point for the nearest one).
       ``ACT_STATUS`` stays at its reset value after the point's name comes
       round again in the beat count after the reset
   * - ``reset_commit_random_71`` to ``reset_commit_random_73``
     - three seeds of random software commits on every chain in traffic with
       TDD gaps, with the bound assertions on. Each chain gets points in the
       past (some of them 2^31 or more ahead), in the beat of the write, in
       the first beat that can take them, one to four beats ahead and 20 to
       300 beats ahead, with new tables written into the shadow bank before
       each. A reset of 1 to 4 cycles comes in the cycle after the write, the
       cycle before the point, at the point, in the cycle after the swap or 12
       to 35 cycles after it, or not at all, and other chains have commits
       pending across the same resets. ``ACT_STATUS`` around each point and
       after each reset, ``LATE_COMMIT`` and its clear, and the table write and
       ``COMMIT`` refused while a far point waits are expected from the
       interface specification. The DAC output of every chain is matched with
       the actuator reference of the swaps that took place before each reset
   * - ``dir_irq_sources``
     - each of the 16 datapath status bits raised by its own event (a dropped
       peak, residual samples, a late commit, a saturated beat), first masked,
       then enabled alone, then cleared by W1C, with ``irq`` compared in every
       cycle
   * - ``reset_cfr``
     - resets with blocks in both searches, an allocation in the first reset
       cycle and generators of both stages playing, then every generator free
       and the pulse kept
   * - ``reset_actuator``
     - resets with a commit pending far ahead, a swap point inside the reset,
       a swap just before it, bypass cleared and set in flight and a late
       commit, then bypass on, bank 0 and no swap at the old points
   * - ``reset_edges``
     - a commit, a CFR enable and a threshold written in the last cycles
       before reset, then a second reset one cycle after the first
   * - ``reset_cfr_first_beat``
     - full-scale beats up to the reset and CFR enabled from the first cycle
       after it, with window 4 on stage 2, and a peak on the first accepted
       beat that is cancelled only if the history reads as zero
   * - ``short_power_on_reset``
     - a suite that plays twelve of the short register, reset, stream and
       CFR cases (``POWER_ON_CASES`` in ``dv/tests/run.py``) again after a
       power-on reset of one and of two cycles, each length under two seeds
       other than the case's own, and gives every run its own verdict. A flop
       that is cleared only through another flop still holds its random start
       value after a one-cycle reset, which the usual three cycles hide. Note
       that none of these cases sets up a transfer in the power-on reset
   * - ``irq_skip_align``
     - ``SKIPPED`` from a capture below the power floor and ``ALIGN_FAIL`` from
       a peak-to-mean ratio the model says no capture reaches, each masked,
       enabled and cleared, with the discard counters and the skip field, and
       a stop pending in the capture step
   * - ``irq_pivot``
     - ``PIVOT_FAIL`` from a low-level capture whose accumulators have empty
       columns, coefficients kept
   * - ``irq_done_rollback``
     - ``ITER_DONE`` and ``ROLLBACK`` from a verify capture after the commit
       that stays below the power floor, old bank and coefficients restored
   * - ``reset_sequencer``
     - a reset in each of the eleven sequencer steps and with a stop pending,
       then a whole iteration and a reset with the engine idle. Every word of
       the pending coefficients and the solution must read zero after each
       reset, and before the idle one they must hold at least one non-zero
       word
   * - ``engine_access_rules``
     - with the engine idle, memory numbers above 6 and writes to memories
       other than the current coefficients refused, every memory readable
       and the word stepping on accepted accesses only. In the correlate step,
       start, initialise and mode 3 refused, and for the chain under
       adaptation taps, shift, gain limit, table and coefficient writes
       refused while setting bypass and reading the current and previous
       coefficients are taken. The same writes taken for another chain, and
       for the same chain once the engine is idle. A stop ignored during
       initialise
   * - ``engine_refused_read``
     - reads of the capture, accumulator, pending and solution memories
       refused while the engine runs, returning zero without stepping the word

After every reset the first APB transfer has its setup phase in the first
cycle after reset, while the beat offered in that cycle must not be taken.
Every register with a reset value is read back, and a stream window checks
that nothing from before the reset reaches ``m_dac_data`` and that the
bypassed stream is the input 148 cycles on.

The stream cases run with ``python3 dv/tests/run.py --only NAME``. The
closed-loop ones are the suites ``loop_irq`` (the three ``irq_`` cases),
``loop_reset`` (``reset_sequencer``), ``loop_access``
(``engine_access_rules``) and ``loop_refused_read``
(``engine_refused_read``). A
plain access phase inside reset is a testbench error. Writes in reset are
driven by the ``WRST`` command of the testbench in ``dir_apb_in_reset``, and a
setup phase in the last reset cycle by ``edge_setup_in_reset`` below. A
transfer held through a reset is driven by the held form of ``W`` and ``R``
in ``dir_apb_held_reset`` and ``dir_apb_held_sweep_1`` to
``dir_apb_held_sweep_4``, and the testbench checks that ``prdata`` is zero
in the wait state of a held write.

A ``PULSE_DATA`` write with partial strobes must not step the tap field of
``PULSE_ADDR``, which ``dir_register_walk`` checks and the soak cases do not.
Counter saturation at 2^32 - 1 and the wrap of the beat counter take too
many cycles for a top-level case and are not checked.

Of twelve random one-line faults drawn in ``sbd_regs`` and
``sbd_regs_chain`` with the mutant operators, ``dir_registers`` catches 9,
``dir_register_walk`` and ``dir_apb_in_reset`` 10 each and
``dir_late_commit_clear`` 4. Two faults in ``sbd_regs_chain`` pass every
case and have not been analysed. These faults were run on the RTL only,
not on a netlist.

Interface edge rules
--------------------

``dv/tests/loop_outcomes.py`` checks rules of the interface
specification at the edges of the APB, engine access, commit and reset
sections, in the closed-loop bench with the receiver noise off. Every
expected value comes from the specification. Each case is its own suite of
``run.py``, named ``loop_`` and the case name, so one can be listed as a
known failure alone.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``edge_stop_idle``
     - a stop written while the engine is idle is accepted, leaves
       ``SEQ_STATUS`` at zero (stop pending included) and the engine status
       bits clear, read 2 and 256 cycles later with the engine sources
       enabled. The next start reaches correlate and ends in ``ITER_DONE``
       with no failure bit, and the current coefficients are the pending
       ones (or the old ones after a rollback)
   * - ``edge_mem_end``
     - after an iteration stopped in generate, the last word of each of the
       seven memories is read and steps ``MEM_ADDR`` to the end. A read at
       the end and at word indices 0x8001 and 0xFFFF answers ``pslverr``,
       returns zero and leaves ``MEM_ADDR`` as written. Writes to the current
       coefficients at 48, 49, 64, 96, 0x8001 and 0xFFFF are refused the same
       way, and the coefficients of the chain and of the next chain read back
       unchanged
   * - ``edge_commit_beat_pending``
     - two table sets in the two banks. ``COMMIT_BEAT`` written while a commit
       is pending is accepted and reads back, the pending swap still takes
       place exactly at its own point and lane, and a later ``COMMIT`` alone
       swaps exactly at the new point without ``LATE_COMMIT``, both seen
       sample by sample on ``m_dac_data`` against the actuator model of the
       two sets
   * - ``edge_setup_in_reset``
     - a transfer whose setup phase is in the last reset cycle, after the
       power-on reset and after six resets of 1 to 4 cycles. Writes to
       ``MU``, ``CFR_THR1``, ``IRQ_ENABLE``, ``TBL_SLOPE`` (which also steps
       ``TBL_ADDR`` and marks bank 1 loaded) and ``COMMIT_BEAT`` read back,
       and reads of ``ID`` and ``BEAT_COUNT`` (zero) answer with ``pready``
       high
   * - ``edge_verify_skip``
     - the verify capture after the commit, and in a second iteration the one
       before it, discarded for low power on all three tries. The case expects
       exactly ``ITER_DONE``, ``ROLLBACK`` and ``SKIPPED``, the chain alone in
       ``SEQ_STATUS[19:16]``, three low-power discards, the bank and the
       coefficients as before, and ``ITER_CYCLES`` set by the first
       iteration

Each case fails with a fault put into a copy of its expectations (a stop
pending bit after the idle stop, the pending swap moved to the new point,
its lane one sample early, the second swap one beat late, ``SKIPPED`` not
expected, two tries expected).

``dv/tests/loop_boundary.py`` holds the case ``boundary_mem_read`` (suite
``loop_boundary_mem_read``). Chain 0 runs in bypass with CFR off, so its z
buffer holds the transmit beats themselves. We start a single iteration
with one try, stop it in the main capture and issue 300 back-to-back
``MEM_DATA`` reads of the z buffer from word 0 across the end of busy. Their
answers are logged with the ``RANY`` command of the testbench. Refused reads
step nothing, so the k-th accepted read must be buffer word k, taken from
the stimulus once 120 beats read back afterwards have been matched to it.
The case runs twice, the second time with the burst one cycle later, so
that the first read after busy has its setup phase in the last busy cycle
in one round and in the first idle cycle in the other. The engine
registers read the buffer and accumulator RAMs for a setup phase in the
cycle before it, so a read is refused when the engine was busy in that
cycle, or it would return a stale word. In each round 161 of the 300 reads
are accepted.

The second case of the file, ``boundary_init_bypass`` (suite
``loop_boundary_init_bypass``), initialises chain 1 straight after reset,
with the chain in bypass at index shift 1. Both banks must then read loaded,
no engine event may be raised, and ``ACT_CTRL`` must read the shift alone,
because an initialise clears bypass and keeps the shift (interface
specification, Actuator control). ``loop_adapt`` relies on the same rule.

The cases ``boundary_mem_reset`` and ``boundary_mem_reset_busy`` (suites
``loop_boundary_mem_reset`` and ``loop_boundary_mem_reset_busy``) fill the
``z`` buffer as ``boundary_mem_read`` does. Word 0 is taken from the
stimulus at the beat that the capture timing of the interface specification
gives, and 24 words read back must match it. Each run points ``MEM_ADDR`` at
a far word of memory 0 or 1 and reads it. A reset of 1, 2 or 3 cycles
follows, with a ``MEM_DATA`` read set up in the first cycle after it, in its
last cycle, or held through it from the cycle before or from its first
cycle. Every such read must be refused with zero data, whether the engine
was busy or not. ``MEM_ADDR`` must then read 0, and the next read must
return word 0 of the buffer, not the far word. In the busy case the reset
falls in the select step of an iteration.

The case ``boundary_mem_reset_cut`` (suite ``loop_boundary_mem_reset_cut``)
cuts 24 iterations of chain 0 in bypass, 200 cycles into the capture or
into correlate, with a reset of one or two cycles. Before each start
``MEM_ADDR`` points at word 1,500 of memory 0 or 2, which is read. After
the reset one ``MEM_DATA`` read is set up in the last reset cycle, in the
first cycle after reset or in the second. The first two must be refused
with zero data and leave ``MEM_ADDR`` at 0. The reset clears ``MEM_ADDR``,
so a read set up in the first cycle after it is of memory 0 in the runs of
memory 2 as well, and one set up in a one-cycle reset sees the far word
of memory 2. The read in the second cycle must be accepted and step the
word to 1, and in the runs of memory 2 it follows a ``MEM_ADDR`` write set
up in the last reset cycle. The model cannot predict the buffer and
accumulator words of a cut iteration, so word 0 is read again later with
the engine idle and the two reads must agree, and the far word read again
must differ from word 0, so that a stale far word would be seen.

Colliding requests
~~~~~~~~~~~~~~~~~~

Wherever two requests can meet on one register, bank or engine step, the
table below names the section of the interface specification (or of the
adaptation description) that gives the outcome and the cases that check it.
Where no section gives the outcome, the column says so, and the case only
checks what the specification does fix and prints what it observes.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome given in
     - Cases
   * - Status bit set by its event and cleared by W1C in one cycle
     - Interrupt, Event timing
     - ``dir_late_commit_clear``, ``dir_counters_irq`` (engine bits not
       checked), ``edge_stop_idle`` (cycle of ``ITER_DONE`` against busy),
       ``edge_held_commit`` (late commit of a held commit)
   * - Counter increment and clearing write in one cycle, two increments in one
       cycle
     - Chain registers
     - ``dir_counters_irq``, ``dir_counter_collide`` (discard counters and
       saturation not checked)
   * - ``COMMIT`` while a commit is pending, and in the cycles ``n + 3`` and
       ``n + 4``
     - Commit
     - ``dir_swap_taps``, ``dir_bank_swap``
   * - ``COMMIT_BEAT`` written while a commit is pending
     - Commit
     - ``dir_swap_taps``, ``edge_commit_beat_pending``
   * - Bypass cleared or set against a pending swap, in the swap cycle and after
     - Actuator control
     - ``dir_commit_edges``, ``dir_shadow_refusals``, ``dir_swap_taps``,
       ``guard_shadow_dropped``
   * - Taps and shift written while beats are in flight or a commit is pending
     - Actuator control
     - ``dir_taps_in_flight``, ``dir_commit_edges``
   * - Shadow-table write while a commit is pending
     - Actuator tables
     - ``dir_table_traffic``, ``dir_swap_taps``
   * - Pulse write while a generator is busy or in its allocation cycle
     - Pulse RAM
     - ``dir_pulse_busy``, ``dir_pulse_alloc_write``, ``dir_pulse_read_busy``
   * - Stage settings and enables while blocks are in the search
     - CFR settings
     - ``dir_settings_after_disable``, ``dir_enable_edges``,
       ``dir_enable_toggle``
   * - Software commit against a capture of its chain
     - Engine access rules
     - ``commit_during_capture``, ``edge_held_commit``, ``guard_commit_wait``
   * - Software commit, tables, taps, shift, gain limit and coefficients while
       an iteration owns the chain
     - Engine access rules
     - ``engine_access_rules``, ``guard_commit_steps``, ``guard_commit_pending``
   * - The same accesses while initialise runs on the chain
     - Engine access rules
     - ``edge_init_access``
   * - ``COMMIT_BEAT`` written while the engine commits on the chain
     - Commit (the engine swap uses ``COMMIT_LEAD``)
     - ``edge_engine_commit_beat``
   * - Start, stop and initialise in one ``SEQ_CMD`` write
     - Engine access rules
     - ``edge_cmd_pairs``, ``dir_register_walk``
   * - Stop against each step
     - Engine access rules (outcome and status bits), Sequencer (adaptation
       description)
     - ``control_stop_early``, ``control_stop_late``, ``control_stop_decide``,
       ``edge_stop_idle``, ``engine_access_rules`` (initialise)
   * - Stop in the hold-off between two tries of a capture
     - Engine access rules, Sequencer (adaptation description)
     - ``edge_stop_holdoff``, ``stop_holdoff_verify_before``,
       ``stop_holdoff_verify_after``, ``stop_sweep_holdoff``
   * - Stop in the quiet wait, a settle or a running try, and at a step boundary
     - Engine access rules, Sequencer (adaptation description)
     - ``stop_quiet_held_commit``, ``stop_select_settle``,
       ``stop_commit_settle``, ``stop_capture_try``, ``stop_edge_commit``,
       ``stop_edge_decide``, ``stop_edge_end``, ``stop_edge_next``,
       ``stop_sweep_quiet``,
       ``stop_generate_wait``, ``stop_held_commit_edge``,
       ``stop_verify_last_try``, ``stop_verify_align_fail``
   * - Mode, mask or chain written during an iteration
     - Sequencer
     - ``control_mask_mode``, ``edge_mode_switch``, ``edge_round_switch``
   * - Engine settings written during an iteration
     - Engine settings
     - ``edge_mode_switch`` and ``edge_engine_commit_beat`` (``MU``),
       ``corner_verify_discard`` and ``edge_verify_skip`` (``LOW_POWER``), and
       the ``settings_`` cases for every other row
   * - Memory reads while the engine updates the coefficients
     - Registers (memory table)
     - ``edge_engine_commit_beat`` (reads in commit only)
   * - Ownership of a chain against the step field
     - Registers (step field)
     - ``edge_stop_idle`` (the closing cycle only)
   * - Reset against an APB access in the first cycle after it
     - APB, Reset
     - ``edge_setup_in_reset``, ``dir_reset_traffic``, ``dir_apb_in_reset``,
       ``control_reset_capture``

The cases below are each a suite of ``run.py`` like the other edge cases.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``edge_held_commit``
     - a software commit written in the main capture, with its point past
       the capture, reads as pending, refuses a second ``COMMIT``, takes a new
       ``COMMIT_BEAT``, and still swaps at its own point (``ACT_STATUS`` read
       with setup phases at ``n``, ``n + 2`` and ``n + 4``) without
       ``LATE_COMMIT``. A second one, whose point passes during the capture,
       raises ``LATE_COMMIT`` three cycles after the try ends, judged from
       the ``irq`` log against ``SEQ_STATUS`` read every other cycle
   * - ``edge_engine_commit_beat``
     - ``COMMIT_BEAT`` written in the engine's commit step is accepted and
       kept, and the engine swap is neither moved nor late, although both
       values name past beats. The current and previous coefficients read
       in commit are the pending and the old vector, and ``MU`` written in
       commit leaves the pending vector of the iteration as it was
   * - ``edge_cmd_pairs``
     - start with stop, stop with initialise and all three bits, written
       in correlate, are refused and leave no stop pending, so the iteration
       reaches solve. With the engine idle these and start with initialise
       are refused as well and start nothing
   * - ``edge_init_access``
     - a gain limit, coefficient, table, taps and ``COMMIT`` write for the
       chain under initialise, each with the value the chain holds or gets.
       Each is refused and changes nothing, and both banks then give the
       actuator output of the current coefficients
   * - ``edge_stop_holdoff``
     - a stop written at ``C`` in the hold-off after the first discarded try
       reads as pending in capture at ``C + 1``, and the engine is no longer
       busy at ``C + 3``. No further try runs (one low-power discard), and
       neither ``SKIPPED`` nor the skip bit is raised. The coefficients,
       the banks and the loaded flags are as before
   * - ``edge_mode_switch``
     - a chain written during a single iteration, and a switch from
       continuous to single mode on another chain during the first capture,
       leave the running iteration on its chain to ``ITER_DONE``. The engine
       then runs one single iteration on the new chain and stays idle.
       ``MU`` 0 written in the capture of the first iteration makes its
       pending vector equal to the current one
   * - ``edge_round_switch``
     - a continuous round on chains 0 and 1, where chain 0 is skipped, is
       switched in the capture of chain 1 to a single iteration on chain 3
       (skipped) and then on chain 2 (not skipped). ``SEQ_STATUS[19:16]``
       reads 0b0001 while the single iteration runs, and 0b1000 and zero
       after it. Without a switch, a round on chains 0, 1 and 3 shows
       0b1001 after the wrap to chain 0, and a continuous round on chain 3
       alone ends with each iteration, so the field reads 0b1000 in the
       capture of the second one

``edge_stop_idle`` also reads ``SEQ_STATUS`` every other cycle from early in
verify after to past the end of the iteration, and checks in every read that
``irq`` (only the engine bits enabled) is high exactly when busy is clear,
and that busy with step 0 is read at most once, right before busy falls.
Because the reads are two cycles apart, this and the late-commit timing of
``edge_held_commit`` pin the cycle to within two cycles, not to one. The
other event timing rows and the engine settings are checked by the cases
below.

Every check of the cases above is an assertion. The two timing checks fail
with a fault put into a copy of their expectations (``irq`` expected two
cycles early, the late commit two cycles late). Against a sequencer that
lets a stop sit out the quiet wait and the hold-off, the step checker stops
``guard_commit_wait`` and ``edge_stop_holdoff`` there.

Engine settings
~~~~~~~~~~~~~~~

``dv/tests/loop_settings.py`` checks the Engine settings and Event timing
tables of the interface specification on the closed-loop bench, with the
receiver noise off unless a case says otherwise. For each register we write
the new value in the step before the one that reads it, where it must be
used, and again in the step after, where it must not. Which value was used is
judged from what the ports show: status and counters, the length of a step,
the cycle of a swap, the alignment and solver results against the
adaptation model, and the rollback decision. The values written differ by
hundreds of cycles or by a clear factor, so a step length that we only know
to one poll (16 cycles) still tells the two values apart. Each case is its
own ``run.py`` suite (``loop_`` and the case name).

Event timing is judged from the ``irq`` log, which gives the cycle of the
rise exactly, against ``SEQ_STATUS`` read every other cycle. The event must
rise after the last read of the old step and no later than the first read of
the new one, so the resolution is two cycles. Where the status and a
counter are read in turn, each is seen every four cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``settings_sequencer``
     - in continuous mode with captures that are always skipped, a mask
       written in capture chooses the next chain, a mask written in select
       leaves the running chain and chooses the one after it, single mode
       written in select is found at the end of the iteration with its chain,
       and continuous mode written in select of a single iteration still ends
       in idle. Mode and chain written two cycles after the start command
       change nothing
   * - ``settings_capture``
     - the try count written in select is used and the one written in the
       first hold-off is not (two discards, then ``SKIPPED``). Hold-offs of
       2,500 and 5,000 cycles, written in the first try and in the first
       hold-off, give discard intervals that exceed them by the same 2,758
       cycles. ``SETTLE`` written two cycles before the start sets the select
       step (301 and 1,201 cycles for 300 and 1,200), and written two cycles
       after it changes nothing. ``LOW_POWER`` raised in the middle of the
       first try discards it and lowered in the hold-off lets the second
       pass. ``CLIP_MAX`` lowered in select discards a try with 18 rail
       samples and raised in the hold-off keeps the next one. In single tries
       with ``CLIP_MAX`` at 17, raising it to 18 64 cycles before the rail
       burst at the receiver keeps the try, and raising it 64 cycles after
       the burst, while the try still runs, leaves it discarded. The last
       discard and ``SKIPPED`` are visible in the first cycle that reads
       step 0 after the capture
   * - ``settings_align``
     - ``ALIGN_RATIO`` at 255 written in capture fails the delay search, and
       ``ALIGN_FAIL`` is visible in the first cycle that reads step 0 after
       align. Written in correlate it changes nothing, and the lane rotations
       written in align and in the middle of the correlate pass leave the
       alignment and the accumulators exact against the model
   * - ``settings_solve``
     - ``PIVOT_FAIL`` of the low-level capture of ``irq_pivot`` is visible in
       the first cycle that reads step 0 after solve. ``LOADING`` written in
       correlate is used by the first solve and written at the start of solve
       is not, judged from ``x0`` against the float64 solution of either
       loading. ``REFINE`` written in correlate and at the start of solve
       (before the first substitutions end) both set the number of
       refinement steps, seen in the length of solve, and
       ``REFINE_THRESHOLD`` at its largest written in correlate ends the
       refinement after one whole step. The step length is measured from the
       runs, and the first step must take 620 cycles more and an early exit
       1,280 more than the same steps by ``REFINE``, each within 32
       (adaptation description, section Refinement). ``REFINE`` lowered from
       6 to 1 10,000 cycles into solve ends the refinement with the step in
       progress or the next one, judged to half a step
   * - ``settings_commit``
     - ``COMMIT_LEAD`` of 40 written in verify before is used by the engine
       swap. ``SETTLE`` of 900 written at the start of commit, before
       ``ACT_STATUS[1]`` clears, is used by the wait after the swap, and 300
       written about 90 cycles after it clears is not. A lead of 250
       written in commit, after the request, is used by the swap back in
       decide, after a verify capture below ``LOW_POWER``. ``ITER_DONE`` and
       ``ROLLBACK`` are visible in the first cycle that reads busy clear
   * - ``settings_margin``
     - current coefficients with a linear term on data tap 1 that the tables
       in use lack, ``MU`` at zero, the receiver noise at -20 dBFS and
       ``STEADY_RHO`` at zero, because that noise alone makes the captures
       unsteady at the reset threshold. The NumPy loop model
       (``loop_verify.py``) puts the ratio of the verify errors between 1.16
       and 1.89 for any pair of windows, a figure the case does not check
       again. ``VERIFY_MARGIN``
       of 0 written in verify after over 0xFFFF rolls the tables back, and
       0xFFFF written over 0 keeps them. 0xFFFF written over 0 at least 35
       cycles into decide, after the last read, still rolls back

``settings_solve`` catches a solver that adds the register value to each
diagonal entry as the entry passes, so that a write during the load reaches
only some of them. With ``LOADING`` at 200 before the start and 2 written at
the start of solve, ``x0`` of such a solver matches neither loading
(relative error 0.85 against 2 and 2.5 against 200, where the bound is
0.21), while the same run without the write matches 200 to 0.011.

Some rows can only be checked in part. The lane rotation has no effect at
the ports by design, so only the absence of damage from a change during a
pass is checked. The end of a try that is followed by a hold-off is not
visible, because the hold-off keeps the capture step, so the discard of such
a try is judged by the intervals only. The bench resolves the read points
of the table only in part. ``SETTLE`` after the swap is bracketed by writes
about 35 cycles before and 90 after the pending flag clears, and
``CLIP_MAX`` by writes 64 cycles either side of the rail burst. For ``VERIFY_MARGIN`` only
the side after the 32nd cycle of decide is checked, because the first
cycle of decide is known to one poll only after it has passed, so no write
can be placed just before it. The cycle in commit at which the swap is
requested and the cycles in solve at which ``REFINE`` and
``REFINE_THRESHOLD`` are read are not visible, so those rows are judged by
the number of steps alone. Late commits held by a capture are checked
in ``edge_held_commit``, and ``GAIN_LIMIT`` in ``engine_access_rules`` and
``guard_gain_limit_zero``.

Adaptation corner cases
-----------------------

``dv/tests/loop_corners.py`` runs the corner cases of the adaptation engine
in the closed-loop bench, each as a suite of its own (``loop_`` and the case
name). Each case writes its own stimulus files and receiver plusargs, reads back the engine state and compares it with the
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
     - a loop delay of 255.5 samples, with integer delay and fraction exact
       against the model on the read-back buffers and within 0.1 sample of
       the set delay in every iteration, exact accumulators, and the ACLR
       target of ``loop_adapt`` after four iterations of one chain
   * - ``corner_delay_256``, ``corner_delay_257``
     - loop delays of 256.3 and 256.6 samples. The peak at lag 256 gives a
       ``D_int`` of 256 and the peak at lag 257 is at the end of the
       search, and both end in ``ALIGN_FAIL``, as the model predicts from
       the read-back buffers, with the coefficients and banks unchanged
   * - ``corner_tdd_capture``
     - a 40-beat TDD gap inside a capture and a gap that is still running
       when the capture starts, with one TDD discard each, a retry one hold-off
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
       discarded on every try. The iteration ends in ``ROLLBACK`` and
       ``ITER_DONE`` with the coefficients and the active bank as before
       the iteration, the shadow bank marked not loaded, and the actuator
       output of the original tables
   * - ``dir_tdd_pulse_edges``
     - a top-level case, in which TDD gaps of 1, 3 and 8 beats have their
       edges at every offset from 24 beats before to 24 beats after an
       isolated peak, with stage 1 alone, stage 2 alone, both stages and a
       weak stage 1, compared with the model in every cycle

Note that an all-zero capture never reaches the solver. With the low-power
rule off, every lag of its correlation is zero, so the peak is taken at lag
-1 and alignment fails first. The singular matrix therefore comes from the
low-level capture. Its aligned samples stay below about 800 counts, so
``a2·a`` and ``ỹ·a2`` round to zero and every column of orders 2 and 3 is
empty, while the envelopes still carry enough for the delay search.

A verify capture that is discarded on every try also marks the chain
skipped. ``corner_verify_discard`` accepts either, and ``edge_verify_skip``
requires ``SKIPPED`` and the skip bit.

Capture window edges
--------------------

``dv/tests/loop_capture.py`` places events on the first and last cycle of
the main capture window, and one cycle outside it, in the closed-loop bench
with the receiver noise off. A calibration run without events starts four
single iterations at exact cycles, alternating between chains 2 and 1 so that
``m_obs_sel`` changes before each one, with ``SETTLE`` at 100 and one try. The
first and last eight words of the ``z`` and ``y`` buffers are found in the
dump of ``m_dac_data`` and ``s_axis_obs_tdata``, which gives the first
captured cycle ``N0`` of each iteration. Each case then repeats the run with
one event per iteration at ``N0 - 1``, ``N0``, ``N0 + 2730`` and
``N0 + 2731``, and stops every kept capture in align. Each case is its own
suite (``loop_`` and the case name).

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``capture_edge_tdd``
     - a one-beat TDD gap on the DAC in the first and last captured cycle is
       discarded under the TDD reason. A gap one cycle after the window is
       kept, and one cycle before it is discarded under the observation
       reason, because the receiver output of that beat arrives inside the
       window with ``tvalid`` low
   * - ``capture_edge_obs``
     - ``s_axis_obs_tvalid`` low for one cycle in the first or last captured
       cycle is discarded under the observation reason, and one cycle before
       or after the window is kept
   * - ``capture_edge_rail``
     - three samples at the rail in the first or last captured cycle with
       ``CLIP_MAX`` at 2 are discarded under the clipping reason, and the
       same rail one cycle before or after the window is kept with
       ``CLIP_MAX`` at zero
   * - ``capture_align_kept``
     - a capture that passes alignment, then one that fails the delay search
       with ``ALIGN_RATIO`` at 255 while the receiver gain is 6 dB lower. The
       failed one raises ``ALIGN_FAIL`` alone and every alignment register
       keeps the value of the first, although the model fit of its buffers
       has half the gain. A third capture at ``ALIGN_RATIO`` 20 publishes the
       halved gain

Every case also requires the buffer words to equal ``m_dac_data`` and
``s_axis_obs_tdata`` of the same cycles at both ends of every kept window,
an integer delay of 43 within 0.1 sample of the receiver, ``m_obs_sel`` at
zero until the first start, and ``m_obs_sel`` naming the chain from at least
``SETTLE`` cycles before the window to its end. A discarded capture must
raise ``SKIPPED`` alone and set the bit of its chain in ``SEQ_STATUS[19:16]``.
The bench also checks ``m_obs_sel`` at zero in every reset cycle.

The suite ``unit_capture_edges`` (``dv/unit/capture/run.py --edges``) adds
the same rules to the unit bench: TDD and observation gaps in the first and
last beat (and the last beat of a 1,454-beat verify capture), a rail on the last
sample with ``CLIP_MAX`` at 0 and 1, rails on Q at both ends of the scale, a
sample with I and Q both at a rail counted once, and delays of -1, -0.3,
0.05, 255.5 and 256.3 samples judged by the adaptation model.

Each closed-loop case takes about 12 seconds of simulation besides its
calibration.

Table ownership and engine hangs
--------------------------------

``dv/tests/loop_guard.py`` looks for two kinds of release blocker on the
closed-loop bench: tables that reach the active bank without a verify that
judged them, and an engine step that never ends. Each case is its own
``run.py`` suite, named ``loop_`` and the case name. Expected values come
from the adaptation description, the interface specification and the
adaptation model, and the receiver noise is off unless a case says
otherwise. The whole set takes about five minutes of simulation.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``guard_commit_steps``
     - in generate, verify before, commit and verify after, a software
       ``COMMIT``, a shadow-table write and an ``ACT_TAPS`` write for the
       owned chain are refused and change nothing, and the DAC output then
       matches the tables of the current coefficients
   * - ``guard_commit_pending``
     - a software commit taken in solve, with its point 2,900 beats past
       the start of generate. The iteration finishes, the bound checkers see
       no engine table write while the swap is pending, and the DAC output
       matches the tables of the coefficients that were kept
   * - ``guard_commit_lead``
     - the engine swap comes ``COMMIT_LEAD`` cycles after the commit step
       begins, for leads of 256 and 100, without ``LATE_COMMIT``
   * - ``guard_commit_wait``
     - a software commit 100,000 beats ahead holds the capture back, so the
       step still reads capture 90,000 cycles after the start with no
       discard. A stop written there at ``C`` reads in ``SEQ_STATUS`` as
       pending in capture at ``C + 1`` and no longer busy at ``C + 3``,
       with no event, no discard and no skip bit. The coefficients stay,
       the commit is still pending, and the bank changes exactly at the
       point without ``LATE_COMMIT``
   * - ``guard_commit_stop``
     - a software commit written in solve, with its point 400,000 beats
       after the start, holds generate back. A stop written there at ``C``
       reads in ``SEQ_STATUS`` as pending in generate at ``C + 1`` and no
       longer busy at ``C + 3``, with no event and no discard. The current
       coefficients stay, ``ACT_STATUS`` still shows the commit pending with
       both banks loaded, and the bank changes exactly at the point without
       ``LATE_COMMIT``. The DAC output then matches the tables of the old
       coefficients and not those of the discarded pending ones
   * - ``guard_init_pending``
     - an initialise written while a software commit is pending ends after
       its point with both banks holding the tables of the current
       coefficients
   * - ``guard_initialise``
     - both banks after an initialise match the actuator model of the
       current coefficients sample by sample
   * - ``guard_zero_gain``
     - feedback of the receiver DC alone, with ``ALIGN_RATIO`` at 16, passes
       the delay search with the delay and taps of the model and fits a zero
       gain, which fails the gain check. The iteration ends in
       ``ALIGN_FAIL`` alone with ``ITER_CYCLES`` at zero, ``G``, ``d``,
       ``W`` and ``S`` still at their reset value, and the coefficients and
       banks unchanged
   * - ``guard_small_gain``
     - a receiver gain of -95 dB, with the noise on, gives a fitted gain of
       about one LSB, far below the bound of the gain check. The delay is
       read back as the model's, the alignment ends in ``ALIGN_FAIL`` alone
       without publishing its fit, and a whole iteration at that gain ends
       the same way
   * - ``guard_verify_zero_gain``
     - with both verify captures seeing the receiver DC alone, the
       iteration ends with ``ITER_DONE`` and no failure bit (a failed verify
       alignment raises no ``ALIGN_FAIL``), and the DAC output matches the
       coefficients kept or restored
   * - ``guard_gain_limit_zero``
     - ``GAIN_LIMIT`` at zero writes zero tables, which are on the DAC during
       verify after and are rolled back with ``ROLLBACK`` and ``ITER_DONE``
       alone
   * - ``guard_first_reason``
     - a zero drive under a rail window counts a clipping discard and not a
       low-power one, and a zero drive with an observation dropout counts an
       observation discard
   * - ``guard_verify_power_edge``
     - a tone at a quarter of the sample rate gives the verify capture
       before the commit a constant ``|x|^2``. The capture is kept with
       ``LOW_POWER`` at its rule value (1,454 beats, sum shifted right by 12)
       and discarded one above it, which with one try ends in ``ROLLBACK``,
       ``ITER_DONE`` and ``SKIPPED``
   * - ``guard_empty_mask``
     - a start in idle mode and a start in continuous mode with an empty
       mask raise nothing and leave the engine idle
   * - ``guard_bypass_verify``
     - current coefficients whose tables the model finds 3.6 times worse
       are rolled back in traffic. With bypass set from correlate on, or
       from verify after on, every try of the verify capture is discarded
       under the TDD rule, so the iteration ends in ``ROLLBACK``,
       ``ITER_DONE`` and ``SKIPPED`` with three TDD discards and the skip
       bit. With bypass set only through the main capture the tables are
       judged and rolled back as in traffic. The DAC output keeps the old
       tables every time
   * - ``guard_shadow_dropped``
     - a stop in generate and a rollback by the verify both leave the
       shadow bank marked not loaded (``ACT_STATUS`` 0x9 with bank 1
       active). A software ``COMMIT`` with bypass clear is then refused and
       changes nothing. In bypass the commit is taken, the dropped bank
       becomes active and clearing bypass is refused until the loaded bank
       is committed back. With a commit of the dropped bank pending far
       ahead, clearing bypass is refused as well. The DAC output keeps the
       old tables
   * - ``guard_feedback_step``
     - the same tables must be rolled back when a -10 dB feedback step of
       200 cycles falls inside the verify capture before the commit

``dv/tests/loop_bypass_edge.py`` places bypass exactly at the edges of the
verify capture before the commit, with ``MU`` at zero, ``REFINE`` at zero and
one try. A calibration run without bypass reads the verify buffer after a
stop in commit and finds the name ``N0`` of its first beat from the model
drive. Each case then repeats that run with one ``ACT_CTRL`` write at an
exact cycle and checks from its own buffer that the capture still starts at
``N0``. Each case is its own suite (``loop_`` and the case name) and takes
about half a minute.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``bypass_edge_set_last``
     - bypass set at ``N0 + 1452``, so only the last captured beat is
       bypassed. The capture is discarded under the TDD reason, and with one
       try the iteration ends in ``ITER_DONE``, ``ROLLBACK`` and ``SKIPPED``
       with the shadow bank not loaded (``ACT_STATUS`` 0x9)
   * - ``bypass_edge_set_after``
     - bypass set at ``N0 + 1453``, one cycle later. No captured beat is
       bypassed, the capture is judged and the engine reaches commit with no
       discard
   * - ``bypass_edge_clear_first``
     - bypass set in correlate and cleared at ``N0 - 1``, so the first
       captured beat is the first one not bypassed. The capture is judged
   * - ``bypass_edge_clear_late``
     - bypass cleared at ``N0``, so the first captured beat is still
       bypassed. Discarded and rolled back as in ``bypass_edge_set_last``

In every one the coefficients are unchanged and the DAC output matches the
tables in use once bypass is clear.

``guard_feedback_step`` puts a -10 dB feedback step inside the verify
capture before the commit of tables 3.1 times worse. The steadiness check
discards that try, with one count in ``DISCARD_UNSTEADY`` and none in the
other discard counters, and the tables roll back.

Stop cases
----------

``dv/tests/loop_stops.py`` checks where a stop takes effect and what it
leaves behind, on the closed-loop bench with the receiver noise off. Each case
is its own ``run.py`` suite (``loop_`` and the case name). Chains start from
near-identity coefficients with their tables in both banks and bank 1
active. Every case reads back the engine status bits,
``ITER_CYCLES``, the discard counters, ``ACT_STATUS`` and the current,
previous and pending coefficients, and where tables could have changed it
compares a DAC dump with the actuator model of the tables that must be in
use. Expected values come from the outcome table of the interface
specification (section Engine access rules) and from the adaptation model.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``stop_holdoff_verify_before``
     - the power floor is raised in generate, so the first try of the verify
       capture before the commit is discarded. A stop in the hold-off that
       follows reads as pending in verify before at ``C + 1`` and busy is
       clear at ``C + 3``. No bit is raised, one discard is counted, the
       coefficients stay and the shadow bank is marked not loaded
       (``ACT_STATUS`` 0x9). The DAC output matches the old tables
   * - ``stop_holdoff_verify_after``
     - the same stop in the hold-off of the verify capture after the commit,
       with ``COMMIT_LEAD`` at 100. The swap back is pending at ``C + 7``,
       and the iteration ends with ``ROLLBACK`` alone, ``ITER_CYCLES`` at
       zero, one discard, ``ACT_STATUS`` 0x9 and the DAC output on the old
       tables
   * - ``stop_quiet_held_commit``
     - a software commit swaps at ``P`` while the main capture waits for it.
       A second ``COMMIT`` written at ``P + 8`` is held, and a stop at
       ``P + 12`` ends the wait with busy clear by ``C + 3``. With its point
       20,000 beats ahead the held commit swaps exactly at its point and lane,
       seen in ``ACT_STATUS`` and on the DAC, without ``LATE_COMMIT``. With
       its point already passed it is a late commit. The DAC shows the swap
       at ``(A + 1, 0)``, and ``LATE_COMMIT`` is read clear before ``A + 3``
       and set from then on, ``A`` being the first cycle after the wait
   * - ``stop_select_settle``
     - with ``SETTLE`` at 6,000, a stop 200 cycles into select is still
       pending in select 3,000 cycles later. Busy clears within a poll of
       the end of the settle, no capture is made (the first words of the
       ``z`` buffer are unchanged) and nothing else changes
   * - ``stop_commit_settle``
     - with ``SETTLE`` at 6,000, a stop after the engine swap is still
       pending in commit 3,000 cycles later and ends with ``ROLLBACK``
       alone once the settle is over, with the old tables back on the DAC
   * - ``stop_capture_try``
     - a stop 200 cycles into a running main capture try lets the try run
       to its end. A kept try fills the buffer with 2,731 beats of the model
       DAC output and raises nothing. A discarded last try raises ``SKIPPED``
       and the skip bit, and a discarded first try of three counts one
       discard and starts no further try
   * - ``stop_held_commit_edge``
     - the same late ``COMMIT`` written at ``C - 4``, ``C - 3`` and ``C - 2``
       before the stop at ``C``, and at ``C + 2`` to ``C + 5`` after it. Each
       is accepted and swaps once at lane 0 with ``LATE_COMMIT``, either held
       and taken in a cycle from ``C + 1`` to ``C + 3`` or taken in its own
       cycle
   * - ``stop_verify_last_try``
     - with one try, the power floor raised before the verify capture and a
       stop written 200 cycles into the running try. The try is discarded
       with the stop pending, so the iteration must end with the stop's row
       of the outcome table plus the bits of the failed capture other than
       ``ITER_DONE``. Before and after the commit that is ``ROLLBACK`` and
       ``SKIPPED``, each with the skip bit, one discard, ``ITER_CYCLES`` at
       zero and ``ACT_STATUS`` 0x9
   * - ``stop_verify_align_fail``
     - the receiver gives its DC offset alone from correlate on, so the gain
       check of the verify capture before the commit fails. A stop written
       200 cycles into verify before must end the iteration with
       ``ROLLBACK`` alone, the bit of the failed verify without ``ITER_DONE``
   * - ``stop_edge_commit``, ``stop_edge_decide``, ``stop_edge_end``
     - stops written in the two cycles around the step boundary from verify
       before to commit, from verify after to decide, and from decide to the
       closing cycle. The step field read at ``C + 1`` names the step that
       takes the stop, and the outcome must be that step's row of the outcome
       table. A stop that reaches the closing cycle must change nothing
   * - ``stop_edge_next``
     - the same around the end of decide in continuous mode over chains 0
       and 1, with one more stop seen in the first cycle of the select of
       chain 1. Every stop must leave the engine idle within 2,000 cycles,
       with chain 1 untouched
   * - ``stop_sweep_quiet``, ``stop_sweep_holdoff``
     - with every try below the power floor, a stop is written in each cycle
       from just before the quiet wait of the main capture (one try) or
       the end of the hold-off after its first try (two tries) until the try
       has started. Each stop either ends the wait at once with no further
       discard and no ``SKIPPED``, or lets the try run, which counts one more
       discard and raises ``SKIPPED``. The stops must switch from the first
       kind to the second exactly once
   * - ``stop_generate_wait``
     - a software commit swaps bank 0 (other tables) in at ``P`` while
       generate waits for it, and a stop is written in each cycle from ``P``
       to ``P + 10``. A stop taken in the wait leaves bank 1 loaded with the
       old tables, so a software ``COMMIT`` of it is accepted and the DAC
       shows the old tables. A stop taken after generate began leaves bank 1
       not loaded, the ``COMMIT`` is refused and the DAC keeps the other
       tables. The stops must switch from the first kind to the second
       exactly once

The edge and sweep cases cannot see the boundary in advance, because the
quiet wait and the hold-off do not show in the step field. They first run the
same script without a stop, once with a poll to find the boundary within 16
cycles and once with a read every other cycle to find it within two. The
stop runs then repeat that script with the stop at an exact cycle, and every
run starts from the same beat so that the engine timing repeats.

In ``stop_verify_last_try`` and ``stop_verify_align_fail`` the failed
verify before the commit raises ``ROLLBACK`` (and ``SKIPPED`` for the
discarded capture) besides the bits of the stop's row, as the interface
specification gives (section Engine access rules). A stop seen in the last cycle of
verify before, of verify after or of decide is taken by that step, and one
seen in the first cycle of commit or decide by the new step. One seen in the
closing cycle reads as pending there and changes nothing, and in continuous
mode the engine still goes idle within 2,000 cycles. Counted from the
first cycle of the capture step (known to within one cycle), a stop written
17 cycles later still ends the quiet wait and one written 18 cycles later
lets the try run. Counted from the first cycle of the hold-off, with a
hold-off of 256, the same happens at 275 and 276 cycles, so a quiet wait of
the same length follows the hold-off. The
wait of generate is left after the cycle ``P + 4`` in which the commit flag
clears. The rollback after a stop in the verify-after hold-off runs in the
decide step, with the old bank back about ``C + 107`` and busy clear about
``C + 109`` at a ``COMMIT_LEAD`` of 100.

Steadiness and loading cases
----------------------------

``dv/tests/loop_steady.py`` checks the steadiness rule of the verify
captures, and ``dv/tests/loop_loading.py`` the solver loadings and the
readback after a pivot failure. Each case is its own ``run.py`` suite
(``loop_`` and the case name). Every case that disturbs the feedback first
runs the same iteration undisturbed to find where its verify captures fall. Expected
outcomes come from the outcome table of the interface specification, and
where a capture is read back the adaptation model recomputes its segment
test.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``steady_step_1db_*``, ``steady_step_10db_*``, ``steady_dropout_*``
     - a -1 dB or -10 dB gain step, or a dropout of 100 beats, at 1/8, 1/2
       or 7/8 of the window, before or after the commit. Before the commit
       the try is discarded (``DISCARD_UNSTEADY`` counts it), the retry follows
       after the hold-off and the 3.1 times worse tables roll back. The
       middle position runs once more as the only try, which skips the chain
       with the disturbed try in the buffers and unsteady in the model.
       After the commit the iteration rolls back at once without a retry,
       and the disturbed capture is still in the buffers and unsteady in the
       model
   * - ``steady_dropout_short``
     - a dropout of 20 beats inside one segment is caught as well, with
       three tries and as the only try
   * - ``steady_after_at_once``
     - the -10 dB step in the middle of the verify after the commit, as a
       case of its own
   * - ``steady_all_tries``
     - with ``STEADY_RHO`` at 1 every try is unsteady: three discards, then
       ``SKIPPED``, ``ROLLBACK`` and ``ITER_DONE``, and the same capture is
       steady at the reset threshold
   * - ``steady_worse_2x``, ``steady_worse_3x``
     - tables written by software that the model finds 2 and 3 times worse,
       on chain 0 and on the chain with index shift 1, roll back through the
       compare
   * - ``loading_*``, ``refined_loading_*``
     - ``LOADING`` (200 to 24) and ``REFINED_LOADING`` (2 to 16), written as
       soon as a poll reads solve and 10,000 cycles into solve, inside the
       refinement. The written run gives ``x0`` and ``dc`` bit for bit equal
       to an untouched run of the same capture. In the next run the item
       that the register governs (``x0`` or ``dc``) lies at least four times
       closer to the model solution with the new value than with the old,
       and ``x0`` is also within ``kappa·2^-15`` of it
   * - ``solution_pivot_zero``
     - every ``dc`` and ``x0`` word reads zero after a pivot failure that
       follows a normal solve

Review cases
~~~~~~~~~~~~

``dv/tests/loop_review.py`` judges the refined loading, the steadiness check
and the solver readback once more from the interface specification and the
adaptation model, where the cases above leave part of a rule open. Each case
is its own ``run.py`` suite (``loop_`` and the case name). A disturbance
lands 96 samples inside the first or the last segment of the verify window,
where a small step may stay below ``STEADY_RHO``. The expected outcome is
therefore taken from the segment test of the model on the capture that the
buffers keep, never assumed. Before the commit the only try is kept in the
buffers by a stop written once the step has passed, which ends the iteration
in commit when the try was steady.

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``review_budget``
     - iterations at the reset settings with ``REFINE_THRESHOLD`` at
       zero, so all 12 refinement steps run, one kept and one rolled back by
       the compare, then the first again at the reset threshold. No capture
       is retried, ``ITER_CYCLES`` is at most 250,000 and equals the cycles
       from select to the last decide cycle found from ``irq``. The step
       figures of the iteration table (adaptation description, Iteration) are
       not checked one by one
   * - ``review_readback``
     - a solve at the reset loadings on two data taps, stopped in generate.
       ``dc`` is within -60 dB of the float64 solution of the loaded system
       and ``x0`` within ``kappa·2^-15``, reads of the solution from six word
       indices, each after its own ``MEM_ADDR`` write, give items within the
       norm error of the model, the word past the end is refused, and
       ``UNREFINED_ERR`` and the pending coefficients follow from the items
   * - ``review_loading_edge``
     - the first cycle of solve is found from ``SEQ_STATUS`` reads one cycle
       apart. ``LOADING`` or ``REFINED_LOADING`` written with its access
       phase in the last cycle of correlate is used by that solve, and written
       in the first cycle of solve it is not, so ``x0`` and ``dc`` read as in
       the unwritten run
   * - ``review_step_1db_*``, ``review_step_10db_*``, ``review_dropout_*``
     - a -1 dB or -10 dB step, or a dropout of 100 beats, in the first and in
       the last segment, before or after the commit. An unsteady try before
       the commit skips the chain with one count in ``DISCARD_UNSTEADY``, and a
       steady one goes on to commit. After the commit an unsteady capture
       rolls back at once with the first try in the buffers, and a steady one
       goes to the compare
   * - ``review_dropout_short_after``
     - a dropout of 20 beats in segment 7 of the capture after the commit
   * - ``review_all_tries``
     - with ``STEADY_RHO`` at 1 and two tries, the first unsteady try counts
       in ``DISCARD_UNSTEADY`` while the step still reads verify before and no
       status bit is set, verify before lasts two tries and the hold-off, and
       the iteration ends with ``SKIPPED``, ``ROLLBACK`` and ``ITER_DONE``, an
       exact ``ITER_CYCLES``, the shadow bank not loaded and the current and
       previous coefficients unchanged
   * - ``review_worse_2x``, ``review_worse_3x``
     - the tables of ``steady_worse_2x`` and ``steady_worse_3x``, each chain
       run twice on the same beats and receiver noise, once stopped after
       verify before. The buffers then give ``E`` and ``X`` of both captures,
       and the outcome must be the exact rollback rule of the adaptation
       description, or a rollback at once when the capture after the commit
       is unsteady

With all 12 refinement steps the iteration takes
244,872 cycles (kept) and 244,626 cycles (rolled back), and at the reset
``REFINE_THRESHOLD`` the refinement leaves early and the iteration takes
238,920 cycles, as in ``adapt_time``, which therefore does not measure the
longest iteration. The -1 dB steps 96 samples inside the edge segments are
steady in the model (largest ``|g_k|/X_k`` 0.020 to 0.037) and the block
keeps them too. Every -10 dB step and dropout there is unsteady in the model
and handled as the outcome table requires. In ``review_worse_2x`` the tables
on chain 0 give ``q`` = 1.609 against 1.578, only 2 % past the margin. A
case that wants every 2 times worse table rolled back can fail on a correct
block, because the adaptation description keeps such tables in 2.9 to
12.6 % of iterations.

An unsteady try counts in ``DISCARD_UNSTEADY`` alone, so every review and
steadiness case also requires the other discard counters to stay at zero.

Random soak
-----------

The soak cases mix what the directed cases test one at a time. A seeded
generator picks random actions on random chains and places them in traffic,
so a case is reproduced exactly from the seed in its name. The generator
keeps the stimulus inside what the model can predict, and it issues refused
accesses on purpose, each followed by a read of what it must not have
changed. The rules it keeps are these:

- thresholds, gains and the window of a stage are written 48 cycles or more
  after the stage was disabled,
- every pulse is loaded before its stage is enabled,
- bypass is cleared only when both banks of the chain have every entry
  written, so no table read meets an unwritten entry,
- a chain under the bound check has stage 2 on and bypass set throughout, its
  ``CFR_RESID`` and ``CFR_DROP2`` are never cleared, and its ``tvalid`` is held
  low from every reset until stage 2 is on again.

Top-level soak
~~~~~~~~~~~~~~

``dv/tests/cases_soak.py`` gives four ``tb_top`` cases, compared with the
transmit model in every cycle like the stream cases. Traffic on every chain
is a sequence of random stretches (OFDM at the chain's level or louder, noise,
sparse peaks, full-scale samples, zeros) with TDD bursts of random length and
random single-cycle holes. The actions are table loads and patches, commits
at near, past, wrapped and far points and with lane 3, bypass, shift and tap
changes, CFR enables, windows and settings, pulse edits and reads, counter
reads and clears, interrupt enables and W1C clears, unmapped, read-only,
partial-strobe and unaligned accesses, engine register limits and short
resets of 1 to 8 cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Mix
   * - ``soak_registers_1201``, ``soak_registers_5813``
     - 120,000 cycles weighted to the register rules, tables and commits, with
       resets
   * - ``soak_traffic_2719``
     - 150,000 cycles weighted to CFR enables and settings, no reset, chain 3
       under the bound check
   * - ``soak_traffic_7741``
     - as above with resets, chain 1 under the bound check

Every seed also steers one chain, near the start and then at random, into
the two refusals of a shadow bank that is not loaded. A taps write in bypass
unloads both banks, one bank is loaded and committed and bypass is cleared,
so a ``COMMIT`` is refused. Bypass is then set, a ``COMMIT`` to the unloaded
bank is taken, and clearing bypass while it is pending is refused. The
generator counts every write it expects to be refused for this reason alone,
wherever it comes from. The case fails when the model takes one of them or
when either count is zero, and the counts are written to ``meta.txt`` of the
case. The closed-loop soak below checks its software chains the same way.
The top-level soak counts 17 and 17 such refusals of a ``COMMIT`` and of a
bypass clear in ``soak_registers_1201`` and 26 and 25 in
``soak_traffic_2719``. The closed-loop soak counts 23 and 23
(``soak_loop_3308``), 59 and 57 (``soak_loop_6007``), 33 and 34
(``soak_loop_1065``) and 23 and 22 (``soak_loop_2068``) on its software
chains.

Each case takes about 60 to 80 seconds on one core with its model.

Closed-loop soak
~~~~~~~~~~~~~~~~

``dv/tests/loop_soak.py`` runs the adaptation engine on some chains while
the generator above works on the others, which the engine never owns. The
run is a sequence of epochs. Each epoch writes random ``SETTLE``, ``RETRY``
and ``REFINE`` values, then starts one operation: a single iteration, a
single iteration with a stop, continuous mode over a random mask with a
stop, an initialise with or without a stop, or a reset at a random cycle of
a single iteration. Stops come at a random cycle up to the bound below.
Within the first settle after the start, a second start, an initialise,
mode 3 and a read of a refused memory must answer ``pslverr``. Half of the
epochs start with a software commit on the engine chain whose point lies up
to 400 beats ahead, so the operation starts with a commit pending, and one
in five sets bypass on an engine chain while the operation runs. Some epochs
end with a short reset, after which the engine chains are set up again.

Whether that commit is taken depends on how the last iteration on the chain
ended, which the script cannot know in advance. The bench therefore logs
its answer (``WANY``) instead of comparing it, and the script reads
``SEQ_STATUS``, ``ACT_CTRL`` and ``ACT_STATUS`` just before it and
``ACT_STATUS`` just after. The check expects ``pslverr`` exactly when a
commit is pending or when bypass is 0 and the shadow bank is not loaded,
and it fails when the engine is not idle, because the answer is then
undecided. A commit must leave both loaded flags as they were, and a taken
commit must read as pending in the next access. In the first epoch after the
setup or a reset, ``ACT_STATUS`` must read 0xC with bypass clear, because the
setup loads and commits both banks. After an iteration that ended without
keeping its tables (a stop after generate, a rollback, a discarded verify),
``ACT_STATUS`` reads 0x4 or 0x9 when both banks were loaded before, and with
bypass clear the commit is refused. Note that this check takes the loaded
flags from the design's own ``ACT_STATUS``, so it shows that the answer
follows the flags, not that the flags are right. The flags after a stop and
a rollback are checked against the specification in ``guard_shadow_dropped``.

There is no wait in the script, so every command runs at the cycle the
generator gave it. The transmit model therefore predicts every read and
response of the software chains in advance, and the bench compares them as
they happen. The engine chains and the engine bits of ``IRQ_STATUS`` are
left out of the model. A 12,000-cycle dump in each epoch is compared with
the model output of the software chains beat by beat.

The idle check reads ``SEQ_STATUS`` at the bound after the start, or after
the stop when there is one, and requires step, busy and stop pending to be
zero. The bound is the 250,000-cycle total of the adaptation description,
plus, for every try beyond the first, the hold-off, the capture and the
quiet wait of the main capture and of both verify captures, plus twice any
``SETTLE`` above 512, with ``REFINE`` at 12 or below. For an initialise it
is two table generations, one commit, one decide and two quiet waits (4,624
cycles). The script also reads ``SEQ_STATUS``
every 4,096 cycles (256 for an initialise) to log when the engine went idle. After every epoch the
engine status bits are read, cleared in a random subset and read again, and
a single iteration that was not stopped must have raised at least one of
them. ``ITER_CYCLES`` must stay within the bound whenever ``ITER_DONE`` is
set, and a ``SKIPPED`` epoch must have added at least as many discards as
``RETRY`` allows tries. The engine chains carry the drive signal of the
closed-loop cases with a 1,500-beat TDD gap every 30,000 beats and rare
single-beat holes, so about one capture in five is discarded.

.. list-table::
   :header-rows: 1

   * - Case
     - Mix
   * - ``soak_loop_3308``
     - five epochs on chain 0 (a single iteration, continuous mode, single
       and initialise with a stop, an initialise), chains 1 to 3 in software
   * - ``soak_loop_6007``
     - five epochs of the stopped and reset kinds on chains 1 and 2, chains 0
       and 3 in software
   * - ``soak_loop_1065``
     - five epochs of every kind on chain 3, chains 0 to 2 in software
   * - ``soak_loop_2068``
     - five epochs of the stopped and reset kinds on chains 0 and 3, chains 1
       and 2 in software

The last two seeds were chosen because they meet the refused commit on an
engine chain, and each requires at least one, so a change of the generator
that loses it fails the case. The commits on engine chains were answered as
follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Commits
     - Refused
   * - ``soak_loop_3308``
     - 2
     - 0
   * - ``soak_loop_6007``
     - 1
     - 0
   * - ``soak_loop_1065``
     - 2
     - 1 (``ACT_STATUS`` 0x4)
   * - ``soak_loop_2068``
     - 3
     - 2 (``ACT_STATUS`` 0x4)

Every refusal and every taken commit matches the rule. Each case is its own ``run.py`` suite (``loop_soak_3308``,
``loop_soak_6007``, ``loop_soak_1065``, ``loop_soak_2068``) and takes about
50 to 85 seconds of simulation and 55 seconds of model. Pulse
edits are left to the top-level soak, because every pulse version costs the
model a pass over the whole segment.

Gate level
----------

Two checks run synthesized netlists. They sit outside CI because they need
the OpenROAD flow, and ``make gates-synth`` builds their netlists first with
the project configuration, stopping after Yosys (``build/gates/syn``).

Every simulation, proof and gate-level check runs the modules at their
default sizes. The reduced units of the layout (design description, section
Size parameters) are built for synthesis and layout only.

Reset from X
~~~~~~~~~~~~

``make gates`` starts each netlist from X in Icarus with the ASAP7 RVT cell
models. The testbench holds ``rst_n`` low for four cycles with every other
input at X. It then idles the inputs (no beat, no APB transfer, no command,
settings at random) and checks that every control output is 0 or 1 in each
of the next 64 cycles. The top-level netlist must also hold every control
output at 0 from the first clock edge in reset.

One chain alone synthesizes to about 677,000 cells, far too many for Icarus,
so we check the units that drive the control outputs. A sub-module that does
not drive one is kept out as a black box in synthesis and left as an empty
shell in simulation, where its outputs float. A control output that still
comes out known does not depend on it.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Empty shells
     - Control outputs checked
   * - ``sbd_dpd`` with ``sbd_regs``
     - 16,090
     - ``sbd_chain``, ``sbd_engine``
     - ``s_axis_tx_tready``, ``s_axis_obs_tready``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``irq``, and in reset also ``m_dac_valid`` and
       ``m_obs_sel``
   * - ``sbd_actuator``
     - 2,703
     - ``sbd_act_lane``
     - ``m_valid`` (``m_dac_valid`` at the top), ``active_bank``,
       ``commit_pending``, ``commit_late``, ``resid_inc``, ``sat_pulse``
   * - ``sbd_sequencer``
     - 6,812
     - none
     - ``obs_sel`` (``m_obs_sel`` at the top) and the 50 other control bits
       it sends to the engine units and registers

The top level only gates ``m_dac_valid`` and ``m_obs_sel`` with ``rst_n``, so
after reset they are checked in the actuator and sequencer. Once a unit has
been laid out, its check takes the routed netlist (``6_final.v`` of the unit
in ``PNR_DIR``) in place of the synthesized one. The ``regs`` check joins the
synthesized top-level glue with the routed register block. APB keeps
``PSEL`` low in reset, so the testbench drives the select and enable low and
leaves every other input at X. The setup phase of a transfer may fall in the
last reset cycle, and the register block captures it there.

Netlist in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gates-top GATES_TOP_UNIT=<unit>`` builds the Verilator testbench of
``make test`` with the routed netlist of one layout unit in place of the
unit's RTL, and runs the case chosen for the unit in ``dv/gates/gates.mk``
against the model. A case is a top-level case of ``make test``, or a
closed-loop case when only the adaptation engine runs the unit, and it is
the shortest one whose checks depend on the unit's results. Every instance
whose parameters equal those of the layout takes the netlist, and any other
keeps its RTL and is named in the log. The run fails when no instance took
the netlist, or when the netlist's outputs changed fewer than 16 times,
which means that the case never ran the unit. Checker binds that read
inside the replaced unit are left out. ``make gates-layouts`` does the same
for every unit in ``PNR_DIR``, one after the other, and names the units laid
out at a reduced size as not run, because their netlists match no instance.
``make gates-top-synth`` runs a synthesized netlist instead (the CORDIC of
``GATES_SYN_UNITS``).

Verilator runs the ASAP7 combinational cell models as they are, but not the
flip-flop models. In a random run of the CORDIC netlist against its RTL, 178
of 400 cycles differed in Verilator while Icarus matched every cycle. The
testbench therefore replaces the D flip-flops that synthesis uses with plain
behavioural models. A netlist with any other sequential cell fails to build.

Results
~~~~~~~

The results of ``make gates`` and ``make gates-top`` are in the README
(Measured results). The case of every unit is set in ``dv/gates/gates.mk``,
and the table gives some of them. ``cfr_subtract`` is laid out with two
generators, so its netlist matches no instance and it is not run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Case
     - Instances with the netlist
   * - ``regs``
     - ``dir_registers``, ``dir_register_walk``, ``dir_apb_in_reset`` and
       ``dir_apb_held_reset``
     - 1
   * - ``cfr_alpha``, ``cfr_alloc``, ``cfr_search_ctrl``, ``cfr_cancel_ctrl``, ``chain_input``
     - ``dir_isolated_peak``
     - 4, one per chain (``cfr_alloc`` 8, one per stage of each chain)
   * - ``top_glue``
     - ``dir_reset_traffic``
     - 1
   * - ``sequencer``, ``engine_regs``
     - ``control_reset_capture``
     - 1
   * - ``divider``, ``stream``, ``ram_sp``, ``align_ctrl``, ``capture_ctrl``, ``capture_rules``, ``corr_control``, ``corr_z_term``, ``corr_readback``, ``corr_schedule``, ``corr_tree``
     - ``adapt_tap_sets``
     - 1 (``stream`` also feeds the 84-bit y buffer, and ``ram_sp`` is the 96-bit z buffer, so the y buffer keeps its RTL)
   * - ``sqrt_rom``, ``engine_select``
     - ``control_verify_discard``
     - 1
   * - ``tablegen_terms``, ``tablegen_norm``, ``tablegen_clamp``
     - ``corner_verify_discard``
     - 1
   * - ``solver_load``, ``solver_ctrl``, ``solver_route``, ``solver_update``, ``refine_ctrl``
     - ``adapt_solution``
     - 1

Both checks fail on a faulty netlist. With the reset of one flip-flop
removed from a copy of a netlist (``access_reg`` in the registers,
``active_bank`` in the actuator, ``state_reg[0]`` in the sequencer)
``make gates`` fails, and so does a missing netlist. With one XNOR cell of
the CORDIC netlist changed to XOR, ``dir_isolated_peak`` reports 1,012
mismatching cycles, and with the AND gate that drives ``prdata[3]`` of a
routed register block changed to an OR, ``dir_registers`` fails at the
``ID`` read. A random gate change elsewhere in the register block can pass
``dir_registers``, because the case reads out only part of the block. The
register block therefore also runs ``dir_register_walk`` and
``dir_apb_in_reset``, which read out every register, and
``dir_apb_held_reset``.

Static timing
-------------

Every layout unit is timed before placement with ``make pnr-sta`` and after
layout by the final checks of ``make pnr``. Both judge setup and hold at the
slow and fast corners, and a unit passes only with no negative slack in any
of the four. Unit ports carry budgets that add up to one cycle across every
boundary, so units that pass are evidence for the assembled block. The whole
block is timed as one netlist before placement by ``make synth-full`` with
the block's own port budgets and every layout unit kept as a module of its
own, which covers every path between units as the layouts will join them.
``make budget-check`` reads the port delays that the SDC sets on every
layout unit and checks, for every unit-to-unit net bit of the block, that the
driver's output delay and each receiver's input delay add up to at least the
cycle and that the hold points meet. It also checks the block and reset
budgets, and fails on any SDC line it cannot read. CI runs it.
