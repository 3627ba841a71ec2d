Interface
=========

The receiver is the module ``hm_top``. It takes one sample stream per
antenna, drives the gain code of the RF AGC, delivers LLR records to the
FEC decoder and is programmed through an APB4 slave. Everything runs on one
clock. This document specifies what you see at these ports, and you can
verify the block from it without reading the RTL.

The parameter ``Build`` selects the build. ``hm_pkg::HmBuildLarge`` has
four antennas, FFT sizes up to 2048 points and a replay store of 16,384
samples. ``hm_pkg::HmBuildSmall`` has two antennas, FFT sizes up to 512
points and a replay store of 4,096 samples. A below is the number of
antennas of the build.

Ports
-----

=================  =========  ===========  =====================================================
port               direction  width        meaning
=================  =========  ===========  =====================================================
``clk``            in         1            96 MHz clock of the whole block, also the APB clock
``rst_n``          in         1            block reset, asynchronous, active low
``presetn``        in         1            APB reset, asynchronous, active low
``s_ant_tvalid``   in         A            AXI4-Stream valid, one bit per antenna
``s_ant_tready``   out        A            AXI4-Stream ready, one bit per antenna
``s_ant_tdata``    in         A x 24       sample, I in [11:0], Q in [23:12], two's complement
``agc_gain``       out        7            gain code to the RF AGC
``m_llr_tvalid``   out        1            LLR stream valid
``m_llr_tready``   in         1            LLR stream ready
``m_llr_tdata``    out        48           header or eight 6-bit LLR lanes
``m_llr_tuser``    out        1            1 on a header beat
``m_llr_tlast``    out        1            1 on the last beat of a record
``psel``           in         1            APB select
``penable``        in         1            APB enable
``pwrite``         in         1            APB write
``paddr``          in         12           APB byte address
``pwdata``         in         32           APB write data
``pstrb``          in         4            APB write byte strobes
``pprot``          in         3            APB protection, ignored
``prdata``         out        32           APB read data
``pready``         out        1            APB ready
``pslverr``        out        1            APB error
``irq``            out        1            interrupt, level, active high
=================  =========  ===========  =====================================================

``s_ant_tdata`` and ``s_ant_tvalid`` are packed arrays indexed by antenna.
Every port is sampled or driven on the rising edge of ``clk``.

Resets
------

``rst_n`` resets the whole block. Its assertion takes effect at once and its
release is synchronized to ``clk``. Burst ids, counters, statistics, the
configuration slots and the interrupt state all return to their reset
values.

``presetn`` alone resets only the APB slave, the shadow configuration, the
interrupt enables and the interrupt status. The datapath, the committed
configuration slots, a commit already written, the burst sequencer, the
counters and the statistics keep running, and ``s_ant_tready``,
``m_llr_tvalid``, ``agc_gain`` and the records are not disturbed. Both edges
of ``presetn`` are synchronized to ``clk`` through two flops, so an
asynchronous ``presetn`` edge can never corrupt a commit snapshot. A
``presetn`` pulse must be at least 3 ``clk`` cycles wide to be seen, and the
APB slave leaves reset 2 clocks after ``presetn`` rises.

No port accepts a transfer while the logic behind it is in reset.
``s_ant_tready`` and ``m_llr_tvalid`` are low while ``rst_n`` is low or its
release is being synchronized. ``pready`` is low while either reset is in
effect. An APB access whose setup phase falls in the first cycle after
either reset ends completes normally.

Antenna streams
---------------

Each antenna delivers complex samples at up to 24 Msps, one per transfer.
The block takes exactly the antennas of the active configuration's antenna
mask and joins the samples of one instant into a vector. An antenna whose
sample is not there 4 clocks after the earliest sample of its vector is
late. From that vector on it is replaced by zeros and leaves combining for
the rest of the burst, and its samples are discarded until it is realigned
while no burst is active. The other antennas keep their timing, lose no
sample and are never held off. A late antenna is realigned exactly when
its samples of one instant are accepted within one clock of those of the
other antennas, so keep the streams that close. An antenna leaves the
combining set of a symbol when its first zero, or the clipped sample that
takes it past CLIP_LIMIT, comes at or before the last sample of that
symbol's FFT window, which ends 4 samples before the end of the symbol (or
where a window shift moved it, FFT and frame scheduler section). The record
of that symbol and of every later one of the burst carries the
antenna-drop flag. An antenna that is late when a burst's candidate is
taken leaves every symbol of that burst. ``s_ant_tready`` of an antenna falls only when its own
source delivers faster than one sample every 4 clocks for a while, never
because another antenna stops, is late or is realigned. The ingress
specification gives the exact rules.

