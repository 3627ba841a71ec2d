Equalizer
=========

hm_eq combines the antennas of every data frame by maximal ratio, divides
by the combined channel gain, and stores the result in a symbol buffer that
also undoes the FFT's bit-reversed order. Once hm_track has sent the
correction for a symbol, the buffer is read in subcarrier order, the common
phase and the sampling-offset ramp are removed, and every data subcarrier
is handed to hm_demap with its reliability. The combined pilots go to
hm_track as soon as a frame's last bin has been combined.

The unit takes one bin beat per clock and never stalls its input. Output
backpressure reaches the frame scheduler through the symbol-buffer credits.

Inputs from hm_chest
--------------------

hm_chest keeps two banks. A data frame uses the bank whose ``bank_valid``
is set and whose ``bank_burst`` and ``bank_replay`` match the frame's
descriptor. The scheduler starts a data frame only when that bank is ready.

You read the estimate with ``ch_rd_valid_o``, ``ch_rd_bank_o`` and
``ch_rd_bin_o`` (natural bin index). Exactly 2 clocks later
``ch_rd_data_i[a]`` holds ``{re, im}`` of H_a for every antenna a, each
a signed 16-bit value.

The estimate of antenna a in a bank comes with the block exponent
``bank_exp_i[bank][a]`` (e_c) and the noise variance
``noise_var_i[bank][a]``. hm_eq relies on these scales:

* For a frame at the same exponent, Y_a(k) = 4 H_a(k) x(k) + noise, where
  Y is the 18-bit bin and x the unit-energy constellation point. The
  estimate therefore keeps the top 16 of 18 bin bits.
* The noise variance is E|n|^2 of the noise on Y_a(k)/4 at exponent e_c, in
  H LSBs squared. It is coded as a small float, with exponent E in bits
  [15:11] and mantissa M in bits [10:0], so sigma_a^2 = M 2^E. A mantissa of
  0 is taken as 1.

Weights
-------

When a bank is ready, hm_eq computes 1/sigma_a^2 once for each antenna of
that bank. The 16-bit value d = M << 5 is normalized (hm_normalize, z
leading zeros), and the reciprocal q_w = recip(d << z) comes from hm_recip
with Width 16, so q_w / 2^16 is in (1, 2]. Then

.. math::

   1/\sigma_a^2 \approx q_w \, 2^{-16-w}, \qquad w = 11 + E - z

with w from 1 to 42. The weights are kept until the bank is no longer
ready.

Combining
---------

Beats of one bin (its antennas) are consecutive. Only antennas whose bit is
set in the descriptor's ``ant_use`` contribute. The lane of a dropped
antenna (set in ``ant_frame`` but not in ``ant_use``) still arrives and is
ignored. For each contributing beat,
with e_d the frame's exponent of that antenna and delta = e_d - e_c (from
-15 to 15), all products are exact and every shift is arithmetic:

#. P = Y H* (35-bit complex) and E = \|H\|^2 (31-bit).
#. D_a = floor(E q_w / 2^(w + 4)), kept in 43 bits without saturation.
#. Z_a = floor(P q_w / 2^s) with s = w + 6 - delta. When s is negative the
   product is shifted left by -s instead. Both parts are saturated to
   [-2^35, 2^35 - 1].
#. Z = sum of Z_a (38-bit) and D = sum of D_a (45-bit) over the bin.

Because E <= 2^31, q_w < 2^17 and w >= 1, every D_a is below 2^43 and D
below 2^45, so D is never saturated. Z_a is saturated only when a part
reaches 2^35. Without noise a part of Z_a is the part of x times D_a, so
this needs a post-combining SNR of the antenna of at least 2^23 / \|x\|
per part, 68.6 dB for the outer points of 256-QAM (1.15). Above that bound
Z is clipped while D stays exact, and x shrinks.

Z and D carry 12 fraction bits. D is the post-combining SNR of the bin, and
Z / D is the estimate of x. The combiner uses the zero-forcing form x = Z/D
with reliability D rather than the MMSE form Z/(D + 1), because the noise
variance of Z/D is exactly 1/D and the LLR then scales with D alone. The
MMSE form would shrink the constellation by D/(D + 1).

Division
--------

Each bin is divided by its own D through a pipelined Newton reciprocal:

#. If D = 0, the result is x = 0 and the reliability is 0.
#. z_D is the number of leading zeros of D as a 45-bit value, n = D << z_D,
   and d = n >> 29 (16 bits, top bit set).
