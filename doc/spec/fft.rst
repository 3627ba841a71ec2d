FFT and frame scheduler
=======================

hm_fft has two parts. The frame scheduler decides when each symbol of a
burst is read from the input ring and issues one frame request per symbol.
The transform is a radix-2\ :sup:`2` single-path delay-feedback (SDF)
pipeline that takes the derotated frame beats from hm_nco at one per clock
and emits one bin per clock in bit-reversed order. The FFT size N = 2^n is
chosen per frame from 128 to the build's largest (2048 in the large build,
512 in the small one), and the n_act antennas of a frame are interleaved
through one pipeline.

Ports
-----

=========================  =====================  ===  ===========================================================
port                       type or width          dir  meaning
=========================  =====================  ===  ===========================================================
``cfg_slots_i``            ``hm_cfg_slots_t``     in   committed configuration slots
``burst_valid_i``          1                      in   burst admitted (one-cycle pulse)
``burst_i``                ``burst_t``            in   admitted burst (``hm_burst_t``)
``cut_valid_i``            1                      in   burst cut (one-cycle pulse)
``cut_i``                  ``cut_t``              in   cut (``hm_cut_t``)
``now_time_i``             24                     in   time index of the last complete vector in the input ring
``ant_dropped_i``          4                      in   antennas to leave out of the next request's set (hm_ctrl ``frame_drop_o``)
``drop_i``                 4                      in   hm_ingress ``ant_dropped_o``
``drop_time_i``            4 x 24                 in   hm_ingress ``drop_time_o``
``drop_whole_i``           4                      in   hm_ingress ``drop_whole_o``
``credit_i``               1                      in   one symbol-buffer credit returned by hm_eq
``credit_replay_i``        1                      in   the returned credit was held by a replay frame
``shift_valid_i``          1                      in   window shift order valid (one-cycle pulse)
``shift_i``                ``shift_t``            in   window shift order (``hm_window_shift_t``)
``chest_bank_valid_i``     2                      in   per hm_chest bank: bank held by a burst
``chest_bank_ready_i``     2                      in   per hm_chest bank: estimate ready
``chest_bank_burst_i``     2 x 8                  in   per bank: burst id of the estimate
``chest_bank_replay_i``    2                      in   per bank: bank held by a replay pass
``chest_bank_free_i``      1                      in   hm_chest has a free bank
``replay_offer_valid_i``   1                      in   hm_replay offers its next frame
``replay_offer_i``         ``req_t``              in   offered replay frame request
``req_valid_o``            1                      out  frame request valid
``req_ready_i``            1                      in   frame request taken (both sources ready)
``req_o``                  ``req_t``              out  frame request (``hm_frame_req_t``)
``rot_valid_i``            1                      in   derotated beat valid
``rot_i``                  ``rot_t``              in   derotated beat (``hm_rot_beat_t``)
``desc_valid_i``           1                      in   descriptor valid, beside the first beat
``desc_i``                 ``desc_t``             in   frame descriptor
``bin_valid_o``            1                      out  bin valid
``bin_o``                  ``bin_t``              out  bin (``hm_bin_t``)
``desc_valid_o``           1                      out  descriptor valid, beside the first bin
``desc_o``                 ``desc_t``             out  descriptor with ``exponent`` and the final ``ant_use``
``final_valid_o``          1                      out  a frame's last beat has entered (one-cycle pulse)
``final_o``                ``desc_t``             out  that frame's descriptor as ``desc_o`` will carry it
``idle_o``                 1                      out  no frame inside the transform
=========================  =====================  ===  ===========================================================

The streams are valid-only except the request, which is valid and ready.
A request, once valid, is held unchanged until it is taken. After
``rst_ni`` is released no request is raised before every condition below
holds, and no bin leaves before a frame has entered.

Frame scheduler
---------------

Bursts
~~~~~~

The scheduler keeps the admitted bursts in a queue of ``HmMaxOpenBursts``
(8) entries in admission order, one for every burst that hm_ctrl can hold
open. It issues the frames of the oldest burst (the head) and starts the
next one only when the head has no frame left. The other bursts wait with
their start, slot and frame count. A live cut lowers the frame count of
the burst it names, wherever that burst waits, to last_valid + 3, or to 0
when none is valid. A head whose count is reached leaves the queue once no
request of it is waiting.

A cut with none valid can name a waiting burst only when that burst is the
newest entry (the burst that hm_ctrl streams). That entry leaves the queue
in the clock of the cut, and an admission in the same clock takes its
place. It must not wait for the head, because its abort record can leave
while the head still waits for credits, and hm_ctrl then frees its open
place. The queue thus holds only open bursts and always has an entry for
an admission. An admission into a full queue is a protocol error, and an assertion
(``a_admit_room``) fires. A burst that waits until its samples have left
the input ring reads them as an overflow when it reaches the head, and the
overflow cut then closes it (Acquisition section, Input ring).

The start lead of the time rule below needs one division per burst. The
divider works on the head, or on the next entry once the head has its
quotient, so a burst that has waited behind another starts without
waiting for its quotient.

For a burst with start s in the slot c = ``cfg_slots_i[burst.slot]``, frame
m (m = 0 for CES1, 1 for CES2 and d + 2 for data symbol d) reads the N
useful samples starting at

.. math::

   f_m = s + 2N + m (N + CP) + CP - 4 + \sigma_m \pmod{2^{24}}

which is the air interface's window moved ``HmWindowAdvance`` samples into
the prefix. σ_m is the sum of the window shifts that have landed on frames
0 to m of the burst (+1 for each shift with ``later`` = 1, -1 for each with
``later`` = 0), and is 0 while no shift has landed. The frames of a burst
are m = 0 to S + 1, in order.

Frame request
~~~~~~~~~~~~~

