Replay
======

In block mode a burst is received twice. The live pass runs exactly as in
successive mode, except that its frames carry emit = 0, so no record leaves.
While it runs, hm_replay copies the useful samples of every frame of the
burst into the replay store. After the live pass it replays the stored frames
through the replay context of hm_nco and the FFT with the final frequency
word, in FFT slots that live traffic leaves free. hm_chest estimates the
channel afresh from the replayed CES1 and CES2, hm_track corrects the
replayed data symbols as it does live ones, and only the replayed frames
produce records.

The store holds 16,384 complex samples in the large build and 4,096 in the
small build (``Build.replay_depth``). It is one ``hm_ram_1r1w`` of
``replay_depth`` words of 24 bits (``{re, im}``, 12 bits each), so a write
from the live pass and a read for a replay can happen in the same clock. Up
to ``HmReplayEntries`` (4) bursts are held at once. Two small tables of
``replay_depth / HmReplayMinFrame`` entries (128 in the large build, 32 in
the small) keep per stored frame its ``first_time`` and combining set, and
its frequency word. No frame is smaller than ``HmReplayMinFrame`` (128) samples,
so these tables can never fill before the store does.

Store and fit
-------------

A burst takes a store entry when hm_ctrl admits it with emit = 0. hm_ctrl
sets emit = 0 only for a block-mode burst that fits:

.. math::

   (2 + S)\, N\, n_{act} \le F

where S, N and n_act (the number of ones in ``ant_mask``) come from the
burst's configuration slot and F is ``store_free_o`` in the cycle of the
admission. ``store_free_o`` is the store depth minus the samples that held
entries occupy, and 0 while all four entries are held. A block-mode burst
that does not fit is admitted with emit = 1 and fallback = 1 and runs in
successive mode. A burst that fills the store exactly fits, and one that
needs one sample more does not.

An entry occupies (2 + S) N n_act consecutive addresses of the store,
taken modulo the depth, starting where the previous entry ended, and 2 + S
consecutive table entries in the same way. Entries are released in
admission order, so the free space is always one contiguous range. An entry
that a cut drops keeps its space until every older entry has been released.
For an admission in cycle c, the entry takes live frames whose first beat
arrives in cycle c + 2 or later, ``store_free_o`` is lowered from cycle
c + 2 and ``replay_pending_o`` is high from cycle c + 3. Two admissions must
be at least 3 clocks apart, which the burst sequencer always satisfies.

Frame m of an entry (m = 0 for CES1, 1 for CES2 and d + 2 for data symbol
d) starts at store address

.. math::

   a_m = b + m\, N\, n_{act} \pmod{D}

where b is the entry's first address and D the store depth. The samples of
a frame lie at a_m, a_m + 1, ... in the order in which they arrived. Every
live frame of a burst carries the lanes of all n_act antennas, including one
that was dropped, so every frame fills its range.

Live pass
---------

hm_replay watches the frame beats that the input ring sends to hm_nco. A
frame is written when its descriptor has ``replay`` = 0, its ``burst_id``
belongs to an entry whose live pass is still running, and its kind is CES1,
CES2 or data. Every beat of such a frame is written, from the first to the
last, N times the number of ones in ``desc.ant_frame``.

hm_replay also watches the final descriptors that hm_fft reports when a
frame's last beat has entered the transform (``final_valid_o`` and
``final_o`` of hm_fft, FFT and frame scheduler section, Combining set). For
a live frame of an entry still in its live pass it writes ``first_time``
and the final ``ant_use`` into the time table, and ``desc.freq``, the word
that the live context used for that frame, into the frequency table.

The store therefore keeps every antenna of the burst's mask, and the time
table keeps the combining set of each frame as it was taken at the frame's
last sample. A replay transforms the same lanes as the live pass and
combines, frame by frame, the antennas that the live frame combined. A
burst with a drop therefore gives the records of a live pass that had used
the final frequency word.

