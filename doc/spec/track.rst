Pilot tracker
=============

hm_track works on the combined pilot pairs that hm_eq hands it after every
data frame. For every frame it returns a correction with the common phase
phasor, the sampling-offset phase slope and an SNR estimate. Across frames
it closes the residual-offset loop to hm_nco and orders window shifts from
the frame scheduler when the sampling clock drifts. Results leave in the
order in which the frames' pilots arrived, one per data frame, live or
replay.

Ports
-----

The type parameters are ``pilot_t`` (``hm_pilot_t``), ``desc_t``
(``hm_desc_t``), ``corr_t`` (``hm_track_corr_t``), ``upd_t``
(``hm_nco_update_t``) and ``shift_t`` (``hm_window_shift_t``).

========================  =====================  ===  ========================================================
port                      width                  dir  meaning
========================  =====================  ===  ========================================================
``clk_i``                 1                      in   clock
``rst_ni``                1                      in   asynchronous reset, active low
``cfg_slots_i``           ``hm_cfg_slots_t``     in   committed configuration slots
``pilot_valid_i``         1                      in   pilot beat valid
``pilot_i``               ``pilot_t``            in   combined pilot pair
``pilot_desc_valid_i``    1                      in   descriptor valid, beside the first pilot beat
``pilot_desc_i``          ``desc_t``             in   descriptor of the data frame
``corr_valid_o``          1                      out  correction valid, one clock per data frame
``corr_o``                ``corr_t``             out  correction
``upd_valid_o``           1                      out  frequency update valid, to hm_nco
``upd_o``                 ``upd_t``              out  frequency update
``shift_valid_o``         1                      out  window shift order valid, to the frame scheduler
``shift_o``               ``shift_t``            out  window shift order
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

The rules below also use these fields of the frame's descriptor and of its
configuration slot c = ``cfg_slots_i[desc.slot]``, which must not change
while the frame is in the unit:

=============  ==============================================================
name           value
=============  ==============================================================
P              number of beats of the frame (1 to 16)
F_d            ``desc.freq``, the word hm_nco derotated the frame with
T_d            ``desc.first_time``
n, N           ``c.fft_log2`` and N = 2^n
L              N + ``c.cp_len``, the symbol period in samples
M              ``c.track_period`` (2 to 8)
k_i            ``c.pilot_bin[pair]`` as an 11-bit two's complement number
x_i            2 k_i + 1, the centre of pair i in half subcarriers
=============  ==============================================================

Predicted ramp
--------------

hm_eq removes from the data of symbol d the ramp given by the ``slope`` of
its correction, pivoted at DC. Before a pair enters the pilot vector, the
slope fit or the offset loop, hm_track turns it back by the ramp that it
predicts for the symbol, so every estimator sees only what the prediction
leaves. The common phase is then the phase at DC for every pilot map, and
pairs near the band edges stay close to it however far the window drifts
against the symbol. The pilot map therefore need not be symmetric about DC.

The predicted slope π_d, in 2^-18 turn per subcarrier, is formed from the
state that the context's previous frame left (Slope tracking) and from the
shift that the frame carries. If the frame loads its context, π_d = 0.
Otherwise

.. math::

   S' = S + wrap_{24}(T_d - T_{prev} - L), \quad
   p' = wrap_{32}(s + (g >>> 8))

   \sigma_p = (p' + 128) >>> 8, \quad \pi_d = sat_{16}(\sigma_p + S' Q)

with s, g and S as the previous frame of the context left them, and σ_p
computed without wrapping. S' is the shift count that the frame itself
will reach, not wrapped to the width of S (a difference that legal drifts
never reach). σ_p is σ_s of step 6 under Slope tracking as it would be with
the gate open and without the frame's own measurement. While the gate is
open, π_d therefore differs from the frame's ``slope`` only by the filter's
correction of that frame. The prediction ignores the gate, so the pairs
follow the drift also while the gate holds the applied slope at 0. G is
then the common phase at DC in every frame after the first of a context,
and the slope that the gate holds back leaves the data an error that is
symmetric about DC.

