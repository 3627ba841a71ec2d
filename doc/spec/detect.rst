Detector
========

hm_detect correlates the sample stream with itself at a lag of N vectors
over a window of N vectors, sums over the antennas and normalizes by the
energy of the same samples. A metric above the threshold for long enough
raises a burst candidate whose coarse start comes from the peak of the
maximum-likelihood timing metric, the correlation magnitude less a share of
the window energy. The detector runs without pause and never stalls its
input.

Ports
-----

=====================  ==========  ======  ===============================================
port                   width       dir     meaning
=====================  ==========  ======  ===============================================
``cfg_slots_i``        slots       in      configuration slots
``active_slot_i``      2           in      slot whose N, ant_mask and detection fields apply
``det_restart_i``      1           in      pulse, request a restart of the window sums
``smp_valid_i``        1           in      sample stream valid
``smp_i``              sample_t    in      sample from hm_ingress
``cand_valid_o``       1           out     one-clock pulse with a candidate
``cand_o``             cand_t      out     coarse start and peak metric
``false_alarm_o``      1           out     one-clock pulse, a plateau ended too short
``armed_o``            1           out     the metric is at or above the arm level
=====================  ==========  ======  ===============================================

Correlator
----------

Every sample is first reduced to 8 bits per component,
``q = clamp((x + 8) >>> 4, -127, 127)``. The reduced samples are kept in a
raw delay line of N vectors (all antennas), so that each new sample q_a(t)
meets the sample q_a(t - N) of its antenna. For every vector t the detector
forms, summed over the samples of the vector,

.. math::

   c(t) = \sum_a q_a(t-N)\, q_a^*(t), \qquad
   f(t) = \sum_a |q_a(t-N)|^2 + |q_a(t)|^2

c has 18-bit signed components and f is 18 bits unsigned. Both are stored
in a terms delay line of N words and the window sums are running sums:

.. math::

   P(t) = P(t-1) + c(t) - c(t-N), \qquad E(t) = E(t-1) + f(t) - f(t-N)

P(t) correlates the window of N vectors ending at t - N with the window
ending at t, and E(t) is twice the mean energy of the two. P has 29-bit
signed components and E is 29 bits unsigned, which no legal N overflows.

Metric
------

The metric is M = 4 \|P\|^2 / E^2, which lies in [0, 1] by the Cauchy-Schwarz
inequality. It is formed without a divider, in this order:

#. z is the number of leading zeros of E as a 29-bit value (``hm_normalize``).
#. e = (E << z) >> 13 and p = (P << z) >>> 13 per component, both 16 bits.
#. r = ``hm_recip`` of e with width 16, which approximates 2^32 / e.
#. g = (p r) >>> 15 per component.
#. M16 = min((g_re^2 + g_im^2) >> 16, 65535).

When E is zero M16 is 0. The threshold ``det_threshold`` is in the same
Q0.16 units as M16, and the arm level is ``det_threshold >> 1``.

Peak and plateau
----------------

The peak quantity is formed as

.. math::

   L(t) = x(t) - \lfloor 2951\, E(t) / 4096 \rfloor

where x is the output ``x_o`` of ``hm_cordic`` in vectoring mode with 7
stages on the 29-bit components of P (``Width`` 29, so x is 31 bits signed
and the CORDIC keeps 3 guard bits). x approximates K \|P\|, K = 1.646693
being the gain of the 7 stages, and 2951 / 4096 is 7K/16 within 0.004 %.
L is therefore K times the timing metric of a repeated block,

.. math::

   L(t) \approx K \left( |P(t)| - \rho\, \frac{E(t)}{2} \right), \qquad
   \rho = \frac{2 \cdot 2951}{4096\, K} = 0.87504

x lies between K \|P\| cos(atan 2^-6) and K \|P\|, that is within
-0.0123 % and 0 of K \|P\|, apart from the rounding of the guard bits,
which stayed within one LSB over 2.5 million random inputs of the model.
The product 2951 E is formed by shifts and adds in two clocks and delayed
to meet x, and P is registered once before the CORDIC, so L comes out with
M16 of the same vector. x is never negative, and L is 31 bits signed. L is
valid for vector t when the window is valid for t. A later vector becomes
the peak when L(t) > L_peak, a strict comparison with no margin. The
section Coarse start and its bias gives the reasons for L.

