======================================
Turtledove-DFE Adaptation Specification
======================================

1 Loop Structure
================

The adaptation path trains the predistorter by indirect learning. The
observation receiver returns the amplifier output y, the post-inverse is fitted
so that it maps y/G back to the DPD output u, and the fitted coefficients are
copied into the shadow bank. Capture and alignment (``tdv_obs_align``),
regression (``tdv_regress``), the Cholesky solver (``tdv_solver``) and the
sequencer (``tdv_adapt``) take part in every round. The registers of section
7.6 of the interface specification control the loop.

A round takes one capture. Every problem of the round reads that capture again
through replay passes, so the transmit path runs on undisturbed while the
round is solved. The shared types and widths named below are those of
``tdv_adapt_pkg``.

2 Capture and Alignment
=======================

2.1 Capture
-----------

A capture records ``CAP_LEN`` pairs of the DPD input x(n) and output u(n),
n = 0 to ``CAP_LEN`` - 1, and ``CAP_LEN`` + 72 observed samples. The pair x(0),
u(0) is the sample on the DPD capture taps in cycle c0, four cycles after the
cycle of the start pulse. The start pulse of ``ADAPT_CTRL.CAPTURE`` is the
cycle that ends with the completing edge of the write. Pair n is taken in
cycle c0 + n. The observed sample y_c(k) is the ``i_obs_tdata`` value in cycle
c0 + ``COARSE_DELAY`` + k, for k = -4 to ``CAP_LEN`` + 67. The capture window
is the span of cycles from c0 to c0 + ``COARSE_DELAY`` + ``CAP_LEN`` + 67.

The bank recorded for the capture is the bank carried by x(0). A capture is
rejected, with ``CAPTURE_REJECT`` set and no coefficient change, when any of
the following holds. The causes are reported together in ``CAP_STATUS``.

.. list-table:: Capture rejection causes
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Cause
     - Condition
   * - 0
     - ``GAP``
     - ``i_obs_tvalid`` is low in a cycle that carries a y_c sample
   * - 1
     - ``STALL``
     - a DAC transfer is missing (``i_dac_tready`` low) in any cycle of the
       capture window
   * - 2
     - ``CLIP``
     - more than ``CLIP_LIMIT`` of the y_c samples have I or Q equal to
       -32768 or 32767
   * - 3
     - ``BANK``
     - x(``CAP_LEN`` - 1) carries another bank than x(0)

A rejected capture ends with the window, and its done pulse comes
``COARSE_DELAY`` + ``CAP_LEN`` + 72 cycles after the start pulse. An accepted one
goes on to alignment and ends with ``CAPTURE_DONE``.

2.2 Integer delay
-----------------

The correlation at lag d is

``R(d) = sum over n = 0 to CORR_LEN - 1 of y_c(n + d) conj(u(n))``

with exact products and sums. The delay d0 is the lag in 0 to 63 with the
largest ``|Rt(d)|^2``, where ``Rt(d) = floor(R(d) / 2^16)`` for I and Q
separately. The lowest lag wins a tie. R is also formed at lags -1 and 64 for
the fit below.

2.3 Fractional delay
--------------------

The fractional delay is found in three steps. A parabolic fit of the
correlation magnitude gives a first estimate, and the error of the capture
itself then places the delay twice, first over a span of one sample and then
over a span of 1/8 sample.

With ``a = |Rt(d0 - 1)|``, ``b = |Rt(d0)|`` and ``c = |Rt(d0 + 1)|``, the
fitted delay is

``delta_f = (a - c) / (2 (a - 2 b + c))``

limited to the range -0.5 to 0.5 - 2^-16, and zero when the denominator is not
negative. It is held with 16 fraction bits.

Three trials then resample the capture (section 2.4) at the total delays
d0 + delta_f - 1/2, d0 + delta_f and d0 + delta_f + 1/2, and each takes its
own least-squares gain and error sum E (section 2.5). With these errors E-,
E0 and E+, the vertex of the parabola through them is

``v = (E- - E+) / (4 (E- + E+ - 2 E0))``

limited to -0.5 to 0.5 - 2^-16, and zero when the denominator is not positive.
The first refinement is ``delta_1 = delta_f + v``, limited to -0.5 to
0.5 - 2^-16 and held with 16 fraction bits.

Three more trials at the total delays d0 + delta_1 - 1/16, d0 + delta_1 and
d0 + delta_1 + 1/16, each again with its own gain and error sum, give the
errors F-, F0 and F+. The vertex of their parabola is

``w = (F- - F+) / (32 (F- + F+ - 2 F0))``

limited to -1/8 to 1/8, and zero when the denominator is not positive. The
fractional delay is ``delta = delta_1 + w``, limited to -0.5 to 0.5 - 2^-16 and
held with 16 fraction bits. The total delay is D = d0 + delta, its integer
part is ``m = floor(D)`` and ``mu = D - m`` lies in [0, 1). The error pass at
the final delay gives the capture's E and P.

The error is the criterion because E/P is what the sequencer compares. With
the least-squares gain, E = P (P Y / abs(C)^2 - 1), where C is the sum of
yr conj(x) and Y the sum of abs(yr)^2, so the delay of least error is the one
that maximizes abs(C)^2 / Y. That delay is not the peak of abs(R). R correlates
y with u, whose group delay differs from that of x by the predistorter's
filters, abs(R) is not a parabola between lags, and Y changes with the delay
through the Farrow response and the ends of the capture. The parabolic fit
alone was found 0.04 samples from the delay of least error on a closed-loop
capture.

Over a span of a full sample the error need not be an even function of the
delay, for example where the amplifier's distortion rather than the delay
dominates E, and the first vertex can then lie a few hundredths of a sample
from the minimum. Over the span of 1/8 sample around delta_1, the odd and
higher-order terms shrink with the square of the span, so the second vertex
lies within the bound of section 2.6. Observation noise adds a term that
changes with mu by the Farrow noise gain, which moves the vertex by less than
10^-4 samples at -55 dB.

2.4 Resampling
--------------

A cubic Lagrange Farrow filter gives the resampled observation

``yr(n) = sum over k = -1 to 2 of h_k(mu) y_c(n + m + k)``

with ``h_-1 = -mu (mu - 1) (mu - 2) / 6``, ``h_0 = (mu + 1) (mu - 1) (mu - 2) / 2``,
``h_1 = -(mu + 1) mu (mu - 2) / 2`` and ``h_2 = (mu + 1) mu (mu - 1) / 6``.

2.5 Gain and replay
-------------------

The complex gain is the least-squares gain from x to yr over the whole capture,
``G = sum yr(n) conj(x(n)) / sum |x(n)|^2``. Each replay pass streams, for
n = 0 to ``CAP_LEN`` - 1, the triple of ``z(n) = yr(n) / G``, x(n) and u(n). z is
signed with 15 fraction bits in 18 bits (``zsample_t``), rounded and saturated.
Where the sum of yr conj(x) is zero, G and every z(n) are zero.

Every pass, and the pass that ends alignment, accumulates

* ``E = sum of (zi - xi)^2 + (zq - xq)^2``, each difference saturated to 17
  bits
* ``P = sum of xi^2 + xq^2``

over all n, with z and x taken as integers of their 15-fraction-bit formats, so
E and P are in units of 2^-30. Both are 48-bit unsigned and cannot overflow.
The values of the error pass at the final delay are the capture's result,
stored with the capture's bank.

2.6 Accuracy
------------

A delay error tau leaves a residual of (2 pi tau)^2 E[f^2] of the signal power
in E/P. For power spread evenly up to 0.05 of the clock rate, E[f^2] is
0.05^2 / 3, so a residual 10 dB below the observation noise of -55 dB
(-65 dB) needs tau of 0.003 samples or less. The final delta must therefore
lie within 0.003 samples of the delta that minimizes E over the range -0.5 to
0.5 - 2^-16, whenever delta_f lies within half a sample of that delta and E/P
at that delta is -20 dB or lower. Above that level the error is not close to a
parabola in the delay (a capture with many clipped samples, for example), and
the bound is not given.

The integer delay, the bank, the causes and P are exact. The other results
may differ by no more than the bounds below from the same equations evaluated
in double precision with h_k(mu), yr and z formed as section 2.7 states, for
abs(G) from 1/4 to 2 with each part below 2 in magnitude. The delta bounds
apply where E/P at the final delta is -20 dB or lower. Above that level G, z
and E are bounded against the same evaluation at the reported delta.

.. list-table:: Alignment accuracy
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Bound
   * - delta
     - 2^-10 against the double-precision delta, and 0.003 samples against
       the delta of least error
   * - G
     - 2^-12 of abs(G)
   * - z
     - sum of abs(z - z_ref)^2 at most 2^-20 of the sum of abs(z_ref)^2
   * - E
     - 0.02 E_ref + 2^-22 P

The G bound applies to the value in ``GAIN``. It covers the rounding to 14
fraction bits, at most 2^-14.5 in magnitude, and the 2^-16 error of the
reciprocal, which together stay within it down to abs(G) = 1/4. The roundings
of h_k(mu) and yr are part of the reference and not of the bound. A gain
outside the stated range is saturated part by part or may exceed the bound.
z uses the unrounded gain.

