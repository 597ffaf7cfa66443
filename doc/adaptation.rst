======================================
Turtledove-DFE Adaptation Specification
======================================

1 Loop Structure
================

The adaptation path trains the predistorter by indirect learning. The
observation receiver returns the amplifier output y, the post-inverse is fitted
so that it maps y/G back to the DPD output u, and the fitted coefficients are
copied into the shadow bank. Capture and alignment, regression, the Cholesky
solver and the sequencer take part in every round. The registers of section 7.6
of the interface specification control the loop.

2 Capture and Alignment
=======================

2.1 Capture
-----------

A capture records ``CAP_LEN`` triples, the DPD input x(n), its output u(n) and
the observation y. The y memory holds 72 samples more than the others, from
``COARSE_DELAY - 4`` to ``COARSE_DELAY + CAP_LEN + 68``, so every correlation lag
and every Farrow tap of a full capture reads written data. Each capture records
the bank in use at its first and last sample.

A capture is rejected, with ``CAPTURE_REJECT`` set and no coefficient change,
when any of the following holds:

* ``i_obs_tvalid`` is low in any cycle of the capture
* ``i_dac_tready`` is low in any cycle of the capture
* more than ``CLIP_LIMIT`` observed samples have I or Q at full scale
* the bank recorded at the first and last sample differ

2.2 Delay and gain
------------------

The integer delay d0 in [0, 64) maximizes |R(d)|^2, with R(d) the sum of
y(n + d) conj(u(n)) over ``CORR_LEN`` samples. The fractional delay comes from a
parabolic fit of |R| around d0, and a cubic Farrow filter resamples y at that
delay. The complex gain G is the least-squares gain from x to the resampled y.
Each replay pass streams y/G, x and u, and accumulates the error sum E of
|y/G - x|^2 and the power P of x. E/P is the output NMSE of the bank recorded by
the capture, and the pair (E, P) is stored with that bank number.

3 Regression and Solver
=======================

The accumulator builds the columns of the post-inverse for one of three
problems (32 knot gains, 8 output taps, or 16 real input-tap parameters in a
Gauss-Newton step) in block floating point with 48-bit accumulators. A scan pass
counts the samples under each knot.

Knots are then classed by their counts against ``KNOT_MIN_COUNT``. A knot with
enough samples is trained. A sparse knot below the highest trained knot is held
at its working value and left out of the problem. A sparse knot above the
highest trained knot is left out of the problem and set to the gain solved for
the highest trained knot. This extrapolation lets the drive, and so the
coverage of the upper knots, grow from round to round. A capture with fewer
trained knots than ``KNOT_MIN_OCCUPIED`` is rejected with ``KNOT_REJECT``.

Each problem is posed for the change from the working coefficients. The solver
factors A + lambda (D + epsilon mean(D) I) = L L^H for up to 32 unknowns with
D the diagonal of A, and rejects the problem with ``SOLVER_REJECT`` when the
smallest L_jj^2 over the largest is below ``PIVOT_MIN`` x 2^-32. A rejected
solution is never used. The solver meets a relative residual of 2^-18 against
a double-precision solve up to condition number 1e4.

4 Sequencer
===========

4.1 Round
---------

In adaptive mode the sequencer owns the shadow bank and runs rounds until
``ADAPT_ROUNDS`` rounds have switched banks or software writes ``STOP``. It keeps
the previous bank number and an unchecked flag, which is set while the bank in
use was written by the sequencer and has not yet been judged.

1. Wait until every switch the sequencer requested has reached switch-done, then
   for the settling time (DPD latency, ``COARSE_DELAY``, 64 lags, the Farrow
   span and ``SETTLE``). Capture and align.
2. If the capture was rejected and the unchecked flag is set, count a failed
   check. When the count reaches ``CHECK_REJECT_LIMIT``, switch back to the
   previous bank, wait for its switch-done, set ``CHECK_FAILED`` and
   ``ROLLBACK``, clear the flag and end the round. Otherwise repeat step 1. A
   rejected capture with the flag clear ends the round with no write.
3. If the unchecked flag is set, compare the new bank's E/P with the previous
   bank's, using only values stored with those bank numbers. The new bank is
   worse when E_new P_prev 2^15 > E_prev P_new (2^15 + ``NMSE_MARGIN``). Then
   switch back to the previous bank, wait for its switch-done, set
   ``ROLLBACK``, clear the flag and end the round. Otherwise clear the flag.
4. Solve the knots, then the output filter, then take one Gauss-Newton step for
   the input filter, ``ADAPT_ITERS`` times. A rejection ends the round with no
   write.
5. Damp, so each new coefficient is the working one plus ``ADAPT_DAMPING``
   times the change.
6. Write the shadow bank, request a switch, wait for switch-done, record the old
   bank as the previous bank, set the unchecked flag, count the round and set
   ``ROUND_DONE``.

The shadow bank is never written while the unchecked flag is set, because the
previous bank is then the only copy known to be good.

4.2 Final check
---------------

After the last counted round, steps 1 to 3 run once more as a check of the bank
that round wrote, with the same rollback. Only then does the sequencer stop and
set ``ADAPT_DONE``.

4.3 Leaving adaptive mode
-------------------------

Leaving adaptive mode or writing ``STOP`` ends the sequence at the next step
boundary. A bank write that has not completed is abandoned without a switch
request, and ``ADAPT_STATUS`` keeps the unchecked flag so that software can
judge or restore the bank in use.
