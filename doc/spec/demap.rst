Demapper
========

hm_demap turns every equalized subcarrier from hm_eq into max-log LLRs for
the bits of its constellation point, packs them into the output record
format of the interface document, and drives the LLR AXI4-Stream port. It
takes one record beat per clock and emits one output beat per clock while
``m_tready_i`` is high.

LLR arithmetic
--------------

Each data beat brings x = (x_re, x_im) in Q3.12 and the reliability r
(unsigned, 4 fraction bits), which equals the post-combining SNR D, so x
has complex noise variance 1/D. A modulation with b bits uses m = b/2 bits
per axis (BPSK: one bit on the in-phase axis), L = 2^m levels and the
half-distance s between adjacent levels.

On each axis the metric of bit j (j = 0 for the first bit of the axis) is
the usual piecewise-linear form of Gray PAM, in the axis units of x:

.. math::

   t_0 = x, \qquad t_j = |t_{j-1}| - T_j, \qquad T_j = 2^{m-j} s

The exact max-log LLR is 4 s D t_j next to every decision boundary of bit
j, and it keeps the sign of 4 s D t_j everywhere. The fixed-point rule is:

#. g = (r C + 2^7) >> 8, with the constant C = round(4 s 2^14) of the
   table below (24-bit unsigned, 10 fraction bits).
#. t_0 is the axis value and t_j = \|t_(j-1)\| - T_j with the table's
   thresholds, exact in 17 bits.
#. The lane value is (t_j g + 2^(21 - F)) >> (22 - F), where F is the
   parameter ``LlrFracBits`` (default 1), then saturated to [-31, 31]. One
   LSB is 2^-F nats. The range is symmetric, so -32 never occurs.

===========  ======  ====================  ======
modulation   C       T_1, T_2, T_3 (Q.12)  lanes
===========  ======  ====================  ======
BPSK         65536   none                  1
QPSK         46341   none                  2
16-QAM       20724   2591                  4
64-QAM       10112   2528, 1264            6
256-QAM      5026    2513, 1257, 628       8
===========  ======  ====================  ======

Lane j of a data beat is the LLR of bit j of the point: the in-phase bits
first (t_0, t_1, ... of x_re), then the quadrature bits. Unused lanes are
zero. A positive LLR means the bit is more likely 0.

Record format
-------------

Every record beat from hm_eq becomes one output beat. A header beat
(``m_tuser_o`` = 1) carries the fields of the interface document's header.
The none-valid bit [39] is set on an abort record whose first flag is set,
because hm_eq marks an abort record as first exactly when no data symbol of
the burst was valid. ``m_tlast_o`` copies the record's ``last``, so it is
set on the last data beat or on the header of a header-only abort record.

Flow control
------------

The beats pass a 6-stage pipeline into a 10-entry output FIFO. ``rec_ready_o``
is high while the FIFO entries plus the beats in the pipeline number fewer
than 10, so the FIFO never overflows and a steady one beat per clock
passes while ``m_tready_i`` is high. The first output beat appears 7 clocks
after its record beat was taken.

``m_tvalid_o`` and ``rec_ready_o`` are low while ``rst_ni`` is low and in
the first clock after it rises. A reset drops every beat held in the
pipeline and the FIFO, so a record that was cut off by a reset has no
``tlast``. Once the port runs again, every record starts with its header.
The output holds ``m_tdata_o``, ``m_tuser_o`` and ``m_tlast_o`` stable while
``m_tvalid_o`` is high and ``m_tready_i`` is low.

Ports
-----

==================  ===  =================  ========================================
port                dir  width              meaning
==================  ===  =================  ========================================
``clk_i``           in   1                  clock
``rst_ni``          in   1                  asynchronous reset, active low
``rec_valid_i``     in   1                  record beat valid
``rec_ready_o``     out  1                  record beat ready
``rec_i``           in   ``rec_t``          record beat from hm_eq
``m_tvalid_o``      out  1                  AXI4-Stream valid
``m_tready_i``      in   1                  AXI4-Stream ready
``m_tdata_o``       out  48                 header fields or eight 6-bit LLR lanes
``m_tuser_o``       out  1                  header beat
``m_tlast_o``       out  1                  last beat of a record
==================  ===  =================  ========================================
