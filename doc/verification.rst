=====================================
Turtledove-DFE Verification Plan
=====================================

1 Approach
==========

The block is verified against one NumPy transaction-level model
(``dv/model/tdv_model.py``) with a fixed-point mode, bit-exact to the datapath
specification, and a floating-point mode. The model and every test are written
from the specification without reference to the RTL bodies. Expected values
come from the model or from the specification's own rules, never from the
design. Where the model and the RTL disagree, the specification decides which
is fixed.

A test case is a JSON file in ``dv/tests/cases/``. ``gen_vectors.py`` turns it
into the beats, register operations and settings that the module-based
SystemVerilog testbench (``dv/tb/``) plays into ``tdv_top``. The testbench
records every DAC transfer and the events it sees, and ``check_top.py``
compares the whole DAC stream sample by sample with the model, checks the
schedule rules, the marker count and the counters and status read at the end.
Every simulation runs with assertions on and from random initial state, with a
cycle watchdog.

2 Tests
=======

2.1 Unit tests
--------------

The units with the most state have testbenches of their own. They are listed
below with the make target that runs them.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Content
     - Target
   * - ``unit_intake``
     - Stored words, descriptors, early and late ``tlast``, invalid codes, no
       free buffer, TR pair port, reset with traffic
     - ``make test``
   * - ``unit_guard``
     - Prefix and body order, unaligned prefix, back-to-back symbols, underflow
       and restart, size change, stalls, time-base wrap, reset
     - ``make test``
   * - ``unit_interp``
     - Half-bands and limiter against an independent implementation of the
       datapath equations, with stalls and marker-timed settings
     - ``make test``
   * - ``unit_regs``
     - Reset values, access types, every PSLVERR case, wait states, locks,
       events, counters and interrupt
     - ``make test``
   * - ``unit_tr``
     - TR engine and step control bit-exact against the model on 140 symbols
       of 1K to 32K, wrap peaks, ties, early and deadline exits, skips, reset
       in a sweep
     - ``make test``
   * - ``unit_dpd_smoke``
     - Identity banks in every mode, identity-equivalent banks across a switch
     - ``make test``
   * - ``dpd``
     - Bit-exact against the model with random banks, switches, modes, stalls,
       timeouts and reset, and NMSE against the floating-point model
     - ``make dpd-figures``
   * - ``model``, ``filters``
     - Model self-tests, half-band ripple and attenuation with SciPy, filters
       against ``scipy.signal.lfilter``
     - ``make test``
   * - ``unit_align``
     - Capture and alignment against a double-precision evaluation of the
       specification's equations: full 16K captures at d0 = 0 and 63, fractions
       across [0, 1), gain and phase, every rejection cause and the clip limit,
       correlation ties, replay under random back-pressure, reset in mid-capture
     - ``make test``
   * - ``unit_regress``
     - Gram matrix and cross vector of each problem against a double-precision
       reference, knot classing with empty top knots and with extension,
       constant-envelope rejection, 64 to 16384 samples, reset in mid-pass
     - ``make test``
   * - ``unit_solver``
     - 240 Hermitian matrices of 1 to 32 unknowns up to condition 1e4 against
       ``scipy.linalg.solve``, near-singular and constant-envelope matrices
       rejected with the solution unchanged, boundary cases, reset in mid-solve
     - ``make solver-figures``
   * - ``unit_adapt``
     - Sequencer against scripted stand-ins of its neighbours: rounds, final
       check, rollback and margin, rejected checks, knot extension, rejections
       without a write, STOP in every step, mode change in mid-write, switch
       timeout, reset
     - ``make test``

2.2 Top-level tests
-------------------

The top-level cases are listed below. Each compares the full DAC stream with
the model.

