Fine offset
===========

hm_fine refines the coarse offset of an acquired burst. It takes the pairs of
the chosen training copy from hm_acq, measures the phase of every lag's pair
product with a CORDIC, removes the coarse phase and fits the phase slope
with the maximum-likelihood weights. One iterative division per burst turns
the fit into the residual frequency word.

Ports
-----

==================  ==============  ===  ==================================================
port                width           dir  meaning
==================  ==============  ===  ==================================================
``cfg_slots_i``     slots           in   configuration slots
``fine_slot_i``     2               in   slot of the burst being acquired
``acq_valid_i``     1               in   acquisition result valid
``acq_i``           result_t        in   result, ``coarse_offset`` m is used when locked
``pair_valid_i``    A               in   one bit per antenna, pairs of one lag
``pair_i``          A x pair_t      in   pairs, element a is antenna a
``abort_i``         1               in   pulse, drop the estimate in flight
``fine_valid_o``    1               out  one-clock pulse with an estimate
``fine_o``          fine_t          out  frequency word, residual, in range
==================  ==============  ===  ==================================================

The pairs of one burst arrive at one lag per clock, every active antenna at
once, as hm_acq sends them. Only N = 2^n is read from the slot.

Estimator
---------

After the coarse step the offset is eps = m/2 + delta with \|delta\| <= 0.25
plus noise. The pair product of lag j, combined over the antennas, is

.. math::

   z_j = \sum_a R_{a,j} L_{a,j}^* = \left(\sum_a |x_{a,j}|^2\right)
   e^{j 2\pi \varepsilon (2j+1)/N} + \text{noise}

Its angle, less the known coarse phase kappa_j = (m/2)(2j+1)/N turn, is

.. math::

   \varphi_j = \arg z_j - \kappa_j = 2\pi \delta (2j+1)/N + \nu_j

In AWGN with noise variance sigma^2 per complex sample and antenna, and at
high SNR, nu_j is zero-mean with variance sigma^2 / \|z_j\|. Both samples of a
pair hold the same value of B, so each adds half of that variance, and the
product of the two noise terms is of second order. The phases of different
lags use disjoint samples and are independent. The log-likelihood of delta
is then, up to a constant,

.. math::

   \ln p(\varphi \mid \delta) = -\sum_j \frac{|z_j|}{2\sigma^2}
   \left(\varphi_j - \alpha (2j+1)\right)^2, \qquad \alpha = 2\pi\delta/N

Setting its derivative to zero gives the weighted least-squares slope
through the origin, which is the ML estimate and the best linear unbiased
one:

.. math::

   \hat\alpha = \frac{\sum_j w_j (2j+1)\,\varphi_j}{\sum_j w_j (2j+1)^2},
   \qquad w_j = |z_j|

The weight combines the antennas by energy, since \|z_j\| is the sum of
their energies at lag j. The estimate needs phi_j without wrapping, so
\|delta\| (2j+1)/N < 1/2 for all j, which holds for \|delta\| < N / (2(N-1)).
The tracking range is taken as \|delta\| <= 0.5 subcarrier.

Cramer-Rao bound
~~~~~~~~~~~~~~~~

For one antenna, a block of N samples s(n) e^{j(2 pi eps n/N + theta)} in
complex AWGN of variance sigma^2 with unknown phase theta, the Fisher
information for omega = 2 pi eps / N is

.. math::

   J = \frac{2}{\sigma^2} \sum_n |s(n)|^2 (n - \bar n)^2

with nbar the energy centroid. For the symmetric block the centroid is the
centre (N-1)/2, and with the mean power P = E\|s\|^2 and SNR = P / sigma^2,

.. math::

   J = 2\,\mathrm{SNR} \cdot \frac{N (N^2 - 1)}{12}, \qquad
   \operatorname{var}(\hat\varepsilon) \ge \left(\frac{N}{2\pi}\right)^2
   \frac{1}{J} = \frac{3N}{2\pi^2\,\mathrm{SNR}\,(N^2-1)}

n_act antennas with the same SNR add their information, which divides the
bound by n_act. The estimator uses exactly these N samples per antenna.
Its variance at high SNR, with w_j = \|z_j\| = P and
sum_j (2j+1)^2 = (N/2)(N^2 - 1)/3, is

.. math::

   \operatorname{var}(\hat\delta) = \left(\frac{N}{2\pi}\right)^2
   \frac{\sigma^2}{P \sum_j (2j+1)^2} = \frac{3N}{2\pi^2\,\mathrm{SNR}\,(N^2-1)}

so it meets the bound. The neglected noise-times-noise term raises the
variance by a factor 1 + 1/(2 SNR), 0.02 dB at 20 dB.

Measured result
~~~~~~~~~~~~~~~

The unit testbench runs 300 bursts at N = 256 with four antennas, 20 dB SNR
per antenna, pairs quantized to 10 bits as hm_acq delivers them, coarse
offsets across the range and residuals uniform in [-0.25, 0.25]. Every
estimate matches the bit-exact reference, and the mean-square error is
1.475e-6 subcarrier^2 against a bound of 1.484e-6, 0.03 dB below it. That
is inside the statistical spread of 300 trials, about 0.35 dB. The test
passes when the error is within 2 dB of the bound.

