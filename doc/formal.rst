Formal proofs
=============

Eight SymbiYosys proofs cover what simulation misses most easily: commit
atomicity, symbol conservation, exclusive ownership of channel banks and store
regions, the cut memory of the channel estimator, credit conservation and
progress of a frame request. Each proof has
its own folder under ``dv/formal/`` with a ``.sby`` file and a harness module.
The harness instantiates the unit at the small build or smaller, drives its
inputs freely except for the assumptions listed below, and states every
property as a clocked assertion of one expression. Helper invariants that
the induction needs are assertions too, so they are proved with the
properties and never assumed.

Every property is also written as concurrent SVA in a bind module under
``dv/sva/``. The file ``dv/sva/top.f`` lists these bind files, one path per line
relative to the repository root. They compile with both builds of ``hm_top``
and with ``hm_tb_top``, and a failing bound assertion fails the cocotb test.
The test runner adds every file of ``dv/sva/top.f`` to each ``hm_tb_top``
build, so every top-level test checks them.

You run all proofs with ``make formal`` (or ``make -C dv/formal``), or one of
them with ``make -C dv/formal ctrl``. The target fails when a proof fails,
errors, ends undecided or runs past its limit of 8 minutes. Logs and traces
are written to ``build/formal/``.

Proofs
------

Every proof below is unbounded. A k-induction proof holds for every reachable
state once the base case passes to depth k and the assertions are inductive
at depth k, so its depth is not a bound on the trace.

=========  =====================================  ====================================  =====================
proof      unit                                   size                                  engine
=========  =====================================  ====================================  =====================
ctrl       ``hm_ctrl``                            small build, 4 configuration slots    k-induction, depth 3
symbols    ``hm_eq_slots``, ``hm_fft_cancel``     5 symbol-buffer slots                 k-induction, depth 3
credit     ``hm_fft_sched`` and ``hm_eq_slots``   small build, 5 slots                  k-induction, depth 4
chest      ``hm_chest``                           small build, 2 banks                  ABC PDR
cuts       ``hm_chest``                           small build, 4 cuts per context       k-induction, depth 2
replay     ``hm_replay_alloc``                    4 entries, 1,024-sample store         k-induction, depth 2
ring       ``hm_acq_ring``                        small build, N from 128 to 512        k-induction, depth 3
reader     ``hm_replay_reader``                   small build, N from 128 to 512        k-induction, depth 3
=========  =====================================  ====================================  =====================

The k-induction proofs run on ``smtbmc`` with Bitwuzla. Every proof passes.
The table below gives the processor time of each proof, elaboration and
solvers included, from one run of each target. That run was made on a
machine shared with synthesis, layout and simulation jobs (load about 22 on
8 cores), so the wall-clock times are about four times the processor
times. ``make formal`` took 12 minutes 38 seconds at that load for all
eight proofs, with 121 seconds of processor time.

=========  ==============  ==========
proof      processor time  wall clock
=========  ==============  ==========
ctrl       22 s            101 s
symbols    14 s            64 s
credit     11 s            46 s
chest      25 s            101 s
cuts       1.5 s           6 s
replay     41 s            166 s
ring       2.0 s           7 s
reader     1.8 s           6 s
=========  ==============  ==========