.. list-table:: Top-level cases
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``basic_1k_sideband``
     - 1K symbols with the sideband
   * - ``size_guard_sideband``
     - every FFT size from 1K to 32K, sizes and guards from the sideband
   * - ``size_guard_override``
     - every FFT size with size and guard from ``FRAME``
   * - ``guards_1k_sideband``, ``guards_2k_override``
     - every guard code
   * - ``dac_backpressure``
     - random DAC back-pressure in mid-symbol
   * - ``dac_ready_drops``, ``dac_long_stalls``
     - DAC ready low on single random cycles across a size change, and for
       runs of 1 to 3,000 cycles, through the two-entry output buffer
   * - ``dac_ready_reset``, ``dac_ready_reset_first``
     - DAC ready low through a mid-traffic reset and in the first cycles
       after it, with random or constant ready otherwise
   * - ``input_gaps``
     - random gaps on the input stream
   * - ``realtime_underflow``
     - real-time paced input with a late symbol, underflow and schedule restart
   * - ``size_change_busy``
     - a size change with all three buffers busy
   * - ``input_errors``
     - early ``tlast``, late ``tlast``, invalid size and guard codes
   * - ``bank_switch``
     - random coefficients in both banks, switches at symbol boundaries,
       refused writes to the active and the locked bank
   * - ``mode_bypass_frozen``
     - bypass to frozen and back with no sample lost or repeated
   * - ``limiter_clip_bypass``
     - limiter clip level and bypass changes at markers
   * - ``reset_mid_traffic``, ``reset_backpressure``
     - reset in mid-traffic, and an access on every port in the first cycle
       after reset ends
   * - ``mode_adaptive_timeout``
     - a switch request that times out, adaptive mode at a marker with bank
       writes and requests refused
   * - ``tr_8k_accuracy``
     - 8K, 1% of the active carriers reserved, 16 passes, with the
       data-carrier error and PAPR targets checked
   * - ``tr_single_tone``
     - a reserved set of a single tone
   * - ``tr_wrap_peak``
     - peaks at N - 1 and at 0, a tie across the wrap, 32 passes
   * - ``tr_kernel_reload``
     - refused kernel writes in mid-traffic, VALID cleared, reload and VALID set
   * - ``tr_size_change``
     - 16K to 32K with three buffers busy and a 32K kernel that wraps the store
   * - ``tr_deadline_reserve``
     - a small TR reserve, so TR stops at the deadline
   * - ``tr_early_exit``
     - the early-exit boundary, with DAC back-pressure and input gaps
   * - ``tr_passes_every_size``
     - 32 passes at every size with guard 1/128 within the TR reserve
   * - ``tr_realtime_first_off``
     - real-time source whose first symbol has TR off
   * - ``tr_reset_mid_traffic``
     - reset during TR and a kernel reload after it
   * - ``tr_review_realtime_8k``
     - one 8K symbol per period with guard 1/8, the first with TR off, 16
       passes with exit 0 read from ``TR_STAT0`` after every symbol
   * - ``tr_review_kernel_reload_8k``
     - 8K traffic on two slots, ``KDATA`` refused while a slot is valid and
       while it is busy, reload of that slot while the other slot's symbol
       runs TR, with at most 8 wait states per write
   * - ``tr_review_two_32k``
     - 16K to 32K with three buffers busy, then two 32K kernels that fill the
       store, TR on every symbol
   * - ``tr_review_passes_half_period``
     - 32 passes with exit 0 at every size from 32K to 1K with guard 1/128,
       each symbol started after an underflow so that its budget is its
       reserve
   * - ``loop_8rounds``
     - eight rounds against the testbench amplifier with observation noise at
       -55 dB, run by ``make adapt-figures``. The NMSE is the E/P of a
       capture of the final bank, aligned by ``check_adapt.py`` in double
       precision. The floating-point result repeats every round on the same
       captures in double precision (``tdv_als_model.py``), following the
       DUT's rollbacks, and runs the resulting bank and the DUT's final bank
       through the model amplifier on the x of that capture. ACLR compares
       the observed output of that capture with a bypass capture.
   * - ``loop_a3_cubic``
     - cubic amplifier y = u (1 - 0.15 abs(u)^2), limiter at full scale and
       8 dB above rms, knot range 1.03, NMSE at or below -40 dB
   * - ``loop_limiter_r2``
     - limiter at 0.7 of full scale with knot range 1.0, sparse knots held
       below the highest trained knot and extrapolated above it
   * - ``loop_rollback_1k``, ``loop_rollback_32k``
     - a worse bank after an amplifier change, rolled back at 1K and 32K with
       guard 1/128
   * - ``loop_check_reject``
     - a worse bank whose first check capture is rejected by an observation
       gap, then rolled back without ``CHECK_FAILED``
   * - ``loop_last_round``
     - a worse last bank rolled back before ``ADAPT_DONE``
   * - ``loop_constant_envelope``, ``loop_clipped_capture``
     - a constant-envelope capture rejected by knot count and a clipped
       observation capture, both banks unchanged
   * - ``capture_full_d0_zero``, ``capture_full_d0_63``
     - 16K captures with ``CAPTURE`` in bypass and in frozen mode, the total
       delay placed 0.2 and 63.1 cycles past ``COARSE_DELAY``
   * - ``capture_sweep_quarter``, ``capture_sweep_half``,
       ``capture_sweep_three_quarter``
     - five captures of 2048 pairs each, ``COARSE_DELAY`` stepped so that d0
       runs from 0 to 62, amplifier delays with fractions 0.25, 0.5 and 0.75,
       gains from 0.6 to 1.3 and phases from -120 to 170 degrees
   * - ``capture_obs_gap``
     - observation gaps before, inside and after a capture and on its last
       observed sample
   * - ``capture_dac_stall``
     - DAC stalls outside the capture window, in the pairs and in the
       observed tail
   * - ``capture_clip_limit``, ``capture_clip_partial``
     - every observed sample clipped with ``CLIP_LIMIT`` one below and
       exactly at the count, and partial clipping with a zero and a high
       limit
   * - ``capture_bank_span``
     - a switch that lands inside a 16K capture, then a capture on the new
       bank
   * - ``capture_reset_mid``
     - reset in mid-capture with an access on every port in the first cycle
       after it, then an accepted capture
   * - ``capture_read_errors``
     - ``CAP_X``, ``CAP_U`` and ``CAP_Y`` while busy, at and past their limits,
       and after a new capture starts
   * - ``capture_align_time``
     - captures at d0 from 0 to 63 with ``STATUS`` polled every cycle, so that
       the end of each is held to the cycle counts of section 2.8 of the
       adaptation specification
   * - ``adapt_reactive_switch``
     - the testbench's reactive operations against switch requests, with
       bank dumps and scheduled gaps and stalls
   * - ``adapt_mode_changes``
     - adaptive to frozen, bypass and back in mid-round, and adaptive to
       bypass at the input-filter step, with captures of 1024 pairs
   * - ``adapt_stop_steps``
     - ``STOP`` in the settle, capture, knot, input-filter and switch steps,
       each followed by a new ``START``
   * - ``adapt_reset_mid_round``
     - reset during the regression of a round with an access on every port
       in the first cycle after it, then one round and its final check

