Seablite-DPD testbench description
==================================

The closed-loop testbench closes the adaptation loop around behavioural
models of the analogue parts. Every chain drives its own power amplifier
model (``tb_pa``) from ``m_dac_data``, and one observation receiver model
(``tb_orx``) switches to the PA named by ``m_obs_sel`` and feeds
``s_axis_obs``. Both models have NumPy twins in ``dv/model/sbd_pa.py`` that
produce the same numbers, and ``dv/model/sbd_aclr.py`` measures the spectra.

Top-level benches
-----------------

Two benches drive ``sbd_dpd`` at its ports. ``tb_top`` plays a case folder
that ``dv/tests/run.py`` writes from the NumPy model and compares every
output cycle, APB response and ``irq`` with it. ``tb_loop`` closes the loop
through the PA and receiver models below and runs a script, and the Python
side of each closed-loop case checks the reads and DAC dumps it logs. Both
include ``dv/tb/tb_common.svh``, which holds the DUT instance, the APB
driver, the command parser and the port checks, so both benches accept the
same commands and apply the same reset and handshake rules.

Case folder
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Bench
     - Contents
   * - ``meta.txt``
     - both
     - ``cycles N``, and for ``tb_loop`` also ``watchdog N``, the cycle at which the run is abandoned.
       A ``tb_top`` case may add ``init_reset N``, which ``run.py`` passes as ``+init_reset=N``
       for a power-on reset of ``N`` cycles (1 to 16, 3 without it)
   * - ``cmds.txt``
     - both
     - commands, one a line, in the order they run
   * - ``stim.hex``, ``expect.hex``
     - ``tb_top``
     - transmit beats and the model's ``m_dac_valid``, ``irq`` and DAC beats, one line a cycle
   * - ``stim0.hex`` to ``stim3.hex``
     - ``tb_loop``
     - one stimulus period per chain, played in a loop from cycle 0
   * - ``reads.txt``, ``answers.txt``, ``dump.txt``
     - ``tb_loop``
     - written by the bench: every read and finished wait, the answer of every ``WANY``
       write and ``RANY`` read, and the dump windows
   * - ``obs.txt``, ``obs_sel.txt``
     - ``tb_loop``
     - written by the bench: ``s_axis_obs_tvalid`` and ``s_axis_obs_tdata`` in every cycle
       of the dump windows, and every change of ``m_obs_sel`` as the cycle and the new value

Commands
~~~~~~~~

Addresses and data are hexadecimal, cycles and lengths decimal.

.. list-table::
   :header-rows: 1

   * - Command
     - Bench
     - Effect
   * - ``W cycle addr data strb slverr [hold]``
     - both
     - write with access phase in ``cycle``, ``pslverr`` compared, and with ``hold`` a
       transfer held through a reset (below)
   * - ``R cycle addr data mask slverr [hold]``
     - both
     - read, ``prdata`` compared under ``mask``, so a mask of 0 accepts any value, and
       ``hold`` as for ``W``
   * - ``RST cycle length``
     - both
     - ``rst_n`` low for ``length`` cycles from ``cycle``
   * - ``BOUND chain threshold``
     - both
     - count output samples above the CFR bound and compare the count with the last
       ``CFR_RESID`` and ``CFR_DROP2`` reads at the end of the run
   * - ``WAIT cycle addr mask value timeout``
     - ``tb_loop``
     - poll every 16 cycles until ``prdata & mask == value``, failing after ``timeout`` cycles
   * - ``WAITNZ cycle addr mask timeout``
     - ``tb_loop``
     - as ``WAIT``, until ``prdata & mask`` is non-zero
   * - ``WRST cycle addr data strb length``
     - both
     - write held in reset, setup phase in ``cycle - 1`` and ``psel`` and ``penable`` high for
       ``length`` cycles from ``cycle``, all inside a reset, with ``pready`` low throughout
   * - ``WANY cycle addr data strb``
     - ``tb_loop``
     - write whose ``pslverr`` is logged to ``answers.txt`` and not compared, for an answer
       that the script cannot know in advance and that the case checks afterwards
   * - ``RANY cycle addr``
     - ``tb_loop``
     - read whose ``pslverr`` is logged to ``answers.txt`` and not compared, with
       ``prdata`` logged to ``reads.txt`` as for every read
   * - ``DUMP cycle length chains``
     - ``tb_loop``
     - log the DAC beat and the PA outputs of the chains in the mask for ``length`` cycles