2.7 Internal formats
--------------------

The unit evaluates the equations above with the formats and roundings listed
below. Every reciprocal is a table seed of 64 entries followed by two Newton
steps on an 18-bit mantissa (17 fraction bits), which gives about 2^-16
relative error.

.. list-table:: Alignment formats
   :header-rows: 1
   :widths: 28 72

   * - Quantity
     - Format and rounding
   * - R(d)
     - 47-bit signed, exact
   * - ``|Rt(d)|^2``
     - 62-bit unsigned, exact
   * - a, b, c
     - integer square roots of the three squares after one common even left
       shift that brings the largest to bit 61 or 60, so the roots carry 30 or
       31 significant bits
   * - delta_f
     - (c - a) times the reciprocal of 2 (2b - a - c), each normalized to 18
       bits, rounded to nearest at 2^-16. The clamp is decided exactly before
       the division
   * - E-, E0, E+
     - the E sums of the trials, 48-bit, shifted together so that the largest
       has its leading one at bit 30 or 29 of a 31-bit value
   * - v
     - (E- - E+) times the reciprocal of 4 (E- + E+ - 2 E0) from the shifted
       values, normalized and rounded as delta_f, clamp decided exactly
   * - delta_1
     - delta_f + v, saturated to 16 fraction bits
   * - F-, F0, F+
     - the E sums of the second trials, shifted together as E-, E0 and E+
   * - w
     - (F- - F+) times the reciprocal of 32 (F- + F+ - 2 F0) from the shifted
       values, normalized and rounded as v. The clamp is decided exactly, so
       w is 1/8 in magnitude when abs(F- - F+) >= 4 (F- + F+ - 2 F0) with a
       positive denominator
   * - delta
     - delta_1 + w, saturated to 16 fraction bits
   * - h_k(mu)
     - signed, 16 fraction bits in 18 bits, from mu with 16 fraction bits.
       mu^2 is truncated to 16 fraction bits, and the factors mu^2 - mu,
       1 - mu^2 and 2 mu - mu^2 are formed from it exactly. h_0 and h_1 are
       the products (1 - mu^2)(2 - mu) and (2 mu - mu^2)(1 + mu), halved and
       truncated. h_-1 and h_2 are the products (mu^2 - mu)(2 - mu) and
       (mu^2 - mu)(1 + mu), truncated, then multiplied by 43,691 / 2^18 and
       truncated again. Every truncation is to 16 fraction bits and toward
       minus infinity
   * - yr(n)
     - signed, 15 fraction bits in 18 bits, rounded to nearest and saturated
   * - G numerator
     - 50-bit signed sums of yr conj(x), exact. The denominator is P
   * - G
     - 18-bit block mantissa times the reciprocal of P, reported rounded to
       nearest and saturated to 14 fraction bits in 16 bits
   * - 1/G
     - conj(G) times the reciprocal of abs(G)^2, 18-bit signed mantissa with a
       shift of 1 to 63
   * - z(n)
     - yr(n) times the 1/G mantissa, shifted, rounded to nearest and saturated

The unit holds 56 multipliers, each with a registered output. The table
below gives the reason for each group. The fit and the gain solution never
run at once, so they share one reciprocal unit and one pair of 19 x 19
multipliers, whose operands are registered and whose products are read two
steps after they are issued. The correlator and the streaming passes also run
in different phases, but the streaming products take a new sample every cycle
with 18-bit operands, while the lanes are 16 x 16, so widening all 32 lanes
to carry them was not done.

.. list-table:: Alignment multipliers
   :header-rows: 1
   :widths: 26 12 62

   * - Group
     - Count
     - Reason
   * - Correlator lanes
     - 32, 16 x 16
     - one complex product y conj(u) a cycle in each of eight lanes, so nine
       passes of ``CORR_LEN`` cover the 72 lags
   * - Correlator squares
     - 2, 16 x 16
     - ``|Rt|^2`` of I and Q from three partial products each, one lag every
       three cycles while the next pass runs
   * - Shared fit and gain pair
     - 2, 19 x 19
     - delta_f, v and w times the reciprocal, mu^2, the four Farrow
       polynomial products and two sixths in the fit, and G, abs(G)^2 and 1/G
       in the gain solution
   * - Shared reciprocal
     - 4, 18 x 18
     - two Newton steps of two products each
   * - Farrow filter
     - 8, 18 x 16
     - four taps of I and Q, one resampled sample a cycle
   * - Stream products
     - 4, 18 x 18
     - yr conj(x) in a gain pass, and yr times the 1/G mantissa in an error or
       replay pass
   * - Power and error
     - 4, 16 x 16 and 17 x 17
     - abs(x)^2 for P and abs(z - x)^2 for E, one sample a cycle

x and u share one 64-bit word in eight RM_IHPSG13_1P_2048x64 macros. y is kept
two samples a word in four RM_IHPSG13_1P_2048x64 macros and one
RM_IHPSG13_1P_1024x64 macro. Every engine read falls on a location written by
the same capture.

2.8 Alignment time
------------------

The correlator runs nine passes of eight lags (lags -4 to 67) over the capture,
each of ``CORR_LEN`` + 14 cycles. The fit and seven rounds of a gain pass, a
gain solution and an error pass follow, six for the trials and one for the
final delay. The done pulse of an accepted capture comes

``COARSE_DELAY + 15 CAP_LEN + 9 CORR_LEN + 887``

cycles after the start pulse, whether delta_f, v and w are fitted, clamped or
zero. That is 283,527 cycles (3.88 ms) for a 16K capture with the reset
settings and 394,119 cycles (5.39 ms) with ``CORR_LEN`` = 16384. A replay pass
offers its first triple 17 cycles after the request and, with ready held high,
delivers one triple a cycle. ``o_busy`` falls within four cycles of the last
transfer.

2.9 Abort
---------

A one-cycle pulse on ``i_abort`` stops a capture, its alignment or a replay
pass in any step. The unit is idle with ``o_busy`` low in the cycle after the
pulse, at most 16 cycles after it, and issues no ``o_capture_done`` and no
``o_replay_valid`` until the next start. From that cycle a replay triple that
was offered is withdrawn. A capture or replay start is accepted in the first
cycle after ``o_busy`` falls. An abort while the unit is idle does nothing,
and an abort in the cycle of a start wins, so the start is ignored.

An aborted capture leaves no result. ``o_result`` holds what it held at the
abort, and the next replay start is refused until a capture is accepted. An
aborted replay pass leaves the last accepted capture and its results intact,
so it can be replayed again. The capture readback port works as before when
the unit is idle.

3 Regression
============

3.1 Post-inverse
----------------

The regression accumulator fits the post-inverse, which has the form of the
DPD (datapath specification, section 4) driven by z. With the working
coefficients h_in, K, h_out and S (``dpd_bank_t``) it computes, for every
replay sample,

* ``v(n) = sat(rnd(sum over t of h_in(t) z(n - t), 16), 18)``, the input filter
  of the datapath specification with the 18-bit z in place of x
* r(n), s(n), f(n), ``G(n)`` and ``w(n) = sat(rnd(v(n) G(n), 16), 18)`` exactly
  as in sections 4.2 and 4.3 of the datapath specification
* ``p(n) = sum over t of h_out(t) w(n - t)`` and the residual
  ``e(n) = u(n) - p(n)``, both exact with 34 fraction bits

Unlike the DPD output, p and e are neither rounded nor saturated, because a
residual near the noise floor would otherwise keep only a few bits.

Every filter history (z, w and the column histories of section 3.5) is zero
at the start of every replay pass, so every value of a pass is a function of
the capture and the working coefficients alone. The first ``HISTORY`` = 14
samples of a pass fill the filter histories and enter no sum. Every sum of
this section runs over n = 14 to ``CAP_LEN`` - 1.

3.2 Problems
------------

Each problem is posed for the change of its unknowns from the working
coefficients, with the columns phi_j below and the target e.

.. list-table:: Regression problems
   :header-rows: 1
   :widths: 16 14 70

   * - Problem
     - Unknowns
     - Column
   * - ``PROB_KNOTS``
     - trained knots, complex
     - ``phi_k(n) = sum over t of h_out(t) v(n - t) B_k(n - t)``, with
       B_k the hat weight of knot k (1 - f on knot s, f on knot s + 1)
   * - ``PROB_HOUT``
     - 8 taps, complex
     - ``phi_t(n) = w(n - t)``
   * - ``PROB_HIN``
     - 16 real parameters
     - the derivative of p(n) by the real and the imaginary part of each
       h_in tap, through the gain slope ``G' = (K(s + 1) - K(s)) S``, which
       keeps the slope of segment 30 where the magnitude is clamped:
       ``dw = G dv + v G' Re(conj(v) dv) / |v|``

The Gram matrix is ``A(i, j) = sum conj(phi_i) phi_j`` and the cross vector
``b(i) = sum conj(phi_i) e``. For ``PROB_HIN`` both are real, ``Re`` of the
same sums. Unknown 2t of ``PROB_HIN`` is Re h_in(t) and unknown 2t + 1 is
Im h_in(t), so dv is z(n - t) or j z(n - t).

