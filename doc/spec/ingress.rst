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
``stall_timeout_i``    16         in      stall timeout in clocks, 0 disables stall detection
``clip_limit_i``       12         in      clipped samples allowed per symbol period
``agc_enable_i``       1          in      AGC loop enable
``agc_target_i``       16         in      AGC target in ``power_o`` units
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

Every antenna has a skid buffer (``hm_skid``) followed by a 16-entry FIFO
(``hm_fifo``). Nothing after the FIFOs has backpressure, so the AXI4-Stream
ready of an antenna falls only when its FIFO is full. The skid buffer holds
``s_tready_o`` low in reset, and it rises at the first clock edge after the
release, so a sample offered in the first cycle after reset is taken.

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
    The DC state d is a 24-bit signed value in units of 2^-12 LSB, reset to 0.
    The output is ``y = sat12(x - ((d + 2048) >>> 12))``, the DC estimate
    rounded half up and saturated to [-2048, 2047]. After the output is formed
    the state is updated as ``d = d + ((4096 x - d) >>> 10)``, where >>> is an
    arithmetic shift (floor). The update is skipped while ``burst_active_i``
    is high, so a burst sees one constant correction, and for substituted
    samples. The time constant is 1,024 samples of the antenna.

Substituted samples leave as zeros, are never clipped and never update the
DC state. The sample leaves on ``smp_o`` two clocks after its FIFO is
popped.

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
the peak P of the new ``power_o`` values over the active antennas that are
not stalled with the target T. The first rule that holds applies:

=================  =========
condition          change
=================  =========
P >= 4 T           -4
4 P >= 5 T         -1
4 P < T            +4
4 P < 3 T          +1
otherwise          0
=================  =========

The code saturates at 0 and 127. The loop assumes roughly 1 dB of RF gain
per code step, so the coarse step stays below the 6 dB that a factor of
four in power means. The window that follows a change mixes two gains,
which only delays the next step.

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
only samples seen while idle count. Rejoining starts a flush of 32 clocks.
In the clock of the rejoin and during the flush every lane is drained and
the join emits nothing. The streams then restart on the first samples that
arrive after the flush. They are realigned exactly when every antenna
delivers the samples of one instant in the same clock. With skewed streams
the antennas can restart one sample apart. An antenna that leaves the active
mask is no longer stalled.

While an active antenna waits for its stall timeout, the other lanes fill at
their sample rate. Each lane holds 18 samples (skid buffer and FIFO), so a
timeout above 18 R clocks backpressures the healthy antennas.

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
antenna-use mask of the burst's later frames.

Reset
-----

``rst_ni`` clears the lanes, the join, the DC states, the power sums, the
stall and drop flags and the AGC code. The time index restarts at 0.