APB commands start at cycle 0 and are at least two cycles apart, and the
setup phase is driven in the cycle before the access. Commands run in file
order. When a wait ends, every later command moves by the time it waited,
so a reset or dump placed after a wait follows it. A ``W`` or ``R`` access
inside a reset is a mismatch, and so is any cycle of a ``WRST`` outside one. A
``WRST`` must come after its ``RST`` in the file, and the next APB command
may start one cycle after its last access cycle. ``run.py`` writes these lines
but never gives them to the model, because a write in reset must change
nothing. An access in the first cycle after a reset has its setup
phase in the last reset cycle, and a command in cycle 0 does the same with
the power-on reset. For example, the lines

.. code-block:: text

   RST 500 8
   R 509 0048 00000000 ffffffff 0

hold reset in cycles 500 to 507 and then read ``SEQ_STATUS`` with its setup
phase in cycle 508, the first cycle after reset.

A ``W`` or ``R`` with ``hold`` is a transfer held through a reset. Its access
phase starts ``hold`` cycles before ``cycle`` and its setup phase is in the
cycle before that, which is either the cycle before the reset or a reset cycle
other than the last. ``cycle`` must be the second cycle after the reset, and
the bench checks that ``pready`` is low in every held cycle and that ``prdata``
is zero in the wait state of a write. The line comes after its ``RST`` in the
file, even when its setup phase comes first, and the model sees an ordinary
transfer in ``cycle``. For example, the lines

.. code-block:: text

   RST 500 3
   W 504 000c 00000005 f 0 4

set up a write of ``IRQ_ENABLE`` in cycle 499 and hold its access phase
through the reset in cycles 500 to 502 and the wait state in cycle 503, so
that it completes in cycle 504.

Both benches power up with a reset of three cycles, or of ``N`` cycles with
``+init_reset=N``, and offer random transmit beats in it. ``run.py``
builds them with ``--x-assign unique --x-initial unique``, so every flop and
RAM word starts at a value drawn from the Verilator seed. A top-level case
takes its seed from its name (``+verilator+seed``), so a rerun repeats it
exactly, and the closed-loop suites run with seed 7. The suite
``short_power_on_reset`` plays short top-level cases again after a power-on
reset of one and of two cycles, each under seeds of its own.

In every cycle both benches check that ``tready`` is low in reset and in the
first cycle after it and high otherwise, that ``pready`` is low in reset and
that ``m_obs_sel`` is zero in reset and in the first cycle after it. ``tb_top`` requires ``m_obs_sel`` to be
zero in every cycle, because its cases never start the engine. In reset
``tb_loop`` also checks that the outputs are cleared, which ``tb_top`` takes
from the model. ``tb_top`` reports up to ten mismatches and fails at the end of
the run, and ``tb_loop`` stops at the first one because its runs are long.

Reset from X
~~~~~~~~~~~~