The frame that loads its context has no prediction, so its G is the
common phase at the centre of the pilot map. That frame applies its own
measured slope (Slope tracking), which leaves every subcarrier the same
phase error, the drift since the channel estimate times the centre of the
map. For a map centred off DC this is less than the ramp that a band edge
would keep without the slope.

For pair i, with the product P_i = π_d x_i in 2^-19 turn (exact, 27 bits),

.. math::

   m_i = ((P_i + 2^7) >> 8) \bmod 2048, \quad
   \theta_i = ((P_i + 2^2) >> 3) \bmod 2^{16}

where >> is an arithmetic shift (floor). m_i is the pair's ramp in
2^-11 turn and θ_i the same ramp in 2^-16 turn. The pair's difference is
rotated by the twiddle W(m_i) = (W_re, W_im) of the FFT section (Twiddle
table), the rounded value of 16384 exp(-j 2π m_i / 2048):

.. math::

   r_{i,re} = (\Delta_{i,re} W_{re} - \Delta_{i,im} W_{im} + 2^{13}) >> 14

   r_{i,im} = (\Delta_{i,re} W_{im} + \Delta_{i,im} W_{re} + 2^{13}) >> 14

each saturated to 18 bits, which never takes effect, because \|r_i\|
exceeds \|Δ_i\| < 92,682 by at most 5 LSB. Δ_i is defined below. The index m_i
resolves the ramp to 2^-12 turn, which moves the common phase by at most
1.6 x 10^-3 rad. The slope fit uses the exact θ_i instead, so this
rounding never reaches the slope.

Common phase error
------------------

Each beat gives the difference and the sum of its pair (17 bits, exact):

.. math::

   \Delta_i = Z_{l,i} - Z_{u,i}, \quad \Sigma_i = Z_{l,i} + Z_{u,i}

The pilot vector is G = p(d) Σ_i r_i (22 bits), with the rotated
differences r_i of Predicted ramp. It points along the common phase error φ
at DC, up to the prediction's error times the centre of the pilot map.
G is shifted right (floor) by the least s >= 0 that brings both parts
into [-2^17, 2^17), and ``hm_cordic`` in vectoring mode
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

Pilot-pair estimate
-------------------

A pair of opposite polarity is balanced only without a carrier offset.
The estimator of the opposite-polarity subcarrier-pair offset paper
(section 2), F = Re[(Z_l + Z_u) / (Z_l - Z_u)], is close to -ε for a
residual offset ε in subcarriers. It is limited to \|F\| <= 1 as the
paper proposes in section 3, because a small difference Z_l - Z_u is far
more often noise than a large offset. The value does not depend on a common gain or phase of
the pair, nor on the phase slope.

For every beat, with Δ_i and Σ_i as above,

.. math::

   n_i = \Sigma_{i,re} \Delta_{i,re} + \Sigma_{i,im} \Delta_{i,im}, \quad
   e_i = \Delta_{i,re}^2 + \Delta_{i,im}^2

are exact (e_i < 2^33). The limited estimate f_i in Q1.14 is:

#. f_i = 0 when e_i = 0.
#. f_i = 16384 sign(n_i) when \|n_i\| >= e_i.
#. Otherwise, with z = 33 - bitlength(e_i), the divisor
   D = floor(e_i 2^z / 2^17) has its top bit at 15, m = floor(n_i 2^z / 2^17)
   (arithmetic, \|m\| < 2^16), q is ``hm_recip`` of D with ``Width`` 16,
   and f_i = clamp(floor(m q / 2^18), -16384, 16384).

The frame's sum is Φ_d = Σ_i f_i.

Phase slope
-----------

A sampling offset moves the symbol against the FFT window. A symbol that
starts τ samples later than the window rotates subcarrier k by -τ k / N
turn, so the pilot phases lie on a line across k. The channel estimate
removes the window position of the channel-estimation symbols, so the
slope measures the drift since then. The fit below measures only
the residual slope σ_d that the predicted ramp π_d leaves.

For every beat the pair vector g_i = p(d) Δ_i (18 bits), not rotated,
goes through ``hm_cordic`` in vectoring mode (``Width`` 18, 12 stages,
z_i = 0). Its angle, shifted right by 16, gives a_i in units of 2^-16 turn.
With φ16 = φ >> 16 from the common phase error φ (0 for an all-zero G) and
the ramp angle θ_i of Predicted ramp, each pair's residual phase about the
common phase is

