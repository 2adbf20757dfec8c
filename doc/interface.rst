Seablite-DPD interface specification
====================================

Seablite-DPD has one clock, ``clk`` (327.68 MHz), and one synchronous active-low
reset, ``rst_n``. Every port below is sampled or driven on the rising edge of
``clk``. This document gives what is seen at the ports and registers, and is
complete enough to build a reference model and tests from. The number formats
and algorithms behind the transmit datapath are in the design description.

Time and naming
---------------

A free-running 32-bit beat counter counts clock cycles. It is zero in every
cycle in which ``rst_n`` is low and in the first cycle after reset, and it
increments by one at every rising edge at which ``rst_n`` is high, wrapping
modulo 2^32. The value of the counter during a cycle is called the cycle
number below.

The transmit beat presented on ``s_axis_tx`` in cycle ``c`` is called input
beat ``c``. Within a beat, lane 0 is the earliest sample. The sample index of
lane ``l`` of input beat ``c`` is ``3c + l``.

The same beat reaches the actuator input in cycle ``c + 137``. This cycle
number is the beat's *name*, and points in time for bank swaps are given as a
name and a lane. Two names are compared modulo 2^32 with a half-range window:
``a`` is earlier than ``b`` when ``(a - b) mod 2^32`` is at least 2^31.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, for the whole block
   * - ``s_axis_tx_tdata``
     - in
     - 384
     - Chain ``k`` in bits ``[96k+95:96k]``
   * - ``s_axis_tx_tvalid``
     - in
     - 4
     - One bit per chain
   * - ``s_axis_tx_tready``
     - out
     - 4
     - High in every cycle except reset and the first cycle after it
   * - ``m_dac_data``
     - out
     - 384
     - Same packing as the input
   * - ``m_dac_valid``
     - out
     - 4
     - Accepted input beat, 148 cycles later
   * - ``s_axis_obs_tdata``
     - in
     - 96
     - Observation beat, 14-bit I/Q sign-extended into 16-bit fields
   * - ``s_axis_obs_tvalid``
     - in
     - 1
     - Observation beat valid
   * - ``s_axis_obs_tready``
     - out
     - 1
     - Same timing as ``s_axis_tx_tready``
   * - ``m_obs_sel``
     - out
     - 2
     - Chain routed to the observation receiver
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address, bits ``[1:0]`` ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt

Sample packing
~~~~~~~~~~~~~~

A beat is 96 bits. Sample ``j`` (lane ``j``) sits in bits ``[32j+31:32j]``
with I in the low 16 bits and Q in the high 16 bits, both two's complement.
Full scale is 1.0 = 32768, so the format is Q1.15. The observation input uses
the same packing with 14-bit values sign-extended to 16 bits.

Transmit streams
----------------

The transmit datapath advances on every cycle and never stalls, so every
chain carries three samples per clock. In each cycle a chain takes input beat
``c`` as *accepted* when ``s_axis_tx_tvalid`` and ``s_axis_tx_tready`` are both
high. A beat that is not accepted enters the datapath as three zero samples.
TDD transmit-off is signalled by holding ``tvalid`` low.

Input beat ``c`` appears on ``m_dac_data`` in cycle ``c + 148``, and
``m_dac_valid`` in that cycle is high exactly when the beat was accepted. The
output data of a beat that was not accepted is forced to zero, and so
``m_dac_data`` is zero in every cycle in which ``m_dac_valid`` is low,
including reset. Note that only the final output is forced: pulses of the CFR
and the memory taps of the actuator see the datapath values of such beats,
which can be non-zero near accepted beats.

Observation stream
------------------

``s_axis_obs_tready`` follows the timing of ``s_axis_tx_tready``. The feedback
data is not used by the transmit datapath. ``m_obs_sel`` is zero after reset.
It takes the chain of an iteration in the second cycle of the select step and
keeps it until the next select step, so while the engine is idle or
initialises it still names the chain of the last iteration.

Every select step waits ``SETTLE`` cycles, also when ``m_obs_sel`` already
names the chain. When no commit of the chain is pending, the first beat of
the main capture is the one on ``m_dac_data`` in cycle ``M + SETTLE + 20``,
where ``M`` is the cycle in which ``m_obs_sel`` takes the chain. The first
beat of the verify capture before the commit is the one on ``m_dac_data`` 19
cycles after the first cycle of verify before, and that of the capture after
the commit is the one ``SETTLE + 21`` cycles after the cycle in which
``SETTLE`` is read after the swap (``n + 5`` for a swap in beat ``n``). These
two hold for the first try, because no other commit of the chain can be
pending then.

APB
---

The APB4 slave answers every transfer with zero wait states: ``pready`` is
high in the access phase of every transfer, except in reset and in the one
case of a transfer held through a reset, given below. Read data is
taken in the setup phase, and ``prdata`` is zero in the access phase of a
write. A write takes effect at the rising edge that ends its access phase. If
that access phase is in cycle ``C``, the new value is seen by the logic from
cycle ``C + 1``. This is called a write at ``C`` below. A write is accepted
or refused on the state of cycle ``C``, so a ``COMMIT`` in the cycle in which
a pending swap takes place is refused, because the commit still reads as
pending there.