Verilator starts every flop at a random 0 or 1, so it never shows an
unknown. ``dv/tb/tb_reset_x.v`` is therefore written in plain Verilog and
runs in Icarus, where every flop and RAM word of the RTL in ``rtl/sbd.f``
starts at X. It has no macros and no checkers. ``rst_n`` is low from time
zero for ``+reset_cycles=N`` rising edges, so a one-cycle reset is a single
edge after power-up. The stream inputs are X in reset and idle after it,
and the APB inputs other than ``psel`` and ``penable`` are X outside a
transfer. One ``MEM_DATA`` read has its setup phase in cycle ``+setup=S``,
counted from 0 in the first cycle after reset, and one set up before the
last reset cycle is held through the reset. The bench compares ``pready``,
``pslverr`` and ``prdata`` with ``===`` where the read completes, reads
``MEM_ADDR`` next, and then requires every control output to be 0 or 1 in
each of the next 100 cycles. It prints one ``PASS`` or ``FAIL`` line, with
the expected and observed values of the first mismatch.

``dv/tests/reset_x.py`` compiles the bench once with ``iverilog -g2005``
into ``build/reset_x`` and runs seven scenarios, resets of one and two
cycles with the read set up in the last reset cycle and in the first and
second cycles after reset, and the read held from the first cycle of the
two-cycle reset. It is the suite ``reset_from_x`` and takes about 10
seconds. Note that Icarus takes the ``else`` branch of an ``if`` whose
condition is X, so an unknown that passes through such a branch can reach
an output as a known value.

Builds
~~~~~~

Every Verilator bench (top level, closed loop and units) is built by
``verilator_build`` in ``dv/tests/run.py``. It rebuilds when the command
changes or when an RTL file or any file in the dependency list that
Verilator wrote for the last build is newer than the binary, so an edit of
``tb_common.svh`` rebuilds both top-level benches.

Every closed-loop suite runs the same ``tb_loop`` build in ``build/loop``,
with the interrupt monitor bound in, and writes its case folders below
``build/loop/cases``. The suites start side by side under ``run.py``, so the
build holds a file lock. The first suite builds, and the others wait for it
and then find the binary up to date. ``run.py`` passes its root to the suites
in ``SBD_TEST_ROOT``, so a coverage run keeps this build and its cases in its
own tree of links. The calibration runs of the capture edges, the bypass
edges and the steadiness cases are shared the same way. The first suite of a
test run makes each one under a lock, and the others read its result. The
steadiness calibration is the same two undisturbed iterations for each of
the eight cases that place a disturbance, so sharing it saves about 500 CPU
seconds in the coverage build.

A closed-loop suite run with ``--macros`` (or with ``SBD_LOOP_MACROS=1`` in
its environment) builds ``tb_loop`` from ``rtl/sbd_asap7.f`` and the macro
models in ``dv/macros`` instead, in ``build/loop_asap7``, with its cases below
``build/loop_asap7/cases``. The suites ``loop_asap7_buffers`` and
``loop_asap7_align_stop`` of ``make test`` run the cases ``buffers_whole``
and ``buffers_align_stop`` (verification plan, Adaptation cases) in this
build, so the tiling of the capture buffers into RAM macros is simulated in
the closed loop. They share one bench build (about 150 CPU seconds without
``ccache`` hits) and run for about 20 and 6 CPU seconds.

The unit benches of the capture unit, the correlator and the solver take
``--macros`` as well. They are then built with ``SBD_ASAP7_MACROS`` defined
and the models in ``dv/macros`` added, in ``build/capture_asap7``,
``build/correlator_asap7`` and ``build/solver_asap7``. The suites
``unit_capture_asap7``, ``unit_capture_edges_asap7`` and
``unit_correlator_asap7`` of ``make test`` run the first two this way, and
the solver bench in the macro build is run by hand. The table generator
holds no RAM wrapper, so it has no macro build.

The models in ``dv/macros`` follow the pins of the fakeram7 and fakeregfile
macros of the ASAP7 platform (as in their LEF and Liberty files) and the
one-cycle registered read of its Verilog models, in read-first order. They
also follow the read rule of the platform. After an edge with the enable
(``ce_in`` or ``ren_in``) low the read output is unknown, and Icarus shows it
as X. Verilator has only two states, so there the model returns the inverse
of the last word read, XORed with the number of disabled edges since that
read times an odd constant. The word then changes at every disabled edge,
and it equals the word read at only one count of disabled edges in 2^32.
Writes are plain, with ``wmask_in`` applied on the fakeregfile. The
platform's Verilog models OR the new word into the old one, which we do not
copy.

