Acquisition
===========

hm_acq holds the recent sample vectors in two rings. The capture ring keeps
every vector at 10 bits per component for the hypothesis engine, which finds
the burst start and the coarse carrier offset from the training block. The
input ring keeps every vector at the full 12 bits and serves the frame
requests of hm_fft. After a decision the unit streams the pairs of the chosen
block to hm_fine.

Ports
-----

The widths are those of the large build. ``A`` is the build's antenna count
(4 or 2).

===========================  ==============  ===  =========================================================
port                         width           dir  meaning
===========================  ==============  ===  =========================================================
``cfg_slots_i``              slots           in   configuration slots
``acq_slot_i``               2               in   slot of the candidate, read with ``cand_valid_i``
``acq_lock_threshold_i``     16              in   lock threshold, unsigned Q0.16
``sample_valid_i``           1               in   sample stream valid
``sample_i``                 sample_t        in   sample from hm_ingress
``cand_valid_i``             1               in   candidate pulse from hm_detect
``cand_i``                   cand_t          in   coarse start c0 (``coarse_start``)
``acq_valid_o``              1               out  one-clock pulse with a result
``acq_o``                    result_t        out  locked, start, coarse offset m, peak metric
``acq_busy_o``               1               out  a candidate is being acquired or its pairs stream
``pair_valid_o``             A               out  one bit per antenna, pairs of one lag
``pair_o``                   A x pair_t      out  pair of each antenna, element a is antenna a
``fine_abort_o``             1               out  pulse, hm_fine drops all work in flight
``req_valid_i``              1               in   frame request valid
``req_ready_o``              1               out  the next frame can start
``req_i``                    req_t           in   frame request
``cut_valid_i``              1               in   burst cut from hm_ctrl (one-clock pulse)
``cut_i``                    cut_t           in   cut (``hm_cut_t``)
``beat_valid_o``             1               out  frame beat valid
``beat_o``                   beat_t          out  frame beat
``desc_valid_o``             1               out  descriptor valid, beside the first beat
``desc_o``                   desc_t          out  descriptor of the frame
``overflow_o``               1               out  pulse, a frame read a vector outside the ring
``overflow_desc_o``          desc_t          out  descriptor of that frame, held until the next overflow
``now_time_o``               24              out  time index of the last complete vector written
``now_valid_o``              1               out  at least one vector has been written since reset
===========================  ==============  ===  =========================================================

Pair model
----------

The burst start s is the first sample of the first copy of B. Write the
received sample as r(t) = x(t) exp(j 2 pi eps t / N) with x the channel's
copy of the training block and eps the carrier offset. Because
B(N-1-n) = B(n), the samples s + N + n and s + N + (N-1-n) of the second
copy carry the same value of B. Taking n = N/2 - 1 - j gives the pairs

.. math::

   R_j = r(s + N + N/2 + j), \qquad L_j = r(s + N + N/2 - 1 - j),
   \qquad j = 0 \ldots N/2 - 1

which sit symmetrically about the centre s + N + (N-1)/2 at a distance of
(2j+1)/2 samples. With a channel that is constant over the block,

.. math::

   R_j L_j^* = |x_j|^2 \, e^{j 2\pi \varepsilon (2j+1)/N}

For a hypothesis c of the burst start, and summed over the active antennas,
the pair sequence is

.. math::

   q_c(j) = \sum_a r_a(c + M + j)\, r_a^*(c + M - 1 - j), \qquad M = 3N/2

Which centre
~~~~~~~~~~~~

[B B] has three centres of symmetry: the first copy's, the junction's and
the second copy's, N/2 apart. The engine uses the second copy. The first
copy would need a ring of 2N + W vectors at the decision, because the
detector raises its candidate after the second copy has ended. The junction
pairs r(s+N+j) with r(s+N-1-j) for j up to N - 1, which doubles the pair
count and so the transform length, the pipeline memories and the engine
time (about 5N clocks, past the deadline), and it narrows the lobe of the
metric to half a subcarrier so that the half-subcarrier grid would lose up to
3.9 dB between grid points. The second copy gives N/2 pairs, a lobe one
subcarrier wide (at most 0.9 dB loss at a quarter subcarrier) and the ring
and time budget below.

