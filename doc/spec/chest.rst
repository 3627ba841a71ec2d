Channel estimator
=================

hm_chest turns the two channel-estimation symbols of a burst into a
least-squares channel estimate per antenna and occupied subcarrier, smooths
it in frequency and measures the noise variance of every antenna. It holds
two banks, so that one burst can be equalized from one bank while the next
burst, or the replay of a burst, is estimated into the other.

A bank goes through these steps for every burst:

#. CES1 streams in and its least-squares values are written to the bank.
#. CES2 streams in. Its values are written beside the CES1 values, and the
   correlation of CES2 with CES1 is summed over the occupied bins and the
   active antennas.
#. Two CORDICs turn the correlation into the unit phasor of the common
   rotation between CES1 and CES2.
#. One pass in subcarrier order derotates CES2, averages it with CES1,
   accumulates the noise energy and the coherence sums, and smooths with
   the phase ramp of the window advance removed. It writes the final
   estimate over the CES1 values.
#. The coherence check of a live burst is decided, the noise variances are
   scaled and the bank is reported ready.

hm_eq reads the bank by bin until it releases it.

Ports
-----

``A`` is ``Build.num_antennas``. Bank vectors are indexed by bank (0 or 1).

========================  =====================  ===  ========================================================
port                      width                  dir  meaning
========================  =====================  ===  ========================================================
``cfg_slots_i``           ``hm_cfg_slots_t``     in   committed configuration slots
``bin_valid_i``           1                      in   bin beat valid
``bin_i``                 ``bin_t``              in   bin beat (``hm_bin_t``), bit-reversed bin order
``desc_valid_i``          1                      in   descriptor valid, beside the first beat of a frame
``desc_i``                ``desc_t``             in   frame descriptor (``hm_desc_t``)
``cut_valid_i``           1                      in   burst cut valid
``cut_i``                 ``cut_t``              in   burst cut (``hm_cut_t``)
``bank_release_i``        2                      in   pulse per bank, frees the bank
``bank_free_o``           1                      out  at least one bank is free
``bank_valid_o``          2                      out  bank belongs to a burst
``bank_ready_o``          2                      out  bank estimate and noise variances complete
``bank_burst_o``          2 x 8                  out  burst id of the bank
``bank_replay_o``         2                      out  bank belongs to a replay pass
``bank_exp_o``            2 x A x 4              out  common exponent e_c of each antenna
``noise_var_o``           2 x A x 16             out  noise variance code of each antenna
``ch_rd_valid_i``         1                      in   channel read request
``ch_rd_bank_i``          1                      in   bank to read
``ch_rd_bin_i``           11                     in   natural bin index, 0 to N-1
``ch_rd_data_o``          A x (16 + 16)          out  channel estimate of every antenna, ``re`` above ``im``
``check_fail_o``          1                      out  pulse, the coherence check of a live burst failed
``check_burst_o``         8                      out  burst id of that burst, valid with ``check_fail_o``
``error_o``               1                      out  pulse, a CES frame found no bank against the scheduler rules
========================  =====================  ===  ========================================================

Number formats
--------------

A bin beat carries an 18-bit signed value v, and the frame descriptor
carries one exponent e per antenna. The bin then stands for the value
v 2^e on the scale that the FFT specification defines. Only ratios of bins
matter here, so that scale is left open.

Every rounding below is "round half up", floor((x + 2^(m-1)) / 2^m) for a
shift of m, and every saturation clamps to [-2^(w-1), 2^(w-1) - 1] for w
bits.

Least-squares values
--------------------

Let X(k) = ±1 be the known CES value of subcarrier k, as the air interface
defines it. For every occupied bin (1 <= \|k\| <= H) of a CES frame, the
stored value of antenna a is

.. math::

   s = sat_{16}(\lfloor (X(k)\, v + 2) / 4 \rfloor)

applied to ``re`` and ``im`` alike. Bins outside the occupied band are
ignored. The CES1 values s1 are stored with the CES1 exponent e1 and the
CES2 values s2 with the CES2 exponent e2.

