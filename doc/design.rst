Barite-LPM microarchitecture
============================

This note describes how the units of Barite-LPM fit together inside ``brl_top``:
the lookup pipeline stage by stage, how update engines share the one-port banks
with lookups, how the route engine walks the trie, and the handshakes between
the units. What is visible at the block's ports is specified in the interface
specification (``interface.rst``). Types and widths are in ``brl_pkg``.

Lookup pipeline
---------------

A lookup or a walk enters the intake register of ``brl_key`` in cycle 0. Every
later cycle number below counts from there. A bank access "in cycle n" means
that the address and write enable are presented to the RAM during cycle n, the
RAM samples them at the end of cycle n, and read data is on the RAM output
during cycle n+1.

========================  =======================================================
Cycle                     Route path
========================  =======================================================
0                         root table accessed with address {VRF, family}
1                         root word registered, host hash of {VRF, dst} registered
1                         host ways accessed (IPv6 lookups and /128 walks only)
2                         root decode, the /0 becomes the first best match,
                          host buckets compared straight off the way outputs
                          (a host hit is the final best match), level-0 bank
                          accessed with the root's node pointer
3 + 2L                    level L word registered (L = 0..15)
4 + 2L                    level L search: longest of the four candidate lengths,
                          result slot and child address, level L+1 accessed
34                        result bank accessed with the best slot
35                        result lane selected, merged with the ACL result,
                          result register loaded
36                        result presented to ``brl_key``
========================  =======================================================

``brl_pkg`` names these cycles (``STG_ROOT_ACC``, ``stg_level_acc(L)``,
``STG_RES_ACC``, ``STG_MERGE``, ``PIPE_DEPTH``). A level that a lookup does not
need (no valid node on its path at that level) leaves its bank idle in that
cycle. The lookup latency seen at the ports is ``LOOKUP_LATENCY`` (37) clocks:
a request accepted in the clock before cycle 0 has its result valid in cycle 36,
when the result FIFO is empty and the result port is ready.

The ACL path hashes the masked key of every tuple in cycle 0 and registers the
bank addresses. It reads both banks of every tuple in cycle 1 and registers the
stash of every tuple at the end of cycle 1, so the stash is sampled at the same
point as the banks. The compares, the version filter and the priority reduction
follow in pipeline stages, and every lookup is past all of them by cycle
``STG_ACL_ACC + ACL_DRAIN_CLOCKS``. A delay line brings the ACL result to cycle
35, where ``brl_lpm_pipe`` merges it (``probe_pipe_result``). An ACL miss
carries the default action from the control register.

``brl_key`` samples the active ACL version when it accepts a lookup and checks
the VRF range there. An out-of-range VRF gives a route miss, an ACL miss with
the default action, and the error flag; such a lookup uses no bank.

Bank sharing
------------

Every bank is a one-port RAM behind ``brl_ram_1rw``. The RAMs live in the unit
that reads them for lookups: the root table, the node banks, the result bank
and the host ways in ``brl_lpm_pipe``, and the ACL banks in ``brl_acl_probe``.

In every cycle the pipe reports which banks a lookup or a walk uses in that
same cycle (``pipe_arb_*_use``, ``probe_arb_acl_use``). These signals come from
registers through a few gates. ``brl_slot_arb`` grants at most one update-side
request per bank, only in a cycle the bank is not used by the pipeline, and
passes the granted access to the bank (``arb_pipe_*``, ``arb_probe_acl``).

An update client holds a request (``*_valid`` and the access struct) stable
until the cycle it is granted. The grant is combinational and takes effect in
that same cycle, so a granted write is performed in the cycle of its grant, and
the grant is the performed strobe. The client must not make ``valid`` depend on
the grant. A granted read returns its data on the bank's read data output
(``pipe_upd_*_rdata``, ``probe_aclupd_rdata``) in the next cycle only, and the
client registers it then. The read data outputs are shared by the clients of a
bank, which know by timing which cycle is theirs.

