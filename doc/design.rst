Seablite-DPD design description
===============================

Each of the four transmit chains passes its samples through two stages of
peak-cancellation CFR and then through an eight-table memory-LUT actuator.
The datapath has a fixed latency of 148 cycles and never stalls. An
adaptation engine, shared by the chains, captures the actuator output with
the observation receiver and writes new tables into the shadow bank of one
chain at a time. This document gives the arithmetic of every unit exactly,
with its rounding and saturation, so that a bit-accurate model can be written
from it. Port timing and registers are in the interface specification.

Notation
--------

``>>`` is an arithmetic shift right, which rounds towards minus infinity.
``sat16(v)`` clamps ``v`` to [-32768, 32767]. A complex value ``a`` has parts
``a.I`` and ``a.Q``. ``|x|^2`` of a sample is ``x.I^2 + x.Q^2``, an unsigned
32-bit value (2^31 at most, for I = Q = -32768). Sample index ``P = 3c + l`` names lane ``l`` of input beat
``c``.

Chain pipeline
--------------

.. code-block:: text

   s_axis_tx -> input -> CFR stage 1 -> CFR stage 2 -> actuator -> m_dac
                 1 cycle   68 cycles      68 cycles     11 cycles

.. list-table::
   :header-rows: 1

   * - Point
     - Cycle holding input beat ``c``
   * - Input register (zeroed when not accepted)
     - ``c + 1``
   * - Stage 1 output, stage 2 input
     - ``c + 69``
   * - Stage 2 output, actuator input
     - ``c + 137``
   * - ``m_dac_data``
     - ``c + 148``

Both stages have the same structure. A stage searches its own input for
peaks, and subtracts pulses from a delayed copy of its input.

CFR peak search
---------------

Qualification
~~~~~~~~~~~~~

Let ``p(P)`` be ``|x|^2`` of stage input sample ``P`` and ``T`` the stage
threshold. Sample ``P`` is *qualified* when all of these hold, with window
``W`` of 1 to 4:

- ``p(P) > T^2``
- ``p(P) > p(P - k)`` for ``k = 1 .. W``
- ``p(P) >= p(P + k)`` for ``k = 1 .. W``

Samples before the first beat after reset count as zero.

Allocation and drops
~~~~~~~~~~~~~~~~~~~~

Block ``j`` holds the six samples ``P = 6j .. 6j + 5`` (input beats ``2j`` and
``2j + 1``). When the stage is enabled for the block (see the interface
specification), its qualified sample with the largest ``p`` is *picked*, the
earliest one on a tie. The pick is given to the lowest-numbered free
generator of the stage (0 to 5). A generator allocated in block ``j0`` is busy
for blocks ``j0 + 1`` to ``j0 + 25`` and free again from block ``j0 + 26``, so
its 128-sample pulse has ended before it is allocated again. A generator is
never preempted.

Every qualified sample of an enabled block that is not allocated is dropped:
either a larger sample won the block, or all six generators were busy. Each
drop adds one to the stage's counter (``CFR_DROP1`` or ``CFR_DROP2``).

Excess by CORDIC
~~~~~~~~~~~~~~~~

The cancellation amplitude ``alpha`` of a picked sample ``x`` is computed in
integers as follows, with ``T`` the stage threshold and ``g`` the stage gain
register.

1. ``X = x.I << 2``, ``Y = x.Q << 2``. If ``X < 0``, set ``X = -X``,
   ``Y = -Y`` and note a flip.
2. Vectoring, for ``i = 0 .. 15``: if ``Y >= 0`` then ``d_i = 1``,
   ``(X, Y) = (X + (Y >> i), Y - (X >> i))``; else ``d_i = 0``,
   ``(X, Y) = (X - (Y >> i), Y + (X >> i))``. Both right-hand sides use the
   old ``X`` and ``Y``.
3. ``KT = (T · 107922 + 2^13) >> 14`` and ``E = max(X - KT, 0)``.
4. Rotation from ``(X, Y) = (E, 0)``, for ``i = 0 .. 15``: if ``d_i = 1`` then
   ``(X, Y) = (X - (Y >> i), Y + (X >> i))``, else
   ``(X, Y) = (X + (Y >> i), Y - (X >> i))``.
