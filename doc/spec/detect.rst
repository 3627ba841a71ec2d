Detector
========

hm_detect correlates the sample stream with itself at a lag of N vectors
over a window of N vectors, sums over the antennas and normalizes by the
energy of the same samples. A metric above the threshold for long enough
raises a burst candidate whose coarse start is the peak of the correlation
magnitude. The detector runs without pause and never stalls its input.

Ports
-----

=====================  ==========  ======  ===============================================
port                   width       dir     meaning
=====================  ==========  ======  ===============================================
``cfg_slots_i``        slots       in      configuration slots
``active_slot_i``      2           in      slot whose N, ant_mask and detection fields apply
``det_restart_i``      1           in      pulse, restart the window sums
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

The metric is M = 4 |P|^2 / E^2, which lies in [0, 1] by the Cauchy-Schwarz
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

The peak quantity is the full-precision A(t) = P_re(t)^2 + P_im(t)^2, which
depends only on the signal and not on the normalization. Each vector with
a valid window passes these rules, with L = 4 ``det_plateau`` vectors and a
hold of 16 vectors:

=========  ================================  ==========  ===============================================
state      condition                         next        action
=========  ================================  ==========  ===============================================
idle       M16 >= threshold                  above       run = 1, peak = A, peak time = t, since = 0
above      M16 >= threshold                  above       run + 1, a strictly larger A becomes the peak
                                                         (since = 0), otherwise since + 1
above      run >= L and since >= 16          raised      candidate
above      M16 < threshold and run >= L      raised      candidate
above      M16 < threshold and run < L       idle        ``false_alarm_o``
raised     M16 < arm level                   idle
=========  ================================  ==========  ===============================================

run and since saturate. The candidate carries
``coarse_start = peak time - (2N - 1)`` modulo 2^24 and ``peak_metric`` =
M16 of the peak vector. A plateau gives at most one candidate, because the
detector rearms only when the metric falls below the arm level.
``armed_o`` is high while M16 is at or above the arm level or the state is
above.

Coarse start and its bias
-------------------------

The window that ends at t = s + 2N - 1 covers both copies of B exactly, s
being the burst start. Moving it d vectors earlier replaces d coherent
pairs with pairs of noise and B, and moving it later replaces d pairs with
pairs of B and the prefix of CES1. Either way |P| falls by d times the
signal power, so without noise |P| is a symmetric triangle with its apex at
the burst start. With noise the estimate skews late, because the pairs that
enter on the late side multiply two signal samples and fluctuate more than
the signal-by-noise pairs on the early side. The time-symmetric halves
of B do not matter, because the lag is a whole copy. The energy falls on
the early side only, so M peaks at the same point but is flatter before it,
which is why the peak search uses A and not M. Noise makes the apex wander
by a few vectors. The measured error, including this skew, is in the
results table.

Restart and configuration
-------------------------

N and the antenna mask are latched from the active slot. The sums restart on
``det_restart_i`` and also when N or the mask in the active slot differs
from the latched pair. A restart clears P and E, returns the state to idle
and invalidates the window. If N and the mask are unchanged and the raw
delay line was full, the window becomes valid after N vectors. Otherwise
the raw line refills for N vectors, during which zero terms are written,
and the window becomes valid N vectors later. Reset acts like a restart
with an empty raw line. The threshold and plateau length are read from the
active slot at every vector.

A restart never drops a candidate that was already raised. While the window
is invalid the plateau logic is held in the raised state, so a plateau that
is already under way when the window becomes valid cannot raise a candidate
from a truncated peak. After reset the detector is therefore blind for about
2N vectors.

Latency
-------

A candidate or false alarm pulses 27 clocks after the last sample of the
vector that decides it enters. A candidate is raised at most 16 vectors after the
apex of the triangle when the plateau is long enough by then.

Memories
--------

=================  ==================  ===========  =====================
memory             depth               width        large build
=================  ==================  ===========  =====================
raw delay line     N_max x A           16           131,072 bits
terms delay line   N_max               54           110,592 bits
=================  ==================  ===========  =====================

Both are two-port (``hm_ram_1r1w``). Each address is read and written in
the same clock, and the read returns the old word.

Results
-------

Coarse-start error with N = 512, 4 antennas, 10 dB SNR per antenna in AWGN,
carrier offsets drawn uniformly from [-N/4, N/4), a threshold of 26214
(0.4) and a plateau length of 16 (64 vectors), measured on the RTL over
1,000 bursts by the detector unit test (fixed seed).

=====================================  ============================
quantity                               value
=====================================  ============================
bursts detected                        1,000 of 1,000
false alarms, extra candidates         0, 0
error histogram (vectors: bursts)      -1: 2, 0: 738, 1: 239, 2: 17,
                                       3: 2, 4: 1, 5: 1
mean error                             +0.29 vectors
99.9 % of \|error\| within           5 vectors
within W = 16 (\|error\| <= 7)        1,000 (100 %)
within W = 8 (\|error\| <= 3)         998 (99.8 %)
=====================================  ============================

The estimator meets the window requirement for W = 12 and W = 16 but not
for W = 8, where it reaches 99.8 % instead of 99.9 %. The unit test keeps
the W = 8 check as an expected failure.
