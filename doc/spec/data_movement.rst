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
admitted burst       hm_ctrl     hm_fft                   ``hm_burst_t`` with a one-cycle valid
burst cut            hm_ctrl     hm_fft, hm_chest, hm_eq  ``hm_cut_t`` with a one-cycle valid
frame request        hm_fft      hm_acq                   ``hm_frame_req_t``, valid and ready
frame beats          hm_acq      hm_nco                   ``hm_frame_beat_t`` valid-only, descriptor beside the first beat
derotated beats      hm_nco      hm_fft                   ``hm_rot_beat_t`` valid-only, descriptor beside the first beat with its ``freq`` field filled
bins                 hm_fft      hm_chest, hm_eq          ``hm_bin_t`` valid-only, bit-reversed bin order, descriptor beside the first beat with exponents
channel read         hm_eq       hm_chest                 bank and bin in, every antenna's estimate out
bank status          hm_chest    hm_eq, hm_fft            per bank: valid, ready, burst, exponents, noise variances
bank release         hm_eq       hm_chest                 one-cycle pulse per bank
credit               hm_eq       hm_fft                   one-cycle pulse per freed symbol-buffer slot
pilots               hm_eq       hm_track                 ``hm_pilot_t`` valid-only, one beat per pair
correction           hm_track    hm_eq                    ``hm_track_corr_t`` once per data symbol
frequency update     hm_track    hm_nco                   ``hm_nco_update_t``
records              hm_eq       hm_demap                 ``hm_eq_rec_t``, valid and ready
burst end            hm_eq       hm_ctrl                  burst id, slot and SNR with a one-cycle valid
overflow             hm_acq      hm_ctrl                  pulse with the descriptor of the frame that missed the input ring
LLR stream           hm_demap    output port              AXI4-Stream, see the interface document
configuration slots  hm_ctrl     every unit               ``hm_cfg_slots_t`` and the active slot index
===================  ==========  =======================  =========================================================================================================

Frames
------

A frame is the N useful samples of one symbol of every antenna that the
frame's descriptor uses. The frame scheduler in hm_fft issues a request with
the time index of the first useful sample and the number of prefix samples
skipped since the previous frame of the same burst. The prefix is never
read, so a frame costs N times n_act clocks.

The scheduler places every window ``HmWindowAdvance`` (4) samples early,
inside the prefix. The linear phase that this adds across the bins is common
to the channel-estimation and data symbols, so the channel estimate removes
it. The advance absorbs a late coarse timing of up to two samples and a
moderate drift of the transmitter's sample clock.

A long burst can drift further than the advance allows. At 20 ppm a burst
of 1,023 symbols at N = 2048 and CP = 128 ends about 45 samples early, and a
fixed window would then take in part of the next symbol. hm_track will
therefore shift the read position of later frames by whole samples as the
tracked pilot slope accumulates a drift of one sample, and will correct the
phase ramp of every shift. This shift is not built yet. Until it is, a burst
is received correctly only while its accumulated drift stays within the
advance of four samples minus the timing error.

The beats of one frame follow each other at one per clock in time order, the
antennas of one time index consecutive. The descriptor travels beside the
first beat of its frame through every unit. Frames of one burst pass every
unit in symbol order.

Every frame needs one of ``HmSymbolCredits`` (3) credits, taken when the
frame starts and returned by hm_eq when the frame's symbol-buffer slot is
free again, or when a channel-estimation frame has passed. With three
slots, one frame can start every 3N + 43 clocks at N = 2048 and n_act = 4,
which is faster than the symbol rate for every legal prefix.

The first data frame of a burst may start before hm_chest has finished the
burst's smoothing pass, because its first bin reaches hm_eq about 4N clocks
after the frame starts. The scheduler starts it N + 160 clocks after CES2's
last beat entered the FFT, provided hm_chest holds a bank for the burst and
every other held bank is ready. Otherwise it waits until the burst's bank
is ready. The exact rule is in the FFT section.

Burst end
---------

A burst ends normally after its last data symbol, whose record carries the
last flag. hm_ctrl ends a burst early with a cut (``hm_cut_t``) that names
the last valid symbol, or says that none is valid. The scheduler then issues
no later frame of that burst, and hm_chest and hm_eq discard any later frame
of it already in flight. hm_eq closes the burst with a header-only abort
record after the record of the last valid symbol.

Latency
-------

At full load (n_act = 4, R = 4) a symbol period is T = 4(N + CP) clocks. The
steady-state path from the last sample of a data symbol to its last LLR is
the FFT output span 4N, the readout N and a pipeline allowance of 130 clocks,
5N + 130 in all, against the bound 2T + 600 of the reconfiguration target.
Acquisition must let the first CES1 frame be served within 2N + 20 CP + 470
clocks of the last training sample.

The FFT emits one bin per clock, so a burst that follows a burst with a
larger frame must wait until the old burst's last frame has left the
transform. That frame leaves D_old clocks after its last beat, with D_old
from the FFT section (8,232 clocks at N = 2048 and n_act = 4). The latency
target holds for the new burst when its first training sample arrives at
least

.. math::

   G_{min} = D_{old} - 2 N R - (2 N + 20\,CP + 470)

clocks after the last sample of the old burst, with N, CP and R those of the
new burst. From N = 2048 to N = 128 at full load with CP = 8 this is about
6,300 clocks. A burst that arrives sooner is still received correctly, only
later. Frames of one geometry run back to back, so bursts with the same N
and antenna count need no gap. This gap rule has not been run at the top
level.