5. If flipped, ``(X, Y) = (-X, -Y)``.
6. ``alpha.I = (X · g + 2^17) >> 18`` and ``alpha.Q = (Y · g + 2^17) >> 18``.

The vectoring step leaves ``X`` at ``K·|x|·4``, where ``K`` is the CORDIC gain
(1.64676) and 107922 is ``K·2^16``. Subtracting ``K·T`` before rotating back
makes the result ``K^2·(|x| - T)`` along the angle of ``x``, without a divide.
The gain register folds in ``1/K^2``, so ``g = 24167`` (``2^16/K^2``) cancels the
whole excess and smaller values cancel part of it. Every intermediate fits a
21-bit signed value and ``alpha`` fits 18 bits.

CFR cancellation
----------------

Pulse
~~~~~

Each chain has one 128-tap complex pulse ``h(k)``, ``k = 0 .. 127``, in Q1.15,
shared by both stages. Software writes it with tap 64 on the peak, normally
scaled so that ``h(64) = 32767``.

Generators and output
~~~~~~~~~~~~~~~~~~~~~

A generator allocated to the peak at sample ``P`` with amplitude ``alpha``
plays ``alpha·h(k)`` onto sample ``P - 64 + k`` for ``k = 0 .. 127``. The
stage output for sample ``n`` is

``y(n) = sat16((x(n)·2^15 - S(n) + 2^14) >> 15)``, applied to I and Q,

where ``S(n)`` is the exact complex sum over the stage's generators of
``alpha·h(n - P + 64)`` (``alpha.I·h.I - alpha.Q·h.Q`` for I and
``alpha.I·h.Q + alpha.Q·h.I`` for Q), and ``x(n)`` is the stage input. With no
generator playing, ``y(n) = x(n)``.

An isolated peak cancelled with ``g = 24167`` and ``h(64) = 32767`` leaves the
peak sample within 4 LSB of ``T`` in magnitude.

CFR bound and residual samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CFR bound is ``B = T2 + (T2 >> 4)``, about 0.5 dB above the stage 2
threshold. A sample at the actuator input (the stage 2 output) is a
*residual sample* when its beat was accepted, stage 2 is enabled for it, and
``|x|^2 > B^2``. Each residual sample adds one to ``CFR_RESID`` and also one to
``CFR_DROP2``, because a peak that is still above the bound after stage 2 has
in effect been dropped. Two overlapping pulses of one stage, or a peak wider
than the pulse main lobe, can leave such a sample while every peak was
allocated. Any output sample above the bound is therefore visible in
``CFR_DROP2``.

Recommended pulse and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pulse and the stage registers are software settings. For two 100 MHz
carriers at -50 and +50 MHz we recommend a least-squares low-pass pulse of
127 taps, symmetric about tap 64 with tap 0 at zero. It is designed flat
from 0 to 93 MHz and zero from 107 MHz, with equal weights on both bands,
and is then scaled to ``h(64) = 32767`` and rounded. The result is flat
within 0.4 dB up to 93 MHz, 4.9 dB down at the outer carrier edge
(99.14 MHz) and at least 28 dB down from 107 MHz.

A pulse of 128 taps cannot be flat up to the carrier edge and also low just
beyond it, because its transition band is about 14 MHz wide. We place the
transition across the carrier edge. Moving it outwards lowers the EVM on the
subcarriers only because part of the cancellation noise then lands in the
adjacent channel, where the DPD cannot remove it and it adds to the ACLR. We
keep the adjacent-channel power of the CFR output under -55 dBc, 10 dB below
the ACLR requirement.

Both thresholds are 7.43 dB above the input RMS. The PAPR is taken against
the mean power of the output, which the CFR lowers by about 0.04 dB, and
the samples left above T2 add less than 0.01 dB at the 0.01 % point, so the
PAPR comes out 0.04 to 0.05 dB above the thresholds. The 0.01 % point of one
record also moves from record to record, by 0.010 dB over the 32 records
below. We keep every record at least 0.02 dB under the target, which is
that spread plus 0.01 dB. Thresholds of 7.45 dB would leave the worst record
only 0.003 dB under the target.