Both symbols are brought to the common exponent e_c = max(e1, e2) of their
antenna,

.. math::

   a_1 = rsh(s_1, e_c - e_1), \quad a_2 = rsh(s_2, e_c - e_2)

where rsh(x, 0) = x and rsh(x, m) = floor((x + 2^(m-1)) / 2^m). Every later
value of the antenna is in units of 2^(e_c + 2) on the bin scale, which is
the unit of the estimate that hm_eq reads. ``bank_exp_o`` reports e_c.

Common rotation
---------------

The active antennas of a bank are those in the ``ant_use`` masks of both
CES1 and CES2, and n_act is their number. A CES frame carries a beat for
every antenna in its ``ant_frame`` mask, so the beats of an antenna that was
dropped after CES1 still arrive with CES2 and are stored, but they are left
out of the correlation, the noise estimate and the smoothing pass (unit
test ``drop_between_symbols``). The correlation is summed while CES2
streams in:

.. math::

   C = \sum_{a} \sum_{1 \le |k| \le H} a_2(k, a)\, a_1^*(k, a)

It is kept exactly (46 bits signed per part). C is shifted right (floor)
by the least s >= 0 that brings both parts into [-2^17, 2^17), and
a CORDIC in vectoring mode (18-bit input, 16 stages) returns its angle
θ in units of 2^-32 turn. A CORDIC in rotation mode (16-bit input, 16
stages) then rotates the vector (9949, 0) by θ. 9949 is
round(2^14 / G), with G = 1.646760 the gain of 16 stages. The two outputs,
saturated to 16 bits, are the phasor r = (r_c, r_s), with 1.0 at 2^14.

Only one phasor is needed per burst, so both CORDIC passes run on a single
micro-rotation stage that is used 32 times. Each micro-rotation takes two
clocks and the arithmetic is that of ``hm_cordic``, so the results and the
timing are those of two pipelined CORDICs. The pass over both takes 71
clocks, and the next CES2 frame ends at least 128 clocks later.

Derotation, average and noise
-----------------------------

For every occupied bin of every antenna, CES2 is derotated by r through
``hm_cmult`` (conjugate, shift 14, 17-bit output):

.. math::

   w_{re} = sat_{17}(\lfloor (a_{2,re} r_c + a_{2,im} r_s + 2^{13}) / 2^{14} \rfloor), \quad
   w_{im} = sat_{17}(\lfloor (a_{2,im} r_c - a_{2,re} r_s + 2^{13}) / 2^{14} \rfloor)

Then u = a1 + w and d = a1 - w, both exact. u is twice the unsmoothed
estimate. The noise energy of antenna a is

.. math::

   D_a = \sum_{1 \le |k| \le H} d_{re}^2 + d_{im}^2

With K = 2H occupied bins, each difference d has twice the noise variance
σ_a² of one CES observation. The rotation is one real parameter fitted
jointly to all K n_act complex differences, which removes one of their
2 K n_act real degrees of freedom. For equal noise on every antenna the
expectation is therefore

.. math::

   E[D_a] = 2 K \sigma_a^2 (1 - 1 / (2 K n_{act}))

and the estimate is σ_a² = D_a n_act / (2 K n_act - 1). A residual carrier
offset of ε subcarriers rotates CES2 by 2π ε (N + CP) / N against CES1
(0.157 rad at ε = 0.02 and CP = N/4). Because the derotation removes it,
it does not enter D_a.

The divisor is formed once per burst with ``hm_divider`` when CES2
arrives,

.. math::

   q = \lfloor n_{act}\, 2^{28} / (4 H n_{act} - 1) \rfloor

and the variance is V_a = floor(D_a q / 2^28), an integer in units of the
estimate's LSB squared.

Coherence check
---------------