=========================  ===============================================================
field                      value
=========================  ===============================================================
``replay``                 0
``first_sample``           f_m
``prefix_skipped``         CP - 4 for m = 0, CP + σ_m - σ_(m-1) otherwise
``fft_log2``               c.fft_log2
``ant_mask``               c.ant_mask, limited to the build's antennas
``desc.replay``            0
``desc.burst_id``          burst id
``desc.slot``              burst slot
``desc.kind``              CES1 (m = 0), CES2 (m = 1), data (m >= 2)
``desc.symbol``            m - 2 for data frames, 0 otherwise
``desc.last_symbol``       1 for m = S + 1
``desc.emit``              burst emit flag
``desc.aborted``           0
``desc.fallback``          burst fallback flag
``desc.ant_frame``         same as ``ant_mask``
``desc.ant_use``           ``ant_mask`` with the bits of ``ant_dropped_i`` cleared (replaced in the transform)
``desc.exponent``          0 (filled by the transform)
``desc.first_time``        f_m
``desc.freq``              burst frequency word (hm_nco replaces it)
=========================  ===============================================================

``ant_dropped_i`` is sampled when the request is formed and changes only
``desc.ant_use``, which the transform later replaces by the set taken at
the frame's last sample (Combining set below). A dropped antenna keeps its
lane in every frame of the burst (hm_ingress substitutes zeros for a late
antenna, and a clipped one keeps its samples), so the geometry of a burst
never changes and no frame
after a drop waits for the transform to drain. n_act below is the number of
ones in ``ant_mask``. hm_acq must turn every request it takes into exactly
one frame of N n_act beats into the transform, in request order, because
the scheduler counts frames in flight to decide geometry changes. The one
exception is a live data frame beyond a cut, or the CES2 frame of a burst
cut with none valid, which the input ring may stop early (Acquisition
section, Frames beyond a cut). The transform drops such a frame and reports
it on an internal pulse, which counts as the frame leaving the transform
and also returns the frame's live credit, because the frame never reaches
hm_eq. Such a frame that the ring reads whole is cancelled at the transform
output instead (Cancelled frames below), and its credit comes back in the
same way.

Combining set
~~~~~~~~~~~~~

The combining set of a live frame is taken at its last sample. Let

.. math::

   e_m = f_m + N - 1 \pmod{2^{24}}

be the last vector that frame m reads (``desc.first_time`` + N - 1, window
shifts included). Antenna a of ``ant_frame`` leaves the frame's
``ant_use`` when its burst holds a drop of a that covers the whole burst,
or one whose drop vector v (Ingress section, Drop vectors) has
(e_m - v) mod 2^24, read as a signed 24-bit number, at least 0. In terms of
the sample stream, antenna a leaves frame m of burst b when one of these
holds:

* a is late in the clock of b's ``burst_start`` pulse,
* a becomes late after that clock, and its first substituted vector is at
  or before e_m,
* a clip drop of a raised in a clip period that began at or after b's
  ``burst_start`` pulse has its clipped sample in a vector at or before
  e_m.

The late antennas are thus those substituted in vector e_m, and a clip
drop counts from the vector of the sample that crossed the limit. A later
candidate that clears the clip drops in hm_ingress does not undo one that
b already holds. A drop raised after a newer burst has been admitted is
not kept for b. Its drop vector lies after the newer burst's start, so it
could only reach frames beyond b's preemption cut.

The burst keeps these drops in a record of its own, one of 16 (twice
``HmMaxOpenBursts``) that is free at its admission. A record is filled
from ``drop_i``, ``drop_whole_i`` and ``drop_time_i`` in the clock in which
the burst is admitted, and then takes every antenna that ``drop_i`` adds
while the burst is the one admitted last. An antenna already in the record
keeps its first drop vector. A record is freed when a live frame of a later
burst enters the transform, because live frames enter in admission order.
The record of a burst cut with none valid before any live request named it
is freed in the clock after the cut. Every burst that waits in the
scheduler thus keeps its record until its last frame has passed, however
many newest bursts were removed from the queue. No more than
``HmMaxOpenBursts`` + 4 records are in use, and an assertion
(``a_record_bound``) fires beyond that. The set is decided in the clock after the frame's last beat has
entered the transform. The input ring has delivered vector e_m before that
beat, and hm_ingress raises a drop no later than the clock in which the
last sample of its drop vector is on ``smp_o``, so every drop at
or before e_m is in the record by then.

When every antenna of ``ant_frame`` would leave, the transform passes on
``ant_use`` as the scheduler formed it, which is ``ant_frame`` without the
antennas set in ``ant_dropped_i`` at the request (Control unit section,
Antenna drops in frames). That set is empty when the last antenna of the
burst had dropped before the request. No antenna is left only when the last
antenna of the burst drops at or before e_m. The antenna-loss cut keeps only
the data symbols whose last useful sample had arrived before that drop, and
e_m lies four vectors before that sample, because the symbol ends of the
sequencer follow the landed window shifts (Control unit section, Symbol
tracking). A data frame with no antenna left is therefore beyond the cut of
its burst. The input ring stops it, the transform cancels it or hm_eq
discards it (Cancelled frames below), so it leaves no record. A CES frame
with no antenna left belongs to a burst that the cut leaves with no valid
symbol. The ring stops or the transform cancels it if it is a CES2 frame,
and otherwise hm_chest receives it with the set of its request. hm_replay
replays neither frame (Replay section, Live pass).

Replay frames keep the ``ant_use`` of their offer, which is the set of
their live frame (Replay section).

``final_valid_o`` pulses two clocks after a frame's last beat
(``rot_valid_i`` with ``last``), and ``final_o`` then holds the frame's
descriptor with its exponents and final ``ant_use``, as ``desc_o`` will
carry it beside the first bin. Frames that the transform drops are not
reported.