A hypothesis N/2 or N before s also finds symmetric pairs (the junction or
the first copy), so its metric is as high as the true one. The detector's
coarse start must therefore be within W/2 - 1 vectors of s, as the detector
specification states. A window placed near s - N/2 or s - N locks on that
centre and reports its start, which is N/2 or N early. hm_acq cannot tell
these apart. A window placed N/2 after s finds no symmetry, because the
pairs straddle the end of B and the prefix of CES1, and is rejected by the
threshold.

Lookup over presupposed offsets
-------------------------------

The letter "Frequency Offset Estimation With Fast Acquisition in OFDM
System" (Zhang et al., Section II) compensates the buffered block with a set
of presupposed offsets eps_i, forms the timing metric for each compensated
block and takes the offset and the timing whose metric is largest. For a
presupposed offset eps_i, compensation multiplies r(t) by
exp(-j 2 pi eps_i t / N), so each pair product becomes

.. math::

   R_j L_j^* \, e^{-j 2\pi \varepsilon_i (2j+1)/N}

and the magnitude of the sum over the pairs, normalized by the pair energy,
is the metric of that hypothesis:

.. math::

   \Lambda(c, \varepsilon_i) = \frac{\left|\sum_j q_c(j)\, e^{-j 2\pi
   \varepsilon_i (2j+1)/N}\right|^2}{E_c^2}, \qquad
   E_c = \frac{1}{2}\sum_j \sum_a |r_a(c+M+j)|^2 + |r_a(c+M-1-j)|^2

By the Cauchy-Schwarz inequality Lambda is at most 1, and it is 1 for a
noise-free block at the right c and eps_i = eps. The factor
exp(-j 2 pi eps_i / N) does not depend on j, so it drops out of the
magnitude:

.. math::

   \left|\sum_j q_c(j)\, e^{-j 2\pi \varepsilon_i (2j+1)/N}\right| =
   \left|\sum_{j=0}^{N/2-1} q_c(j)\, e^{-j 2\pi (2\varepsilon_i) j / N}\right|

On the grid eps_i = m/2 the right side is bin m of the N-point DFT of q_c
zero-padded from N/2 to N points, X_c(m). Splitting m into even and odd bins
gives two N/2-point transforms:

.. math::

   X_c(2u) = \sum_j q_c(j)\, e^{-j 2\pi u j/(N/2)}, \qquad
   X_c(2u+1) = \sum_j \left[q_c(j)\, e^{-j \pi j/(N/2)}\right]
   e^{-j 2\pi u j/(N/2)}

So the lookup over all N presupposed offsets m/2 is exactly two N/2-point
DFTs per hypothesis, one of q_c and one of q_c modulated by W_N^j.

The metric depends on eps_i only through exp(-j 2 pi 2 eps_i j / N), which
has period N/2 in eps_i. Bin m therefore stands for eps = m/2 with m taken
in [-N/2, N/2), so the reported offset lies in [-N/4, N/4). The grid step is
0.5 subcarrier, so the residual left for hm_fine is at most 0.25 plus noise,
inside its tracking range of 0.5. The guaranteed range is
[-N/4 + 0.5, N/4 - 0.5] as the air interface states.

Capture ring
------------

Every sample is reduced to 10 bits per component when it is written:
``v = sat10((x + 2) >>> 2)``, which is round half up by two bits followed by
saturation to [-512, 511]. The samples of one time index are collected and
written as one vector of all build antennas when the sample with
``vector_last`` arrives. Antennas missing from the vector are written as 0.

The ring holds 2^(L+1) vectors, where N_max = 2^L (4096 in the large build,
1024 in the small). It is split by the parity of the time index into two
``hm_ram_1r1w`` banks of 2^L words, each word holding one vector
(A x 20 bits). Vector t is at address t[L:1] of bank t[0]. Both banks are
written continuously and never frozen, so a candidate that arrives while an
earlier one is being acquired can be served from the same ring. The depth
covers the oldest vector that a decision can still read: the engine and the
pair stream finish within 3N + 200 clocks, at least 4 clocks per vector, of
the last vector of the window, and the window ends about 2N after the oldest
vector it uses, so 1.875N + W + Y vectors must be kept, Y = max(16, N/16)
being the detector's hold (Detector section, Peak and plateau), which is below
2^(L+1) for every N.