The columns are formed in the fixed point below before they are scaled
(section 3.4). d is ``K(s + 1) - K(s)`` and m is the sample at which a value
enters the output filter.

.. list-table:: Column arithmetic
   :header-rows: 1
   :widths: 22 52 26

   * - Quantity
     - Definition
     - Format
   * - a_lo(m), a_hi(m)
     - ``rnd(v (2^16 - f), 13)`` and ``rnd(v f, 13)``
     - 21 bits, 18 fraction
   * - knot column
     - ``sum over t of h_out(t) a_k(m)``, with a_k = a_lo on knot s, a_hi on
       knot s + 1 and zero elsewhere, m = n - t
     - exact, 34 fraction
   * - output-filter column
     - w(n - t)
     - exact, 34 fraction
   * - nu
     - v_I / r and v_Q / r, truncated toward zero, zero where r = 0
     - 18 bits, 16 fraction
   * - pos
     - r S truncated to 11 fraction bits, not clamped, saturated at
       128 - 2^-11
     - 18 bits unsigned
   * - g
     - ``sat(rnd(d rnd(pos nu, 15), 14), 20)``, which stands for G' v
     - 20 bits, 14 fraction
   * - rho
     - ``sat(rnd(Re(conj(nu) dv), 14), 20)``
     - 20 bits, 17 fraction
   * - D(m)
     - ``sat(rnd(G dv + g rho, 13), 21)``, the derivative of w(m)
     - 21 bits, 18 fraction
   * - input-filter column
     - ``sum over t of h_out(t) D(n - t)``
     - exact, 34 fraction

a_lo, a_hi and D share the two lane filters through h_out, so they have one
format. It keeps 18 fraction bits because the lowest trained knot has small
values on few samples. With 15 fraction bits the error of its diagonal entry
is three times the bound of section 3.6 on the 16K knot case of the unit test.

3.3 Knot classing
-----------------

The scan pass counts the samples n = 14 to ``CAP_LEN`` - 1 whose segment s(n)
places weight on each knot (a sample counts for knots s and s + 1). Knots are
classed by these counts against ``KNOT_MIN_COUNT``. A knot with enough samples
is trained. A sparse knot below the highest trained knot is held at its working
value and left out of the problem. A sparse knot above the highest trained knot
is left out of the problem and set to the gain solved for the highest trained
knot. This extrapolation lets the drive, and so the coverage of the upper
knots, grow from round to round. A capture with fewer trained knots than
``KNOT_MIN_OCCUPIED`` is rejected with ``KNOT_REJECT``. Unknown j of the knot
problem is the j-th trained knot in increasing order.

The counts, the trained-knot mask and the rejection are formed for every
problem, so a constant-envelope capture is rejected whichever problem is
started.

3.4 Block floating point
------------------------

Column j is scaled by a block exponent c_j, and the target by c_t, found in the
scan pass, so that every scaled value fits a signed 16-bit mantissa. The scan
pass finds a bound B on the I and Q parts of each column and of the target,
in units of 2^-34. With L the bit length of B, the shift is
``sh = max(0, L - 15)``, the mantissa is ``rnd(value, sh)`` clamped to 16
bits, and the exponent is ``c = sh - 34``. A shift of zero takes the value
unchanged (``rnd(value, 0) = value``), and a bound of zero has L = 0. The
bounds are listed below, with ``H1 = sum over t of |h_out,I(t)| +
|h_out,Q(t)|`` in units of 2^-16. Every quantity of a bound is an integer
in the units of its format (G with 16, g with 14, z and w with 15 fraction
bits), so ``6 max(|g_I|, |g_Q|)`` and ``floor(Lambda Z 2^-13)`` are
exact integer operations.

.. list-table:: Column bounds
   :header-rows: 1
   :widths: 24 76

   * - Column
     - Bound B
   * - target
     - the largest ``|e_I|`` or ``|e_Q|`` over the summed samples
   * - output filter
     - 2^19 times the largest ``|w_I|`` or ``|w_Q|`` of the pass, shared by
       the 8 columns
   * - knot k
     - H1 times the largest ``|a_I|`` or ``|a_Q|`` of a_lo on knot s and a_hi
       on knot s + 1 over the pass
   * - input filter
     - ``H1 min(2^20, floor(Lambda Z 2^-13) + 1)``, shared by the 16 columns,
       with Z the largest ``|z_I|`` or ``|z_Q|`` and Lambda the largest
       ``|G_I| + |G_Q| + 6 max(|g_I|, |g_Q|)`` of the pass

The factor 6 is 4 for the format of g times 3/2, which stands in for sqrt(2).

The accumulator then holds ``M(i, j) = sum conj(mant_i) mant_j`` and
``m(i) = sum conj(mant_i) mant_t``, close to ``A(i, j) 2^-(c_i + c_j)`` and
``b(i) 2^-(c_i + c_t)``, in 48-bit signed accumulators, which cannot overflow
over 16384 samples. For ``PROB_HIN`` the Q part is dropped. The solution of
the mantissa system is turned back into coefficient units by
``delta_j = x_j 2^(c_t - c_j)``.

3.5 Passes
----------

Accumulation is sample-major. A problem takes two replay passes, a scan pass
and one accumulation pass. A problem that its classing rejects (section 3.3)
ends after the scan pass. It asks for no accumulation pass and loads nothing,
and ``o_size`` then holds the n that the problem would have had (the trained
count for ``PROB_KNOTS``, 8 for ``PROB_HOUT`` and 16 for ``PROB_HIN``). The
post-inverse of section 3.1 is evaluated once per sample in each pass on
time-shared multipliers, and the unit takes one replay triple every T cycles,
where T is fixed by the problem and the pass and never by the data.
``o_replay_ready`` is high for one cycle in every T while the pass waits for a
triple, and a gap in the replay stream delays the next slot by the length of
the gap.

.. list-table:: Cycles per sample
   :header-rows: 1
   :widths: 30 20 50

   * - Pass
     - T
     - Work per sample
   * - Scan, every problem
     - 16
     - post-inverse, bounds and knot counts of sections 3.3 and 3.4
   * - ``PROB_KNOTS`` accumulation
     - 76
     - 136 Gram and 16 cross entries, complex
   * - ``PROB_HOUT`` accumulation
     - 22
     - 36 Gram and 8 cross entries, complex
   * - ``PROB_HIN`` accumulation
     - 76
     - 136 Gram and 16 cross entries, real

Every sample of the accumulation pass from n = 14 on is turned into one
column record: S slots and the target mantissa ``mant_t(n)``. Slot i holds a
valid bit, the unknown j_i that it stands for and the mantissa ``mant_i(n)``
of column j_i (section 3.4). S is 16 for ``PROB_KNOTS`` and ``PROB_HIN`` and
8 for ``PROB_HOUT``. For ``PROB_HOUT`` slot t is unknown t, and for
``PROB_HIN`` slot u is unknown u, every slot valid.

For ``PROB_KNOTS`` the slots are the knots that the output filter's window
touches. Slot 2t stands for knot s(n - t) and slot 2t + 1 for knot
s(n - t) + 1, t = 0 to 7. Where several slots name one knot, the lowest slot
is its primary slot, and it carries the knot's whole column, the sum of
``h_out(t) a(n - t)`` over every slot that names the knot. A slot is valid
when it is the primary slot of a trained knot, and j_i is then that knot's
index among the trained knots (section 3.3).

The knot and input-filter columns are formed by two column units, each of
which takes one tap of one column a cycle. Unit k forms the columns of slots
2c + k, c = 0 to 7, so the 16 columns of a sample take 64 cycles, within T of
the knot and input-filter accumulations. The lane values of the last eight samples
(a_lo and a_hi at ``PROB_KNOTS``, the 16 D at ``PROB_HIN``) are held in a
144-word two-port store behind ``tdv_ram_2p`` (three ``RM_IHPSG13_2P_256x32``
macros for a 96-bit word), as a ring of 16 sample slots. Word ``16 c + a``
holds the values of slots 2c and 2c + 1 of the sample in ring slot a, and word
``128 + a`` holds its a_lo and a_hi. A sample is written to the ring slot
after the one in use while the previous sample's columns are formed, and the
slot moves on when its own columns start. Lag t of the sample in slot a is
read from slot a - t, so the eight slots read and the one written are always
different and no read and write of one address reach the macro in one cycle.
The store is not cleared, because a record starts at n = 14 and the columns
of samples from n = 7 on read only samples of the pass.

Two accumulation lanes take the records in turn, lane 0 the samples with n
even and lane 1 those with n odd, so a lane has 2T cycles for each of its
samples. Each lane holds its own copy of the entries. For every record the
lane walks a fixed sequence of steps, one a cycle. The step sequence visits
the slot pairs row by row, each row closed by its cross entry:

* for i = 0 to S - 1, the pairs (i, i), (i, i + 1) to (i, S - 1) and then the
  cross entry of slot i, which gives S (S + 3) / 2 steps (152 for S = 16, 44
  for S = 8)
