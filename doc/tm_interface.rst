Barite-TM interface specification
=================================

Barite-TM is a shared-buffer traffic manager for four 100G ports. Packets
arrive on four ingress AXI4-Streams, already classified with an egress port and
a traffic class. The block admits each packet whole into one shared buffer of
128-byte cells or drops it whole, queues it per egress port and class, and
sends it on the egress AXI4-Stream of its port under strict priority and
deficit round robin. Lossless classes are not dropped for lack of buffer.
Instead the block raises priority flow control (PFC) towards the ingress MACs
before the buffer that an ingress port and priority may use runs out, and it
keeps headroom for the data still on the wire. PFC received on an egress port
stops new packets of that class on that port.

Everything runs on one clock (400 MHz in the reference flow) with one
active-low asynchronous reset. The small and large builds differ only in the
buffer size.

========================  ==================  ==================
Figure                    Small build         Large build
========================  ==================  ==================
Ports (ingress, egress)   4 and 4             4 and 4
Traffic classes           8                   8
Queues                    32 (port x class)   32
Cell                      128 bytes           128 bytes
Cells                     2,048 (256 KB)      16,384 (2 MB)
Largest packet            9,216 bytes         9,216 bytes
========================  ==================  ==================

Ports
-----

All ports are synchronous to ``clk``. Array ports are packed, with index 0 in
the low bits (``in_tdata[i]`` is ingress port ``i``).

======================  =========  =====  ==============================================
Port                    Direction  Width  Meaning
======================  =========  =====  ==============================================
``clk``                 in         1      clock
``rst_n``               in         1      asynchronous reset, active low
``in_tdata[i]``         in         256    ingress data, byte 0 in bits [7:0]
``in_tkeep[i]``         in         32     byte enables
``in_tlast[i]``         in         1      last beat of a packet
``in_tuser[i]``         in         25     packet fields, see below
``in_tvalid[i]``        in         1      beat valid
``in_tready[i]``        out        1      beat accepted when high with ``in_tvalid``
``out_tdata[e]``        out        256    egress data
``out_tkeep[e]``        out        32     byte enables
``out_tlast[e]``        out        1      last beat of a packet
``out_tuser[e]``        out        5      class and ingress port, see below
``out_tvalid[e]``       out        1      beat valid
``out_tready[e]``       in         1      beat taken when high with ``out_tvalid``
``xoff[i][p]``          out        32     PFC request: pause priority ``p`` of ingress port ``i``
``pause[e][c]``         in         32     received PFC: class ``c`` of egress port ``e`` paused
``s_axil_*``            in/out            AXI4-Lite slave, 16-bit address, 32-bit data
``irq``                 out        1      interrupt, a level
======================  =========  =====  ==============================================

``xoff[i][p]`` is bit ``8*i + p`` of the packed vector, and ``pause[e][c]``
bit ``8*e + c``.

Ingress beats
~~~~~~~~~~~~~

A packet is a run of beats ending with ``in_tlast``. ``in_tkeep`` is all ones
on every beat but the last, where it is contiguous from byte 0 and never zero
(``0x0000_0001`` for a packet whose last beat holds one byte). The byte count of a packet is the
number of set ``in_tkeep`` bits over its beats. ``in_tuser`` carries the
packet's fields on its first beat and the error flag on its last beat. Fields
of the other beats are ignored.

=======  =============  ==========  ===============================================
Bits     Field          Beat        Meaning
=======  =============  ==========  ===============================================
[3:0]    egress port    first       0 to 3, other values are dropped
[7:4]    class          first       0 to 7, other values are dropped
[23:8]   length         first       packet length in bytes, 1 to the MTU
[24]     error          last        the packet is bad (for example a bad FCS)
=======  =============  ==========  ===============================================

Egress beats
~~~~~~~~~~~~

The egress stream has the same data, keep and last rules. ``out_tuser`` is
constant over a packet.

=======  =============  ===============================================
Bits     Field          Meaning
=======  =============  ===============================================
[2:0]    class          the packet's class
[4:3]    ingress port   the port that the packet arrived on
=======  =============  ===============================================