A vector counts as available when it has been written since reset and at
most 2^(L+1) - 2 vectors are newer.

Hypothesis engine
-----------------

Let the accepted candidate have coarse start c0, and let the slot named by
``acq_slot_i`` at the candidate give N = 2^n, the antenna mask and
W = ``acq_window`` (8, 12 or 16). The hypotheses are the W starts
c = c0 - W/2 .. c0 + W/2 - 1. They are evaluated in W/4 passes of four lanes.
Pass k, lane i takes c = c0 - W/2 + 4k + i.

The engine starts as soon as vector c0 + 2N + W/2 - 2, the newest one any
hypothesis uses, has been written. If vector c0 + N - W/2, the oldest one, is
not available at that time, the result follows at once with locked = 0,
start = c0, coarse offset 0 and peak metric 0.

Reads
~~~~~

Each lane needs a right vector r(c + M + j) and a left vector
r(c + M - 1 - j) at step j. The four lanes share a right shift register
that moves down by one lane per step and a left one that moves up, so each
step reads one new right vector (c + M + 3 + j for lane 0's c) and one new
left vector (c + M - 1 - j). The left read is issued one clock ahead of the
right one, which makes the two time indices of every clock differ in parity,
so the two banks serve them without conflict. The first three vectors of the
next pass (c + M + 4 to c + M + 6) pass through the right register during
the current pass and are kept, so the passes follow each other without a
gap. Only the first pass waits three clocks for its preload.

Fixed-point order
~~~~~~~~~~~~~~~~~

All values are integers. sat16 saturates to [-32768, 32767], and
``>>>`` is an arithmetic shift (floor).

#. Pair product of lane i at step j, exact, over the antennas of the burst's
   mask: q(j) = sum_a R_a conj(L_a), 23-bit components.
#. Scaling: p(j) = sat16((q(j) + 32) >>> 6) per component.
#. Odd input: p_o(j) = cmult(p(j), T(j * 2^(11-n))), even input
   p_e(j) = p(j).
#. Each of the two inputs goes through an N/2-point radix-2 decimation in
   frequency, below, giving Y_e(u) and Y_o(u).
#. Power: P = re^2 + im^2 of each output, 32 bits unsigned.
#. Energy of the lane: E = sum_j e(R) + e(L) over the N/2 steps, where e(v)
   is the sum of re^2 + im^2 over the masked antennas of a vector, 34 bits
   unsigned. G = E >> (n + 6), saturated to 16 bits unsigned.

T(i) is the twiddle table, for i = 0 .. 1023:
``T(i) = (floor(16384 cos(2 pi i / 2048) + 0.5), floor(-16384 sin(2 pi i / 2048) + 0.5))``,
Q1.14 in 16 bits. cmult(a, w) is the complex product rounded half up by 14
bits and saturated, per component:
``re = sat16((a.re w.re - a.im w.im + 8192) >>> 14)``,
``im = sat16((a.im w.re + a.re w.im + 8192) >>> 14)``.

The transform has n - 1 stages s = n-2 down to 0, each a single-path
delay-feedback stage with a delay of D = 2^s. Its input is a stream in
blocks of 2D samples x(0 .. 2D-1). For t = 0 .. D-1 the stage computes,
with a = x(t) and b = x(t + D),

#. sum: ``sat16((a + b + 1) >>> 1)`` per component, the t-th output of the
   block's first half,
#. difference: ``d = sat16((a - b + 1) >>> 1)`` per component, then
   ``cmult(d, T(t * 2^(10-s)))``, the t-th output of the block's second
   half.

Every output passes through the twiddle multiplier, the sums with T(0),
which leaves them unchanged. The stage output is again in blocks of 2D. The
halving in every stage keeps the words in 16 bits and makes
Y = DFT / 2^(n-1). The outputs of a frame come out in bit-reversed order:
output o of the frame is bin u = bitrev_(n-1)(o). Y_e(u) stands for grid
index m = 2u and Y_o(u) for m = 2u + 1.

With the scaling by 2^6 of step 2 and 2^(n-1) of the transform, a
noise-free matched block gives ``|Y| = E / 2^(n+6) = G``, so the normalized
metric is Lambda = P / G^2.

Transform hardware
~~~~~~~~~~~~~~~~~~

The eight transforms (even and odd input of four lanes) run side by side,
one word per clock each. A stage multiplies only its differences, so the
even and odd transforms of lanes 1 and 3 run every stage with the halves of
each block swapped. They keep the sums in the delay line and send the
differences at once, and each of them shares one twiddle multiplier with the
same transform of lane 0 or 2, whose differences leave in the other half.
The sums pass beside the multiplier, which is exact because T(0) leaves them
unchanged. Lanes 1 and 3 therefore deliver the outputs of a frame in
reverse order, o = N/2 - 1 down to 0, and the peak search takes this into
account, so the results are those of the order above.

Stage 0 (D = 1) only ever multiplies by T(0), and stage 1 only by 1 and
-j, so neither has a multiplier. Stage 0 passes its butterfly register
straight on and stage 1 adds one register for the turn by -j, so their
pipelines are 1 and 2 clocks long against 5 for every other stage.

Every twiddle product uses three multipliers,
``a.re (w.im - w.re)``, ``a.im (w.re + w.im)`` and ``w.re (a.re + a.im)``,
whose sums and differences give the same integers as the four-multiplier
form before the rounding. Stage 1 has only the twiddles 1 and -j, so it has
no multiplier: -j maps (re, im) to (im, sat16(-re)). The pair products of
step 1 use three multipliers in the same way.

Peak search
~~~~~~~~~~~

The search runs in this order, and every comparison that replaces a value
is strict, so the first of equal values is kept.

#. For each output o of a lane, the larger of P(Y_e) and P(Y_o) is taken,
   the even one on a tie.
#. Each lane keeps the largest of these over the outputs of its frame, with
   its grid index m.
#. At the end of a pass the lanes 0 to 3 are compared in order with the best
   so far. Lane (P_i, G_i) replaces the best (P_b, G_b) when
   P_i G_b^2 > P_b G_i^2. Lane 0 of the first pass is the first best.

The comparison is exact (32-bit P, 32-bit G^2, 64-bit products), so no
divider is needed in the search.

The hardware does not step through the four lanes one after the other. When
a frame has left, it forms every comparison the order above can need at
once: each lane against the best of the earlier passes, and each lane
against every lower lane of the same pass, ten comparisons of two products
each. Four multipliers take two comparisons per clock, so the twenty
products are issued in 5 clocks. A chain of selects then walks the lanes
in order and picks, at each lane, the comparison against whichever
candidate is the best at that point. The result is therefore the one of the
sequential order, also when G is 0 for some lane and the comparison is not
transitive. The squares G^2 of a pass are formed while its frame leaves the
transform, because the lane energies are complete well before that.

Decision
~~~~~~~~

The peak metric is ``min(floor(P_b 2^16 / G_b^2), 65535)``, and 0 when
G_b = 0. Only 16 quotient bits can survive the saturation, so the engine
sets the metric to 65535 when P_b >= G_b^2 and otherwise divides in 8
radix-4 restoring steps, starting from the remainder P_b, which is then
below G_b^2. Each step compares four times the remainder with G_b^2,
2 G_b^2 and 3 G_b^2 side by side. The value is the same as that of a full
division. The result is

=================  =====================================================================
field              value
=================  =====================================================================
``locked``         G_b != 0, peak metric >= ``acq_lock_threshold_i``, and vector
                   c0 + N - W/2 still available when the engine ends
``start``          the hypothesis c of the best lane
``coarse_offset``  the grid index m of the best, as m for m < N/2 and m - N otherwise
``peak_metric``    the peak metric, unsigned Q0.16
=================  =====================================================================

The threshold is compared in the same Q0.16 format, so a threshold of
``round(Lambda_min * 65536)`` locks at Lambda >= Lambda_min. A noise-free
block gives 65535. The threshold is read when the result is formed.

One LSB of G_b is 2^(n+6) squared LSBs of the capture ring's 10-bit
samples, which is about 2^(n+10) squared LSBs of the 12-bit input samples,
summed over the N vectors of the lane and the antennas of the burst's mask.
G_b is therefore 0, and no burst locks even at ``ACQ_LOCK`` 0, when the
mean power of a vector, summed over those antennas, is below about 64
squared capture LSBs, or 1,024 squared input LSBs (an RMS level of about
32 input LSBs, -36 dBFS, with one antenna).

A channel that makes the received training block antisymmetric, such as
two equal paths in opposite phase, turns every pair product by half a turn,
so no burst locks with the right offset at any ``ACQ_LOCK``. Depending on
the delay between the paths and on ``ACQ_LOCK``, such a burst either misses
lock, because the fine estimate leaves the tracking range, or locks with an
offset error of 0.1 subcarrier or more (bit-exact model of the engine and
the fine estimator at N = 128 and 512, paths 1 to 8 samples apart).

The reset value of ``ACQ_LOCK`` (0x4000, Lambda_min = 0.25) is chosen for
target 1, which is in AWGN. A dispersive channel lowers the peak, because
every echo of the training block is offset from the symmetry centre and
adds energy to G_b without adding to P_b. In a channel whose strongest path
carries a share rho of the received energy, a noise-free block gives about
rho^2. The testbench's four-tap channel (gains 0, -5, -9 and -12 dB, drawn
per antenna) has rho of about 0.66 on average but far less on some draws,
so you should program ``ACQ_LOCK`` to 0x2000 (Lambda_min = 0.125) or lower
for it.