The check tells whether the fine estimate of hm_fine has folded past half
a subcarrier. A burst that is derotated f subcarriers off puts the content
of subcarrier k - f into bin k, so its least-squares value becomes
H(k - f) X(k - f) X(k). The product X(k - f) X(k) of two values of the CES
sequence is itself a shifted output of the same generator, so the folded
estimate is the channel multiplied by a pseudo-random sign sequence and the
correlation of adjacent bins nearly cancels. A true channel keeps its
adjacent bins strongly correlated.

Let u(k) be the sum of CES1 and derotated CES2 of the pass (twice the
unsmoothed estimate, 18 bits per part, as defined above). A pair is two occupied
subcarriers k and k + 1, so that k runs over -H to -2 and over 1 to H - 1
(2H - 2 pairs per antenna, none across DC). Over the pairs of every active
antenna the pass forms

.. math::

   C = \sum_a \sum_{pairs} u(k, a)\, u^*(k + 1, a), \quad
   E = \sum_a \sum_{pairs} |u(k, a)|^2

exactly, as signed integers of 2 \cdot 18 + L_max + log2(A) + 1 bits
(50 in the large build and 47 in the small build), with L_max the build's
largest FFT size in bits. Every antenna counts in its own unit
2^(e_c + 2), so the antennas are weighted by their exponents. The check
fails when

.. math::

   4 \max(|C_{re}|, |C_{im}|) + 2 \min(|C_{re}|, |C_{im}|) < E

and passes otherwise, in integers and without rounding. The left side is
4 times max + min/2, which lies between \|C\| and 1.118 \|C\|. A
ratio \|C\| / E below 0.2236 therefore always fails, a ratio of 0.25 or
more never fails, and between the two the outcome depends on the angle
of C. E = 0 passes.

For a channel with taps g_l at delays τ_l, the mean of
H(k) H^*(k + 1) over the bins is the sum of \|g_l\|² e^{j 2π τ_l / N}.
Every delay lies within the prefix, at most N/4, so these terms lie within
a quarter turn of one another, and \|C\| / E is at least cos(π/4) = 0.707
apart from the spread of a finite band. Two equal taps N/4 apart reach
that bound. A timing offset within the prefix turns C without changing its
magnitude. Noise adds to E but not to C, which lowers the ratio by
1 / (1 + 1 / (2 SNR)), 0.95 at 10 dB, because u averages two symbols. The
residual offset is removed with the common rotation and does not enter.

The NumPy reference of this rule was run on bursts in the four-tap channel
of the tracking target (Rayleigh taps drawn per antenna, a residual offset
of ±0.02 plus a fine-estimate error of 0.013 subcarrier rms, N = 128,
H = 55, 200 bursts per row). The worst bound is the smallest
(max + min/2) / E of the good bursts and the largest of the folded ones,
to be compared with 1/4.

==================  ===  ======  ===============  ===========  ========
case                A    SNR     C/E range        worst bound  failed
==================  ===  ======  ===============  ===========  ========
good, CP = N/16     4    10 dB   0.857 to 0.966   0.891        0
good, CP = N/16     4    30 dB   0.970 to 0.994   0.981        0
good, CP = N/16     2    10 dB   0.808 to 0.978   0.874        0
good, CP = N/8      2    10 dB   0.815 to 0.973   0.864        0
fold +1, CP = N/16  4    10 dB   0.001 to 0.097   0.103        200
fold -1, CP = N/16  4    10 dB   0.001 to 0.111   0.114        200
fold +1, CP = N/16  2    10 dB   0.002 to 0.153   0.169        200
fold -1, CP = N/16  2    10 dB   0.002 to 0.156   0.162        200
fold +1, CP = N/8   2    10 dB   0.002 to 0.165   0.170        200
good, CP = N/4      2    10 dB   0.736 to 0.981   0.814        0
fold -1, CP = N/4   2    10 dB   0.001 to 0.136   0.151        200
==================  ===  ======  ===============  ===========  ========

