Common blocks
=============

The units share one set of small blocks in ``rtl/common/``, listed in
``rtl/common.f``. Each block has one clock ``clk_i``. Blocks with control
state take the active-low asynchronous reset ``rst_ni``. Datapath registers
have no reset, so their outputs are undefined until valid data has passed
through them. The arithmetic blocks have no ready input. They accept one
input per clock and cannot be stalled, so you must delay your own valid and
side fields to match their latency.

=================  ====================================  =========================================
block              latency in clocks                     use
=================  ====================================  =========================================
hm_ram_sp          1 from a read to ``rdata_o``          single-port RAM
hm_ram_1r1w        1 from a read to ``rdata_o``          one write port and one read port
hm_reset_sync      2 rising edges for release            reset synchronizer
hm_fifo            1 from a push to ``out_valid_o``      first-word-fall-through FIFO in flops
hm_skid            1 from a push to ``out_valid_o``      two-entry skid buffer
hm_delay           ``Depth``                             datapath delay line, no reset
hm_valid_delay     ``Depth``                             valid delay line with reset
hm_mult            2                                     signed multiplier
hm_cmult           4                                     complex multiplier, round and saturate
hm_twiddle_mult    4                                     complex multiplier with three products
hm_cordic          2 ``Stages`` + 2                      CORDIC, vectoring or rotation
hm_vector_fit      2                                     fit of a wide vector to a CORDIC input
hm_normalize       2                                     leading-zero count and shift
hm_recip           10                                    Newton-Raphson reciprocal
hm_divider         ``Width`` + 2 from start to done      iterative restoring divider
hm_radix4_step     0, and 1 from ``load_i``              radix-4 restoring division step
=================  ====================================  =========================================

Latency is counted from the cycle in which an input is presented to the
cycle in which the result is on the outputs. A latency of 1 means that a
value presented in cycle 0 is seen in cycle 1.

RAM wrappers
------------

Every RAM in the design is an instance of ``hm_ram_sp`` or ``hm_ram_1r1w``.
In simulation both are behavioural arrays without reset. At synthesis an
instance whose ``Depth`` times ``Width`` exceeds 4,096 bits is mapped to IHP
SG13G2 SRAM macros, single-port macros for ``hm_ram_sp`` and two-port macros
(one read, one write, at most 1,024 words) for ``hm_ram_1r1w``. Smaller
instances stay in flops. The address width is ``hm_clog2(Depth)``, and an
address of ``Depth`` or more is an error that an assertion reports.

===========  =========  ===================================================
port         direction  meaning
===========  =========  ===================================================
``en_i``     in         ``hm_ram_sp``: access this cycle
``we_i``     in         ``hm_ram_sp``: the access is a write
``addr_i``   in         ``hm_ram_sp``: word address
``wen_i``    in         ``hm_ram_1r1w``: write ``wdata_i`` at ``waddr_i``
``ren_i``    in         ``hm_ram_1r1w``: read the word at ``raddr_i``
``wdata_i``  in         write data
``rdata_o``  out        data of the last read, held until the next read
===========  =========  ===================================================

A write never changes ``rdata_o``. In ``hm_ram_1r1w`` a read of the address
that is written in the same cycle returns the old word. If you need the new
word, bypass it in your own logic.

Reset synchronizer
------------------

``hm_reset_sync`` passes a reset through two flops, which are its only logic
and are kept together as synchronizer cells. The release of ``rst_no``
always follows the release of ``rst_ni`` after two rising edges of
``clk_i``.

With ``SyncAssert`` = 0, ``rst_no`` falls at once when ``rst_ni`` falls.
Use this for ``rst_n``.

With ``SyncAssert`` = 1, ``rst_ni`` is sampled like data, so ``rst_no``
falls at the second rising edge after ``rst_ni`` falls and no edge of
``rst_ni`` reaches the logic behind it without the clock. This is the mode
for ``presetn``. Hold ``rst_ni`` low for at least two rising edges. A low
pulse that spans no rising edge is ignored, and ``rst_no`` is unknown after
power-up until ``rst_ni`` has been low for two rising edges.

FIFO and skid buffer
--------------------

