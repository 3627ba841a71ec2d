Control unit
============

hm_ctrl holds the register file, the shadow configuration and its
validator, the four configuration slots, the burst sequencer, the counters
and the interrupt. Everything it does is visible at the APB port and is
specified in the interface document. This section gives the rules behind
the sequencer and the slots that the other units and the models depend on.

The unit has two reset domains. The block reset (``rst_n``) clears
everything. The APB reset is ``presetn`` synchronized to ``clk`` on both
edges and combined with the block reset. It clears only the APB slave, the
shadow configuration, the interrupt enables and the interrupt status.

Configuration slots
-------------------

There are four slots, each holding one ``hm_cfg_t``. After ``rst_n`` every
slot holds the default configuration and slot 0 is active. The active slot
is the one that a new candidate latches. Every unit reads a frame's
configuration from ``cfg_slots[desc.slot]``.

A slot is held while a burst refers to it. A burst refers to the slot that
was active in the cycle of its candidate and keeps that reference until
hm_eq reports its end (``burst_done_i``), or until the candidate is dropped
as a false alarm, a missing lock or a superseded candidate. At most
``HmMaxOpenBursts`` (8) admitted bursts are open, that is not yet reported
by ``burst_done_i``, and at most one candidate is in acquisition, so a slot
has at most 9 references. The reference count of each slot is 4 bits wide,
and an assertion checks that it never wraps.

A slot is free when it is not the active slot and no burst refers to it.
When a commit is applied, the pending set is written into the lowest-numbered
free slot, which then becomes the active slot. The contents of a slot never
change while it is held, so a burst runs on exactly one configuration from
its candidate to its last record. A burst whose training block straddles an
activation cannot occur, because activation waits while the detector is
armed and while a candidate is in progress.

Validation
----------

A commit copies the shadow registers into the pending set in the cycle of
the APB access phase. The validator is a fixed pipeline of five stages. The
result appears in the status register on the fifth clock edge after the
edge that ends the access phase, and the commit then either waits for
activation or is rejected. Every rule below has its own reason code. When several rules fail, the lowest code is reported. N is
``1 << fft_log2``, n_act is the number of ones in the antenna mask, H is
the occupied half-width, P is the number of pilot pairs and k_i is pilot bin
i as an 11-bit two's complement number. Only bins 0 to min(P, 16) - 1 are
checked.

====  ================  ==========================================================
code  name              the set is rejected when
====  ================  ==========================================================
1     FFT_SIZE          fft_log2 < 7 or fft_log2 > the build's largest (11 or 9)
2     PREFIX            cp_len < N/16 or cp_len > N/4
3     PERIOD            sample_period < 4
4     ANT_MASK          the mask is zero or sets an antenna the build lacks
5     FFT_SLOTS         n_act > sample_period (cannot fail alone while R >= 4)
6     OCC_HALF          H < 2P or H > 7N/16 - 1
7     PILOT_COUNT       P < 1 or P > 16
8     PILOT_RANGE       some k_i < -H, k_i + 1 > H, k_i = 0 or k_i = -1
9     PILOT_OVERLAP     some pair of pilots has \|k_i - k_j\| < 2
10    PILOT_SPAN        max(k_i + 1) - min(k_i) < H
11    MODULATION        the modulation code is above 4
12    SYMBOLS           num_symbols is 0
13    TRACK_PERIOD      track_period < 2 or track_period > 8
14    SMOOTH_SPAN       smooth_span is not 1, 3, 5 or 7
15    ACQ_WINDOW        acq_window < 8, acq_window > 16 or not a multiple of 4
16    REPLAY_FIT        block mode and (2 + S) N n_act > the replay store depth
17    REPLAY_SLOT       block mode and 2 N n_act > (N + cp_len) sample_period
18    BUSY              a commit is already being validated or waiting
19    PLATEAU           4 det_plateau > F_b N / 1024 + 17, or bin b has no entry
20    NARROW_BAND       H < 32
====  ================  ==========================================================

The minimum half-width 2P keeps at least half of the occupied subcarriers
for data. The NARROW_BAND rule and the lock guard of the sequencer (Burst
end and cuts) keep a burst from being preempted by its own CES and data
symbols. In a band narrower than 32 subcarriers on each side, the data
symbols repeat closely enough at a lag of N that the detector raises
candidates inside the burst, and the repeating pilot pairs make some of
these candidates pass the acquisition lock. In the detector and acquisition
models, with the reset lock threshold, detection thresholds 0x4000 and
0x2000 and SNRs from 20 dB to noise-free, such locks were found at H = 24
and below at N = 128, 256 and 512. From H = 32 on, the own symbols of a
burst still lock at lower lock thresholds, but their candidates have a
detector metric far below that of the burst's candidate, and the guard
refuses those below half of it.

