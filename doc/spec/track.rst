Pilot tracker
=============

hm_track measures, for every data symbol, the common phase error from the
combined pilot pairs that hm_eq hands it, and returns the phasor that
removes it together with an SNR estimate for the record header. The
results leave in symbol order, one per data frame, live or replay.

The residual-offset loop to hm_nco, the pilot-pair offset estimate and the
pilot phase slope are not built yet. Their ports are in place,
``upd_valid_o`` is held low and the ``slope`` field of every correction is
0. The rules they will follow are given at the end of this section.

Ports
-----

========================  =====================  ===  ========================================================
port                      width                  dir  meaning
========================  =====================  ===  ========================================================
``cfg_slots_i``           ``hm_cfg_slots_t``     in   committed configuration slots (for the offset loop)
``pilot_valid_i``         1                      in   pilot beat valid
``pilot_i``               ``pilot_t``            in   combined pilot pair (``hm_pilot_t``)
``pilot_desc_valid_i``    1                      in   descriptor valid, beside the first pilot beat
``pilot_desc_i``          ``desc_t``             in   descriptor of the data frame (``hm_desc_t``)
``corr_valid_o``          1                      out  correction valid, one clock per data symbol
``corr_o``                ``corr_t``             out  correction (``hm_track_corr_t``)
``upd_valid_o``           1                      out  frequency update valid, held low
``upd_o``                 ``upd_t``              out  frequency update (``hm_nco_update_t``), held at 0
========================  =====================  ===  ========================================================

Input
-----

After every data frame hm_eq sends one beat per pilot pair, each with the
values Z_l of its lower subcarrier (k_i) and Z_u of its upper subcarrier
(k_i + 1), and ``first`` and ``last`` on the first and last beat. Beats may
come on any clocks. Z_l and Z_u are the 16-bit integers x of those bins in
Q3.12, exactly as the Equalizer section defines them under Pilots, and
every rule below works on these integers.

Note that the results depend on the scale of the Z values, so you must
feed exactly these integers to reproduce them. The shift of G before the
CORDIC and the six-bit mantissa of L(x) both truncate, so a common gain on
the pilots, or x rounded one LSB differently, can change the SNR code by
one and the phasor in its last bits.

``desc.symbol`` is the data-symbol index d (0 for the first data symbol).
Pair i carries +p(d) on k_i and -p(d) on k_i + 1, where p(d) = 1 - 2 q(d)
and q(d) is output number d of the air interface's sequence generator.
The generator has period 127, so q(d) = q(d mod 127).

Common phase error
------------------

Each beat gives the difference and the sum of its pair (17 bits, exact):

.. math::

   \Delta_i = Z_{l,i} - Z_{u,i}, \quad \Sigma_i = Z_{l,i} + Z_{u,i}