The table gives the share of bursts that miss lock in that channel at 30 dB
per antenna, with four antennas, W = 16, offsets drawn over the guaranteed
range and the coarse start on the burst start. Each row is 1,000 bursts on
fixed seeds, run through the bit-exact model of the engine that the unit
tests check against the RTL (``test_acq_lock.py``, ``make test-full``).
``make test`` runs 200 bursts at N = 128 and 256 and requires at most 1%
missing lock at 0x2000.

=====  ===========================  ==========================
N      missing lock at 0x2000       missing lock at 0x4000
=====  ===========================  ==========================
128    0.5%                         16.6%
256    0.8%                         17.6%
512    0.6%                         17.5%
=====  ===========================  ==========================

The reset value is not changed, so the lock rule of target 1 stays as it
is. In this channel between 6% and 10% of the bursts report a start 5 to 7
samples late, on a later path, because the strongest symmetry centre then
belongs to that path.

Timing
~~~~~~

The engine starts in the clock after the candidate, or one clock after the
write of vector c0 + 2N + W/2 - 2 if that comes later. ``acq_valid_o``
follows the start by

.. math::

   T_{acq} = \frac{W}{4}\cdot\frac{N}{2} + \frac{N}{2} + 5(n-3) + 42

clocks. The passes run back to back through the transforms, so the first
term is the reads of all passes. The second drains the last frame through
the transform's delays, and the third is the butterfly and twiddle
pipeline of the stages above stage 1, 5 clocks each. The constant covers
stages 1 and 0 (3 clocks together), the reads, products, power, lane
comparisons and the 8-step division. With W = 16 this is 2.5N + 5n + 27.
The lane comparisons of a pass take 9 clocks from the end of its frame,
and those of the last pass are the only ones on this path, because every
earlier pass is compared while the next frame leaves the transform.