Good bursts therefore keep a factor of more than 3 above the limit, and
folded bursts at four antennas a factor of more than 2 below it. The margin
of a fold shrinks as fewer independent bins take part, which leaves these
blind spots:

* Few antennas and a narrow band. The fading of the four-tap channel can
  put most of the energy in a few bins. With H = 55, 1,500 folded bursts
  at one antenna all failed (largest bound 0.216), and so did 1,500 at two
  antennas (0.198). With H = 20, 257 of 1,500 folded bursts (17%) passed
  at one antenna and 130 of 1,500 (8.7%) at two.
* In a flat channel the ratio of a fold is fixed by the sequence and H. A
  one-subcarrier fold stays at or below 0.146 for every H from 20 upwards,
  but reaches 0.5 at H = 4.
* A fold of two or more subcarriers also scrambles the estimate and is
  caught in the four-tap channel (largest bound 0.13 in 30 bursts at four
  antennas, H = 55), but in a flat channel a two-subcarrier fold at
  H = 27 gives 0.245, within 2% of the limit.
* A channel with strong taps more than N/4 apart, beyond the prefix, can
  fail a good burst. Two equal taps N/2 apart give a ratio of zero.

Only banks of the live context are checked. A replay pass uses the final
estimate of hm_track and reports nothing, and a burst that fails the check
is cut before its replay. The sums are complete when the pass has drained,
and ``check_fail_o`` pulses for one clock with ``check_burst_o`` three
clocks later, which is A + 2 clocks before ``bank_ready_o`` rises (N + 101
clocks after the last bin of CES2 when no other pass is running). Nothing
is reported when the check passes. A cut that frees the bank before the
pulse drops the check. hm_ctrl turns the failure into a cut of the burst,
which frees the bank through ``cut_i`` as for any cut with
``none_valid``.

Noise variance code
-------------------

``noise_var_o`` carries V_a as a 16-bit float with a 5-bit exponent t
(bits 15 to 11) and an 11-bit mantissa m (bits 10 to 0), standing for
m 2^t. If V_a < 2^11, then t = 0 and m = V_a. Otherwise t is the position
of the leading one of V_a minus 10, and m = floor(V_a / 2^t), so that m
lies in [1024, 2047]. A value past 2047 2^31 is coded as t = 31,
m = 2047. Antennas outside the active set report 0.

Smoothing
---------

The occupied bins of one antenna form a list in ascending order of k, from
-H to -1 and on from 1 to H. DC is not in the list, so subcarriers -1 and
+1 are neighbours for smoothing. With the span L = ``smooth_span`` of the
burst's slot (1, 3, 5 or 7) and h = (L - 1) / 2, the window of list entry i
is every entry j with \|j - i\| <= h inside the list. The window holds n
entries, fewer than L near the band edges.

Every FFT window starts ``HmWindowAdvance`` = 4 samples before the useful
part of its symbol (FFT and frame scheduler section, Bursts), so both CES
symbols, and u with them, carry the phase ramp e^{-j 2π 4 k / N} on
subcarrier k. The pass removes this ramp from every bin before the window
sum and restores the ramp of the centre bin after it. A flat channel
therefore keeps its magnitude and phase at every span, at the band edges
and in the window across DC, where the ramp steps by two subcarriers. Only
the known advance is removed. A timing error of the acquisition or an
unremoved drift leaves its own ramp in the estimate, and the smoothing
averages that ramp. The coherence sums and the noise energy take u and d
as defined above, without this step.

The ramp phasor of subcarrier k has the index

.. math::

   m(k) = (k\, 2^{13 - \log_2 N}) \bmod 2048

for L > 1, and m = 0 for every bin when L = 1. The phasor
P(k) = (p_c, p_s) is entry m of the 2048-point twiddle table, read from the
octant table C(i) = floor(2^14 cos(2π i / 2048) + 1/2) and
S(i) = floor(2^14 sin(2π i / 2048) + 1/2), i = 0 to 256. With j = m mod 512
and the quadrant g = floor(m / 512), the octant gives (c, s) = (C(j), S(j))
for j <= 256 and (c, s) = (S(512 - j), C(512 - j)) otherwise, and