Fixed-point order
-----------------

All values are integers, angles are in units of 2^-32 turn, and ``>>>`` is
an arithmetic shift (floor).

#. z_j = sum over valid antennas of R conj(L), exact, 27-bit components.
#. ``hm_cordic`` with Width 27, 16 stages, vectoring, z_i = 0: theta_j is its
   z_o and g_j its x_o (29 bits, the magnitude times the CORDIC gain 1.6468).
#. kappa_j = m (2j+1) 2^(31-n) mod 2^32. phi_j = theta_j - kappa_j, wrapped
   to 32-bit signed.
#. f_j = phi_j >>> 8 (24 bits) and w_j = g_j >> 8 (18 bits in the large
   build, 17 in the small).
#. u_j = w_j (2j+1), num = sum_j u_j f_j (signed) and
   den = sum_j u_j (2j+1) (unsigned), summed over j = 0 .. N/2 - 1 in
   accumulators of S bits, given below.
#. When den != 0, r = trunc((num * 2^8) / den), saturated to 32-bit
   signed. When den = 0, r = 0.

Only 32 quotient bits can survive the saturation, so the division works on
magnitudes and stops there. With X = \|num\| 2^8, the result saturates
when X >= 2^31 den, which is tested as (\|num\| >> 23) >= den. Otherwise
the quotient is below 2^31, the remainder starts at X >> 32, which is below
den, and 16 radix-4 restoring steps bring down the low 32 bits of X. Each
step compares four times the remainder with den, 2 den and 3 den side by
side. The magnitude q (2^31 when saturated) gives r = -q for a negative num
and r = min(q, 2^31 - 1) otherwise, which is the value of the truncating
division above.

The CORDIC gain and the shift of the weights cancel in the ratio. The
angle error of a 16-stage CORDIC, below 3e-5 rad per lag, moves delta by
less than 1e-5 subcarrier, far below the bound at every legal N.

Sum widths
~~~~~~~~~~

Both sums are exact for every input the ports accept, so the model can
keep them as unbounded integers. The widths follow from three bounds:

* Every pair component lies in [-2^11, 2^11), so \|R L*\| <= 2^23 and
  \|z_j\| <= A 2^23 for A build antennas. With the CORDIC gain below 2,
  g_j < A 2^24 and w_j < A 2^16, which is 2^18 in the large build and
  2^17 in the small.
* \|f_j\| <= 2^23 for any phase, including one that wraps.
* The distances 2j+1 of one block add up to N^2/4 <= 2^(2L-2), where
  N_max = 2^L is the build's largest size.

Hence \|num\| < 2^(S-1) with S = b_w + 24 + 2L - 2, where b_w is the weight
width above. S is 62 in the large build and 57 in the small. den is below
2^(b_w + 3L - 2) and fits the same width. At full-scale input and
N = 2048 a ramp near the tracking limit gives \|num\| near 2^59, and a
phase of half a turn at every lag gives the largest value, just below
2^61.

Result
------

=============  =====================================================================
field          value
=============  =====================================================================
``residual``   r, the residual offset delta / N in units of 2^-32 turn per sample
``freq``       (m 2^(31-n) + r) mod 2^32 as a signed word, round((m/2 + delta) 2^32 / N)
``in_range``   den != 0 and \|r\| <= 2^(31-n), which is \|delta\| <= 0.5
=============  =====================================================================

An estimate with ``in_range`` low is a missing lock for hm_ctrl.

Limits of the range check
~~~~~~~~~~~~~~~~~~~~~~~~~

``in_range`` bounds the estimate, not the true residual. When \|delta\|
exceeds 0.5, the phases of the outer lags wrap by a turn and pull the fitted
slope back toward zero, so the estimate lands inside the range and reads as
locked. At N = 256 and 40 dB SNR the estimate is 0.27 for delta = 0.55,
0.07 for 0.6 and -0.14 for 1.0, each with ``in_range`` high.

This happens when hm_acq picks a grid point more than one step (0.5
subcarrier) from the true offset, and for part of the cases one step off.
The missing lock is then not detected. The burst runs with a frequency word
that misses the offset by most of delta, and you will
see it only as a low SNR code and wrong LLRs in its records. A check that
catches this case needs more than the fitted slope, for example the
acquisition metric at the neighbouring grid points, and is not built.

Timing
------

``fine_valid_o`` follows the clock of the pair with ``last`` by 65 clocks
in both builds. The product takes 5 clocks and the CORDIC 34. The
weighting, the accumulation, the saturation test, the 16 division steps and
the result take the other 26. With the N/2 lags of the stream the estimate leaves
N/2 + 64 clocks after the first pair.

``acq_valid_i`` with locked set starts a burst. Pairs before it, or after
``abort_i`` until the next result, are ignored. ``abort_i`` and a new locked
result both drop whatever is in flight, the division included, so no
estimate of an abandoned burst leaves.

Reset
-----

``rst_ni`` clears the burst state and the divider. No estimate leaves
during reset or for a burst whose result arrived before it.
