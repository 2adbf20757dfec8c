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
     - both CFR stages on the CFR target signal, bit-exact, with PAPR and EVM
       judged apart in ``cfr_target_figures`` (see below)
   * - ``cfr_overload_random_*``
     - dense random peak trains with TDD gaps, counters matched to the model
   * - ``cfr_overload_lanes``
     - the winning peak in every block offset while every generator is busy

CFR target
----------

The case ``cfr_target`` plays the CFR target signal into all four chains with
both CFR stages on and the actuator in bypass, using the recommended pulse
and settings of the design description (section CFR cancellation). The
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
     - reported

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

Gate level
----------

Two checks run synthesized netlists. They sit outside CI because they need
the OpenROAD flow, and ``make gates-synth`` builds their netlists first with
the project configuration, stopping after Yosys (``build/gates/syn``).

Reset from X
~~~~~~~~~~~~

``make gates`` starts each netlist from X in Icarus with the ASAP7 RVT cell
models. The testbench holds ``rst_n`` low for four cycles with every other
input at X. It then idles the inputs (no beat, no APB transfer, no command,
settings at random) and checks that every control output is 0 or 1 in each
of the next 64 cycles. The top-level netlist must also hold every control
output at 0 from the first clock edge in reset.

The whole block has about four million cells, far too many for Icarus, so we
check the units that drive the control outputs. A sub-module that does not
drive one is kept out as a black box in synthesis and left as an empty shell
in simulation, where its outputs float. A control output that still comes
out known does not depend on it.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Empty shells
     - Control outputs checked
   * - ``sbd_dpd`` with ``sbd_regs``
     - 16,362
     - ``sbd_chain``, ``sbd_engine``
     - ``s_axis_tx_tready``, ``s_axis_obs_tready``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``irq``, and in reset also ``m_dac_valid`` and
       ``m_obs_sel``
   * - ``sbd_actuator``
     - 2,724
     - ``sbd_act_lane``
     - ``m_valid`` (``m_dac_valid`` at the top), ``active_bank``,
       ``commit_pending``, ``commit_late``, ``resid_inc``, ``sat_pulse``
   * - ``sbd_sequencer``
     - 6,812
     - none
     - ``obs_sel`` (``m_obs_sel`` at the top) and the 50 other control bits
       it sends to the engine units and registers

The top level only gates ``m_dac_valid`` and ``m_obs_sel`` with ``rst_n``, so
after reset they are checked in the actuator and sequencer. A routed netlist
can take the place of a synthesized one, for example
``make gates GATES_NETLISTS.sequencer=build/pnr/sequencer/results/asap7/sbd_sequencer/base/6_final.v``.

Netlist in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gates-top`` builds the Verilator testbench of ``make test`` with one
unit netlist in place of the unit's RTL and runs one case against the model.
The default is the CORDIC in ``dir_isolated_peak``. Each chain has its own
CORDIC, so all four instances are gates, and the DAC output must match the
model bit for bit. The netlist is ``sbd_cordic`` with ``USER_W`` = 5, as
``sbd_cfr_search`` instantiates it (16,979 cells). The netlist is wrapped in
the RTL header of the unit, and the run stops when an instance gets ports of
other widths or asks for other parameter values than the netlist was built
with. ``GATES_TOP_UNIT``, ``GATES_TOP_NETLIST`` and ``GATES_TOP_CASES``
select another unit, netlist or case.

Verilator runs the ASAP7 combinational cell models as they are, but not the
flip-flop models. In a random run of the CORDIC netlist against its RTL, 178
of 400 cycles differed in Verilator while Icarus matched every cycle. The
testbench therefore replaces the four D flip-flops that synthesis uses
(``DFFHQNx1``, ``DFFHQNx2``, ``DFFHQNx3`` and ``DFFHQx4``) with plain
behavioural models. A netlist with any other sequential cell fails to build.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Netlists
     - Result
   * - ``make gates``
     - synthesized ``sbd_dpd``, ``sbd_actuator`` and ``sbd_sequencer``
     - pass, in 7 s
   * - ``make gates GATES_NETLISTS.sequencer=...``
     - routed ``sbd_sequencer`` of the layout run
     - pass
   * - ``make gates-top``
     - synthesized ``sbd_cordic`` in ``dir_isolated_peak``
     - pass, bit for bit, in about 2 minutes with the build

We have seen each check fail. With the reset of one flip-flop removed from a
copy of the netlist (``access_reg`` in the registers, ``active_bank`` in the
actuator, ``state_reg[0]`` in the sequencer) ``make gates`` fails, and so
does a missing netlist. With one XNOR cell of the CORDIC netlist changed to
XOR, ``dir_isolated_peak`` reports 1,012 mismatching cycles. The routed
CORDIC of the layout run is built with ``USER_W`` = 1, so it stops at the
port check and does not yet fit the top-level testbench.