Stage 1 has gain 16917 (70 % of full cancellation) and stage 2 has 24167.
Stage 1 then takes most of each excess and stage 2 the rest, so two close
peaks are not both cancelled in full from their original heights. The window
is 2. Windows 1 and 4 give the same figures on this signal, because the
samples run at five times the signal bandwidth and every peak is several
samples wide. Raising T1 above T2 only widens the PAPR spread and does not
lower the EVM.

We measure these settings on 32 records of the CFR target signal, each of
176,000 beats on all four chains. The signal, the EVM and the ACLR are
defined in the verification plan (section CFR target). Record 0 is the
record of ``cfr_target``. The cases ``cfr_records_0`` to ``cfr_records_3``
take eight records each and check every chain of every record against the
limits in the table below. The PAPR limit is the target less the margin,
the EVM limit is the worst figure we measured rounded up to 0.01 % (README,
Known issues), and the ACLR limit is the -55 dBc we keep for the CFR
output. ``cfr_records_0`` also checks that the model's DAC output in
``cfr_target``, which the RTL matches, equals the two stages run alone
sample for sample, because that is how the other records are measured.

.. list-table::
   :header-rows: 1

   * - Figure, per chain
     - Best
     - Worst
     - Limit
     - Target
   * - PAPR (dB)
     - 7.469
     - 7.479
     - 7.48
     - 7.5
   * - EVM on the subcarriers, worse carrier (%)
     - 2.371
     - 2.774
     - 2.78
     - 2.5
   * - EVM over the band (%)
     - 2.389
     - 2.788
     - none
     - none
   * - ACLR of the CFR output (dBc)
     - -57.4
     - -55.6
     - -55.0
     - -45

Every one of the 32 records has a carrier above 2.5 % on at least one
chain, and 92 of the 128 chains measured have one. The worst EVM and the
worst ACLR are on the same chain (record 17, chain 1, lower carrier).
``python3 dv/tests/cases_cfr.py --records`` prints every record and the
table above in about 3.5 CPU minutes.

The next table gives the worst figures over records 1 and 2 (eight chains)
for other pulses and stage 1 settings. T2 is 7.43 dB above the input RMS and
stage 2 has gain 24167 in every row.

.. list-table::
   :header-rows: 1

   * - Pulse
     - Stage 1
     - PAPR (dB)
     - EVM on subcarriers (%)
     - EVM over band (%)
     - ACLR (dBc)
   * - Hann-windowed sinc, 100 MHz cut-off
     - gain 24167, T1 = T2
     - 7.47
     - 2.67
     - 2.67
     - -54.4
   * - Least squares, 93 / 107 MHz
     - gain 24167, T1 = T2
     - 7.47
     - 2.68
     - 2.68
     - -56.3
   * - Least squares, 93 / 107 MHz (recommended)
     - gain 16917, T1 = T2
     - 7.48
     - 2.66
     - 2.66
     - -56.4
   * - Least squares, 93 / 107 MHz
     - gain 16917, T1 = T2 + 0.3 dB
     - 7.49
     - 2.66
     - 2.66
     - -56.4
   * - Least squares, 99.2 / 107 MHz, stopband weight 3
     - gain 16917, T1 = T2
     - 7.48
     - 2.62
     - 2.63
     - -51.7
   * - Least squares, 99.2 / 110 MHz
     - gain 16917, T1 = T2
     - 7.48
     - 2.57
     - 2.61
     - -48.3
   * - Least squares, 99.2 / 114 MHz
     - gain 16917, T1 = T2
     - 7.48
     - 2.53
     - 2.58
     - -46.4
   * - Least squares, 99.2 / 120 MHz
     - gain 16917, T1 = T2
     - 7.48
     - 2.46
     - 2.54
     - -44.5