* a step whose slots are not both valid does nothing and keeps its cycle
* a Gram step (i, k) with j_i <= j_k adds ``conj(mant_i) mant_k`` to entry
  (j_i, j_k), and with j_i > j_k it adds ``conj(mant_k) mant_i`` to entry
  (j_k, j_i)
* a cross step adds ``conj(mant_i) mant_t`` to entry j_i of m

``PROB_HIN`` entries are real (``Re`` of the same products). Every step of a
lane reads its entry, adds the product and writes the entry back, and a lane
has 2T = S (S + 3) / 2 cycles for a record at every problem.

The entries live in two-port SRAM (``RM_IHPSG13_2P_1024x32``) behind the
two-port RAM wrapper ``tdv_ram_2p``, three macros wide for a 96-bit word, so
each lane's copy is three macros and the unit has six. A word holds a
complex entry as ``{Q, I}`` in two 48-bit signed fields. Gram entry (r, c),
r <= c, is word ``c (c + 1) / 2 + r``, and entry r of m is word 528 + r. For
``PROB_HIN`` the real entries of steps 2k and 2k + 1 share word k, the first
in the I field and the second in the Q field.

One port of each copy reads and the other writes. A step's read, its addition
and its write take ``RMW_DEPTH`` = 4 cycles from the read to the write
inclusive. The read is issued in cycle r, the macro's data is registered at
the end of cycle r + 1, the sum is formed in cycle r + 2 and written in cycle
r + 3. Where a step reads an entry that an earlier step of the same lane is
still updating (that step is anywhere from its read to its write cycle), the
lane takes the entry from that step's sum instead of the macro's read data,
the newest one where there are several. An entry that recurs one to three
cycles after an earlier step of the lane is therefore forwarded, and one that
recurs four or more cycles later is read from the macro after its write. A
step that forwards does not read the macro, so no read and write of one
address reach one macro in the same cycle, and an assertion in the wrapper
checks it. In the knot problem the same entry recurs in a lane after as few as
two cycles, for entry (k, k) at step (S - 1, S - 1) of one record and step
(0, 0) of the next. In the input-filter problem every word recurs after one
cycle, at the two steps that share it.

Both copies are cleared through their write ports, one word a cycle, during
the scan pass, and the accumulation pass asks for its first triple only after
the clear is done. No RAM content from reset, an earlier problem or an
aborted pass therefore reaches a result. After the accumulation pass the
pipeline drains and the unit reads both copies at one address at a time, adds
them and loads the sum into the solver (section 6.2), one entry a cycle:
every entry with row at most column below n, and the n entries of m. A
``PROB_HIN`` word gives two entries. Integer sums do not depend on their
order, so the loaded values are exactly the sums of section 3.4 over n = 14 to
``CAP_LEN`` - 1.

A problem takes ``16 CAP_LEN + T CAP_LEN + O`` cycles, with T the problem's
accumulation T above and O a fixed overhead of request, drain, classing and
load that the table below gives, when the replay source offers a triple in
every slot. The count runs from the cycle in which ``i_start`` is taken to the
cycle in which ``o_done`` is high. The replay of section 2.5 offers its first
triple 17 cycles after each request, which is part of O. The load takes one
cycle per entry, n (n + 3) / 2 cycles, so a knot problem of n trained knots
has ``O = 1048 + n (n + 3) / 2``. The figures below were measured by the unit
test (``dv/unit/regress/run.sh``) at ``CAP_LEN`` 64 and 16384, which give the
same O.

.. list-table:: Cycles per problem
   :header-rows: 1
   :widths: 24 16 30 30

   * - Problem
     - T
     - Cycles at ``CAP_LEN`` 16384
     - O
   * - ``PROB_KNOTS``, 32 knots
     - 76
     - 1,507,328 + O
     - 1,608
   * - ``PROB_HOUT``
     - 22
     - 622,592 + O
     - 991
   * - ``PROB_HIN``
     - 76
     - 1,507,328 + O
     - 1,275

One round with one inner iteration of each problem takes 3,641,122 cycles
(49.8 ms) at ``CAP_LEN`` 16384. A rejected problem takes
``16 CAP_LEN + 822`` cycles.

3.6 Accuracy
------------

The counts, the trained-knot mask, n and the rejection are exact. For every
loaded entry, with A, b and ``E = sum |e|^2`` evaluated in double precision
from the fixed-point v, r, s, f, G and w of section 3.1 and the columns of
section 3.2 without further rounding (``nu = v / |v|``),

* ``|M(i, j) 2^(c_i + c_j) - A(i, j)| <= 2^-12 sqrt(A(i, i) A(j, j))``
* ``|m(i) 2^(c_i + c_t) - b(i)| <= 2^-12 sqrt(A(i, i) E)``

Over the cases of the unit test the largest error is 0.580 of this bound,
on a knot problem with few samples per knot (``knots_recurrence``).

3.7 Abort
---------

A one-cycle pulse on ``i_abort`` stops the unit wherever it is. In the next
cycle the unit is idle with ``o_busy`` low, and it issues no ``o_done``,
``o_load_en`` or ``o_replay_start`` until the next start. ``o_size``,
``o_trained``, the exponents and ``o_knot_reject`` are not valid until the
next done. An abort while idle does nothing. An abort in the same cycle as a
start wins, and the start is ignored.

The front end and both lanes drop every sample, record and step in flight at
the pulse, so no write of an aborted step reaches the entry store after the
cycle of the pulse. The contents of the store are then undefined, and the
next problem clears them in its scan pass (section 3.5). An abort during the
load ends ``o_load_en`` in the next cycle, and the entries already loaded stay
in the solver until the next load overwrites them.

The replay source is aborted by the same pulse and sends no further triple.
``o_replay_ready`` is low from the cycle after the pulse, and a triple offered
in the cycle of the pulse is not taken. A start in the first cycle after
``o_busy`` falls is taken, and the first replay request of the new problem
follows in the next cycle, two cycles after the abort.

3.8 Multipliers
---------------

The unit holds 22 multipliers, each with a registered output, and no stage
holds both a multiply and an add. Every complex tap product of the filters
(the input filter, the output filter for p and the two column units) takes
three real products. The filters and the column units share one
tap-accumulate module (``tdv_regress_tap``), which forms the three products
and their sum over the taps of one column. With x = a + jb and h = c + jd, the products
``k1 = c (a + b)``, ``k2 = a (d - c)`` and ``k3 = b (c + d)`` give
``Re = k1 - k3`` and ``Im = k1 + k2`` exactly. The integer square
root of the magnitude and the two restoring dividers of the unit phasor (v_I
and v_Q) take no multiplier. Each works on one sample at a time, two digits
a cycle over nine cycles. The scan bounds take no multiplier either. Each
bound of the classing sweep is a shift-add product over the 21 bits of its
first factor, so a step takes 22 cycles and the sweep of 34 steps adds 748
cycles to the overhead O of every problem (section 3.5).

Each accumulation lane forms ``conj(mant_i) mant_k`` of one step a cycle with
the same three products, on ``conj(mant_i) = x + jy`` with y = -Q, so y and
the operand sums are one or two bits wider than a mantissa. A ``PROB_HIN``
step takes the real part alone. The sums of the products are registered one
stage after the products, and the addition into the entry one stage later. The multipliers are listed below by group.

.. list-table:: Regression multipliers
   :header-rows: 1
   :widths: 34 10 56

   * - Group
     - Count
     - Operand widths
   * - Input filter, one complex tap product a cycle, and v_I^2 and v_Q^2
       between two samples
     - 3
     - 18 x 19
   * - Knot gain: r S, the four hat products, d f and v G in turn
     - 1
     - 19 x 21
   * - Gain slope: pos nu and then d pnu in turn
     - 1
     - 19 x 21
   * - Output filter for p, one complex tap product a cycle
     - 3
     - 18 x 19
   * - Input-filter derivatives: the six products of G z and conj(nu) z of a
       tap in turn, and g rho
     - 2
     - 19 x 19, 20 x 20
   * - Column units, two, one complex tap product a cycle each
     - 6
     - 18 x 22 for c (a + b), 19 x 21 for the other two
   * - Accumulation lanes, two
     - 6
     - 16 x 18 for c (x + y), 16 x 17 and 17 x 17 for the other two

3.9 Cells and timing
--------------------

The area target of the unit is at most half the cells of ``tdv_dpd`` under
the same operator mapping, 166,704 cells, because ``tdv_dpd`` takes 333,408
cells, 171,241 of them buffers (``make synth DESIGN=tdv_dpd``). The timing
target is setup met at 13.672 ns after ``make place``. The unit was
synthesized whole from the project's configuration and constraints, once
flat as configured and once with ``SYNTH_HIERARCHICAL=1``, which maps each
module on its own. The results are listed below. The cell counts include the
buffers that ABC inserts, and the area includes the nine macros (1.874 mm2),
six ``RM_IHPSG13_2P_1024x32`` for the lane entries and three
``RM_IHPSG13_2P_256x32`` for the lag store. The slack is that of the
synthesized netlist at the slow corner, before placement.