A transfer whose setup phase is in the last cycle of reset has its access
phase in the first cycle after reset. It completes there with ``pready``
high and takes effect like any other transfer, and so does a transfer whose
setup phase is in the first cycle after reset. Note that the read data of
the first kind is taken in the reset cycle, so it is the reset value only
when ``rst_n`` has been low for at least two cycles.

A master whose transfer is in its access phase when a reset comes, or whose
setup phase falls in any reset cycle but the last, sees ``pready`` low and
holds the access phase until reset ends. Such a transfer is carried out with
one wait state. In the first cycle after reset ``pready`` is low and the
transfer is decoded as in a setup phase, so a read returns the register's
value in that cycle. In the second cycle after reset the transfer completes
with ``pready`` high and takes effect like any other, and a write is a write
at that cycle. In general, an access phase outside reset that does not
directly follow its setup phase gets this one wait state.

A transfer answers ``pslverr`` and changes nothing when:

- the address is not in the register map (reads return zero),
- it writes a read-only register,
- it is a write with ``pstrb`` other than ``4'b1111``,
- or it breaks an access rule given with the register.

Registers
---------

Every register is 32 bits wide. Bits outside the fields listed below read as
zero and are ignored on write. The access types are:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Access
     - Behaviour
   * - RW
     - Reads return the last accepted value, or the reset value, unless the register says otherwise
   * - RO
     - A write answers ``pslverr`` and changes nothing
   * - WO
     - A write has the side effect given with the register, reads return zero
   * - RC
     - Saturating counter, a write of any value clears it
   * - W1C
     - A write clears the bits written as one and leaves the others

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5BD00001
     - Block identifier and version
   * - 0x004
     - ``BEAT_COUNT``
     - RO
     - 0
     - Beat counter in the setup-phase cycle
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[20:0]`` status per source, see Interrupt below
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - ``[20:0]`` enable per status bit
   * - 0x010
     - ``TBL_ADDR``
     - RW
     - 0
     - ``[5:0]`` entry, ``[8:6]`` table, ``[13:12]`` chain
   * - 0x014
     - ``TBL_GAIN``
     - RW
     - 0
     - ``[15:0]`` gain I, ``[31:16]`` gain Q, held for the next entry write
   * - 0x018
     - ``TBL_SLOPE``
     - RW
     - 0
     - ``[15:0]`` slope I, ``[31:16]`` slope Q, a write stores the entry
   * - 0x020
     - ``PULSE_ADDR``
     - RW
     - 0
     - ``[6:0]`` tap, ``[13:12]`` chain
   * - 0x024
     - ``PULSE_DATA``
     - RW
     - none
     - ``[15:0]`` tap I, ``[31:16]`` tap Q of the addressed tap

Chain registers
~~~~~~~~~~~~~~~

Chain ``k`` (0 to 3) has its registers at ``0x100 + 0x100·k`` plus the offset
below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CFR_CTRL``
     - RW
     - 0
     - ``[0]`` stage 1 enable, ``[1]`` stage 2 enable, ``[5:4]`` window ``W - 1``
   * - 0x04
     - ``CFR_THR1``
     - RW
     - 0x7FFF
     - ``[15:0]`` stage 1 threshold amplitude ``T1``, unsigned Q1.15
   * - 0x08
     - ``CFR_THR2``
     - RW
     - 0x7FFF
     - ``[15:0]`` stage 2 threshold amplitude ``T2``
   * - 0x0C
     - ``CFR_GAIN1``
     - RW
     - 24167
     - ``[15:0]`` stage 1 gain, unsigned, 24167 is unit cancellation
   * - 0x10
     - ``CFR_GAIN2``
     - RW
     - 24167
     - ``[15:0]`` stage 2 gain
   * - 0x14
     - ``CFR_DROP1``
     - RC
     - 0
     - Stage 1 dropped peaks, saturating
   * - 0x18
     - ``CFR_DROP2``
     - RC
     - 0
     - Stage 2 dropped peaks and residual samples, saturating
   * - 0x1C
     - ``CFR_RESID``
     - RC
     - 0
     - Residual samples above the CFR bound, saturating
   * - 0x20
     - ``ACT_CTRL``
     - RW
     - 0x1
     - ``[0]`` bypass, ``[6:4]`` index shift ``s``
   * - 0x24
     - ``ACT_TAPS``
     - RW
     - 0x76543210
     - Table ``t`` in ``[4t+3:4t]``: data tap ``m_t`` in ``[4t+1:4t]``, index tap ``l_t`` in ``[4t+3:4t+2]``
   * - 0x28
     - ``ACT_STATUS``
     - RO
     - 0
     - ``[0]`` active bank, ``[1]`` commit pending, ``[2]`` bank 0 loaded, ``[3]`` bank 1 loaded
   * - 0x2C
     - ``COMMIT_BEAT``
     - RW
     - 0
     - Name of the beat of the next commit point
   * - 0x30
     - ``COMMIT``
     - WO
     - none
     - ``[1:0]`` lane of the commit point, a write requests the commit, reads return zero
   * - 0x34
     - ``GAIN_LIMIT``
     - RW
     - 24576
     - ``[15:0]`` limit of ``|G|`` for the table generator, unsigned Q2.14, at most 32767