The table gives the times measured in the unit testbench (``make test``)
from the last sample of the training block, with the candidate raised 16
vectors after the block, four antennas and R = 4. The fine estimate is the
clock of ``fine_valid_o`` of hm_fine behind the unit.

=====  ==  ==================  ===================
N      W   result (clocks)     fine estimate
=====  ==  ==================  ===================
128    16  449                 579
512    16  1419                1741
2048   16  5269                6359
=====  ==  ==================  ===================

The whole acquisition, up to the CES1 request, is budgeted in the Latency
section of the data movement specification.

Pair stream
-----------

When the result is locked, the pairs of the chosen block follow. At lag
j = 0 .. N/2 - 1 of the chosen start c*, element a of ``pair_o`` carries
R = v_a(c* + M + j) and L = v_a(c* + M - 1 - j) with its 10-bit components
sign-extended into the 12-bit fields, ``lag`` = j, ``antenna`` = a and
``last`` at j = N/2 - 1. ``pair_valid_o`` is the burst's antenna mask on
each of the N/2 clocks, one lag per clock with no gaps. The first lag leaves
2 clocks after ``acq_valid_o``. No pairs follow a result with locked = 0.

The 10-bit values are enough for hm_fine. With the AGC holding the
signal near a quarter of full scale, rounding to 10 bits leaves a
quantization noise about 50 dB below the signal, which raises the noise at
20 dB SNR by less than 0.01 dB.