At the same adjacent-channel power, every pulse shape we tried gives the
same EVM within about 0.03 %, and the stage settings move it by less than
that. The EVM only falls as the adjacent-channel power of the CFR output
rises. Only the last row meets the EVM target on these eight chains, and its
pulse fails the ACLR requirement before the PA adds anything. The
99.2 / 114 MHz pulse stays inside the -45 dBc allowed for the CFR output
alone, but it still misses the EVM target and uses up most of the room that
the DPD needs (see EVM budget below). The table is printed by
``python3 dv/tests/cases_cfr.py --sweep``.

EVM budget
~~~~~~~~~~

To see where the CFR-added EVM comes from, the model has a float
counterpart of the two stages (``cfr_stage_ideal``). It takes the excess
exactly and sums the pulses in floating point. As options, it gives every
qualified sample its own pulse instead of one per block, has any number of
generators, and takes the excess of a peak after the pulses already in
flight have been subtracted. We start from float cancellation with a pulse
that keeps all of its energy inside the carriers, and then add the
properties of the block one at a time until we reach the bit-accurate block.
The squared EVM that a step adds is its part of the error, so the parts sum
to the squared EVM of the block.

The table is for the worst carrier of the CFR target record (the upper
carrier of chain 1) with the recommended pulse and settings. The band EVM
and ACLR are those of the same chain.

.. list-table::
   :header-rows: 1

   * - Step
     - Part of the error
     - PAPR (dB)
     - EVM on the carrier (%)
     - Part (%²)
     - EVM over the band (%)
     - ACLR (dBc)
   * - Float cancellation, every peak, unlimited generators, excess after
       the pulses in flight, 2,047-tap pulse flat to 98.14 MHz and zero
       from 99.14 MHz, thresholds 7.454 dB above the input RMS
     - Floor at a PAPR of 7.5 dB
     - 7.499
     - 2.602
     - 6.770
     - 2.584
     - -85.0
   * - Thresholds lowered to 7.43 dB
     - Residual samples and margin below 7.5 dB
     - 7.476
     - 2.647
     - +0.237
     - 2.629
     - -85.0
   * - Recommended 128-tap pulse
     - Pulse truncation and out-of-band residue
     - 7.472
     - 2.594
     - -0.279
     - 2.586
     - -56.9
   * - Excess taken from the stage input
     - Over-cancellation
     - 7.473
     - 2.594
     - +0.002
     - 2.586
     - -56.9
   * - One peak per two-beat block
     - Missed peaks
     - 7.473
     - 2.594
     - +0.000
     - 2.586
     - -56.9
   * - Six generators per stage
     - Dropped peaks
     - 7.473
     - 2.594
     - +0.000
     - 2.586
     - -56.9
   * - Bit-accurate block
     - Arithmetic of excess and pulse
     - 7.473
     - 2.595
     - +0.001
     - 2.586
     - -56.9

The parts sum to 6.73 %², an EVM of 2.595 %. The table is printed by
``python3 dv/tests/cases_cfr.py --budget``, which also gives the floor of
the other seven carriers and the hard clip below.

Almost all of the error is the floor. A cancellation that keeps its error
inside the carriers removes each peak with a pulse about five samples wide,
which lowers the samples around the peak as well, and all of that energy
lands on the subcarriers. On this carrier the floor alone is 2.60 %, and it
is above 2.5 % on five of the eight carriers of the record (2.52 to
2.60 %). A hard clip at T2 adds only 1.19 % to this carrier, but it puts the
rest of its error across the whole 983 MHz (ACLR -41.2 dBc), so it is no
floor for a CFR.

The threshold step is the margin we leave below the PAPR target. On this
record the PAPR sits 0.043 to 0.046 dB above the thresholds. Of this, 0.040
to 0.041 dB is the drop of the mean output power, which every CFR causes
because it removes power at the peaks. Samples left above T2 add 0.002 to
0.005 dB at the 0.01 % point. The PAPR then stays 0.024 to 0.027 dB under
the target, more than the 0.02 dB we keep on every record.

The recommended pulse is the one part that lowers the EVM. Its transition
band runs from 93 to 107 MHz, so part of every pulse falls beyond the
carrier edges, where no subcarrier sees it. The price is an adjacent-channel
power of -56.9 dBc instead of -85 dBc.

