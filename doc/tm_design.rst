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
every release handed over by a - 1, and the answer is out in a + 2. The class
fields that the decision uses (the mode, the alpha of the shared pool that
the class uses, clamped, and the rooms left in MIN, R and HR) are registered
with the request in a, so that no configuration bit and no class mux is on
the path from the decision to the counters. S is read in a + 1. The
occupancy counts are kept in RAMs as admitted and released totals, with the
writes of the clock before forwarded to the next decision. An admission also
checks that the cells in use in every pool plus the packet's cells fit the
buffer, which only decides while a grown reserve waits for shared cells to
drain. xoff is evaluated for every pair in every clock from registered room
flags and changes three clocks after the decision that moves it.

The shared pool size S is a sum over every queue and pair, so a background
sweep recomputes it. The sweep reads one queue and the pair of the same index
per clock from its own copies of the counter RAMs, and a pass of the 32
indexes adds up the terms max(configured, held) of S. Every term only falls
while the configuration holds, so S is then never above its true value. After
a class write it can be above it for one pass: a decision in the clocks
around the apply still uses the old class fields and can fill a queue or pair
beyond its new reserve after the pass has read that index. A software
read of an occupancy register takes the sweep's RAMs for one clock, and the
sweep waits. brl_tm_csr issues at most one such read in four clocks, so a pass
takes at most 43 clocks (32 indexes and 11 reads), and a class write check
below adds one. After reset the counter RAMs are cleared in 32 clocks, and the
first S is registered 78 clocks after the unit leaves reset at the latest, 80
clocks after the block's ``rst_n`` rises.

brl_tm_csr holds the configuration in flops and checks every write against
the refusal rules. The rule on S is checked by brl_tm_admit over one pass of
its sweep, through the ports below. Each of them is driven from a flop, so
they take the unit row of the port budgets and need no row of their own.

==========================  =========  ===============================================
Port                        Direction  Meaning
==========================  =========  ===============================================
``csr_adm_check``           to admit   high while the write waits for its check
``csr_adm_check_class``     to admit   the class that the write changes
``csr_adm_check_cfg``       to admit   the class configuration as the write makes it
``adm_csr_check_done``      to CSR     one-clock pulse, the check's answer
``adm_csr_check_fits``      to CSR     with done, S with the new value is at least 0
==========================  =========  ===============================================

brl_tm_admit waits for the next pass that reaches the sweep stage at entry 0
and adds up the same terms as the regular sum, with the class's configuration
replaced by the candidate. Entries 0 to 30 are added in the sum stage, each
from its regular term or, for the checked class, from a candidate term
registered beside it. Entry 31 is decided in its own sweep stage, so that done
comes in the clock after it. Its configured terms are those of class 7 (or of
the candidate, for a write to class 7), registered a clock ahead. This keeps
the configuration ports off the check's adders. The check answers fits when
the terms add up to at most the cells of the buffer, so S may be 0 exactly. It
therefore uses counts read after the write was taken, never a pool size summed
before it, and on an idle block it is exact. A write taken right after reset
waits for the RAM clear and then takes the first pass.

The write applies in brl_tm_csr in the clock of done. For the regular sum to
see only the old configuration or only the new one, the check holds the
sweep for one clock after it issues entry 31. Entry 0 of the next pass then
reaches the sweep stage in the clock after done, with the new configuration,
and so do the pair refreshes of xoff. The exception is a pair that a decision
or a release refreshed with the old configuration just before, because the
sweep skips a pair written in the two clocks before it. That pair takes the
new configuration at its next refresh, at the latest in the pass after. No
software read is taken while a check runs, so the checked pass takes 33 clocks
with that hold.