.. math::

   \delta_i = wrap_{16}(a_i - \theta_i - \varphi_{16})

a signed 16-bit value, and δ_i = 0 when Δ_i = 0. The least-squares line
through (x_i, δ_i) uses

.. math::

   S_x = \sum x_i, \quad S_{xx} = \sum x_i^2, \quad S_\delta = \sum \delta_i, \quad
   S_{x\delta} = \sum x_i \delta_i

   Den = P S_{xx} - S_x^2, \quad Num = P S_{x\delta} - S_x S_\delta

Because x_i is in half subcarriers and δ_i in 2^-16 turn, the slope in units
of 2^-18 turn per subcarrier is 8 Num / Den. It is computed as follows. If
Den = 0, the measured residual slope σ_d is 0. Otherwise, with z = 32 -
bitlength(Den), D = floor(Den 2^z / 2^16) and q = ``hm_recip`` of D with
``Width`` 16,

.. math::

   \sigma_d = sat_{16}(\lfloor (Num \cdot q + 2^{44-z}) / 2^{45-z} \rfloor)

The fit and the pilot vector are valid while every pair's residual phase
stays within a quarter turn of the common phase, that is while
\|σ - π_d\| \|k_i\| < 2^16 for the true slope σ of the frame. The
filter follows a linear drift without lag, so from the second frame of a
context on the difference is the slope noise of a few frames, and in the
first frames the part of the drift rate that the filter has not yet
learned. The first frame has π_d = 0 and carries the drift since the
channel estimate, about 2u samples for the drift u per symbol of the FFT
section (Supported drift), against the quarter turn that a pair at the
band edge reaches at 0.57 sample. With a single pilot pair no slope is
measured, and the common phase is the phase at that pair.

Contexts
--------

hm_track keeps two contexts, live (``desc.replay`` = 0) and replay
(``desc.replay`` = 1). A data frame loads its context when the context has
not been loaded since reset, when ``desc.burst_id`` differs from the
context's burst or when d = 0. Loading sets

* the burst to ``desc.burst_id`` and the period position j to 0,
* the commanded word W and the period reference R to F_d,
* the landed shift count S and the ordered shift count S_o to 0,
* the slope state s, its growth g, the mean absolute error m, the gate o
  and the frame count h to 0,

and the frame is then processed as every other frame. A frame that does not
load its context first adds the shift it carries to S:

.. math::

   S = S + wrap_{24}(T_d - T_{prev} - L)

where T_prev is T_d of the context's previous frame and wrap_24 takes the
24-bit difference as a signed number (-1, 0 or +1 for a well-formed burst).

The slope tracking runs in both contexts. The offset loop and the window
shifts run only in the live context. Replay frames are derotated with the
final estimate throughout, as block processing in "A Phase Tracking Scheme
Using Iterative Estimation of Residual Frequency Offset in OFDM Systems"
(Takayama and Saba, section 4.2) prescribes, and they come from the replay
store, which holds only the useful samples that the live frames read.
The replay gives every frame the ``first_time`` of its live frame, so S
counts the same shifts in both contexts.

Slope tracking
--------------

The sampling offset makes the slope grow linearly from symbol to symbol.
A single symbol's slope is noisy, so the unit fits a line to the slopes
of the context's frames and hands hm_eq the fitted value. The fit is a
second-order (alpha-beta) filter whose gains follow a least-squares line
fit with growing memory over the first 64 frames and then stay fixed. The
channel-estimation symbols count as the fit's first point, with slope 0.
The filter works on the slope referred to the unshifted window, so the
steps of the window shifts never reach it.