Candidates during acquisition
-----------------------------

hm_acq takes every candidate. A candidate that arrives while an earlier one
is being acquired or while its pairs stream replaces it. The earlier
acquisition ends without a result, its pair stream stops at once, and
``fine_abort_o`` pulses so that hm_fine drops the partial estimate and any
estimate it is still computing. Every result therefore belongs to the last
candidate accepted before it. The new candidate is acquired normally,
because the capture ring never stopped writing.

Training block cut by a new burst
---------------------------------

A burst whose training block is cut by a new burst starting at vector x
inside its second copy (s + N < x < s + 2N) can raise a candidate of its
own (Detector section, Cut training block). That candidate has its coarse
start near x - 2N or a few vectors later, not near s, and its window finds a
symmetry centre in two cases only:

* x is within about W/2 vectors of s + 3N/2. The window then holds the
  junction of the two copies, whose N/2 pairs have all arrived, and the
  burst locks with start s - N/2.
* x is within about W/2 vectors of s + 2N. The window then holds the
  block's own centre with nearly all of its pairs, and the burst locks
  with start s.

Anywhere else the result has locked = 0 and counts as a missing lock. Where
it falls depends on the data and the noise as well as on ``det_plateau``,
because a longer plateau gives the peak more vectors in which to move.
With N = 512, four antennas at 30 dB and x = s + 3N/2, for example, the
block locks on the junction at ``det_plateau`` 16 and 32. With N = 128,
CP = 8 and x = s + 2N - 24 the candidate's coarse start is x - 2N, and the
block misses lock. Both come from the receiver model in the top-level test
``test_training_cut_by_new_burst``.

The cut block's candidate comes within about N vectors of x, and its
acquisition and fine estimate normally end before the new burst's
candidate, which comes about 2N + Y vectors after x. If they do not, the
new candidate replaces it as described above. A cut block that locks is
admitted like any other burst, and its channel-estimation frames read the
new burst's training block. When the new burst locks, it preempts the cut
block (Control unit section, Burst end and cuts). The lock guard of the
sequencer never refuses this lock, because the new burst starts less than
5N/2 after the cut block's start. The cut keeps no data
symbol, because the first one ends about 3(N + CP) vectors after x. The
cut block's CES2 frame is often still being read at that point, and the
input ring stops it (Frames beyond a cut below), so the new burst's CES1
does not wait for it. The
new burst locks at most 3N + 5n + 196 clocks after its last training
sample (Data movement section, Latency), which is before the cut block's
first data record could leave, so that record is discarded. The cut block
therefore closes with one abort record with none valid, CAUSE 1 in
LB_RESULT, one count in CNT_ABORTS and S in CNT_DROPPED_SYMBOLS, and the
new burst is received whole under the next burst id.

Note that a cut block which has locked keeps streaming when the new burst
misses lock. Its records are then built from the new burst's samples at
the wrong timing, as for any false lock, and only the decoder's own check
can reject them.

Input ring
----------

The input ring keeps every complete vector at the full 12 bits, all build
antennas in one word (A x 24 bits), at address ``time_index mod depth`` of
one ``hm_ram_1r1w`` of the build's ring depth (4096 or 1024).
``now_time_o`` is the time index of the last vector written.