An increment of an RC counter in the same cycle as its clearing write is
counted after the clear. Every counter stops at 2^32 - 1. This holds for the
chain counters above and for the discard counters of the adaptation engine.

Adaptation engine registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers belong to the adaptation engine of the adaptation
description.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - ``SEQ_CTRL``
     - RW
     - 0
     - ``[1:0]`` mode (0 idle, 1 single iteration, 2 continuous), ``[5:4]`` chain of a single iteration or initialise, ``[11:8]`` chain mask of continuous mode, ``[15:12]`` correlator lane rotation
   * - 0x044
     - ``SEQ_CMD``
     - WO
     - none
     - ``[0]`` start, ``[1]`` stop, ``[2]`` initialise, reads return zero
   * - 0x048
     - ``SEQ_STATUS``
     - RO
     - 0
     - ``[3:0]`` step, ``[5:4]`` chain, ``[8]`` busy, ``[9]`` stop pending, ``[19:16]`` chains skipped in the last round
   * - 0x04C
     - ``SETTLE``
     - RW
     - 512
     - ``[15:0]`` cycles after ``m_obs_sel`` changes
   * - 0x050
     - ``RETRY``
     - RW
     - 0x04000003
     - ``[3:0]`` tries of a capture, ``[31:16]`` hold-off cycles between tries
   * - 0x054
     - ``CLIP_MAX``
     - RW
     - 16
     - ``[15:0]`` clipped feedback samples allowed in a capture
   * - 0x058
     - ``LOW_POWER``
     - RW
     - 0x00100000
     - Lowest mean ``|z|^2`` of a capture (full scale 2^30)
   * - 0x05C
     - ``ALIGN_RATIO``
     - RW
     - 20
     - ``[7:0]`` peak-to-mean ratio of the delay search, Q4.4
   * - 0x060
     - ``LOADING``
     - RW
     - 8
     - ``[7:0]`` diagonal loading in mantissa steps
   * - 0x064
     - ``MU``
     - RW
     - 0x8000
     - ``[15:0]`` update step, unsigned Q1.15 (0x8000 is 1.0)
   * - 0x068
     - ``REFINE``
     - RW
     - 12
     - ``[4:0]`` refinement steps, at most 20
   * - 0x06C
     - ``REFINE_THRESHOLD``
     - RW
     - 0x100
     - Early exit threshold of the refinement
   * - 0x070
     - ``VERIFY_MARGIN``
     - RW
     - 37888
     - ``[15:0]`` verify margin, Q0.16 (reset 0.578, set from the spread of the verify error)
   * - 0x074
     - ``COMMIT_LEAD``
     - RW
     - 64
     - ``[8:0]`` beats between a commit request and its point, at most 256
   * - 0x078
     - ``REFINED_LOADING``
     - RW
     - 8
     - ``[7:0]`` loading of the refined system in mantissa steps, as ``LOADING`` (zero refines ``A`` alone)
   * - 0x07C
     - ``STEADY_RHO``
     - RW
     - 3264
     - ``[15:0]`` steadiness threshold ``rho`` of the verify captures, Q0.16 (reset 0.0498, set from the spread of steady captures), zero turns the check off
   * - 0x080 to 0x08C
     - ``DISCARD_TDD``, ``DISCARD_OBS``, ``DISCARD_CLIP``, ``DISCARD_LOWPWR``
     - RC
     - 0
     - Discarded captures by first reason of the capture rules, saturating
   * - 0x090
     - ``ALIGN_DELAY``
     - RO
     - 0
     - ``[7:0]`` integer delay, ``[31:16]`` fraction
   * - 0x094 to 0x0AC
     - ``GAIN_I``, ``GAIN_Q``, ``DC_I``, ``DC_Q``, ``RECIP_I``, ``RECIP_Q``, ``RECIP_SHIFT``
     - RO
     - 0
     - Alignment results, sign-extended
   * - 0x0B0 to 0x0BC
     - ``FARROW0`` to ``FARROW3``
     - RO
     - 0
     - Interpolator taps ``h_-1`` to ``h_2``, sign-extended
   * - 0x0C0
     - ``ITER_CYCLES``
     - RO
     - 0
     - Cycles of the last finished iteration, select to decide
   * - 0x0C4
     - ``UNREFINED_ERR``
     - RO
     - 0
     - ``[15:0]`` unrefined error of the last solve, Q0.16
   * - 0x0C8
     - ``DISCARD_UNSTEADY``
     - RC
     - 0
     - Verify tries discarded because the feedback was not steady, saturating
   * - 0x0D0
     - ``MEM_ADDR``
     - RW
     - 0
     - ``[15:0]`` word index, ``[19:16]`` memory, ``[21:20]`` chain, ignored for
       memories 0, 1, 2, 5 and 6
   * - 0x0D4
     - ``MEM_DATA``
     - RW
     - none
     - 32-bit word at ``MEM_ADDR``, which then increments

