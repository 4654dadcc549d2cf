Barite-TM microarchitecture
===========================

A packet crosses the traffic manager in five steps. The ingress port writes
its beats into a skid FIFO, asks brl_tm_admit for its cells on the first beat,
and writes each cell into the shared buffer as soon as its beats are in. At
the last beat it either hands the packet's descriptor to brl_tm_queue or, if
the packet failed a check, gives its cells back. The scheduler of the egress
port picks the packet once the packet ahead has at most 16 beats left, the
queue returns its descriptor, and the transmitter reads the cells along their
links into a TX FIFO and sends them. The last cell read releases the
reservation. The interface specification gives every rule that is visible at
the ports, and these notes cover how the units meet them.

Everything is on one clock, and all state that controls traffic is reset.
Tables that are only read through the registers, and the counter RAMs of
brl_tm_admit, are cleared by a sweep after reset or carry a valid bit per word,
so nothing depends on the contents of a RAM at power-up.

Buffer
------

brl_tm_buf has eight banks. Each bank is four one-port RAMs of 256 bits
(lanes), one for each beat of a cell, so a cell access in clock t touches lane
k in clock t + 3 + k. Reads and writes follow the same lane schedule, so the
lanes of a bank never collide, and the bank-level choice in clock t is the
only arbitration. Each bank also has a link RAM (1R1W) and a free list of its
indexes in a 1R1W RAM with a three-entry prefetch, so that a bank can be popped
in every clock. After reset the free lists are filled at one index per bank
per clock, which takes 258 clocks in the small build and 2,050 in the large.

==============================  ======================================
Event                           Clock
==============================  ======================================
write or read granted           t
write data beat k taken         t + 2 + k
lane k written or read          t + 3 + k
read link on the egress port    t + 2
read data beat k                t + 5 + k
read index back on free list    t + 1
==============================  ======================================

A write goes to the bank after the one that its port wrote last, when that
bank is open, and otherwise to the open bank with the most free cells. A bank
is open when it has a free index, was not granted a read in the clock before,
and its write lanes are free. Striping each port's cells over the banks in
order has a useful effect on reads: two transmitters that read packets in
lockstep meet on a bank at most once, because they then walk the banks at the
same pace. In the unit test, reads of 8 to 72-cell packets lose about 0.5% of
their clocks to bank conflicts, and writes never wait at full rate.

Link writes never hold up a cell. Each port keeps its one pending link write in
a register, and each link RAM takes one per clock. A port makes at most one
link write in four clocks, so a link waits at most three clocks, and a cell's
link is written four clocks after its grant at the latest. A packet is
dequeued and read well after that, which the buffer's checker asserts.

A replayed pointer goes onto its bank's free list only in a clock in which no
read frees into that bank, so each free list pops and pushes at most once per
clock.

Ingress
-------

The skid FIFO holds 64 beats in four fakeregfile macros, and every beat is
written in the clock it is taken. The ingress keeps up to four packets in
flight (packet records), and in_tready falls when a first beat would need a
fifth, which is what a port of short packets sees. The admission answer comes
two clocks after the request is accepted, and the ingress asks for the next
packet in the clock after an answer.

A cell is requested two clocks after its fourth beat, or after the packet's
last beat, and its beats are read from the skid FIFO so that beat k reaches
the buffer exactly two clocks after the grant plus k. Every written pointer is
logged, and the log holds two largest packets (144 entries). A packet that
fails at its last beat queues a replay job, which pushes its logged pointers
back at one per clock, while the next packet is written, and then releases
the reservation. Up to two jobs wait. More failed packets behind a long replay
hold up the writes, so in_tready falls, and nothing is lost.

A drop is reported to brl_tm_csr when its packet retires, in packet order, so
one port can report up to four drops in consecutive clocks. brl_tm_csr keeps a
four-entry queue per port for them.

Queue
-----

brl_tm_queue stores each descriptor at the address of the packet's first
cell, beside a packet-next pointer and a one-beat flag. Per queue it keeps the
head, the head's successor, the tail and the packet count in flops. The
successor is read ahead, so one queue can be dequeued in consecutive clocks.
An enqueue and a dequeue of the same queue are both taken in one clock, on a
queue of one packet too, and the unit test covers queues of one, two and more
packets in that case. A
dequeue accepted in clock t returns its descriptor in clock t + 2 on a bus
that the scheduler and the transmitter of the port share.