A packet leaves exactly as it arrived: the same bytes, and the same length.
``out_tvalid`` may fall inside a packet, as AXI4-Stream allows, when the
transmitter runs short of cells after losing bank conflicts. The rate figures
under `Rates and latency`_ include such gaps.

Packet flow
-----------

Queues
~~~~~~

Queue ``q`` holds the packets for egress port ``e`` and class ``c``, with
``q = 8*e + c``. An ingress pair is an ingress port ``i`` and a priority ``c``,
and a packet of class ``c`` arriving on port ``i`` belongs to pair ``(i, c)``.
Counters and thresholds below refer to queues and pairs by these numbers.

Admission
~~~~~~~~~

On the first beat of a packet the ingress checks its fields, in this order:

#. an egress port above 3 or a class above 7 drops the packet (reason *bad
   destination*);
#. a length of 0 or above the configured MTU drops it (reason *length*).

A packet that passes asks for ``n = ceil(length / 128)`` cells for its queue
and pair, and the admission logic answers admit, with the pool it was taken
from, or drop (reason *admission drop* for a lossy class, *lossless drop* for a
lossless class). A dropped packet is consumed whole: its beats are accepted at
the usual rate and none of them is stored. The admission rules are given under
`Admission and PFC`_.

Last beat
~~~~~~~~~

At the last beat of an admitted packet the ingress checks, in this order:

#. the error bit set: reason *error*;
#. fewer bytes than the length: reason *short*;
#. more bytes than the length: reason *long*. The beats past the ``n``
   reserved cells are consumed and not stored.

A packet that fails is dropped and counted under its reason, and its cells and
its reservation are returned. A packet that passes is queued. A packet is only
ever dropped whole, so every delivered packet is complete and was accepted by
all the checks above.

Drop reasons
~~~~~~~~~~~~

=====  ===================  =================================================
Code   Reason               When
=====  ===================  =================================================
0      bad destination      first beat, egress port above 3 or class above 7
1      length               first beat, length 0 or above the MTU
2      admission drop       admission refused a packet of a lossy class
3      lossless drop        admission refused a packet of a lossless class
4      short                last beat, fewer bytes than the length
5      long                 last beat, more bytes than the length
6      error                last beat, error bit set
=====  ===================  =================================================

Every dropped packet is counted once, under exactly one reason. A lossless drop
also sets a sticky error, because it means that the sender ignored xoff or that
the headroom is too small.

Ordering
~~~~~~~~

Packets of one flow, meaning one ingress port and one queue, leave in the order
in which they arrived. Packets of different flows have no order between them.
Within an egress port, the order between classes is the scheduler's (below).

Scheduling
~~~~~~~~~~

Each egress port picks its next packet among the classes whose queue holds a
packet and whose ``pause[e][c]`` is low. Classes configured as strict priority
are served first, higher class first. The other classes share the port by
deficit round robin (DWRR). Each DWRR class has a quantum in bytes per port.
When the scheduler visits a class, its deficit grows by the quantum, and the
class is served while its deficit is above zero. Each packet's length is taken
from the deficit, which may go below zero and is carried to the next visit.
Under saturation a DWRR class gets its quantum's share of the bytes left by the
strict classes.

A packet is picked only when the packets picked before it and not yet sent
hold at most 16 beats in all, so that a received pause takes effect quickly.
Packets of one beat can therefore be picked several at a time, and one queue of
them drains at one packet per clock. A packet that has started always finishes.
After ``pause[e][c]`` rises, no new packet of class ``c`` starts on port ``e``
more than 32 clocks later while ``out_tready`` is high, and the class is served
again once the pause falls. A packet starts in the clock in which its first
beat is offered (``out_tvalid``). Clocks with ``out_tready`` low hold the port
and do not count against the bound.