``MEM_DATA`` reaches the memories below a 32-bit word at a time, lowest word
first. In memories 3 to 5 word ``2i`` holds the I part of item ``i`` and word
``2i + 1`` its Q part. A coefficient write keeps bits ``[17:0]`` of the word,
and a read returns the 18-bit part sign-extended. An accumulator item is the
96-bit real part in words 0 to 2 and the 96-bit imaginary part in words 3 to
5, in two's complement. A solution item holds a 28-bit I mantissa in bits
``[27:0]``, a 28-bit Q mantissa in bits ``[55:28]`` and an unsigned exponent
``E`` in bits ``[61:56]``, for the value ``mantissa·2^-E`` in coefficient
units, where 1.0 is the identity coefficient (16384 in Q4.14). Items 0 to 23
are ``dc`` and items 24 to 47 are ``x0``. Both read as zero after a solve
that ended with ``PIVOT_FAIL``, until the next solve. The pending
coefficients stay readable after a stop has discarded them, until the next
solve.
A ``y`` item holds its 84 bits in bits ``[83:0]``, and bits 84 to 95 read as
zero. After reset the current and previous coefficients of every chain are
the identity postdistorter: item 0 reads 1.0 (I part 16384) and every other
part is zero. The pending coefficients and the solver solution read as zero
after reset, until the first solve.

The engine replaces the current and previous coefficients of a chain as
whole vectors, one cycle after it requests the swap of commit (the pending
vector becomes current and the current one previous) and one cycle after it
requests the swap back of decide (the previous vector becomes current again).
Each ``MEM_DATA`` read returns the word of its setup-phase cycle, so a read
of memories 3 and 4 during commit or decide is never refused but can mix
two vectors when it spans one of these cycles. Software that needs one
consistent vector reads it while the chain is not owned.

.. list-table::
   :header-rows: 1

   * - Memory
     - Contents
     - Words per item
     - Words
     - Access
   * - 0
     - ``z`` (or ``x``) capture buffer, 2,731 items
     - 3
     - 8,193
     - read while the engine is idle
   * - 1
     - ``y`` capture buffer, 2,731 items
     - 3
     - 8,193
     - read while the engine is idle
   * - 2
     - Accumulators, 326 items: ``A_ij`` for ``i <= j`` row by row (``A_0,0``
       to ``A_0,23``, then ``A_1,1`` onwards), then ``b_0`` to ``b_23``, then
       ``Ee`` and ``Ez``. From the first verify pass of an iteration until the
       next correlate, items 324 and 325 hold ``E`` and ``X`` of the last verify
       pass in their real parts instead
     - 6
     - 1,956
     - read while the engine is idle
   * - 3
     - Current coefficients of the chain, 24 items
     - 2
     - 48
     - read and write, write refused while an iteration owns the chain
   * - 4
     - Previous coefficients of the chain, 24 items
     - 2
     - 48
     - read
   * - 5
     - Pending coefficients, 24 items
     - 2
     - 48
     - read while the engine is idle
   * - 6
     - Solver solution, ``dc`` then ``x0``, 48 items
     - 2
     - 96
     - read while the engine is idle

The step field of ``SEQ_STATUS`` reads 0 (idle), 1 (select), 2 (capture),
3 (align), 4 (correlate), 5 (solve), 6 (generate), 7 (verify before),
8 (commit), 9 (verify after), 10 (decide) or 11 (initialise).

An iteration, and likewise an initialise, owns the chain named by the chain
field of ``SEQ_STATUS`` in every cycle in which the busy bit is set.
Ownership starts in the first cycle that reads step 1 or 11, and ends after
one closing cycle that reads step 0 with busy still set. In continuous
mode this closing cycle still belongs to the chain that has just finished,
and the next chain is owned from the first cycle of its select step. The
stop pending bit clears one cycle after busy.

``ITER_CYCLES`` counts the cycles from the first cycle of select to the
last cycle of decide, both included, so the closing cycle is not counted.

``SEQ_STATUS[19:16]`` is updated when a round ends. In continuous mode a
round ends with the iteration after which the sequencer goes idle or moves
to a chain with a number that is not higher. In single mode every iteration
is a round of its own, so the field shows the chain of the last iteration
only if that iteration was skipped, and an iteration that was not skipped
clears it. When ``SEQ_CTRL`` is switched from continuous to single mode
during an iteration, the round ends with that iteration, whatever the
number of the single-mode chain. For example, with chain 0 skipped and a
switch to chain 3 written while chain 1 runs, the field reads 0b0001 from
the end of the iteration on chain 1 until the end of the one on chain 3.

Engine access rules
~~~~~~~~~~~~~~~~~~~

These accesses answer ``pslverr`` and change nothing, and a refused read
returns zero. Limits apply to the field value, after the unused bits are
dropped (``GAIN_LIMIT`` = 0x10000 writes 0):

- ``SEQ_CTRL`` with mode 3, ``REFINE`` above 20, ``COMMIT_LEAD`` above 256,
  and ``GAIN_LIMIT`` above 32767 or while an iteration owns its chain;