After an apply brl_tm_csr waits ``SETTLE_CLOCKS`` = 44 clocks before it
answers. Let D be the clock of done. Entry 0 of the next pass is issued in
D - 1, reads can hold every fourth clock from D + 2, and entry 31 is issued
by D + 40. The pass's S is registered in D + 44, the class thresholds in
D + 45 and xoff in D + 46, which is the clock after the response. A decision
takes the new class fields for every request accepted from D + 1, and the new
S in every decision from D + 44, so the decisions never set this wait. A pair
skipped as above has its state by D + 44 and its xoff by D + 45. An
``XON_OFFSET`` write applies in its merge clock and needs every pair state
refreshed once, which leaves one clock to spare in the same case. The unit
testbench of brl_tm_csr measures 0 and 2 clocks of margin under back-to-back
reads, without a decision beside the apply, and a probe with one measured the
skipped pair.

A class write is answered at most 113 clocks after the later of its address
and data transfers, counted as the interface specification counts the other
writes. The terms are 3 clocks to raise the check and one more when a read is
being issued at the time, 32 clocks when entry 0 has just passed, 31 more to
entry 31, one to done and 45 from done to the response. A refused write is
answered 69 clocks after it at most, with ``ERROR[1]``.

The statistics counters of brl_tm_csr live in RAMs with a stale bit per word,
and a sweep folds the xoff edges and the drop reasons into them.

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

Note that the unit row assumes a flop on one side of every port, and several
paths cross a unit with no flop in it. ``egr_sch_pick_ok`` is combinational in
brl_tm_egress from the returning descriptor (``que_port_desc``, registered in
brl_tm_queue) and from the scheduler's flight count
(``sch_egr_flight_beats``, registered in brl_tm_sched), and the scheduler's
pick takes it into its pointer, deficit and flight registers in the same
clock. brl_tm_queue's round-robin picks answer ``ing_que_enq_valid`` with
``que_ing_enq_ready`` and ``sch_que_deq_valid`` with ``que_sch_deq_ready`` in
the same clock, and brl_tm_admit's picks answer the admission requests and
the releases of the ingress and the egress in the same way. Every valid
leaves a flop (the egress's release valid is its FIFO's empty flag), and the
ingress, the egress and the scheduler take the readies into their
registers. The unit row on both sides would leave the middle unit
2,450 - 1,100 - 1,650 = -300 ps, so each path gets its own split:

==================  ==========  ========  ===========  ========  =============
Path                Source,     Wire      Middle       Wire      Capture,
                    after the             unit                   before the
                    clock                                        clock
==================  ==========  ========  ===========  ========  =============
Pick window         350 ps      300 ps    725 ps       300 ps    775 ps
Enqueue handshake   350 ps      300 ps    725 ps       300 ps    775 ps
Admission           350 ps      300 ps    725 ps       300 ps    775 ps
Dequeue handshake   225 ps      300 ps    725 ps       300 ps    900 ps
==================  ==========  ========  ===========  ========  =============

The dequeue gets more time in the scheduler because its ready also selects
the one-beat flag of the packet behind the claimed head before the pick. The
rows follow from the splits. Each side's delay is the other side's share plus
the wires:

================  ===================  ===================  =====================================
Boundary          Input delay,         Output delay,        Ports
                  maximum              maximum
================  ===================  ===================  =====================================
Through, middle   650 ps               1,075 ps             ``que_port_desc*``,
                                                            ``sch_egr_flight_beats`` and
                                                            ``egr_sch_pick_ok`` of the egress,
                                                            ``ing_que_enq_valid`` and
                                                            ``que_ing_enq_ready`` of the queue,
                                                            ``*_adm_req_valid``,
                                                            ``*_adm_rel_valid`` and
                                                            ``adm_*_ready`` of the admission
                                                            unit, ``que_port_desc*`` of the
                                                            scheduler
Through, ends     1,675 ps             2,100 ps             ``que_port_desc*`` of the queue,
                                                            ``egr_sch_pick_ok`` and
                                                            ``sch_egr_flight_beats`` of the
                                                            scheduler, and the ingress and
                                                            egress ends of the handshakes
