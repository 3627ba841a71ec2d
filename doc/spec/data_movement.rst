Data movement
=============

All units run on ``clk`` at 96 MHz. Four antennas at 24 Msps fill the
datapath at one sample per clock. The structs named here are defined in
``rtl/pkg/hm_pkg.sv``. A stream described as valid-only has no ready signal
and its consumer must take one beat per clock.

Units and their links
---------------------

===================  ==========  =======================  =========================================================================================================
link                 from        to                       content
===================  ==========  =======================  =========================================================================================================
sample stream        hm_ingress  hm_detect, hm_acq        ``hm_sample_t``, valid-only, the active antennas of one time index consecutive in ascending antenna order
candidate            hm_detect   hm_acq, hm_ctrl          ``hm_candidate_t`` with a one-cycle valid
false alarm, armed   hm_detect   hm_ctrl                  pulse, and a level that blocks activation
acquisition result   hm_acq      hm_fine, hm_ctrl         ``hm_acq_result_t`` with a one-cycle valid
training pairs       hm_acq      hm_fine                  ``hm_pair_t`` per antenna, one lag per clock, valid-only
fine estimate        hm_fine     hm_ctrl                  ``hm_fine_t`` with a one-cycle valid
admitted burst       hm_ctrl     hm_fft, hm_replay        ``hm_burst_t`` with a one-cycle valid
burst cut            hm_ctrl     hm_fft, hm_chest, hm_eq  ``hm_cut_t`` with a one-cycle valid, also to hm_replay and the input ring
frame request        hm_fft      hm_acq, hm_replay        ``hm_frame_req_t``, valid and ready, to the input ring when ``replay`` is 0 and to hm_replay when it is 1
frame beats          hm_acq      hm_nco, hm_replay        ``hm_frame_beat_t`` valid-only, descriptor beside the first beat
replay beats         hm_replay   hm_nco                   ``hm_frame_beat_t`` valid-only, descriptor beside the first beat, joined with the frame beats
replay offer         hm_replay   hm_fft                   ``hm_frame_req_t`` with a valid, the next replay frame
replay status        hm_replay   hm_ctrl                  free store samples, replay pending, and a replay abort with a one-cycle valid
derotated beats      hm_nco      hm_fft                   ``hm_rot_beat_t`` valid-only, descriptor beside the first beat with its ``freq`` field filled (the descriptor also to hm_replay)
bins                 hm_fft      hm_chest, hm_eq          ``hm_bin_t`` valid-only, bit-reversed bin order, descriptor beside the first beat with exponents
channel read         hm_eq       hm_chest                 bank and bin in, every antenna's estimate out
bank status          hm_chest    hm_eq, hm_fft            per bank: valid, ready, burst, replay, exponents, noise variances, and a free bank
bank release         hm_eq       hm_chest                 one-cycle pulse per bank
credit               hm_eq       hm_fft                   one-cycle pulse per returned symbol-buffer credit, with its context
pilots               hm_eq       hm_track                 ``hm_pilot_t`` valid-only, one beat per pair
correction           hm_track    hm_eq                    ``hm_track_corr_t`` once per data symbol
frequency update     hm_track    hm_nco                   ``hm_nco_update_t``
window shift         hm_track    hm_fft                   ``hm_window_shift_t`` with a one-cycle valid
records              hm_eq       hm_demap                 ``hm_eq_rec_t``, valid and ready
burst end            hm_eq       hm_ctrl                  burst id, slot and SNR with a one-cycle valid
overflow             hm_acq      hm_ctrl                  pulse with the descriptor of the frame that missed the input ring
LLR stream           hm_demap    output port              AXI4-Stream, see the interface document
configuration slots  hm_ctrl     every unit               ``hm_cfg_slots_t`` and the active slot index
===================  ==========  =======================  =========================================================================================================

Frames
------

A frame is the N useful samples of one symbol of every antenna in the
burst's mask. The frame scheduler in hm_fft issues a request with
the time index of the first useful sample and the number of prefix samples
skipped since the previous frame of the same burst. The prefix is never
read, so a frame costs N times n_act clocks.

