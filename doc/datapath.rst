====================================
Turtledove-DFE Datapath Specification
====================================

1 Conventions
=============

This document fixes every format, rounding and saturation of the transmit path
so that the fixed-point model is bit-exact to the RTL. All arithmetic is on
two's complement integers. A value "with F fraction bits" is the integer
divided by 2^F.

Two operators are used throughout. ``rnd(a, s)`` is round half up by an
arithmetic shift, ``(a + 2^(s-1)) >> s``, where ``>>`` is the floor shift.
``sat(a, W)`` clamps a to the signed W-bit range ``[-2^(W-1), 2^(W-1) - 1]``.
``isqrt(a)`` is ``floor(sqrt(a))`` of a non-negative integer, and
``div(a, b)`` is ``floor(a / b)`` for a non-negative a and positive b. The
RTL computes ``isqrt`` and ``div`` with pipelined digit recurrences, never a
divide operator.

A complex product is formed with four real products, each held in its own
register, and the sums are formed in the following stage:
``re = ar br - ai bi`` and ``im = ar bi + ai br``, kept exactly.

.. list-table:: Formats
   :header-rows: 1
   :widths: 30 15 15 40

   * - Quantity
     - Width
     - Fraction bits
     - Note
   * - Sample I, Q
     - 16
     - 15
     - port and symbol store
   * - Kernel I, Q
     - 16
     - 14
     - p(0) = 0x4000 after normalization
   * - TR step c, I and Q
     - 18
     - 15
     -
   * - Half-band coefficient
     - 18
     - 17
     - table 3.1
   * - Limiter gain
     - 16 unsigned
     - 15
     - 0 to 32768
   * - DPD coefficient (h_in, knots, h_out)
     - 18
     - 16
     - range [-2, 2)
   * - DPD v and w
     - 18
     - 15
     - range [-4, 4)
   * - DPD magnitude r
     - 18 unsigned
     - 15
     -
   * - Knot scale S
     - 20 unsigned
     - 12
     - S = 31 / R

2 Tone Reservation
==================

2.1 Peak and step
-----------------

For sample x(n) with components I and Q, the peak power is
``P(n) = I^2 + Q^2``, an exact 32-bit unsigned value. The peak of a sweep is
the largest P(n) over the N written samples, and the lowest index wins a tie.
For the first pass the peak comes from intake, over the samples as received.

Let A be ``TR_CLIP`` and mu be ``TR_CFG.STEP_GAIN``. With ``r = isqrt(P(m))`` (16 bits), if
``r <= A`` the symbol needs no further pass (early exit). Otherwise the step is
computed as follows.

* ``q = div(A << 15, r)`` (less than 2^15, because r > A)
* ``e = 2^15 - q``
* ``k = rnd(mu e, 15)``
* ``c_I = rnd(k I(m), 15)`` and ``c_Q = rnd(k Q(m), 15)``

2.2 Kernel subtraction
----------------------

A pass updates every sample of the symbol with the kernel p shifted to the
peak index m, circularly over N samples:

``x'(n) = sat(x(n) - rnd(c p((n - m) mod N), 14), 16)``

applied to the I and Q parts of the complex product separately.

2.3 Quantization bound
----------------------

Let p* be the exact kernel, whose spectrum lies on the reserved tones only, and
p its Q2.14 rounding, so each component of p - p* is at most 2^-15. With no
saturation, every output sample of a symbol that ran passes 1 to P differs from
``x(n) - sum c_j p*((n - m_j) mod N)`` by at most

``delta = sum over j of sqrt(2) (|c_j| 2^-15 + 2^-16)``

in magnitude. With the unitary DFT, the error on any single data carrier is
then at most ``sqrt(N) delta``, and the error power summed over all data
carriers is at most ``N delta^2``. This is the bound within which TR changes
only reserved tones.

3 Interpolator
==============

3.1 Half-band stages
--------------------

Each of the three stages doubles the rate. For a stage with input x[m]
(m counted from reset, zero before it) and T odd-phase coefficients g_j, the
output is

``y[2m] = sat(rnd(sum over j = 0 to T-1 of g_j x[m - j], 17), 16)``

``y[2m + 1] = x[m - D]`` with ``D = T/2 - 1``

and y[2m] leaves before y[2m + 1]. The output y[2m + 1] is the direct image of
x[m - D] and carries its symbol-start marker. The I and Q parts are filtered
separately with the same coefficients.

The coefficients are symmetric and each set sums to 2^17, so the DC gain is
exactly one. They are listed below as the first half, g_0 to g_(T/2-1).

.. list-table:: Half-band coefficients (17 fraction bits)
   :header-rows: 1
   :widths: 12 8 8 72

   * - Stage
     - T
     - D
     - g_0 to g_(T/2-1)
   * - 1
     - 40
     - 19
     - -6, 16, -35, 69, -125, 211, -339, 522, -776, 1121, -1580, 2186,
       -2982, 4034, -5453, 7443, -10443, 15603, -27150, 83220
   * - 2
     - 10
     - 4
     - 196, -1482, 6139, -19646, 80329
   * - 3
     - 6
     - 2
     - 1764, -13448, 77220

The coefficients come from one generated constant table. The signal band
reaches 0.425 of the symbol sample rate, the widest DVB-T2 spectrum of an
8 MHz channel (extended carrier mode). Each stage must have a passband ripple
below 0.003 dB peak to peak up to 0.425 of the symbol sample rate, and a
stopband attenuation of at least 85 dB over every image of that band. The
cascade of the three stages must keep a passband ripple of 0.01 dB or less
and an image attenuation of 85 dB or more over the same band. The table
below gives the figures measured with SciPy on these values.

