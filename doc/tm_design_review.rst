Barite-TM design review
=======================

The traffic manager's architecture was reviewed before its RTL was written, by
a reviewer who had only the requirements and the architecture. Every row below
is a fault found there, shown by a concrete case that fails, with its
severity, how the design answers it and the test or run that covers it.

Top-level tests run with ``make test BLOCK=tm`` and are picked by ``+TEST=``.
Unit testbenches are named ``unit_<name>``. A covering run that does not pass
yet is also listed under the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Alpha 8 on two paused lossy queues, filled with 9,216-byte packets.
       The dynamic threshold alone admitted 2,088 cells of reservations into
       a 2,048-cell buffer, and the last cells had no free index. Shrinking
       MIN, or turning a lossless class lossy, under traffic grew the shared
       pool at once and had the same effect.
     - high
     - Shared admission also checks that the shared cells in use plus the
       packet's cells are at most S. Each MIN, reserve and headroom counts in S
       as the larger of its configured value and the cells that it still
       holds, so S grows only as those cells drain.
     - ``tm_alpha8_paused``, ``tm_reserve_removed``, ``tm_config_traffic``,
       ``unit_admit`` (overcommit phase), and the admission checker's bound on
       the cells in use
   * - 2
     - The scheduler picked the next packet at the start of a 9,216-byte
       packet. Pause for that next packet's class, raised 10 beats later, was
       honoured only after 278 clocks, against 32.
     - high
     - The next packet is picked only when the current one has at most 16
       beats left, and pause is checked at the pick.
     - ``tm_pause`` (pause raised at every beat offset of long and short
       packets), ``tm_line_rate`` (the rate still holds), ``unit_sched``
   * - 3
     - xoff had no floor. With a small ingress alpha, or with lossy queues
       congesting the shared pool, xoff rose with every lossless pair empty,
       and a sender that honours PFC never sent. The rise and fall conditions
       could both hold, so xoff chattered.
     - high
     - Each lossless pair has a reserve R of at least one largest packet plus
       the xon offset X, and a smaller R is refused. xoff rises when the
       pair's room falls below one largest packet or the pair holds headroom
       cells, and falls when the room is at least one largest packet plus X
       with the headroom empty.
     - ``tm_idle_pairs`` (every legal ingress alpha, beside congested lossy
       queues), ``tm_xoff_edges``, ``tm_incast_lossless``,
       ``tm_config_refused`` (R on its boundary), ``unit_admit`` (xoff of
       every pair in every clock against the model)
   * - 4
     - Errored 9,216-byte packets back to back on two ports needed 0.5 cells
       per clock freed. A walker that follows the links frees about 0.33, so
       dead reservations would fill the small buffer in about 12,000 clocks.
     - medium
     - Each ingress port logs the pointers of its current packet and replays
       them into the free lists at one per clock, into banks that no read
       frees into in that clock, while its next packet is written. No link is
       read for it.
     - ``tm_error_jumbo`` (all four ports, beside clean traffic that loses
       nothing, and every cell free after the drain), ``unit_ingress``,
       ``unit_buf``
   * - 5
     - The write and read crossbars, 1,024-bit cell assembly buffers and TX
       FIFOs in flops, with counters and control, came to about 75K to 80K
       cells against the 60K budget of the small build.
     - medium
     - No port holds a 1,024-bit flop buffer. The skid and TX FIFOs are RAMs
       of 256-bit beats, the data banks are 256-bit lanes that a cell access
       sweeps, and the statistics counters are in RAM.
     - ``make synth BLOCK=tm BUILD=small``, cells per unit. The budget is
       still missed (see the README's known issues).
   * - 6
     - A packet's reads are chained through the links, so the transmit rate
       rests on the link round trip.
     - medium
     - The round trip from one read request to the next of the same packet is
       at most 3 clocks, against a cell every 4 clocks at full rate.
     - ``tm_line_rate`` on packets up to 9,216 bytes, ``unit_egress``
   * - 7
     - Found by ``tm_queue_drain`` after the RTL was written. A scheduler
       that keeps one pick in flight learns each packet's length only when
       its descriptor returns, so one queue of 32-byte packets left one egress
       port at one packet every 3 clocks, against one per clock.
     - medium
     - brl_tm_queue keeps a one-beat flag beside each packet-next pointer and
       reports, per queue, whether the head and its successor are one beat.
       The scheduler keeps up to three one-beat picks of a class in flight,
       and the transmitter counts them against the 16-beat pick window. A
       longer packet is still picked only with nothing in flight. This change
       of the packet flow has not had a review of its own.
     - ``tm_queue_drain`` (one packet per clock), ``tm_pause``,
       ``tm_dwrr``, ``unit_sched``, ``unit_egress``, ``unit_queue``
   * - 8
     - Found at the ports after the RTL was written. One class paused while
       ports 0 to 2 each queued 200 one-beat packets for it, then the pause
       fell with the three ports keeping one more such packet offered, one
       write per clock in all. The egress port kept out_tvalid low for 308
       clocks with hundreds of packets queued, and pause raised again 40
       clocks after it fell let a packet of that class start 427 clocks
       later, against 32. brl_tm_buf compared its write requests with the
       open banks in three bits, where eight open banks read as none, so
       every write kept reads off every bank and left all eight open again.
     - high
     - The write requests are compared with the open banks at the width of
       the open-bank count, so reads are held off only when a write finds no
       open bank.
     - ``tm_buf_write_starve``, ``unit_buf`` (one-beat cells with a write
       in every clock, where no read may be held off an idle bank)
   * - 9
     - Found at the registers after the RTL was written. With every egress
       class paused and 109 cells held, a CONTROL write of 0x00020F0F set
       QUEUE_PEAK and PAIR_PEAK to zero, but SHARED_PEAK and CELLS_PEAK read
       109 with no admission after it. In a second run they still read the
       132 cells held at the clear after a drain and one two-cell admission.
       The two global marks followed the cells in use in every clock, not
       only after admissions.
     - low
     - SHARED_PEAK and CELLS_PEAK are updated only in the clock after an
       admission, when the counts hold its result. As for the queue and pair
       marks, an admission decided in the clock of the clear counts toward
       the new marks and earlier ones do not.
     - ``tm_peak_clear``, ``unit_admit`` (a clear with cells held, and a
       clear from one clock before to three clocks after a decision)
   * - 10
     - Found after the RTL was written. The port budgets gave the block row
       only to the engine's port names and to ``brl_top``, so every port of
       ``brl_tm_top`` took the unit row (1,100 ps in, 1,650 ps and -20 ps
       out). Its outputs had 650 ps less for setup and a hold check 20 ps
       tighter than the block's rule, and its ``rst_n``, which reaches only
       ``brl_rst_sync``, was timed. ``make synth BLOCK=tm BUILD=small``
       reported -8 ps of removal at the ``rst_n`` port.
     - medium
     - ``brl_tm_top`` gets the block row and the ``rst_n`` false path, as
       ``brl_top`` does. A unit synthesized alone keeps the block row on the
       block's own ports, and ``xoff`` stays on the unit row in
       ``brl_tm_admit`` because it also feeds ``brl_tm_csr``. ``make synth``
       now fails when a block top has a port off the block row or a timed
       ``rst_n``.
     - ``make synth BLOCK=tm BUILD=small`` (all 1,370 inputs and 1,258
       outputs on the block row, ``rst_n`` a false path, +309 ps on clocked
       paths and +61 ps of removal) and ``make synth BLOCK=tm BUILD=small UNIT=brl_tm_egress``
       (``out_tready`` and the 295 output bits of ``out_t*`` on the block
       row, where all 636 ports were on the unit row). Its path from
       ``que_port_desc`` to ``egr_sch_pick_ok`` is row 11.
   * - 11
     - Found by the port budget check of ``make synth``. ``brl_tm_egress``
       took the unit row on ``que_port_desc`` and ``sch_egr_flight_beats``
       (1,100 ps in) and on ``egr_sch_pick_ok`` (1,650 ps out), which its pick
       window sums join with no flop between. The budgets left the sums
       2,450 - 1,100 - 1,650 = -300 ps, and ``make synth BLOCK=tm BUILD=small
       UNIT=brl_tm_egress`` missed setup by 893 ps on that path.
     - high
     - The descriptor comes from a register of brl_tm_queue and the flight
       count from one of brl_tm_sched, and the scheduler's pick takes
       ``egr_sch_pick_ok`` into its registers. The path gets a row on each
       side and is split five ways: 350 ps in the source, 300 ps of wire,
       725 ps in the egress, 300 ps of wire and 775 ps in the scheduler.
     - ``make synth BLOCK=tm BUILD=small UNIT=brl_tm_egress`` (+132 ps from
       ``que_port_desc`` to ``egr_sch_pick_ok``, the unit's worst setup
       slack, and 725 ps left by the budgets) and ``make synth BLOCK=tm
       BUILD=small UNIT=brl_tm_sched`` (+124 ps from ``egr_sch_pick_ok``,
       timed on its netlist). No unit of the traffic manager has been laid
       out.
   * - 12
     - Found by the port budget check of ``make synth``. The round-robin
       picks of brl_tm_queue (enqueue and dequeue) and of brl_tm_admit
       (admission requests and releases) answer a valid with a ready in the
       same clock, and the unit row left each of them -300 ps. ``make synth
       BLOCK=tm BUILD=small`` missed setup by 933 ps in ``UNIT=brl_tm_queue``
       (``sch_que_deq_valid`` to ``que_sch_deq_ready``) and by 910 ps in
       ``UNIT=brl_tm_admit`` (``ing_adm_rel_valid`` to
       ``adm_ing_rel_ready``).
     - high
     - Every valid leaves a flop, and the ingress, the egress or the
       scheduler takes the ready into its flops. The enqueue, request and
       release handshakes take the split of row 11. The scheduler's pick is
       deeper behind ``que_sch_deq_ready``, so the dequeue gets 225 ps in the
       scheduler, 300 ps of wire, 725 ps in the queue, 300 ps of wire and
       900 ps in the scheduler.
     - ``make synth BLOCK=tm BUILD=small`` with ``UNIT=brl_tm_queue`` (+92 ps
       on the dequeue, the unit's worst setup slack), ``UNIT=brl_tm_admit``
       (+115 ps on the releases), ``UNIT=brl_tm_sched``,
       ``UNIT=brl_tm_ingress`` and ``UNIT=brl_tm_egress``, all passing the
       budget check. brl_tm_buf answers the ingress writes and frees and the
       egress reads the same way, and ``make synth BLOCK=tm BUILD=small
       UNIT=brl_tm_buf`` still fails the check on them (Barite-TM notes,
       "Area and timing", and the README's known issues).
   * - 13
     - Found at the ports. brl_tm_csr checked a class write by reading S and
       the class's twelve held counts through the occupancy port, and
       brl_tm_admit keeps S at 0 until its first sweep pass ends, so in the
       small build a ``CLASS_MIN`` write of 16 taken at the fourth clock after
       reset was refused (SLVERR, ``ERROR[1]``). Every occupancy read also
       held the sweep for a clock, so class writes refused back to back held
       it 13 clocks in 18. The first S after reset then came as late as 132
       clocks, and S read 115 clocks after the last release of a shrunk MIN's
       cells was 1,716 to 1,791 instead of 1,792.
     - high
     - brl_tm_admit sums S with the write's new class configuration over one
       pass of its own sweep that starts after the write is taken, and the
       CSR applies an accepted write at the end of that pass. The check makes
       no occupancy read, so only software reads hold the sweep, at most one
       clock in four, and a pass takes at most 44 clocks. A class write is
       answered at most 112 clocks after its address and data, also right
       after reset (Barite-TM notes, "Admission and registers").
     - ``tm_reset_class_write`` and ``tm_pool_recompute``, which failed
       before the change at seeds 1 to 5, 11 and 17 of the small build and
       seed 11 of the large one, and pass after it. ``unit_admit`` and
       ``unit_csr`` check the pass alignment, the pass length under reads and
       the response bound.