Both blocks carry any packed type ``T`` and follow the AXI4-Stream
handshake. A word moves when valid and ready are both high at a rising edge.
Both keep ``in_ready_o`` and ``out_valid_o`` low while ``rst_ni`` is low and
raise ``in_ready_o`` at the first rising edge after the release, so a word
offered in the first cycle after reset is taken one cycle later. A reset
drops every word inside.

``hm_fifo`` holds ``Depth`` words in flops, and the oldest word is on
``out_data_o`` whenever ``out_valid_o`` is high. ``count_o`` is the number
of words held. ``in_ready_o`` is high whenever the FIFO is not full and
does not depend on ``out_ready_i``, so a full FIFO takes no word in the
cycle in which it emits one. With a ``Depth`` of 2 or more it moves a word
every clock. With a ``Depth`` of 1 it moves a word every other clock.

``hm_skid`` has an output register and one skid register, and its
``in_ready_o`` comes from a flop. It moves a word every clock. The upstream
must follow the AXI4-Stream rules (valid held until ready, data stable
meanwhile). The assertions check this unless you set ``CheckInput`` to 0.

Delay lines
-----------

``hm_delay`` delays ``Width`` bits by ``Depth`` clocks without reset and is
meant for data. ``hm_valid_delay`` does the same with registers that reset
to zero and is meant for valid bits. A ``Depth`` of 0 is a wire.

Multipliers
-----------

``hm_mult`` registers its operands, then the full product, which is exact
and ``AWidth`` + ``BWidth`` bits wide. Its latency is the constant below.
Delay your valid bit and side fields by it with ``hm_valid_delay`` and
``hm_delay``.

.. code-block:: systemverilog

   localparam int unsigned HmMultLatency = 2;

``hm_cmult`` multiplies a by b, or by the conjugate of b when ``Conjugate``
is 1, with four ``hm_mult``. The partial products are combined exactly in
the third register, and the fourth register holds the rounded and saturated
result:

.. math::

   p_{re} = sat(\lfloor (a_{re} b_{re} \mp a_{im} b_{im} + h) / 2^{Shift} \rfloor), \quad
   p_{im} = sat(\lfloor (a_{im} b_{re} \pm a_{re} b_{im} + h) / 2^{Shift} \rfloor)

The upper signs apply when ``Conjugate`` is 0. h is 2^(``Shift`` - 1), or
0 when ``Shift`` is 0, so a tie rounds up toward plus infinity. sat clamps
to the signed range of ``OutWidth`` bits. An output that is not saturated
is within half an output LSB of the exact value.

``hm_twiddle_mult`` gives the result of ``hm_cmult`` with ``OutWidth``
equal to ``DataWidth``, ``Conjugate`` = 0 and a ``Shift`` of at least 1,
from three ``hm_mult`` instead of four. It forms

.. math::

   c = w_{re} (a_{re} + a_{im}), \quad
   p_{re} = c - a_{im} (w_{re} + w_{im}), \quad
   p_{im} = c + a_{re} (w_{im} - w_{re})

and rounds and saturates both parts as ``hm_cmult`` does. You supply w_re
on ``w_re_i`` and the two sums on ``w_sum_i`` and ``w_diff_i``, either from
a table (hm_acq) or added ahead of the operand registers (hm_fft).
``PairWidth`` must hold both sums exactly. The latency is 4, as for
``hm_cmult``.

CORDIC
------

``hm_cordic`` works in vectoring mode (``Vectoring`` = 1) or rotation mode
(``Vectoring`` = 0) on signed inputs ``x_i`` and ``y_i`` of ``Width`` bits.
Angles ``z_i`` and ``z_o`` are 32-bit two's complement values in units of
2^-32 turn, so a full turn wraps the word once. The outputs ``x_o`` and
``y_o`` are ``Width`` + 2 bits wide, in the LSB of the inputs. A user field
of type ``T`` and the valid bit travel with the data.

=========  ============================  ========================================
mode       ``x_o``, ``y_o``              ``z_o``
=========  ============================  ========================================
vectoring  K \|v\| and about 0             z_i plus the angle of (x_i, y_i)
rotation   K times (x_i, y_i) rotated    the residual angle, about 0
           by z_i