L alone cannot tell the apex from a stretch of the rising side in which it
stops growing. L grows only by the pairs that enter the window, and it
stalls where the training block is weak, or where the lagged half of the
window still holds a previous burst whose products with the new block move
\|P\| as much as the coherent growth. The entering pair tells the two sides
apart. Before the apex c(t) multiplies two copies of the same sample, so its
phase is that of P whatever the carrier offset and the channel. After the
apex it multiplies the second copy by the start of CES1 and has no fixed
phase against P. For every vector the detector therefore forms the gate
term

.. math::

   d(t) = f(t)\, m(t) - 4 \left( c_{re}(t)\, p_{re}(t) + c_{im}(t)\, p_{im}(t) \right)

where p is the normalized correlation of step 2 of the metric, 16 bits per
component and 0 when E is 0, and

.. math::

   m = \max(|p_{re}|, |p_{im}|) + \lfloor \min(|p_{re}|, |p_{im}|) / 2 \rfloor

approximates \|p\| in 16 bits unsigned. d is exact in 37 bits signed. The
gate sum D adds d over the vectors from the current peak on. It is 48 bits
signed and saturates at -2^47 and 2^47 - 1. D is negative when the entering
pairs lean along P by more than half their energy,

.. math::

   \sum \mathrm{Re}(c\, p^*) > \frac{1}{2} \sum \frac{f\, m}{2}

which holds on the rising side wherever the pairs stand above the noise,
because there Re(c p*) is close to f \|p\| / 2. After the apex the mean of
d is f m and D turns positive. The terms c(t) and f(t) are those that enter
P(t) and E(t), zero while the raw line refills, and Y, Q and the threshold
are those of the set in use that travels with vector t.

Where the pairs of a weak stretch are buried in noise, d carries no sign of
the side, and the hold must outlast the stretch. The envelope of the
training block varies over about N/(2H) samples, and a block at 2N with the
same H is the block at N interpolated, so its weak stretches are twice as
long. The hold Y is therefore max(16, N/16) vectors: 16 up to N = 256, 32
at N = 512, 64 at N = 1024 and 128 at N = 2048.

The plateau logic takes one step per vector, and the plateau length Q is 4 ``det_plateau``
vectors. At a vector whose window is not valid the state is set to raised
and run to 0, and nothing else changes. At a vector with a valid window the
first matching row applies:

=========  ================================  ==========  ===============================================
state      condition                         next        action
=========  ================================  ==========  ===============================================
idle       M16 >= threshold                  above       run = 1, peak at t, since = 0, D = d(t)
idle       M16 < threshold                   idle
above      M16 >= threshold                  see below   update run, peak, since and D, test the rule
above      M16 < threshold and run < Q       idle        ``false_alarm_o``
above      M16 < threshold and run >= Q      see below   D = D + d(t), test D and the arm level
raised     M16 < arm level                   idle
raised     M16 >= arm level                  raised
=========  ================================  ==========  ===============================================

In state above with M16 >= threshold, run is incremented first. If
L(t) > L_peak the peak moves to t, since becomes 0 and D becomes d(t).
Otherwise since is incremented and D becomes D + d(t), saturated. The
candidate rule is then tested on these updated values. If run >= Q,
since = Y and D >= 0, the candidate is raised and the state becomes
raised, otherwise the state stays above. A vector that becomes the peak
therefore never raises the candidate in its own step. run saturates at
2047 and since at Y.

In state above with M16 below the threshold and run >= Q, D becomes
D + d(t), saturated, while run, since and the peak keep their values. If
D >= 0 the candidate is raised and the state becomes raised. If D < 0 and
M16 is at or above the arm level, the metric has dipped on the rising side
of a triangle, and the state stays above without a pulse, so that the apex
can still be found. If D < 0 and M16 is below the arm level, the plateau
has ended without settling, and the state becomes idle without a
candidate or a pulse. A long coherent signal that is not a burst (a CW tone,
for example) keeps D negative while it lasts, so it raises no candidate and
no false alarm, and the detector rearms when it ends. Note that D grows
again on its falling side, where the entering pairs are no longer coherent.
When the peak last moved shortly before the end of the signal, D can reach
0 while M16 is still at or above the threshold, and one candidate is raised
there with a coarse start inside the signal.

Moving the peak to t sets the peak time to t, L_peak to L(t) and the peak
metric to M16 of vector t. The candidate carries
``coarse_start = peak time - 2N + 1`` modulo 2^24, which is the first
vector of the lagged half of the window that ends at the peak, and
``peak_metric``. A plateau gives at most one candidate, because the
detector rearms only when the metric falls below the arm level.
``armed_o`` is updated at every vector. It is high after a vector with a
valid window whose M16 is at or above the arm level, whose step
ends in state above or whose step raises the candidate, and low after any
other vector and in reset. A candidate raised in the dip row can come at a
vector whose M16 is already below the arm level, and ``armed_o`` is then
high with the candidate pulse and low from the next vector on.