The table gives, for det_threshold 0x2000 with det_plateau 16, the bursts
whose own symbols raised a lock that passed the fine estimate, the largest
ratio of such a lock's detector metric to that of its burst, the largest
ratio of its acquisition metric to that of its burst, and the bursts that
one of these locks still preempts with the guard. Each row has 6,480
bursts in trains of 20, two symbol periods apart, at N = 128, 256 and 512,
H = 32, 40 and 48 with two and four pilot pairs at the band edges, QPSK,
smooth_span 1, S = 6, one, two and four antennas and SNRs of 10, 15, 20,
30, 40 and 60 dB per antenna (``lock_ratio_sweep.py`` beside the control
unit tests, which ``make test`` leaves out because it runs for about an
hour on four workers). The four-tap channel is the testbench's
(Acquisition section). Own-symbol locks started no earlier than 2.93N
after their burst.

========  ========  ==============  =============  =============  =========
ACQ_LOCK  channel   bursts with an  largest        largest        still
                    own lock        detector       acquisition    preempted
                                    ratio          ratio
========  ========  ==============  =============  =============  =========
0x2000    AWGN      93              0.26           0.29           0
0x1000    AWGN      172             0.31           0.27           0
0         AWGN      181             0.24           0.27           0
0x2000    four-tap  209             0.33           1.35           0
0x1000    four-tap  383             0.34           1.75           0
0         four-tap  423             0.33           1.65           0
========  ========  ==============  =============  =============  =========

In trains of 60 bursts at N = 128, CP = 16, H = 32 with two pilot pairs at
the band edges, ACQ_LOCK 0x2000, AWGN of 25 to 60 dB in steps of 5 dB and
four and two antennas, 44 of 3,840 bursts had an own-symbol lock, the
largest detector ratio was 0.28, and the guard refuses every one of them.

The sweeps apply the start and metric terms of the guard only. The
exception for the last N vectors of the last symbol can only let through
an own-symbol lock whose window reaches past the end of the burst, and the
guard of a closed record refuses more locks, not fewer. Higher detection
thresholds raise fewer of these candidates but were not swept.

The guard therefore keeps every own-symbol lock out in AWGN and in the
four-tap channel, at N = 128, 256 and 512, H = 32, 40 and 48 with two and
four pilot pairs at the band edges, one, two and four antennas and SNRs
from 10 to 60 dB per antenna, at det_threshold 0x2000 with ACQ_LOCK
0x2000, 0x1000 and 0. The largest detector ratio, 0.34, is about two
thirds of the bound of one half. A guard on the acquisition metric would
not hold in the four-tap channel, where a burst's acquisition metric can
fall towards the lock threshold while those of its own-symbol locks do
not (ratios up to 1.75 in the table).

The two replay rules make sure that a block-mode set can be stored and
replayed at all. Whether one burst is stored is decided at its
admission, as described under Burst sequencer.

The PLATEAU rule keeps the acquisition budget of the Data movement
specification (Latency section). The budget needs a detector plateau of at
least 4 ``det_plateau`` vectors by the candidate vector, which comes
Y = max(16, N/16) vectors after the apex (Detector section, Peak and
plateau). How long the plateau is by then depends on
``det_threshold`` and on the SNR, and the rule assumes a burst at 10 dB SNR
on every antenna, the SNR of the acquisition target. With k of the N pairs
in the window coherent, the mean metric of the Detector section is

.. math::

   M = \frac{4 k^2}{\left((N + k) + 2N / \mathrm{SNR}\right)^2}

so at a threshold t = ``det_threshold`` / 65536 the plateau starts at

.. math::

   \frac{k}{N} = \frac{\sqrt{t}\,(1 + 2/\mathrm{SNR})}{2 - \sqrt{t}}

and has N - k + Y + 1 vectors at the candidate vector. The rule and its
table take Y = 16 at every N, which errs on the safe side from N = 512 on.
This is the mean metric. In noise the metric dips near the start of the plateau, and the
run then starts a few vectors later than the formula says. The Latency
section of the Data movement specification gives what this costs.

The validator reads a 16-entry table with the top four bits of
``det_threshold`` as the bin b. Entry F_b is floor(1024 (1 - k/N)) at the
highest threshold of the bin, t = (4096 b + 4095) / 65536. Because N is a
power of two, the rule is tested as 4096 ``det_plateau`` >
(F_b << fft_log2) + 17408 and needs no divider. The apex metric of a 10 dB
burst is (1 + 1/SNR)\ :sup:`-2`, about 0.826 (54,162), which is below the
highest threshold of bins 13 to 15. These bins have no entry, and every
``det_plateau`` is rejected there, 0 included. The last five columns of
the table give the largest legal ``det_plateau`` at each N, where 255 is
the largest value of the field.