Dequeue, middle   525 ps               1,200 ps             ``sch_que_deq_valid`` and
                                                            ``que_sch_deq_ready`` of the queue
Dequeue, ends     1,550 ps             2,225 ps             the same ports of the scheduler
================  ===================  ===================  =====================================

The shares follow the logic of each unit alone. The table gives the setup
slack of each share on the buffered netlist of ``make synth BLOCK=tm
BUILD=small UNIT=<unit>``, taken with the timer from or to the port. Only
the worst slack of a unit is printed by the make target itself.

==================  ==================================  ===========
Unit                Share                               Setup slack
==================  ==================================  ===========
``brl_tm_queue``    ``sch_que_deq_valid`` to            +92 ps
                    ``que_sch_deq_ready``
``brl_tm_queue``    ``ing_que_enq_valid`` to            +197 ps
                    ``que_ing_enq_ready``
``brl_tm_egress``   ``que_port_desc`` to                +132 ps
                    ``egr_sch_pick_ok``
``brl_tm_sched``    ``egr_sch_pick_ok`` to ``boost_q``  +124 ps
``brl_tm_sched``    ``que_sch_deq_ready`` to            +99 ps
                    ``boost_q``
``brl_tm_sched``    register to ``sch_que_deq_valid``   +95 ps
``brl_tm_sched``    register to                         +192 ps
                    ``sch_egr_flight_beats``
``brl_tm_ingress``  ``que_ing_enq_ready`` to            +382 ps
                    ``head_ptr_q``
``brl_tm_ingress``  register to ``ing_que_enq_valid``   +249 ps
``brl_tm_admit``    ``ing_adm_rel_valid`` to            +115 ps
                    ``adm_ing_rel_ready``
``brl_tm_admit``    ``ing_adm_req_valid`` to            +502 ps
                    ``adm_ing_req_ready``
``brl_tm_ingress``  register to ``ing_adm_req_valid``   +232 ps
``brl_tm_ingress``  register to ``ing_adm_rel_valid``   +236 ps
``brl_tm_ingress``  ``adm_ing_rel_ready`` to its flops  +559 ps
``brl_tm_egress``   register to ``egr_adm_rel_valid``   +172 ps
``brl_tm_egress``   ``adm_egr_rel_ready`` to its flops  +603 ps
==================  ==================================  ===========

brl_tm_buf answers the ingress's writes and frees and the egress's reads in
the same way: its grants and the new cell pointer are combinational from the
valids and from the banks in the access words. These ports keep the unit
row, which leaves each such path -300 ps, so ``make synth BLOCK=tm
BUILD=small UNIT=brl_tm_buf`` fails its budget check. Timed on that netlist,
the buffer's logic takes 1,257 ps from ``ing_buf_wr_valid`` to
``buf_ing_wr_ptr``, 945 ps to ``buf_ing_wr_grant``, 820 ps from
``egr_buf_rd`` to ``buf_ing_free_ready`` and 402 ps to ``buf_egr_rd_grant``.
The ingress and egress take 252 ps to 274 ps before their ports and 124 ps
(the pointer) to 501 ps (the read grant) after them. Each path fits in the
period, but a split of the buffer's rows leaves every share 35 ps to 85 ps at
synthesis, which a unit of about 105,000 um2 will not keep once placed. We
therefore expect the fix to be a register on the buffer's grants and pointer
rather than a budget, and neither has been made.

Two units still miss setup in the same runs, on paths whose ports keep the
unit row: brl_tm_sched by 103 ps from ``cfg`` through the DWRR selection to
``boost_q``, and brl_tm_admit by 120 ps from a class reserve in ``cfg``
through the xoff pair state to ``u_xoff.pair_state_q``, with 17,601 cells.
This is logic deeper than the unit row allows rather than a fault of the
budgets. The class fields of a decision are registered with its request, so
no ``cfg`` bit is on the path from a decision to the counters. brl_tm_csr
meets setup with 192 ps to spare.