The pilot vector is G = p(d) Σ_i Δ_i (21 bits), which points along the
common phase error φ. G is shifted right (floor) by the least s >= 0 that
brings both parts into [-2^17, 2^17), and ``hm_cordic`` in vectoring mode
(18-bit input, 12 stages) returns φ in units of 2^-32 turn. A second
``hm_cordic`` in rotation mode (16-bit input, 12 stages) rotates (9949, 0)
by -φ (two's complement negation modulo 2^32). 9949 is round(2^14 / G12),
with G12 = 1.646760 the gain of 12 stages. Its outputs, saturated to 16
bits, are ``cpe_cos`` and ``cpe_sin`` in Q2.14, so that
(``cpe_cos`` + j ``cpe_sin``) / 2^14 approximates e^{-jφ}. hm_eq multiplies
the symbol's data by this phasor.

With 12 stages the angle is within atan(2^-11) plus the quantization of
the shifted vector, about 5 x 10^-4 rad for \|G\| above 2^16, and the
phasor is within 2^-12 of unit magnitude.

An all-zero G carries no phase. It gives φ = 0 and exactly
``cpe_cos`` = 16384, ``cpe_sin`` = 0, so hm_eq leaves the symbol
unrotated. Both CORDICs are bypassed for it, because the vectoring CORDIC
returns the sum of its table angles (about 1.74 rad) for (0, 0), and even
a rotation of (9949, 0) by 0 would give (16384, -5). The SNR code follows
its own rule and need not be 0, since pairs can cancel in G while P_Δ
stays positive.

SNR estimate
------------

Adjacent subcarriers see nearly the same channel, so Δ_i carries twice the
pilot and Σ_i only noise. With

.. math::

   P_\Delta = \sum_i \Delta_{i,re}^2 + \Delta_{i,im}^2, \quad
   P_\Sigma = \sum_i \Sigma_{i,re}^2 + \Sigma_{i,im}^2

the expectations are 4A² + 2σ² and 2σ² per pair, for a pilot of amplitude A
and noise variance σ² per subcarrier. The SNR of one combined subcarrier is
therefore estimated as (P_Δ - P_Σ) / (2 P_Σ). The numerator U = P_Δ - P_Σ
and the denominator W = 2 P_Σ are exact integers.

For an integer x > 0 let e = floor(log2 x), the position of its leading
one, and j = floor(x 2^(6-e)) - 64, the six bits below the leading one
(padded with zeros when e < 6). Then

.. math::

   L(x) = 64 e + T(j), \quad T(j) = \lfloor 64 \log_2(1 + (j + 0.5) / 64) + 0.5 \rfloor

which is log2 x in units of 1/64, with L(x) / 64 within 0.019 of log2 x.
T is a constant table of 64 entries, from T(0) = 1 to T(63) = 64.
The SNR code, in units of 0.25 dB, is

.. math::

   snr = clamp(\lfloor (771 (L(U) - L(W)) + 2048) / 4096 \rfloor, 0, 255)

because 10 log10(2) x 4 / 64 is close to 771 / 4096. The code is thus
rounded half up. If U <= 0 the code is 0, and if W = 0 and U > 0 it is
255.

Inside its range of 0 to 63.75 dB the code, times 0.25 dB, is within
0.26 dB of 10 log10(U / W). Half a code step (0.125 dB) comes from the
final rounding, up to 0.105 dB from the two table lookups, and up to
0.03 dB at the top of the range from the scale 771 / 4096.

The residual carrier offset leaks each pilot into its neighbour and appears
in Σ_i, so the estimate includes it as an impairment. At 2% residual
offset this caps the estimate near 24 dB. With one pilot pair the estimate
rests on two real degrees of freedom and scatters widely from symbol to
symbol.

Output and latency
------------------

``corr_valid_o`` is high for one clock, exactly 57 clocks after the clock
of a frame's last pilot beat. ``corr_o`` carries ``replay``, ``burst_id``
and ``symbol`` from the descriptor, the phasor, ``slope`` = 0 and the SNR
code. The last beats of two frames must be at least 64 clocks apart, which
every data frame of N n_act >= 128 beats satisfies.

Reset
-----

``rst_ni`` drops every beat and result in flight. ``corr_valid_o`` is low
during reset and until a frame's last beat has been received after it.

Residual-offset loop
--------------------

This part is not built. The live-pass correction above already removes the
residual rotation accumulated up to every symbol, so successive-mode data
is correct with the loop open. Only the inter-carrier interference of the
residual offset remains, which the loop is meant to remove.

The loop will keep one context for live frames and one for replay frames,
each tied to a burst. Its estimation periods run back to back, M data
symbols each (M = ``track_period`` of the burst's slot, 2 to 8). For each
pair of consecutive symbols m and m + 1 of a period, the measured phase
difference φ(m+1) - φ(m), wrapped to half a turn, is referred to the
frequency word of the two frames (``desc.freq``). Adding the phase that
the word of frame m + 1 removed over one symbol period (N + CP samples)
turns every difference into an estimate of the full offset, independent of
any update that landed inside the period. The period's residual offset
follows the iterative average of "A Phase Tracking Scheme Using Iterative
Estimation of Residual Frequency Offset in OFDM Systems" (Takayama and
Saba), equation (7), over its M - 1 differences, and the update is the
estimate minus the word in use.

A phase difference cannot tell offsets apart that differ by N / (N + CP)
subcarriers. The pilot-pair estimate
F = Re[(Z_k + Z_k+1) / (Z_k - Z_k+1)], limited to \|F\| <= 1 and averaged
over the pairs and the period, gives the offset without that ambiguity
but with more noise. It selects the branch of the phase-difference
estimate, which then sets the value.

The update is sent on ``upd_valid_o`` as a delta of the 32-bit frequency
word and reaches hm_nco at the start of the next frame of that context,
which at full load is the second or third data symbol after the period's
last one.