Time indices (LB_START, the burst start) count vectors. An activation whose
antenna mask has no joined antenna in common with the old one drops the
one or two instants that the old antennas still held, and the time index
then counts that many fewer vectors than instants.

A late antenna that has delivered nothing for the stall timeout shows in
STATUS.ANT_STALLED. The timeout only sets this flag, so every value of
STALL_TIMEOUT is legal. A drop belongs to the burst in which it happens. A
burst that starts while an earlier one is still active starts with only the
late antennas dropped and does not take over a clip drop of the earlier
burst.

LLR records
-----------

The receiver emits one record per data symbol. A record is a header beat
(``m_llr_tuser`` = 1) followed by one beat per data subcarrier
(``m_llr_tuser`` = 0) in the data-subcarrier order of the air interface,
with ``m_llr_tlast`` on the last beat.

Header beat:

=========  ============  ============================================================
bits       field         meaning
=========  ============  ============================================================
[7:0]      burst id      0 for the first burst admitted after ``rst_n``, then +1 per
                         admitted burst, wrapping at 256
[17:8]     symbol        data-symbol index, 0-based
[25:18]    tag           configuration tag of the burst's configuration
[33:26]    SNR           SNR estimate, unsigned, 0.25 dB per LSB, saturating
[34]       first         first record of the burst
[35]       last          last record of the burst
[36]       abort         the burst ended early
[37]       fallback      a block-mode burst ran in successive mode
[38]       antenna drop  an antenna of the burst is not combined in this symbol
[39]       none valid    no data symbol of the burst was valid (abort records only)
[47:40]    zero
=========  ============  ============================================================

Data beat: lane j in ``m_llr_tdata[6j+5:6j]`` is the signed 6-bit LLR of bit
j of the subcarrier's constellation point, bit 0 first. A positive LLR
means that the bit is more likely 0. Lanes past the modulation's bit count
are zero.

Records of one burst leave in symbol order. The replay of a stored burst
and a live burst can both have records waiting, and their records then
interleave at record boundaries. A live record that is ready leaves ahead
of every replay record that has not started, even one whose frame came
first, so the decoder must sort records by the burst id of their header.

A burst that ends early is closed by a header-only record (``m_llr_tlast``
on the header beat) with abort set. Its symbol field is the last valid data
symbol, or 0 with none valid set. The decoder must drop every record of
that burst whose symbol index is above the last valid one. Such a record can
leave before the abort record, because a burst is cut only when the burst
that cuts in has locked.

A new burst cuts the burst before it only while that burst's last record
has not left when the new burst locks, about 2.75 N sample vectors after
the new burst's start. A burst that starts inside the last data symbols of
the burst before it can therefore leave that burst uncut. Its last records
are then built partly from the new burst's training samples and carry no
abort flag. To avoid this, a transmitter must not start a burst before the
previous burst has ended.