=====  ================  =====  =====  =====  =====  ======  ======
bin    det_threshold     F_b    128    256    512    1024    2048
=====  ================  =====  =====  =====  =====  ======  ======
0      0x0000 to 0x0FFF  848    30     57     110    216     255
1      0x1000 to 0x1FFF  760    28     51     99     194     255
2      0x2000 to 0x2FFF  684    25     47     89     175     255
3      0x3000 to 0x3FFF  614    23     42     81     157     255
4      0x4000 to 0x4FFF  547    21     38     72     141     255
5      0x5000 to 0x5FFF  481    19     34     64     124     244
6      0x6000 to 0x6FFF  416    17     30     56     108     212
7      0x7000 to 0x7FFF  351    15     26     48     92      179
8      0x8000 to 0x8FFF  286    13     22     40     75      147
9      0x9000 to 0x9FFF  220    11     18     31     59      114
10     0xA000 to 0xAFFF  153    9      13     23     42      80
11     0xB000 to 0xBFFF  85     6      9      14     25      46
12     0xC000 to 0xCFFF  15     4      5      6      8       11
13-15  0xD000 to 0xFFFF  none   none   none   none   none    none
=====  ================  =====  =====  =====  =====  ======  ======

The reset set (``det_threshold`` 0x4000, ``det_plateau`` 16) is legal at
every N. Code 18 is given by the commit logic, not by the validator.

Activation
----------

An accepted set is applied in the first cycle in which all of these hold:

* a slot is free,
* the sequencer is idle and ``cand_valid_i`` is low,
* ``armed_i`` is low,
* no burst is streaming, that is the last useful sample of the last data
  symbol of the current burst has arrived, or the burst has been cut,
* ``replay_pending_i`` is low, or the pending set has the same fft_log2,
  cp_len, sample_period and ant_mask as the active one.

Steady block-mode traffic could keep a replay pending for ever and so block
a set with another geometry. While such a set waits, every new block-mode
burst is therefore admitted in successive mode with the fallback flag set,
so that no further replay becomes pending.

This bounds the wait of such a set. Only bursts stored before the commit
are replayed, each with its 2 + S frames. In the steady state of the live
traffic, the REPLAY_SLOT rule leaves a replay slot in every symbol period
T = (N + CP) R. The start of a live burst takes more. From its admission,
its two CES frames, the wait for its channel estimate (N + 112 clocks) and
its first data frames, which start late, run with no slot for a replay, so
the replay can wait about three periods for its next frame (FFT and frame
scheduler section, Replay frames). The bound counts three more periods for
each live burst admitted while the replay runs:

.. math::

   t_{end} \le t_{begin} + (2 + S + 3m)\,T

where t_begin is the end of the stored burst's live pass or of the replay
before it, whichever is later, m is the number of live bursts admitted
between t_begin and t_end, and N, CP, R and S are those of the stored
burst's set. The three periods come from the step times of the FFT
section at REPLAY_SLOT geometries (2 N n_act <= T) and were checked by
measurement at N = 128, CP = 8 and two antennas at R = 4, where the gap
between two replay takes was 1,725 clocks, or 3.2 T, against the 4 T that
the bound allows. They are not proved for every geometry. The set is
applied at the first idle front end after the last of these replays, that
is within one more burst and its gap, or earlier when a replay is aborted
by its timeout.

The top-level test of design-review case S5 (test_s5_commit_under_block_traffic
in ``dv/tests/top/test_block_replay.py``) measures the activation against
this bound plus one burst and its gap. It counts in m every live burst
whose training block ends between one period before t_begin and t_end,
because a burst is admitted within about one period after its training
block.

``active_slot_o`` takes the new value on the next clock edge. In the same
edge ``det_restart_o`` pulses for one clock if the new set differs from the
old one in fft_log2, sample_period, ant_mask, det_threshold or det_plateau.

Burst sequencer
---------------

The sequencer has a front part that follows one candidate through
acquisition and a stream record that follows the admitted burst whose
samples are arriving. A new candidate can therefore be acquired while the
previous burst streams.

=========  ===========================================  ===========  ============================================
state      event                                        next state   action
=========  ===========================================  ===========  ============================================
IDLE       candidate, control enable set                ACQUIRE      latch the active slot, hold it
ACQUIRE    candidate                                    ACQUIRE      drop the old candidate as a missing lock,
                                                                     latch the active slot for the new one
ACQUIRE    false alarm                                  IDLE         release the slot, count a false alarm
ACQUIRE    acquisition result, not locked               IDLE         release the slot, count a missing lock
ACQUIRE    acquisition result, locked                   FINE         keep start and coarse offset, start the
                                                                     cut search
FINE       candidate                                    ACQUIRE      as in ACQUIRE
FINE       fine estimate out of range or 8 bursts open  IDLE         release the slot, count a missing lock
FINE       fine estimate in range, cut search done,     IDLE         release the slot, count a missing lock
           lock refused
FINE       fine estimate in range, cut search done      IDLE         admit the burst
FINE       fine estimate in range, cut search running   ADMIT
ADMIT      cut search done, lock refused                IDLE         release the slot, count a missing lock
ADMIT      cut search done                              IDLE         admit the burst
=========  ===========================================  ===========  ============================================