=====  =============
g      (p_c, p_s)
=====  =============
0      (c, s)
1      (-s, c)
2      (-c, -s)
3      (s, -c)
=====  =============

This is round(2^14 cos(2π m / 2048)) and round(2^14 sin(2π m / 2048))
exactly, since no entry falls on a tie. P(k) stands for e^{+j 2π 4 k / N}.

The common rotation and the ramp are combined into one phasor per bin,
q = r^* P, so that CES2 is derotated and freed of the ramp in one product:

.. math::

   q_c = \lfloor (r_c p_c + r_s p_s + 2^{13}) / 2^{14} \rfloor, \quad
   q_s = \lfloor (r_c p_s - r_s p_c + 2^{13}) / 2^{14} \rfloor

Both parts fit 17 bits and are not saturated. For every occupied bin of an
active antenna the ramp-free sum is

.. math::

   u'_{re} = sat_{18}(\lfloor (a_{1,re} p_c - a_{1,im} p_s + a_{2,re} q_c - a_{2,im} q_s + 2^{13}) / 2^{14} \rfloor)

   u'_{im} = sat_{18}(\lfloor (a_{1,re} p_s + a_{1,im} p_c + a_{2,im} q_c + a_{2,re} q_s + 2^{13}) / 2^{14} \rfloor)

which is P u with a single rounding. With S the sum of u' over the window
of entry i, and (p_c, p_s) the phasor of entry i itself, the coefficient

.. math::

   Q_c = \lfloor (R(n)\, p_c + 2^9) / 2^{10} \rfloor, \quad
   Q_s = \lfloor (R(n)\, p_s + 2^9) / 2^{10} \rfloor

(21 bits signed) restores the ramp and divides by n in one product,

.. math::

   \hat H_{re} = sat_{16}(\lfloor (S_{re} Q_c + S_{im} Q_s + 2^{19}) / 2^{20} \rfloor), \quad
   \hat H_{im} = sat_{16}(\lfloor (S_{im} Q_c - S_{re} Q_s + 2^{19}) / 2^{20} \rfloor)

where R(n) = round(2^15 / n) is the constant table below. The factor 2 of
u is folded into the shift.

===  =====  ===  =====
n    R(n)   n    R(n)
===  =====  ===  =====
1    32768  5    6554
2    16384  6    5461
3    10923  7    4681
4    8192
===  =====  ===  =====

At L = 1, P = (2^14, 0) gives q = (r_c, -r_s), u' = u and
Q = (16 R(1), 0), so the estimate is sat_16(floor((u + 1) / 2)), the
unsmoothed value. Bins where m(k) = 0 (k = ±N/4) take u unchanged at every
span.

Every bin outside the occupied band, DC included, reads as 0. The bins of
antennas outside the active set also read as 0.

Error bound
-----------

The storage rounding and the alignment shift are part of the stated
arithmetic, so the bound below is taken against the same stored values
derotated by the exact unit phasor of C. The 16-stage CORDICs keep the
phasor within 2^-13 of it (angle within 2^-14 rad, magnitude within 2^-14),
so each part of w is off by at most 0.5 + 2^-13 \|a2\| LSB, which is
6.2 LSB at full scale and about 77 dB below the value. The ramp phasor P
and the coefficient Q are within half an LSB of their exact values, which
is 2^-15 of P and 2^-20 to 2^-17 of Q (n = 1 to 7), and q adds half an LSB
of 2^14. Each of these errors scales with the value, and together they
add at most 3 LSB at full scale. u' rounds once to the LSB of u, which
adds 0.25 LSB. Smoothing adds 0.5 LSB of rounding, and the table adds at
most 2n \|R(n) - 2^15 / n\| LSB, which is 4 LSB at full scale (n = 5 or 6).
For a flat channel with the ramp of the advance, the smoothed estimate
therefore stays within 8 LSB of the unsmoothed one at full scale and within
3 LSB below 2^13, at every N and span. The unit test ``ramp_flat`` holds it
to 2 LSB at about 2^14 (N = 128, spans 3 and 7). The noise variance loses
at most 2^-14 to the divisor q and 2^-10 to the code, both downwards.

