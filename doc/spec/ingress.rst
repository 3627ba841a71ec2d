Ingress
=======

hm_ingress takes one AXI4-Stream per antenna, buffers each one, joins the
active antennas into sample vectors and conditions every sample on its way
out. It also meters the power of every antenna, drives the RF gain code and
reports antennas that fall behind, stall or clip. The join runs on the
timing of the healthy antennas. An antenna whose sample of a vector is
missing when the vector starts is replaced by zeros, and the join never
waits for it beyond a fixed skew of a few clocks.

Ports
-----

A is the build's antenna count (4 or 2).

=====================  =========  ======  =====================================================
port                   width      dir     meaning
=====================  =========  ======  =====================================================
``cfg_slots_i``        slots      in      configuration slots
``active_slot_i``      2          in      slot whose N, CP and ant_mask apply now
``s_tvalid_i``         A          in      AXI4-Stream valid, one per antenna
``s_tready_o``         A          out     AXI4-Stream ready, low while in reset
``s_tdata_i``          A x 24     in      I in bits 11:0, Q in bits 23:12, two's complement
``burst_active_i``     1          in      a burst is being acquired or streams
``burst_start_i``      1          in      pulse, the sequencer has taken a new candidate
``stall_timeout_i``    16         in      stall timeout in clocks, 0 disables the stall flag
``clip_limit_i``       12         in      clipped samples allowed per symbol period
``agc_enable_i``       1          in      AGC loop enable
``agc_target_i``       16         in      AGC target in ``power_o`` units
``agc_step_i``         4          in      largest gain-code change per update (AGC.STEP)
``smp_valid_o``        1          out     sample stream valid
``smp_o``              sample_t   out     sample (``hm_sample_t``)
``agc_gain_o``         7          out     RF gain code, higher is more gain
``ant_late_o``         A          out     level, the antenna is late (substituted)
``ant_stalled_o``      A          out     level, the antenna is late and has stalled
``ant_dropped_o``      A          out     level, the antenna has left the current burst
``drop_time_o``        A x 24     out     drop vector of each dropped antenna (Drop vectors)
``drop_whole_o``       A          out     level, the drop covers the whole burst (Drop vectors)
``clip_event_o``       A          out     one-clock pulse per clipped sample
``power_o``            A x 16     out     mean power of the last window
=====================  =========  ======  =====================================================

``burst_start_i`` comes from hm_ctrl one clock after the sequencer takes a
candidate, so for a candidate that arrives while the sequencer is idle it is
high in the first clock in which ``burst_active_i`` is high.

Clocks are counted as cycles of ``clk``. A signal that is high in clock c is
sampled by the rising edge that ends clock c. A sample is accepted in clock
c when ``s_tvalid_i`` and ``s_tready_o`` of its antenna are both high in
clock c.

Input lanes
-----------

Every antenna has a skid buffer (``hm_skid``), a 16-entry FIFO
(``hm_fifo``) and a head register, so a lane holds 19 samples. Each sample
carries the number of the clock in which it was accepted, modulo 256, into
its lane. A sample accepted in clock c is in the head register of an empty
lane in clock c + 3, and the join can take it from then on.

The head register is refilled from the FIFO at the edge that ends the
clock in which the join pops it, so a lane with samples waiting in its FIFO
never shows an empty head. The join decides from the head register and a
counter of the head's age, never from the FIFO's read word, because the
path from the FIFO's read pointer through the late decision into the
joined sample did not meet 96 MHz after routing. The register costs one
clock of latency. In the rules below, a lane holds a sample in a clock when
its head register holds one.

Nothing after the lanes has backpressure, and no lane is ever held for the
sake of another antenna. The lane of an antenna outside the active mask and
the lane of a late antenna while ``burst_active_i`` is high are drained,
that is their head is popped in every clock in which it holds a sample and
the sample is thrown away. While ``burst_active_i`` is low a late lane is
popped when its head has become too old to be realigned, as described
under Realignment. The lane of a joined antenna is popped once per vector.
``s_tready_o`` of an antenna therefore falls only when its own source
delivers faster than the join takes samples. A source that delivers
at most one sample every R clocks (R >= 4 for every legal configuration)
never sees ``s_tready_o`` fall, whatever the other antennas do. A joined
lane then holds at most three samples.