``dv/tests/run_tr_review.sh`` runs the four ``tr_review`` cases and then
``check_tr_review.py``, which pairs every ``TR_STAT0`` read with the symbol
it follows and measures each symbol's TR budget and TR time from the logged
events. The budget runs from the closing beat plus D_F to the DAC marker less
L_TX. The TR time runs from the first ``BUF_STATE`` read that shows the
symbol's buffer in TR to the first that shows it in WAIT_OUT, with one read
every two cycles. The last run of ``tr_review_passes_half_period`` gave the
figures below, in cycles, with 32 passes and exit 0 on every symbol.

.. list-table:: Measured TR time with 32 passes and guard 1/128
   :header-rows: 1
   :widths: 16 16 16 16 36

   * - N
     - TR time
     - Budget
     - Half period
     - Specified, 32 (N/16 + 41)
   * - 32768
     - 66866
     - 132103
     - 132096
     - 66848
   * - 16384
     - 34098
     - 66055
     - 66048
     - 34080
   * - 8192
     - 17714
     - 33031
     - 33024
     - 17696
   * - 4096
     - 9522
     - 16519
     - 16512
     - 9504
   * - 2048
     - 5426
     - 8263
     - 8256
     - 5408
   * - 1024
     - 3378
     - 4135
     - 4128
     - 3360

The worst case is 1K, where 32 passes take 82% of half the period.

In ``tr_review_realtime_8k`` every reduced symbol had a budget of exactly half
the period (36,864 cycles) and ran all 16 passes. ``tr_review_kernel_reload_8k``
compares every symbol bit-exact but fails on the wait-state rule, because a
``KDATA`` write that finds the queue full waits until the sweep in progress
ends (506 wait states at 8K). It is listed in ``dv/tests/known_failing.txt``.