Coarse start and its bias
-------------------------

The window that ends at t = s + 2N - 1 covers both copies of B exactly, s
being the burst start, and its vector is the apex. Every step away from the
apex takes a coherent pair out of the window. Before the apex the pair that
enters multiplies noise (or an earlier burst) by B, and after it the
second copy of B by the prefix of CES1.

How a step moves the peak quantity depends on how far the entering pair c,
of energy f, leans along P. Let the lean be
lambda = 2 Re(c e^(-j phi)) / f, phi being the angle of P, so that
lambda = 1 for a coherent pair and \|lambda\| <= 1 for any pair. While
\|P\| is large against \|c\|, the entering pair changes \|P\| by about
lambda f / 2 and L by about K (lambda - rho) f / 2. After the apex the pair
that leaves is coherent and lowers L by a further K (1 - rho) f' / 2, f'
being its energy. Without noise every pair before the apex is coherent, so
L grows up to the apex, and after it L falls except where the entering
pairs lean by more than rho. \|P\| and \|P\|^2 can grow wherever the lean
is positive.

The lean after the apex is accidental, but it does not average out within
the time over which the samples of B and CES1 stay alike. A band of
half-width H varies over about N/(2H) samples, so in a narrow band the lean
keeps its sign for tens of vectors. At N = 2048, CP = 512 and H = 53 the
pairs after the apex lean by 0.84 to 0.92 over the first dozen vectors, and
\|P\| climbs back to within 0.02 % of its apex value 18 vectors later. A
peak search on \|P\|^2 summed over three vectors and held by a bar of 1/N
of the peak puts the coarse start of such a burst 16 or 17 vectors late.
On the widest band the top of \|P\| is flat instead, because the last
samples of B add little, and the same search lands up to 6 vectors early.

L charges every entering pair for its energy. It is K times the metric
\|gamma\| - rho Phi of "ML Estimation of Time and Frequency Offset in OFDM
Systems" (van de Beek, Sandell and Borjesson, IEEE Transactions on Signal
Processing, 1997, Section III), with gamma = P and Phi = E/2. The paper
takes rho = SNR/(SNR + 1). In noise the expected lean of a coherent pair is
SNR/(SNR + 1), so the expected slope of L before the apex stays positive
while rho is below that, which for rho = 0.875 means above about 8.5 dB SNR
per antenna. Closer to that SNR the slope is small against the noise of L,
and the peak can land a few vectors off, most often with one antenna. The
energy falls on the early side only, so M peaks at the same point but is
flatter before it, which is why the peak search uses L and not M.

The magnitude must be close to exact, because its error follows the angle
of P. Where the entering pairs lean by 0.93 to 0.96 for several vectors
after the apex (N = 2048, CP = N/4 and H = 100 in the Results section), L
falls by only about one part in 10^4 of itself per vector, about 1.3e-5 of
\|P\|, while the angle of P drifts by up to 2.5e-4 rad per vector. The
error of the CORDIC changes by at most sin(atan 2^-6) = 0.016 times the
change of the angle, less than 4e-6 of \|P\| per vector there, so the
peak stays at the apex. A two-segment alpha-max-beta-min estimate (error
within 1.2 % of \|P\|) changes on the same bursts by up to 7e-5 of \|P\|
per vector and puts some of them 4 vectors late without noise.

Cut training block
------------------

When a new burst starts at vector x inside the second copy of an earlier
burst's training block (s + N < x < s + 2N), the windows hold at most
x - s - N coherent pairs, and the coherent part of P stops growing at
t = x. Such a block raises a candidate when its metric stays at or above
the threshold for Q vectors with the peak settled Y vectors and D >= 0,
which depends on the cut, the signal and ``det_plateau``. Its apex lies near x, so the
coarse start is near x - 2N and not near s. The Acquisition section gives
what becomes of the candidate.

The last coherent pair of the cut block has left the window at
t = x + N - 1, and the first one of the new burst enters at t = x + N. The
metric is therefore near zero between the two plateaus, below the arm
level, and the new burst raises its own candidate.

Restart and configuration
-------------------------