The live pass of an entry ends when frame L has been written and its
final descriptor recorded, where L is the last frame to replay. L is S + 1 for
a burst that is not cut. A cut with ``replay`` = 0 that names the burst
lowers L to ``last_valid`` + 2, and a cut with ``none_valid`` set drops the
entry, which then only waits for its release in admission order. Frames
above L that still arrive are written but never replayed. The input ring
can stop such a frame at the cut (Acquisition section, Frames beyond a
cut). Its beats up to the stop are written, and it is never reported as
written.

Replay pass
-----------

Offer
~~~~~

The oldest held entry whose live pass has ended is replayed. Its frames go
out in order, m = 0 to L. For each one hm_replay presents the request that
the frame scheduler is to issue on ``offer_o`` with ``offer_valid_o`` high.
The frame scheduler decides when the frame fits into a free slot, and then
raises ``req_valid_i`` with ``req_i`` equal to ``offer_o``.

===========================  =====================================================
field of ``offer_o``         value
===========================  =====================================================
``replay``                   1
``first_sample``             ``first_time`` of live frame m
``prefix_skipped``           cp_len - 4 for m = 0, cp_len otherwise
``fft_log2``                 the burst's fft_log2
``ant_mask``                 the burst's ``ant_mask``, limited to the build's antennas
``desc.replay``              1
``desc.burst_id``            burst id
``desc.slot``                the burst's configuration slot
``desc.kind``                CES1 (m = 0), CES2 (m = 1), data (m >= 2)
``desc.symbol``              m - 2 for data frames, 0 otherwise
``desc.last_symbol``         1 for m = S + 1
``desc.emit``                1
``desc.aborted``             0
``desc.fallback``            0
``desc.ant_frame``           same as ``ant_mask``
``desc.ant_use``             ``ant_use`` of live frame m
``desc.exponent``            0
``desc.first_time``          ``first_time`` of live frame m
``desc.freq``                the final frequency word
===========================  =====================================================

The final frequency word is ``desc.freq`` of live frame L as it left
hm_nco, that is the live context's word after the last update that landed
in the burst. An update whose landing symbol lies beyond L is not part of
it. hm_nco loads the replay context with this word at the replayed CES1,
with phase 0. Because every replayed frame carries the first_time of its
live frame, the phase then steps by F (N + CP) from one symbol to the next,
window shifts included, as the derotator specification defines.

The first offer of an entry is valid in cycle t + 9 when the last beat of
live frame L arrived in cycle t, or in cycle r + 7 when hm_fft reported the
final descriptor of that frame in cycle r, whichever is later, provided that no
older entry is still held. Every later offer is valid in cycle c + 3 when
the previous one was taken in cycle c. The replay of an entry starts two
clocks before its first offer is valid. The offer does not change while
``req_valid_i`` is high. When a cut in cycle x lowers L below the next
frame, or drops the entry, the offer is withdrawn from cycle x + 2, or from
the clock after a pending request has been taken, and the entry is released
once its last frame has been read. Such a cut can come after the replay has
started, because the new burst locks about two training blocks after its
start. Frames taken before it still run through the FFT, and hm_chest drops
the replayed CES frames of a burst that a cut leaves with none valid.

Reader
~~~~~~

A request is taken in a cycle in which ``req_valid_i`` and ``req_ready_o``
are high. ``req_ready_o`` is high when the reader is idle or issues the last
read of its frame, and low in reset and in the first clock after it. The
first beat leaves on the third clock edge after the take (the take in cycle
c, the first beat in cycle c + 3), and the frame's N n beats follow on
consecutive clocks, where n is the number of ones in ``ant_mask``. Frames
can follow each other with no gap. This is the timing of the input ring, so
hm_top can join the two beat streams without a gap or an overlap. The
descriptor leaves beside the first beat and equals the ``desc`` field of the
offer that was taken.

Within a vector the antennas follow in ascending order, as they did in the
live pass. The store word is taken straight from the RAM wrapper into the
beat register, with no logic in between.

The reader serves every request it takes from the address of the current
offer, whatever the request holds. An assertion reports a request that
differs from the offer.

An entry is released after the last read of its frame L, and
``store_free_o`` rises in cycle x + 3 when that read was issued in cycle x.
An entry dropped by a cut is released as soon as no read of it is under way
and every older entry has been released. A release frees the entry's store
space and table entries.

Replay timeout
~~~~~~~~~~~~~~