=========  ============================  ========================================

The outputs are not gain-compensated. K is the gain of the micro-rotations,
the product of sqrt(1 + 2^-2i) for i from 0 to ``Stages`` - 1. It is
1.646744 for 8 stages and 1.646760 (to six decimals) for 12 stages or more.
If you need unit gain, scale an input or an output by 1/K yourself.

The block reproduces this arithmetic exactly. G = ``hm_clog2(Stages)`` guard
bits are appended below the input LSB, ``>>>`` is an arithmetic shift
(floor), and the internal values are ``Width`` + 2 + G bits wide.

#. x = x_i 2^G, y = y_i 2^G, z = z_i.
#. Vectoring: if x_i < 0, x and y are negated and z = z + 2^31. Rotation:
   if bits 31 and 30 of z_i differ, x and y are negated and
   z = z + 2^31. The angle then lies within a quarter turn.
#. For i from 0 to ``Stages`` - 1, s = +1 when y < 0 (vectoring) or
   z >= 0 (rotation), and s = -1 otherwise. Then x' = x - s (y >>> i),
   y' = y + s (x >>> i), z' = z - s A_i, with z wrapping modulo 2^32 and
   A_i = round(2^32 atan(2^-i) / 2 pi).
#. x_o = (x + 2^(G-1)) >>> G, y_o = (y + 2^(G-1)) >>> G, z_o = z.

The latency is 2 ``Stages`` + 2 (34 for 16 stages): one register for the
half-turn step, two for every micro-rotation and one for the output
rounding. ``Stages`` can be 2 to 30.

``hm_cordic`` is a fixed-mode wrapper of ``hm_cordic_core``, which takes the
mode with every sample (``in_rotate_i`` = 1 for rotation) and returns it on
``out_rotate_o``, so one pipeline can run a vectoring pass and then a
rotation pass. The micro-rotation terms of step 3 come from
``hm_cordic_step``, which holds the table A_i. A block that runs the
micro-rotations on one register pair in turn uses the same step, so its
results are those of the pipelined CORDIC.

For an input of magnitude \|v\| LSBs the errors are bounded as follows, with
S = ``Stages``:

* Vectoring angle: \|z_o - z_i - atan2(y_i, x_i)\| <= (atan(2^(1-S)) +
  S 2^(1-G) / \|v\|) / 2 pi turn.
* Vector (x_o, y_o) against its exact value (K \|v\|, 0) in vectoring mode or
  the exact rotation in rotation mode: at most
  K \|v\| atan(2^(1-S)) + 2 S K 2^-G + 0.5 LSB in Euclidean distance.

For 16 stages the first term of the angle bound is 3.05e-5 rad
(4.86e-6 turn), and for 12 stages it is 4.88e-4 rad (7.77e-5 turn).

``hm_vector_fit`` prepares a wide complex value for a vectoring pass. It
shifts both parts right (floor) by the least s >= 0 that brings them into
the signed range of ``OutWidth`` bits, and the result is on ``re_o`` and
``im_o`` two clocks later. The shift keeps the angle up to the truncation
and is not reported. hm_chest_phasor and hm_track_phasor use it ahead of
their CORDIC.

Normalizer and reciprocal
-------------------------

``hm_normalize`` counts the leading zeros of the unsigned ``value_i`` and
shifts them out, so ``norm_o`` = ``value_i`` << ``shift_o`` has its top bit
set. A zero input gives ``shift_o`` = ``Width`` and ``norm_o`` = 0. The
latency is 2.

``hm_recip`` takes a normalized divisor d (``d_i[Width-1]`` = 1), which is
the value d / 2^``Width`` in [0.5, 1), and returns q on ``Width`` + 1 bits,
the value q / 2^``Width`` close to 2^``Width`` / d. In integers,
q is close to 2^(2 ``Width``) / d. ``Width`` can be 8 to 24. The latency is
10: one register for the seed, four for each of two Newton iterations and
one for the rounding.

The seed table, the Newton step terms and the output rounding are the
modules ``hm_recip_seed``, ``hm_recip_step`` and ``hm_recip_round``. A
reciprocal that runs its four products through one multiplier uses them too
and gives the same results.

