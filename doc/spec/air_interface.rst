Air interface
=============

This section defines the bursts that the receiver expects. The testbench's
transmitter builds them from these rules, and the receiver depends on them
wherever it uses a known value (channel-estimation symbols, pilots,
constellations).

Conventions
-----------

Sample time is counted in sample vectors. One sample vector holds one sample
of every active antenna for one time index, and at 24 Msps a vector arrives
every four clocks (the sample period R). Every sample carries a 24-bit time
index that counts vectors and wraps.

The FFT size is N, from 128 to the build's largest, and the cyclic prefix is
CP samples, any integer from N/16 to N/4. Subcarrier k runs from -N/2 to
N/2-1 and sits in FFT bin k mod N. The occupied band is 1 <= \|k\| <= H,
where H is the configured occupied half-width (32 <= H <= N/2 - N/16 - 1).
DC and the guard bins carry nothing.

The carrier offset epsilon is measured in subcarrier spacings of N. A
received sample is r(t) = s(t) exp(j 2 pi epsilon t / N) plus noise, so the
receiver must derotate by exp(-j 2 pi epsilon t / N). The frequency word is
the two's complement 32-bit value F = round(epsilon / N * 2^32), the phase
advance per sample in units of 2^-32 turn.

Burst layout
------------

A burst is, in time order:

#. the training block B of N samples, with no prefix,
#. a second, identical copy of B,
#. CES1, a channel-estimation symbol with a prefix of CP samples,
#. CES2, identical to CES1, with its prefix,
#. S data symbols (S from 1 to 1023), each with a prefix of CP samples.

The burst start is the time index of the first sample of the first copy of B.
Timing errors are counted from it. CES1's useful part therefore begins at
start + 2N + CP, and symbol m of the burst (m = 0 for CES1, 1 for CES2, 2 for
the first data symbol) has its useful part at start + 2N + m(N + CP) + CP.

Every prefix is the last CP samples of its symbol's useful part. The
transmitter scales each symbol to the same mean power.

Training block
--------------

B is time-symmetric, B(N-1-n) = B(n), the inverse repeat of the letter
"Frequency Offset Estimation With Fast Acquisition in OFDM System". It is
built from coefficients C(k) on the occupied band with C(-k) = C(k):

.. math::

   B(n) = \sum_{1 \le |k| \le H} C(k)\, e^{j 2\pi k (n - (N-1)/2) / N}

which is real-symmetric about the half-integer point (N-1)/2 for any C with
C(-k) = C(k). The C(k) for k = 1 .. H are QPSK values ((1 - 2a) + j(1 - 2b)) /
sqrt(2), with bits a and b taken in that order from the training sequence
below, k ascending. The receiver never needs B itself, only its symmetry.

The pair [B B] has three centres of symmetry, each copy's centre and the
junction between them, N/2 samples apart. The receiver's coarse timing must
be better than N/4 to choose the right one.

Pseudo-random sequences
-----------------------

Every sequence below comes from one 7-bit generator. Its state s starts at
all ones. Each step computes f = s[6] xor s[3], shifts s left by one with f
entering at bit 0, and outputs f. The first outputs from the all-ones state
are 0, 0, 0, 0, 1, 1, 1, 0.

* The training sequence starts from a fresh generator.
* The CES sequence starts from a fresh generator. CES bin k, for k from -H to
  H with 0 skipped and in ascending order, takes the next output c and
  carries the real value 1 - 2c.
* The pilot polarity of data symbol d (d = 0 for the first data symbol) is
  p(d) = 1 - 2q(d), where q(d) is output number d of a fresh generator.

Data symbols and pilots
-----------------------

The configuration lists P pilot pairs (2 to 16) by their lower subcarrier
k_i. Pair i occupies subcarriers k_i and k_i + 1 and carries +p(d) on k_i and
-p(d) on k_i + 1 in data symbol d. Both subcarriers of every pair lie inside
the occupied band, off DC, and no two pairs overlap (the validator rejects
any other map).

Every other occupied subcarrier carries one data constellation point. The
data subcarriers of a symbol are numbered in ascending order of k from -H to
H, skipping DC and the pilots. That order is also the order of the LLR beats
in the output record.

Constellations
--------------

Every constellation is Gray-coded per axis. A symbol carries b bits (1, 2, 4,
6 or 8 for BPSK, QPSK, 16-, 64- and 256-QAM). BPSK puts its bit on the
in-phase axis and nothing on the quadrature axis. The other modulations put
the first b/2 bits on the in-phase axis and the last b/2 on the quadrature
axis. On an axis of L = 2^m levels, the level index i from 0 (most positive)
to L - 1 (most negative) carries the m bits of the Gray code i xor (i >> 1),
most significant bit first, and has the amplitude L - 1 - 2i. A zero bit
therefore pulls the first bit of every axis towards the positive side.

The points are scaled to unit mean energy by the factors below.

===========  =====  =============
modulation   bits   scale
===========  =====  =============
BPSK         1      1
QPSK         2      1/sqrt(2)
16-QAM       4      1/sqrt(10)
64-QAM       6      1/sqrt(42)
256-QAM      8      1/sqrt(170)
===========  =====  =============

Acquisition range
-----------------

The training block cannot tell epsilon from epsilon + N/2, so acquisition
reports an offset in [-N/4, N/4). An offset within 0.5 subcarrier of either
edge can be reported at the other edge with the wrong sign of N/2. The
guaranteed range is therefore [-N/4 + 0.5, N/4 - 0.5], and the edge corner
case is tested at N/4 - 0.5.