``s_tready_o`` is the skid buffer's ready gated with ``rst_ni``, so it is
low from the first instant of a reset, also when the reset is low from
power-up and no clock edge has cleared the flops yet. It rises at the first
clock edge after the release, so a sample offered in the first cycle after
reset is taken.

Join
----

The active mask is ``ant_mask`` of ``cfg_slots_i[active_slot_i]``. Every
active antenna is either joined or late. A vector holds one sample of every
active antenna, emitted in ascending antenna order at one sample per clock,
with ``vector_last`` on the last one. A joined antenna contributes the
sample at the head of its lane. A late antenna contributes a zero with
``substituted`` set. ``time_index`` counts vectors from 0 after reset and
wraps at 2^24.

The join is between vectors in every clock in which it emits nothing. In
a clock j between vectors, a vector starts when the lane of some joined
antenna holds a sample that was accepted in clock j - K - 3 or earlier,
with the join skew K = 4 clocks. The first sample of
the vector is emitted in clock j, so vectors of n_act antennas can follow
each other every n_act clocks without a gap. The join uses the active mask
registered one clock late, so a change of the active slot takes effect at
the first vector that starts at least one clock after it, and the mask of
a running vector never changes.

A joined antenna whose lane holds no sample in clock j is late from that
vector on. It is substituted in that vector and in every later one, its
lane is drained, and it stays late until it is realigned. Its samples are
discarded even when they flow again during a burst. ``ant_late_o`` shows the
late antennas. An antenna that enters the active mask starts late and is
realigned like any late antenna, unless no antenna of the old mask stays
joined, in which case every antenna of the new mask starts joined.

Such a change to a mask with no joined antenna in common drops a few
instants. The old lanes are drained from the change on, like every lane
outside the mask, together with the samples that they still hold (those
accepted in the last K + 3 clocks, one or two at R = 4). The samples of
the new antennas for those instants were drained before the change, so
the instants form no vector. ``time_index`` counts vectors, so from then on
it is behind the count of instants at the ports by the number dropped.
Burst starts, LB_START and every other time index follow the vectors. A
change that keeps a joined antenna drops no instant.

The samples of one instant may be accepted up to K clocks apart without an
antenna becoming late. Realignment is exact only for samples of one instant
that are accepted within one clock of each other. The first sample of a
vector whose earliest sample was accepted in clock c leaves on ``smp_o`` in
clock c + K + 5 when the join is free, so the skew allowance adds K clocks
to the latency of the front end. The timing of the vectors does not change when an antenna
becomes late, because the vector starts on its earliest sample. The only
exception is an antenna that was ahead of all others and then stops. The
next vectors then start on the next earliest antenna, up to K clocks later.
hm_detect and hm_acq thus keep receiving one vector every R clocks while
antennas fall out. All joined lanes hold the heads of the same vector at
every vector start, and an assertion checks that their pop counts agree.

Conditioning
------------

The conditioning pipeline follows the join. Let x be the raw I or Q value
of one sample. Everything below applies to I and Q alike, with one state per
antenna and component.

Clip detection
    A sample is clipped when its raw I or Q is -2048 or 2047. It then carries
    ``clipped`` and pulses ``clip_event_o`` of its antenna.

DC removal
    The DC state d is a 32-bit signed value in units of 2^-20 LSB, reset to 0.
    The output is ``y = sat12(x - ((d + 2^19) >>> 20))``, the DC estimate
    rounded half up to whole LSBs and saturated to [-2048, 2047]. After the
    output is formed the state is updated as
    ``d = d + ((2^20 x - d) >>> 16)``, where >>> is an arithmetic shift
    (floor). The time constant is 65,536 samples of the antenna (2.7 ms at
    24 Msps). The update is skipped for substituted samples and while
    ``burst_active_i`` is high, so a burst sees one constant correction.