The block reproduces this arithmetic exactly, with F = ``Width`` + 4
fraction bits for the estimate x:

#. k is the 6-bit field ``d_i[Width-2:Width-7]``, just below the leading
   one. The seed is x = T[k] 2^(F-10), where T[k] = round(2^18 / (129 + 2k))
   is 1 over the middle of the k-th interval with 10 fraction bits.
#. Two iterations of p = floor(d x / 2^``Width``), e = 2^(F+1) - p,
   x = floor(x e / 2^F).
#. q = min(floor((x + 8) / 16), 2^(``Width`` + 1) - 1).

For every d above 2^(``Width`` - 1) the error \|q - 2^(2 ``Width``) / d\| is
at most 5/8 LSB. The bit-exact model was run over every divisor for every
``Width`` from 8 to 24, and the largest error was 0.622 LSB. The divisor
2^(``Width`` - 1), which is 0.5, saturates to 2^(``Width`` + 1) - 1, one
LSB below 2.

Divider
-------

``hm_divider`` divides a signed ``dividend_i`` by an unsigned, non-zero
``divisor_i`` of the same ``Width`` and truncates the quotient toward zero,
q = sign(a) floor(\|a\| / b). It is a restoring divider on the magnitudes
that finds one quotient bit per clock, for blocks that divide once per
burst. The quotient always fits, because \|q\| <= 2^(``Width`` - 1) and
-2^(``Width`` - 1) is representable.

==============  =========  ====================================================
port            direction  meaning
==============  =========  ====================================================
``start_i``     in         take the operands this cycle, only while ``busy_o``
                           is low
``busy_o``      out        high for ``Width`` + 1 cycles after the start cycle
``done_o``      out        high for one cycle, ``Width`` + 2 cycles after the
                           start cycle
``quotient_o``  out        result, valid from ``done_o`` until the next
                           ``done_o``
==============  =========  ====================================================

You can start the next division in the cycle in which ``done_o`` is high.
A reset abandons a division in flight, and no ``done_o`` follows it. A zero
divisor, or a start while ``busy_o`` is high, is an error that an assertion
reports, and its result is undefined.

Radix-4 division step
---------------------

``hm_radix4_step`` is one step of a radix-4 restoring division, for blocks
that find two quotient bits per clock and keep the remainder and the
quotient in their own registers (``hm_acq_metric`` and
``hm_fine_divider``). ``load_i`` registers the divisor d with its double
and triple, which the block holds until the next load. From the next clock
on, the block takes the remainder r on ``remainder_i`` and the next two
dividend bits b on ``bits_i`` and returns, without a register,

.. math::

   digit = \lfloor (4 r + b) / d \rfloor, \qquad
   remainder = 4 r + b - digit \cdot d

The step is exact when r < d < 2^(``Width`` - 2), and the new remainder is
then below d again, so you can register it and feed it back for the next
digit. The two free bits above d keep 3 d and 4 r + b within ``Width``
bits. A load that breaks this limit is an error that an assertion reports.
For r >= d the outputs have no meaning. A block whose first remainder can
reach d must detect that case itself and discard the quotient, as both
users do when they saturate.

===============  =========  ==================================================
port             direction  meaning
===============  =========  ==================================================
``load_i``       in         take ``divisor_i`` at this clock edge
``divisor_i``    in         divisor d, below 2^(``Width`` - 2)
``remainder_i``  in         remainder r of the previous step, below d
``bits_i``       in         next two dividend bits, zero for fraction bits
``divisor_o``    out        the divisor held since the last load
``digit_o``      out        quotient digit, 0 to 3
``remainder_o``  out        new remainder
===============  =========  ==================================================

Assertions
----------

Every block ends with its concurrent assertions, which cover the handshake
rules, FIFO occupancy, the caller rules above and the reset behaviour. The
checks of a block with ``rst_ni`` start once it has seen ``rst_ni`` low at a
clock edge or falling, and the checks of a RAM wrapper start after the
first clock edge. Simulation from random initial state can raise a clock
edge at time zero, and without this guard the assertions would fire on the
random state before any reset.