The descriptor carries two antenna masks. ``ant_frame`` names the lanes of
the frame and stays the same for every frame of a burst. ``ant_use`` names
the antennas that hm_chest and hm_eq combine, which are those of
``ant_frame`` less the antennas whose drop lies at or before the last
vector that the frame reads (FFT and frame scheduler section, Combining
set). A drop therefore never changes the geometry of the frames that follow
it.

The scheduler places every window ``HmWindowAdvance`` (4) samples early,
inside the prefix. The linear phase that this adds across the bins is common
to the channel-estimation and data symbols, so the channel estimate removes
it. The advance absorbs a late coarse timing of up to two samples and a
moderate drift of the transmitter's sample clock.

A long burst can drift further than the advance allows. At 20 ppm a burst
of 1,023 symbols at N = 2048 and CP = 128 ends about 45 samples early or
late. hm_track therefore orders the scheduler to move a burst's windows by
one sample whenever the drift it tracks reaches its threshold. The order
(``hm_window_shift_t``) formed with the correction of data symbol d carries
``symbol`` = d + 3, and the scheduler moves data frame d + 3 and every later
frame of that burst by one sample, later when ``later`` is 1 and earlier
when it is 0. The shift shows only in ``first_time``: across a shift, two
consecutive data frames of a burst are N + CP + 1 or N + CP - 1 samples
apart instead of N + CP. hm_nco takes the phase from the time index, so it
needs no further field. The FFT section gives the queue, the timing of a
landing and the supported drift, which is at least 20 ppm either way at
every legal geometry.

Frames come from two sources. Live frames are read from the input ring in
hm_acq, and replay frames from the replay store in hm_replay. hm_top sends
each request to both and lets the one named by ``req.replay`` take it, in a
clock in which both are ready. A source is ready when it is idle or issues
the last read of its frame, and both deliver the first beat three clocks
after the take, so the two beat streams join into hm_nco without a gap or
an overlap. The scheduler places replay frames in the slots that live
frames leave free (FFT section, Replay frames).

The beats of one frame follow each other at one per clock in time order, the
antennas of one time index consecutive. The descriptor travels beside the
first beat of its frame through every unit. Frames of one burst pass every
unit in symbol order.

Every frame needs one of 5 credits, taken when the
frame starts and returned by hm_eq when the frame's symbol-buffer slot is
free again, or when a channel-estimation frame has passed. Live frames hold
at most three of them and replay frames at most two (FFT section,
Credits). With three credits, one live frame can start every 3N + 43
clocks at N = 2048 and n_act = 4, which is faster than the symbol rate for
every legal prefix.

The first data frame of a burst may start before hm_chest has finished the
burst's smoothing pass, because its first bin reaches hm_eq about 4N clocks
after the frame starts. The scheduler starts it N + 112 clocks after CES2's
last beat entered the FFT, provided hm_chest holds a bank for the burst and
every other held bank is ready. Otherwise it waits until the burst's bank
is ready. The exact rule is in the FFT section.

Landing of updates and shifts
-----------------------------

A frequency update (``hm_nco_update_t``) and a window shift order
(``hm_window_shift_t``) each name the data symbol from which they apply.
hm_track forms both from the frames up to data symbol d and gives them
``symbol`` = d + 3. hm_nco applies the update at the start of the data frame
of that context and burst whose ``desc.symbol`` equals ``symbol``, and the
scheduler moves the window of that frame and of every later one. The
landing symbol is fixed whatever the load, so a model can follow the loop
exactly.

hm_track sends an update or an order no later than the clock in which the
correction of symbol d leaves for hm_eq. At that time data frame d + 3 has
not been requested, because frames are requested in order, each takes one
of the three live credits, and the credit that frame d + 3 needs comes back only
after the readout of symbol d, which waits for that correction. Both units
assert that a waiting update or order is never overtaken by a later frame
of its burst. One whose frame never comes, past the last symbol or after a
cut, is dropped when the context or the scheduler starts the next burst.

Burst end
---------

