==============================
Turtledove-DFE Design Review
==============================

1 Method
========

The plan was read against the requirements by reviewers with no part in it.
They worked concrete cases through the plan step by step and recomputed its
budgets. A second reading added the adaptation cases of section 3. Every
finding of sections 2 to 4 was fixed in the specification before the RTL was
written. The findings of section 5 came from a reading of the built design and
its sign-off settings against the requirements, and each was fixed in the RTL,
the specification or the layout constraints.

2 Transmit Path and Solver Findings
===================================

The findings on the transmit path, the kernel store and the solver are listed
below with the test or run that covers each fix.

.. list-table:: Transmit path and solver findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Real-time source at 8K, guard 1/8, first symbol without TR. Draining
       starts when a symbol is ready, so each later symbol closes as its
       predecessor ends and the deadline leaves 0 to 7 passes.
     - high
     - Fixed drain schedule from fill-done plus the TR reserve, deadline at the
       symbol's own scheduled start (interface specification, section 10.1).
     - Top case ``tr_review_realtime_8k``: one 8K symbol per period, the
       first without TR. Every later symbol shows 16 passes with exit 0 in
       ``TR_STAT0`` and a budget of exactly half the period. Also
       ``tr_realtime_first_off`` at 1K and ``realtime_underflow``.
   * - R4
     - 8K traffic on slot (0, 8K) while software reloads the same kernel. A
       write lands before a queued symbol's TR.
     - high
     - Per-slot busy count over FILL, WAIT_TR and TR, refusal of writes into a
       valid or busy slot, VALID set only after the queue drains. Queued
       writes take the cycle in which a bank reuses the row it read before, so
       a reload during another slot's sweep keeps ``KDATA`` within 8 wait
       states.
     - Top case ``tr_review_kernel_reload_8k``: writes refused while the slot
       is valid and while busy, reload while another slot's symbol runs TR,
       every symbol bit-exact, at most 8 wait states per write. Also
       ``tr_kernel_reload``, ``unit_regs`` and ``unit_tr``, whose mid-sweep
       case fills the kernel write queue during a 32K sweep.
   * - R5
     - A 32K size change, or two 32K symbol types, needs two 32K kernels in an
       eight-bank store of 32K samples.
     - medium
     - Sixteen banks of 4096 samples (64K samples).
     - Top case ``tr_review_two_32k``: 16K to 32K with three buffers busy,
       then two 32K kernels that fill the store, TR on every symbol. Also
       ``tr_size_change`` and ``size_change_busy``.
   * - R6
     - 32 passes of an eight-sample sweep need L <= G/8, one cycle at 1K with
       guard 1/128.
     - high
     - Two words per cycle (sixteen lanes), four row banks per buffer. A pass
       takes N/16 + 44 cycles with the registered store read ports, and
       44 <= N/16 + G/8 holds at every size and guard.
     - Top case ``tr_review_passes_half_period``: 32 passes with exit 0 at
       every size with guard 1/128, each within a budget measured at half the
       period plus at most seven cycles. The measured TR time is at most 84%
       of half the period (1K, 3,474 of 4,128 cycles). Store geometry: ``unit_intake``.
   * - R8
     - A 32-bit significand gives about 2^-15 forward error at condition 1e4.
     - high
     - About 40-bit significand, or 32 bits with one refinement step.
     - ``unit_solver``: 240 Hermitian matrices of 1 to 32 unknowns up to
       condition 1e4 against SciPy, worst relative error 2^-26.9
       (``make solver-figures``), near-singular and constant-envelope Gram
       matrices rejected with the solution unchanged.

3 Adaptation Findings
=====================

The findings on the adaptation loop are listed below. The predistorter part of
A4 is built in the predistorter, and the others in the adaptation units.