- ``SEQ_CMD`` with start or initialise while the engine is busy, or with
  more than one of its three bits set, whether the engine is busy or not;
- ``MEM_DATA`` with a memory number above 6, a word index at or past the
  end of the memory (the Words column above), a read of memories 0, 1, 2, 5
  or 6 while the engine is busy, and a write to any memory other than the
  current coefficients, or to them while an iteration owns the chain;
- a shadow-table write, ``ACT_TAPS`` write or shift change for a chain that
  an iteration owns, and a ``COMMIT`` for such a chain from the first cycle
  of its generate step to the last cycle of decide, or during initialise.

Initialise is covered by every rule above that names an iteration, because it
owns its chain in the same way. An initialise of a chain whose commit is
pending waits for that swap before it writes the shadow bank.

A read of memories 0, 1, 2, 5 or 6 is also refused when the engine is busy
in the cycle before its setup phase, so one whose setup phase falls in the
first idle cycle after an iteration is refused. The RAMs are not read for
the register block in reset, so such a read is refused as well when its setup
phase is in a reset cycle or in the first cycle after reset, and when it is
held through a reset. This holds for a reset of any length. A read of these
memories set up in the second cycle after reset or later, with the engine
idle, returns the word.

Only accepted ``MEM_DATA`` accesses step the address. A stop request is
ignored during initialise. A stop written while the engine is idle is
accepted and has no effect: the stop pending bit stays clear, no status or
interrupt bit changes, and the next start runs a normal iteration. A start
with mode 0, or in continuous mode with an empty chain mask, is accepted and
ignored in the same way, so the engine stays idle. A
software commit for the chain under capture is held, with its point and
lane, until the capture try has ended, and counts as pending meanwhile. It
is then taken as a ``COMMIT`` written in the first cycle after the try (the
first cycle of align, or of the hold-off before the next try), so if its
point has passed by then, it is a late commit. A try runs from the cycle
before its first beat is on ``m_dac_data`` to the sixth cycle after its last
beat is, so the first cycle after a main capture try is the cycle of its
first beat plus 2,737. A capture starts
only when the chain has had no commit pending at the actuator for 16 cycles.
A commit written in these 16 cycles is held as above and does not delay the
capture, because it reaches the actuator only after the capture try has
ended. A ``RETRY`` count of zero gives one try. A stop written while a
capture waits for these 16 cycles, or in the hold-off before a further try,
ends the iteration at once without that try, and a held software commit is
then taken in the first cycle after the wait. A stop written two cycles
before the first beat of the try, or later, finds the try running, and the
try runs to its end.

An iteration that ends early, by a skipped main capture, a failed
alignment of the main capture or a pivot failure, raises its status bit but
not ``ITER_DONE``, and leaves ``ITER_CYCLES`` as it was. A failed verify
capture or alignment ends the iteration with ``ROLLBACK`` and ``ITER_DONE``.
After the commit this rolls the new tables back. Before the commit nothing
has been swapped, so the tables in use stay and only the pending
coefficients are dropped. A failed verify alignment does not raise
``ALIGN_FAIL``, which belongs to the alignment of a main capture. A
verify capture that is still discarded after its last try also marks the
chain skipped, as a main capture would. It raises ``SKIPPED`` and sets the
bit of the chain in ``SEQ_STATUS[19:16]``.

A verify capture can also be discarded after its error pass, because the
feedback was not steady (adaptation description, section Steadiness). A try
is unsteady when at least one of its 16 segments breaks the segment rule at
the ``STEADY_RHO`` taken at the start of its error pass. Only a try that has
passed every capture rule reaches the error pass, so a discarded try counts
in one counter only: under the first capture rule it broke, or in
``DISCARD_UNSTEADY``. The outcomes of an unsteady try are these:

.. list-table::
   :header-rows: 1

   * - Unsteady try
     - Tables and coefficients
     - Counters and status bits
     - ``ITER_CYCLES``
   * - Verify before, not the last try
     - unchanged, the next try follows after the hold-off
     - ``DISCARD_UNSTEADY`` + 1
     - not yet
   * - Verify before, last try
     - unchanged, pending coefficients dropped, shadow bank not loaded
     - ``DISCARD_UNSTEADY`` + 1, ``SKIPPED`` with the chain bit in
       ``SEQ_STATUS[19:16]``, ``ROLLBACK``, ``ITER_DONE``
     - updated
   * - Verify after, any try
     - rolled back at once, without a further try and without the compare
     - ``DISCARD_UNSTEADY`` + 1, ``ROLLBACK``, ``ITER_DONE``
     - updated

The step field reads verify before (7) or verify after (9) through the
error pass, the hold-off and the next try, and decide (10) once the
iteration rolls back. ``DISCARD_OBS`` keeps to tries in which
``s_axis_obs_tvalid`` was low, so software can tell a feedback path that
stopped from one whose gain moved. For example, when a gain step disturbs
the first verify capture before the commit, the retry is steady and the
capture after the commit is unsteady too, the iteration rolls back with
``DISCARD_UNSTEADY`` at 2 and the other discard counters at zero. A stop
that takes effect in the cycle of an unsteady last try before the commit
raises ``ROLLBACK`` and ``SKIPPED`` without ``ITER_DONE``, as for any other
discarded last try.