A burst ends normally after its last data symbol, whose record carries the
last flag. hm_ctrl ends a burst early with a cut (``hm_cut_t``) that names
the last valid symbol, or says that none is valid. The scheduler then issues
no later frame of that burst, the input ring stops a later data frame that
it is reading, the transform cancels one that the ring can no longer stop,
and hm_chest and hm_eq discard any later frame of it already in flight. hm_eq closes the burst with a header-only abort
record after the record of the last valid symbol.

Latency
-------

At full load (n_act = 4, R = 4) a symbol period is T = 4(N + CP) clocks. A
data frame that starts on time is requested 4N - 4 clocks before the
symbol's last sample arrives at the ports, and the symbol's last LLR leaves
4N + K + P + J clocks after that sample. K = 2H - 2 n_p is the number of
data subcarriers, with H the occupied half-width and n_p the number of pilot
pairs. The path is made of the FFT output span 4N, the readout of K
subcarriers, the J = 5 clocks of the join's skew allowance and head register
(Ingress section) and a pipeline P through hm_acq, hm_nco, the transform,
hm_eq, hm_track (75 clocks) and hm_demap. P is 199 clocks at N = 128 and
225 clocks at N = 512, which is the pipeline measured with a 66-clock
hm_track plus the 9 clocks of its predicted ramp (larger N was not
measured), and the budget below takes 225. Against the bound 2T + 600 of
the reconfiguration target, a data frame may therefore start up to
4N + 8 CP - K + 370 clocks late.

The first data frames of a burst carry the backlog of acquisition. CES1 and
CES2 run back to back, and the first data frame is requested N + 115 clocks
after CES2's last beat enters the transform, because it waits for the
channel estimate (FFT section, Start conditions). With the CES1 request A
clocks after the last training sample, the first data frame is therefore
A + N - 12 CP + 127 clocks late. The latency target holds for the first
symbol when

.. math::

   A \le A_{max} = 3N + 20\,CP - K + 233

which leaves 10 clocks of margin. The first data frame is then at most
B_1 = 4N + 8 CP - K + 360 clocks late, and every later symbol reduces the
backlog by (N + CP) R - N n_act clocks (CP R at full load).

A burst that preempts another starts like any other burst. When the new
burst locks, the input ring is usually reading a data frame of the old burst
beyond the cut, and it stops that frame in the clock after the cut (FFT
section, Dropped frames). When the new burst cuts off the old burst's
training block, the cut leaves no valid symbol and the ring is reading the
old burst's CES2 frame instead, which it stops in the same way. This holds
for a stored live pass and a fallback burst as well as for a burst in
successive mode. The new CES1 then waits at most until the drop marker has
returned the old frame's credit (42 clocks after the cut at N = 128 with
four antennas), instead of up to N n_act clocks for the rest of the old
frame.

The ring cannot stop a frame that is in its last vector at the cut, because
the transform's last stage has started its output by then. That frame is
read to its end, at most n_act - 1 more clocks, and the transform cancels it
where its output would start (FFT section, Cancelled frames). Its credit is
back at most n + 6 floor((n - 1)/2) + 17 clocks after the cut, 42 clocks at
N = 128 and 58 at N = 2048, about when the drop marker of a stopped frame
returns its credit. A data frame beyond the cut, or a CES2 frame of a burst
cut with none valid, that the ring was reading therefore never delays the
new CES1 by more than that, whatever the other credits do.

Before the cancel, that frame kept its credit until hm_eq discarded it,
about D clocks after the cut. hm_eq frees the slots of live data frames in
request order, so the frame's credit came back after both older live
credits, and the new CES1 waited for the older of them whenever all three
were held at the cut. No geometry made CES1 wait for the frame's own
credit, but the frame kept the third credit from serving it. The two older
credits belong to records of the old burst's last valid symbols, or to
discarded frames queued behind them. With the output taking every record,
each of those records leaves within 2(N + CP)R + 600 clocks of its symbol's
last sample, and the new CES1 is due at least 2NR + A clocks after the last
valid symbol's last sample. At full load the wait was therefore at most
8 CP + 600 - A clocks, which the margin A_max - A + 10 covers when
K + 348 <= 3N + 12 CP, true at every legal geometry (24 clocks to spare at
N = 128, CP = 8 and the widest band). A held output made the wait as long
as the hold.