``replay_timeout_i`` (the REPLAY_TIMEOUT register) bounds the time that a
replay may go without progress. A counter runs in every clock in which the
oldest entry's live pass has ended, the entry has frames left to offer and
has not been dropped, the reader is idle and ``req_valid_i`` is low. The counter restarts at every take and
at the start of each entry's replay. The reader is busy with a frame taken
in cycle c in cycles c + 1 to c + N n, and idle otherwise. The replay is aborted in the T-th
consecutive clock that the counter runs, where T is ``replay_timeout_i``,
or in the next such clock if T is lowered below the count. A value of 0
disables the timeout.

The counter also runs while hm_chest estimates the replayed CES2, because
no data frame can be offered before that estimate is ready. With F = N
n_act the clocks of one replay frame, the reader is idle from the end of
the CES2 frame while that frame passes the transform (about F clocks and
its pipeline), while hm_chest finishes its pass N + 103 + A clocks after
the last bin (Channel estimator section, Timing), and until the first
data frame is raised and taken. This is about F + N + 150 clocks, and 532
clocks were measured at N = 128 with two antennas. When the other bank's
pass is still running, the estimate waits up to N + 3 clocks more. A
smaller T would abort every replay right after its channel-estimation
frames, so hm_ctrl passes on a nonzero REPLAY_TIMEOUT of at least

.. math::

   T_{min} = (n_{act} + 2) N + 256

with N and n_act of the active set, which covers F + 2N + 153 with about
100 clocks to spare. A smaller nonzero value acts as T_min (768 clocks at
N = 128 with two antennas, 12,544 at N = 2048 with four). The active set
gives the geometry of every pending replay, because a set of another
geometry is not activated while a replay is pending (Control unit
section, Activation). T_min does not cover the hold of a replay by the
first frames of a live burst (FFT and frame scheduler section, Replay
frames), which lasts up to about three symbol periods, so a value between
T_min and that hold can abort a replay when a live burst starts beside
it. Set T to several symbol periods of the largest geometry in use to
avoid this (the reset value covers N = 2048).

An abort withdraws the offer and releases the entry, so ``store_free_o``
rises one clock after ``abort_valid_o``. ``abort_valid_o`` is high for one
clock, the clock after the T-th, with ``abort_o``:

================  ============================================================
field             value
================  ============================================================
``burst_id``      burst id
``slot``          the burst's configuration slot
``last_valid``    the last data symbol whose frame was taken, 0 when none was
``none_valid``    1 when no data frame was taken
``dropped``       the data symbols up to L - 2 that were not taken
================  ============================================================

hm_ctrl turns the abort into a cut with ``replay`` = 1, so hm_eq closes the
burst with an abort record after the record of ``last_valid``, hm_chest
frees the bank if none is valid, and the records already under way still
leave. A burst that overlapped the stored burst's last symbols can lock
after the abort. Its preemption cuts the stored burst again, with
``replay`` = 0, when it keeps fewer symbols than the abort (Control unit
specification, Burst end and cuts). The entry is gone by then, so
hm_replay ignores that cut, and hm_eq discards the replayed records beyond
the new last valid symbol that have not yet left.

Interaction with live traffic
-----------------------------

=====================================  =============================================================
event                                  outcome
=====================================  =============================================================
live burst arrives during a replay     Live frames have priority. The replay continues in the free
                                       slots, and its records interleave with the live burst's at
                                       record boundaries. If the new burst is in block mode it is
                                       stored when it fits the store left over, and replayed after
                                       the current replay.
preemption during a replay             The preemption cuts the live burst only. A replaying burst
                                       has no live frames left and is not affected. If the cut
                                       live burst is stored, it is replayed up to its last valid
                                       symbol, and hm_eq closes it with its abort record after that
                                       symbol's record.
preemption in a stored live pass       L becomes ``last_valid`` + 2, or the entry is dropped when
                                       none is valid.
set with another geometry committed    hm_ctrl does not activate it while ``replay_pending_o`` is
                                       high, and while it waits every new burst runs in successive
                                       mode with the fallback flag.
