Ingress
=======

hm_ingress takes one AXI4-Stream per antenna, buffers each one, joins the
active antennas into sample vectors and conditions every sample on its way
out. It also meters the power of every antenna, drives the RF gain code and
reports antennas that stall or clip.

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
``stall_timeout_i``    16         in      stall timeout in clocks, at most 64 R, 0 disables stall detection
``clip_limit_i``       12         in      clipped samples allowed per symbol period
``agc_enable_i``       1          in      AGC loop enable
``agc_target_i``       16         in      AGC target in ``power_o`` units
``agc_step_i``         4          in      largest gain-code change per update (AGC.STEP)
``smp_valid_o``        1          out     sample stream valid
``smp_o``              sample_t   out     sample (``hm_sample_t``)
``agc_gain_o``         7          out     RF gain code, higher is more gain
``ant_stalled_o``      A          out     level, the antenna is stalled
``ant_dropped_o``      A          out     sticky during a burst, the antenna left the burst
``clip_event_o``       A          out     one-clock pulse per clipped sample
``power_o``            A x 16     out     mean power of the last window
=====================  =========  ======  =====================================================

Input lanes
-----------

Every antenna has a skid buffer (``hm_skid``) followed by a 72-entry FIFO
(``hm_fifo``), so a lane holds 74 samples. Nothing after the FIFOs has
backpressure, so the AXI4-Stream ready of an antenna falls only when its
lane is full. ``s_tready_o`` is the skid buffer's ready gated with
``rst_ni``, so it is low from the first instant of a reset, also when the
reset is low from power-up and no clock edge has cleared the flops yet. It
rises at the first clock edge after the release, so a sample offered in the
first cycle after reset is taken.

A lane is drained, that is its FIFO is popped whenever it holds a sample
and the sample is thrown away, while its antenna is not in the active mask
or is stalled, and during a flush. Draining keeps inactive and stalled
sources from blocking.

Join
----

The active mask is ``ant_mask`` of ``cfg_slots_i[active_slot_i]``. A vector
holds one sample of every active antenna, emitted in ascending antenna order
at one sample per clock, with ``vector_last`` on the last one. A vector
starts only when every active antenna that is not stalled has a sample in
its FIFO. The first sample leaves in the cycle of that check, so vectors of
n_act antennas can follow each other every n_act clocks without a gap. The
masks are latched when a vector starts, so a change of the active slot
takes effect at the next vector.

A stalled antenna gets a zero sample with ``substituted`` set in its place.
``time_index`` counts vectors from 0 after reset and wraps at 2^24.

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
DC state. The sample leaves on ``smp_o`` two clocks after its FIFO is
popped.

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
after it left the mask.

AGC loop
--------

``agc_gain_o`` is 64 after reset. At the end of every power window, when
``agc_enable_i`` is high and ``burst_active_i`` is low, the loop compares
the peak P of the new ``power_o`` values with the target T. The peak is
taken over the antennas that were active and not stalled one clock before
the window end, because the set is registered to keep the slot select off
the gain path. The first rule that holds gives the change c:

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

Stall detection runs at all times, inside and outside bursts. Each active
antenna that is not stalled has a 16-bit counter. The counter clears while
the antenna's FIFO holds a sample, counts up (saturating) while the FIFO is
empty and another active antenna has a sample waiting, and holds otherwise.
When it reaches ``stall_timeout_i`` the antenna is stalled. ``ant_stalled_o``
shows the stalled antennas.

A stalled antenna rejoins only when ``burst_active_i`` is low and its
samples flow again. Its lane is still drained, so a sample that arrives while
the join is inside a vector is remembered as a flag until the next clock
between vectors. The flag is cleared while ``burst_active_i`` is high, so
only samples seen while idle count. Rejoining starts a flush of 144 clocks.
In the clock of the rejoin and during the flush every lane is drained and
the join emits nothing. The streams then restart on the first samples that
arrive after the flush. They are realigned exactly when every antenna
delivers the samples of one instant in the same clock. With skewed streams
the antennas can restart one sample apart. An antenna that leaves the active
mask is no longer stalled.

While an active antenna waits for its stall timeout, the other lanes fill at
one sample every R clocks. A lane holds 74 samples, which covers a timeout of
64 R clocks with a margin for the pipeline, so software must keep
``stall_timeout_i`` at or below 64 R clocks, R being the sample period of
the active configuration. Because R is at least 4, every timeout up to 256
clocks is legal for every configuration. A larger timeout backpressures the
healthy antennas while it runs, and an ADC that cannot be held off then
loses samples. The lanes are deepened instead of covering the full 16-bit
range because that would take a 16,384-sample memory per antenna.

At full load (as many active antennas as R) the join has no spare clock, so
the samples that collected during a timeout stay in the lanes until the next
rejoin flush. Every later sample then leaves up to 64 R clocks late, and a
second antenna that stalls before that flush fills the healthy lanes and
holds their sources off for the rest of its timeout. With fewer active
antennas than R the join catches up, because a vector then takes only n_act
of every R clocks.

Drops
-----

``ant_dropped_o`` is cleared while ``burst_active_i`` is low. While it is
high, an antenna is dropped when it is stalled or when its clip count
exceeds ``clip_limit_i``, and it stays dropped until ``burst_active_i``
falls. The clip count of an antenna is the number of its clipped samples
within the current symbol period. Symbol periods are N + CP vectors long,
with N and CP from the active slot, and the first one begins with the first
vector after ``burst_active_i`` rises. A dropped antenna keeps its samples
in the stream unless it is also stalled. hm_ctrl removes it from the
antenna-use mask of every frame of the burst that is requested after the
drop, also after ``burst_active_i`` has fallen, as the Control unit section
states under Antenna drops in frames.

Reset
-----

``rst_ni`` clears the lanes, the join, the DC states, the power sums, the
stall and drop flags and the AGC code. The time index restarts at 0.