The noise of the channel estimate at the pilot subcarriers is the same in
every frame of a burst, so the measured slopes carry a constant bias that
no filter can average away. With two pilot pairs at 25 dB on four
antennas it is about 4 LSB rms from burst to burst, half the noise of one
frame's slope, and applied as a slope it alone costs about 0.4 dB of EVM
at the band edge. The fitted slope is therefore applied only while it
stands out from what the noise and such a bias can explain, and the slope
is 0 otherwise. The noise σ of one frame's slope is estimated from the
mean absolute error m of the filter's prediction, which approaches
σ (2/π)^(1/2). The fitted value has the variance a_h σ² (a_h as below,
in Q1.16 divided by 2^16), and a bias of σ/2 is allowed for, so the gate o
opens when \|s\| exceeds 2.5 σ (a_h + 1/4)^(1/2). A drift raises the
slope from 0 at the channel-estimation symbols, so the gate opens a few
frames into a drifting burst. Each frame uses the gate that the previous
frame of its context decided, which keeps the test out of the path to the
result.

The gate can first open in the third frame of a context, so the first two
frames apply the fitted slope without it. Their data would otherwise keep
the whole drift since the channel estimate, which at N = 2048 and 20 ppm
already turns the band edges by about 0.05 turn in the second frame. The
fit of these frames rests on one or two measured slopes and carries their
noise, which costs band-edge EVM in these two frames only.

With the shift quantum Q = 2^(18-n), the slope step of a one-sample shift,
and h the number of frames since the load, this frame included, limited
to 64:

#. σ_u = σ_p + σ_d, the measured slope as if no shift had landed, with
   σ_p of Predicted ramp (0 when the frame loaded its context).
#. p = s + (g >>> 8), the prediction, with s in units of 2^-26 and g in
   units of 2^-34 turn per subcarrier (32-bit signed, wrapping).
#. e = sat_27(σ_u 2^8 - p).
#. s = p + ((e a_h) >>> 16) and g = g + ((e b_h) >>> 8), with the gains
   in Q1.16 from a constant table,

   .. math::

      a_h = round\left(\frac{2 (2h + 1) 2^{16}}{(h + 1)(h + 2)}\right), \quad
      b_h = round\left(\frac{6 \cdot 2^{16}}{(h + 1)(h + 2)}\right)

   so a_1 = b_1 = 65536 and a_64 = 3941, b_64 = 92.
#. If h >= 2, m = m + (((min(\|e\|, 2^26 - 1) - m) c_h) >>> 16), with
   c_h = round(2^16 / (h - 1)) from a constant table, so c_2 = 65536 and
   c_64 = 1040.
#. σ_s = (s + 128) >>> 8 if o = 1 or h <= 2, and σ_s = 0 otherwise. σ_s
   is the applied slope in 2^-18 turn per subcarrier.
#. o = 1 if h >= 2 and min(\|s\|, 2^26 - 1) w_h >= m 2^16, and o = 0
   otherwise, with the constant table

   .. math::

      w_h = round\left(\frac{2^{16}}{2.5 \sqrt{\pi / 2}
            \sqrt{\frac{2 (2h + 1)}{(h + 1)(h + 2)} + \frac{1}{4}}}\right)

   so w_1 = 18708 and w_64 = 37558.
#. ``slope`` = sat_16(σ_s + S Q).

The last step gives hm_eq the slope of the window that the frame was
actually read with. In the frame that carries a shift the ``slope`` field
steps by exactly Q, as the data's own ramp does, so the corrected data
shows no step and the filter sees none either.

Window shift
------------

The frame scheduler places every window 4 samples into the prefix. At
20 ppm a burst of 1,023 symbols at N = 2048 and CP = 128 drifts by about
45 samples, far beyond that margin, so the live context orders the
scheduler to move the window by one sample whenever the filtered drift
reaches three quarters of a sample against the window that is already
ordered. After the filter of the frame of symbol d, with v = σ_s + S_o Q:

* If v <= -3 2^(16-n), a shift with ``later`` = 1 is ordered and S_o
  = S_o + 1. The symbols arrive later than the window.
* If v >= 3 2^(16-n), a shift with ``later`` = 0 is ordered and S_o
  = S_o - 1.
* Otherwise no order is sent.

The order carries ``replay`` = 0, the burst and ``symbol`` = d + 3. The
scheduler moves the read position of data frame d + 3 and of every later
frame of the burst by one sample, so T of consecutive frames then differs
by L + 1 or L - 1, and hm_track sees the shift in S of frame d + 3. A
drift of 20 ppm adds 0.044 sample per symbol at N = 2048, so the window
stays within one sample of the symbol start, and an order is sent about
every 23 symbols.