Start conditions
~~~~~~~~~~~~~~~~

Frame m of the oldest burst is requested when all of these hold.

#. Time. With n_act the number of ones in ``ant_mask`` and R =
   c.sample_period, let

   .. math::

      Q = \lfloor 256 (N - 1) / R \rfloor, \qquad
      L = \lfloor n_{act} Q / 256 \rfloor .

   The frame may start when (``now_time_i`` - f_m) mod 2^24, read as a
   signed 24-bit number, is at least N - 1 - L. A frame reads one vector
   per n_act clocks while vectors arrive one per R clocks, so a frame that
   starts by this rule never reads a vector before it is complete, and its
   last read meets the last vector as it arrives. L is never larger than
   the exact (N - 1) n_act / R, so the rounding only delays the start. Q is
   computed once per burst by the iterative divider, about 25 clocks after
   admission. A frame that is already late (a backlog) starts at once.
#. Credit. The credit rule for live frames holds (Credits below).
#. Channel estimate. For m = 0, ``chest_bank_free_i`` is high and no CES1
   frame is on its way to hm_chest. A CES1 frame is on its way from the
   clock in which its request is taken until the clock after its descriptor
   leaves the transform. For m = 2, either some bank b has
   ``chest_bank_ready_i[b]`` set, ``chest_bank_replay_i[b]`` clear and
   ``chest_bank_burst_i[b]`` equal to the burst id, or all of the following
   hold:

   * at least N + 112 clocks have passed since the last beat of the
     burst's CES2 frame entered the transform (``rot_valid_i`` with
     ``last`` in a frame whose descriptor has kind CES2 and ``replay`` 0),
   * some bank b has ``chest_bank_valid_i[b]`` set, the burst's id and
     ``chest_bank_replay_i[b]`` clear,
   * every other bank with ``chest_bank_valid_i`` set is ready,
   * the frame has the n_act of the previous live request, which is the
     burst's CES2. A replay frame requested after CES2 does not count.
     Because a drop keeps the lane, this holds for every first data frame
     and is kept as a guard.

   The second form lets the first data frame overlap the smoothing pass.
   hm_chest reports the bank ready N + 107 clocks after CES2's last bin,
   which leaves the transform D clocks after CES2's last beat, and the
   first bin of the data frame leaves D clocks after its own first beat.
   The data frame therefore reaches hm_eq about 23 clocks after the bank
   is ready and 7 clocks after hm_eq has computed its weights, at every N
   and n_act. An older bank that is not yet ready may delay this burst's
   pass, so it falls back to the first form.
#. Geometry. If (fft_log2, n_act) differs from that of the previous
   request, every frame requested so far has left the transform.
#. Cut. The frame is not beyond the burst's cut.
#. Shift. No queued shift order names frame m (it lands first), and no
   order arrives in this clock.
#. Source. ``req_ready_i`` is high, so the request is taken in the next
   clock unless the source drops its ready. A request that waited behind
   a frame still being read from the input ring could not be withdrawn by
   a cut, and it would delay the next burst's CES1 by up to one frame.

The request is raised between 3 and 5 clocks after the cycle in which every
condition other than the source's first holds, because those conditions
are evaluated through registers, or in the first later clock with
``req_ready_i`` high. Two requests are at least 4 clocks apart.

Cuts
~~~~

A cut with ``replay`` = 0 that names an alive burst limits its frames to m
<= ``last_valid`` + 2, or removes every frame not yet requested when
``none_valid`` is set. A burst whose frames are all requested or removed
leaves the scheduler. A request raised before the cut is still completed.
A data frame beyond the cut, or the CES2 frame of a burst cut with none
valid, that the input ring is reading is stopped there. One that is in its
last vector, or that has been read whole but has not started its output,
is cancelled at the transform output. Either way its credit comes back
within a few tens of clocks, so the next burst's CES1 does not wait for it.
A CES1 frame always leaves the transform whole, because it is on its way to
hm_chest until its descriptor leaves (Start conditions above). A cut for a
burst that is not alive is ignored, and so is every cut with ``replay`` =
1.

Replay frames
~~~~~~~~~~~~~

hm_replay presents the next frame of a stored burst as a complete request
on ``replay_offer_i`` with ``replay_offer_valid_i`` high (Replay section,
Offer). The scheduler raises an exact copy of it in a clock in which all of
these hold:

#. Settling. The offer has been valid for 7 clocks, and for 7 clocks no
   request was raised or taken and no burst was admitted, loaded, retired,
   cut or moved by a shift.
#. Live first. No live frame is raised in the same clock.
#. Slot. No burst is alive, or the head burst's next frame has passed the
   evaluation of its start conditions and

   .. math::

      (T_h - d - 1)\, R \ge B_r + 4

   where d is the signed (``now_time_i`` - f_m) of the time rule, T_h its
   threshold N - 1 - L, R the live burst's sample period and B_r = N_r
   n_r the beats of the replay frame. When the replay frame's (fft_log2,
   n_act) differs from the live frame's, the right-hand side is 2 B_r + 68,
   because the live frame must then wait for the replay frame to leave the
   transform. T_h - d - 1 is clamped to 0 .. 2^15 - 1 and multiplied by R
   in a two-stage multiplier.
#. Credit. The credit rule for replay frames holds (Credits below).
#. Geometry. The rule of the live frames, on the offer's ``fft_log2`` and
   ``ant_mask``.
#. Channel estimate. A replay CES1 needs the CES1 condition of the live
   frames and, in addition, no bank with ``chest_bank_valid_i`` and
   ``chest_bank_replay_i`` set, so that at most one bank serves a replay.
   The first replayed data frame (symbol 0) needs a bank with
   ``chest_bank_valid_i``, ``chest_bank_ready_i`` and
   ``chest_bank_replay_i`` set and ``chest_bank_burst_i`` equal to its
   burst id.