.. list-table:: Measured cells and slack (``make synth DESIGN=tdv_regress``)
   :header-rows: 1
   :widths: 28 18 18 36

   * - Figure
     - Flat
     - Hierarchical
     - Note
   * - Cells
     - 229,590
     - 138,804
     - target 166,704
   * - Buffers among them
     - 121,212
     - 10,382
     -
   * - Flip-flops
     - 11,814
     - 11,972
     -
   * - Area, mm2
     - 4.256
     - 3.649
     -
   * - Worst setup slack, ns
     - -6.956
     - +4.751
     - before placement

The flat netlist is 1.38 times the area target, so the target is not met.
Without its buffers it takes 108,378 cells. In the flat netlist almost every
net with more than one load drives a chain of ``sg13g2_buf_1`` cells, about
one per load. ABC buffers in this way under the large wire-load models that
the library's wire-load table selects by the mapped area (``200k`` from
635,040 um2 and ``500k`` from 1,270,080 um2). The hierarchical mapping takes a
model for each module by its own area, and 7.5 % of its cells are buffers.

The hierarchical run gives the cells of each module, listed below.

.. list-table:: Cells per module, hierarchical mapping
   :header-rows: 1
   :widths: 40 20 40

   * - Module
     - Cells
     - Instances
   * - ``tdv_regress_tap``
     - 40,359
     - two column units (10,762 each), the input filter (9,428) and the
       output filter for p (9,407)
   * - ``tdv_regress_lane``
     - 25,548
     - two lanes, 12,769 and 12,779
   * - ``tdv_regress_bounds``
     - 16,873
     - scan maxima, knot classing and block exponents
   * - ``tdv_regress_post``
     - 13,854
     - post-inverse, with the filter histories
   * - ``tdv_regress_jacobian``
     - 11,422
     - input-filter derivatives
   * - ``tdv_regress_pwl``
     - 9,996
     - knot gain and w
   * - ``tdv_regress_filter``
     - 6,653
     - knot and input-filter column operands and the lag store control
   * - ``tdv_regress_round``
     - 5,582
     - three units from column value to mantissa
   * - ``tdv_regress_front``
     - 5,319
     - top of the front end
   * - ``tdv_regress``
     - 1,956
     - pass control, load and results
   * - ``tdv_ram_2p``
     - 1,242
     - three wrappers, 414 each

These figures are from the RTL before the front's record, target queue and
rounding unit moved into ``tdv_regress_record`` and the top's pass control,
replay intake and load into ``tdv_regress_control``, which leaves
``tdv_regress`` as wiring. The unit was not synthesized again after that
change.

The failing paths of the flat netlist start at a register of the classing
sweep that drives 596 loads with no buffer, so they do not show the logic
depth. The same endpoint had -5.338 ns while the lag store took three 1024 x
32 macros. The store is not on the path, so the difference lies in how ABC
mapped the classing sweep. Every module of the hierarchical netlist meets 13.672 ns before
placement.

The unit of this build has not been placed, so the timing target has no
measured figure. ``make place DESIGN=tdv_regress`` (from the hierarchical
netlist) was queued behind the placement runs of other units and had not
started when these figures were taken.

4 Solver
========

4.1 Problem
-----------

The sequencer poses each problem for the change from the working
coefficients, so the Tikhonov term pulls toward the coefficients in use. On
the mantissa system the solver factors

``A = M + lambda (D + epsilon mean(D) I) = L L^H``

for n of 1 to 32 unknowns, where D is the diagonal of M, lambda is
``ADAPT_LAMBDA`` and epsilon is ``ADAPT_EPSILON`` (each with 16 fraction bits),
and then solves ``A x = m`` by forward and back substitution. The problem is
rejected with ``SOLVER_REJECT`` when the smallest ``L_jj^2`` over the largest
is below ``PIVOT_MIN`` x 2^-32, and a rejected solution is never used. The
solution x_j, complex, is given as a 32-bit signed mantissa per part with a
shared exponent per unknown (``csolution_t``). Its relative error against a
double-precision solve of the same regularized system,
``|x - x_ref| / |x_ref|`` in the 2-norm, is at most 2^-18 for condition numbers
up to 1e4. A 32-unknown solve finishes within 50,000 cycles.

4.2 Regularized diagonal and scaling
------------------------------------

The regularized diagonal is formed from the loaded mantissas as

``a_jj = (1 + lambda) m_jj + lambda epsilon (sum of m_kk) / n``

The second term is an exact integer product apart from 1/n, which comes from a
constant table of round(2^45 / n), so its relative error is below 2^-41. The
sum of the diagonal is taken as zero when it is not positive.

The matrix is then scaled by powers of two, ``A' = S A S`` with
``S = diag(2^-e_j)``. The exponent e_j is chosen from the leading bits of the
two diagonal terms so that ``a'_jj`` lies in [1/8, 1), and every off-diagonal
entry of a positive definite matrix then lies within (-1, 1). Because the
scaling is exact, it adds no error, and the mantissas may lie anywhere in the
48-bit range. The unscaled solution is ``x_j = x'_j 2^-e_j``. An off-diagonal
entry whose scaled value would exceed 2 in magnitude is held at 2, which keeps
an indefinite matrix indefinite. A negative diagonal mantissa, or a zero
diagonal with a zero Tikhonov floor, rejects the problem before factoring.

4.3 Number formats
------------------

The solver works with a 40-bit significand throughout and uses no iterative
refinement. The formats are listed in the table below.

.. list-table:: Solver number formats
   :header-rows: 1
   :widths: 28 22 50

   * - Quantity
     - Format
     - Range and rounding
   * - Scaled matrix entry, ``L_ij``
     - signed, 38 fraction bits, 40 bits
     - magnitude at most 1, rounded to nearest and saturated
   * - Dot-product accumulator
     - signed, 56 fraction bits, 64 bits
     - relative to the row exponent, products truncated
   * - Forward and back vectors
     - complex 40-bit mantissas, shared 12-bit exponent
     - larger part in [1, 2), rounded to nearest
   * - ``1/L_jj``
     - unsigned mantissa in [1, 2], 38 fraction bits, 12-bit exponent
     - table seed and three Newton steps
   * - Output ``csolution_t``
     - 32-bit mantissas, 8-bit exponent
     - rounded to nearest from the 40-bit mantissa

The factor uses the scaled matrix directly, so ``L`` needs no exponent. In the
substitutions the row exponent is one above the largest exponent among the
row's initial value and the vector elements it reads, and every product is
shifted down to it before it is summed. A zero element carries the smallest
exponent and contributes nothing. The reciprocal square root starts from a
48-entry table of 1/sqrt at the midpoints of [1/4, 1) in steps of 1/64, good
to about 2^-7, and three Newton steps ``y (3 - d y^2) / 2`` bring it to the
rounding of the format.

A solution exponent above 127 saturates the mantissas. One below -128 is
raised to -128 and the mantissas are shifted down to match, which flushes
values below 2^-159 to zero.

4.4 Error budget
----------------

A 32-bit significand misses the target, because kappa u alone is 2^-18.7 at
kappa = 1e4. With 38 fraction bits the rounding unit u is 2^-39, and 2^-38 for
the truncating steps. The budget below uses the first-order bounds for
Cholesky factoring and two triangular solves, each with a term of
(n + 1) u for n = 32.

.. list-table:: Error budget at n = 32 and kappa = 1e4
   :header-rows: 1
   :widths: 50 25 25

   * - Source
     - Worst case
     - Expected
   * - Regularized diagonal and 1/n table
     - 2^-41
     - 2^-43
   * - Factor, backward error times kappa
     - 2^-19.7
     - 2^-22.2
   * - Forward and back substitution
     - 2^-19.7 each
     - 2^-22.2 each
   * - Output rounding to 32 bits
     - 2^-31
     - 2^-32
   * - Total
     - 2^-18.1
     - 2^-20.6

The expected column assumes that rounding errors add as a random walk, so
(n + 1) becomes sqrt(n + 1). Each real product is truncated on its own when
it is shifted to the row exponent, so a part of one term takes two
truncations of 2^-56 relative to that exponent, far below the rounding unit
of the format. The worst case is a bound that real matrices do not reach, and
the sweep of section 4.7 measures the margin.

4.5 Storage and schedule
------------------------

The matrix store holds the loaded upper triangle by columns (entry (r, c) at
c (c + 1) / 2 + r), followed by the cross vector at address 528 + r. The factor
store holds the strict lower triangle of L by rows (entry (i, k) at
i (i - 1) / 2 + k), then the regularized diagonal at address 496 + j and the
reciprocal pivots at address 528 + j, each in the low word of its entry. Each
store is a pair of ``tdv_ram_1p`` 1024 x 64 macros, four macros in all. The
diagonal of M is also kept in flops as it is loaded. The scaling exponents
and the working vector are kept in flops, and they are read one cycle ahead
of the store data through registered one-hot selects. The vector has one
such read port, which a row start and the commit also use. Both stores and
the diagonal keep their contents through reset.