Over-cancellation, missed peaks, drops and the integer arithmetic add
0.003 %² together, less than 0.001 % of EVM. Each stage cancels 945 to
1,015 peaks in the 528,000 samples of a chain, so two peaks seldom meet in
one block, and all six generators of a stage are seldom busy at once. The
few drops (at most one per stage and chain) are second peaks in a block.
Stage 1 takes 70 % of each excess and stage 2 cancels what is left, so the
overlap of close pulses costs almost nothing. The bit-accurate output lies
within 4 LSB of its float counterpart (one peak per block, six generators)
on every sample of all four chains.

The budget therefore leaves nothing for a change of the search or the
allocation. One peak per beat, an excess scaled by the pulses in flight and
a stage 2 without residual samples would recover the over-cancellation step
and the part of the threshold step that the samples above T2 cost. By the
slope of the threshold step that is about 0.05 %², which takes this carrier
from 2.595 % to about 2.585 %. We keep the RTL as it is. The only part large
enough to reach the target is the out-of-band residue of the pulse, about
0.5 %² more of it. The sweep above shows its price. The 99.2 / 114 MHz pulse
puts the CFR output at -46.4 dBc in the adjacent channel at worst and still
reaches only 2.53 % on the sweep records. The DPD cannot remove power that
is already in its input, and the closed loop meets -45 dBc at the PA output
by 0.45 dB, so by power addition such a pulse would leave the PA output near
-43 dBc (an estimate, the loop was not run with it). We keep the recommended
pulse, and the EVM target stays open, at 2.774 % on the worst of the 32
records.

Actuator
--------

Tables
~~~~~~

Each chain has eight tables ``t = 0 .. 7`` with a data tap ``m_t`` and an
index tap ``l_t``, both 0 to 3. An entry ``i`` (0 to 63) holds a gain
``G_i`` and a slope ``D_i``, each complex with 16-bit parts in Q2.14 (1.0 =
16384). The table generator writes ``D_i = G_(i+1) - G_i``. Each table of each
lane is a 128 x 64 RAM whose address MSB is the bank.

Index
~~~~~

For sample ``x(n)`` with ``p = |x(n)|^2`` and index shift ``s``:
``v = p << s``. If ``v >= 2^30`` then ``i = 63`` and ``f = 1023``, otherwise
``i = v >> 24`` and ``f = (v >> 14) & 1023``. Entry ``i`` therefore serves
``|x|^2`` from ``i·2^(-6-s)`` in full-scale units. The shift in force is the
one seen in the cycle when ``x(n)`` is at the actuator input.

Interpolation and sums
~~~~~~~~~~~~~~~~~~~~~~

For output sample ``n``, table ``t`` is read at the index ``(i, f)`` of
``x(n - l_t)``, and its interpolated gain is

``g_t = (G_i·1024 + f·D_i + 512) >> 10``, for I and Q separately.

The gains of the tables that share a data tap are summed and clamped:

``A_m = clamp(sum of g_t over tables with m_t = m, -2^17, 2^17 - 1)``.

The taps ``l_t`` and ``m_t`` of output sample ``n`` are the ones seen in the
cycle when ``x(n)`` is at the actuator input. They travel down the actuator
with the beat, like the shift and the bank, because the lanes use the index
taps three cycles later and the data taps six cycles later. For example, an
``ACT_TAPS`` write two cycles after bypass was set still leaves the unbypassed
beats in flight on the old taps.

Output
~~~~~~

``z(n) = sat16((sum over m = 0..3 of A_m·x(n - m) + 2^13) >> 14)``,

with exact complex products (``A.I·x.I - A.Q·x.Q`` and ``A.I·x.Q + A.Q·x.I``)
and the rounding applied to I and Q separately. A sample of an accepted beat
whose I or Q is clamped by ``sat16`` sets ``ACT_SAT``. A bypassed sample is
``z(n) = x(n)``. Memory taps reach back across beats, to samples that were
not accepted and, after a reset, to zeros.

Banks
~~~~~

Output sample ``n`` reads all eight of its tables from one bank, the active
bank if it is before the commit point and the other bank if it is at or after
it. A memory tap does not change the bank of a table read, so every table of
one sample comes from the same bank.