#. q = recip(d), the hm_recip output for Width 16 (17 bits).
#. Zt = floor(Z 2^z_D / 2^29), saturated to [-2^20, 2^20 - 1]. The shift
   follows the width of D, so Zt is Z on the scale of d whatever the size
   of D.
#. x = (Zt q + 2^19) >> 20 for the real and imaginary parts, with an
   arithmetic shift (round half up), saturated to 16 bits. The format is
   Q3.12 (1.0 = 4096).
#. The reliability is r = min(65535, floor(D / 2^8)), unsigned with 4
   fraction bits.

Symbol buffer
-------------

The buffer has 5 slots of N_max entries, one for each credit of the
scheduler (``HmSymbolCredits`` + ``HmReplayCredits``), and one 48-bit
entry ``{x_re, x_im, r}`` per bin at address slot N_max + bin. Each data
frame takes the lowest free slot when its descriptor arrives and joins the
readout order of its context (live or replay). A slot is freed, and a
credit is returned, when:

* the last beat of its record has been handed to hm_demap,
* its frame has emit = 0, its correction has arrived and every earlier slot
  of its context has been read out or freed,
* its frame was discarded, its last bin has passed, any correction owed
  for it has arrived and every earlier slot of its context has been read
  out or freed.

A slot of one context never waits for a slot of the other to be freed.
Because discarded slots are freed in readout order too, a discarded frame
queued behind a record that waits for the output keeps its credit until
that record has left. A live data frame beyond a cut that the input ring
stops, or that the transform cancels at its output, never arrives here,
and the scheduler takes its credit back itself (FFT section, Dropped frames
and Cancelled frames).

A channel-estimation frame returns its credit when its last bin has passed
the input register, without taking a slot. A frame of kind close is treated
the same way.

Every returned credit is one ``credit_o`` pulse, and ``credit_replay_o``
is high beside it when the frame that held the credit had ``replay`` set
in its descriptor. Credits that come back in the same clock leave one per
clock, live credits first, so no credit is lost or changes context.

At most five frames are ever in the unit, three live and two replay,
because every frame holds a credit. A data frame that arrives with no free
slot is an error, which an assertion reports.

The buffer is one ``hm_ram_1r1w`` of 5 N_max words of 48 bits (10,240 x 48
in the large build, 2,560 x 48 in the small one, about 492 and 123 kbit).
The combiner writes it and the readout reads it in the same clock when
they meet. The read word is registered before it is used (Latency), and a
slot is never written while it is being read, because a slot is allocated
only with a credit and freed only after its readout.

The RAM wrapper tiles the buffer with two-port macros of 1,024 x 16, 30 in
the large build and 9 in the small one (4.65 mm2 and 1.40 mm2 of macro
area). The fifth slot costs 6 and 3 of these macros (0.93 mm2 and
0.47 mm2), about 2% of the area of either build. hm_eq of the large build,
synthesized alone with ``make -C syn synth-units UNITS=hm_eq``, has 30
such macros and 7.24 mm2 in all, against 6.27 mm2 with four slots. The
small-build figures come from the wrapper's macro table and were not
synthesized.

Pilots
------

Pair i lies on subcarriers k_i and k_i + 1, where k_i is pilot bin i of the
frame's configuration as an 11-bit two's complement number. As the combined
values of a frame appear, x of bin k_i mod N and of bin (k_i + 1) mod N is
kept in a register file. Two register files alternate between frames.