The capture cases read the results and both capture memories back and compare
them with ``tdv_align_model.py``, which evaluates section 2 of the adaptation
specification in double precision on the words read. d0, P, the clip count,
the causes and the bank are compared exactly, and delta, G and E within the
bounds of section 2.6. The checker also places each capture in the recorded
streams. u must be a run of consecutive DAC samples, x the model's DPD input
for the same samples, u(0) the DAC sample of cycle c0, and y_c(k) the
observation word of cycle c0 + ``COARSE_DELAY`` + k. The expected causes are
taken from the recorded gaps, stalls and switch markers, and the end of each
capture is compared with the cycle counts of section 2.8.

In adaptive mode the sequencer writes the shadow bank without APB traffic, so
the cases read both banks after every ``ROUND_DONE``, ``ROLLBACK`` and
``STOP``. The checker then decides at each marker whether the bank in use
stayed or was replaced by a content that a dump read back, taking the first
choice that reproduces the whole segment up to the next marker exactly. The
whole DAC stream is still compared sample by sample, and the switches found
must agree with ``CNT_SWITCH`` and ``DPD_SWITCH.ACTIVE``, with a switch at the
DAC ahead of every ``ROUND_DONE`` and ``ROLLBACK`` that a wait saw. A bank that
is switched in and replaced before any dump reads it cannot be found, and its
samples are reported as mismatches.

The last run of these cases on the integrated top passed all of them. The
captures matched the model with d0 from 0 to 63, delta within 2^-16, c0 four
cycles after the ``CAPTURE`` write and u(0) the DAC sample of cycle c0, and
``STATUS`` showed the end of every capture three cycles after the count of
section 2.8. The sequencer cases found six, two and one sequencer switches
(including rollbacks) and compared every DAC sample. The capture cases run
0.15 to 0.73 million cycles each and the sequencer cases 0.47 to 1.35 million,
about 50 minutes of simulation together on a loaded host, or about six
minutes of the suite on eight cores.

The closed-loop cases are kept in ``dv/tests/cases/loop/`` and run by
``dv/tests/run_loop.sh``, which is the top-level runner with its loop suite
selected. It builds the same testbench, compares the whole DAC stream with ``check_top.py`` and then runs
``check_adapt.py`` on the capture and bank dumps. A round takes about 1.5
million cycles after its capture, because the knot problem alone replays the
capture 71 times, so the cost of a case is set by its rounds. A case that reads
a capture back while the sequencer runs sets ``SETTLE`` to 393,216 cycles,
because the readback takes about 246,000 cycles and the next capture would
otherwise overwrite the memory being read. Cases marked ``long`` in their
``loop_checks`` run only when named or with ``LOOP_LONG=1``, and ``make test``
runs the others.

The last run of each case is listed below. The wall times were measured on a
shared 8-core host under heavy load, so they compare the cases rather than
predict the time on an idle host. On a lighter load the five cases of ``make
test`` took 40 to 220 s each and 324 s as a suite, build included.

.. list-table:: Closed-loop runs
   :header-rows: 1
   :widths: 28 12 12 18 30

   * - Case
     - Cycles
     - Wall time
     - Run by
     - Result
   * - ``loop_constant_envelope``
     - 0.66 M
     - 183 s
     - ``make test``
     - pass
   * - ``loop_clipped_capture``
     - 0.95 M
     - 262 s
     - ``make test``
     - pass
   * - ``loop_check_reject``
     - 3.01 M
     - 475 s
     - ``make test``
     - pass
   * - ``loop_rollback_1k``
     - 4.64 M
     - 405 s
     - ``make test``
     - pass, final E/P -46.3 dB
   * - ``loop_last_round``
     - 5.23 M
     - 883 s
     - ``make test``
     - pass
   * - ``loop_limiter_r2``
     - 9.28 M
     - 1,119 s
     - ``LOOP_LONG=1``
     - pass, check capture -52.6 dB, final capture -46.8 dB
   * - ``loop_rollback_32k``
     - 9.84 M
     - 1,204 s
     - ``LOOP_LONG=1``
     - pass, final E/P -40.8 dB
   * - ``loop_8rounds``
     - 21.4 M
     - 2,005 s
     - ``make adapt-figures``
     - known failing, figures below
   * - ``loop_a3_cubic``
     - 21.4 M
     - 1,279 s
     - ``LOOP_LONG=1``
     - known failing, NMSE -44.4 dB, float comparison 6.0 dB, ACLR gain
       12.9 dB