Within one cycle a candidate takes precedence over a false alarm and over an
acquisition result. A fine estimate in range that meets a candidate in FINE
admits its burst, and the sequencer goes to ACQUIRE for the new candidate
(to ADMIT first if the cut search is still running, which drops the new
candidate as below). A false alarm outside ACQUIRE is counted and otherwise
ignored. A result that arrives outside its state is ignored. A candidate in
ADMIT is dropped and counted as a false alarm. ADMIT lasts at most a few
clocks, because the cut search has at most a handful of steps and runs
while hm_fine works.

The sequencer counts the open bursts, up by one at each admission and down
by one at each ``burst_done_i``. A fine estimate in range that arrives while
8 bursts are open is treated as out of range. The candidate is dropped
before its cut search has any effect, so no other burst is cut for it.
This bound is what sizes the cut table of hm_eq. A lock that the lock guard
refuses (Burst end and cuts) is dropped in the same way, in the clock in
which its cut search is done.

Admission pulses ``burst_valid_o`` with the next burst id, the latched
slot, the start from the acquisition result and the frequency word from the
fine estimate. Burst ids start at 0 after ``rst_n`` and wrap at 256. A
block-mode burst is stored for replay, with emit = 0 and fallback = 0, when
(2 + S) N n_act <= ``store_free_i`` in the admission cycle and no set of
another geometry waits for activation. n_act counts the ones of the slot's
ant_mask. Any other block-mode burst gets emit = 1 and fallback = 1, and a
burst in successive mode gets emit = 1 and fallback = 0. The admitted burst
becomes the stream record. The record is dropped when hm_eq reports the end
of its burst, so a burst whose last record has left is never cut. A
preemption in the clock of that report does not cut it either.

``burst_valid_o`` and ``cut_valid_o`` are registered. Each pulses for one
clock, on the clock after the input that causes it. ``cut_slot_o`` carries the
configuration slot of the cut's burst beside ``cut_o``. It is the stream
record's slot for a live cut and ``replay_abort_slot_i`` for a replay
abort, and hm_eq takes the tag of the abort record from it.

A replay abort from hm_replay (``replay_abort_valid_i`` with its burst id,
last valid symbol, none-valid flag and dropped count) becomes a cut with
``replay`` = 1 that names that burst and symbol. When hm_eq takes the cut
(Counting a cut), it adds the dropped count to CNT_DROPPED_SYMBOLS, counts
one abort and one replay timeout, sets BURST_ABORT and records cause 5 in
LB_RESULT when the burst is the last admitted one. It is allowed for a
burst that was already cut in its live pass. When it names the burst of
the stream record, that record counts as cut, and its k drops to the
symbols that the abort keeps. When a live cut and a replay abort meet in
one clock, the live cut goes out first and the replay cut follows one
clock later.

Symbol tracking
---------------

The last useful sample of data symbol d of a burst that starts at time s is

.. math::

   e(d) = s + 2N + (d + 3)(N + CP) - 1

in sample vectors. The window shifts of the frame scheduler move the
frames of a burst against these times, so the stream record also keeps σ,
the sum of the shifts that have landed on the frames of its burst that
have been requested (FFT and frame scheduler section, Window shift). σ is
0 at admission. hm_fft reports the shifts in the live frame requests. A
request of frame m >= 1 carries ``prefix_skipped`` = CP + σ_m - σ_(m-1),
so every live request of the record's burst that is taken
(``frame_req_valid_i`` and ``frame_req_ready_i`` high) adds
``prefix_skipped`` - CP to σ, except the request of CES1. The new σ is
used from the second clock after the request is taken.

The stream record keeps a count c of data symbols that have arrived and
the shifted end time e(c) + σ. Whenever a sample with ``vector_last`` set
has a time index t with t - (e(c) + σ) >= 0 in 24-bit two's complement and
c < S, c increases by one and e(c) by N + CP, one step per clock. σ keeps
following the requests after c has reached S, for the cut search.

The last frame of the burst reads up to e(S - 1) - 4 + σ_(S+1). The count
reaches S after that frame's last vector as long as the shifts in
σ_(S+1) that are requested after the count has reached S move the windows
by at most four samples later in all.

These late shifts are bounded by the tracking loop and the input ring. A
shift is requested with its frame, and a frame is requested after the count
has reached S only when the output holds back the burst's records. Such a
frame must still be in the input ring when it is read, or the ring
overflows and the sequencer cuts the burst before that frame. Every frame
requested after the fall therefore starts within the ring's 2^(L+1)
vectors before the fall (4,096 in the large build and 1,024 in the small).
hm_track orders a shift whenever its filtered drift has moved three
quarters of a sample against the ordered window (Pilot tracker section,
Window shift), so after the first order every further one needs one more
sample of drift. Five late shifts thus need a drift of 4 samples within
2^(L+1) vectors, that is a clock offset of at least 977 ppm in the large
build and 3,906 ppm in the small, far beyond the 20 ppm that every legal
geometry supports. As in the FFT section, the estimation noise of the
filtered drift comes on top of this bound.