When ``ccache`` is installed, every build compiles through it with paths
taken relative to the tree. A bench is built once per run, so the cache pays
off in the mutant copies, whose C++ differs only where the fault is, and on
a rebuild after a small edit.

Runs and their time
~~~~~~~~~~~~~~~~~~~

``run.py`` generates the top-level cases with the model, then runs the
suites and the top-level cases in one pool of ``JOBS`` processes (one per
core by default). The longest suites start first, and the top-level bench is
built beside them, so the short runs fill the cores behind the long ones. The
long closed-loop files (control, corner, stop, settings, guard and edge
cases) run one case per suite for the same reason. Every build, suite and
top-level case writes a line with its CPU and wall time to
``build/timing.txt``, and the run ends with the totals and the longest runs.

Nearly all of the CPU time of ``make test COVERAGE=1`` goes to the
closed-loop simulations, which outweigh every build step by far. The split
below comes from a CI run pinned to two cores, which took 130.5 CPU minutes
without the four ``cfr_records`` suites:

.. list-table::
   :header-rows: 1

   * - Runs
     - CPU minutes
   * - Other closed-loop suites (control, corner, capture, settings edges, outcomes)
     - 29.9
   * - Stop cases
     - 18.6
   * - Review cases
     - 16.1
   * - Steadiness cases
     - 14.1
   * - ``loop_adapt``
     - 11.4
   * - Closed-loop soaks
     - 11.0
   * - Guard cases
     - 8.4
   * - Top-level cases
     - 7.0
   * - Lane rotations
     - 5.3
   * - Bench builds
     - 5.1
   * - Settings cases
     - 4.6
   * - Unit benches, model checks, CFR figures
     - 2.7

Each of these rows runs every case once. The four ``cfr_records`` suites
take another 3.7 CPU minutes, and the CPU time of the whole test step is in
the README (Measured results). The longest single run is ``loop_adapt``
(about 11 CPU minutes), so more cores shorten the step until about 12 of
them.

``make test COVERAGE=1`` runs the same cases once each in the coverage build
and prints both the verdicts and the coverage report, which is what CI runs.
``make test`` and ``make coverage`` also work alone. The coverage build runs
a closed-loop case 1.6 to 2.1 times slower than the plain build. A profile
puts the extra time in the clocked RTL processes, which carry the branch
counters, and about 6 % in the evaluation of the cover properties.

The coverage build keeps the compiler options of the plain one. Leaving the
testbench models and checkers out of line coverage gains nothing (75.0
against 74.4 CPU seconds for the steadiness calibration), nor does
Verilator's ``-O3`` (70.1 against 69.4), and a build with ``OPT_FAST=-O2``
takes more than 11 CPU minutes. The closed-loop coverage build instead
leaves out the line counters of the chain datapath (CFR search,
cancellation and pulse, CORDIC, actuator lanes, history and output) in
``dv/coverage_loop.vlt``. The top-level cases reach every line of those
files on their own, so the report is the same, and a closed-loop case runs
about 15 to 30 % faster in that build (``control_verify_error`` 19.8 and
24.3 against 28.6 and 27.5 CPU seconds, alternating runs of the two
binaries on a loaded machine). The cover points stay in both builds.

``make mutants`` runs one table row per core, the closed-loop rows first
because they build the largest bench. Each row stops at the first failed
check of its test and is counted as killed. A build error is reported before
any check, so it is never taken for a kill. The copies build with one C++
file per Verilator output file (``--output-groups 0``) instead of one per
build job, so ``ccache`` recompiles only the files that the fault changed.