Residual-offset loop
--------------------

The live context estimates the residual carrier offset over estimation
periods of M data symbols, back to back. Period p holds the frames with
j = 0 to M - 1, counted from the context's load, and yields one frequency
update. The estimate follows the iterative scheme of Takayama and Saba
(equation (7)), with one change: every common-phase difference is referred
to the words that its own two frames were derotated with, so an update
that lands inside a period does not disturb the period's estimate.

A frame's common phase is taken at the centre of its window, (N - 1) / 2
samples after T_d. Between the previous frame of the context and the
current one, hm_nco advanced its phase by F_prev per sample up to T_d and
by F_d after it. The residual rotation over one symbol period, referred to
R, is therefore

.. math::

   u = wrap_{32}\left(\varphi - \varphi_{prev}
       + \left\lfloor \frac{w(F_d - F_{prev})(N - 1)}{2} \right\rfloor
       + w(F_{prev} - R) L\right)

with every term modulo 2^32, w(x) the 32-bit difference x taken as a
signed number, φ and φ_prev the common phase errors of the
two frames (0 for an all-zero G), F_prev the previous frame's F_d, and
u taken as a signed 32-bit value in 2^-32 turn. Each frame of the context
is processed as follows:

#. If j = 0, R = F_d, U = 0 and Φ = Φ_d, and the count C of pairs is P.
#. Otherwise U = U + u, Φ = Φ + Φ_d and C = C + P.
#. If j = M - 1, the period ends and an update is formed as below.
#. φ_prev = φ, F_prev = F_d, T_prev = T_d, and j = j + 1, or 0 after
   j = M - 1.

At the end of a period U holds M - 1 differences. The phase-difference
estimate of the offset per sample, relative to R, is U / ((M - 1) L). Let
Dm = (M - 1) L, zm = 16 - bitlength(Dm) and qm = ``hm_recip`` of Dm 2^zm
with ``Width`` 16. Then

.. math::

   \nu_\theta = \lfloor U q_m / 2^{32 - z_m} \rfloor

A difference of phases cannot tell offsets apart that differ by one turn
per symbol, 2^32 / L in word units. The pilot-pair estimate, averaged over
the period's C pairs, has no such ambiguity. With zp = 16 - bitlength(C)
and qp = ``hm_recip`` of C 2^zp with ``Width`` 16, it is

.. math::

   \nu_F = \lfloor -\Phi q_p / 2^{14 + n - z_p} \rfloor

which is -Φ / C in units of 2^-32 turn per sample. The pair estimate
chooses the branch and the phase difference sets the value:

.. math::

   B = (M - 1) q_m 2^{z_m}, \quad
   k = clamp(\lfloor ((\nu_F - \nu_\theta) L + 2^{31}) / 2^{32} \rfloor, -2, 2)

   \hat\nu = wrap_{32}(R + \nu_\theta + k B)

With the loop gain of 1/2, the update is

.. math::

   \Delta = wrap_{32}(\hat\nu - W) >>> 1, \quad W = W + \Delta

sent with ``replay`` = 0, the burst, ``symbol`` = d + 3 and ``delta`` = Δ.
Every period sends exactly one update, also when Δ = 0 and also when
symbol d + 3 is past the end of the burst, with one exception: an order of
either kind whose symbol d + 3 does not fit the 10-bit index (d >= 1021)
is not sent, because no burst has such a symbol. Because ν̂ is an estimate of the
whole offset and not of the remaining error, the delay of three symbols
before an update lands neither biases the loop nor makes it unstable.

Landing of updates and shifts
-----------------------------

Both orders carry the data-symbol index from which they apply. The update
and the shift order formed from the frame of symbol d carry symbol d + 3
(``HmSymbolCredits``) and leave in the same clock as the correction of
symbol d. hm_nco applies the update at the start of the context's data frame
of the same burst whose ``desc.symbol`` equals ``upd.symbol``, with the
phase kept continuous as the Derotator section states. The scheduler moves
the read position from data frame d + 3 on. An order whose frame never
comes, past the last symbol or after the burst is cut, is dropped when the
context reloads. The symbol-buffer credits guarantee that data frame d + 3
has not been requested when its order leaves: frames are requested in
order, the frames of one context hold at most three credits (FFT section,
Credits), and the credit that frame d + 3 needs is freed only after the
readout of symbol d, which waits for this correction.