``rst_n`` during a replay              Every entry is dropped and the store is empty. The replay
                                       ends with no abort record, and the decoder discards a record
                                       cut by the reset as for any other record.
=====================================  =============================================================

Ports
-----

=====================  ========================  ===  =========================================================
port                   type or width             dir  meaning
=====================  ========================  ===  =========================================================
``clk_i``              1                         in   clock
``rst_ni``             1                         in   asynchronous reset, active low
``cfg_slots_i``        ``hm_cfg_slots_t``        in   committed configuration slots
``replay_timeout_i``   24                        in   REPLAY_TIMEOUT in clocks, 0 off, raised to T_min
``burst_valid_i``      1                         in   burst admitted (one-cycle pulse)
``burst_i``            ``burst_t``               in   admitted burst (``hm_burst_t``), stored when emit = 0
``cut_valid_i``        1                         in   burst cut (one-cycle pulse)
``cut_i``              ``cut_t``                 in   cut (``hm_cut_t``), only ``replay`` = 0 is used
``live_beat_valid_i``  1                         in   input ring frame beat valid
``live_beat_i``        ``beat_t``                in   input ring frame beat (``hm_frame_beat_t``)
``live_desc_valid_i``  1                         in   input ring descriptor valid, beside the first beat
``live_desc_i``        ``desc_t``                in   input ring descriptor (``hm_desc_t``)
``final_valid_i``      1                         in   hm_fft final descriptor valid (one-cycle pulse)
``final_i``            ``desc_t``                in   hm_fft final descriptor, ``freq`` and ``ant_use`` final
``store_free_o``       15                        out  free store samples for a new burst
``replay_pending_o``   1                         out  a stored burst has not finished its replay
``offer_valid_o``      1                         out  next replay frame ready to be requested
``offer_o``            ``req_t``                 out  next replay frame request (``hm_frame_req_t``)
``req_valid_i``        1                         in   replay frame request valid
``req_ready_o``        1                         out  replay frame request taken
``req_i``              ``req_t``                 in   replay frame request
``beat_valid_o``       1                         out  replay frame beat valid
``beat_o``             ``beat_t``                out  replay frame beat
``desc_valid_o``       1                         out  descriptor valid, beside the first beat
``desc_o``             ``desc_t``                out  descriptor of the replay frame
``abort_valid_o``      1                         out  replay timeout (one-cycle pulse)
``abort_o``            ``abort_t``               out  abort (``hm_replay_abort_t``)
=====================  ========================  ===  =========================================================

The parameter ``Build`` (``hm_build_t``) selects the store depth and the
antenna count. ``store_free_o`` is 15 bits wide in both builds and never
exceeds the depth. ``replay_pending_o`` is high from the admission of a
stored burst until its release, and is registered.

Duties of the other units
-------------------------

Frame scheduler (hm_fft)
   It issues a replay request only in a cycle in which ``offer_valid_o`` is
   high, as an exact copy of ``offer_o``, and holds it until it is taken.
   Live frames go first. A replay frame of N n clocks starts only if it
   ends before the next live frame must start. It needs a credit like any
   frame. A replay CES1 needs a free hm_chest bank, and the first replayed
   data frame waits for the bank whose ``bank_burst`` and ``bank_replay``
   match its descriptor. The geometry rule applies to replay frames as to
   live ones. Window shift orders with ``replay`` = 1 are ignored, because
   replayed frames keep the read positions of the live pass.
   It reports the final descriptor of every frame, with the combining set
   taken at the frame's last sample.
hm_nco
   The replay context is loaded at the replayed CES1 with ``desc.freq`` and
   phase 0, and it takes updates with ``replay`` = 1. Its rules need no
   change.
hm_eq
   Replayed frames carry emit = 1 and produce the burst's records. A cut
   with ``replay`` = 1 from a replay timeout is handled like any cut, and the
   abort record follows the record of its ``last_valid``.