Substituted samples leave as zeros, are never clipped and never update the
DC state. They are not the DC estimate subtracted from zero, so a late
antenna shows exact zeros, and its DC state resumes from the value it had
before the antenna became late once it has been realigned. A sample leaves
on ``smp_o`` two clocks after the clock in which the join emits it.

DC freeze timing
----------------

Each sample reads ``burst_active_i`` at the clock edge that loads it into
``smp_o``. If ``burst_active_i`` is sampled high at that edge, the sample
does not update the DC state, otherwise it does. The first sample that does
not update is therefore the one that ``smp_o`` presents in the cycle right
after the first edge at which ``burst_active_i`` is sampled high, a latency
of zero clocks from that edge. The fall works the same way. The first sample
that updates again is the one presented right after the first edge at which
``burst_active_i`` is sampled low.

The long time constant keeps the training block from pulling the estimate.
The two copies of N samples move d by about 2N/65,536 of the amplitude of
the subcarrier that lands nearest DC, which is about 0.4 LSB at N = 512 and
12 dB back-off, so the rounded correction rarely changes during a training
block. The freeze point then has almost no effect on the
samples, but it is stated exactly so that a model can follow it to the
sample. A faster loop freezes part of that subcarrier into the correction,
which after derotation lands on the subcarriers around -epsilon.

The table gives the EVM of a float receiver with the true timing and offset
after this DC remover, against the same receiver without DC removal. It
comes from ``python3 dv/tests/unit/ingress/dc_residue.py --sizes 512 2048
--offsets 10.3 -37.5 10.0``, which runs four bursts per row with eight
64-QAM symbols, four antennas, 30 dB SNR, no DC offset at the ADC and the
update stopped 24 vectors after the second training copy. The unit test
repeats the N = 512 rows on two bursts and requires a cost below 0.2 dB.

=====  =======  ==============  ===================  ==========
N      epsilon  EVM without DC  EVM with DC removal  bit errors
=====  =======  ==============  ===================  ==========
512    10.3     -35.52 dB       -35.52 dB            0
512    -37.5    -35.46 dB       -35.46 dB            0
512    10.0     -35.53 dB       -35.53 dB            0
2048   10.3     -35.66 dB       -35.62 dB            0
2048   -37.5    -35.70 dB       -35.70 dB            0
2048   10.0     -35.58 dB       -35.52 dB            0
=====  =======  ==============  ===================  ==========

The loop follows only slow drift. A DC step at the ADC, for example one that
comes with a change of the RF gain code, decays with the same time constant,
and the correction is limited to whole LSBs. Until the loop has settled, a
DC offset well above the noise also raises the detector metric, because a
constant correlates with itself at every lag. The RF must therefore keep its
own DC offset small, or you must allow several time constants after reset
before bursts are expected.

Power meter
-----------

A window is 256 consecutive vectors and ends with the vector whose
``time_index`` is 255 modulo 256. Over a window each antenna accumulates
``y_re^2 + y_im^2`` of its output samples. At the end of the window
``power_o`` of each antenna becomes ``min(floor(sum / 2^15), 65535)`` and
the sums restart. A full-scale tone therefore reads about 32,700. An
antenna outside the active mask reads 0 from the end of the first window
that starts after it left the mask. The window in which it leaves shows the
power of its samples up to then. Substituted samples add zero, so the power of an
antenna that is late for part of a window reads low.

AGC loop
--------

``agc_gain_o`` is 64 after reset. At the end of every power window, when
``agc_enable_i`` is high and ``burst_active_i`` is low, the loop compares
the peak P of the new ``power_o`` values with the target T. The peak is
taken over the antennas that were in the active mask one clock before the
window end and had no substituted sample in the window. The mask is
registered to keep the slot select off the gain path. A late antenna thus
never pulls the gain up, and neither does an antenna that was realigned
during the window. When no antenna qualifies, the code holds. Otherwise
the first rule that holds gives the change c:

=================  =========
condition          c
=================  =========
P >= 4 T           -4
4 P >= 5 T         -1
4 P < T            +4
4 P < 3 T          +1
otherwise          0
=================  =========

The change is clamped to the STEP field of the AGC register (``agc_step_i``,
S), so the code moves by max(-S, min(S, c)) and then saturates at 0 and 127.
S = 0 holds the code, and S of 4 or more applies the table as it stands.
The loop reads S at the clock of the window end, so a write to AGC takes
effect at the first window that ends after its access phase. The loop
assumes roughly 1 dB of RF gain per code step, so the coarse step stays
below the 6 dB that a factor of four in power means. The window that
follows a change mixes two gains, which only delays the next step.

Stalls
------

The stall timeout decides only when a late antenna is reported as stalled.
It plays no part in the join, so every 16-bit value of ``stall_timeout_i``
is legal.

Each active antenna has a 16-bit counter. The counter clears in every clock
in which the antenna is joined or its lane holds a sample, and otherwise
counts up by one per clock, saturating at 65,535. A late antenna whose
counter has reached ``stall_timeout_i`` (not 0) in a clock in which its lane
is empty is stalled from the next clock on. An antenna that becomes late in
clock j and delivers nothing more is therefore stalled from clock
j + T + 2, with T the timeout. ``ant_stalled_o`` shows the stalled
antennas. A stalled antenna stays stalled until it is realigned or leaves
the active mask, also when its samples flow again during a burst.

Realignment
-----------

A late antenna is realigned only while ``burst_active_i`` is low, and only
that antenna is touched. The joined antennas never lose a sample and never
change their timing.

While ``burst_active_i`` is low, the lane of a late antenna keeps its
samples for a short time instead of being drained. In every clock n its
head is popped and thrown away when it was accepted in clock n - K - 5 or
earlier, because a vector that starts on time can no longer pair it. With a
source at R >= 4 the lane then holds at most three samples.

When a vector starts in clock j while ``burst_active_i`` is low, let c be
the earliest acceptance clock of the joined antennas' head samples. A late
antenna whose lane holds at its head, in clock j, a sample accepted in a
clock from c - 1 to c + 1 is joined again. That sample becomes its sample
of this vector, it is no longer stalled, and its counter clears. A late
antenna whose head falls outside this window, or whose lane is empty,
stays late and is substituted in this vector.

The window is three clocks wide, narrower than the four clocks between two
samples at R = 4, so it never holds two samples of one source. An antenna
whose samples of one instant are accepted within one clock of the joined
antennas' earliest sample is therefore paired with the right instant. An
antenna that is two clocks off stays late. At R = 4 an antenna three clocks
behind cannot be told from one that is one clock ahead, and it is joined
again one sample off. Keep the streams within one clock of each other so
that this cannot happen. A vector that starts later than on time, behind a
backlog, may find the right sample already thrown away, and the antenna is
then joined at a later vector.

Drops
-----

A drop removes an antenna from combining. Every frame of the burst whose
last vector is at or after the drop vector (Drop vectors) leaves the
antenna out of its combining set, as the FFT and frame scheduler section
states under Combining set. The frame keeps the antenna's lane, which
carries zeros for a late antenna and the received samples for a clipped
one. A drop belongs to the burst in which it happens. A new burst begins
at every ``burst_start_i``.

``ant_dropped_o`` is low in every clock that follows a clock with
``burst_active_i`` low. While ``burst_active_i`` is high, an antenna is
dropped for one of two reasons:

* Late. A late active antenna is dropped at once, from the second clock
  after the start of the first vector that it misses, or from the clock
  after ``burst_active_i`` rises when it is late already. Its samples are
  discarded for the rest of the burst, so keeping it in combining would
  add zeros with the weight of a real antenna. The stall timeout is not
  waited for.
* Clipping. An antenna is dropped when its clip count exceeds
  ``clip_limit_i`` in a symbol period. Its samples stay in the stream.