An enabled port does not sit idle for long while a DWRR class with a nonzero
quantum holds a packet and is not paused. With ``out_tready`` high, a packet
starts at most ceil(9,216 / Q) + 18 clocks after the latest of the clock in
which the last beat of the packet in progress is taken, the clock in which the
waiting packet is queued (see `Statistics counters`_) and the first clock in
which ``pause[e][c]`` of its class is low again. Q is the largest quantum
among the DWRR classes of the port that hold a packet and are not paused. The
wait comes from the DWRR rounds, which run at one per clock until some class
has a positive deficit, and a deficit can be as low as -9,215 after a largest
packet. With the reset quantum of 2,048 the bound is 23 clocks. For example,
when the pause falls in the middle of a 9,216-byte packet, the bound counts
from that packet's last beat, up to 288 clocks later. A class with a quantum
of 1 that waits alone after sending a 9,216-byte packet leaves the port idle
for about 9,200 clocks. Strict classes do not lengthen the bound, because a
strict pick also starts a packet.

The bound assumes that each of the eight banks of the buffer (256 cells each,
2,048 in the large build) has a free cell. That is certain while
``CELLS_USED`` is at most 252 (2,044 in the large build). Once a bank has run
out, a cell read can be held back for writes, and no bound is given.

Admission and PFC
-----------------

All quantities are in cells. The configuration registers set, per class,
whether the class is lossless, and its MIN, R, HR and two alpha values. Each
packet is admitted whole into one pool, and the pool is recorded with the
packet, so that its release returns exactly the cells that it took to the pool
it took them from.

Pools
~~~~~

=============  ===============================  ================================
Pool           Size                             Used by
=============  ===============================  ================================
MIN            ``MIN[c]`` per queue             lossy classes
reserve        ``R[c]`` per ingress pair        lossless classes
headroom       ``HR[c]`` per ingress pair       lossless classes
shared         S, what the others leave         every class
=============  ===============================  ================================

The shared pool is the buffer less every MIN, reserve and headroom:

``S = cells - sum over queues of max(MIN', held in MIN) - sum over pairs of
(max(R', held in reserve) + max(HR', held in headroom))``

where ``MIN'`` is ``MIN[c]`` for a lossy class and 0 for a lossless one, and
``R'`` and ``HR'`` are ``R[c]`` and ``HR[c]`` for a lossless class and 0 for a
lossy one. A reserve that shrinks or disappears under traffic therefore returns
to S only as its cells drain. A configuration that would make S negative is
refused (see the Registers section). Cells admitted to a shrinking MIN, reserve
or headroom while the write is checked can still take the formula below zero
until they drain, and the decisions then take S as zero.

Dynamic threshold
~~~~~~~~~~~~~~~~~

The threshold of a class is ``T = alpha * (S - shared cells in use)``, with
alpha a power of two from 1/64 to 8. Alpha code ``k`` (0 to 9) stands for
``2^(k - 6)``, and a fractional threshold is rounded down. Each class has an
egress alpha, for queues, and an ingress alpha, for pairs. A packet may enter
the shared pool only if both hold:

* the shared cells of its queue (lossy) or pair (lossless) plus ``n`` are at
  most ``T``;
* the shared cells in use plus ``n`` are at most S.

The second check matters for alpha above 1, where the threshold alone would let
packets take more cells than the shared pool has.

Decisions
~~~~~~~~~

A packet of a lossy class ``c`` for queue ``q``:

#. goes into MIN if the cells that ``q`` holds in MIN plus ``n`` are at most
   ``MIN[c]``;
#. otherwise goes into the shared pool if the egress threshold allows it;
#. otherwise is dropped (admission drop).

A packet of a lossless class ``c`` from pair ``(i, c)``:

#. goes into the reserve if the cells that the pair holds in its reserve plus
   ``n`` are at most ``R[c]``;
#. otherwise goes into the shared pool if the ingress threshold allows it;
#. otherwise goes into the headroom if the pair's headroom cells plus ``n`` are
   at most ``HR[c]``;
#. otherwise is dropped (lossless drop).

The admission logic decides one packet per clock, and every decision sees the
effect of every decision and release before it. A configuration write applies
from the next decision. A class that changes between lossy and lossless keeps
every packet already admitted in the pool recorded for it.

xoff
~~~~

For a lossless class ``c`` and ingress pair ``(i, c)``, the room is the unused
part of the reserve plus what the threshold still allows:

``room = (R[c] - reserve cells held) + max(T_ingress - shared cells of the
pair, 0)``

taking an unused reserve below zero as zero. ``xoff[i][c]`` rises when the room
is below one largest packet (72 cells), or when the pair holds any headroom
cells. It falls when the room is at least 72 plus the xon offset X and the pair
holds no headroom cells. Between the two levels it keeps its value. The room is
evaluated for every pair in every clock, because T moves with the whole
buffer, and ``xoff`` follows a change of the room within 4 clocks. An idle pair
has room ``R[c]``, which is at least ``72 + X`` (a smaller R is refused), so an
idle pair is never paused. ``xoff`` of a lossy class is low, and it falls
within 4 clocks of a class being made lossy.

Headroom formula
~~~~~~~~~~~~~~~~

The headroom of a pair must hold every cell that can arrive after ``xoff``
rises. With a sender that stops starting packets ``D`` clocks after it sees
``xoff``, these are the packets that were in the ingress FIFO when ``xoff``
rose (at most 64 beats), the packets started in the ``4 + D`` clocks before
the sender stopped, and the packet in progress when it stopped (up to 72
cells). Counting one cell per beat, which is the worst case of one-beat
packets:

``HR(D) = 64 + 4 + D + 72 = D + 140``

For example a sender that honours xoff 100 clocks after it sees it needs
``HR = 240`` cells per pair. The tests configure HR by this formula.

Releases
~~~~~~~~

A packet's cells return to its pool when its last cell has been read for
transmission, or, for a packet dropped at its last beat, once its cells are
back on the free lists. Occupancy registers therefore lag the ports by a few
clocks, and read zero once the block has drained.

Reset
-----

``rst_n`` resets the whole block. While it is low every ``tvalid`` and
``tready`` is low and ``xoff`` and ``irq`` are low. Packets in flight are
lost, and every configuration and counter register returns to its reset value.
After the reset ends, the block fills its free lists, and ``in_tready`` stays
low until every cell is free. That takes at most 2,100 clocks in the small
build and 16,500 in the large one, and the STATUS register shows when it is
done. The AXI4-Lite port takes transfers from the fourth rising edge of
``clk`` after ``rst_n`` rises, so a transfer presented earlier waits and then
completes normally. A packet whose beats were cut by the reset is not
delivered. A sender must start afresh after a reset, with a first beat.

Rates and latency
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Limit
     - Measured by
   * - Packets admitted and dequeued
     - one per clock
     - ``tm_small_packets`` (``make test BLOCK=tm``)
   * - One queue of one-beat packets drained on one egress port
     - one packet per clock, in consecutive clocks
     - ``tm_queue_drain``
   * - Egress rate, 129 B to 9,216 B, permutation of the ports
     - at least 99% of one beat per clock per port
     - ``tm_line_rate``
   * - Ingress share, 64 B on every port
     - within 5% between ports
     - ``tm_small_packets``
   * - Idle latency, last ingress beat to first egress beat
     - at most 32 clocks
     - ``tm_latency``
   * - Pause to the last start of its class
     - at most 32 clocks
     - ``tm_pause``
   * - DWRR byte share
     - within 2% of the quantum share over 10,000 packets per class
     - ``tm_dwrr``

"One per clock" is measured over a window of at least 20,000 clocks in which
every port is offered traffic, and must reach 0.99 packets per clock. The
one-queue figure runs from the first start to the last start of 400 packets
(1,000 in the large build) that were queued while their class was paused, and
must also reach 0.99. A DWRR share is within 2% when the difference between the
bytes sent and the quantum's share, divided by the share, is at most 0.02. The
idle latency runs from the clock edge at which the last ingress beat is taken
to the edge at which the first egress beat is taken, with ``out_tready`` high.

A port offered 64-byte packets at one beat per clock on every port sees
``in_tready`` drop, because the block takes one packet per clock in all.
Buffer fullness never drops ``in_tready``. A packet is admitted whole or
dropped whole.

Registers
---------


The AXI4-Lite port has 32-bit registers at the byte addresses below. Address
bits [1:0] are ignored. The port handles one write and one read at a time, and
a read and a write may be in progress together. Reads of any address answer
OKAY, and addresses that are not listed read zero. Bits that are not listed
read zero and are ignored when written. A write to a read-only or unlisted
address answers SLVERR and changes nothing, and it does not set ``ERROR[1]``. ``wstrb`` bytes that are 0 keep
their old value, and the rules below apply to the merged value.

Control and status
~~~~~~~~~~~~~~~~~~

==========  ================  ====  ============  =====================================
Address     Name              Type  Reset         Contents
==========  ================  ====  ============  =====================================
``0x0000``  ``ID``            RO    0x4252544D    Block identification ("BRTM")
``0x0004``  ``VERSION``       RO    0x00010000    Major release [31:16], minor [15:0]
``0x0008``  ``BUILD``         RO    build         Build parameters, below
``0x0010``  ``STATUS``        RO    0             [0] free lists filled, ``in_tready`` may rise
``0x0014``  ``CONTROL``       RW    0x00000F0F    Enables and clears, below
``0x0018``  ``MTU``           RW    9216          [13:0] largest accepted length in bytes
``0x001C``  ``XON_OFFSET``    RW    16            [15:0] the xon offset X in cells
``0x0020``  ``ERROR``         W1C   0             Sticky errors, below
``0x0024``  ``IRQ_MASK``      RW    0             Same bits as ``ERROR``
``0x0028``  ``XOFF``          RO    0             Bit ``8*i + c`` is ``xoff[i][c]``
==========  ================  ====  ============  =====================================

========  =======  ==================================================================
Register  Field    Meaning
========  =======  ==================================================================
BUILD     [15:0]   Cells in the buffer (2,048 or 16,384)
BUILD     [23:16]  Cells of a largest packet (72)
BUILD     [24]     1 in the large build
CONTROL   [3:0]    Ingress enable of ports 0 to 3. A port that is off holds
                   ``in_tready`` low from the clock after the write's response
CONTROL   [11:8]   Egress enable of ports 0 to 3. A port that is off picks no new
                   packet from the clock of the write's response. Packets it
                   picked before start within 32 clocks while ``out_tready`` is
                   high, and a packet that has started finishes
CONTROL   [16]     Write 1 to clear every statistics counter, reads 0
CONTROL   [17]     Write 1 to clear every high-water mark, reads 0
ERROR     [0]      A lossless drop was counted
ERROR     [1]      A configuration write was refused
ERROR     [2]      A statistics counter saturated
========  =======  ==================================================================

``irq`` is high while any ``ERROR`` bit is set whose ``IRQ_MASK`` bit is set.
An ``ERROR`` bit is set by its event and cleared only by reset or by writing 1
to it. An event in the clock of the clearing write sets the bit again.

A read of ``XOFF`` returns ``xoff`` of the clock after the one in which its
address is taken.

Class configuration
~~~~~~~~~~~~~~~~~~~

Each class ``c`` has four registers at ``0x0100 + 16*c``, and each queue
``q = 8*e + c`` a DWRR quantum. Cell counts are those of the pools under
`Admission and PFC`_.

==========================  =====================  ====  ==========  ==================================
Address                     Name                   Type  Reset       Contents
==========================  =====================  ====  ==========  ==================================
``0x0100 + 16*c``           ``CLASS_MODE[c]``      RW    0x00000660  Mode and alpha codes, below
``0x0104 + 16*c``           ``CLASS_MIN[c]``       RW    8           [15:0] MIN per queue, in cells
``0x0108 + 16*c``           ``CLASS_RESERVE[c]``   RW    0           [15:0] R per ingress pair, in cells
``0x010C + 16*c``           ``CLASS_HEADROOM[c]``  RW    0           [15:0] HR per ingress pair, in cells
``0x0200 + 4*(8*e + c)``    ``QUANTUM[e][c]``      RW    2048        [15:0] DWRR quantum in bytes
==========================  =====================  ====  ==========  ==================================

===========  =======  ==============================================================
Register     Field    Meaning
===========  =======  ==============================================================
CLASS_MODE   [0]      1 for a lossless class
CLASS_MODE   [1]      1 for a strict-priority class, 0 for DWRR
CLASS_MODE   [7:4]    Egress alpha code k, alpha = 2^(k - 6), 0 to 9
CLASS_MODE   [11:8]   Ingress alpha code, as above
===========  =======  ==============================================================

Out of reset every class is lossy, DWRR, with alpha 1 for queues and pairs
and a MIN of 8 cells, every port is enabled, and the block forwards traffic. The
shared pool is then the buffer less 32 queues of 8 cells, 1,792 cells in the
small build and 16,128 in the large one. A quantum of 0 is accepted and leaves
that DWRR class unserved. HR is set from the sender's response delay by the
headroom formula under `Admission and PFC`_.

Refused configurations
~~~~~~~~~~~~~~~~~~~~~~

A write to ``CLASS_*``, ``XON_OFFSET`` or ``MTU`` is refused when the merged
value breaks any of the rules below. A refused write answers SLVERR, sets
``ERROR[1]``, and leaves the register and the block as they were.

* An alpha code above 9.
* An MTU of 0 or above 9,216.
* A MIN, R, HR or X above the cells of the buffer.
* A lossless class whose R is below 72 + X. This covers a write of R, a write
  of X, and a write of ``CLASS_MODE`` that makes a class lossless. R may be 72 +
  X exactly.
* S below zero. S is computed with the new value by the formula under
  `Pools`_, so that each MIN, R and HR counts as the larger of its configured
  value and the cells that it holds when the write is checked. S may be 0
  exactly. The check is one pass over the counts of every queue and pair,
  which starts after the write's address and data have been taken, and after
  reset once the counters have been cleared, so it never uses a shared pool
  size summed before the write. An admission or release during the pass may
  or may not count. With the block idle during the check it is exact.

For example, in the small build with every class lossy and idle, ``CLASS_MIN``
of 64 for classes 0 to 7 gives S = 2,048 - 32 * 64 = 0 and is accepted, and 65
for any one class then gives S = -4 and is refused. To make class 3 lossless
with R = 88 and HR = 240, software writes ``CLASS_RESERVE[3]`` and
``CLASS_HEADROOM[3]`` first (they count in S only once the class is lossless),
then ``CLASS_MODE[3]`` with bit 0 set, which adds 4 * (88 + 240) cells and
removes the class's 4 * MIN.

Applying a configuration
~~~~~~~~~~~~~~~~~~~~~~~~

A write of ``CLASS_*`` or ``XON_OFFSET`` is answered at most 150 clocks after
both its address and data have been taken, also when they are taken right
after reset. One that is accepted is answered once it applies everywhere.
Every admission decision for a request accepted after the response,
and every ``xoff`` from the clock after the response, uses the new value.
Decisions and ``xoff`` during the write may use the old or the new value. No
read address is taken while a class write is checked, so a read can wait up to
70 clocks behind one. A write of any other register takes effect in the clock in which its response is
presented, three clocks after the later of its address and data transfers, or
four when a read address is taken in that clock.

Every admission also needs the cells in use in all pools plus ``n`` to be at
most the cells of the buffer. This check never decides while S is at least the
shared cells in use. It matters after a reserve has grown under traffic while
the shared pool was fuller than the new S, and then a reserve is honoured only
once those shared cells drain.

The shared pool size that the decisions use is recomputed at least every 50
clocks, whatever the register traffic. A release of cells that a shrunk
reserve still held therefore grows S up to 100 clocks later, never earlier.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Queue ``q`` is ``8*e + c`` and pair ``p`` is ``8*i + c``. Drop reasons are
coded as under `Drop reasons`_.

==========================  ==============================  ====  =====  ==========================================
Address                     Name                            Type  Reset  Counts
==========================  ==============================  ====  =====  ==========================================
``0x1000 + 4*q``            ``QUEUE_PACKETS[q]``            RO    0      Packets queued
``0x1080 + 4*q``            ``QUEUE_BYTES[q]``              RO    0      Bytes of the packets queued
``0x1100 + 4*q``            ``QUEUE_DROPS[q]``              RO    0      Admission drops (lossy class)
``0x1180 + 4*p``            ``PAIR_XOFF[p]``                RO    0      Rising edges of ``xoff[i][c]``
``0x1200 + 4*p``            ``PAIR_LOSSLESS_DROPS[p]``      RO    0      Lossless drops
``0x1280 + 4*r``            ``DROPS[r]``                    RO    0      Dropped packets of reason r, 0 to 6
==========================  ==============================  ====  =====  ==========================================

Every statistics counter is 32 bits wide and counts from reset or from the
last clear. A counter that reaches 0xFFFFFFFF stays there and sets
``ERROR[2]``. A read counts every event at least 50 clocks older than the
clock in which its address is taken. A packet is queued in the clock in which
its descriptor enters its queue, and it is dropped in the clock in which the
ingress reports the drop, which for an admission drop follows the answer and
for the last-beat reasons follows the last beat.

The descriptor enters its queue at most 84 clocks after the clock in which the
packet's last beat is taken, so a read whose address is taken 134 or more
clocks after that beat counts the packet. This holds under the buffer
condition given under `Scheduling`_, and while no earlier packet of the same
ingress port that failed at its last beat still has cells to return. Such a
packet returns its cells one per clock, but only in clocks in which no
transmitter reads the bank of the next cell, so no bound is given for the
packets behind it on its port.

``CONTROL[16]`` sets every statistics counter to zero. An event that is less
than 50 clocks older than the clearing write may be counted either before or
after the clear, so software that needs exact counts clears while the block is
idle.

Occupancy
~~~~~~~~~

==================  ===========================  ====  =====  ============================================
Address             Name                         Type  Reset  Contents
==================  ===========================  ====  =====  ============================================
``0x2000 + 4*q``    ``QUEUE_OCC[q]``             RO    0      [15:0] cells in MIN, [31:16] shared cells
``0x2080 + 4*q``    ``QUEUE_PEAK[q]``            RO    0      [15:0] highest MIN plus shared cells
``0x2100 + 4*p``    ``PAIR_OCC[p]``              RO    0      [15:0] reserve cells, [31:16] shared cells
``0x2180 + 4*p``    ``PAIR_HEADROOM[p]``         RO    0      [15:0] headroom cells
``0x2200 + 4*p``    ``PAIR_PEAK[p]``             RO    0      [15:0] highest reserve, shared and headroom
                                                                  cells together
``0x2280``          ``SHARED_POOL``              RO    0      [15:0] S as the decisions use it
``0x2284``          ``SHARED_USED``              RO    0      [15:0] shared cells in use
``0x2288``          ``CELLS_USED``               RO    0      [15:0] cells in use in all pools
``0x228C``          ``SHARED_PEAK``              RO    0      [15:0] highest ``SHARED_USED``
``0x2290``          ``CELLS_PEAK``               RO    0      [15:0] highest ``CELLS_USED``
==================  ===========================  ====  =====  ============================================

A packet in the shared pool counts in the shared cells of both its queue and
its pair, whatever the mode of its class. A packet in MIN counts in its queue
only, and one in the reserve or headroom in its pair only. So after a class
changes mode, a queue or pair can hold cells in pools of both modes until they
drain.

The occupancy registers count cells from the admission decision to the release
(see `Releases`_). A read returns the counts of the clock in which its address
is taken. The high-water marks are updated by admissions, so a peak is the
highest count right after some admission. ``CONTROL[17]`` sets them to zero,
and they then follow the admissions after the clear. After reset and after a
drain, every ``*_OCC``, ``PAIR_HEADROOM``, ``SHARED_USED`` and ``CELLS_USED``
reads zero. ``SHARED_POOL`` reads zero after reset until the counters have
been cleared and first summed, at most 100 clocks whatever the register
traffic, and then the buffer less the configured reserves. No packet is
admitted in that time, because the free lists take longer to fill.