The assertion ``a_late_shift_bound`` of hm_ctrl_seq checks the bound in
every simulation. It sums the moves of the shifts of a burst from the
clock in which its count reaches S, later ones counted positive, and fails
when the sum exceeds four. The shifts of the requests taken in that clock
and in the clock before it are counted too, because the end time compared
in that clock does not hold them yet. The ctrl proof leaves this assertion
out, because the bound rests on the tracking loop and the input ring
outside hm_ctrl.

Burst end and cuts
------------------

A burst ends normally when hm_eq reports its last record. hm_ctrl ends it
early with a cut (``cut_valid_o``) that names the last valid data symbol,
or sets ``none_valid`` when there is none. The stream record also keeps k,
the number of data symbols that it can still deliver. k is S at admission,
and every cut of the record's burst lowers it to the symbols that the cut
keeps. Causes 1, 3, 4 and 5 below cut only a record that has not been cut.
A preemption cuts the record whenever it keeps fewer than k symbols, also
after an earlier cut, and an overflow can cut a burst again later
(Overflow of an earlier burst). These events cut the stream record, in
this order of precedence within one cycle:

#. Coherence check. hm_chest reports a failed check
   (``rotation_fail_valid_i``) that names the record's burst
   (``rotation_fail_burst_i``) while the record has not been cut. The cut
   keeps no symbol. A report that names another burst, or a record that
   was already cut, cuts nothing.
#. Preemption. A new candidate locks and is admitted, unless the lock
   guard below refuses it. The cut keeps every data symbol d with
   e(d) + σ - s_new < 0, where s_new is the new burst's start. If that is
   k symbols or more, there is no cut. A record that was cut before is
   therefore cut again when the preemption keeps fewer symbols than the
   earlier cut.
#. Overflow. ``overflow_i`` names a frame of the record's burst. The cut
   keeps the data symbols before that frame, and none if the frame is a
   channel-estimation frame.
#. Antenna loss. Every antenna in the burst's mask is reported dropped
   while the burst streams. The cut keeps the c symbols that have arrived.
#. Burst timeout. No sample has arrived for BURST_TIMEOUT clocks while the
   burst streams, counted from the last sample that left the antenna join,
   which passes a vector's n_act samples on consecutive clocks, so a pause
   of g clocks between samples at the ports cuts the burst when
   BURST_TIMEOUT is at most g - n_act. The cut keeps the c symbols that have arrived. A value of
   zero disables the timeout.

The cut search for a preemption starts from (c, e(c) + σ) when the new
candidate locks in acquisition. In each clock it moves one symbol up while
c < S and e(c) + σ - s_new < 0, or one symbol down while c > 0 and
e(c - 1) + σ - s_new >= 0. A change of σ during the search moves its end
times as well. The search is done when neither step applies,
and the cut then keeps c symbols. A missing lock of the new candidate
leaves the old burst untouched. The new burst uses the slot that was
active at its own candidate, which may differ from the old burst's slot.

The lock guard keeps a burst's own symbols from preempting it. The stream
record keeps the start s_rec and the detector metric d_rec of its burst.
d_rec is the ``peak_metric`` of the candidate that the sequencer took for
the burst, which is M16 of the detector at its peak (Detector section). The
sequencer latches it when it takes the candidate and moves it into the
record at admission. An admission in the clock that takes the next
candidate therefore uses the earlier candidate's metric. When the cut
search of a lock is done and would cut the record (it keeps fewer than k
symbols), the lock is refused if, at the start of that clock,

* the record has not been cut, by any cause above or by a replay abort,
  also by a cut that hm_eq ignores,
* s_new - s_rec >= 5N/2 in 24-bit two's complement, with N of the record's
  burst,
* the lock does not start in the last N vectors of the record's last data
  symbol, that is, the search did not end at c = S - 1 with
  s_new + N >= e(S - 1) + σ in 24-bit two's complement, and
* 2 d_new < d_rec, where d_new is the ``peak_metric`` of the new lock's
  candidate, compared as 17-bit unsigned numbers.

The record keeps guarding its own symbols after its last record has left,
because a lock in its last data symbols can finish acquisition after the
close. A lock is then also refused when the record closed normally (it was
never cut and all S data symbols arrived), s_new - s_rec >= 5N/2,
s_new + N - (e(S - 1) + σ) < 0 and 2 d_new < d_rec, all as above. This
guard lapses once a sample with a time index at or after e(S) + σ + 4N has
arrived, and the next admission replaces the record.

A refused lock is dropped like a fine estimate out of range. Its slot is
released, it is counted as a missing lock in CNT_MISSING_LOCKS and
MISSING_LOCK, and nothing is admitted or cut. A cut or the close of the
record in the same clock does not lift the guard. A lock that keeps k
symbols or more, one on a record that was cut before, one that starts less
than 5N/2 after the record, one in the last N vectors of its last symbol
and one with at least half of the record's detector metric are admitted and
preempt as above. The acquisition ``peak_metric`` plays no part in the
guard.

