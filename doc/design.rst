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
                          level-0 bank accessed with the root's node pointer
3 + 2L                    level L word registered (L = 0..15)
4 + 2L                    level L search: longest of the four candidate lengths,
                          result slot and child address, level L+1 accessed
34                        result bank accessed with the best slot
35                        result lane selected, host hit overrides the trie,
                          merged with the ACL result, result register loaded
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

The root table, the node banks, the result bank and the host ways have one
client, ``brl_lpm_upd``, and the ACL banks have one, ``brl_acl_upd``. The
allocator keeps its bookkeeping in its own RAMs and takes no bank slot. A client can hold requests to several banks at once,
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
addresses in cycle 3 (``pipe_lpmupd_walk_host``), and ``pipe_lpmupd_walk_done``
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

We cut every bank into pages of 32 granules (``PAGE_GRANULES``), where a
granule is a node word or a result slot, and no array crosses a page. For every
page the allocator keeps a free map with one bit per granule (set when free) and
the start of its longest free run. The pages of a bank that have room sit on
doubly linked lists by class, which is the length of the longest free run (1 to
32). A full page is on no list. All of this lives in the allocator's own RAMs,
which no lookup reads, so the allocator never needs a bank slot.

==========  ===============  ===================================================
RAM         Entries          Contents
==========  ===============  ===================================================
map         one per page     free map and start of the longest run (37 bits)
next        one per page     valid and page of the next page on the list
previous    one per page     valid and page of the previous page on the list
head        bank x class     first page of each list
reserve     bank x size      valid and pointer of each delete reserve block
==========  ===============  ===================================================

Pages are numbered across all banks, node banks first, so the small build has
2,048 pages. A flop per bank and class says whether that list holds a page, and
every bank has a fresh-page pointer: the pages at and above it are whole and on
no list yet.

An allocation of size n takes the smallest class at or above n that has a page
in the bank, reads the head page of that list, and places the array at the
start of the page's longest run. When no list fits, it takes the page at the
fresh-page pointer. The new map then goes through a two-stage search for its
longest run, and the page moves to the list of its new class. For example, a
result page with slots 0 to 11 in use sits on list 20. An array of 5 slots goes
to slot 12, and the page moves to list 15. A release sets the array's bits in
the map, which merges it with any free neighbours, and moves the page up, so a
page whose arrays have all gone is on list 32 again.

Every operation is a fixed sequence of at most eleven clocks, with at most four
accesses to any one RAM. The response is valid six clocks after the request is
accepted (three for a fresh page, four for a reserve block), and the list moves
finish before the next request is taken. Releases run whenever no request is
waiting.

A free enters an eight-entry quarantine FIFO with a stamp and reaches its map
once ``QUARANTINE_CLOCKS`` have passed since it was accepted, or at once if the
array was never linked. Free ready is low while the FIFO is full and in the
clock of each response. An allocation that finds no page waits while the FIFO
holds anything, running the releases as they ripen, and answers out-of-memory
only when the FIFO is empty and still nothing fits. ``alloc_busy`` is high
while a request or a release is in progress or a free is in the FIFO, and
``STATUS`` reports it as route engine work.

Every bank holds a delete reserve of one block of each size below its largest
(1 to 15 words in a node bank, 1 to 29 slots in the result bank) as allocated
runs that adds never see. After reset the blocks are laid out largest first,
each in the first page with room. This fills a node bank up to word 120 and the
result bank up to slot 435 with only the last page short, and that page goes on
the list of its free run. A delete request below the largest size gets the
reserve block of its size. A delete shrinks its array by exactly one granule,
so when a free with ``refill`` set leaves quarantine the reserve takes back the
block one granule shorter from the front of the array, if that block is
missing, and the last granule is released. A delete that finds its block
missing waits for that refill, which is already in the FIFO because the route
engine completes a command only after its frees are accepted. Should the FIFO
empty with the block still missing, the delete is served like an add.

After reset the allocator writes the reserve table and the maps of the reserve
pages, one bank and size per clock (544 clocks), with request and free ready
low. That ends before the route engine has cleared the host ways (1,024 clocks
in the small build), so ``init_done`` does not wait for the allocator.

The free count of a bank (``alloc_cmd_free_words``) counts the granules that
are in no live array, so quarantined and reserve granules count as free. It
drops when a response is sent and rises when a free is accepted. Beside it,
``alloc_cmd_largest_class`` gives the largest class that has a page, 32 while a
whole page remains and 0 when no page has a free granule. A full bank therefore
still shows its reserve in the free count, while its largest class reads 0.
Pages still fragment (a page of scattered single free granules is class 1), and
the largest class tells a fragmented bank from a full one.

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