Rows ``r01`` and ``r02`` of the table were chosen by hand, not drawn. One
is in the macro tiling of the capture buffers and one in the round end of
the sequencer, and they run against ``loop_asap7_buffers`` and
``loop_edge_round_switch``.

Power amplifier
---------------

Model
~~~~~

The PA is a generalized memory polynomial. With ``x(n)`` the DAC sample in
full-scale units (Q1.15 divided by 32768) and ``y(n)`` the PA output in the
same units, every term of the table adds

``y(n) += c · x(n - tap) · |x(n - tap - lag)|^(order - 1)``.

Terms with ``lag = 0`` form the usual memory polynomial over five taps, and
the three terms with a lag model the envelope memory of the bias network.
The table is read at time zero from ``dv/tests/cases/pa_coefs.txt`` by both
``tb_pa`` and the NumPy model, so there is one source for the coefficients.
The path is relative to the repository root, where the simulation runs. A
different table can be given with ``+pa_coefs=<file>``, but the table below
is the PA of every test and is not retuned.

.. list-table::
   :header-rows: 1

   * - Order
     - Tap
     - Lag
     - Coefficient
   * - 1
     - 0 .. 4
     - 0
     - 0.95, 0.06 - 0.03j, -0.025 + 0.012j, 0.01 - 0.004j, -0.004 + 0.002j
   * - 3
     - 0 .. 4
     - 0
     - -0.4048 + 0.1012j, -0.04048 + 0.03036j, 0.01518 - 0.01012j, -0.006072 + 0.002024j, 0.002024 + 0.001012j
   * - 5
     - 0 .. 4
     - 0
     - 0.19228 - 0.07084j, 0.02024 - 0.01518j, -0.008096 + 0.004048j, 0.003036 - 0.001012j, -0.001012
   * - 7
     - 0 .. 3
     - 0
     - -0.09614 + 0.024288j, -0.01012 + 0.00506j, 0.004048 - 0.002024j, -0.001012 + 0.001012j
   * - 3
     - 0
     - 1
     - -0.03036 + 0.01518j
   * - 3
     - 0
     - 2
     - 0.012144 - 0.006072j
   * - 5
     - 0
     - 1
     - 0.01012 - 0.00506j

The small-signal gain is ``0.991 - 0.020j``. The static curve below is the
steady-state response to a constant-envelope input, with compression and
phase relative to the small-signal gain. The output amplitude rises
monotonically up to full-scale input.

.. list-table::
   :header-rows: 1

   * - Input (dBFS)
     - Compression (dB)
     - AM/PM (degrees)
   * - -10
     - 0.39
     - 0.7
   * - -6
     - 0.94
     - 1.7
   * - -2.5
     - 2.00
     - 3.5
   * - 0
     - 3.61
     - 5.9

Drive level
~~~~~~~~~~~

The drive is the 2 x 100 MHz NR test signal of ``sbd_waveform.ofdm_2x100``
after both CFR stages, with ``T1 = T2 = 24576`` (-2.5 dBFS), window 2, unit
gain and the 100 MHz pulse of ``cfr_pulse``. At an input RMS of 0.32 this
gives -9.9 dBFS RMS and a PAPR of 7.4 dB at 0.01 %, so the peaks that the CFR
leaves sit at the -2.5 dBFS point where the PA compresses by 2.0 dB.
``python3 dv/model/sbd_pa.py`` prints these figures and the baseline below.

Baseline without DPD
~~~~~~~~~~~~~~~~~~~~

With the actuator in bypass, the PA output at this drive measures an ACLR of
-30.2 dBc (lower) and -30.3 dBc (upper) on the unfiltered source, and -30.4
to -30.8 dBc on the filtered source of the closed-loop cases
(``loop_baseline``). The closed-loop cases use the filtered source
(``ofdm_2x100(..., filtered=True)``), whose own ACLR is -68 dBc or better, so
that the floor at the PA input comes from the CFR (about -55 dBc) and not
from the source.