.. list-table:: Adaptation findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2
     - Limiter at 0.7 of full scale, so knots 23 to 31 see no sample. Their
       Gram rows are zero and every round is rejected.
     - high
     - Knot range register, per-knot counts, sparse knots held, Tikhonov floor,
       too few trained knots rejected.
     - ``unit_regress`` limiter case (top knots without samples). Closed-loop
       cases ``loop_limiter_r2`` (limiter at 0.7 of full scale, knots 0 to 20
       trained and the rest extended, converged) and
       ``loop_constant_envelope`` (``KNOT_REJECT``, both banks read back
       unchanged). ``unit_solver`` rejects the constant-envelope Gram.
   * - R3
     - 8K with guard 1/4. The next round captures before the switch lands, so
       it measures the old bank and the shadow is overwritten.
     - high
     - Switch-done event, settling time, bank recorded at capture start and
       end, E/P kept per bank, shadow written only after the check.
     - Switch-done timing: ``unit_dpd_tb``. Closed-loop cases
       ``loop_rollback_1k`` and ``loop_rollback_32k`` (guard 1/128), whose
       checker places every capture after the switch-done of its bank.
       Formal proof of the capture settling rule on ``tdv_adapt``.
   * - R7
     - A 16K capture with d0 = 32 reads y past the captured data.
     - medium
     - y memory 72 samples longer than x and u.
     - ``unit_align`` full 16K captures at d0 = 0 and 63, each memory read
       checked to land on a location written by the same capture. Top cases
       ``capture_full_d0_zero`` and ``capture_full_d0_63``.
   * - A1
     - A rejected capture right after a switch clears the "previous round
       switched" condition, so the new bank is never judged and the good bank
       is overwritten.
     - high
     - Unchecked flag kept until a capture judges the bank, no shadow write
       while it is set, rollback after ``CHECK_REJECT_LIMIT`` rejected checks.
     - ``unit_adapt`` cases ``check_reject_limit`` (rejected checks up to the
       limit, then ``CHECK_FAILED`` and rollback) and ``stop_every_step``.
       Closed-loop case ``loop_check_reject`` (a rejected check capture after
       a switch, then the rollback).
   * - A2
     - The bank written by the last counted round is never measured.
     - high
     - A final check with rollback runs before ``ADAPT_DONE``.
     - ``unit_adapt`` case ``final_rollback``. Closed-loop case
       ``loop_last_round`` (an amplifier change makes the last round's bank
       worse, and it is rolled back before ``ADAPT_DONE``).
   * - A3
     - Amplifier with 15% compression, limiter at 1.0, knot range 1.03. Knots
       28 to 31 never see samples, so peaks stay uncorrected near -36 dB NMSE.
     - high
     - Sparse knots above the highest trained knot take its solved gain.
     - ``unit_adapt`` case ``knot_extension`` for the rule. Closed-loop case
       ``loop_a3_cubic`` reaches -44.57 dB windowed NMSE, the floating-point
       figure and -46.45 dB on its final capture, and misses the
       adjacent-channel figure because the DPD output saturates at the DAC
       full scale (known issue).
       ``loop_a3_backoff``, the same amplifier at 0.75 of the drive, reaches
       -68.06 dB.
   * - A4
     - Bank A identity, bank B with h_in = j and h_out = -j. At a switch, old
       samples already past the input filter meet B's output filter and leave
       rotated by 90 degrees.
     - high
     - Bank and mode carried with each sample, old bank locked and switch-done
       delayed until the last old sample has left.
     - ``unit_dpd_smoke`` (identity-equivalent banks across a switch) and the
       bit-exact bank switch test of ``unit_dpd_tb``.
   * - A5
     - 32K, guard 1/128. After a rollback request the next round captures the
       bad bank at once and switches to it again.
     - high
     - Rollback waits for its switch-done, and every E/P is tagged with the
       bank its capture recorded.
     - ``unit_adapt`` case ``rollback_per_bank`` (two rounds, a late marker,
       a capture monitor for switch-done plus settling). Closed-loop case
       ``loop_rollback_32k`` (guard 1/128, markers far apart).

4 Sample-Major Regression Findings
==================================

The regression accumulator was redesigned from output-stationary passes to
sample-major accumulation with the Gram entries in two-port SRAM, and the new
plan was reviewed in the same way. The findings are listed below.

.. list-table:: Sample-major regression findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R9
     - First knot problem after reset, with random RAM contents. Sparse knot
       updates touch only some entries, each starting from what the RAM held,
       so the solver loads stale values. The same follows an abort in
       mid-pass, and at a short capture lane 1 may receive no sample at all.
     - medium
     - Both copies are cleared through their write ports during the scan
       pass, the accumulation pass waits for the clear, and an abort drops
       the writes in flight.
     - ``unit_regress`` cases ``knots_reset_ram`` (random RAM contents from
       the simulation seed), ``knots_abort`` (aborts in the scan pass, the
       accumulation pass and the load, then a restart) and ``knots_64``,
       ``hout_64`` and ``hin_64`` (the minimum capture), all bit-exact.
   * - R10
     - Round 1 from identity against a compressing amplifier. The top knots
       see no samples and stay at 1.0 while the highest trained knot solves
       to about 1.2, so the gain falls within one segment at the largest
       inputs and the drive never reaches those knots.
     - medium
     - A sparse knot above the highest trained knot takes that knot's solved
       gain, and one below it is held.
     - ``unit_adapt`` case ``knot_extension``. Closed-loop case
       ``loop_knot_gap``, whose loop check of the held and extended knots
       passes (the case is listed as known failing on its alignment bound).
   * - R11
     - 2K capture, count minimum 512, about 340 samples on each of six knots.
       Six knots are occupied, so the capture passes, yet none is trained and
       the knot problem has no unknowns.
     - low
     - A capture with fewer trained knots than the second minimum (at least
       1) is rejected after the scan pass, and the rejection ends the round
       with no bank write.
     - ``unit_regress`` cases ``knots_six_sparse``, ``const_envelope`` and
       ``const_env_hin`` (one pass, no load). Closed-loop cases
       ``loop_constant_envelope`` and ``loop_sparse_knots`` (a 2K OFDM capture
       under a count minimum of 512), each rejected with the live bank
       unchanged.
   * - R12
     - In the knot problem an entry recurs within a lane after a gap as short
       as two cycles, (k, k) at the end of one sample and at the first slot
       of the next. If the gap equals the read-to-write latency, the macro
       sees a read and a write of one address in one cycle.
     - low
     - The forwarding window covers every stage from the read through the
       write cycle, a forwarding step does not read the macro, and an
       assertion in the two-port wrapper checks that no such pair reaches it.
       The lag store of the column units writes the ring slot after the
       eight that it reads, so it never meets a read, under the same
       assertion.
     - ``unit_regress`` cases ``knots_recurrence`` (directed knots and replay
       gaps that reach every gap from 2 to 8) and ``knots_window16`` (16
       distinct trained knots in every record), and the input-filter cases,
       in which every word recurs after one cycle, all bit-exact.