The detector keeps a set in use: N, the antenna mask, ``det_threshold``
and ``det_plateau``. A restart is requested in every clock in which
``det_restart_i`` is high or the active slot differs from the set in use in
any of these four fields. The request is held until a sample enters with no
vector open, that is the first sample after reset or the first sample after
one with ``vector_last``. The vector of that sample is the restart vector
r, and the set in use is loaded from the active slot in that clock. A
request in the clock of the first sample of a vector applies to that
vector, and a request in a later clock of the vector applies to the next
one. The set in use travels with every vector through the pipeline, so the
vectors before r finish with the old set and the old sums and can still
raise a candidate.

A restart refills the raw line when reset or a change of N or of the mask
has been requested since the previous restart. Let f be the latest refill
vector, where reset makes the first vector after release a refill vector.
The rules for every vector t from r on are:

#. The terms c(t) and f(t) are zero for f <= t < f + N.
#. The sums restart at r. P(t) and E(t) add the terms of the vectors from
   max(r, t - N + 1) to t, so P(r) = c(r).
#. The window is valid for t >= max(r, f + N) + N - 1. With an unchanged
   raw line the window is therefore valid from t = r + N - 1, the N-th
   vector counted from r. After a refill at r it is valid from
   t = r + 2N - 1.
#. The plateau state is not forced to idle. It is set to raised at every
   vector up to the first valid window, as the plateau rules say, and
   returns to idle at the first vector with a valid window whose M16 is
   below the arm level. A plateau that is already under way when the window
   becomes valid therefore raises no candidate.

Vectors are counted by ``time_index``, which must advance by one per vector.
After reset the detector is blind up to vector f + 2N - 1.

Reset
-----

``rst_ni`` clears the pipeline, the sums and the plateau state. While it is
low the input is ignored and ``cand_valid_o``, ``false_alarm_o`` and
``armed_o`` are low. A sample in the first clock after release is taken and
starts a vector, so the release must fall on a vector boundary of the
stream. In ``hm_top`` this holds because hm_ingress is reset by the same
signal. A plateau cut by reset raises nothing.

Latency
-------

If the last sample of vector t is on the input in clock k, the outputs that
vector t decides (``cand_valid_o``, ``false_alarm_o`` and the new level of
``armed_o``) are seen in clock k + 27. A candidate is normally raised Y
vectors after the last vector that moved the peak, which is the apex in a
burst well above the noise, so Y vectors after the apex when the plateau
is long enough by then. Where noise or the cases of the Results section
move the peak, the candidate follows it. In the candidate sweep at 10 dB
and above it came between Y - 6 and Y + 7 vectors after the apex. The gate
holds it back further only while the pairs entering after the apex still
lean along P.

Memories
--------

=================  ==================  ===========  =====================
memory             depth               width        large build
=================  ==================  ===========  =====================
raw delay line     N_max x A           16           131,072 bits
terms delay line   N_max               54           110,592 bits
=================  ==================  ===========  =====================

Both are two-port (``hm_ram_1r1w``). The raw line reads and writes each
address in the same clock, and the read returns the old word. The terms
line reads the word that leaves the window one clock before the new term
is written to the same address, as soon as the vector's last sample has
left the multipliers. The word is registered before it reaches the running
sums, because the macro's read word arrives too late in the clock to pass
through the 29-bit adders. The latency above includes this and does not
change.

In the large build both lines are deeper than the largest two-port macro of
IHP SG13G2 (1024 x 32). They are kept as two-port memories, and the
synthesis view of the RAM wrapper banks them by address and slices them by
width. The raw line takes eight 1024 x 16 macros and the terms line four
1024 x 32 macros, about 2.3 mm\ :sup:`2` in all by the macro areas in the
wrapper's table. A single-port layout with two samples or two terms per
word, read and written in alternate clocks, would fit 1024 x 32 and
1024 x 64 single-port macros in about half that area. It was not chosen,
because it needs a write buffer and a read-ahead on both lines and changes
the pipeline timing that the detector model follows. The small build
(N_max = 512) needs no banking by address.

Results
-------

Coarse-start error with N = 512, 4 antennas, 10 dB SNR per antenna in AWGN,
carrier offsets drawn uniformly from [-N/4, N/4), a threshold of 26214
(0.4) and a plateau length of 16 (64 vectors), measured on the RTL over
1,000 bursts by the detector unit test ``test_detect_large`` (``make
test``, fixed seed).

=====================================  ============================
quantity                               value
=====================================  ============================
bursts detected                        1,000 of 1,000
false alarms, extra candidates         0, 0
error histogram (vectors: bursts)      -1: 50, 0: 897, 1: 51, 2: 2
mean error                             +0.005 vectors
largest \|error\|                      2 vectors
within W = 8 (\|error\| <= 3)           1,000 (100 %)
within W = 16 (\|error\| <= 7)          1,000 (100 %)
=====================================  ============================