Banks
-----

A bank is free after reset. A CES1 frame takes the lowest free bank and
marks it with the frame's ``burst_id`` and ``replay``. Later frames of the
burst are matched by that pair. A bank is freed by a pulse on
``bank_release_i``, which hm_eq gives after the burst's last frame has
been combined or discarded, or at once by a cut whose ``none_valid`` is set
and whose ``burst_id`` matches. A bank that no data frame has reached is
also freed by a later CES1 frame, as described below. A cut with
``replay`` = 1 frees only a bank of the replay context. A cut with
``replay`` = 0 frees a bank of either context, because hm_replay drops the entry of a stored burst that such a
cut names, and the burst's replayed CES frames can already be past the
frame scheduler. A live cut can arrive that late because the new burst
locks about two training blocks after its start, and a stored burst with
few data symbols has ended its live pass by then.

The slot that a CES frame names (``slot`` in its descriptor) must keep its
values from the clock before the frame's first bin until the bank is
released, because hm_chest registers the FFT size and occupied half-width
of every slot once per clock. hm_ctrl never rewrites a slot that a burst
still uses.

``bank_free_o`` is high while at least one bank is free. The frame
scheduler in hm_fft must start a CES1 frame only while ``bank_free_o`` is
high and no CES1 frame that it started earlier is still on its way to
hm_chest. It must also deliver the frames of each context in burst order,
so that no frame of a burst follows a frame of a later burst in the same
context. A CES1 frame that nevertheless finds no free bank, and a CES2
frame that finds no bank waiting for it and whose burst did not send the
last CES1 frame of its context, raise ``error_o`` for one clock at their
first beat. Their bins are dropped, and the burst is never reported ready.
hm_ctrl counts these pulses in CNT_CHEST_ERRORS.

``error_o`` stays a counted cause rather than an assertion in the unit,
because it can only rise when the frame scheduler breaks one of the two
rules above, and hm_chest cannot check them. The top-level testbench
asserts that it never rises (``a_no_bank_error``).

The FFT finishes every frame that has entered it, so the CES frames of a
burst can arrive after the cut that ends it. hm_chest therefore remembers
the last four cuts with ``none_valid`` of each context and forgets them all
when a CES1 frame of that context starts that is not cut. A cut with
``replay`` = 0 is remembered in both contexts, and one with ``replay`` = 1
in the replay context only. A CES frame of a remembered burst is dropped
without a pulse and takes no bank. A CES2 frame that finds no waiting bank
and whose burst sent the last CES1 frame of its context is dropped without
a pulse as well, because that CES1 was cut or its bank was freed.

A late CES1 frame whose cut has already left the memory takes a bank like
any other. That bank is freed by the next CES1 frame of its context that
belongs to another burst, cut or not, if no data frame of its own burst
has reached hm_chest since the bank was taken. By the order rule its burst
gets no more frames after that CES1, and hm_eq reads a bank only for data
frames, so the bank holds nothing that is still needed. A bank that a data
frame has reached is left to ``bank_release_i`` and to cuts. The next CES1
frame of a context is always reached, except when both banks are held this
way, one in each context, because no CES1 frame then starts. That needs a
replayed CES1 frame whose cut left the memory before the frame arrived.
A frame takes up to about 2 N n_act clocks from its request to its last bin
here (about 16,400 at N = 2048 with four antennas). While a replay is
pending no set with another FFT size becomes active (Control unit
specification, Activation), so the live bursts admitted during that flight
have the stored burst's N and are admitted at least one acquisition apart
(about 3N clocks). At most two more live cuts and one replay cut, which
names the burst being replayed, therefore fall within the flight, and the
memory still holds the first cut when its frames arrive. In the live
context no such bound is needed. A switch from N = 2048 to N = 128, for
example, can bring many more cuts within one 2048-point flight.