A burst's candidate has a detector metric near (SNR/(1 + SNR))\ :sup:`2`,
in a dispersive channel as well, because the detector correlates at a lag
of N and the channel keeps the two copies of the training block equal. The
candidates that its own CES and data symbols raise stay far lower, and in
the models none of them started earlier than 2.93N after the burst's start
(Validation section). The acquisition metric cannot tell the two apart,
because a burst's acquisition metric falls towards the lock threshold in a
dispersive channel (Acquisition section) while those of its own-symbol
locks do not. A new burst that cuts the record's training block at x
locks the cut block at s - N/2 when x is near s + 3N/2, or at s when x is
near s + 2N (Acquisition section, Training block cut by a new burst). It
therefore starts at most about 2N + W/2 after the record's start and locks
within the delay spread of the channel after its own start, so the guard
never refuses it, whatever the two metrics. Its detector metric can be
below half of the cut block's when it is much the weaker of the two, which
is why the guard needs the start as well. A burst that starts right after
the record can lock a few vectors early, inside the record's last symbol,
and with less than half of the record's detector metric when it is much
weaker. The window of an own-symbol lock must lie inside the burst, so no
own-symbol lock starts in the last N vectors of the last symbol, and the
guard leaves that part out. A record that is itself a false lock (on
noise, or on the symbols of a burst that missed lock) is preempted by
every later burst with at least half of its detector metric.

The guard has a cost. A burst that starts inside the data symbols of a
genuine burst, which the interface document asks transmitters to avoid,
preempts it only with at least half of that burst's detector metric, and
is otherwise lost as a missing lock. The earlier burst's samples lower the
new burst's detector metric, so the new burst must arrive about 4 dB
stronger than the earlier one when both are well above the noise.

A second cut by a preemption is sent like the first, with the record's
slot on ``cut_slot_o``. hm_eq keeps the cut that delivers fewer symbols,
so the burst still gets one abort record, after its last kept record. A
cut that reaches hm_eq after the abort record of the earlier cut has
entered its readout is ignored there, and hm_ctrl then counts it nowhere
(Counting a cut below).

The dropped-symbol counter adds k - (last_valid + 1) for each counted cut,
or k when none is valid, where k is the number of symbols that the burst
could still deliver before the cut. For a first cut k is S.

A replay abort that names the record's burst is such an earlier cut. A
burst that overlaps the stored burst's last symbols can lock after the
abort, and its preemption then cuts the stored burst again when it keeps
fewer symbols than the abort. The second cut carries ``replay`` = 0 like
every preemption, and the dropped-symbol counter adds only the symbols
between the two cuts. The replayed records up to the abort's last symbol
may still wait in hm_eq, and hm_eq discards those beyond the new last
valid symbol and moves the abort record behind the new one. Records that
have already left cannot be recalled, as for any preemption. Once the
abort record has left, hm_eq reports the burst's end and the sequencer
drops the record, so no later cut names the burst. The other units find
nothing of the burst left to stop. Its live frames were all requested
before the replay began, and the abort has released its replay entry.

A failed coherence check always reaches hm_ctrl before the burst's first
data record can leave, because hm_chest reports it A + 2 clocks before
the bank is ready, hm_eq combines no data symbol before that, and a
combined symbol takes more than N clocks to become a record. It also
normally arrives while the burst is still the stream record. A later burst replaces the record only when it locks,
at least 2N sample vectors after its own start (8N clocks at R = 4), and a start
after the checked burst's CES2 leaves the check that long to finish. The
check can find the record already cut in two cases. A preemption whose
new burst starts before the end of CES2 has cut it with none valid
already, which is harmless. Output held off long enough to delay the CES2
frame by many symbols can let a preemption that keeps some symbols come
first, and those symbols then leave with the folded frequency. Every
failure is counted in CNT_COHERENCE_FAILS, so software can see the second
case.

Overflow of an earlier burst
----------------------------

An input-ring overflow can name a frame of a burst that is no longer the
open stream record. The burst may have been replaced by a newer one after
its last sample arrived (a block-mode live pass held back by the LLR
output, for example), or it may have been cut already and still have kept
frames to read. The sequencer therefore keeps, for every open burst, its
slot and the number of data symbols it can still deliver (k). An admission
sets k = S, every cut of the burst lowers k to the symbols that the cut
keeps, and ``burst_done_i`` frees the entry. The table has
``HmMaxOpenBursts`` entries, so every admitted burst has one.

Every overflow that does not become the cause of a stream-record cut in its
own clock is held for one clock. This includes an overflow of the stream
record in the clock of a coherence-check or preemption cut. In the next
clock the held overflow names a data symbol d (d = 0 for a
channel-estimation frame). If its burst is open and d < k, the sequencer
cuts the burst with cause 2 (overflow) and keeps d symbols, so k becomes d.
Otherwise the overflow is ignored, because the frame is beyond an earlier
cut and is discarded anyway. Such a cut takes the cut bus two clocks after
``overflow_i``. A stream-record cut in that clock goes first and the held
overflow is checked again in the clock after. A replay abort that meets it
waits one clock, as it does behind a stream-record cut.