A burst that starts inside the CES or data symbols of the last admitted
burst, at least 5N/2 vectors after its start and before the last N vectors
of its last data symbol, is taken only when its detection metric (the
normalized delay-correlation metric that ``det_threshold`` is compared
with, at the detector's peak) is at least half of that burst's, and then
cuts it. Otherwise the new burst is dropped like a missing lock
(CNT_MISSING_LOCKS and MISSING_LOCK) and the burst before it continues.
This keeps the candidates that a burst's own CES and data symbols raise
from cutting it, or from opening a burst that was never sent when they
lock after its last record has left (Control unit section, Burst end and
cuts). It does not apply once that burst has been cut, or 4N vectors after
the end of its last symbol.

A burst that starts inside the training block of the burst before it
gives that block one of three outcomes. The block raises no candidate, or
its candidate misses lock (CNT_MISSING_LOCKS and MISSING_LOCK), or it is
admitted and then cut by the new burst with none valid (one abort record,
CAUSE 1, one count in CNT_ABORTS and S in CNT_DROPPED_SYMBOLS). Which one
happens depends on where the cut falls and on ``det_plateau``, as the
acquisition specification states (Training block cut by a new burst). An
admitted cut block takes a burst id, and its LB_START can lie N/2 vectors
before its true start. It leaves no data record, and the new burst is
received whole under the next burst id, provided that the new burst locks.

A record can end without ``tlast`` after ``rst_n``, and also when a burst is
cut while its record is leaving. A decoder that sees a header beat before
``tlast`` must discard the cut record.

APB slave
---------

The slave has zero wait states. ``pready`` is high in every access phase
outside reset. Registers are 32 bits wide at word addresses. ``pstrb``
selects the bytes written, and a write with a byte strobe low leaves that
byte, including its W1C and WO bits, untouched. ``pprot`` is ignored.

``pslverr`` is raised in the access phase of:

* a read or write of an address that is not in the register map, including
  any address with ``paddr[1:0]`` not zero,
* a write to a read-only register.

An access that raises ``pslverr`` changes nothing. Reads return zero in
reserved bits. A read returns the value that the register holds in the
access phase, before any update in that cycle.

Register map
------------

The access types are RO (read only), RW (read and write), WO (write only,
reads as 0) and W1C (write 1 to clear). The column "reset" says which reset
restores the value: ``rst_n`` alone or ``presetn`` as well.

======  ===================  ======  ==========  ==================================================
offset  register             access  reset       content
======  ===================  ======  ==========  ==================================================
0x000   ID                   RO      constant    identification and version
0x004   BUILD                RO      constant    build sizes
0x008   CTRL                 RW/WO   rst_n       enable, commit, counter clear
0x00C   STATUS               RO      rst_n       commit, sequencer and antenna status
0x010   IRQ_STATUS           W1C     presetn     interrupt status
0x014   IRQ_ENABLE           RW      presetn     interrupt enables
0x018   REPLAY_STATUS        RO      rst_n       free replay store and pending replay
0x020   AGC                  RW      rst_n       AGC target, step and enable
0x024   DROP                 RW      rst_n       stall timeout and clip limit
0x028   BURST_TIMEOUT        RW      rst_n       burst timeout
0x02C   REPLAY_TIMEOUT       RW      rst_n       replay timeout
0x030   ACQ_LOCK             RW      rst_n       acquisition lock threshold
0x040   CFG_TAG              RW      presetn     shadow: configuration tag
0x044   CFG_FFT              RW      presetn     shadow: FFT size and prefix
0x048   CFG_ANT              RW      presetn     shadow: sample period and antenna mask
0x04C   CFG_BAND             RW      presetn     shadow: occupied band and pilot count
0x050   CFG_MOD              RW      presetn     shadow: modulation and processing
0x054   CFG_SYMBOLS          RW      presetn     shadow: data symbols per burst
0x058   CFG_ACQ              RW      presetn     shadow: acquisition window and plateau
0x05C   CFG_DET              RW      presetn     shadow: detection threshold
0x080   CFG_PILOT0..15       RW      presetn     shadow: pilot pair i at 0x080 + 4i
0x100   CNT_BURSTS           RO      rst_n       admitted bursts
0x104   CNT_FALSE_ALARMS     RO      rst_n       false alarms
0x108   CNT_MISSING_LOCKS    RO      rst_n       missing locks
0x10C   CNT_ABORTS           RO      rst_n       bursts cut or aborted
0x110   CNT_DROPPED_SYMBOLS  RO      rst_n       data symbols lost by cuts
0x114   CNT_ANT_DROPS        RO      rst_n       antennas dropped from a burst
0x118   CNT_OVERFLOWS        RO      rst_n       input ring overflows
0x11C   CNT_REJECTS          RO      rst_n       rejected commits
0x120   CNT_CLIPS0..3        RO      rst_n       clipped samples of antenna i at 0x120 + 4i
0x130   CNT_REPLAY_TIMEOUTS  RO      rst_n       replays aborted by the replay timeout
0x134   CNT_COHERENCE_FAILS  RO      rst_n       failed coherence checks
0x138   CNT_CHEST_ERRORS     RO      rst_n       CES frames that found no channel-estimate bank
0x140   LB_ID                RO      rst_n       last closed burst: id, slot, tag
0x144   LB_START             RO      rst_n       last closed burst: start time
0x148   LB_COARSE            RO      rst_n       last closed burst: coarse offset
0x14C   LB_FREQ              RO      rst_n       last closed burst: frequency word
0x150   LB_RESULT            RO      rst_n       last closed burst: symbols, cause, flags, SNR
0x160   ANT_POWER0..3        RO      rst_n       window power of antenna i at 0x160 + 4i
======  ===================  ======  ==========  ==================================================

Every counter is 32 bits wide and saturates at 2^32 - 1.

Control and status
~~~~~~~~~~~~~~~~~~

=================  =======  ======  ===========  ==========================================================
register           bits     access  reset value  field
=================  =======  ======  ===========  ==========================================================
ID                 [31:16]  RO      0x484D       block code
ID                 [15:8]   RO      0x01         major version
ID                 [7:0]    RO      0x00         minor version
BUILD              [2:0]    RO      4 or 2       number of antennas
BUILD              [7:4]    RO      11 or 9      largest fft_log2
BUILD              [12:8]   RO      14 or 12     log2 of the replay store depth
BUILD              [20:16]  RO      12 or 10     log2 of the input ring depth
CTRL               [0]      RW      0            ENABLE, candidates start bursts only while set
CTRL               [1]      WO      0            COMMIT, writing 1 commits the shadow configuration
CTRL               [2]      WO      0            CLEAR, writing 1 clears every counter
STATUS             [0]      RO      0            COMMIT_BUSY, a commit is being validated or waits
STATUS             [1]      RO      0            COMMIT_WAITING, an accepted set waits for activation
STATUS             [3:2]    RO      0            RESULT of the latest outcome (0 none, 1 applied, 2 rejected); a BUSY
                                                 rejection shows 2 until the pending set becomes active, which shows 1
STATUS             [8:4]    RO      0            REASON code of the latest rejection (1 to 20), 0 after an applied set
STATUS             [13:12]  RO      0            ACTIVE_SLOT
STATUS             [18:16]  RO      0            SEQ_STATE (0 idle, 1 acquire, 2 fine, 3 admit)
STATUS             [19]     RO      0            STREAMING, a burst's samples are arriving
STATUS             [23:20]  RO      0            ANT_DROPPED, antennas left out of the current burst
STATUS             [27:24]  RO      0            ANT_STALLED, live stall flag per antenna
STATUS             [31:28]  RO      0            SLOT_HELD, one bit per slot that a burst refers to
REPLAY_STATUS      [14:0]   RO      see below    STORE_FREE, free replay store in samples
REPLAY_STATUS      [16]     RO      0            REPLAY_PENDING, a stored burst has not finished its replay
=================  =======  ======  ===========  ==========================================================

Writing CTRL with COMMIT and ENABLE in the same write sets ENABLE in the
same cycle as the commit snapshot.

REPLAY_STATUS shows the free store space that the block-mode admission
rule compares against and the pending flag that holds back a set of
another geometry (Configuration commit). STORE_FREE counts samples, one
antenna's complex sample each, so a burst needs (2 + S) N n_act of them.
It is 16,384 or 4,096 after ``rst_n``, drops at the admission of a stored
burst and rises again as its entry is released, and reads 0 while four
stored bursts hold the store. REPLAY_PENDING is high from the admission of
a stored burst until the last stored burst has been released. Both fields
show the values of the current cycle.

Front-end settings
~~~~~~~~~~~~~~~~~~

These registers take effect at once and are not part of a burst's
configuration.

==============  =======  ======  ===========  ==============================================================
register        bits     access  reset value  field
==============  =======  ======  ===========  ==============================================================
AGC             [15:0]   RW      0x1000       TARGET, AGC target power in the power meter's units
AGC             [19:16]  RW      1            STEP, largest gain-code change per AGC update
AGC             [31]     RW      1            ENABLE, AGC loop runs while set
DROP            [15:0]   RW      256          STALL_TIMEOUT in clocks, 0 never flags a stall
DROP            [23:16]  RW      8            CLIP_LIMIT, clipped samples per symbol and antenna
BURST_TIMEOUT   [23:0]   RW      65536        clocks without input before a streaming burst is cut, 0 off,
                                              counted from the last sample that left the antenna join,
                                              which passes a vector's n_act samples on consecutive clocks,
                                              so a pause of g clocks between samples at the ports cuts
                                              the burst when BURST_TIMEOUT is at most g - n_act
REPLAY_TIMEOUT  [23:0]   RW      65536        clocks without replay progress before a replay is aborted, 0 off,
                                              with a lower limit (below)
ACQ_LOCK        [15:0]   RW      0x4000       lock threshold of the normalized acquisition metric
==============  =======  ======  ===========  ==============================================================

REPLAY_TIMEOUT reads back as written. A nonzero value below the limit
(n_act + 2) N + 256, with N and n_act of the active set, acts as the limit,
and 0 turns the timeout off at every geometry. The limit covers the time
that every replay spends waiting for its channel estimate (Replay section,
Replay timeout), so a short value cannot abort every replay. The limit
follows the active set from the second clock after it is applied. A set
of another geometry never becomes active while a replay is pending, so the
limit of a pending replay never changes.

Shadow configuration
~~~~~~~~~~~~~~~~~~~~

The shadow registers hold the next configuration. Writing them has no
effect on the receiver until a commit. The reset values form the default
configuration, which every slot also holds after ``rst_n``.

===========  =======  ===========  ================================================================
register     bits     reset value  field
===========  =======  ===========  ================================================================
CFG_TAG      [7:0]    0            tag, copied into every record header
CFG_FFT      [3:0]    7            fft_log2, N = 2^fft_log2
CFG_FFT      [25:16]  16           cp_len, prefix length in samples
CFG_ANT      [6:0]    4            sample_period R, clocks per sample vector
CFG_ANT      [11:8]   all          ant_mask, one bit per antenna (0xF or 0x3)
CFG_BAND     [9:0]    52           occ_half H, occupied band 1 <= \|k\| <= H, H >= 32 (reason 20)
CFG_BAND     [20:16]  4            pilot_pairs P
CFG_MOD      [2:0]    1            modulation (0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM, 4 256-QAM)
CFG_MOD      [8]      0            block_mode
CFG_MOD      [18:16]  3            smooth_span
CFG_MOD      [27:24]  4            track_period M
CFG_SYMBOLS  [9:0]    16           num_symbols S
CFG_ACQ      [4:0]    16           acq_window W
CFG_ACQ      [15:8]   16           det_plateau, limited by N and det_threshold (reason 19)
CFG_DET      [15:0]   0x4000       det_threshold
CFG_PILOTi   [10:0]   see below    pilot_bin i, lower subcarrier of pair i, two's complement
===========  =======  ===========  ================================================================

The pilot bins reset to -43, -15, 14 and 42 for pairs 0 to 3 and to 0 for
the others. All shadow bits that are not listed read as zero and ignore
writes.

Counters and last burst
~~~~~~~~~~~~~~~~~~~~~~~

=========  =======  ===========  ==================================================================
register   bits     reset value  field
=========  =======  ===========  ==================================================================
LB_ID      [7:0]    0            burst id of the last closed burst
LB_ID      [9:8]    0            its configuration slot
LB_ID      [23:16]  0            its configuration tag
LB_ID      [31]     0            VALID, a burst has closed since ``rst_n``
LB_START   [23:0]   0            burst start, time index in sample vectors
LB_COARSE  [31:0]   0            coarse offset from acquisition, sign-extended from 12 bits
LB_FREQ    [31:0]   0            frequency word from the fine estimate
LB_RESULT  [9:0]    0            data symbols delivered (S, or last valid + 1 after a cut)
LB_RESULT  [18:16]  0            CAUSE of a cut (0 none, 1 preemption, 2 overflow, 3 antennas, 4 timeout,
                                 5 replay timeout, 6 coherence check)
LB_RESULT  [19]     0            FALLBACK
LB_RESULT  [20]     0            ANT_DROP, an antenna dropped while the burst was open
LB_RESULT  [21]     0            DONE, set together with LB_ID.VALID
LB_RESULT  [31:24]  0            SNR of the burst's last record, 0.25 dB per LSB
=========  =======  ===========  ==================================================================

The last-burst registers describe the last burst to close. A burst closes
when its final record, or its abort record, leaves the equalizer for the
output stage. All five registers change together, on the clock edge that
sets BURST_DONE for that burst, so they always describe one burst, and
they keep their values until the next burst closes. A burst that is cut
shows its cause and the symbols it delivers as soon as it closes. A burst
preempted by a newer one therefore shows CAUSE 1, because its abort record
leaves before the newer burst's last record. Bursts can close out of admission order (a stored burst
closes after its replay), and each then shows its own values. A candidate
that is dropped before admission (false alarm or missing lock) has no
burst id and never appears here. If a replay timeout cuts a burst that
was already cut in its live pass, the later cut gives CAUSE and the symbol
count.