The case that shows it is a successive burst at N = 128, CP = 8 with four
antennas at R = 4 whose output holds the records of data symbols L - 1 and
L when the new burst locks in the last vector of data frame L + 1. All
three live credits are then held. The top-level test
``test_drop_symbol[preempt_held_in_last_vector]`` builds it with L = 8 and
opens the output 100 clocks after the cut. Without the cancel the new CES1
read started 199 clocks after the cut and the first data symbol of the new
burst missed the latency bound by 91 clocks. With the cancel the frame is
cancelled 38 clocks after the cut, the CES1 read starts 46 clocks after it
and every data symbol of the new burst meets the bound (worst 1,626 clocks
against 1,688). ``test_drop_symbol[preempt_held_in_last_vector_2048]``
(``make test-full``) runs the same case at N = 2048, CP = 128 with L = 6,
where the frame is cancelled 54 clocks after the cut, the CES1 read starts
62 clocks after it and the worst data symbol takes 17,154 clocks against
18,008.

In a stored live pass the frames carry emit = 0, so their slots free at
their correction and no record holds a live credit. Each live frame then
holds its credit for about N n_act + D clocks plus the correction, and
REPLAY_SLOT keeps N n_act within half a symbol period, so frames that start
on time hold at most two live credits at a cut and the new CES1 does not
wait for one. ``test_drop_symbol[preempt_stored_in_last_vector]`` places
a cut in the last vector in a stored live pass and checks that the frame is
cancelled.

The FFT emits one bin per clock, so a burst that follows a burst with a
larger frame must wait until the old burst's last frame has left the
transform. That frame's last beat enters the transform B_old clocks after
the old burst's last sample, and the frame leaves D_old clocks after that
beat, with D_old from the FFT section (8,232 clocks at N = 2048 and
n_act = 4). B_old is the backlog that the old burst still carries on its
last frame, plus the J clocks by which the last beat of a frame that starts
on time follows the symbol's last sample at the ports,

.. math::

   B_{old} = \max(0,\; 4N + 8\,CP - K + 374 - (S - 1)((N + CP) R - N\,n_{act}))

with N, CP, K, R, n_act and S of the old burst. The latency target holds for
the new burst when its first training sample arrives at least

.. math::

   G_{min} = B_{old} + D_{old} - 2 N R - A_{max}

clocks after the last sample of the old burst, with A_max and R those of the
new burst, and when the new burst's own acquisition meets A_max. The table
gives G_min for an old burst at N = 2048, CP = 128 and K = 1,774 at full
load, followed by a burst at N = 128, CP = 8 and K = 96 (A_max = 690).

=====================  ==============
old burst symbols S    G_min (clocks)
=====================  ==============
1                      14,334
16                     6,654
17 or more             6,518
=====================  ==============

A burst that arrives sooner is still received correctly, only later, as long
as its training block reaches the detector after its window is valid again.
An activation that changes N or the antenna mask refills the detector's raw
line, and the Detector section (Restart and configuration) gives the first
vector from which a candidate can be raised. Frames of one geometry run back
to back, so bursts with the same N and antenna count need no gap.

P at N = 512 is measured by the full-load latency test (``make test``),
which reports 2,653 clocks (4N + K + P + J) for a symbol on time at CP = 64
and K = 384.

The acquisition time A is the sum of the steps below. The detector raises
its candidate after the plateau and the engine starts in the next clock.
The hypothesis engine takes T_acq of the Acquisition section, the pairs
take N/2 clocks, hm_fine ends 65 clocks after the last pair, and hm_ctrl
and the frame scheduler then issue the CES1 request.

==========================================  =======================================
step after the last training sample         clocks (W = 16, R = 4)
==========================================  =======================================
candidate                                   98 to 102 + 4(Y - 16)
engine start and T_acq                      2.5N + 5n + 28
pair stream, first to last pair             N/2 + 1
fine estimate after the last pair           65
burst admission and CES1 request            28
==========================================  =======================================