The factor is left-looking. For column j, the solver reads row j of L to form
the pivot ``a'_jj - sum |L_jk|^2``. After the pivot's reciprocal square root
it streams ``a'_ij - sum L_ik conj(L_jk)`` for every row below and scales
each by ``1/L_jj``. Each term of that stream reads ``L_jk`` from the factor
store in its issue cycle and ``L_ik`` in the next cycle. A write of L is
registered and then waits while the store is read, for at most two cycles, so
it never delays an issue. Column j + 1 starts when the column's last write is
done. The regularized diagonal ``a'_jj`` is read in the issue cycle of the
column's first pivot term, and it reaches the initial value in time because
the store latency is two cycles. The forward substitution runs row by row,
and so does the back substitution, which reads L by columns. Each row starts
with one cycle in which element i of the vector is selected and ``1/L_ii`` is
read from the factor store.

The solver contains two multipliers, listed in the table below. Both are
built from 22 x 22-bit signed partial products (the lower 21-bit pieces
unsigned, the top piece carrying the sign), and every partial product and
every row sum is registered.

.. list-table:: Solver multipliers
   :header-rows: 1
   :widths: 24 16 20 40

   * - Multiplier
     - Partial products
     - 42 x 42 products
     - Use
   * - Multiply-accumulate
     - 4
     - one a cycle, latency 2
     - the four real products of each complex term
   * - Shared
     - 2
     - one every two cycles, latency 5
     - scaling of each result, and the Newton steps of ``1/L_jj``

The multiply-accumulate pipeline takes one complex term every four cycles and
forms its real products in the order rr, ri, ir, ii on its one multiplier.
Each real product is shifted down to the accumulator exponent on its own and
added to or subtracted from the real or imaginary part of the accumulator, so
a conjugate operand is taken by the sign of the cross products alone. The
shared multiplier takes the second operand in two 21-bit pieces, one per
cycle, and adds the two rows in its last stage. The scaling stage starts the
real part of a result and, two cycles later, its imaginary part. Dot products
end at least four cycles apart, so a result never waits for the multiplier.
The reciprocal square root uses the shared multiplier only while the
controller waits for a pivot, when no scaled result is in flight. Each of its
nine products takes six cycles.

A solve of n unknowns takes

``4 (sum over j = 0 to n - 1 of max(j, 1) (n - j)) + 4 n^2 + 136 n + 153``

cycles from the start pulse to done, within one cycle. That is 30,553 cycles
at n = 32, which ``make solver-figures`` measures as the worst count.

4.6 Pivot check
---------------

Every pivot ``d_j = L_jj^2`` is normalized to a mantissa in [1/2, 1) with 40
fraction bits and an exponent that includes 2 e_j, so the check is made on the
unscaled factor. The smallest and largest pivots are kept. With ``p`` for
``PIVOT_MIN`` the problem is rejected when

``min_mant 2^(min_exp - max_exp + 32) < p max_mant``

evaluated exactly, so a ratio exactly at ``PIVOT_MIN`` x 2^-32 is accepted. A
pivot that is zero or negative rejects the problem at once.

The check is made in ``tdv_solver_pivot``, which keeps the two pivots as the
reciprocal square root returns them and forms ``p max_mant`` by shift and add
during the wait of the check state. ``tdv_solver_commit`` then rounds each
unknown of an accepted problem to ``csolution_t`` and writes it to the
solution port.

4.7 Verification figures
------------------------

The unit test compares the solver with ``scipy.linalg.solve`` on at least 200
random Hermitian matrices with condition numbers from 1 to 1e4. Its figures,
from ``make solver-figures``, are given in the table below.

.. list-table:: Solver figures
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Target
   * - Worst relative error, 240 matrices, n of 1 to 32
     - 2^-26.9
     - 2^-18
   * - Worst cycle count, n = 32
     - 30,553
     - 50,000

5 Sequencer
===========

5.1 Round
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
   worse when E_new P_prev 2^11 > E_prev P_new (2^11 + ``NMSE_MARGIN``). Then
   switch back to the previous bank, wait for its switch-done, set
   ``ROLLBACK``, clear the flag and end the round. Otherwise clear the flag.
4. Copy the bank in use into the working coefficients. Solve the knots
   ``ADAPT_ITERS`` times, then the output filter ``ADAPT_ITERS`` times, then take
   ``ADAPT_ITERS`` Gauss-Newton steps for the input filter, each solution
   updating the working coefficients before the next problem is built. A
   rejection ends the round with no write.
5. Damp, so each new coefficient is the coefficient in use plus
   ``ADAPT_DAMPING`` times the change to the working one.
6. Write the shadow bank, request a switch, wait for switch-done, record the old
   bank as the previous bank, set the unchecked flag, count the round and set
   ``ROUND_DONE``.

The shadow bank is never written while the unchecked flag is set, because the
previous bank is then the only copy known to be good.

The settling time of step 1 is 35 + 64 + 4 + ``COARSE_DELAY`` + ``SETTLE``
clock cycles (DPD latency, lags, Farrow span), counted from the switch-done of
the sequencer's last switch, or from ``START`` or the end of the previous
round when no switch is outstanding. Step 1 is repeated after every round, so
no capture of a round starts before that time has passed.

The step reported in ``ADAPT_STATUS`` takes the values below
(``adapt_step_e``).

.. list-table:: Sequencer steps
   :header-rows: 1
   :widths: 10 18 72

   * - Value
     - Step
     - Activity
   * - 0
     - ``IDLE``
     - no sequence running
   * - 1
     - ``SETTLE``
     - settling time of step 1
   * - 2
     - ``CAPTURE``
     - waiting for the capture unit, capture and alignment
   * - 3
     - ``CHECK``
     - E/P comparison of step 3
   * - 4
     - ``ROLLBACK``
     - switch request back to the previous bank and its switch-done
   * - 5, 6, 7
     - ``KNOTS``, ``HOUT``, ``HIN``
     - regression, solve and update of the problem named
   * - 8
     - ``DAMP``
     - damping of step 5
   * - 9
     - ``WRITE``
     - shadow bank write
   * - 10
     - ``SWITCH``
     - switch request and its switch-done

The phase reported in ``ADAPT_STATUS.PHASE`` names the activity that the
sequencer waits on (``adapt_phase_e``). Within the steps ``KNOTS``, ``HOUT``
and ``HIN`` it tells the regression, the solve and the update of the problem
that the step names apart, so software can follow a round through its
problems. The field is registered and follows the sequencer within two clock
cycles. It reads ``IDLE`` whenever ``BUSY`` reads zero.

.. list-table:: Sequencer phases
   :header-rows: 1
   :widths: 10 18 72

   * - Value
     - Phase
     - Activity
   * - 0
     - ``IDLE``
     - no sequence running
   * - 1
     - ``SETTLE``
     - settling time of step 1
   * - 2
     - ``CAPTURE``
     - the capture memories fill
   * - 3
     - ``ALIGN``
     - integer delay, fractional delay and complex gain of the capture
   * - 4
     - ``REGRESS``
     - regression of the problem in ``STEP``, from its scan pass to the load of
       the solver
   * - 5
     - ``SOLVE``
     - factorization, pivot check and substitution of the problem in ``STEP``
   * - 6
     - ``UPDATE``
     - working coefficient update from the solution
   * - 7
     - ``WRITE``
     - damping, shadow bank write, switch request and its switch-done
   * - 8
     - ``CHECK``
     - E/P comparison of step 3, and a rollback with its switch-done

The phase register is loaded from the sequencer's next state, so the phase
changes in the same cycle as ``STEP`` and ``BUSY``, and a ``STOP``, a mode
change, a timeout or a reset brings it to ``IDLE`` together with ``BUSY``. Its
edges within a round are listed below.

.. list-table:: Phase edges
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - First and last cycle
   * - ``CAPTURE``
     - from the end of the settling time, through the wait for a free capture
       unit, until ``ALIGN`` begins. A rejected capture ends in this phase,
       because its alignment never starts
   * - ``ALIGN``
     - from the cycle after the capture unit reports its memories full and
       alignment running, through the capture's done
   * - ``REGRESS``
     - from the copy of the bank in use into the working coefficients (the
       first cycle of ``KNOTS``), or from a regression start, through the
       cycle of the regression's done, which follows the load of the solver
   * - ``SOLVE``
     - from the solver start, in the cycle after the regression's done,
       through the solver's done. No cycle lies between a regression and its
       solve
   * - ``UPDATE``
     - from the cycle after the solver's done until the next regression start
       or the damping
   * - ``WRITE``
     - from the damping start through the switch-done of the new bank
   * - ``CHECK``
     - from the cycle after the capture's done, while the bank in use is
       unchecked, through the comparison's verdict, and through the
       switch-done of a rollback

5.2 Coefficient arithmetic
--------------------------

A solution unknown with mantissa m (one part of ``csolution_t``) and exponent
e changes its coefficient, in units of 2^-16, by

``d = sat18(floor(m 2^(e + c_t - c_j + 16) + 1/2))``