#. Source. ``req_ready_i`` is high.

The slot test is decided on a time index six clocks old, and a live frame
can be raised in the clock of the replay frame's last read, since both
sources are then ready. The four clocks of the rule cover both, so a live
frame that is started just in time is never delayed by a replay frame. Its
slack is at least (N + CP) R - 2 N n_act, which the validator keeps
non-negative for a block-mode set, less the 4 clocks of the rule.

A burst admitted while a replay frame is being read waits for that frame,
at most N n_act clocks of the same geometry, because hm_ctrl does not
activate a set of another geometry while a replay is pending. A live drop
does not change this, because the live frames keep the lane of the
dropped antenna and replay frames carry the stored burst's full set.

A replay request is taken in the clock after it is raised, so an offer
that hm_replay withdraws from cycle x + 2 after a cut in cycle x can still
be raised in cycle x + 1. That frame is served whole and counts for
credits, geometry and CES1 like any other, and hm_eq discards it by the
cut. Window shift orders and cuts with ``replay`` = 1 are ignored.

Credits
~~~~~~~

hm_eq's symbol buffer has 5 slots, and the scheduler holds one credit for
each. A frame takes a credit in the clock in which its request is taken and
holds it until hm_eq returns it with a ``credit_i`` pulse.
``credit_replay_i`` beside the pulse is the context of the frame that held
it. The scheduler counts the free credits, the credits held by live frames
(h_l) and those held by replay frames (h_r). After ``rst_ni`` all 5 are
free, and the three counts always add up to 5.

======  ==========================================================  ===================
frame   takes a credit when                                         can always hold
======  ==========================================================  ===================
live    a credit is free and h_l < ``HmSymbolCredits`` (3)          3 credits
replay  a credit is free and h_r < ``HmReplayCredits`` (2)          2 credits
======  ==========================================================  ===================

The pool is the sum of the two limits, so a frame below its limit always
finds a free credit, and neither context ever waits for a credit that the
other holds. The live limit of three keeps the landing rule of window
shifts and frequency updates (Window shift below), and three live credits
keep up with full load at N = 2048 (Equalizer section, Credits). hm_eq
reads the records of each context in frame order and prefers a ready live
record to a replay record, so a live credit never waits for a replay record
that has not started (Equalizer section, Readout and correction).

While a replay is pending, the live traffic has the replay's N, CP, R and
antenna mask (Control section, Activation), and the REPLAY_SLOT rule gives
F = N n_act <= T/2 for the symbol period T = (N + CP) R. A frame's credit
then comes back at most

.. math::

   RT = 2F + 2K + P + 3

clocks after its request is taken, where K is the number of data
subcarriers, P is the pipeline of the Data movement section (Latency, about
216 clocks) and the second K + 3 is the rest of one record of the other
context that is being read when the frame's record becomes ready. A live
frame that starts on time starts one symbol period after the previous one,
and RT < 2T at every legal N (at N = 128, CP = 8, two antennas and R = 4,
RT is at most 947 clocks against 2T = 1,088), so on-time live frames hold
at most two credits and the third covers the late first data frames of a
burst. Replay frames get a slot in every symbol period and hold up to two
credits, each for less than 2T, so a replay progresses by one frame per
live symbol period, as the Control section assumes for its activation
bound.

This holds in the steady state of a live burst. At its start, the live
burst's channel-estimation frames and its late first data frames take
the free slots and credits, so the replay can wait about three symbol
periods for its next frame (1,725 clocks between takes at N = 128, CP = 8,
two antennas at R = 4, in ``test_replay_timeout_beside_live``). The
activation bound of the Control section counts three symbol periods for
each live burst admitted during a replay.

With the output held off, records and their credits wait in hm_eq. Live
frames then take their three credits and wait, and the input ring fills
until it overflows (Errors and limits). Replay frames take their two. Once
the output takes records again, the live credits come back as the live
records leave, ahead of the replay records that have not started.

An output that is ready only part of the time lengthens RT by the extra
readout time. With the output taking one beat in two at N = 128, CP = 8
and two antennas, RT = 2F + 4K + P + 6 = 1,118 clocks, which is above 2T
but below the 3T = 1,632 clocks that three live credits allow, so an
on-time live frame does not wait.

The cases below were worked through these rules. The replay's set is the
live set except for the mode bit, as activation requires.

===========================================  ================================================================
case                                         outcome
===========================================  ================================================================
Replay frames hold 2 credits and the last    CES1, CES2 and data frame 2 take the three live credits, which
live burst has left when a live CES1 is      the replay cannot hold.
admitted (N = 128, CP = 8, n_act = 2,
R = 4)
Replay frames hold 2 credits and the         The older burst's last frame started no later than its last
previous live burst's last two frames hold   sample, and the new CES1 is requested at least 2N R clocks later,
2 when a CES1 is admitted                    after its training block and acquisition. Both live credits are
                                             back by then because RT - F < 2N R.
Live burst at N = 128, CP = 8, four          Cannot meet a replay at R = 4: REPLAY_SLOT rejects a block-mode
antennas, full load                          set with 2 N n_act = 1,024 > 544, and a set of another geometry is
                                             not activated while a replay is pending. With four antennas the
                                             heaviest legal load is R = 8 (T = 1,088, F = 512, RT <= 1,459 <
                                             2T), where the rules above hold.
N = 2048, CP = 128                           REPLAY_SLOT allows at most two antennas at R = 4 and REPLAY_FIT
                                             at most 2 data symbols at n_act = 2 in the large store. F =
                                             4,096, T = 8,704 and RT <= 11,987 < 2T.
