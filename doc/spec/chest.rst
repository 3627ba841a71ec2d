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
   accumulates the noise energy and smooths. It writes the final estimate
   over the CES1 values.
#. The noise variances are scaled and the bank is reported ready.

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
``check_fail_o``          1                      out  pulse, the rotation check of a live burst failed
``check_burst_o``         8                      out  burst id of that burst, valid with ``check_fail_o``
``error_o``               1                      out  pulse, a CES frame found no bank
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
CES1 and CES2, and n_act is their number. The correlation is summed while
CES2 streams in:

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

Rotation check
--------------

The rotation also tells whether the fine estimate of hm_fine is right.
Let δ be the carrier offset, in subcarriers, that is left after the fine
estimate at the time of the CES symbols: the estimate's own error plus any
drift since the training block. CES2 starts N + CP samples after CES1, so
the angle of C is

.. math::

   \theta = 2\pi \delta \frac{N + CP}{N} + \nu

where ν collects the noise and the change of phase noise between the two
symbols. A fine estimate that has folded back by one subcarrier leaves
δ ± 1 instead, and since 2π(N + CP)/N is 2π CP/N modulo 2π,

.. math::

   \theta' = \pm 2\pi \frac{CP}{N} + 2\pi \delta \frac{N + CP}{N} + \nu

The check puts its limit halfway, at π CP/N rad or CP/(2N) turn. In the
units of θ (2^-32 turn) the limit is

.. math::

   T = CP \cdot 2^{31 - L}

with L = ``fft_log2`` and CP = ``cp_len`` of the bank's slot. It is at most
2^29 because CP <= N/4. The check fails when θ > T or θ < -T, with θ the
signed 32-bit vectoring angle that also gives the phasor r. Both outcomes
are right whenever \|2π δ (N + CP)/N + ν\| < π CP/N, so the margin on each
side is π CP/N minus that term. With ν = 0 this holds for the residual
offsets below.

================  ===============  ==============  ===========================
prefix            limit T (rad)    fold θ' (rad)   largest \|δ\| (subcarrier)
================  ===============  ==============  ===========================
CP = N/16         0.196            0.393           0.029
CP = N/8          0.393            0.785           0.056
CP = N/4          0.785            1.571           0.100
================  ===============  ==============  ===========================

The largest \|δ\| is CP / (2 (N + CP)).

Target 3's conditions (2% drift after the training block, phase noise at
-30 dB, the four-tap channel and 30 dB, with CP = N/4 as in the test plan)
were run through the NumPy model with four antennas. The fine estimate's
error in the four-tap channel has a standard deviation of about 0.013
subcarrier at N = 128 and at N = 512 alike, so θ has a mean of ±0.16 rad
(the drift) and a standard deviation of 0.094 to 0.10 rad.

=================================  ======  ======  ==========  ===============  =========
case                               N       bursts  mean θ      largest \|θ\|      limit T
=================================  ======  ======  ==========  ===============  =========
target 3, drift +2%                128     37      +0.143      0.335            0.785
target 3, drift -2%                128     37      -0.171      0.427            0.785
target 3, drift +2%                512     6       +0.155      0.273            0.785
target 1 (CP = N/8, 10 dB AWGN)    512     40      +0.004      0.038            0.393
=================================  ======  ======  ==========  ===============  =========

All angles are in radians. At target 3 the limit is 6 standard deviations
beyond the mean, and at target 1 it is 20. A fold at CP = N/16 with a 2%
residual against it still gives \|θ'\| = 0.259 rad, 0.063 rad beyond its
limit.

The check cannot separate a fold from a large residual when \|δ\| comes
near CP / (2 (N + CP)). At CP = N/16 that is 0.029 subcarrier, which
target 3's drift plus the fine estimate's error in the four-tap channel
reaches often. The same model run at CP = N/16 and N = 128 gave a mean of
±0.13 rad and a largest \|θ\| of 0.33 rad against T = 0.196 rad, so there
the check fails roughly one good burst in four. Below CP = N/8 the check
is therefore reliable only while the residual offset, drift and
fine-estimate error together, stays under about 0.02 subcarrier. A
fold of k subcarriers gives 2π k CP/N, which the check misses when k CP/N
is within CP/(2N) of a whole number (k = 4 at CP = N/4, for example). Such
a fold needs an acquisition error of 2k grid points and is left to the
missing-lock rule of hm_acq.