ANT_DROPPED shows an antenna while the burst that streams or the candidate
being acquired has left it out of combining, and reads 0 between bursts. A
candidate clears the clip drops in the front end, but the burst that still
streams keeps them for its remaining frames, and ANT_DROPPED keeps showing
them, also after the candidate is dropped as a false alarm or a missing
lock.

CNT_ANT_DROPS counts each antenna each time its drop flag rises. The drop
flags clear between bursts, and the clip drops also clear when a new burst
starts while one is active, so an antenna that clips out of two bursts
counts twice.
CNT_CLIPSi counts every sample of antenna i that arrives clipped (raw I or
Q at -2048 or 2047) and is passed on by the join, inside and outside bursts.
Samples of an antenna outside the active mask and the discarded samples of
a late antenna are not counted. A read does not clear it.
ANT_POWERi holds in bits [15:0] the mean power of antenna i over the last
power window of 256 sample vectors, in the units of the ingress
specification. It changes at the end of every window and reads 0 until the
first window after ``rst_n`` has ended. For an antenna that leaves the
active mask it reads 0 from the end of the first window that starts after
it left the mask, and the window in which it leaves shows the power of its
samples up to then. Antennas that the build lacks read 0 in both registers.
A burst whose input stops is cut by the burst timeout (CAUSE 4) when the
input stops where no frame is reading, for example in a prefix. When every
antenna stops inside the useful part of a data symbol, that symbol's frame
reads samples that have not arrived, and the burst is cut as an overflow
(CAUSE 2, CNT_OVERFLOWS, OVERFLOW) as soon as the frame gets there, which is
usually well before the timeout. The cut keeps the symbols before that
frame in both cases.