The node banks and the result bank have two clients, ``brl_lpm_upd`` and
``brl_alloc``, and the arbiter alternates between them when both wait. The root
table and the host ways have one client, ``brl_lpm_upd``, and the ACL banks
have one, ``brl_acl_upd``. A client can hold requests to several banks at once,
and they are granted independently, so different banks proceed in parallel.

The result bank has four lanes of one 20-bit next hop, each a separate RAM with
its own write enable (``res_acc_t.lane_we``). A request with no lane enable set
is a read of the whole word. Slot ``s`` is lane ``s[1:0]`` of word ``s >> 2``.

Forced bubble
-------------

``brl_key`` tells the arbiter in every cycle whether it accepted a lookup
(``key_arb_intake_busy``). When update work is waiting (any update-side request
not granted in this cycle, or a walk pending) and the previous 31 cycles all
accepted a lookup, the arbiter sets ``arb_key_bubble`` for one cycle. It is a
register, and ``brl_key`` holds request ready low while it is set, so the next
intake slot is idle and passes every bank in turn. Lookups therefore keep at
least 31 of every 32 intake slots.

Walks
-----

``brl_lpm_upd`` reads the trie by a walk, a pseudo-lookup that enters the
intake register in a cycle in which no lookup is accepted
(``lpmupd_key_walk_valid``, ``key_lpmupd_walk_ready``). A walk carries a VRF,
a family, a normalized address and a length. It reads the root entry, and then
level L for every L with 4L < length while the path exists (the parent's
external bit for the nibble is set). A walk of length 128 reads the root entry
and both host buckets of its address instead of the trie. A walk produces no
result and takes no credit, and the ACL banks do not see it.

The pipe reports what a walk reads: the root entry in cycle 2
(``pipe_lpmupd_walk_root``), every node word with its level and address in
cycle 4 + 2L (``pipe_lpmupd_walk_node``), both host buckets with their
addresses in cycle 2 (``pipe_lpmupd_walk_host``), and ``pipe_lpmupd_walk_done``
in cycle 36. ``brl_lpm_upd`` keeps at most one walk in flight.

Route engine and allocator
--------------------------

``brl_cmd`` hands route commands to ``brl_lpm_upd`` with a valid/ready
handshake (``route_cmd_t``, addresses already normalized and host bits beyond
the length cleared). The engine runs one command at a time and answers with
``lpmupd_cmd_done_valid`` and a status, held until ``cmd_lpmupd_done_ready``.

The allocator serves one request at a time (``alloc_req_t``: bank 0 to 15 for
the node banks, 16 for the result bank, a size in words or slots, and whether a
delete asks). The answer comes some cycles later as ``alloc_lpmupd_rsp_valid``
with ``ok`` and the pointer (a word address in a node bank, a slot number in
the result bank), or ``ok`` low for out-of-memory. Frees (``alloc_free_t``)
carry the bank, pointer and size, whether the array was linked (it then enters
quarantine for ``QUARANTINE_CLOCKS`` from the clock the free is accepted) and
whether it may refill the delete reserve. ``brl_lpm_upd`` sends the frees of a
command's old arrays only after the clock in which its commit was performed,
and sends its completion after them.

Inside the allocator every bank keeps a free list per size with its head in
flops, linked through the first word of each free block (the ``child_ptr``
field of a node word, or the 20-bit lane of the block's first result slot; a
link that points at its own block ends the list). The delete reserve comes
from the reset state: reserve block ``s`` sits at word 1+2+...+(s-1), and the
bump pointer starts behind the reserve (word 120 in a node bank, slot 435 in
the result bank). An add takes its own size's list, then bump space, then the
smallest larger free block, whose remainder goes onto its own list. A delete
does the same, except that it takes its reserve block when its own size's list
is empty. Taking the reserve first would make the refill split the delete's
freed array, and a route that flaps would break every larger block into small
ones. A block freed with ``refill`` set fills the largest missing reserve size
that fits when it leaves quarantine, and the rest goes onto a list. A request
that finds nothing while its bank has blocks in quarantine waits for them.
``alloc_busy`` is high while a request or a release is in progress or a block
is in quarantine, and ``STATUS`` reports it as route engine work.