Output held off, credits exhausted by live   Live frames hold 3 credits and wait, replay frames hold at most
traffic alone                                2. No credit is lost, and frames resume in request order when
                                             the output takes records again.
Preemption during a replay                   The cut burst's frames past its last valid symbol are stopped
                                             at the input ring, cancelled at the transform output or
                                             discarded in hm_eq, and return live credits. Replay credits are
                                             untouched, and the new burst starts as in the first row.
``rst_ni`` mid-replay                        All credits free, both counts zero. The first request after the
                                             release can take a credit in its first clock.
``presetn`` mid-replay                       No effect on the scheduler or its credits.
===========================================  ================================================================

Window shift
~~~~~~~~~~~~

hm_track moves the windows of a burst when the sampling clock drifts. An
order (``shift_valid_i``, ``shift_i``) formed with the correction of data
symbol d carries ``symbol`` = d + 3 and names frame m_s = ``symbol`` + 2.
The scheduler takes it when all of these hold:

* ``replay`` is 0,
* ``burst_id`` is that of the burst whose frames are being requested,
* ``symbol`` is at least 3 (``HmSymbolCredits``).

Other orders are ignored. A symbol below 3 cannot come from the landing
rule, because d + 3 >= 3, so it is a symbol above 1023 that wrapped in the
10-bit field and its frame never comes. Replay frames take no orders.

A taken order waits in a queue of two entries. It lands when frame m_s is
the next frame to be requested: f of that frame and of every later frame
of the burst moves by one sample, later when ``later`` is 1 and earlier
when it is 0. Two orders that name the same frame both land on it. The
shift is visible outside the scheduler only through ``first_sample`` and
``desc.first_time``, which are equal, and through ``prefix_skipped``, which
keeps f_m = f_(m-1) + N + ``prefix_skipped``. hm_nco takes the phase from
the time index, so a moved frame is derotated correctly without further
action.

A landing takes one clock and restarts the settling of the start
conditions, so the time rule is always evaluated on the moved position. A
frame moved later waits one more sample, one moved earlier may start one
sample sooner, and neither reads a sample before it has entered the input
ring. The landing normally falls in the settling clocks after the previous
request and delays nothing.