Identity tables have ``G_i = 16384``, ``D_i = 0`` in table 0 and zero in the
rest, with ``m_0 = 0``.

Unit interfaces
---------------

``sbd_dpd`` is the top. It holds the four chains, the adaptation engine,
the register block and the top-level glue. The glue keeps the beat counter
and the stream handshakes, gates the ready, DAC and observation-select
outputs with ``rst_n`` and merges the table writes and commits of the engine
with those of software. The top and the actuator only connect their
sub-modules, so every cell of them is in a layout unit. The transmit side is
built from the modules below, indented under the module that instantiates
them.
The engine units are listed in the adaptation description, section Units.

.. code-block:: text

   sbd_dpd                 top
     sbd_top_glue          beat counter, stream handshakes, reset gating, write merge
     sbd_regs              APB slave, interrupt, engine register port
       sbd_regs_chain      settings, counters, commit hold, CFR bound (x4)
     sbd_chain             CFR stages and actuator of one chain (x4)
       sbd_chain_input     input register, accepted flag to the actuator
       sbd_cfr_search      peak search of both stages
         sbd_cfr_search_ctrl  start-up mask, CORDIC turns of the stages
         sbd_cfr_peak      peak search of one stage (x2)
         sbd_cordic        excess over the threshold, shared by the stages
         sbd_cfr_alpha     gain multiply and rounding to alpha
         sbd_cfr_alloc     allocation and busy counters of one stage (x2)
       sbd_cfr_cancel      pulse cancellation of both stages
         sbd_cfr_cancel_ctrl  delay pointers, generator starts
         sbd_cfr_pulse     pulse RAM in flops, software and generator ports
         sbd_cfr_gen       one pulse generator (x6 per stage)
         sbd_cfr_subtract  delay RAM, pulse sum and subtraction (x2)
           sbd_ram_1r1w    delay RAM of one stage
       sbd_actuator        three lanes with their bank, history and output
         sbd_act_bank      commit point, lane banks, table write decode
         sbd_act_history   beat, index, tap and control delay lines
         sbd_act_lane      index, interpolation, tap sums, products (x3)
           sbd_ram_1r1w    one table (x8)
         sbd_act_output    output register, saturation pulse, residual count
     sbd_engine            adaptation engine

Signals below are per chain.

Search to cancellation
~~~~~~~~~~~~~~~~~~~~~~

The block whose first beat is at a stage's input in cycle ``t0`` is allocated
in cycle ``t0 + 36``. That stage's allocation port then carries a valid bit,
the generator number, the offset of the peak in the block (0 to 5) and
``alpha`` (18-bit I in the low half, Q in the high half). The cancellation unit
starts the generator so that tap 0 meets sample ``6j + offset - 64``. The
search unit also drives the busy flags of the twelve generators, which the
registers use for the pulse write rule, and the drop increments of each
block.

Inside the CFR units
~~~~~~~~~~~~~~~~~~~~

In the search, each ``sbd_cfr_peak`` hands its pick to the CORDIC with a
5-bit side band that carries the offset in the block and the number of
qualified samples (0 to 3). ``sbd_cfr_alpha`` returns ``alpha`` and the side
band of both stages, and the ``sbd_cfr_alloc`` of each stage allocates the
generator and counts the drops from them.

``PICK_DEPTH`` of ``sbd_cfr_peak`` is not a size parameter. It is the length
of the queue in front of the shared CORDIC, 3 for stage 1 and 4 for stage 2,
so that stage 1 issues in cycle ``t0 + 13`` and stage 2 in ``t0 + 14`` and the
two stages take alternate cycles on the CORDIC. ``sbd_cfr_alpha`` then holds
the stage 1 result for one cycle, and both stages allocate in cycle
``t0 + 36``. Other values move the allocation.

In the cancellation, every generator reads one word of each of the three
phase banks of ``sbd_cfr_pulse`` per cycle, where word ``w`` of bank ``b``
holds tap ``3w + b``. It passes its six products (I and Q of three lanes,
35 bits each) to the ``sbd_cfr_subtract`` of its stage. Both stages share the
delay write pointer and fill count kept in ``sbd_cfr_cancel_ctrl``.