Note that the fractional delay of section 2.3 of the adaptation specification
is biased by up to about 0.04 of a sample on these captures, and the RTL
reproduces it exactly. At the E/P levels reached here that bias can cost
several dB on its own. The final capture of ``loop_limiter_r2`` gives -46.8 dB
with the specified delay and -52.5 dB at the best delay, while the check
capture of the same bank gives -52.6 dB. One capture is therefore a noisy
measure of a bank, which shows in the figures below and in rollbacks of banks
that the model rates better.

``make adapt-figures`` runs ``loop_8rounds`` and prints the three closed-loop
figures of the requirements. They are measured on the final check capture of
the sequencer, which lies inside one symbol. The software capture taken after
``ADAPT_DONE`` is used only when the check capture does not measure the bank in
use at the end, because a capture that straddles a symbol boundary sees the
boundary itself. Its DPD input has adjacent-channel power 37.5 dB below the
channel, against 85.5 dB inside a symbol. The last run, on the RTL of commit
7dcb477, took 21.4 million cycles and 2,005 s of simulation. The whole DAC
stream matched the model, and the sequencer rolled back three banks on the
way. Its figures are listed below.

.. list-table:: Closed-loop figures of ``loop_8rounds``
   :header-rows: 1
   :widths: 40 18 24 18

   * - Figure
     - Target
     - Measured
     - Result
   * - NMSE after eight rounds
     - -40 dB or less
     - -55.0 dB
     - pass
   * - Difference from the floating-point ALS
     - within 1.5 dB
     - -2.6 dB (float -52.4 dB)
     - fail
   * - Adjacent-channel power below bypass
     - 20 dB or more
     - 24.4 dB
     - pass

The miss comes from the measurement, not from the arithmetic. Run through the
model amplifier on the x of the same capture, the bank in use at every round
and its floating-point counterpart agree within 0.05 dB, and the final banks
give -52.4 dB each. The measured E/P is one draw from the scatter described
above. The case is listed in ``dv/tests/known_failing.txt``.

2.3 Coverage
------------

``make coverage`` builds the top-level testbench and every unit testbench,
``unit_align``, ``unit_regress``, ``unit_solver`` and ``unit_adapt`` included,
with Verilator line and branch coverage. It runs each test with the pass rule
of its own run script, merges the passing runs and counts ``rtl/`` only. Every
top-level case runs except the closed-loop cases named, each with its reason,
in ``dv/coverage/skipped_cases.txt``. Those cases run real-time paced 16K
captures for 7 to over 30 minutes each and stay in the test step, while the
short ``adapt_`` cases and ``unit_adapt`` reach most of the same sequencer
states. A case in ``dv/tests/known_failing.txt`` adds no coverage and is
reported as known failing.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each keyed by a marker
in the source (an assertion block, a synthesis-only branch, a function or a
unique line) and given a reason. Saturation branches that end in ``return`` are
among them, because Verilator does not count them, so saturation of the
filters and of TR is not measured by coverage.

The test plan's cover points are bound into the top level
(``dv/coverage/cover_points.sv``) and into every ``tdv_adapt`` instance
(``dv/coverage/cover_points_adapt.sv``), so the sequencer's unit test counts
as well, and are read from the coverage database. They cover every FFT size
and guard, the input errors, the schedule, the bank switch and modes, the
limiter and TR exits, and on the adaptation path the accepted capture and each
rejection cause, each problem, knot and solver rejection, rollback, failed
check, round and sequence done, and ``STOP``, mode changes and reset in
mid-round. A cover point that no test reaches yet is listed with its reason in
``dv/coverage/known_missed.txt`` and reported as known failing. The run fails
below 90% of lines or of branches, on any other missed cover point, on an
exclusion that does not resolve, and on a failed build or run.

The last run gave the results below.

.. list-table:: Coverage results
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Result
   * - Lines of ``rtl/``
     - 4,713 of 4,761 (99.0%)
   * - Branches of ``rtl/``
     - 1,595 of 1,653 (96.5%)
   * - Cover points
     - 53 of 54, ``c_adapt_capture_other_bank`` missed (known)
   * - Runs
     - 76 passed
   * - Wall time
     - 548 s, and 598 s for the coverage and formal steps of the checks, on
       8 cores shared with other jobs (load average 3 to 9), or 1,095 s and
       1,165 s at a load average of 10 to 27