The input ring also overflows when the LLR output is held off long enough
that a frame is read after its samples have been overwritten. An overflow
never leaves a record built from lost samples. The burst that owns the
frame is cut with CAUSE 2 and keeps the data symbols before that frame,
whether or not it is still the newest burst and even if it was cut before
(a preempted burst whose kept frames are still waiting, for example). The
cut counts in CNT_ABORTS and sets BURST_ABORT, CNT_DROPPED_SYMBOLS adds the
symbols that it removes, and the burst closes with one abort record after
its last kept record. Every record that leaves before that abort record is
exact. An overflow of a frame beyond an earlier cut of its burst cuts
nothing. CNT_OVERFLOWS and OVERFLOW count every overflow. An overflow
that meets a preemption in the same clock cuts the burst a second time if
it lands on a symbol that the preemption kept, so LB_RESULT then shows
CAUSE 2.

A preemption keeps only the data symbols whose last useful sample arrives
before the new burst's start, with the window shifts that have landed by then. It applies
this rule also to a burst that an antenna loss, an overflow, the burst
timeout or a replay timeout has cut before. When it keeps fewer symbols
than the earlier cut, it cuts the burst again, CNT_ABORTS counts the second
cut, CNT_DROPPED_SYMBOLS adds the symbols that it removes, and LB_RESULT
shows CAUSE 1 with the smaller count. The burst still closes with one abort
record.