.. list-table:: Half-band response up to 0.425 of the symbol sample rate
   :header-rows: 1
   :widths: 20 40 40

   * - Filter
     - Ripple (dB peak to peak)
     - Image attenuation (dB)
   * - Stage 1
     - 0.00037
     - 93.37
   * - Stage 2
     - 0.00016
     - 95.07
   * - Stage 3
     - 0.00014
     - 98.13
   * - Cascade
     - 0.00055
     - 93.43

The stage-1 input is the guard-insertion slot stream, one sample per 8 enabled
cycles, so stage s receives one sample every P = 8 / 2^(s-1) enabled cycles.
Each rail of a stage has M = ceil(T / (2P)) multipliers, and each multiplier
takes one pre-added pair of symmetric samples per cycle over
R = ceil(T / (2M)) rounds. Stage 3 delivers one sample per enabled cycle to
the limiter. The latency of a stage, in enabled cycles from an input sample
to its direct image at the stage output, is ``D P + R + P/2 + 4``, as given
below. With the 46 cycles of the limiter, the three stages make up L_INTERP
(architecture specification, section 9).

.. list-table:: Half-band stage structure
   :header-rows: 1
   :widths: 16 16 20 16 32

   * - Stage
     - P
     - M (per rail)
     - R
     - Latency (enabled cycles)
   * - 1
     - 8
     - 3
     - 7
     - 167
   * - 2
     - 4
     - 2
     - 3
     - 25
   * - 3
     - 2
     - 2
     - 2
     - 11

3.2 Peak limiter
----------------

The limiter works on the stage-3 output x(n) with A_lim = ``LIM_CLIP``:

* ``r(n) = isqrt(I^2 + Q^2)``
* ``g(n) = div(A_lim << 15, r(n))`` if ``r(n) > A_lim``, else ``2^15``
* ``a(n) = 2^15 - g(n)``
* ``a_w(n) = max over k = -7 to 7 of floor(a(n + k) w(k) / 2^15)``
* ``y(n) = rnd(x(n) (2^15 - a_w(n)), 15)`` for I and Q separately

The window is ``w(k) = round(2^15 x 0.5 (1 + cos(pi k / 8)))``, which is
32768 at k = 0, so ``a_w(n) >= a(n)`` and no output magnitude exceeds A_lim by
more than the rounding. The window values for k = 0 to 7 are 32768, 31521,
27969, 22654, 16384, 10114, 4799, 1247, and w(-k) = w(k).

A sample carries the ``LIM_CLIP`` and ``LIM_BYPASS`` values in force when it
enters the limiter (section 9.1 of the interface specification). For a sample
whose bypass is set, ``y(n) = x(n)``, whatever its neighbours. Its own a(n)
still enters the window of its neighbours as computed with its clip level.
Samples before reset are zero, so a(n) = 0 there.

4 Predistorter
==============

4.1 Input filter
----------------

With bank b chosen for sample n (section 4.5) and x the limiter output:

``v(n) = sat(rnd(sum over t = 0 to 7 of h_in[b](t) x(n - t), 16), 18)``

where the complex products are exact and the sum is taken over the exact
products, for I and Q separately after the complex sum.

4.2 Magnitude and knot position
-------------------------------

* ``r(n) = isqrt(v_I^2 + v_Q^2)`` (18 bits, 15 fraction bits)
* ``u = r(n) S[b]``, an exact product with 27 fraction bits
* ``s = u >> 27`` and ``f = (u >> 11) mod 2^16``
* if ``s >= 31``: s = 30 and f = 2^16

So knot k sits at magnitude k R / 31, and magnitudes at or above R take knot
31's gain.

4.3 Gain
--------

With K the knot gains of bank b:

``d = K(s + 1) - K(s)`` (19 bits, each part)

``G = K(s) + rnd(d f, 16)`` (18 bits, each part)

``w(n) = sat(rnd(v(n) G, 16), 18)``

4.4 Output filter
-----------------

``u(n) = sat(rnd(sum over t = 0 to 7 of h_out[b](t) w(n - t), 16), 16)``

Here w(n - t) is the value computed for sample n - t, with that sample's own
bank, and h_out is taken from the bank of sample n.

4.5 Bank and mode of a sample
-----------------------------

Every sample entering the DPD carries a bank b and a mode. They change only at
a sample carrying the symbol-start marker, as described in section 9.2 of the
interface specification. The output of a sample in bypass mode is
``u(n) = x(n)``. The filter histories always hold the real x(n) and w(n) values
of every sample, in every mode, so a mode change needs no refill. Frozen and
adaptive modes compute u(n) as above. The datapath latency is the same in every
mode.

With identity coefficients (tap 0 of both filters 1.0, every knot 1.0, other
taps 0) the output equals the input exactly for every S.

4.6 Floating-point reference
----------------------------

The floating-point model evaluates the same equations in double precision with
no rounding or saturation, with f and s taken from the real ratio r S, and the
same clamp at knot 31. The target NMSE of the fixed-point DPD against it is
-65 dB or better, measured over a symbol of full-scale OFDM after the limiter
with coefficients within the formats' ranges and an output that stays below
full scale, because the fixed-point output saturates at 16 bits.