Ports and timing
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, which clears the sample history
   * - ``in_data[95:0]``, ``in_valid``
     - in
     - One chain's ``m_dac_data`` beat and ``m_dac_valid``
   * - ``out_i[3]``, ``out_q[3]``
     - out
     - PA output samples as ``real``, lane 0 earliest
   * - ``out_valid``
     - out
     - ``in_valid`` of the same beat

The output is registered, so the beat in ``in_data`` in cycle ``c`` is on
the outputs in cycle ``c + 1``. The model does not look at ``in_valid``. It
amplifies whatever is on the DAC port, which is zero when the beat was not
accepted.

Observation receiver
--------------------

Signal path
~~~~~~~~~~~

The receiver takes the three samples of the selected PA in every cycle and
applies, in this order:

#. an integer delay of ``D`` samples and a fractional delay ``mu`` by an
   8-tap windowed-sinc filter (``sinc(t)·cos^2(pi·t/9)`` at
   ``t = k - 3 - mu``, normalised to unit gain at DC),
#. the complex gain ``G·exp(j·phase)``,
#. white noise, each of I and Q the sum of twelve uniform draws of a
   xorshift32 generator, scaled to the set power,
#. scaling by 8192 counts per full-scale unit and the DC offset in counts,
#. rounding to the nearest integer and clipping to -8192 .. 8191.

Samples are sign-extended into the 16-bit fields of ``s_axis_obs_tdata``. The
fractional filter is accurate to about -49 dB up to 150 MHz, and the delay
it gives is within 0.01 sample of ``D + mu``.

The switch sits ahead of the delay, so for ``D`` samples after
``m_obs_sel`` changes the output still carries the previous chain. The
engine waits ``SETTLE`` cycles for this.

Parameters
~~~~~~~~~~

Each module parameter can be overridden at run time by its plusarg.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Plusarg
     - Default
     - Meaning
   * - ``DELAY``
     - ``+orx_delay=``
     - 37
     - Integer delay ``D`` in samples, 3 to 250
   * - ``FRAC``
     - ``+orx_frac=``
     - 0.35
     - Fractional delay ``mu`` in samples, 0 to below 1
   * - ``GAIN_DB``
     - ``+orx_gain_db=``
     - -1.0
     - Gain magnitude
   * - ``PHASE_DEG``
     - ``+orx_phase_deg=``
     - 25.0
     - Gain phase
   * - ``DC_I``, ``DC_Q``
     - ``+orx_dc_i=``, ``+orx_dc_q=``
     - 12.0, -7.0
     - DC offset in ADC counts
   * - ``NOISE_DBFS``
     - ``+orx_noise_dbfs=``
     - -70.0
     - Complex noise power relative to a full-scale amplitude of 8192 counts
   * - ``SEED``
     - ``+orx_seed=``
     - 1
     - Non-zero noise seed, reloaded at reset

Ports and timing
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, which clears the delay line and reseeds the noise
   * - ``pa_i[4][3]``, ``pa_q[4][3]``, ``pa_valid[3:0]``
     - in
     - Outputs of the four ``tb_pa`` instances
   * - ``sel[1:0]``
     - in
     - ``m_obs_sel``
   * - ``tdata[95:0]``, ``tvalid``
     - out
     - ``s_axis_obs_tdata`` and ``s_axis_obs_tvalid``

The output is registered. Counting both registers, DAC sample ``m`` (lane
``l`` of the beat in cycle ``c``, ``m = 3c + l``) appears in observation
sample ``m + 6 + D + mu``, so the defaults give a delay of 43.35 samples.
``tvalid`` is high when all three samples of the beat come, through the
integer delay, from beats whose ``pa_valid`` was high. It therefore goes low
during TDD transmit-off of the selected chain, and the beat data is then
mostly noise and DC.

Spectral measurements
---------------------