ACL engine and probe
--------------------

``brl_acl_upd`` owns the tuple masks and the stashes, which are flops, and
drives them to the probe. It reads and writes the bucket banks through the
arbiter like the route engine. It owns the active version bit, which it flips
in a clock of its choosing between two lookups, and ``brl_key`` samples it.

Reset and initialization
------------------------

All units use the synchronized reset. After it ends, ``brl_lpm_upd`` clears
the root table and the host ways and ``brl_acl_upd`` clears the ACL banks
through their bank ports. Each raises its ``*_init_done`` when finished, and
request and command ready stay low until both have.

RAM wrapper
-----------

``brl_ram_1rw`` has parameters ``DEPTH`` and ``WIDTH`` and ports ``clk``,
``en``, ``we``, ``addr``, ``wdata`` and ``rdata``. Read data appears in the
clock after an enabled read. Clients take it in that clock only, because the
macros drive their outputs on every enabled clock, writes included. Arrays of
at most 4,096 bits are flops; larger ones tile the platform's SRAM macros when
``BRL_SYNTH_MACROS`` is defined and use a behavioral array otherwise.

Formal proofs
-------------

``make formal`` runs the SymbiYosys harnesses in ``dv/formal`` in parallel and
fails when any proof fails, stays undecided or cannot start. A harness drives
the unit's inputs freely, under only the assumptions given below, and states
its property as immediate assertions, because Yosys takes no implications or
sequences in a proof. The same property is written as concurrent SVA in a
bound checker, so every simulation checks it as well.

The ordering proofs follow one marked item. The solver may set bit 0 of the
tag of any one lookup or command, and the harness counts the items that must
leave before it. The proof shows that the marked item leaves exactly once, and
exactly when that count reaches zero, which rules out a lost, duplicated or
reordered item at every position. The k-induction proofs carry helper
assertions that tie the harness counts to the unit's queues (for example, the
mark is in exactly one of the intake register, the pipe stand-in, a head flop,
the pair being read, a RAM pair or the lone entry of ``brl_key_fifo``). These
helpers name internal signals and must follow a change to those queues.

The proofs of the ACL moves and of the free lists use the formal size of
``brl_pkg`` (``BRL_BUILD_FORMAL``: four tuples of two buckets per way, 64-word
node banks, a 64-word result bank). The other proofs use the small build.

=====================  ====================================================  ==================  ==============================
Proof                  Property                                              Engine              Depth
=====================  ====================================================  ==================  ==============================
``brl_key``            No result is lost, duplicated or reordered, and a     smtbmc (bitwuzla),  unbounded
                       lookup is accepted only while the result FIFO has     k-induction
                       room for it and every lookup in flight
``brl_slot_arb``       No update is granted a slot that the pipe uses, at    smtbmc (bitwuzla),  unbounded
                       most one client per bank, no 32 lookups in a row      k-induction
                       while update work waits, and a request at a bank
                       read in cycle s is granted within 33 + s clocks
``brl_cmd``            Every framed packet completes exactly once, in        abc pdr             unbounded
                       order
``brl_acl_move``       A rule live in the version a lookup samples matches   smtbmc (bitwuzla)   bounded, see below
                       that lookup, from its add to its delete, moves
                       included
``brl_free_list``      No granule handed out again is read by a lookup or    abc pdr             not closed, see below
                       walk that was in flight when it was handed out
=====================  ====================================================  ==================  ==============================

The ``brl_key`` harness replaces ``brl_lpm_pipe`` by a stand-in that returns
lookups in order after any number of clocks, which includes the fixed depth of
the real pipe. The ``brl_cmd`` harness answers each engine's commands in the
order it took them, after any number of clocks and with any status. The
``brl_slot_arb`` harness takes the bank use of the pipe from the stage plan of
``brl_pkg``, where a lookup may leave any bank idle. It assumes that the
allocator's bank client stays idle, because the allocator keeps its lists in
its own RAM, and that a walk never reads a bank at which the route engine
itself waits. The bound 33 + s is a bubble period, plus s clocks for the bubble
to reach the bank, plus one for the bubble register.