with c_t and c_j the block exponents of section 3.4, and the working
coefficient w becomes ``sat18(w + d)``. Here sat18 saturates to the signed
18-bit coefficient range. Unknown j of ``PROB_KNOTS`` is the j-th trained knot,
unknown t of ``PROB_HOUT`` is output tap t, and unknowns 2t and 2t + 1 of
``PROB_HIN`` are the real and imaginary parts of input tap t, taken from the
real part of the solution. After each knot update every sparse knot above the
highest trained knot is set to the new value of that knot.

Damping forms each word of the new bank from the working word w and the word
c of the bank in use as

``sat18(c + floor((ADAPT_DAMPING (w - c) + 2^14) / 2^15))``

and copies the knot scale of the bank in use. The comparison of step 3 is
exact. Both products are formed in full before they are compared.

5.3 Stored E and P
------------------

Every accepted capture, including one started by ``ADAPT_CTRL.CAPTURE``,
stores its E and P with the bank number of the capture. An entry is cleared
when its bank is written, by the sequencer as step 6 begins or by software.
Step 3 compares the entry of the bank in use with that of the previous bank.
An accepted capture that leaves no entry for the bank in use counts as a
failed check, as a rejected capture would. A missing entry for the previous
bank keeps the bank in use.

A software write to the previous bank or a switch that the sequencer did not
request clears the unchecked flag, because the previous bank can then no
longer be restored.

5.4 Final check
---------------

After the last counted round, steps 1 to 3 run once more as a check of the bank
that round wrote, with the same rollback. Only then does the sequencer stop and
set ``ADAPT_DONE``.

5.5 Commands
------------

``START`` starts a sequence when the sequencer is idle and ``CTRL.DPD_MODE``
selects adaptive, and is refused with ``PSLVERR`` in any other mode. It is
ignored while a sequence runs. ``START`` and ``STOP`` written together do not
start a sequence. ``CAPTURE`` starts one capture when the sequencer is idle
and the capture unit is neither busy nor serving a readback, and is ignored
otherwise. ``START`` clears the round count and leaves the unchecked flag of
an earlier sequence as it was, so a sequence started with the flag set begins
with the check of step 3.

5.6 Leaving adaptive mode
-------------------------

Writing ``STOP``, or a ``CTRL`` write that moves ``CTRL.DPD_MODE`` away from
adaptive, ends a running sequence at once in every step. No later than 32
clock cycles after the APB write completes, ``ADAPT_STATUS.BUSY`` reads zero
and ``tdv_obs_align``, ``tdv_regress`` and ``tdv_solver`` are idle. The
sequencer leaves its step within three cycles of the command, the bank write
being the slowest, and the units follow within the 16 cycles of the abort
rules (section 6.4).

What the exit does depends on the step, as the table below shows.

.. list-table:: Exit from each step
   :header-rows: 1
   :widths: 34 66

   * - Step
     - Exit
   * - ``SETTLE``, ``CAPTURE`` before its start, ``ROLLBACK`` or ``SWITCH``
       before its request
     - ends, and nothing is requested
   * - ``CAPTURE`` running, ``CHECK``, ``KNOTS``, ``HOUT``, ``HIN``, ``DAMP``
     - ends with a one-cycle abort pulse to the capture, regression and
       solver units and to the sequencer's own comparison and update logic
   * - ``WRITE``
     - the bank write stops in the cycle of the command, and no word is
       written in that cycle, and no switch is requested
   * - ``ROLLBACK`` or ``SWITCH`` after its request
     - ends, and the request stays with the DPD (below)

An inner iteration checks for the halt before it starts another regression,
so the rest of a problem is not run. The working coefficients of an ended
round are discarded, because the next round copies the bank in use again.
The bank in use is never written by an exit, and ``ADAPT_STATUS`` keeps the
unchecked flag so that software can judge or restore the bank in use.

A switch or rollback that was requested before the exit is finished when its
switch-done arrives, whether or not a new sequence has started by then. A
round switch then sets the unchecked flag, records the previous bank, counts
the round and sets ``ROUND_DONE``. A rollback clears the flag and sets
``ROLLBACK`` and, where its check failed, ``CHECK_FAILED``. While such a switch
is outstanding, ``CAPTURE`` is ignored, and a ``START`` is taken but its step 1
waits for the switch-done before the settling time begins.

5.7 Switch timeout
------------------

When the DPD withdraws a switch request of the sequencer and sets
``SWITCH_TIMEOUT``, the sequence stops with no ``ROUND_DONE`` or ``ROLLBACK``.
The round count and previous bank are unchanged. The unchecked flag keeps the
value it had before the request, so it is clear after a failed round switch and
set after a failed rollback, where the bank in use is still unjudged. The
written shadow bank has no stored E and P. A request left outstanding by an
exit (section 5.6) ends the same way when it times out.

5.8 Watchdog
------------

Each wait of the sequencer for a neighbouring unit (the capture unit becoming
free, capture done, regression done and solve done) is bounded by 2^23 - 1 =
8,388,607 clock cycles (115 ms). The bound is twice the largest allowed
wait, the regression, for which up to 4,000,000 cycles a round are allowed.
The other waits are far shorter, since a 16K capture with alignment is done
within about 284,000 cycles (section 2.8) and a solve within 50,000. The count
restarts with every step, so each problem is timed on its own.

When a wait reaches the bound, the sequence ends as in section 5.6 with the
abort pulse, and ``ADAPT_TIMEOUT`` (``STATUS`` bit 24) is set. No bank is
written or switched, and the round count and unchecked flag keep their values.

5.9 Rollback margin
-------------------

``NMSE_MARGIN`` is unsigned with 11 fraction bits, so step 3 keeps a new bank
whose E/P is up to 1 + ``NMSE_MARGIN``/2^11 times that of the previous bank.
The largest value, 0xFFFF, allows a factor of 33.0 (15.18 dB).

The E/P of one capture varies with the content of the capture even when the
bank does not change, and a margin inside that scatter rolls back banks that
are no worse. The reset value is therefore set above three times the standard
deviation of E/P measured on the closed-loop stimulus. The measurement is the
top-level case ``loop_scatter``, run by ``LOOP_LONG=1 JOBS=1
dv/tests/run_loop.sh loop_scatter``. It loads one bank near convergence in
frozen mode on the 8K stimulus and amplifier of ``loop_8rounds`` and takes 16
software captures of 16,384 pairs. Its results and the reset value derived
from them are given in the table below.

.. list-table:: Capture scatter and reset value of NMSE_MARGIN
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - Captures, all accepted
     - 16
   * - E/P mean
     - -51.53 dB
   * - E/P standard deviation
     - 4.37 dB
   * - E/P range
     - 11.57 dB
   * - Fractional delay against the delay of least error
     - within 0.0001 samples
   * - Three times the standard deviation
     - 13.10 dB (factor 20.4)
   * - ``NMSE_MARGIN`` reset value
     - 0xA000 (factor 21.0, 13.22 dB)

The scatter follows the largest peak of each capture (correlation 0.97 between
E/P and the largest DPD input magnitude). Three of the 16 captures hold a
limiter event, and their E/P lies between -45.9 and -44.5 dB, against a mean of
-53.0 dB and a standard deviation of 3.33 dB for the other 13. In the six
captures above -50 dB the 64 samples of largest error carry 80 to 92 percent of
E. No DPD output sample reaches the DAC full scale.

6 Unit Interfaces
=================

6.1 Capture and replay
----------------------

``tdv_obs_align`` takes the DPD capture taps (x, u, the sample's bank and the
transfer flag) and the observation stream. The sequencer starts a capture with
a one-cycle pulse, which is ignored while the unit is busy. ``o_busy`` is high
from the start until the result is final and during every replay pass, and the
capture memories are not read over APB while it is high. ``o_capture_done``
pulses once per capture, accepted or rejected, and ``o_result``
(``capture_result_t``) holds from that pulse until the next start.

A replay pass is requested with a one-cycle pulse and delivers ``CAP_LEN``
triples (``replay_t``) under valid and ready, with ``first`` on n = 0 and
``last`` on n = ``CAP_LEN`` - 1. A triple is transferred in a cycle with both
valid and ready high.

The APB read port takes a one-cycle request with a memory select (0 x, 1 u,
2 y) and an index, and returns the word exactly three cycles later. Index k of
y is y_c(k - 4).

The ports of ``tdv_obs_align`` are listed below. Types are those of
``tdv_pkg`` and ``tdv_adapt_pkg``.