The landing rule guarantees that an order arrives before its frame is
requested. Live frames hold at most three credits (Credits above), so data
frame d + 3 needs a credit that hm_eq frees only after the readout of
symbol d, and that readout waits for the correction with which the order
is sent. An order that names a frame already requested is
ignored and fires an assertion. An order whose frame never comes (a symbol
past the burst's last, or a cut) stays queued until the next burst starts
and is then dropped. ``rst_ni`` empties the queue.

At most two orders wait at once when hm_track's orders are at least two
symbols apart, which holds for every drift in the table below. An order
into a full queue fires an assertion.

Supported drift
~~~~~~~~~~~~~~~

Let δ be the offset between the transmitter's and the receiver's sample
clocks. Against a fixed window a symbol moves by u = δ (N + CP) samples per
symbol, so a burst of S symbols moves by S u in all. The window of a frame
starts A = ``HmWindowAdvance`` = 4 samples before the useful part of its
symbol, less two errors:

* the acquisition timing error, at most 2 samples (target 1), and
* the drift that no landed shift has removed yet.

hm_track orders a shift when its filtered drift reaches 3/4 sample against
the shifts already ordered (Pilot tracker section, Window shift). Its slope
filter is a least-squares line fit, which follows a constant drift without
lag, so the filtered drift of the frame of symbol d that sends an order is
at most 0.75 + u. Frames d + 1 and d + 2 are still read unmoved, and frame
d + 3 is moved. The largest drift left in a window is therefore
0.75 + 3u, in frame d + 2, and the window stays inside the prefix while

.. math::

   2 + 0.75 + 3\,u \le A = 4, \quad\text{so}\quad
   |\delta| \le \frac{5}{12\,(N + CP)}

This bound also keeps consecutive orders at least two symbols apart, so
the queue of two orders never overflows. The estimation noise of the
filtered drift comes on top and is not part of the bound. The bound covers
the window position only. The tracking is specified up to 20 ppm, and
larger drifts are not specified.

A start on a later path of a dispersive channel (Acquisition section) puts
the window past the start of the earlier paths' useful part, and their next
symbol then leaks into the window.

============================  ======  =========  ============  =================================  =====================
geometry                      N + CP  bound      u at 20 ppm   drift over 1023 symbols at 20 ppm  worst error at 20 ppm
============================  ======  =========  ============  =================================  =====================
N = 2048, CP = 128            2176    191 ppm    0.044 sample  44.5 samples                       0.88 sample
N = 2048, CP = 512 (longest)  2560    163 ppm    0.051 sample  52.4 samples                       0.90 sample
N = 128, CP = 8               136     3,060 ppm  0.003 sample  2.8 samples                        0.76 sample
============================  ======  =========  ============  =================================  =====================

Every legal geometry therefore supports at least 20 ppm either way, with a
wide margin. At N = 2048, CP = 128 and 20 ppm, a burst of 1,023 symbols
needs 44 or 45 shifts, one about every 23 symbols, and its windows start at
least 4 - 2 - 0.88 = 1.12 samples before the useful part. A window can also
lie up to 4 + 2 + 0.88 samples inside the prefix, so the channel's delay
spread must fit in the rest of the prefix.

Transform
---------

Pipeline
~~~~~~~~

The transform takes the frame's size from the slot that ``desc_i.slot``
names and its lanes from ``desc_i.ant_frame``, so n_act here is the number
of ones in ``desc_i.ant_frame``. ``ant_use`` of a live frame is replaced as
described under Combining set, and every other descriptor field passes
through unchanged.

The pipeline has n_max = log2 of the build's largest size physical stages,
stage j with a delay of 2^(n_max - 1 - j) vectors, that is 2^(n_max - 1 - j)
n_act beats. A frame of size 2^n enters at stage n_max - n and uses the
last n stages. Each antenna's samples pass through the same arithmetic as
if they were alone, and the antennas never mix. The descriptions below
are for one antenna, with x(t), t = 0 .. N - 1 the 14-bit integer inputs.

When n is odd, the first stage is a radix-2 stage over the whole frame:

.. math::

   y(i) = x(i) + x(i + N/2), \qquad
   y(i + N/2) = T_N^{\,i}\,\bigl(x(i) - x(i + N/2)\bigr), \qquad
   0 \le i < N/2

and the rest runs on the two halves of y separately, each as a
radix-2\ :sup:`2` transform of size N/2. When n is even, the whole frame is
a radix-2\ :sup:`2` transform of size N.

A radix-2\ :sup:`2` step on a block z of size M (M = 4, 16, 64 ...) is:

.. math::

   u(i) = z(i) + z(i + M/2), \quad u(i + M/2) = z(i) - z(i + M/2),
   \quad 0 \le i < M/2

.. math::

   v(hM/2 + i) = u(hM/2 + i) + q_h(i), \quad
   v(hM/2 + M/4 + i) = u(hM/2 + i) - q_h(i), \quad 0 \le i < M/4

with q_0(i) = u(M/4 + i) and q_1(i) = -j u(3M/4 + i), where
-j (a + jb) = b - ja exactly. If M > 4, each v(r M/4 + i) with r = 2h + k
(h, k in {0, 1}) is then multiplied by T_M^{i (h + 2k)} and the step
recurses on the four quarters of v. At M = 4 no twiddle is applied.

The frame's output order is the order of this recursion, so output position
p carries bin k = bitrev_n(p), the n-bit reversal of p. ``bin_o.bin`` gives
k directly.

Arithmetic
~~~~~~~~~~

Butterflies and the -j rotation are exact integer operations. The only
rounding inside the pipeline is the twiddle multiply, for a value v and a
twiddle w = w_re + j w_im:

.. math::

   \mathrm{re} = \lfloor (v_{re} w_{re} - v_{im} w_{im} + 2^{13}) / 2^{14}
   \rfloor, \qquad
   \mathrm{im} = \lfloor (v_{re} w_{im} + v_{im} w_{re} + 2^{13}) / 2^{14}
   \rfloor

The products are formed with three multipliers, w_re (v_re + v_im),
v_re (w_im - w_re) and v_im (w_re + w_im), whose sums and differences give
the two numerators above exactly, so the result is the same as with four.

T_M^e means the table twiddle W(e 2048 / M) described below. The word
width grows by one bit per stage, from 15 bits at the first stage of the
large build to 26 bits at its output (24 in the small build). An input
magnitude below 2^13 sqrt(2) can grow by at most 2 per stage, so no
intermediate value can overflow and nothing inside the pipeline saturates.

Twiddle table
~~~~~~~~~~~~~

The table holds two 15-bit unsigned values for i = 0 .. 256:

.. math::

   c(i) = \lfloor 16384 \cos(2\pi i / 2048) + 0.5 \rfloor, \qquad
   s(i) = \lfloor 16384 \sin(2\pi i / 2048) + 0.5 \rfloor

For an index e from 0 to 2047, write e = 512 q + r with 0 <= r < 512. Let
(C, S) = (c(r), s(r)) when r <= 256 and (C, S) = (s(512 - r), c(512 - r))
otherwise. Then

=====  ========  ========
q      W re      W im
=====  ========  ========
0      C         -S
1      -S        -C
2      -C        S
3      S         C
=====  ========  ========

which is the rounded value of 16384 exp(-j 2 pi e / 2048). The table is a
generated constant file, rtl/common/hm_twiddle_rom.sv, written by the
script rtl/common/gen_twiddle_rom.py beside it. The acquisition engine
shares the same table.

Block floating point
~~~~~~~~~~~~~~~~~~~~

Every antenna a of a frame gets its own exponent. Let P_a be the largest
of \|re\| and \|im\| over the frame's beats of that antenna, and b_a the
bit length of P_a (the smallest b with P_a < 2^b, 0 for P_a = 0). Then

.. math::

   e_a = \max(0,\; n + b_a - 16)

With X the 26-bit pipeline output, the bin is

.. math::

   \mathrm{bin} = \lfloor (X + 2^{e_a - 1}) / 2^{e_a} \rfloor
   \quad (e_a > 0), \qquad \mathrm{bin} = X \quad (e_a = 0)

saturated to 18 bits. The bound \|X\| < N P_a sqrt(2) + 1 keeps the bin
below 2^16 sqrt(2) in magnitude, so the saturation never acts.
``desc_o.exponent[a]`` carries e_a for every antenna in ``desc.ant_frame``,
and the exponent of an antenna outside it is 0.

You can read a bin as

.. math::

   \mathrm{bin}_a(k) \, 2^{e_a} \approx \sum_{t=0}^{N-1} x_a(t)\, e^{-j 2 \pi k t / N}

the unnormalized DFT of the 14-bit derotated samples. A full-scale bin is
2^17 2^{e_a}.

Error bound
~~~~~~~~~~~

The signal-to-quantization-noise ratio, measured over all bins of a frame
against ``numpy.fft.fft`` of the same integer input divided by 2^{e_a},
is at least:

============================================================  ==========
input (per antenna, every N from 128 to the largest)          SQNR
============================================================  ==========
uniform random integers over the full 14-bit range            60 dB
one complex tone of amplitude 8000 on a bin                   60 dB
complex Gaussian, rms 1400 per component, clipped to 14 bits  55 dB
============================================================  ==========

The output rounding dominates. The twiddle roundings add about N/9 LSB^2 of
input-referred noise per component, which is more than 15 dB below it for
these inputs.

Timing
~~~~~~

The beats of a frame must arrive on consecutive clocks. Frames of the same
geometry can follow each other with any gap, including none. A frame of
another geometry must not enter until ``idle_o`` is high, which the
scheduler ensures. A frame whose beats stop before its last is dropped, as
described below.

The pipeline advances on every clock whether or not a beat arrives, so
each frame drains without waiting for the next one. The first bin of a
frame leaves

.. math::

   D = (N - 1)\, n_{act} + n + 6 \lfloor (n - 1)/2 \rfloor + 3

clocks after its first beat (``rot_valid_i`` with ``first``), and the
frame's bins leave on N n_act consecutive clocks, so the last bin also
leaves D clocks after the last beat. At N = 2048 and n_act = 4, D = 8232.
The descriptor leaves beside the first bin. ``idle_o`` is low from the
first beat of a frame until its last bin has left.

Within one output position the antennas follow in ascending order, as at
the input.

Dropped frames
~~~~~~~~~~~~~~

A clock without a beat while a frame still owes beats drops that frame. The
next frame must not start in that clock. A drop marker then follows the
frame's last beat through the stages. A stage whose output run for the
frame has not started yet cancels it, and a stage whose run has started
ends it and passes the marker on with the run. Each stage delays its run by
its delay-line length, so a frame that stopped after k beats reaches the
output only when k > (N - 1) n_act. The input ring stops a frame only while
at most N - 2 of its vectors have been read in full, so k <= (N - 1) n_act
and no bin or descriptor of a dropped frame ever leaves. The marker leaves the last stage n + 6 floor((n - 1)/2) + 1
clocks after the clock without a beat (42 at N = 2048), and in that clock the frame counts as done for ``idle_o`` and for the
scheduler's frames in flight and live credits.

Cancelled frames
~~~~~~~~~~~~~~~~

The transform keeps the tightest live cut of each recent burst in one of
four records, chosen by the two low bits of the burst id. A record is
cleared when a burst with its index is admitted, and a later cut of the
same burst never loosens it. Cuts with ``replay`` = 1
are ignored. When the first output position of a frame is reached, the
frame is cancelled if it is a live frame (``replay`` 0) whose burst's
record holds a cut that covers it. A cut covers a data frame when it has
``none_valid`` set or ``last_valid`` below the frame's ``symbol``, and a
CES2 frame when it has ``none_valid`` set. CES1 frames are never cancelled.
A cut counts for a frame when
it arrives at least 3 clocks before the frame's first bin would leave.

A cancelled frame runs through the last stage as usual, but no bin and no
descriptor of it leaves, so hm_chest and hm_eq never see it. Its end still
counts for ``idle_o`` and for the scheduler's frames in flight, so a frame
of another geometry still waits for it. In the clock after its first
output position the transform returns the frame's live credit to the
scheduler on an internal pulse. ``final_valid_o`` has already reported the
frame after its last beat.

The input ring stops a frame beyond a cut while at most N - 2 of its
vectors have been read in full, and the cancel covers the rest: a frame in
its last vector at the cut, and one read whole whose output has not
started. Its credit is back in the scheduler's count in the clock in which
its first bin would have left. The ring issues the first read of the last
vector no later than the clock after the cut, and its beats reach the
transform 13 clocks after their reads (2 in hm_acq and 11 in hm_nco), so
the credit is back at most

.. math::

   n + 6 \lfloor (n - 1)/2 \rfloor + 17

clocks after the cut (42 at N = 128 and 58 at N = 2048). A frame whose
output has started before the cut still leaves whole, and hm_eq discards
it, or hm_chest if it is a CES2 frame.

Memories
~~~~~~~~

Each stage keeps its delay line of 2^(n_max - 1 - j) x 4 words (large
build) of twice its data width. A delay line of at most 4096 bits is a
shift register of flops. Its length is always n_act times the stage's span,
so it is read at one of four taps. Larger ones of at most 1024 words use ``hm_ram_1r1w``, and the rest
use ``hm_ram_sp`` with two words per address, read and written on
alternate clocks. Every RAM read word is registered before it reaches the
butterfly, because an SRAM macro's slow-corner access time leaves too little
of the clock period for the adders. The address of each read is known ahead,
so the read is issued one clock earlier and the stage latency is unchanged.

=======  ========================  =========================  =========
stage    large build               small build                kind
=======  ========================  =========================  =========
0        4096 x 32 (2048 x 64)     512 x 32                   sp / 1r1w
1        2048 x 34 (1024 x 68)     256 x 34                   sp / 1r1w
2        1024 x 36                 128 x 36                   1r1w
3        512 x 38                  64 x 38 (flops)            1r1w
4        256 x 40                  flops                      1r1w
5        128 x 42                  flops                      1r1w
6 - 10   flops                     --                         flops
=======  ========================  =========================  =========

The large build holds about 276 kbit of delay lines and the small build
about 33 kbit.

Reset
-----

``rst_ni`` clears the scheduler (bursts, credit counts, frames in flight), the
drop and cut records and the transform's control (frame timing, exponents,
descriptors). A frame
cut by the reset never leaves, and no bin or descriptor leaves until a
frame has entered after the release. The delay lines are not cleared,
because their contents only reach the output after being overwritten by a
frame.