This cut is handled like any other. ``cut_slot_o`` carries the burst's own
slot, CNT_ABORTS counts it, CNT_DROPPED_SYMBOLS adds k - d (the symbols the
earlier cut had kept and this one drops), BURST_ABORT is set and the
burst's last-burst entry takes cause 2 and d symbols. CNT_OVERFLOWS and the
OVERFLOW interrupt count every overflow pulse, whether it cuts or not.
Records of symbols before d are not affected, because the ring reads frames
in symbol order and the overflowed frame is the first with a missing
vector. hm_eq's cut table keeps the cut that delivers fewer symbols, so the
burst still gets one abort record, after its last kept record.

Counters and last burst
-----------------------

Counting a cut
~~~~~~~~~~~~~~

hm_eq reports on ``cut_ignored_i``, in the clock after each cut, whether
the cut changed nothing that leaves it (Equalizer section, Cuts and abort
records). hm_ctrl holds the statistics of every cut for that one clock in
a register beside the cut bus and applies them only when the report is
low. A counted cut adds 1 to CNT_ABORTS, its dropped symbols to
CNT_DROPPED_SYMBOLS and, for a replay abort, 1 to CNT_REPLAY_TIMEOUTS. It
raises the BURST_ABORT event and writes its symbol count and cause into
the burst's last-burst entry. An ignored cut does none of this, so the
counters and the last-burst registers always describe the cut that closes
the burst, for every order of cuts, abort record and burst end. The cut
bus can carry a cut in every clock, and the hold register takes one in
every clock, so nothing waits.

An ignored cut still lowers k, the symbols that the stream record and the
open-burst table say the burst can deliver. This is harmless. hm_eq
ignores a cut once the burst's abort record is in its readout or the
burst has ended, and then it ignores every later cut of the burst as
well. It also ignores a cut that keeps at least as many symbols as a
pending cut of the burst, which only a replay abort can send, and a replay
abort lowers k only when it keeps fewer. The counted cuts of a burst
therefore lower k one after the other, and the dropped symbols they add
sum to S less the symbols that the closing record names. When a counted cut and the close of its burst fall
in one clock, the last-burst registers take the cut's values. An assertion
checks that an ignored cut names a closed burst or one whose entry already
holds a counted cut.

Other counters
~~~~~~~~~~~~~~

The two counters that follow hm_chest count these events, each in the
clock after it. The interface document gives the meaning of every register.

=====================  ==========================================================
counter                increment
=====================  ==========================================================
CNT_COHERENCE_FAILS    1 for every pulse of ``rotation_fail_valid_i``
CNT_CHEST_ERRORS       1 for every pulse of ``chest_error_i`` (hm_chest ``error_o``)
=====================  ==========================================================

The last-burst registers show the last burst to close. hm_ctrl keeps one
entry for every open burst, eight entries in all (``HmMaxOpenBursts``), so
an admission always finds a free entry. An admission writes the burst's id,
slot, tag, start, coarse offset, frequency word, S, fallback flag and the
level of the antenna drop flags into the lowest free entry. A cut that
names an open burst writes the cut's symbol count and cause into its entry,
and a rising drop flag sets ANT_DROP in every open entry. When
``burst_done_i`` names an open burst, its entry is copied into the
last-burst registers with the SNR of its final record and freed. A drop
that rises in that same clock is included. Assertions check that every
admission finds a free entry under an id that no open burst has, and that
every cut and every close names an open burst.

Burst activity
--------------

``burst_active_o`` is high while the sequencer is not idle or a burst
streams. hm_ingress uses it to freeze the AGC and the DC estimate and to
apply its drop rules. ``burst_start_o`` pulses for one clock in the clock
after the sequencer takes a candidate (the clock in which it latches the
active slot), so a candidate taken while idle gives the pulse in the first
clock of ``burst_active_o``. hm_ingress starts the drops of a new burst on it.

hm_ctrl reads the sample stream directly from hm_ingress. The rise and the
fall of ``burst_active_o`` are timed as follows, counting the clock edge that
loads a sample into ``smp_o`` as edge 0.

* Rise: the sequencer leaves idle at the edge after ``cand_valid`` and
  ``burst_active_o`` is high from then on.
* Fall: when the last sample of vector e(S - 1) + σ (Symbol tracking) is
  loaded at edge 0, hm_ctrl registers its time index at edge 1, the symbol
  count reaches S at edge 2, and ``burst_active_o`` is low right after
  edge 2. The first sample that hm_ingress loads with ``burst_active_i``
  low is therefore the one loaded at edge 3.

Antenna drops in frames
-----------------------