The ``symbols`` and ``credit`` proofs close at depths 3 and 4 because their
helper invariants (each readout order against the slot table, and each
context's credits against the frames in transit, in slots and owed back)
are stated on the present state, so an induction step needs no longer
history. The credit proof also passed once at depth 3, and it keeps depth 4
as a margin.

Commit atomicity
----------------

The ``ctrl`` harness proves these properties of ``hm_ctrl``:

- ``a_apply_quiet``: the slots and the active index change only in the clock
  after one with no candidate, no burst in the front end or streaming, and
  the detector not armed.
- ``a_held_stable``: the slot of a burst that has been admitted and has not
  ended never changes.
- ``a_front_whole``: from a taken candidate until its admission or drop, the
  front burst's slot holds exactly the set that was active at the candidate.
- ``a_burst_whole``: an admitted burst's slot holds that same set, in every
  field.
- ``a_reject_no_change``: a set that the validator rejects changes neither a
  slot nor the active index.
- ``a_apply_validated``: every change activates exactly the snapshot of the
  last commit that passed validation.

Together, ``a_front_whole`` and ``a_burst_whole`` cover a commit in the cycle
before a burst: whatever the commit timing, the burst runs on the set that was
active when its candidate was taken, which is either the old set or the new
one, whole.

The APB register file is cut. Its shadow configuration, commit pulse, enable
and settings are free inputs in every clock, which covers every register
sequence software can write and more. The validator is kept, so "rejected"
means rejected by the real checks. The fold-check failure reports and the
channel-estimator error are free inputs too. The harness assumes that a burst end
(``burst_done_i``) names a slot that holds an admitted burst.

The late-shift bound (``a_late_shift_bound`` of hm_ctrl_seq, Control unit
section, Symbol tracking) is not proved, because it does not follow from
hm_ctrl. It bounds the sum of ``prefix_skipped`` - CP over the live requests
of a burst taken from the clock before its symbol count reaches S. These
values come in on ``frame_req_i``, which is free in the harness. A bounded
run of the harness with a copy of the assertion added fails at step 13.
With every live request held within two samples of CP, the scheduler's own
limit, it still fails at step 15: requests that move by +1, +2 and +2
samples are taken in the clock before the count reaches S, in that clock
and in the next one. The bound holds in the system because of three facts
outside the unit:

- the frame scheduler moves a window by one sample per landed order, at
  most two per request (FFT section, Window shift),
- hm_track orders each further shift only after one more sample of drift
  (Pilot tracker section, Window shift), so the shifts within a span of
  vectors are limited by the clock offset, and
- a frame requested after the count reaches S starts within the input
  ring's 2^(L+1) vectors before that time, or the ring overflows and the
  sequencer cuts the burst before that frame.

The proof would need one assumption on ``frame_req_i`` that joins the last
two facts: the live requests of one burst whose first samples lie within
2^(L+1) vectors of each other carry at most four later shifts in all, and
no live request of a burst is taken after its count reaches S with a first
sample more than 2^(L+1) vectors before that clock. The first half holds
only below a clock offset of 977 ppm in the large build and 3,906 ppm in
the small one, and it is the argument of the Control unit section restated
at the port. Proving it would need a harness around hm_track, the frame
scheduler and the input ring. The assertion therefore stays a simulation
check, which ``unit/ctrl`` ``test_cut_follows_window_shifts`` provokes with
four late shifts.

Symbol conservation
-------------------

The ``symbols`` harness follows one data frame, chosen by the solver (any
burst id, live or replay context, any symbol index), through the slot table
and readout order of ``hm_eq_slots``:

- ``a_no_duplicate``: the frame leaves as one record at most.
- ``a_record_header`` and ``a_record_sent``: a record carries the header of
  the frame in its slot, and a record with the frame's header comes only from
  that slot.
- ``a_no_loss``: the frame's slot is freed only after its record has
  started, or when the frame was never to be emitted (live pass of a block
  burst), found no channel bank, or is named by a cut (its symbol after the
  cut's last valid symbol, or a cut with none valid).
- ``a_order_before`` and ``a_order_after``: records of one burst and context
  start in symbol order.
- ``a_live_first``: a replay record starts only when no live slot is ready,
  so a live record never waits for a replay record that has not started.
- ``a_cancel_beyond_cut``: the transform's output cancel
  (``hm_fft_cancel``, FFT section, Cancelled frames) drops the frame only
  when it is live and a live cut of its burst since the burst's admission
  names it. Its helper ``a_cancel_record`` ties the transform's cut record
  of the burst to the tightest of those cuts.

This is a proof of the frame-descriptor path with the datapath cut. The
intake, combiner, weights, symbol-buffer RAM, the readout's per-bin tokens and
``hm_demap`` are not in the harness. Within ``hm_eq`` a frame's identity exists
only in the slot table and the readout order, because the datapath carries
bins by slot number and a record is started and released by slot, so the cut
leaves the count and order of records unchanged. That ``hm_demap`` passes each
record on as one output record is checked by the top-level scoreboard, not
here. The cut units enter as assumptions that match their own assertions:
a fill ends only for a slot being filled, a record starts only when the unit
offers a ready slot, a release names a slot being read, and corrections
come only when owed. Dropped slots are freed inside ``hm_eq_slots``, so no
assumption covers them. Two
more assumptions stand for the scheduler: every frame is sent once, and the
frames of one burst and context are sent in symbol order. A data frame
arrives only when a slot is free, which the ``credit`` proof shows.

The harness uses the unit's own five slots (``HmSymbolCredits`` +
``HmReplayCredits``), and the free inputs let frames of two bursts and a
replay share them in any interleaving. Each context has its own readout
order of five entries, so the harness steps both orders' pointers modulo
five. The helper invariants tie every held slot that is not being read to
exactly one entry of the order of its own context.

Note that ``hm_eq_slots`` matches a cut on burst id and symbol only, so a cut
names the burst's frames in both contexts. The abort record itself is written
by ``hm_eq_cuts`` and ``hm_eq_issue`` and is checked in simulation, not here.

Credit conservation
-------------------

The ``credit`` harness connects the real frame scheduler to the real slot
table of ``hm_eq`` and proves:

- ``a_credit_total``: the scheduler's free credits and, for each context,
  the frames in transit, the slots held in ``hm_eq`` and the credits it still
  owes add up to 5, one per slot, in every clock.
- ``a_live_held`` and ``a_replay_held``: the scheduler's count of credits
  held by live frames (replay frames) equals the live (replay) frames in
  transit, in slots and owed back.
- ``a_credit_range`` and ``a_tally_range``: live frames hold at most
  ``HmSymbolCredits`` (3) credits and replay frames at most
  ``HmReplayCredits`` (2).
- ``a_take_with_credit``: a frame starts only with a free credit and with
  its context below its limit.
- ``a_credit_return``: a returned credit (``credit_o``, with its context on
  ``credit_replay_o``) is held by that context, so no count goes negative.
- ``a_slot_free``: every data frame that reaches ``hm_eq`` finds a free slot.
- ``a_live_never_waits`` and ``a_replay_never_waits``: while a context holds
  fewer credits than its limit, the scheduler has a free credit for it, so
  a live frame never waits for a credit that a replay frame holds.

The path between the two units (input ring or replay store, ``hm_nco``, the
FFT, ``hm_chest`` and the intake of ``hm_eq``) is cut to a count of frames in
transit that neither makes nor loses frames. A data frame leaves the count as
a slot allocation and a CES frame as a CES credit. Credits change only when
the scheduler takes a request, when ``hm_eq`` frees a slot or returns a CES
credit, and when a credit pulse reaches the scheduler, so the cut removes
where a frame is but not how many there are. The transit count is kept per
context, and a frame leaves it in the context it was requested in. The
harness assumes that the replay store offers only replay frames, as the
scheduler's own assertion requires. The simulation twin counts the real
frames between the scheduler and ``hm_eq``.

The transform's drop and cancel pulses (``frame_drop_i`` and
``frame_cancel_i``) are free inputs. Each takes a live frame out of the
transit count, because the scheduler returns that frame's credit itself.
One assumption constrains them: in every clock the live data frames that
reach ``hm_eq``, the live CES credits and the two pulses together number at
most the live frames in transit. Each part of it is a rule of the FFT
section, and nothing more:

- Dropped frames. The input ring stops only live data frames (``ring``
  proof), and the replay reader never breaks a frame (``reader`` proof), so
  a drop belongs to a live frame that was requested earlier. No bin or
  descriptor of it leaves, so it never reaches ``hm_eq``.
- Cancelled frames. Only live data frames are cancelled, no bin or
  descriptor of them leaves, and the credit comes back once, in the clock
  after the frame's first output position.
- A stopped frame enters at most (N - 1)·n_act beats, so it never reaches
  the first output position and is never also cancelled.

The harness is looser than these rules wherever a count cannot tell frames
apart. A pulse can come in any clock in which a live frame is in transit,
with no cut before it, for a CES frame as well as a data frame, and both
pulses can come in one clock. Nothing ties them to the order of frames or
to the transform's latency, so every pulse pattern that the FFT section
allows is covered.

Exclusive ownership
-------------------

The ``chest`` harness proves for ``hm_chest``:

- ``a_owner_stable``: a bank keeps its burst id and context from CES1 until
  it is freed.
- ``a_one_bank``: one burst never holds both banks in one context.
- ``a_stale_freed``: a bank that no data frame of its burst has reached
  since its CES1 is free in the clock after a CES1 frame of another burst
  in its context starts, for each bank.

The channel RAMs are cut, because no bank state depends on their data. The
fold check (``hm_chest_check``) is kept, and its outputs are left open. The
harness assumes that the CES1 frame of the watched burst and context arrives
once. The proof is unbounded (ABC PDR), so it has no depth. It took
124 seconds (43 seconds of processor time) with ``a_stale_freed`` added,
and with the stale-bank release removed from ``hm_chest`` it fails
``a_stale_freed`` at step 8.

The ``cuts`` harness proves the cut memory of ``hm_chest`` on which the
Channel estimator section relies for replayed CES frames:

- ``a_replay_cut_remembered``: a replayed CES1 frame of the watched burst is
  recognized as cut, so it takes no bank, when a cut with ``none_valid``
  named that burst, at most three such cuts of other bursts followed, and
  no replayed CES1 frame of another burst started in between.

Cuts of both contexts count, because a live cut is remembered in the replay
context too. The cuts, the frames and the watched burst are free. The count
of later cuts is part of the assertion rather than an assumption, so the
proof shows that the memory holds four cuts. That no more than four fall
within a replayed frame's flight rests on the admission rules of hm_ctrl
and on the transform's latency. Only the top-level form of the assertion in
``dv/sva/hm_chest_sva.sv`` checks that, in simulation. The top-level form
also leaves out the condition on other replayed CES1 frames, which is
stronger here than the unit's rule (the unit forgets its cuts only at a
CES1 frame that is not cut). The proof closes at depth 2 with one auxiliary invariant,
which places the watched cut in the memory at the position given by the
later cuts. With a memory of three entries, or with live cuts kept out of
the replay context, a bounded run of 10 steps fails.