After the frame's last bin has been combined, the unit sends P beats, one
per clock, pairs in ascending index. The first beat carries ``first`` and
``pilot_desc_o`` (the frame's descriptor), the last carries ``last``. Each
value is exactly the x of its bin from step 5 under Division (0 when D = 0),
the same integer that is written into the symbol buffer. No phase or ramp
correction and no further scaling is applied, because hm_track refers every
pair to the ramp that it predicts for the symbol itself (Pilot tracker,
Predicted ramp). A frame that is discarded
before its last bin sends no pilots. Every other data frame sends them, and
hm_eq then expects exactly one correction for it. Corrections arrive in the
order in which the pilots left.

Readout and correction
----------------------

A slot is ready when its correction has arrived, and each context reads its
ready slots in frame order. Whenever the readout is free to start a record,
it takes an abort record that is due first (Cuts and abort records), then
the oldest ready live slot, and only when no live slot is ready the oldest
ready replay slot. A record is never interrupted, so a live slot that
becomes ready waits at most for the rest of the one replay record being read
at that time, and never for a replay record that has not started. The
readout sends a header beat, then visits k from -H
to H in ascending order at one bin per clock, skipping DC and the 2P pilot
subcarriers, and closes with an end mark, so a symbol costs 2H + 3 clocks
when the output is not held.

The correction carries the phasor c = (``cpe_cos``, ``cpe_sin``) in Q1.14,
by which the unit multiplies, and ``slope``, signed, in units of 2^-18 turn
per subcarrier. For every subcarrier k:

#. c' = (c 19898 + 2^14) >> 15 per part, once per symbol. 19898 is
   round(2^15 / K) for the gain K of a 16-stage CORDIC, so the rotation
   below returns a phasor of magnitude 1.
#. The angle is theta = wrap32(-(slope k) 2^14), in 2^-32 turn.
#. The phasor p (18-bit parts) is the hm_cordic rotation of c' by theta,
   with Width 16 and 16 stages.
#. The output is the hm_cmult product x p with Shift 14 and 16-bit output
   (round half up, saturate), in Q3.12.

The reliability r is passed on unchanged.

Records
-------

Records are ``hm_eq_rec_t`` beats on a valid and ready stream. A record is
one header beat (``header`` = 1) and one beat per data subcarrier, with
``last`` on the final beat. The header carries:

==========  ============================================================
field       value
==========  ============================================================
burst_id    descriptor burst id
symbol      descriptor data-symbol index
tag         tag of the frame's configuration slot
snr         ``snr`` of the symbol's correction
first       symbol 0
last        descriptor ``last_symbol``
abort       0
fallback    descriptor ``fallback``
ant_drop    ``ant_use`` differs from the slot's antenna mask
==========  ============================================================

Every beat also carries the slot's modulation. Records of one burst leave
in symbol order, and records of bursts in the same context leave in frame
order. A replay and a live burst interleave only at record boundaries, in
the order that the readout rule above gives, so a live record can leave
ahead of a replay record whose frame came first.

``burst_done_o`` pulses once per burst, in the cycle in which the final
record of the burst (a whole record with the last flag, or an abort record)
is handed to hm_demap. Beside it you find:

=======================  ====================================================
output                   value
=======================  ====================================================
``burst_done_id_o``      burst id
``burst_done_replay_o``   context of the final record
``burst_done_slot_o``    configuration slot of the burst's frame descriptors
``burst_done_snr_o``     ``snr`` of the final record. For an abort record it
                         is the ``snr`` of the last whole record of the burst
                         handed on before it, in either context, and 0 when
                         none is valid or no such record left.
=======================  ====================================================

Cuts and abort records
----------------------

A cut from hm_ctrl names a burst, its last valid data symbol, or that none
is valid. From the cycle after the cut, every data frame of that burst, in
either context, whose symbol is beyond the last valid one (or every data
frame when none is valid) is discarded wherever it is: in the input, in the
combiner, in a slot waiting for its correction or its readout, and in a
slot whose record is being read out. A later cut of the same burst replaces
the earlier one, unless the earlier one still waits for its abort record
and keeps no more symbols than the later one. The later cut is then
ignored, so a symbol that one cut removed never comes back. A stored burst
can be cut twice, in its live pass and when its replay times out, and
without this rule its abort record could wait for a record that never
comes. When the later cut keeps fewer symbols and the abort record of the
earlier cut was already due, the new entry is due at once. The records of a
burst are issued in symbol order, so the record of the new last valid symbol
has been issued, although another burst may have issued a record in that
context since.

A record of a discarded slot that is already in the readout pipeline or the
output buffer is removed at the head of the output buffer, one beat per
clock, without being offered to hm_demap. The outcome depends on how much
of the record had been offered (``rec_valid_o`` high) when the cut took
effect:

* Nothing offered. The record never leaves.
* Header or some beats offered. Those beats are handed on, because the
  record stream never withdraws a valid beat, and the rest of the record is
  removed, so the record ends without its last beat. The abort record
  follows it, and the decoder discards the cut record when it sees that
  header before the last beat.
* The whole record handed on before the cut. The record cannot be recalled.
  The abort record still names the last valid symbol, so the decoder can
  drop it.

hm_ctrl raises a preemption cut only when the new burst locks, about two
training blocks after the new burst's start, so records of symbols beyond
the last valid one can have left in full before the cut arrives. The unit
cannot prevent this.

The burst is then closed by a header-only abort record: ``header`` and
``last`` on one beat, abort = 1, symbol = last valid (0 when none is
valid), and first = 1 exactly when none is valid. hm_demap maps an abort
record with first set to the none-valid bit of the output header. The
abort record leaves after the record of the last valid symbol, in
whichever context carries that burst's records, or at once when none is
valid or that record has already been issued to the readout. A block-mode
burst cut in its live pass is therefore closed after its replay reaches
the last valid symbol.

A cut is ignored once the abort record of its burst has entered the
readout, or once the burst's final record has been handed on, so every
burst gets at most one abort record and one ``burst_done_o`` pulse. This
includes a cut in the clock in which the abort record enters the readout
or the final record is handed on. hm_ctrl cuts a burst again when a
preemption keeps fewer symbols than an earlier cut or a replay abort
(Control unit section, Burst end and cuts), and that cut can arrive after
the abort record of the earlier cut has entered the readout but before it
is handed on. The abort record then names the earlier cut's last valid
symbol, and the records up to that symbol leave whole, because every one
of them was issued to the readout ahead of the abort record. Only the
symbols beyond the earlier cut are dropped.

``cut_ignored_o`` is high for one clock, the clock after ``cut_valid_i``,
when the cut changes nothing that leaves the unit. That is a cut that is
ignored by the rule above, or a later cut that keeps at least as many
symbols as a pending entry of its burst. hm_ctrl counts a cut only when
this report stays low, so its counters and last-burst values describe the
cut that closes the burst. The report is decided from the table in the
clock of the cut and needs no stall.

The abort record takes its tag, and ``burst_done_slot_o`` its slot, from
``cut_slot_i``, which hm_ctrl sends beside every cut. The active slot
cannot stand in for it, because a set of the same geometry can become
active between a stored burst's live pass and the timeout of its replay.

The cut is kept in a table until a live CES1 frame with the same burst id
arrives, or until its entry is needed for a newer cut. An entry is pending
from the cut until its abort record enters the readout, and closing from
then until its burst raises ``burst_done_o``. A closing entry is neither
replaced nor retired, and a cut of its burst is ignored. Every pending or
closing entry belongs to a different burst that has not yet raised
``burst_done_o``, that is an open burst of hm_ctrl, and hm_ctrl keeps at
most ``HmMaxOpenBursts`` (8) bursts open, so at most 8 entries are pending
or closing. The table has 14 entries. The 6 spare entries keep finished
cuts for frames of the burst that are still in flight, of which there are
at most 5, one per credit. A new cut replaces the first entry that is
neither pending nor closing, searching from the one after the entry last
replaced, so the oldest finished cuts go first. The unit test cuts 8
bursts behind a held output twice over and checks that every abort record
leaves once.

Assertions check that a burst id issues at most one abort record and
raises ``burst_done_o`` at most once per admission, and that every pending
entry whose burst has issued a record at or beyond its last valid symbol is
due. The unit sees an admission as the live CES1 frame of the id. A burst
whose CES1 frame was dropped reaches the unit only through its cut, so the
checks also forget an id whenever a frame, a cut or a burst end names the
id 128 away.

hm_chest bank release
---------------------

``bank_release_o[b]`` pulses once per burst when the last data frame of the
burst that holds bank b has passed the input of the combiner, or has been
discarded. After a cut the last frame is the last valid one. The release is
immediate when that frame has already passed or none is valid. A frame
that finds no bank, because its burst's bank was already freed at a cut,
releases nothing, so the other bank stays with whichever burst holds it.

The release after a last frame comes exactly 2 clocks after the frame's
last beat at the input ports, when that beat reaches the combiner. The
estimate of the frame's last bin is read in the clock of its first beat and
returns 2 clocks later, so with one antenna per bin the read would still be
in flight at an earlier release, and hm_chest may then free the bank
before the word is taken.

Latency
-------

The combiner path from a bin beat at the input ports to its buffer write is
a fixed pipeline of about 28 clocks, and the pilots of a frame follow its
last combined bin at once. The readout path from a token to the output
buffer is 41 clocks (ramp multiplier, 16-stage CORDIC, complex multiplier).
These figures follow from the pipeline structure and have not yet been
measured by a test.

The readout runs ahead of the output into a 48-entry buffer, so it keeps
one beat per clock while hm_demap takes one. The symbol buffer is read 35
clocks after the token, when the phasor for that subcarrier is nearly
ready, so only the 13-bit address travels down the CORDIC pipeline and not
the 48-bit entry. The read word is registered once before the complex
multiplier.

Credits
-------

A credit comes back when the record of its frame has been handed on, so
the credit round trip is the time from the start of a frame at the
scheduler to the last beat of its record. With the FFT modelled as
delivering the first bin one frame span (4N clocks at n_act = 4) after the
frame starts, a track latency of 40 clocks, H = 0.4N and the output always
ready, the unit test measures:

===============================  ==============  ==============
figure                           large build     small build
===============================  ==============  ==============
N, CP, n_act                     2048, 128, 4    512, 32, 2
symbol period 4(N + CP)          8,704           2,176
credit round trip                18,146          2,580
period three credits allow       6,049           860
budget (2F + N + 130) / 3        6,187           896
period two credits would allow   9,073           1,290
===============================  ==============  ==============

At full load a frame starts every symbol period and never waits for a
credit. Two credits would not keep up with the symbol rate in the large
build. Live frames have three credits and slots of their own and replay
frames two (FFT section, Credits), and a live record is never queued
behind a replay record, so the live figures above do not change when a
replay runs. With the output taking one beat in two, a live record that
waits for one replay record has a round trip of 2F + 4K + P + 6 clocks
(Data movement section, Latency, for P), which is 1,118 clocks at N = 128,
CP = 8 and two antennas, against the 3T = 1,632 clocks that three credits
allow.

Error bound
-----------

The intended bounds are: the fixed-point x before the correction within
2 LSB of the float value Z/D of the same integer Z and D for \|x\| < 4,
and the corrected output, with \|c\| = 1, within 4 LSB of the float product
x c exp(-j 2 pi slope k 2^-18). The unit test checks the bit-exact
reference only. A comparison against float has not been run yet.

Ports
-----

A is ``Build.num_antennas``.

========================  ===  ===========================  ==============================================
port                      dir  width                        meaning
========================  ===  ===========================  ==============================================
``clk_i``                 in   1                            clock
``rst_ni``                in   1                            asynchronous reset, active low
``cfg_slots_i``           in   ``hm_cfg_slots_t``           committed configuration slots
``bin_valid_i``           in   1                            bin beat valid
``bin_i``                 in   ``bin_t``                    bin beat
``desc_valid_i``          in   1                            descriptor beside the first beat
``desc_i``                in   ``desc_t``                   frame descriptor
``bank_valid_i``          in   2                            bank holds a burst
``bank_ready_i``          in   2                            bank estimate complete
``bank_burst_i``          in   2 x 8                        burst id per bank
``bank_replay_i``         in   2                            context per bank
``bank_exp_i``            in   2 x A x 4                    estimate exponent per bank and antenna
``noise_var_i``           in   2 x A x 16                   noise variance per bank and antenna
``bank_release_o``        out  2                            bank no longer needed
``ch_rd_valid_o``         out  1                            channel read
``ch_rd_bank_o``          out  1                            bank read
``ch_rd_bin_o``           out  11                           natural bin index
``ch_rd_data_i``          in   A x 32                       ``{re, im}`` per antenna, 2 clocks after
``pilot_valid_o``         out  1                            pilot beat valid
``pilot_o``               out  ``pilot_t``                  combined pilot pair
``pilot_desc_valid_o``    out  1                            descriptor beside the first pilot beat
``pilot_desc_o``          out  ``desc_t``                   descriptor of the frame
``corr_valid_i``          in   1                            correction valid
``corr_i``                in   ``corr_t``                   correction for the next symbol
``cut_valid_i``           in   1                            cut valid
``cut_i``                 in   ``cut_t``                    cut
``cut_slot_i``            in   2                            configuration slot of the cut's burst
``cut_ignored_o``         out  1                            the cut of the clock before changed nothing
``credit_o``              out  1                            one symbol-buffer credit returned
``credit_replay_o``       out  1                            the credit was held by a replay frame
``rec_valid_o``           out  1                            record beat valid
``rec_ready_i``           in   1                            record beat ready
``rec_o``                 out  ``rec_t``                    record beat
``burst_done_o``          out  1                            final record of a burst handed on
``burst_done_id_o``       out  8                            its burst id
``burst_done_replay_o``   out  1                            its context
``burst_done_slot_o``     out  2                            its configuration slot
``burst_done_snr_o``      out  8                            SNR of its final record, see Records
========================  ===  ===========================  ==============================================