``sbd_chain``, ``sbd_cfr_search`` and ``sbd_cfr_cancel`` hold only instances
and wires, so none of their logic is left outside the layout units.

Actuator to registers
~~~~~~~~~~~~~~~~~~~~~

The actuator takes the register values of bypass, shift and taps, the commit
request (a one-cycle pulse in cycle ``C + 1`` with the point), the table write
port and ``B^2``. It returns the active bank, the pending flag, a late-commit
pulse, a saturation pulse and the residual increment (0 to 3) per cycle.

RAM wrappers
~~~~~~~~~~~~

``sbd_ram_1r1w`` (one write port, one registered read port) and ``sbd_ram_sp``
(one registered port) hold a behavioural array in simulation. A read returns
its word in the cycle after the enabled edge, and the word stays on the
output while the read enable is low. The capture stream relies on this. It
reads a buffer word at lane 0 and takes lanes 1 and 2 from the RAM output in
the next two cycles, or later after a stall.

With ``SBD_ASAP7_MACROS`` defined the wrappers map arrays over 4,096 bits to
ASAP7 macros (``fakeram7_256x32`` for ``sbd_ram_sp``, ``fakeregfile_64x64`` or
``fakeregfile_128x64`` for ``sbd_ram_1r1w``), and smaller arrays stay flops.
The platform leaves the macro output unknown after any edge with the enable
(``ce_in`` or ``ren_in``) low. The macro branch therefore registers the read
enable and keeps the word of the last enabled read in a register of the
wrapper, which it returns after an edge with the read disabled. The read port
then returns the word of the flop build in every cycle, once the read enable
is known. The cost is one register of the word width, one enable flop and a
multiplexer per wrapper. The actuator tables and the CFR delay lines tie the
read enable of their ``sbd_ram_1r1w`` high and set its parameter
``READ_ALWAYS``, which leaves these out. A wrapper with macros stays a module
of its own in synthesis, so the tied enable alone would not remove them. The
testbench has its own models of the macros for that build.

Size parameters
~~~~~~~~~~~~~~~

A few modules take size parameters, so that a reduced copy can be laid out
as a unit of its own where the full module is too large for one layout run.
The defaults are the sizes of the chain, and the parent modules leave them
at their defaults. Only the defaults are simulated and shipped, so a
reduced unit is evidence of area and timing only.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Sets
   * - ``sbd_act_lane``
     - ``TABLES``
     - 8
     - tables of the lane, an even number up to eight
   * - ``sbd_act_lane``
     - ``TAPS``
     - 4
     - memory taps, four or two
   * - ``sbd_cfr_pulse``
     - ``READERS``
     - 12
     - generator read ports, both stages together
   * - ``sbd_cfr_pulse``
     - ``TAPS``
     - 128
     - pulse words
   * - ``sbd_cfr_subtract``
     - ``GENS``
     - 6
     - generators summed, an even number up to six

Adaptation engine
-----------------

This section gives the rules of the adaptation engine where they touch the
transmit datapath and the registers. The adaptation description
covers its units (capture and alignment, correlation engine, solver,
table generator and sequencer) in full.

Commit and capture
~~~~~~~~~~~~~~~~~~

A swap is never placed inside a capture window of the same chain. A commit
for the chain under capture, whether requested by software or by the table
generator, is held until the capture window has passed the actuator output,
and a capture starts only after any pending swap of its chain has passed.
Commits of other chains proceed. A held commit is still pending, so table
writes to that chain stay refused until it has taken place. A software
commit for a chain whose iteration has reached generate, and has not yet
decided, is refused, because the engine writes that chain's shadow bank
then and a swap would turn it into the active bank.

Verify against the actuator input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The verify step must judge the tables, not the coefficients. An error
computed from the coefficients alone, ``e = u(y)^T c - z``, stays small when
the new tables are wrong (for example when the gain limit clamps one of two
tables on a data tap), because ``c`` still maps the feedback back onto ``z``.
The verify capture therefore records the latency-matched actuator input
``x`` beside the feedback, once before the commit and once after it, and
compares the normalised errors ``E = sum |ỹ - x|^2`` and ``X = sum |x|^2`` of
the aligned feedback ``ỹ`` under the rollback rule of the adaptation
description (section Decide).