The assertion is a proof of its own, because with it added to the ``chest``
harness the PDR run did not end within the 8-minute limit. The ``cuts``
harness needs no bank state, so the rest of ``hm_chest`` drops out and
k-induction closes in seconds.

The ``replay`` harness proves for the store allocator of ``hm_replay``:

- ``a_region_stable``: a held entry keeps its store region and its table
  region.
- ``a_region_fits``: a region fits inside the store and the frame table.
- ``a_regions_apart`` and ``a_tables_apart``: two held entries never share a
  store sample or a table word, counting across the wrap.

The harness assumes what the sequencer guarantees: a burst is stored only
when its (2 + S)·N·n_act samples fit the free store, with N from 128 to the
build's largest size and at least one antenna, stores are at least three
clocks apart, and only the head entry is released, once its live pass has
ended. The store is reduced to 1,024 samples (8 table words), because the
same induction at the small build's 4,096 samples did not finish within 10
minutes. The allocator's logic is the same at every power-of-two depth.

Progress
--------

The ``ring`` harness proves for the input ring of ``hm_acq`` that a granted
frame request (``req_valid_i`` and ``req_ready_o``) is answered within a fixed
bound, and that a frame beyond a cut is stopped as the Acquisition section
(Frames beyond a cut) states:

- ``a_answer`` and ``a_answer_desc``: the request's descriptor leaves
  3 clocks after the grant, together with the frame's first beat.
- ``a_beats_due``, ``a_beat_first`` and ``a_beat_last``: N·n_act beats
  follow back to back, and the last one is flagged, so the frame ends
  N·n_act + 2 clocks after the grant (at most 1,026 clocks in the small build
  and 8,194 in the large one). A frame that meets the stop rule ends with
  the beat of the clock in which the rule holds, and none of its beats is
  flagged last.
- ``a_ready``: ``req_ready_o`` is high exactly while no frame is being read
  or the last beat's read is issued, and low in the first clock after
  reset. The request after a stopped frame is therefore taken from the
  next clock on.

The harness keeps its own copy of the last cut with ``replay`` = 0, clears
it at a request of another burst, and applies the four conditions of the
stop rule to the frame it expects. The unit's stop decision is thus checked
against the rule rather than taken from the unit, here and in the
simulation twin. The cut input
(``cut_valid_i`` and ``cut_i``) is free in every clock with no assumption,
because the interface states none: a cut may name any burst, symbol and
context and may come in consecutive clocks. The ring RAM is cut, because
sample values do not steer the issue logic. The harness assumes that a
waiting request is held and that its mask and size are legal. The same
answer holds whether the samples are present or have been overwritten, in
which case zeros are sent and the overflow is flagged.

To check that the stop properties bite, single faults were put into a copy
of ``hm_acq_ring``. Without the ``none_valid`` term, the context term or
the kind term of the stop, or with the kept cut cleared at a request of its
own burst, a bounded run of 12 steps fails. Without the last-vector term the
induction fails, because a real trace of that fault needs a whole frame.

The ``reader`` harness proves the same properties except the stop, with the
same bound, for the replay store's reader in ``hm_replay``, which has no cut
input. There the request is a copy of the reader's own offer (``offer_o``),
which the harness assumes, as the scheduler raises a replay request only
from a valid offer. The store, time and frequency words are free inputs,
because the reader's RAMs sit in ``hm_replay``.

Simulation twins
----------------

=================================  =====================================  =========================================================
bind file                          bound to                               properties
=================================  =====================================  =========================================================
``dv/sva/hm_ctrl_sva.sv``          ``hm_ctrl``                            commit atomicity
``dv/sva/hm_eq_slots_sva.sv``      ``hm_eq_slots``                        symbol conservation and live first, every slot and burst
``dv/sva/hm_credit_sva.sv``        ``hm_top``                             credit conservation per context, real frames in transit,
                                                                          output cancel only beyond a cut of every burst
``dv/sva/hm_chest_sva.sv``         ``hm_chest``                           bank ownership and stale banks for every burst, no ``error_o``,
                                                                          replayed CES1 of every burst cut with none valid dropped
``dv/sva/hm_replay_sva.sv``        ``hm_replay_alloc``                    store and table regions
``dv/sva/hm_frame_source_sva.sv``  ``hm_acq_ring``, ``hm_replay_reader``  request answer, ready, beat count, stop at a kept cut
=================================  =====================================  =========================================================

The twins check every frame and burst rather than a watched one. The
conservation twin treats a burst id that reappears at symbol 0 as a new burst.