A stop ends the iteration with the outcome below, which depends on where it
takes effect. A stop in the wait before a capture try, in the hold-off
between tries or in the wait before generate takes effect at once
(adaptation description, section Sequencer), and anywhere else at the next
step boundary. The table gives the bits that the stop itself raises. A step
that fails in the cycle in which the stop takes effect still raises the bits
of its failure except ``ITER_DONE``, as a capture does with ``SKIPPED`` after
its last try. A verify before the commit that fails this way therefore raises
``ROLLBACK`` (and ``SKIPPED`` for a discarded capture), although nothing was
swapped. A try that the stop keeps from starting is not counted, so it raises
no ``SKIPPED``.

.. list-table::
   :header-rows: 1

   * - Stop takes effect
     - Tables and coefficients
     - Status bits
     - ``ITER_CYCLES``
   * - Before the engine has requested its swap (select to verify before)
     - unchanged, pending coefficients dropped
     - none
     - unchanged
   * - After the swap, before decide (commit, verify after)
     - rolled back
     - ``ROLLBACK``
     - unchanged
   * - In decide
     - rolled back once the compare has finished
     - ``ROLLBACK`` and ``ITER_DONE``
     - updated

A stop is taken by the step shown in ``SEQ_STATUS`` in the cycle after the
write, so one written in the last cycle of a step is taken there, and one
seen in the first cycle of the next step by that step. A stop that reaches
the closing cycle of an iteration changes nothing and the engine goes idle.
Each further try waits its 16 quiet cycles again after the hold-off. A stop
in the hold-off of verify after rolls back at once, so the swap back comes
``COMMIT_LEAD`` beats later. The settle waits in select and after the swap
are not cut short, so a stop there waits for up to ``SETTLE`` cycles.

Engine settings
~~~~~~~~~~~~~~~

Apart from ``GAIN_LIMIT``, the engine settings are accepted while the
engine is busy. Each one is read by the steps below, so a write takes effect
from the next read. When a write lands
while a step that reads the register runs, that step can use either value,
except where the table names a single cycle in which the value is taken.

.. list-table::
   :header-rows: 1

   * - Register
     - Read
   * - ``SEQ_CTRL`` mode and mask
     - in the cycle of the start command, and at the end of every iteration
       to choose the next one (adaptation description, section Sequencer)
   * - ``SEQ_CTRL`` chain
     - in the cycle of the start or initialise command, and at the end of a
       continuous iteration that finds single mode
   * - ``SEQ_CTRL`` lane rotation
     - at the start of correlate, which the refinement in solve reuses, and
       at the start of the correlator pass of each verify try
   * - ``STEADY_RHO``
     - at the start of the correlator pass of each verify try, and held for
       that pass
   * - ``SETTLE``
     - in the first cycle of select, and in the cycle after the first one in
       which ``ACT_STATUS[1]`` of the chain reads clear after the swap of
       commit (cycle ``n + 5`` for a swap in beat ``n``)
   * - ``RETRY``
     - the tries at the start of each capture step (capture, verify before
       and verify after), the hold-off at the start of each hold-off
   * - ``CLIP_MAX``
     - at every beat of a capture try, against the count of clipped samples
       up to and including that beat. The first beat whose count exceeds
       ``CLIP_MAX`` discards the try, and raising the value later does not
       save it
   * - ``LOW_POWER``
     - once, at the end of each capture try
   * - ``ALIGN_RATIO``
     - in the delay search of align
   * - ``LOADING``, ``REFINED_LOADING``
     - in the first cycle of solve, and held for the whole solve, so a write
       during solve takes effect at the next iteration
   * - ``REFINE``
     - in solve, once at the end of the first substitutions, where zero
       skips the refinement, and then once in every refinement step, where
       the first step whose number is at least ``REFINE`` is the last. A
       value at or below the number of steps already done therefore ends
       the refinement with the step in progress or the next one
   * - ``REFINE_THRESHOLD``
     - in solve, at the end of every refinement step except the last, after
       the new residual has been through the substitutions. An early exit
       leaves there, never partway through a step
   * - ``MU``
     - at the end of solve, in the damped update
   * - ``GAIN_LIMIT``
     - in generate and initialise, and refused while the chain is owned
   * - ``VERIFY_MARGIN``
     - in the 2nd, 12th, 22nd and 32nd cycles of decide, counting the first
       cycle in which ``SEQ_STATUS`` reads decide as the 1st. A write at or
       before the 1st cycle is used and one from the 32nd on is not
   * - ``COMMIT_LEAD``
     - in the cycle before the engine requests a swap, in commit, decide or
       initialise. The swap of commit is requested in the second cycle of
       commit, so the lead is taken in the first

For example, ``MU`` written in correlate applies to the update of the same
iteration, and ``MU`` written in generate applies from the next one.