A cut takes effect only while the burst's abort record has not yet been
committed to the output (it has entered the equalizer's readout) and its
last record has not left. A later cut, including one in the clock of that
commitment, leaves the burst as the earlier cut closed it and counts
nowhere: not in CNT_ABORTS, CNT_DROPPED_SYMBOLS or CNT_REPLAY_TIMEOUTS, not
in BURST_ABORT and not in LB_RESULT. The statistics therefore always agree
with the records that leave. For every burst cut at least once, LB_RESULT
shows the symbol count that its abort record gives (its symbol field + 1,
or 0 with none valid) and the CAUSE of the cut that set it, and the
additions of all its cuts that take effect to CNT_DROPPED_SYMBOLS sum to
S less that count.

CNT_DROPPED_SYMBOLS adds, for every cut that takes effect, the data symbols
that the burst will not deliver. CNT_COHERENCE_FAILS counts every burst
whose coherence check failed (Coherence check), whether or not the failure cut it.
CNT_CHEST_ERRORS counts every CES frame that the channel estimator could
not place in a bank (its error pulse, see the channel estimator
specification). CLEAR in CTRL sets every counter to zero. A counter
event in the same cycle as CLEAR counts on top of the zero.

Coherence check
---------------

The channel estimator checks the channel estimate of every burst in its
live pass. A fine estimate that has folded past half a subcarrier shifts
every CES bin by one, which multiplies the estimate by a pseudo-random
sign sequence. The check correlates adjacent occupied bins over all active
antennas and fails when the correlation is below about a quarter of the
energy, by the exact rule of the channel estimator specification (section
Coherence check). A true channel whose delay spread fits in the prefix
stays above 0.7.

A failed check cuts the burst with none valid and CAUSE 6, before any of
its records, provided it is still the last admitted burst and has not been
cut. Its abort record then closes it. The cut is handled like
any other cut: it counts in CNT_ABORTS, adds S to CNT_DROPPED_SYMBOLS and
sets BURST_ABORT. A block-mode burst cut by the check is not replayed. A
failure that names an older burst, or one that was already cut, only
counts in CNT_COHERENCE_FAILS. Replays are not checked.

Open bursts
-----------

A burst is open from its admission until its last record or its abort
record has left. At most 8 bursts can be open. A candidate that locks while
8 bursts are open is not admitted. It is dropped like a missing lock, so
CNT_MISSING_LOCKS counts it and MISSING_LOCK is set, and it cuts no other
burst. Open bursts pile up only while the LLR output is held off for
several bursts, because the records of every burst then wait.

Every open burst waits for its frames in admission order, and the frames of
a burst are read only after those of every earlier burst. When you release
the output, the waiting bursts are read one after another. A burst whose
samples have been overwritten in the input ring by then is cut as an
overflow (CAUSE 2) at its first late frame and closes with its abort record
(Counters and last burst above). The abort record of a burst that keeps no
data symbol can leave before the last records of an earlier burst. Every
admitted burst thus closes, and its open place is freed when its last
record or abort record has left.

Configuration commit
--------------------

You program a configuration by writing the shadow registers and then
writing 1 to CTRL.COMMIT. The commit copies the shadow into a pending set
in the access phase of that write, and the shadow is free for new writes at
once. The pending set is validated within 5 clocks. An illegal set is
rejected whole with the reason code of the control unit specification, the
active configuration stays, STATUS.RESULT becomes 2 and the IRQ bit
COMMIT_REJECTED is set. A legal set waits (STATUS.COMMIT_WAITING) until
the front end is idle and a configuration slot is free. It then becomes
active, STATUS.RESULT becomes 1 and COMMIT_APPLIED is set. Every burst
detected after that edge uses the new set. Every burst detected before it
keeps the old set to its last record.

The front end is idle when no burst candidate is in acquisition, the
detector is not armed and the last useful sample of the previous burst has
arrived, or that burst has been cut. A set that changes the FFT size,
prefix, sample period or antenna mask also waits while a replay is pending.

Interrupt
---------

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. It
follows those registers one clock later. All bits reset to 0.

===  ================  ============================================================
bit  name              set when
===  ================  ============================================================
0    COMMIT_APPLIED    a committed set becomes active
1    COMMIT_REJECTED   a commit is rejected
2    BURST_ADMITTED    a burst is admitted
3    MISSING_LOCK      a candidate is dropped for a missing lock, a newer candidate,
                       a lock refused inside the last burst's own symbols or because
                       eight bursts are open
4    FALSE_ALARM       the detector reports a false alarm
5    BURST_ABORT       a burst is cut
6    ANT_DROP          an antenna's drop flag rises
7    OVERFLOW          the input ring overflows
8    FALLBACK          a block-mode burst is admitted in successive mode
9    BURST_DONE        the last record of a burst has left
===  ================  ============================================================

Colliding requests
------------------

These outcomes are fixed where two requests meet on one register or
resource.

========================================  ==========================================================
case                                      outcome
========================================  ==========================================================
commit and candidate in the same cycle    the candidate wins, so that burst keeps the old set, and
                                          the commit waits for the next idle front end
shadow write while a commit is pending    the pending set is unchanged, the write goes to the shadow
second commit while one is pending        rejected with reason 18 (BUSY), the pending one continues
W1C write and new event of that bit       the event wins and the bit stays set
read while a counter increments           the read returns the value before the increment
CLEAR and counter event in one cycle      the counter becomes the event's increment
``presetn`` during a commit               the commit continues, is validated and applied as usual,
                                          while its interrupt bit is lost if it is set during reset
two cut causes in one cycle               the first in the order coherence check, preemption,
                                          overflow, antennas, timeout names the cut
live cut and replay abort in one cycle    the live cut goes out first and the replay cut one clock
                                          later
========================================  ==========================================================