hm_ctrl
   ``replay_pending_i`` comes from ``replay_pending_o``, and activation
   keeps its rule for a set with another fft_log2, cp_len, sample_period or
   ant_mask. At admission a block-mode burst gets emit = 0 when it fits by
   the rule above and no such set waits, and emit = 1 with fallback = 1
   otherwise. An abort becomes a cut with ``replay`` = 1 on ``cut_o``, adds
   ``dropped`` to CNT_DROPPED_SYMBOLS, counts one abort, records cut cause 5
   (replay timeout) and sets BURST_ABORT. A second cut of a burst that was
   cut in its live pass is allowed for this cause, and a preemption after
   the abort still cuts the burst when it keeps fewer symbols.
hm_top
   Every frame request goes to both sources. The input ring gets
   ``req_valid`` when ``req.replay`` is 0 and hm_replay is ready, hm_replay
   gets it when ``req.replay`` is 1 and the ring is ready, and the scheduler
   sees the AND of both readies. The beat and descriptor streams of the
   ring and of hm_replay are joined into hm_nco, and they never overlap,
   which an assertion in hm_top checks for beats and descriptors.
   hm_replay's live inputs are the ring's outputs before the join, and its
   ``final`` inputs are hm_fft's ``final_valid_o`` and ``final_o``. hm_ctrl takes the
   abort on its scalar ports (burst id, slot, last valid, none valid,
   dropped).

Reset
-----

``rst_ni`` drops every entry, clears the allocation, the offer, the reader
and the timeout, and drops every beat in flight. The store and the tables
are not cleared, because a location is read only after it has been written
for the entry that reads it. An admission in the first clock after the
release is taken.

Memories and timing
-------------------

The store of the large build maps to 16 two-port macros of 1024 x 32
words, of which 24 bits are used. The small build needs 4 of them by the
same rule, which has not been synthesized. The two tables stay in flops
(3,584 and 4,096 bits in the large build). The store word
passes from the macro through the wrapper's bank multiplexer straight into
the beat register, which is the critical path of the unit.

``make -C syn synth-units UNITS=hm_replay`` on the large build gave a cell
area of 5.09 mm² including the macros and a worst setup slack of +1.83 ns
at the slow corner (macro read to ``beat_o``), before placement and without
wire delay. The fast corner showed hold violations of up to 0.50 ns on the
write inputs of the macros, which are left to the hold repair of the
layout flow. No layout of the unit has been run.

Unit testbench
--------------

The testbench in dv/tests/unit/replay/ runs on both builds with
``pytest dv/tests/unit/replay``. It plays hm_ctrl, the input ring, hm_nco
and the frame scheduler around the unit. Every offer, descriptor, beat,
abort and the free store are compared with a transaction model of this
section (``replay_ref.py``), and the bench checks the cycle numbers given
above.

=====================  ==============================================================
test                   what it checks
=====================  ==============================================================
exact_fill             a burst of exactly the store depth is stored and replayed
                       whole, ``store_free_o`` is 0 while it is held, and a burst
                       that needs more than the free store is admitted in
                       successive mode and not stored
frames_and_drops       every N of the build and several antenna sets, an antenna
                       dropped in mid burst with its lane still stored and the
                       offers carrying the full lanes and each live frame's
                       combining set, one drop inside a frame that only its
                       final descriptor shows, random scheduler delays
back_to_back           frames at one beat per clock with no gap, first offer at
                       t + 9 or r + 7, later offers at c + 3, first beat at c + 3
release_timing         ``store_free_o`` rises three clocks after the last read
cuts                   a cut at a symbol, a cut with none valid, a cut after the
                       last stored frame
late_cut               a cut after the live pass withdraws the offer
timeout                abort with none valid, abort after two data frames, no abort
                       with the timeout at 0
entries_full           four held entries give ``store_free_o`` = 0 with space left,
                       and the first release opens the store again
drop_held              a dropped entry keeps its space until the older one leaves,
                       and an offer of a dropped head goes down in cycle x + 2
drop_while_fetching    a cut with none valid one or two clocks after a take leaves
                       no offer from cycle x + 2 on
reset_mid_replay       ``rst_n`` inside a replay frame, ports closed in the first
                       clock after it, an admission in that clock
random_traffic         random geometry, cuts, drops and scheduler delays on two
                       fixed seeds (16 bursts each, 40 with ``HM_FULL=1``), with
                       live writes and replay reads in the same clocks
=====================  ==============================================================