A frame request is taken when ``req_valid_i`` and ``req_ready_o`` are both
high. The frame reads N = 2^fft_log2 vectors from ``first_sample`` on and
emits, for each vector in time order, the samples of the antennas in
``ant_mask`` in ascending antenna order, one beat per clock. ``first`` marks
the frame's first beat and ``last`` its last. ``desc_valid_o`` and
``desc_o`` (the request's descriptor) come with the first beat.
``req_ready_o`` is high when no frame is running and in the clock that issues
the last beat's read, so that a frame accepted then starts in the clock
after the previous frame's last beat. The first beat leaves 3 clocks after
the clock in which the request is taken. ``req_ready_o`` is low during reset and in the first
clock after it.

Every vector read is checked against the writes at the time of its read.
With T = ``now_time_o`` and F the number of vectors written since reset
(saturating at the depth), a vector t is present when 0 <= T - t < F, the
difference taken modulo 2^24 as a signed number. A vector that has not yet
been written or is already overwritten is emitted as zeros in all its
beats. The frame continues with its normal length, and ``overflow_o`` pulses
once per frame, in the clock in which the first beat of the first such
vector leaves. In that clock ``overflow_desc_o`` carries the descriptor of
the frame as it came with the request (equal to ``desc_o``), so hm_ctrl can
tell from its burst id, context, kind and symbol index which burst to cut and
how many of its data symbols are whole. ``overflow_desc_o`` holds its value
until the next overflow, also when the next request was accepted in the
clock that read the missing vector.

Frames beyond a cut
~~~~~~~~~~~~~~~~~~~

The reader keeps the last cut with ``replay`` = 0 until it takes a request
of another burst. A frame that is being read is stopped when all of these
hold in a clock:

#. The kept cut names its burst (``desc.burst_id``).
#. It is a live frame (``replay`` = 0), whatever its ``emit`` and
   ``fallback`` flags.
#. It is a data frame and the cut has ``none_valid`` set or the frame's
   symbol index is larger than ``last_valid``, or it is a CES2 frame and
   the cut has ``none_valid`` set.
#. At most N - 2 of its vectors have been read in full, so the vector
   being read is not its last.

The beat of that clock is the frame's last, and no beat has ``last`` set.
A frame stopped this way leaves at most (N - 1) n_act beats, which the
transform drops before any of its bins leave (FFT section, Dropped frames).
``req_ready_o`` rises in the next clock, so the next frame's first beat
leaves at least two clocks after the stopped frame's last. The cut is
registered first, so a frame running at the cut issues its last read in
the clock after the pulse.

A frame in its last vector at that clock is read to its end, at most
n_act - 1 more beats, because the transform has already started its output
run. The transform then cancels it at its output (FFT section, Cancelled
frames), so hm_chest and hm_eq never see it. hm_chest frees the bank of a
burst cut with none valid at the cut itself, so it needs no CES2 frame of
that burst.

CES1 frames are never stopped. The scheduler counts a CES1 frame as on its
way to hm_chest until its descriptor leaves the transform, so a CES1 frame
without bins would keep every later CES1 waiting. hm_chest recognizes the
CES1 frame of a burst cut with none valid and drops it itself. In a
training block cut by a new burst, the new burst locks well over N vectors
after the cut burst's CES1 request (about 200 vectors at N = 128), so that
CES1 has been read by then and only CES2 can be in the ring at the cut.

A stopped frame of a stored live pass leaves part of its samples in its own
place in the replay store and is never reported as written. hm_replay
replays the burst only up to the cut's last valid symbol, so that place is
never read.

Reset
-----

``rst_ni`` clears the acquisition state, the frame reader and the ring
counters. Both rings are empty after reset, so a candidate whose window
starts before the first vector written after reset gives a result with
locked = 0.

Memories
--------

==================  ======================  =========  ===============
memory              organization            width      large build
==================  ======================  =========  ===============
capture ring        2 banks of 2^L words    A x 20     2 x 2048 x 80
input ring          ring depth words        A x 24     4096 x 96
transform delays    2^s words, s = 0..L-2   8 x 32     1023 x 256
==================  ======================  =========  ===============

The capture ring is 328 kbit in the large build, twice the 2112 vectors of a
ring that freezes at the candidate. It is kept that way so that a candidate
that cuts off an acquisition can still be served.

The transform delays of 32 words and more are SRAM macros in the large
build. Their read word is registered before the butterfly, so each stage
reads the entry after the next one and keeps it at the next input, which
leaves the stage timing unchanged. The shorter delays are shift registers.

The twiddle table is stored as its first octant, 257 entries of cosine and
sine, and each lookup folds its index into the octant and unfolds the
result. The values are exactly T(i) above.