.. list-table:: Capture and replay ports
   :header-rows: 1
   :widths: 26 8 18 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_tap_x``, ``i_tap_u``
     - in
     - ``csample_t``
     - DPD input and output of the sample on ``o_dac_tdata``
   * - ``i_tap_valid``
     - in
     - logic
     - DAC transfer in this cycle, low for a stall
   * - ``i_tap_bank``
     - in
     - logic
     - bank of the tap sample
   * - ``i_obs_tvalid``, ``i_obs_tdata``
     - in
     - logic, 32 bits
     - observation stream
   * - ``o_obs_tready``
     - out
     - logic
     - low in reset, high in every other cycle
   * - ``i_cfg``
     - in
     - ``capture_cfg_t``
     - ``CAP_LEN``, ``CORR_LEN``, ``COARSE_DELAY``, ``CLIP_LIMIT``, held while
       busy
   * - ``i_capture_start``
     - in
     - logic
     - start pulse, ignored while busy
   * - ``i_abort``
     - in
     - logic
     - abort pulse (section 6.4)
   * - ``o_busy``
     - out
     - logic
     - capture, alignment or replay running
   * - ``o_aligning``
     - out
     - logic
     - capture memories full and the delay and gain being fitted, low for a
       rejected capture and during replay
   * - ``o_capture_done``
     - out
     - logic
     - one pulse per capture
   * - ``o_result``
     - out
     - ``capture_result_t``
     - causes (zero when accepted), bank, d0, delta, G, E, P, clip count
   * - ``i_replay_start``
     - in
     - logic
     - replay pulse, taken only while idle after an accepted capture
   * - ``o_replay_valid``, ``i_replay_ready``, ``o_replay``
     - both
     - ``replay_t``
     - replay stream
   * - ``i_rd_en``, ``i_rd_sel``, ``i_rd_addr``
     - in
     - logic
     - read request, only while not busy
   * - ``o_rd_data``
     - out
     - logic, 32 bits
     - read word, three cycles after the request

A start pulse in the same cycle as a replay pulse starts the capture. A
replay pulse after a rejected capture, or before any capture, is ignored.

6.2 Regression and solver
-------------------------

``tdv_regress`` takes a start pulse while idle, with the problem and the
working coefficients, which hold from the start until done. It requests its
own replay passes, the scan pass and then the accumulation pass of section
3.5, and asks for a pass only after the last triple of the one before.
``o_replay_ready`` is high only inside a pass, for one cycle in every T while
the pass waits for a triple (section 3.5), and is low in reset and from the
cycle after an abort (section 3.7). After the accumulation pass the entries of M (row at most
column) and of m (``o_load_rhs`` set) are written into the solver through the
solver's load port, one entry a cycle, and the solver accepts them in any
order. Done then pulses with the number of unknowns,
the trained-knot mask, the block exponents and the knot rejection flag, which
hold until the next start. A rejected problem loads nothing.

The ports of ``tdv_regress`` are listed below.

.. list-table:: Regression accumulator ports
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Meaning
   * - ``i_start``
     - in
     - one-cycle start, taken while ``o_busy`` is low
   * - ``i_abort``
     - in
     - one-cycle abort of section 3.7
   * - ``i_problem``, ``i_work``
     - in
     - problem and working coefficients, held from start to done
   * - ``i_cap_len``
     - in
     - triples per replay pass, 64 to 16384
   * - ``i_knot_min_count``, ``i_knot_min_occupied``
     - in
     - knot classing limits of section 3.3
   * - ``o_busy``, ``o_done``
     - out
     - busy from start to done, done a one-cycle pulse
   * - ``o_knot_reject``
     - out
     - the capture has too few trained knots, valid with done
   * - ``o_size``, ``o_trained``
     - out
     - number of unknowns n and trained-knot mask, valid with done
   * - ``o_col_exp``, ``o_rhs_exp``
     - out
     - c_j of unknown j (don't care beyond n) and c_t, valid with done
   * - ``o_replay_start``
     - out
     - one-cycle request for one replay pass
   * - ``i_replay_valid``, ``o_replay_ready``, ``i_replay``
     - in, out, in
     - replay triples, taken when valid and ready are both high
   * - ``o_load_en``, ``o_load_rhs``, ``o_load_row``, ``o_load_col``,
       ``o_load_data``
     - out
     - one entry of M (row, column) or of m (row, column zero), Q part zero
       for ``PROB_HIN``

``tdv_solver`` takes a start pulse with the number of unknowns and the
register settings. It holds
``o_busy`` from the start, and ``o_done`` pulses with ``o_reject`` in the first
cycle after ``o_busy`` falls. A size of 0 or above 32 is rejected at once. A
rejected solve changes nothing that the solution read port returns. An
accepted solve writes all 32 unknowns, and those past n read as zero. The read
port returns unknown j one cycle after j is presented. The load port is
written only while the solver is not busy. A start or a load while busy breaks
this protocol, and the solver ignores it.
Reset stops a solve and clears the solution to zero, and the loaded matrix is
kept, so a start right after reset solves it again. The ports are listed in
the table below.

.. list-table:: Solver ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Content
   * - ``i_load_en``
     - in
     - writes one entry of M or m
   * - ``i_load_rhs``
     - in
     - 1 for an entry of m at ``i_load_row``
   * - ``i_load_row``, ``i_load_col``
     - in
     - entry of M with row at most column
   * - ``i_load_data``
     - in
     - ``cgram_t``, the diagonal with a zero imaginary part
   * - ``i_start``, ``i_size``
     - in
     - start pulse and number of unknowns
   * - ``i_abort``
     - in
     - abort pulse (section 6.4)
   * - ``i_lambda``, ``i_epsilon``, ``i_pivot_min``
     - in
     - register settings, held from start to done
   * - ``o_busy``, ``o_done``, ``o_reject``
     - out
     - status as above
   * - ``i_sol_idx``, ``o_sol``
     - in, out
     - ``csolution_t`` of the unknown, one cycle later

6.3 Sequencer
-------------

``tdv_adapt`` reads both DPD banks, writes the shadow bank one word a cycle
through the same port as the register file, and requests switches. It writes
only while ``CTRL.DPD_MODE`` selects adaptive, so a write from APB and one from
the sequencer never meet. It takes the start, stop and capture commands of
``ADAPT_CTRL`` and reports its step, round count, busy and unchecked flags and
one-cycle events for the status bits of section 7.3 of the interface
specification.

The steps of section 5.1, the settling count, the outstanding switch of
section 5.6 and the watchdog are held in ``tdv_adapt_round``.
``tdv_adapt_control`` decodes the commands into a start and a halt for it, and
keeps the stored E and P, the regression results and the step reported in
``ADAPT_STATUS``.

Its ports are listed below. Every start and request output is a one-cycle
pulse from a register, except that a ``CAPTURE`` command drives
``o_capture_start`` directly, in the cycle given in section 2.1.

.. list-table:: Sequencer ports
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Content
   * - ``i_cfg``, ``i_coarse_delay``, ``i_mode``
     - in
     - ``adapt_cfg_t``, ``COARSE_DELAY`` and ``CTRL.DPD_MODE``
   * - ``i_cmd_start``, ``i_cmd_stop``, ``i_cmd_capture``
     - in
     - ``ADAPT_CTRL`` commands on the completing edge of the write
   * - ``i_banks``, ``i_active_bank``, ``i_bank_locked``
     - in
     - both banks, the bank at the DPD input and the locks
   * - ``i_switch_done``, ``i_switch_timeout``
     - in
     - DPD switch events
   * - ``i_sw_wr_en``, ``i_sw_wr_bank``
     - in
     - a software bank write
   * - ``o_coef_wr_*``, ``o_switch_req``
     - out
     - shadow bank write port and switch request
   * - ``o_capture_start``, ``i_capture_busy``, ``i_capture_aligning``, ``i_capture_done``, ``i_capture_result``
     - out, in
     - capture control of ``tdv_obs_align``
   * - ``o_abort``
     - out
     - abort pulse to the capture, regression and solver units
   * - ``i_read_active``
     - in
     - a capture readback is in flight, so no capture starts after its setup
       cycle (interface specification, section 7.6)
   * - ``o_regress_start``, ``o_problem``, ``o_work``
     - out
     - regression start, problem and working coefficients
   * - ``i_regress_done``, ``i_knot_reject``, ``i_regress_size``, ``i_trained``, ``i_col_exp``, ``i_rhs_exp``
     - in
     - regression results, taken at done
   * - ``o_solver_start``, ``o_solver_size``, ``o_sol_idx``
     - out
     - solver start, size and read index
   * - ``i_solver_done``, ``i_solver_reject``, ``i_sol``
     - in
     - solver results
   * - ``o_step``, ``o_phase``, ``o_round_count``, ``o_busy``, ``o_unchecked``, ``o_prev_bank``
     - out
     - ``ADAPT_STATUS`` fields
   * - ``o_evt_*``
     - out
     - events for ``STATUS`` bits 16 to 24

6.4 Abort
---------

``tdv_obs_align``, ``tdv_regress`` and ``tdv_solver`` each take the one-cycle
abort pulse of the sequencer on ``i_abort``. Every unit keeps the rules below.

* Within 16 cycles of the pulse ``o_busy`` is low and the unit is idle.
* After the pulse the unit issues no done, reject, load, replay request,
  replay transfer or other output event until its next start.
* A start in the first cycle after ``o_busy`` falls is taken normally.
* A pulse while the unit is idle does nothing, and a pulse in the same cycle
  as a start wins, so the start is ignored.

An aborted capture leaves no result for replay, so a replay pass needs a new
accepted capture, and ``o_result`` is not defined until the next capture ends.
An aborted solve can leave the solution read port partly written, and the
loaded matrix is kept.