At ``burst_start_i`` the clip drops clear and the clip counts restart,
while late antennas stay dropped, because their samples stay substituted
until realignment. A burst that starts while another one is active thus
does not inherit a clip drop of the earlier burst.

The clip count of an antenna is the number of its clipped samples loaded
into ``smp_o`` within the current symbol period. A period is N + CP vectors
long, with N and CP from the active slot, and ends with the (N + CP)-th
sample with ``vector_last`` loaded since the period began. A new period
and new counts begin at every ``burst_start_i`` and at every rise of
``burst_active_i``. The sample loaded by the clock edge at which
``burst_start_i`` is sampled high is the first one counted in the new
period. An antenna whose count exceeds the limit with the sample loaded in
clock k is dropped from clock k + 1 on, the clock in which that sample is
on ``smp_o``. Clipped samples of a late antenna are discarded in its lane
and are neither counted nor reported on ``clip_event_o``.

Drop vectors
------------

Every drop names the vector from which the antenna's samples are no longer
fit to combine, its drop vector. The frame scheduler compares it with the
last vector of each frame to decide which frames combine the antenna (FFT
and frame scheduler section, Combining set). The drop vector is the vector
of the event itself, with no lag:

* Late. The drop vector is the first vector in which the antenna is
  substituted. For an antenna that is found late at a vector start, this is
  the vector that starts there. For an antenna that enters the active mask
  late, it is the first vector that starts after it entered.
* Clipping. The drop vector is the ``time_index`` of the sample with which
  the clip count exceeds ``clip_limit_i``.

``drop_time_o`` gives the drop vector of every antenna while its
``ant_dropped_o`` is high. When a clip drop is followed by a late drop of
the same antenna, the clip's vector stays, because the earlier event
counts. An antenna whose ``ant_late_o`` is high in the clock in which
``burst_start_i`` is high is dropped from the whole burst that starts
there, since its samples are zeros from before that burst's first frame.
``drop_whole_o`` is high for it from the next clock until
``burst_active_i`` falls, and ``drop_time_o`` keeps its first substituted
vector. An antenna that becomes late in the clock of ``burst_start_i`` or
later has ``drop_whole_o`` low.

Cases
-----

The table lists what you see in the cases that combine a late antenna with
the burst timing.

==========================================  ===================================================
case                                        behaviour
==========================================  ===================================================
late at a symbol boundary                   The frame of the symbol before the boundary holds
                                            only real samples and combines the antenna, also
                                            when it is requested after the drop. The frame of
                                            the next symbol leaves the antenna out.
late inside a symbol                        The frame whose last vector is at or after the drop
                                            vector leaves the antenna out, whenever it was
                                            requested, and its record carries the antenna-drop
                                            flag. Every later frame of the burst leaves the
                                            antenna out.
late while a new burst preempts             The antenna stays late, so the new burst starts
                                            with it dropped. The earlier burst drops it as well
                                            if it became late before the new burst's admission.
two antennas late one after the other       Each is substituted from its own first missed
                                            vector, and the vector timing does not change. The
                                            last joined antenna can never be late, because
                                            lateness needs a sample of another joined antenna.
clip drop on one antenna, another late      Both are dropped. When that leaves no antenna of
                                            the burst, hm_ctrl cuts the burst for antenna loss.
every active antenna stops                  No vector starts and nothing becomes late. The
                                            burst timeout or an overflow ends the burst, as
                                            the interface document states.
late antenna returns between bursts         It is joined again at the first vector that pairs
                                            its sample, and is joined in the next burst. The
                                            other antennas are not touched.
late antenna never returns                  It stays late and stalled, and every later burst
                                            starts with it dropped.
==========================================  ===================================================

Reset
-----

``rst_ni`` clears the lanes, the join, the late, stalled and drop flags and
the drop vectors,
the DC states, the power sums and the AGC code. The time index restarts at
0, and every active antenna starts joined. The first vector after reset
pairs the first samples of the antennas.