``sbd_aclr.py`` works on complex records at 983.04 Msps. The PSD is a Welch
estimate with 4096-point Blackman-Harris segments and half overlap. Channel
powers are integrated over the 98.28 MHz occupied bandwidth of a 273-RB
carrier at 30 kHz spacing. The carriers are at -50 and +50 MHz, and the
adjacent channels one channel spacing (100 MHz) beyond them, at -150 and
+150 MHz. The lower ACLR is the lower adjacent channel relative to the
-50 MHz carrier, and the upper ACLR likewise on the other side. PAPR is
taken at 0.01 % of the CCDF, and EVM is the RMS error after a least-squares
complex gain unless the gain fit is switched off.

Checks
------

``dv/model/test_pa.py`` builds ``tb_pa_bench`` (four PAs and the receiver
driven from a stimulus file) with Verilator and compares it with the NumPy
models on random beats with TDD gaps and chain switches. The PA outputs agree
bit for bit (the test allows 1e-9 relative) and the observation beats and
``tvalid`` exactly. It also checks the compression at the drive level
(2 dB within 0.3 dB), the delay, gain, DC, clipping and gating of the receiver
against their definitions, and the spectral regrowth at the drive.
``dv/model/test_aclr.py`` checks the measurements on tones of known power in
the adjacent channels, on a memoryless cubic of flat Gaussian bands, whose
adjacent power follows in closed form, on OFDM with a tone, and on the PAPR
of complex Gaussian noise (9.64 dB at 0.01 %).

Corner-case controls
--------------------

Receiver overdrive and dropout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver can be overdriven for a window of cycles, so that the ADC clips
in some captures and not in others. Inside the window the signal and the
noise are scaled by the burst gain ahead of the DC offset, the rounding and
the clipping to -8192 .. 8191. A second window holds ``tvalid`` low whatever the PA valid
flags say, for the observation discard rule. A third window holds I of every
sample at 8191, which gives an exact count of clipped samples. The second and
third windows can repeat with a period. The windows count cycles from the first cycle with
``rst_n`` high, which is also the value of ``BEAT_COUNT`` in that cycle, and
a beat computed in cycle ``c`` is on ``tdata`` in cycle ``c + 1``. With the
default window lengths of zero the windows have no effect. The NumPy twin
has none of the windows.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+orx_burst_db=``
     - 0.0
     - Extra gain inside the window in dB
   * - ``+orx_burst_start=``
     - 0
     - First cycle of the window
   * - ``+orx_burst_cycles=``
     - 0
     - Length of the window in cycles
   * - ``+orx_dropout_start=``
     - 0
     - First cycle with ``tvalid`` held low
   * - ``+orx_dropout_cycles=``
     - 0
     - Cycles with ``tvalid`` held low
   * - ``+orx_dropout_every=``
     - 0
     - Repeat period of the dropout window in cycles, 0 for once
   * - ``+orx_rail_start=``
     - 0
     - First cycle with I held at 8191
   * - ``+orx_rail_cycles=``
     - 0
     - Cycles with I held at 8191, three samples each
   * - ``+orx_rail_every=``
     - 0
     - Repeat period of the rail window in cycles, 0 for once

The corner cases get the other conditions they need from the controls
above. The longest loop delay of 255.5 samples is ``+orx_delay=249`` with
``+orx_frac=0.5``, because the two registers add six samples. An all-zero
capture, a low-level capture and TDD gaps are written into the stimulus
files of the closed-loop testbench as zero beats, scaled beats and ``tvalid``
low.

Interrupt monitor
~~~~~~~~~~~~~~~~~

``dv/tb/tb_irq_log.sv`` is bound into ``tb_loop`` and writes every change of
``irq`` to ``irq.txt`` in the case folder, as the cycle and the new level.
It samples on the falling edge, as the testbench does for APB read data, and
its cycle count is that of the testbench, so a level can be matched to the
``IRQ_STATUS`` read in the same cycle. Every closed-loop case writes the
file, and the corner cases check ``irq`` against it.