The unit tests also run trains in which the lean after the apex or the flat
top mislead a search on \|P\|^2 (N = 2048 with CP = 512 and H = 53 at
30 dB, one symbol period apart, the widest band at N = 2048 and 32 dB, and
N = 1024 with CP = 183 and H = 123 on one antenna back to back), and one
in which they mislead an alpha-max-beta-min magnitude (N = 2048 with
CP = 512 and H = 100 on four antennas without noise, one symbol period
apart). Every coarse start lies within 3 vectors of its burst, and the
candidates equal the model's.

The candidate rule was checked across the legal bands on the detector
model with the candidate sweep beside the detector unit tests
(``dv/tests/unit/detect/candidate_sweep.py``, run by hand with three
workers and not part of ``make test``). The sweep sends trains of QPSK
bursts with two pilot pairs at the band edges, at 10, 20 and 35 dB SNR on
one, two and four antennas, with carrier offsets drawn over the acquisition
range. The bursts are either apart, with N + N/8 to 2N vectors of noise
between them, or close, each starting 0 to N vectors after the last sample
of the one before. The error is that of ``coarse_start`` against the burst
start. The samples go to the detector without the ingress DC removal,
which does not change AWGN bursts.

The first run has CP = N/8. H runs over 32 to 36, 40, 48, 100, 200 and the
widest band at N = 128 to 512 where legal, and over 32 to 36, 40, 43, 44,
48, 52, 53, 60, 100, 200 and the widest band at N = 1024 and 2048. Each
case has two trains of 8 bursts at N = 1024 and 2048 (the defaults of the
script) and three of 12 at N = 128 to 512 (``--sizes 7 8 9 --seeds 3
--bursts 12 --halves 32 33 34 35 36 40 48 100 200 0``).

=====  ========  =================  =================  ================  ====================
N      bursts    more than 3 off    more than 7 off    largest error     most vectors after
                                                                         apex
=====  ========  =================  =================  ================  ====================
128    5,184     0                  0                  2                 18
256    5,832     2                  0                  4                 20
512    6,480     2                  0                  6                 38
1024   4,320     1                  0                  4                 68
2048   4,320     16                 0                  6                 134
=====  ========  =================  =================  ================  ====================

The second run is at N = 2048 with CP = N/4 (``--sizes 11 --prefix 4
--halves 32 44 53 60 100 0 --gaps apart close symbol --snr 10 20 35 inf``),
with H = 32, 44, 53, 60, 100 and the widest band, the bursts apart, close
or one symbol period apart (N + CP vectors of noise), and at 10, 20 and
35 dB and without noise, in two trains of 8 bursts per case.

=====  ================  ========  =================  =================  ================
H      SNR               bursts    more than 3 off    more than 7 off    largest error
=====  ================  ========  =================  =================  ================
32     every SNR         576       0                  0                  0
44     every SNR         576       0                  0                  0
53     every SNR         576       0                  0                  0
60     every SNR         576       0                  0                  1
100    20 dB and above   432       0                  0                  3
100    10 dB             144       20                 0                  6
895    20 dB and above   432       0                  0                  2
895    10 dB             144       41                 0                  7
=====  ================  ========  =================  =================  ================

At 20 dB and above and without noise, every coarse start of both runs lies
within 3 vectors of its burst, so every burst falls inside a window of
W = 8. At 10 dB no coarse start is more than 7 vectors off, so W = 16
holds every burst, and W = 8 misses the bursts below, where the slope of L
is small against its noise (section Coarse start and its bias). They are
in the widest band at N = 2048, at H = 100 with CP = N/4, and in narrow
bands with one or two antennas.

===  =====  =====  ========  ========  =================  ================
run  N      H      antennas  bursts    more than 3 off    largest error
===  =====  =====  ========  ========  =================  ================
1    256    36     1         72        2                  4
1    512    36     1         72        2                  6
1    1024   36     1         32        1                  4
1    2048   200    1         32        1                  4
1    2048   200    2         32        1                  4
1    2048   895    1         32        10                 6
1    2048   895    2         32        3                  6
1    2048   895    4         32        1                  4
2    2048   100    1         48        10                 6
2    2048   100    2         48        7                  4
2    2048   100    4         48        3                  4
2    2048   895    1         48        22                 7
2    2048   895    2         48        10                 6
2    2048   895    4         48        9                  5
===  =====  =====  ========  ========  =================  ================