The lowest branch figures are in ``tdv_regress_inverse`` (4 of 6),
``tdv_regress_columns`` (22 of 28), ``tdv_regress_gain`` and ``tdv_dpd_bank``
(83%). In ``tdv_adapt`` no test reaches a rollback that ends a round other
than the last, a rollback whose switch times out, ``STOP`` while a capture
waits to start, a rejected capture with the unchecked flag clear, or the
missing E and P entry at the failed-check limit. The missed cover point is an
accepted capture whose bank differs from the bank in use when it completes,
which is the case of section 5.3 of the adaptation specification where a
missing entry counts as a failed check.

3 Correctness Properties
========================

The three properties that carry the design are covered as follows.

.. list-table:: Correctness properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Coverage
   * - TR changes only reserved tones
     - numpy.fft of the TR output against the input on every data carrier of
       every TR case, within the bound of the datapath specification (section
       2.3), and the change on the reserved tones against the exact kernel
   * - A bank in use is never written
     - Assertions in the predistorter and registers, refused writes in
       ``unit_regs``, ``dpd`` and ``bank_switch``
   * - No sample lost or repeated
     - Whole-stream comparison in every top-level case, including mode, size
       and reset changes

4 Formal Proofs
===============

SymbiYosys proves the properties below on the buffer rotation of intake, on
the bank switch and lock logic of the predistorter and on the adaptation
sequencer, at small sizes (a 4-bit switch timer held constant after reset, a
4-stage model of the sample sideband in place of the 34-stage datapath, and
``COARSE_DELAY`` and ``SETTLE`` of at most 3). The same properties run as
concurrent SVA in Verilator under random stimulus, for 200,000 cycles on
intake and the predistorter and 400,000 cycles on the sequencer. ``make
formal`` runs both.

The sequencer proof takes ``tdv_adapt`` with its writer. Capture, regression,
solver and the DPD switch are free inputs, constrained only by the handshakes
of section 6 of the adaptation specification, and software writes and switch
requests happen only outside adaptive mode. The E/P comparison and the
coefficient arithmetic are replaced by free verdicts and free working
coefficients with the same start and done pulses. The simulation run keeps the
real comparison and coefficient modules and fails unless shadow writes,
sequencer captures, rounds, rollbacks and ``ADAPT_DONE`` all occur.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 52 18 10 20

   * - Property
     - Kind
     - Depth
     - Result
   * - Buffer states, exclusivity, legal edges, path to DRAIN
     - k-induction
     - 3
     - proved
   * - Symbol order through the rotation
     - k-induction
     - 3
     - proved
   * - No symbol lost or duplicated
     - k-induction
     - 3
     - proved
   * - Slot busy counts exact
     - k-induction
     - 3
     - proved
   * - Bank locks (active bank, pending or in transition, shadow)
     - k-induction
     - 4
     - proved
   * - Switch and mode change only on a marker
     - k-induction
     - 4
     - proved
   * - Switch-done at the switch marker's exit
     - k-induction
     - 4
     - proved
   * - A pending request ends within the timeout bound
     - k-induction
     - 4
     - proved
   * - A bank in use is never written
     - k-induction
     - 4
     - proved
   * - Reachability of drain, switch and switch-done
     - cover
     - 24 and 30
     - all reached
   * - Sequencer writes only an unlocked bank that is not in use, only in
       adaptive mode without ``STOP``, and never while the unchecked flag is
       set
     - k-induction
     - 4
     - proved
   * - No capture while a sequencer switch is pending or in transition, and
       no sequencer capture until the settling time of section 5.1 of the
       adaptation specification has passed since its switch-done or
       ``START``
     - k-induction
     - 4
     - proved
   * - Switch, capture, regression and solver starts only while the unit is
       free
     - k-induction
     - 4
     - proved
   * - Every sequencer state ends within its bound when each neighbour
       answers within 3 cycles
     - k-induction
     - 4
     - proved

The intake proof assumes the start rule of the front end (a first beat only at
the fill pointer or the one after it), which is checked in simulation but not
proved. The predistorter proof does not cover the wiring of the full 34-stage
datapath.

The sequencer progress proof leaves out software captures and switch requests,
and its free coefficient and comparison steps also answer within 3 cycles. It
shows that every state ends, not that a sequence ends, since rounds repeat by
design after a rejection. Its induction rests on lemmas about the sequencer's own
states and counters, so a change to the state machine can leave the proof
undecided, which counts as a failure, even where the properties still hold.
The comparison and the coefficient arithmetic are checked by ``unit_adapt``,
not by the proof.