Only banks of the live context are checked, because a replay uses the
final estimate of hm_track. The result is formed two clocks after the
phasor is complete: ``check_fail_o`` pulses for one clock with
``check_burst_o`` when the check fails, and nothing is reported when it
passes. This is more than N clocks before ``bank_ready_o`` rises. A bank
that a cut frees in the clock in which its phasor completes is not
checked. hm_ctrl turns the failure into a cut of the burst, which frees
the bank through ``cut_i`` as for any cut with ``none_valid``.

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
entries, fewer than L near the band edges. With S the sum of u over the
window,

.. math::

   \hat H = sat_{16}(\lfloor (S\, R(n) + 2^{15}) / 2^{16} \rfloor)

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

Every bin outside the occupied band, DC included, reads as 0. The bins of
antennas outside the active set also read as 0.

Error bound
-----------

The storage rounding and the alignment shift are part of the stated
arithmetic, so the bound below is taken against the same stored values
derotated by the exact unit phasor of C. The 16-stage CORDICs keep the
phasor within 2^-13 of it (angle within 2^-14 rad, magnitude within 2^-14),
so each part of w is off by at most 0.5 + 2^-13 \|a2\| LSB, which is
6.2 LSB at full scale and about 77 dB below the value. Smoothing adds 0.5
LSB of rounding, and the table adds at most 2n \|R(n) - 2^15 / n\| LSB,
which is 4 LSB at full scale (n = 5 or 6). The noise variance
loses at most 2^-14 to the divisor q and 2^-10 to the code, both
downwards.

Banks
-----

A bank is free after reset. A CES1 frame takes the lowest free bank and
marks it with the frame's ``burst_id`` and ``replay``. Later frames of the
burst are matched by that pair. A bank is freed by a pulse on
``bank_release_i``, which hm_eq gives after the burst's last frame has
been combined or discarded, or at once by a cut whose ``none_valid`` is set
and whose ``burst_id`` and ``replay`` match.

The slot that a CES frame names (``slot`` in its descriptor) must keep its
values from the clock before the frame's first bin until the bank is
released, because hm_chest registers the FFT size and occupied half-width
of every slot once per clock. hm_ctrl never rewrites a slot that a burst
still uses.

``bank_free_o`` is high while at least one bank is free. The frame
scheduler in hm_fft must start a CES1 frame only while ``bank_free_o`` is
high and no CES1 frame that it started earlier is still on its way to
hm_chest. A CES1 frame that nevertheless finds no free bank, and a CES2
frame whose burst has no bank waiting for it, raise ``error_o`` for one
clock at their first beat. Their bins are dropped, and the burst is never
reported ready. hm_ctrl counts these pulses in CNT_CHEST_ERRORS.

hm_chest remembers the last four cuts with ``none_valid`` of each context
and forgets them all when a CES1 frame of that context starts that is not
cut. A CES frame of a remembered burst is dropped without a pulse and
takes no bank. Four are needed because the FFT finishes every frame that
has entered it. A frame takes up to about 2 N n_act clocks from its request
to its last bin here (about 16,400 at N = 2048 with four antennas), so the
CES frames of a burst that is cut early still arrive after the cut. Every
later cut with ``none_valid`` in the live context names another admitted
burst, and admissions are at least one acquisition apart (about 3N
clocks). At most three more such cuts therefore fall within the flight of
a frame, and the memory still holds the first one when its frames arrive.
The unit test ``cut_memory`` drives these cases.

``error_o`` nevertheless stays a counted event rather than an assertion.
The bound above rests on the spacing of admissions and on the scheduler
rule for CES1 frames, and neither can be checked inside hm_chest. If more
cuts came, the CES2 of the oldest cut burst would raise ``error_o`` and be
dropped, and a late CES1 of it would take a free bank that nothing
releases until ``rst_ni``.

A cut that leaves valid data symbols does not touch the bank. A cut that
frees a bank in the middle of a frame, a pass or a noise scaling stops
the work on that bank at once, and any later beat of the frame is
dropped. Frames of other kinds (data, close) are ignored.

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