Final estimate for block mode
-----------------------------

In block mode the live pass runs the loop exactly as in successive mode.
Its final estimate, with which the replay derotates, is the live context's
word in hm_nco after the last update that landed in the burst, which is
``desc.freq`` of the burst's last live frame. The updates whose symbol lies
past the burst's end are not part of it, so the last one or two periods of
a burst only refine the internal word W.

Output and latency
------------------

``corr_valid_o`` is high for one clock, exactly 75 clocks after the clock
of a frame's last pilot beat. The predicted ramp adds 9 clocks before the
pilot vector. The slope, the offset loop and the drift tracker start from
the common phase angle as soon as the vectoring pass ends, while the
rotation pass forms the phasor beside them, so the last result of a frame
(the tracked slope) is ready 72 clocks after its last beat, and the
context's state is complete a few clocks later. ``corr_o`` carries
``replay``, ``burst_id`` and ``symbol`` from the descriptor, the phasor,
``slope`` and the SNR code.
``upd_valid_o`` and ``shift_valid_o`` are high only in such a clock, for the
frame whose correction leaves. The first beat of a frame must come at
least 96 clocks after the last beat of the frame before, because the
prediction reads the state of the previous frame at the first beat. hm_eq
starts the pilots of two data frames at least 128 clocks apart (a frame
has N n_act >= 128 bins) and sends at most 16 beats, so at least 113
clocks lie between them.

Reset
-----

``rst_ni`` drops every beat and result in flight and marks both contexts
unloaded. ``corr_valid_o``, ``upd_valid_o`` and ``shift_valid_o`` are low
during reset and until a frame's last beat has been received after it. The
first frame of a context after reset loads it, whatever its symbol.

Formats
-------

=================  ========  ==========================================================
value              bits      unit
=================  ========  ==========================================================
φ, u               32        2^-32 turn, wrapping
a_i, θ_i, δ_i      16        2^-16 turn, wrapping
m_i                11        2^-11 turn, wrapping
P_i                27        2^-19 turn
r_i                18        Q3.12 like Δ_i, saturated
G                  22        Q3.12
f_i                16        2^-14 (Q1.14), limited to ±16384
Φ, Φ_d             24, 20    2^-14
π_d, σ_d, slope    16        2^-18 turn per subcarrier, saturated
σ_p                25        2^-18 turn per subcarrier
s                  32        2^-26 turn per subcarrier, wrapping
g                  32        2^-34 turn per subcarrier per frame, wrapping
e                  27        2^-26 turn per subcarrier, saturated
m                  26        2^-26 turn per subcarrier, unsigned
o                  1         gate of the applied slope
U                  36        2^-32 turn
ν_θ, ν_F, B        34        2^-32 turn per sample
F_d, R, W, Δ, ν̂    32        2^-32 turn per sample, wrapping (the frequency word)
S, S_o             8         samples, wrapping
=================  ========  ==========================================================

Error bounds
------------

These bounds compare the fixed-point results with a float64 evaluation of
the same formulas on the same integer pilots. They are checked by the unit
tests.

==================  =======================================================
result              bound
==================  =======================================================
f_i                 within 2^-12 of the float ratio limited to [-1, 1]
σ_d                 within 1 + 8 E Σ\|x_i - x̄\| / Σ(x_i - x̄)^2 LSB of 8 Num / Den on the exact residual angles, where E = 7.2 is the CORDIC angle error of one pair and the two truncations, in 2^-16 turn
ν_θ                 within 2^-14 \|U\| / Dm + 1 of U / Dm
ν_F                 within 2^-14 \|Φ\| 2^(18-n) / C + 1 of the float value
==================  =======================================================

The update adds the truncation of the gain (half an LSB of the word) and
k B, whose error is within (M - 1) 2^zm LSB.