5 Built-Design Findings
=======================

The findings on the built design and its sign-off settings are listed below
with the test or run that covers each fix.

.. list-table:: Built-design findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R13
     - Bypass mode, a periodic multitone from 0.012 to 0.414 of the input
       rate. The half-band stages were designed for a band of 0.21, so the
       gain falls by 1.69 dB at 0.414 and the stage-1 image stands only
       14.1 dB below the tone.
     - high
     - New half-band stages (40, 10 and 6 odd-phase taps) whose cascade
       meets 0.01 dB of ripple and 85 dB of image attenuation up to 0.425 of
       the input rate, at one input sample in eight cycles.
     - Top case ``interp_band_multitone`` (gain and images of 20 tones
       measured on the DAC stream), the multitone check of ``unit_interp``
       and ``check_filters``.
   * - R14
     - Frozen mode, short software captures of OFDM through a
       Wiener-Hammerstein amplifier whose error is not an even function of
       the delay. One three-trial vertex half a sample wide lands up to
       0.013 samples from the delay of least error.
     - medium
     - A second refinement of three trials 1/16 sample apart around the first
       vertex (adaptation specification, section 2.3).
     - Top case ``capture_least_error`` (96 captures of 64, 256 and 512
       pairs), the short OFDM captures of ``unit_align``, and the closed-loop
       cases ``loop_margin`` and ``loop_knot_gap``.
   * - R15
     - A write of 0x0001_0000 to ``KADDR``. The upper bits were dropped and
       the write completed without ``PSLVERR``.
     - low
     - The range of a register of one field is checked on the whole written
       word, for ``KADDR`` as for the adaptation registers.
     - ``unit_regs`` case ``word_ranges`` and top case
       ``reg_access_errors``.
   * - R16
     - A flip-flop driving a unit output through one buffer holds its data
       0.147 ns after the edge at the fast corner, while every receiving unit
       assumes 0.5 ns, and no unit was asked to hold its outputs.
     - high
     - Every output has a minimum delay of -0.5 ns, so it holds for the
       0.5 ns that the inputs assume, and the hold uncertainty of R17 covers
       the skew between the clock trees of two units.
     - ``make pnr`` under the constraints of the architecture
       specification, section 11.1: the three half-band stages, the
       alignment sequence and solve parts, guard insertion and TR step
       control meet setup and hold at both corners. The registers and the
       kernel store miss setup, the solver store did not place, and the
       other parts are not yet laid out under these constraints (listed
       among the known issues).
   * - R17
     - Hold was signed off with no clock uncertainty, though the layout
       settings give 0.3 ns. Most routed parts ended with 0.14 to 0.24 ns of
       hold slack.
     - high
     - A hold uncertainty of 0.3 ns, with the hold repairs' buffer cap raised
       so that register files and shift chains can meet it.
     - ``make pnr``, as for R16.
   * - R18
     - A ``KDATA`` write that finds the kernel write queue full during a TR
       sweep at 32K waits for the end of the sweep, up to 2,050 cycles, and
       stalls the APB.
     - medium
     - Each kernel bank reads a row once for its two samples and holds the
       second, so every bank is free in one sweep cycle of two for the write
       queue and register reads. A write waits at most 8 cycles and a read at
       most 15.
     - ``unit_tr`` mid-sweep case (64 writes during a 32K sweep), top cases
       ``tr_kernel_load_32k_sweep``, ``tr_review_kernel_reload_8k`` and
       ``reg_kernel_readback``, each with the wait bounds checked.
   * - R19
     - Frozen mode, a software capture of 64 pairs with ``CORR_LEN`` = 64
       whose correlation is nearly flat over the lags, so d0 = 0 and E/P at
       the final delta is -0.5 dB. The second vertex is ill-conditioned, the
       reference's delta lies 0.035 samples from the reported one, and G
       then differs from the reference by 23 times the 2^-12 bound, although
       G and E are exact for the delta reported.
     - low
     - Above -20 dB of E/P, G, z and E are bounded against the same
       evaluation at the reported delta (adaptation specification,
       section 2.6).
     - ``unit_align`` cases ``clip_at_limit`` and ``flat_fit`` (the
       testbench evaluates the reference at the reported delta), the model
       self-test ``test_align_unbounded_delta``, and two captures of the
       top case ``capture_least_error``.