Scheduler and transmitter
-------------------------

brl_tm_sched keeps an 18-bit signed deficit per class. A DWRR round starts
when no eligible DWRR class has a positive deficit, and every eligible class
then gains its quantum in that clock. Classes are served in rotation while
their deficit is positive, and each packet's length is taken off when its
descriptor returns, so a deficit may go below zero and is carried. Under
saturation the shares are those of per-visit quanta. Strict classes are picked
first, higher class first. A quantum of 0 leaves its class unserved.

A longer packet is picked only when nothing is in flight, because its length
is unknown until its descriptor returns. Packets of one beat are known from the
queue's flags, so up to three of one class are picked in consecutive clocks,
and each counts four beats against the pick window. That keeps one queue of
one-beat packets at one packet per clock. Packets of 33 to 64 bytes still go
one pick at a time, at one packet every three clocks per port.

brl_tm_egress raises egr_sch_pick_ok while the beats of everything picked and
not yet sent are at most 16 and its four-entry descriptor FIFO has room. It
reads a packet's cells one per four clocks at most (the beats of one read must
not overlap those of the next on the read bus), registers each link at t + 2,
and reserves TX FIFO room when it raises a read. The TX FIFO holds 32 beats of
267 bits, and the RAM's own read register drives the output stream. From a
descriptor to the first out_tvalid takes 8 clocks when no bank conflict
intervenes, and the idle latency of the whole block is 21 to 22 clocks.

Admission and registers
-----------------------

brl_tm_admit decides one request per clock. A request accepted in clock a is
decided in a + 1 against counters that include every earlier decision and
every release handed over by a - 1, and the answer is out in a + 2. The
occupancy counts are kept in RAMs as admitted and released totals, with the
writes of the clock before forwarded to the next decision. The shared pool
size S is a sum over every queue and pair, so it is recomputed by a background
sweep at least every 50 clocks and is never above its true value. An admission
also checks that the cells in use in every pool plus the packet's cells fit
the buffer, which only decides while a grown reserve waits for shared cells to
drain. xoff is evaluated for every pair in every clock from registered room
flags and changes three clocks after the decision that moves it.

brl_tm_csr holds the configuration in flops, checks every write against the
refusal rules with the cells that each reserve holds, and answers a class or
xon write only once it applies in brl_tm_admit. Its statistics counters live in
RAMs with a stale bit per word, and a sweep folds the xoff edges and the drop
reasons into them.

Area and timing
---------------

The small build's budget is 60K cells, and the logic is far above it (README,
"Barite-TM"). Most of the excess is the buffer's read side: each of the four
transmitters selects its 256-bit beat from any of the 32 lanes, about 32K
two-input multiplexers before any control. Letting a bank serve only one read
at a time would cut this to about 13K, but it cost 3% to 6% of the read clocks
on long packets in the unit test, which the 99% line-rate target does not
allow. A narrower design has not been found yet.

``make synth BLOCK=tm`` takes the engine's constraint file and port budgets
(Barite-LPM microarchitecture, "Ports and constraints"). Every port of
``brl_tm_top`` is on the block row, with 1,000 ps of input and output delay,
and its ``rst_n`` is a false path because it reaches only ``brl_rst_sync``. A
unit synthesized alone with ``UNIT=`` keeps the block row on the block's own
ports (``in_t*``, ``out_t*``, ``s_axil_*``, ``pause`` and ``irq``) and takes the
unit row on the others. ``xoff`` stays on the unit row in ``brl_tm_admit``
because it also feeds ``brl_tm_csr``.

Note that the unit row assumes a flop on one side of every port, and some
paths cross a unit from one neighbour to another in one clock. In ``make synth
BLOCK=tm BUILD=small UNIT=brl_tm_egress`` the path from ``que_port_desc`` to
``egr_sch_pick_ok`` is left -300 ps by the two unit rows and misses setup by
893 ps, so that run fails its port budget check. Such paths need a split of
their own, as the engine's ACL read-back has, before a unit of the traffic
manager can be laid out alone.