hm_ctrl tells the frame scheduler which antennas to leave out of combining
in the frame it requests next (``frame_drop_o``, connected to
``ant_dropped_i`` of hm_fft). The scheduler clears them from the frame's
``ant_use`` when it forms the request and keeps their lanes in
``ant_frame``, and hm_eq marks the record with antenna drop when
``ant_use`` differs from the slot's mask. The transform then replaces this
set by the one taken at the frame's last sample from the drop vectors of
hm_ingress (FFT and frame scheduler section, Combining set), so the rules
below decide the combining set only of a frame in which every antenna would
leave by that rule. The FFT section states when such a frame can be kept.

A drop belongs to the burst in which it happens. hm_ingress starts the drops
of a new burst at every ``burst_start_o``. It clears its clip drops then and
keeps its late antennas dropped, as the Ingress section states. A drop holds
for every frame of its burst that is requested after the drop, up to the
burst's last frame, including the frames requested after ``burst_active_o``
has fallen. At full load the last frames of a burst are requested after the
fall, because the backlog of the Latency budget drains by only CP R clocks
per symbol. These rules follow:

* A frame requested before the drop combines the antenna.
* Every frame of the burst requested after the drop leaves it out of
  combining, whatever the backlog.
* A late antenna is left out of combining in every later frame of the
  burst admitted last, also while a newer candidate is pending, because its
  samples are zeros.
* A burst whose candidate comes after the fall starts with no clip drop, so
  it uses a clipping antenna again, even while frames of the earlier burst
  are still being requested.
* A burst whose candidate is taken while an earlier burst is active starts
  with only the late antennas dropped. The earlier burst keeps the clip
  drops it had in the clock of that ``burst_start_o`` and takes no later
  clip drops, which is all it needs, because a preemption cuts it before
  the new burst's start. If the new candidate is dropped before admission
  (false alarm or missing lock), the earlier burst takes the clip drops of
  hm_ingress again from then on, on top of those it kept.

Replayed frames keep the ``ant_use`` of their live frames.

To do this, hm_ctrl follows the queue of the frame scheduler with a table
of the same ``HmMaxOpenBursts`` (8) entries in admission order. It watches
the live frame requests that are taken (``frame_req_valid_i`` and
``frame_req_ready_i`` high with ``replay`` = 0) and counts them for each
admitted burst against its 2 + S frames. A live cut lowers that number as
the scheduler does, to last_valid + 3, or to 0 when none is valid. The
oldest burst leaves the table when its last frame has been requested. A
request that was raised before a cut is still taken after it, so a burst
with a request waiting stays in the table until that request is taken. A
cut with none valid that names the newest of several bursts removes it at
once, as in the scheduler, and an admission in the same clock takes its
place. hm_eq reports a burst's end (``burst_done_i``) only after its last
frame has been requested or after a cut with none valid, so a closed burst
has already left the table and the scheduler, and every open burst has an
entry in both. A close that still names an entry sets its count to 0.

Each burst in the table keeps its own drop set, which starts as the drop
flags and the late flags of hm_ingress in the clock of its
``burst_valid_o``. A candidate is pending from the clock of its
``burst_start_o`` until the clock after the sequencer admits it (the clock
of ``burst_valid_o``) or releases its slot without taking a newer
candidate in the same clock. In every clock up to the first one with
``burst_active_o`` low, the set of the burst admitted last takes the late
flags, and the drop flags as well while no candidate is pending. The
flags of hm_ingress clear only in the clock after ``burst_active_o``
falls, so each set holds every drop of its burst. ``frame_drop_o`` is the
set of the oldest burst in the table joined with the flags it would take
in this clock, and the drop and late flags when the table is empty. A set
that covers the burst's whole antenna mask is given as it is, and the
sequencer has then cut the burst. A frame that the cut keeps still reads
every lane of its ``ant_frame``, and the transform replaces its empty
``ant_use`` by the set at its last sample. That set still holds an
antenna, because a kept frame ends before the last drop (FFT and frame
scheduler section, Combining set).

The burst admitted last, which the sequencer streams, has one more copy of
its set that does not leave with the table and is cleared in the clock
after ``burst_active_o`` falls. The antenna-loss cut of the sequencer reads
this set, joined with the flags it would take in this clock, and 0 while
``burst_active_o`` is low. In the clock of ``burst_valid_o`` the copy
still holds the earlier burst's set, so the cut reads the set that the new
burst starts with instead (the drop and late flags of hm_ingress in that
clock). A clip drop of the earlier burst never cuts the new one at its
admission.
The cut thus fires when the streamed burst's own set covers its mask, also after a candidate that was dropped again.
CNT_ANT_DROPS, IRQ ANT_DROP and LB_RESULT.ANT_DROP follow the drop flags
of hm_ingress. STATUS.ANT_DROPPED shows these flags joined with the set
that the antenna-loss cut reads, so it keeps the streamed burst's clip
drops across a newer candidate, also when that candidate is dropped.