Interrupt
~~~~~~~~~

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Each status
bit is set by its event and cleared by writing one to it. An event in the same
cycle as the clearing write leaves the bit set. The datapath sources have one
bit per chain, chain ``k`` in bit ``base + k``, and the engine sources one bit
each.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Name
     - Set when
   * - ``[3:0]``
     - ``ACT_SAT``
     - An actuator output sample of an accepted beat of chain ``k`` saturated
   * - ``[7:4]``
     - ``CFR_DROP``
     - ``CFR_DROP1`` or ``CFR_DROP2`` of chain ``k`` counted, residual samples included
   * - ``[11:8]``
     - ``CFR_RESID``
     - ``CFR_RESID`` of chain ``k`` counted a sample
   * - ``[15:12]``
     - ``LATE_COMMIT``
     - A commit point of chain ``k`` was already earlier than the first beat that could take it
   * - 16
     - ``ITER_DONE``
     - An iteration finished, with its tables kept or rolled back
   * - 17
     - ``ROLLBACK``
     - A committed iteration was rolled back
   * - 18
     - ``SKIPPED``
     - A chain was skipped because its capture was still discarded after the last try
   * - 19
     - ``PIVOT_FAIL``
     - The solver met a pivot that is not positive and aborted the iteration
   * - 20
     - ``ALIGN_FAIL``
     - The alignment of a main capture failed in the delay search or the gain check and aborted the iteration

Event timing
~~~~~~~~~~~~

A counter increment and the status bit of the same event are visible from
the cycle given below, and ``irq`` follows the status bits in the same
cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Visible from cycle
   * - Drops of stage 1 block ``j``
     - ``2j + 38``
   * - Drops of stage 2 block ``j``
     - ``2j + 106``
   * - Residual samples and saturation of input beat ``c``
     - ``c + 149``, one cycle after the beat is on ``m_dac_data``
   * - Late commit written at ``C``
     - ``C + 3``
   * - Late commit held by a capture try, ``A`` being the first cycle after
       the try
     - ``A + 3``
   * - ``ITER_DONE`` and ``ROLLBACK``
     - the first cycle after the iteration, in which ``SEQ_STATUS`` reads busy
       clear, or step 1 of the next iteration in continuous mode
   * - ``PIVOT_FAIL`` and ``ALIGN_FAIL``
     - the first cycle after solve or align, which reads step 0
   * - Discarded capture try, with ``SKIPPED`` after the last try
     - the first cycle after the try, in the hold-off or in the step that
       follows
   * - Unsteady verify try (``DISCARD_UNSTEADY``), with ``SKIPPED`` after the
       last try before the commit
     - the first cycle of the hold-off that follows the try, or of decide,
       five cycles after the correlator has finished the error pass

Access rules and timing
-----------------------

CFR settings
~~~~~~~~~~~~

Thresholds and gains of a stage are written only while that stage is
disabled. A write to ``CFR_THR1`` or ``CFR_GAIN1`` while stage 1 is enabled,
or to ``CFR_THR2`` or ``CFR_GAIN2`` while stage 2 is enabled, answers
``pslverr``. A ``CFR_CTRL`` write that changes the window answers ``pslverr``
when either enable bit is set before the write or in the written value.
Enable bits alone may change at any time. Blocks already in the search
still use the threshold and gain for up to 40 cycles after a stage is
disabled, so software must wait that long before it writes them, or the
result of those blocks is not defined.

A stage searches blocks of two input beats, ``2j`` and ``2j + 1``. The enable
bit of a stage applies to whole blocks. After an enable write at ``C``, the new
value governs stage 1 for the blocks whose first beat ``c`` is ``C`` or later,
and stage 2 for the blocks with ``c`` at ``C - 68`` or later. A disabled stage
allocates nothing and counts no drop, while generators already allocated play
their pulse to the end. The residual check takes the stage 2 enable of the
cycle in which the sample's beat is at the actuator input, so an enable write
at ``C`` applies to beats with ``c`` at ``C - 136`` or later.

A block takes the window at the same point as the enable bit, so a window
write at ``C`` governs the same blocks as an enable write at ``C`` would. A
window change accepted two cycles after both stages are disabled therefore
never reaches a block that is already in the search.

Pulse RAM
~~~~~~~~~

``PULSE_DATA`` reads and writes the tap at ``PULSE_ADDR``, and every access
to ``PULSE_DATA`` (read or write, accepted or not) then increments the tap
field, wrapping from 127 to 0 within the chain. A write answers ``pslverr`` and
stores nothing while either enable bit of the chain is set or while any
generator of the chain is busy. A write with partial strobes is refused by
the general rule and changes nothing, not even the tap field. A write in the
allocation cycle of a generator is accepted, and that generator plays the
new tap. Reads are always accepted.

A generator is busy from the cycle after its allocation for 51 cycles. Stage 1
allocates for block ``j`` (input beats ``2j`` and ``2j + 1``) in cycle
``2j + 37`` and stage 2 in cycle ``2j + 105``, so a generator that stage 1
allocated for block ``j`` is busy in cycles ``2j + 38`` to ``2j + 88``.

Actuator tables
~~~~~~~~~~~~~~~