Unit testbench
--------------

The testbench in dv/tests/unit/fft/ runs on both builds with
``pytest dv/tests/unit/fft``. It drives the transform directly and plays
hm_acq, hm_nco, hm_chest and hm_eq around the scheduler. Every bin is
compared bit for bit with the Python model of this section
(``fft_model.py``), every exponent and the latency D are checked, and each
frame of the first three input kinds is measured against NumPy.

==============================  ===============================================================
test                            what it checks
==============================  ===============================================================
transform_sizes_and_antennas    every N and every antenna count, uniform and tone frames, with
                                and without gaps
transform_gaussian_and_small    Gaussian frames for the SQNR bound, tiny frames for e_a = 0
transform_geometry_changes      random sizes and antenna sets, back to back within a geometry
transform_reset_mid_frame       reset inside a frame, nothing leaves afterwards, exact frames next
transform_dropped_frames        frames stopped after 1 beat, around half a frame and with one
                                vector left, no bin of them leaves, neighbours exact, then idle
transform_combining_set         ``ant_use`` on ``desc_o`` and ``final_o`` against the Combining
                                set rule: a drop after the frame's last vector keeps the antenna
                                although the request left it out, drops inside the frame at and
                                one after its last vector, every antenna gone, a replay frame, an
                                antenna late at the burst start, a held drop whose vector moves,
                                drops after a newer admission, ``final_valid_o`` two clocks
                                after the last beat