A chain in bypass sends ``x`` itself to the PA, so a verify capture taken in
bypass would find the same small error for any tables. The select unit
delays the bypass bit of the chain along with ``x`` and shows a bypassed
verify beat as not valid, so the capture is discarded and, once its tries
run out, the iteration rolls back.

Steady feedback
~~~~~~~~~~~~~~~

The compare assumes that the observation path has one gain through each
verify capture, so the correlator also checks that the gain stays put
(adaptation description, section Steadiness). A wider margin does not help
against a gain step, because it lets worse tables through as well. Each
verify capture covers 4,096 samples, and the correlator sums ``g_k`` and
``X_k`` over its 16 segments of 256 samples in the same pass as ``E`` and
``X``, at two cycles a sample. A small unit beside the lane sum
(``sbd_corr_steady``) tests each finished segment exactly, with one
shift-and-add multiplier, while the next segment accumulates. The sequencer
reads the verdict with ``E`` and ``X``, so a feedback fault can cost an
iteration but never keeps worse tables.

Table and tap ownership
~~~~~~~~~~~~~~~~~~~~~~~

Initialise, shadow-table writes, coefficient writes, tap writes and shift
changes are refused for a chain while an iteration owns it. Taps and the
index shift change only in bypass, and bypass is cleared only when the
active bank was loaded after the last tap or shift change, so a rollback
always returns to tables built for the taps in force.

When an iteration ends after generate without keeping its tables, the
sequencer pulses ``shadow_drop`` for the chain in the cycle that it leaves
its last locked step, and the register block marks the shadow bank not
loaded. A software commit is refused while bypass is clear and the shadow
bank is not loaded, and bypass cannot be cleared while a commit to such a
bank is pending, so rejected or unjudged tables never reach the DAC.

Solver readback
~~~~~~~~~~~~~~~

The solution items of ``MEM_DATA`` (memory 6) come from a registered port of
the solver. The register block addresses it with the item of the next
cycle, as it does the capture and accumulator RAMs, so the word is in place
in the setup phase of the read. The select of one of 24 entries, the shift
by its exponent and the saturation therefore end in a flop inside the
solver instead of running on into the register block, where they would be
the solver's longest path before placement. A solve that ends with a pivot
failure leaves the vector file with partial substitutions, so both ``dc``
and ``x0`` read as zero until the next solve.

The correlator reads the vector of a refinement request (``x`` for the
residual, ``p`` for the product) through a second registered port of the
solver. Its operand file addresses entry 0 while it waits and entry
``k + 1`` in the load cycle that captures entry ``k``, so the load takes 24
cycles and the register adds no cycle to the request. Entry 0 is read in
the start cycle, so the solver must hold the vector from the cycle in which
it raises ``corr_start``. It does, because every pass has drained before the
refinement asks for a product or a residual.

Inside the solver, the MAC reads the vector file through a third registered
port, which selects the entry, aligns it to the block exponent of the row
and rounds it to 18 bits. It is addressed with the issue index, a cycle
before the operand stage, so the word arrives together with the matrix RAM
data and the substitutions keep their length. The early read is exact only
because the control never writes the vector file or changes the block
exponent in a cycle that issues a vector operand. The solver unit bench
checks this on every issue.

Reads after reset
~~~~~~~~~~~~~~~~~

The RAM behind a ``MEM_DATA`` read is read one cycle ahead, so a read set up
in the first cycle after reset, or held through the reset, would take the
word that the RAM read in the last reset cycle. In reset the sequencer may
still show an iteration from before it, and at power-up its state is
unknown, so that word cannot be trusted. The two flops that delay ``busy``
for the refusal therefore reset to busy, and every read of memories 0, 1, 2,
5 or 6 set up in the last reset cycle or in the first cycle after it is
refused, whatever the length of the reset. From the second cycle after reset
the RAM has been read for the register block in a cycle in which the engine
was idle, at the address that ``MEM_ADDR`` holds after reset.