Software reaches only the shadow bank, which is the bank that is not active.
A ``TBL_SLOPE`` write stores ``{TBL_SLOPE, TBL_GAIN}`` as one 64-bit entry
(gain in the low 32 bits) into the shadow bank of the addressed table in all
three lanes of the chain, marks that bank as loaded, and increments
``TBL_ADDR[8:0]`` (entry, then table, wrapping within the chain). It answers
``pslverr`` and stores nothing, without incrementing, while the chain has a
commit pending. Table contents cannot be read back. ``TBL_GAIN`` and
``TBL_SLOPE`` read back their last accepted value.

The active bank is named by ``ACT_STATUS[0]``, which is 0 after reset. The
RAM contents are not reset, so both banks are marked not loaded after reset.

The adaptation engine writes the shadow bank in generate and marks it loaded
in the same way. An iteration that ends after generate has begun to write the
shadow bank, without keeping its new tables, marks the shadow bank not
loaded, because the bank then holds tables that were rejected or never
judged. This covers a rollback, where the swap back leaves the rejected
tables in the shadow bank, and a stop, a discarded verify capture or a failed
verify alignment before the commit. The flag changes before the iteration
releases the chain, so no software commit can take the bank in between. A
stop while generate still waits for a software commit to pass leaves the flag
as it was, because the bank then holds the tables that the pending commit was
accepted for. An iteration that keeps its tables leaves the previous tables
in the shadow bank, still marked loaded. For example, after a rollback on a
chain that was running with bank 1 active and both banks loaded,
``ACT_STATUS`` reads 0x9.

Actuator control
~~~~~~~~~~~~~~~~

Bypass, the index shift and the taps take effect for beats whose name is
``C + 1`` or later after a write at ``C``, and earlier beats keep the old
values until they leave the actuator. A bypassed beat leaves the actuator
unchanged after the same latency, so switching bypass never shifts the
stream.

Taps and the index shift are set only in bypass, because the tables of both
banks were built for them. An ``ACT_TAPS`` write answers ``pslverr`` when
bypass is 0. An ``ACT_CTRL`` write that changes the index shift answers
``pslverr`` when bypass is 0 before the write or in the written value. Every
accepted ``ACT_TAPS`` write and every accepted shift change marks both banks
not loaded. An ``ACT_CTRL`` write that clears bypass answers ``pslverr`` while
the active bank is not loaded, or while a commit of the chain is pending
(``ACT_STATUS[1]``) and the bank it swaps to is not loaded. Once the swap has
taken place that bank is the active one, although ``ACT_STATUS[1]`` stays set
for three more cycles. Setting bypass is always accepted.

An initialise of the chain clears bypass and keeps the index shift once it
has written both banks, so the chain leaves bypass on the tables it has just
loaded. An ``ACT_CTRL`` write accepted in that same cycle takes precedence.

Commit
~~~~~~

A ``COMMIT`` write at ``C`` requests a bank swap at the point
``(COMMIT_BEAT, lane)``. Every actuator output sample at or after the point
reads the other bank, and all earlier samples read the old one, so no sample
mixes two banks. The first beat that can take the request is the one named
``C + 1``. If the point is earlier than ``(C + 1, 0)``, the swap takes place at
``(C + 1, 0)`` instead and ``LATE_COMMIT`` is set.

The commit is pending from cycle ``C + 1`` until the point has passed the
table read, and ``ACT_STATUS[1]`` reads as clear from cycle ``n + 4``, where
``n`` is the name of the beat in which the swap took place. ``ACT_STATUS[0]``
changes in cycle ``n + 1``. A ``COMMIT`` write while a commit of the chain is
pending, or with lane 3, answers ``pslverr``. A point 2^31 or more beats
ahead counts as earlier, so it is taken at once as a late commit.

A ``COMMIT`` write also answers ``pslverr`` while bypass is 0 and the shadow
bank is not loaded, so tables that were never loaded or that the engine
rejected cannot reach the output. In bypass such a commit is accepted and
does no harm, because bypass then cannot be cleared until a loaded bank is
active again.

``COMMIT_BEAT`` can be written while a commit of the chain is pending. The
pending commit keeps the point it was requested with, and the new value is
used by the next ``COMMIT`` write.

A swap of the engine is never late. It takes place at the point (beat
counter of its request cycle plus ``COMMIT_LEAD``, lane 0), also for a lead
of 0, and raises no ``LATE_COMMIT``.

Reset
-----

While ``rst_n`` is low, every ``tready``, ``m_dac_valid`` and ``pready`` is
low, ``m_dac_data`` is zero and ``irq`` is low. Registers take the reset values
above, the beat counter restarts at zero, every generator is free, the
commit request is dropped and the active bank is 0. Samples in flight are
lost. After reset the datapath behaves as if every beat before the first
accepted one had been zero, so no history from before the reset reaches an
output. RAM contents (tables and pulse) are kept but are not trusted, which is
why both banks read as not loaded, and so bypass cannot be cleared before a
table load and commit. After reset every actuator is in bypass, CFR is
disabled and ``m_obs_sel`` is zero.