sched_just_in_time              request fields, start rule, ring reads never ahead of the ring,
                                backlog, antenna dropped in mid burst (lane kept, combining set
                                without it)
sched_credits                   three live frames without returned credits (the live limit),
                                one frame per returned credit
sched_chest_wait                first data frame waits for its burst in either bank
sched_chest_early               first data frame N + 112 clocks after CES2 entered, and the
                                fallback while an older bank is not ready
sched_cut                       cut at a symbol, ``none_valid``, foreign and replay cuts ignored
sched_cut_last_vector           three live credits held by CES1, CES2 and data frame 0 of a late
                                burst, a cut with ``none_valid`` in that frame's last vector,
                                after its last beat and in the last clock that cancels it: no
                                bin or descriptor of the frame leaves, its credit is back by its
                                first bin's clock and the next burst's CES1 is raised on it; a
                                cut one clock later leaves the frame whole
sched_two_bursts                old burst's frames first, new burst whole after a cut
sched_geometry_wait             new geometry raised only after the old frames left
sched_reset_mid_burst           reset in mid burst, admission in the first clock after it
==============================  ===============================================================

The window shift and the replay frames are tested on hm_fft_sched alone,
on both builds, with ``pytest dv/tests/unit/fft/test_fft_sched.py``. Every
request is compared with f_m and ``prefix_skipped`` as given above, every
start with the time rule, and every replay request with its offer. The
replay bench plays the input ring and hm_replay as hm_top joins them, and
hm_chest and hm_eq with fixed delays.

===========================  ===============================================================
test                         what it checks
===========================  ===============================================================
shift_later_and_earlier      orders both ways land on their frame and every later one, two
                             orders waiting at once, an order just before its frame, ignored
                             orders (other burst, replay, wrapped symbol, past the end),
                             start rule on moved windows
shift_under_backpressure     orders both ways with ``req_ready_i`` high in one clock of five
shift_dropped_with_burst     an order past the last symbol never moves the next burst
shift_reset_mid_burst        reset with an order pending, admission in the first clock after
                             it
shift_near_decision          orders from 6 clocks before to 1 clock after the start decision
                             of their frame
replay_free_slots            24 replay frames between the frames of a 40-symbol live burst
                             (N = 128, two antennas, R = 4), every live frame within 8
                             clocks of its time rule
replay_credit                two replay frames without returned credits, then one per
                             returned replay credit, and live credits that do not release
                             a third replay frame
replay_credit_split          live frames keep three credits while replay frames hold two,
                             replay frames keep two while live frames hold three, and a
                             returned replay credit stays free beside a late live burst
replay_last_credit_ces1      replay frames holding two credits for two bursts back to back,
                             every live frame on its time rule, and a late CES1 after two
                             replay frames, their credits back before data frame 2
replay_live_full_load        40-symbol live burst at N = 128, CP = 8 with replay frames in
                             its slots, four antennas at R = 8 (two at R = 4 in the small
                             build), no live frame delayed, one replay frame per symbol
                             period
replay_chest_early           antenna dropped after CES2 with a replay frame before the first
                             data frame, which keeps CES2's lanes, combines without the
                             antenna and leaves its first bin after the bank is ready
replay_two_per_period        one-antenna live burst at N = 128, CP = 8, two replay frames in
                             most symbol periods, no live frame delayed
replay_live_drop             live antenna dropped during a two-antenna replay, live frames
                             keep both lanes, CES1 before the replay frame has left the
                             transform, no late data frame while a replay frame holds a credit
replay_live_2048             N = 2048, CP = 128, two antennas, R = 4 (large build), one replay
                             frame per symbol period, no live frame delayed
replay_bank_wait             CES1 without a free bank, with an older replay bank, while
                             another CES1 is on its way, and the first data frame on a live
                             bank of the same burst id
replay_geometry              a replay frame of another geometry after the frames in flight
                             have left, same-geometry frames back to back
replay_withdrawn_after_cut   credit returned around a replay cut in cycle x with the offer
                             withdrawn from x + 2, and the count of the frames that follow
===========================  ===============================================================

With ``HM_FULL=1`` the size sweep adds a Gaussian frame per size and
antenna set, and the geometry test runs 40 frames instead of 10.

The lowest SQNR measured in the large build was:

=======  =========  ======  ==========
N        uniform    tone    Gaussian
=======  =========  ======  ==========
128      80.0 dB    85.4    73.7
256      77.5       85.5    72.6
512      74.6       82.3    64.5
1024     66.0       83.1    61.6
2048     69.0       82.6    58.8
=======  =========  ======  ==========