Y is the detector's hold (Detector section, Peak and plateau), so the
candidate step grows by 64, 192 and 448 clocks at N = 512, 1024 and 2048. A
is therefore at most 3N + 5n + 224 + 4(Y - 16) at W = 16. The smallest
A_max of a size comes with the shortest prefix (CP = N/16) and the widest
band (K = 7N/8 - 4), where it is 3.375N + 246. The table compares the two, with
A as the top level measures it for one burst at full load, CP = N/16 and
W = 16 (``make test-full``, test_fullcount_smallest_prefix_latency).

=====  ================  ======================
N      A (clocks)        smallest A_max
=====  ================  ======================
128    644               678
256    1037              1110
512    1874              1974
1024   3535              3702
2048   6872              7158
=====  ================  ======================

N = 128 has the least margin, 34 clocks. A smaller window shortens T_acq
by N/2 for every four hypotheses left out.

The first step assumes that the plateau is long enough when the detector
reaches its candidate vector, Y = max(16, N/16) vectors after the apex
(Detector section, Peak and plateau). A longer plateau
holds the candidate back until it is complete, and A grows by R clocks for
every vector of delay. The plateau starts later at a higher
``det_threshold`` and at a lower SNR. The budget assumes a burst at 10 dB
SNR on every antenna. At the reset threshold such a burst starts its
plateau when about 0.4N of the N pairs are coherent, so it has about
0.6N + Y + 1 vectors by the candidate vector. The validator rejects a set whose
4 ``det_plateau`` exceeds the plateau of a 10 dB burst at the highest
threshold of the set's threshold bin (reason 19, PLATEAU, in the Control
unit specification, which gives the rule and the largest legal value per
bin and N). At 0x8000 and N = 128, for example, the largest legal value is
13.

A burst above 10 dB starts its plateau earlier and meets the first step.
A burst below 10 dB can start it later, and at the largest legal
``det_plateau`` its first data symbols can then miss the latency target.
By the metric formula of that rule, a 7 dB burst at N = 128,
``det_threshold`` 0x8FFF and ``det_plateau`` 13 raises its candidate about
14 vectors (58 clocks at R = 4) late, against the margin of 39 clocks.

The rule follows the mean metric, and dips in noise start the run a little
later. The detector model measures this at 10 dB with the largest legal
``det_plateau`` at the highest threshold of two bins (``make test``,
``unit/ctrl`` ``test_plateau_model.py``, 30 bursts per row, four antennas,
CP = N/16, the widest band and offsets across [-N/4, N/4)). The delay is
counted from 17 vectors after the apex, in clocks at R = 4. At N = 512 it
therefore includes the 16 vectors (64 clocks) by which the hold exceeds
16, which the candidate step of the budget counts as well.

=====  ===============  ===========  ============  ===========  ========
N      det_threshold    det_plateau  false alarms  worst delay  margin
=====  ===============  ===========  ============  ===========  ========
128    0x4FFF           21           0             8            39
128    0x8FFF           13           1             16           39
512    0x4FFF           72           0             60           169
512    0x8FFF           40           0             60           169
=====  ===============  ===========  ============  ===========  ========

The rule bounds the latency only. At a high threshold the metric of a
10 dB burst falls below it soon after the apex, so a plateau length near
the limit can turn a burst into a false alarm. With the former limit of 25
at N = 128 and 0x8000, every one of 30 bursts was a false alarm in the
same test.

The reset value of ``det_plateau`` is 16, a plateau of 64 vectors. It is
legal at every N with the reset threshold and is N/8 at N = 128. A plateau
that ends shorter than 4 ``det_plateau`` vectors is dropped as a false
alarm, so a long setting loses bursts whose metric dips below the threshold
in noise, and a short one lets brief transients through as candidates. 16
leaves 21 of the 85 vectors that the rule allows a 128-point burst at the
reset threshold, and it is the setting of the detector results (Detector
section, 1,000 of 1,000 bursts at N = 512 and 10 dB with no false alarm).