The bound is checked by ``a_replay_cut_remembered`` in the bound assertions
of hm_chest, which every top-level test runs. It marks each burst id with a
cut that keeps no symbol until a CES1 frame of that id starts, and fails
when a replayed CES1 frame of a marked burst is not recognized as cut. A
live CES1 frame clears the mark as well, so that an id reused 256 bursts
later starts clean. A burst cut before its own live CES1 frame arrives is
therefore not checked. The ``cuts`` proof shows the unit's part: a replayed
CES1 frame is recognized as cut while its cut is one of the last four with
``none_valid`` and no replayed CES1 frame of another burst has started
since. The bound on the cuts itself rests on the admission rules of hm_ctrl
and is checked in simulation only.

The unit test ``cut_memory`` drives the memory, ``live_cut_covers_replay``
drives a live cut that meets replayed CES frames before and after they take
a bank, and ``cuts_beyond_memory`` drives six cuts ahead of late CES frames
in each context, followed by bursts that must find a bank and estimate
exactly. ``replay_cuts_in_flight`` drives the most cuts that the bound
allows ahead of replayed CES frames, the live cut of the stored burst, two
live cuts of later bursts and the replay abort of the stored burst, and
checks that the frames take no bank.

A cut that leaves valid data symbols does not touch the bank. A cut that
frees a bank in the middle of a frame, a pass or a noise scaling stops
the work on that bank at once, and any later beat of the frame is
dropped. A data frame only marks the bank of its burst as reached, and
close frames are ignored.

Timing
------

``bank_ready_o`` rises N + 103 + A clocks after the clock of CES2's last
bin when no other pass is running, which is N + 107 in the large build and
N + 105 in the small build. The A clocks scale one noise variance each. If the other bank's pass is still running,
the pass waits for it and the delay grows by the rest of that pass. The
pass takes N + 3 clocks and reads one bin of every antenna per clock.

A read request on ``ch_rd_valid_i`` with ``ch_rd_bank_i`` and
``ch_rd_bin_i`` in clock t returns the estimate of every antenna on
``ch_rd_data_o`` in clock t + 2 (``HmChestReadLatency`` is 2). One request
can be made every clock. Reads must target a ready bank, and the data of a
read of any other bank is undefined.

Memories
--------

Each bank holds, per antenna, one two-port array of 2^L words of 32 bits
(CES1, then the estimate) and one single-port array of the same size (CES2),
with L the build's largest FFT size in bits. The estimate is read by hm_eq
from the two-port array, and the pass reads CES1 there while it writes the
estimate through the other port. In the large build that is 16 arrays of
2048 x 32 bits, 1 Mbit in all, each placed as two IHP 1024x32 macros
(two-port or single-port). The small build uses 8 arrays of 512 x 32 bits,
each one 512x32 macro. The macros take about 6.5 mm\ :sup:`2` of the
unit's 9 mm\ :sup:`2` in the large build. A two-port 1024x32 macro is
almost twice the size of the single-port one, and only the pass needs both
ports of the estimate array. A single-port estimate array with two bins per
word, read and written in alternate clocks during the pass, would save
about 2 mm\ :sup:`2`, but it needs a write mask for CES1 and a pair buffer
in the pass and was not built.

Every read word of these arrays is registered before any arithmetic or
output port sees it, because the macros' read words arrive late in the
clock (up to 7.4 ns at the slow corner). The read port sends the request to
the arrays in clock t and drives ``ch_rd_data_o`` from a register in clock
t + 2. The pass and
the CES2 correlation register the words they read and align them to the
common exponent in the next clock, just ahead of the multiplier input
registers, so none of the latencies above grows.

Reset
-----

``rst_ni`` frees both banks and stops any capture, rotation, pass or
noise scaling. RAM contents survive and are never read before they are
written again.
