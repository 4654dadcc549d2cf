Barite-LPM microarchitecture
============================

A lookup enters ``brl_key``, which moves IPv4 addresses to the top bits,
checks the VRF and samples the active ACL version. It then runs down the route
path of ``brl_lpm_pipe`` and the ACL path of ``brl_acl_probe`` side by side,
the two answers are merged at the end of the pipe, and the result returns in
order through the result FIFO of ``brl_key``. The update engines
``brl_lpm_upd`` and ``brl_acl_upd`` change the tables in the same one-port
banks, in the slots that lookups leave idle, and ``brl_slot_arb`` hands those
slots out.

What the ports and registers show is specified in the Barite-LPM interface
specification. Types, widths and the stage plan are in ``brl_pkg``.

Lookup pipeline
---------------

A lookup or a walk enters the intake register of ``brl_key`` in cycle 0, and
the cycle numbers below count from there. Every bank is driven from input
registers (enable, write enable, address and write data) that sit beside its
macros. A bank claimed in cycle n has these registers loaded at the end of
cycle n, the RAM performs the access in cycle n+1, and the read data is on the
RAM output during cycle n+2. A host way registers each tile's output once
more, so its data comes one clock later still.

========================  =======================================================
Cycle                     Route path
========================  =======================================================
0                         root table claimed with address {VRF, family}, host
                          hash of {VRF, dst} registered
1                         root table accessed, host ways claimed (IPv6 lookups
                          and /128 walks only)
2                         root word on the bank output and registered, level 0
                          claimed with the root's node pointer, host ways
                          accessed
3                         root decode (the /0 becomes the first best match),
                          level 0 accessed, host tiles register their buckets
4                         host buckets compared on the tile registers (a host
                          hit is final and becomes the best match of level 0)
4 + 2L                    level L word on the bank output and registered
                          (L = 0..15), child address counted on it, level L+1
                          claimed
5 + 2L                    level L search for the longest of the four candidate
                          lengths and its result slot, level L+1 accessed
35                        best match of level 15 registered
36                        result bank claimed with the best slot
37                        result bank accessed, ACL result registered on arrival
38                        result lane selected, merged with the ACL result,
                          result register loaded
39                        result presented to ``brl_key``
========================  =======================================================

``brl_pkg`` names the claim cycles (``STG_ROOT_ACC``, ``STG_HOST_ACC``,
``stg_level_acc(L)``, ``STG_RES_ACC``) and ``STG_ACL_OUT``, ``STG_MERGE`` and
``PIPE_DEPTH``. A level that a lookup does not need (no valid node on its path
at that level) leaves its bank idle. An IPv4 lookup, for example, never needs
levels 8 to 15, and an update can use those banks in its slots. A request
accepted in the clock before cycle 0 has its result valid in cycle 39 when the
result FIFO is empty and the result port is ready. This gives
``LOOKUP_LATENCY`` (40 clocks in both builds), the lookup latency of the
interface specification ("Build parameters").

Each lookup holds a credit in ``brl_key`` from acceptance until its result
leaves, and request ready drops while every entry of the result FIFO
(``RESULT_FIFO_DEPTH``, four more than ``PIPE_DEPTH``) is spoken for. The pipe
therefore never stalls. An empty FIFO is bypassed, which keeps the latency
exact.

A claim has to reach the slot arbiter a clock before the access, so it is
made from registers. For level L+1 that is the clock in which level L's word
is on the bank output, and whether the node has a child for the lookup's
nibble is only known from that output. We therefore claim level L+1 for every
lookup that read level L and may go deeper (its level limit), and the child
bit only gates the enable register. A lookup thus holds at most one level bank
that it does not read, the one below the end of its path. The result bank is
claimed exactly, from the registered best match, which costs one clock but
leaves the result bank free for updates whenever the best match is the /0, a
host route or nothing.

The child address (a popcount of the external bits below the nibble and one
add) is counted on the bank output of level L and goes straight into the input
registers of level L+1. The prefix search stays on the registered word,
because it feeds only the next level's carry registers. Every path into a
macro pin thus starts at a register, and every path out of a macro ends at a
register after at most a tile multiplexer and one stage of logic. The
floorplan under "Physical design" keeps each pair of banks that such a path
joins next to each other.

The ACL path runs beside the route path in ``brl_acl_probe``:

=====  ==========================================================================
Cycle  ACL path
=====  ==========================================================================
0      key masked with every tuple's mask, both bucket addresses of every tuple
       hashed and registered
1      both banks of every tuple accessed
2      bucket entries compared on the bank outputs and stash entries on the
       flops of ``brl_acl_upd``, the live bit of the lookup's version ANDed into
       each match, and match, priority, rule and action of one hit per tuple
       registered
3      best of each group of four tuples registered
4      best of the groups, delay line loaded
37     ACL result presented to ``brl_lpm_pipe`` (``probe_pipe_result``,
       ``STG_ACL_OUT``), which registers it and merges it in cycle 38
=====  ==========================================================================

Note that the stash is sampled one clock after the banks. A lookup that
accesses the banks in cycle t sees the bank writes performed before cycle t,
and the stash as it stands in cycle t+1, which holds the stash writes enabled
in cycle t or earlier. The engine keeps a moved rule visible across this
offset by the rule given under "Moves and the clearing rule". A lookup is past
the compare by cycle ``STG_ACL_ACC + ACL_DRAIN_CLOCKS``.

``brl_key`` samples the active ACL version when it accepts a lookup and checks
the VRF range there. A lookup with an out-of-range VRF uses no bank, and its
result is the one given under "VRF range" in the interface specification.

Bank sharing
------------

Every bank is a one-port RAM behind ``brl_ram_1rw``, placed in the unit that
reads it for lookups. The root table, the node banks, the result bank and the
host ways are in ``brl_lpm_pipe``, and the ACL banks are in ``brl_acl_probe``.
The route banks have one update client, ``brl_lpm_upd``, and the ACL banks
have one, ``brl_acl_upd``. The allocator keeps its bookkeeping in its own RAMs
and takes no bank slot.

In each cycle the pipes report which banks a lookup or a walk claims
(``pipe_arb_*_use``, ``probe_arb_acl_use``). For the ACL banks that is the
cycle of the access itself, and for the route banks it is the cycle in which
the bank's input registers are loaded, one clock before the access. These
signals come from registers through a few gates. ``brl_slot_arb`` grants at
most one update request per bank, only in a cycle in which the pipeline does
not claim the bank, and raises the bank's update valid (``arb_pipe_*_valid``,
``arb_probe_acl_valid``). The access struct is wired from the client straight
to the bank, which takes it whenever that valid is high. A client can hold
requests to several banks at once. They are granted independently, so
different banks proceed in parallel.

An update client holds its request (``*_valid`` and the access struct) stable
until the cycle in which it is granted. The grant is combinational. A granted
write to an ACL bank is performed in the cycle of its grant, and one to a
route bank in the next clock, from the bank's input registers. Lookups claim
the route banks one clock early in the same way, so the order of accesses at
each bank is the order of the grants and claims, and the grant serves as the
performed strobe. The client must not make ``valid`` depend on the grant.

A granted read returns its data in one cycle only, and the client registers
it in that cycle. The read data outputs are shared by everything that reads a
bank, and each reader knows by timing which cycle is its own. The ACL engine
gets the bucket of one tuple per way, the one granted last on that way, which
``brl_acl_probe`` selects from its banks.

=========================  ==========================  =====================================
Banks                      Read data                   Cycle after grant
=========================  ==========================  =====================================
ACL banks                  ``probe_aclupd_rdata``      1
Node and result banks      ``pipe_upd_*_rdata``        3 (``UPD_READ_CLOCKS``)
Host ways                  ``pipe_upd_host_rdata``     4 (``HOST_READ_CLOCKS``)
=========================  ==========================  =====================================

The route banks return update reads from registers in ``brl_lpm_pipe``, because
a macro output that runs straight to ``brl_lpm_upd`` crosses the die.

==========  ================================================================
Bank        Read data register
==========  ================================================================
Node banks  the level's word register, which the search reads and which
            loads the bank output in every clock (no extra flops)
Result      one word of four lanes, loaded after each update read
Host ways   the tile registers beside the macros, which the lookup compare
            shares, then one bucket from the way that was read, loaded in
            every clock
Root table  none, because ``brl_lpm_upd`` takes the root entry from the walk
==========  ================================================================

No search reads a level's word register in a cycle in which it holds update
data, because the update was granted in a cycle in which no lookup or walk
claimed that bank. ``brl_lpm_upd`` reads at most one host way per cycle. The
checker of ``brl_lpm_pipe`` asserts both.

The result bank has four lanes of one 20-bit next hop, each a separate RAM
with its own write enable (``res_acc_t.lane_we``). A request with no lane
enable set reads the whole word. Slot ``s`` is lane ``s[1:0]`` of word
``s >> 2``.

RAM wrapper
-----------

``brl_ram_1rw`` has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``clk``, ``en``, ``we``, ``addr``, ``wdata`` and ``rdata``. Arrays of at most
4,096 bits are flops. Larger ones tile the platform's SRAM macros when
``BRL_SYNTH_MACROS`` is defined, and are a behavioural array otherwise.

Any enabled access, a write included, puts the old word at its address on
``rdata`` in the next clock, and ``rdata`` holds only while ``en`` is low. A
client must therefore take read data in the clock after its read, or register
it then. Both forms of the wrapper behave this way. The macro grid loads its
tile select on writes as well as reads. Otherwise a write into another tile
would leave the last read's word on ``rdata`` and hide a client that takes it
too late.

With ``TILE_REGISTER`` set (the host ways), each depth tile registers its
macro outputs in every clock, and the tile select is delayed to match, so
``rdata`` comes one clock later and otherwise behaves the same. The registers
sit beside their macros, and only the tile multiplexer and the client's logic
follow them. The flop form delays its output by one register as well.

Forced bubble
-------------

``brl_key`` tells the arbiter in each cycle whether it accepted a lookup
(``key_arb_intake_busy``). When update work is waiting (an update request not
granted in this cycle, or a walk pending) and the previous 31 cycles all
accepted a lookup, the arbiter sets ``arb_key_bubble`` for one cycle. It is a
register, and ``brl_key`` holds request ready low while it is set. The next
intake slot is then idle and passes each bank in turn, and lookups keep at
least 31 of every 32 intake slots.

Walks
-----

``brl_lpm_upd`` reads the trie by a walk, a pseudo-lookup that enters the
intake register in a cycle in which no lookup is accepted
(``lpmupd_key_walk_valid``, ``key_lpmupd_walk_ready``). A walk carries a VRF,
a family, a normalized address and a length. It reads the root entry, and then
level L for each L with 4L < length while the path exists (the parent's
external bit for the nibble is set). A walk of length 128 reads the root entry
and both host buckets of its address instead of the trie. A walk produces no
result and takes no credit, and the ACL banks do not see it.

The pipe reports what a walk reads:

=============================  ========  =========================================
Report                         Cycle     Contents
=============================  ========  =========================================
``pipe_lpmupd_walk_root``      3         root entry
``pipe_lpmupd_walk_host``      2         addresses of both host buckets
``pipe_lpmupd_walk_node``      5 + 2L    node word with its level and address
``pipe_lpmupd_walk_done``      39        end of the walk
=============================  ========  =========================================

The walk's own reads of the host ways go unused, because ``brl_lpm_upd`` reads
the host buckets itself through its update port. The engine keeps at most one
walk in flight.

Route engine
------------

``brl_cmd`` hands route commands to ``brl_lpm_upd`` with a valid/ready
handshake (``route_cmd_t``, with the address already normalized and the bits
beyond the length cleared). The engine runs one command at a time and answers
with ``lpmupd_cmd_done_valid`` and a status, held until
``cmd_lpmupd_done_ready``.

A command walks, plans, reserves each new array, writes the new arrays,
commits with one word write and then frees the old arrays. While the walk
runs, the planner (``brl_lpm_plan``) keeps only two node words. One is the
deepest word on the path, and the other is the deepest one above the target
that would survive a collapse (it holds a prefix or at least two children).
The address of each node on the path goes into the pointer register for that
bank in the allocator client (``brl_lpm_reserve``), where a collapse later
finds the single-word arrays it frees. Two registered steps after the walk
give the status, the banks to reserve and free, the one array to copy and the
commit word. No node word on the path is read twice.

Reserving and freeing
~~~~~~~~~~~~~~~~~~~~~

The allocator serves one request at a time. A request (``alloc_req_t``) carries
the bank (0 to 15 for the node banks, 16 for the result bank), a size in words
or slots, and whether a delete asks. The answer comes some cycles later as
``alloc_lpmupd_rsp_valid`` with ``ok`` and the pointer (a word address in a
node bank, a slot number in the result bank), or with ``ok`` low for
out-of-memory. A free (``alloc_free_t``) carries the bank, pointer and size,
whether the array was linked and must therefore go through quarantine, and
whether it may refill the delete reserve.

``brl_lpm_reserve`` is the engine's side of these two ports. It asks for the
command's arrays one bank at a time, lowest bank first, and keeps one pointer
per bank. If any answer is out-of-memory, it stops asking. Once all answers
are in, it returns the arrays it did get as unlinked frees, and the command
ends as table full with nothing written. The frees of a command's old arrays
are sent only after the clock in which its commit was performed, again one
bank at a time, and the completion follows them.

Array copy
~~~~~~~~~~

The one array copy (``brl_lpm_copy``) is streamed. For each word of the new
array we read the old word that feeds it and write it to the new array, with
the new entry written at its rank on an add and the removed one skipped on a
delete. A result array may start in any lane, in its old place and in its new
one, so a new result word can draw on two old words. The copy therefore keeps
the last two old words it read and reads the next one only when the new word
needs it.

The copy follows each read with a delayed valid bit of ``UPD_READ_CLOCKS``
stages and shifts the word into its window in the clock the word arrives. It
loads no request while a read is still more than one clock from its data. A
write then finds its old words in the window, and a waiting read keeps a
stable access word, whose unused write data also comes from the window. A
copy of n words costs about n reads and n writes in its bank, and with all
slots idle one node word takes five clocks. The single-word nodes and the
one-slot result array of a new path go to their own banks at the same time,
and the commit waits until all of these writes have been performed.

The engine assumes only that an array it reserves is contiguous (words in a
node bank, slots in the result bank). This holds because the allocator places
no array across a page. Any request fits in one page of 32 granules, since the
largest arrays are 16 node words and 30 result slots. ``brl_lpm_upd_chk``
asserts that each request asks for 1 to 16 words in a node bank or 1 to 30
slots in the result bank, and that each array handed out or freed lies inside
one page (pointer modulo 32, plus size, is at most 32).

Host routes
~~~~~~~~~~~

Host routes (``brl_lpm_host``) take only the two bucket addresses from the
walk. The engine reads both buckets and compares them one entry per clock, so
one comparator serves all eight entries. Because it has at most one host read
in flight, it never reads both ways in one clock, as the shared host read data
port requires (``brl_lpm_upd_chk`` asserts it). A state that takes a bucket
waits for a delayed valid bit, as the copy does. An add or delete then changes
one entry of a bucket and writes the bucket back. The way-1 bucket is still
held after the compare, while a way-0 bucket is read again and the entry is
merged in as the read data is registered.

When both buckets are full, the search follows one path of at most
``MOVE_BOUND`` moves and keeps only the bucket index and slot of each step. The
moves then run from the free end backwards. Each move reads the bucket the
entry leaves, then the bucket it enters with the entry merged in, and writes
that bucket. The old copy is overwritten only by the next move, which starts
after the write of the new copy was performed. The entry can therefore be found
at any clock.

Command time and area
~~~~~~~~~~~~~~~~~~~~~

``unit_lpm_upd`` prints the mean clocks from accepting a command to its
completion. Its bank model gives each slot to a lookup at random, with the
load set by ``+LOAD`` (80% by default), and its table is small. The model
returns read data three clocks after the grant (four from a host way), as the
word stood at the grant, and noise on all bits in any other clock, and it ends
a walk in cycle 39.

=====================  ============  ============
Lookup load            Trie command  Host command
=====================  ============  ============
80%                    136.7         92.5
90% (``+LOAD=90``)     188.2         125.2
=====================  ============  ============

These means, in clocks, come from ``make test BUILD=small SEED=11``, with the
90% row from the same bench binary run again. The route command target is
measured by ``perf_route_mix`` in ``make perf`` on the large build, and its
result is in the README under "Measured results", with the engine's cell count
and slack from ``make synth BUILD=small``.

One synthesis of the engine (``make synth BUILD=small UNIT=brl_lpm_upd``) was
run with the submodules kept apart (``SYNTH_KEEP_MODULES``), on sources in
which the allocator client was still part of ``brl_lpm_upd``:

=================================  =======
Part                               Cells
=================================  =======
``brl_lpm_host``                   8,151
``brl_lpm_copy``                   3,373
``brl_lpm_plan``                   3,239
``brl_lpm_upd`` and the client     9,746
=================================  =======

The host part is the largest because a bucket is written whole. One 644-bit
bucket is held in flops while its write waits for a slot, and the alternate
bucket of a moved entry needs the hash of both ways over 140 key bits. About
1,150 cells of the engine are buffers on port copies, because the host access
drives both ways and the shared node access drives all 16 levels. The engine
keeps no path word it could read again and no whole array, so we left the
host compare at one entry per clock and did not serialize it further.

Allocator
---------

We cut each bank into pages of 32 granules (``PAGE_GRANULES``), where a granule
is a node word or a result slot, and no array crosses a page. For each page the
allocator keeps a free map with one bit per granule (set when free) and the
start of its longest free run. The pages of a bank that have room sit on doubly
linked lists by class, which is the length of the longest free run (1 to 32). A
full page is on no list. All of this lives in the allocator's own RAMs. No
lookup reads them, and the allocator never needs a bank slot.

==========  ===============  ===================================================
RAM         Entries          Contents
==========  ===============  ===================================================
map         one per page     free map and start of the longest run (37 bits)
next        one per page     valid and page of the next page on the list
previous    one per page     valid and page of the previous page on the list
head        bank x class     first page of each list
reserve     bank x size      valid and pointer of each delete reserve block
==========  ===============  ===================================================

Pages are numbered across all banks, node banks first, and the small build has
2,048 of them. A flop per bank and class says whether that list holds a page.
Each bank also has a fresh-page pointer, and the pages at and above it are
whole and on no list yet.

An allocation of size n takes the smallest class at or above n that has a
page in the bank, reads the head page of that list, and places the array at
the start of the page's longest run. When no list fits, it takes the page at
the fresh-page pointer. The new map then goes through a two-stage search for
its longest run, and the page moves to the list of its new class. A release
sets the array's bits in the map, which merges it with any free neighbours,
and moves the page up, so a page whose arrays have all gone is on list 32
again. For example, a result page with slots 0 to 11 in use sits on list 20.
An array of 5 slots goes to slot 12, and the page moves to list 15.

The sequencer and four of the five RAMs are in ``brl_alloc``. The delete
reserve (its layout, the reserve table RAM and the take and refill steps) and
the initialization counter are in ``brl_alloc_reserve``. The per-bank flops
(list bits, fresh-page pointer, largest class and free count) are in
``brl_alloc_bank``. The longest-run search is ``brl_alloc_run``, a tree of
five merge levels with a register after level three and one at its output.

Each operation is a fixed sequence of at most eleven clocks, with at most four
accesses to any one RAM. The response is valid six clocks after the request is
accepted (three for a fresh page, four for a reserve block), and the list
moves finish before the next request is taken. Releases run whenever no
request is waiting.

Quarantine
~~~~~~~~~~

A free enters an eight-entry quarantine FIFO (``brl_alloc_quarantine``) with a
stamp. It reaches its map once ``QUARANTINE_CLOCKS`` have passed since it was
accepted, or at once if the array was never linked. Free ready is low while
the FIFO is full and in the clock of each response. An allocation that finds
no page waits while the FIFO holds anything, running the releases as they
ripen, and answers out-of-memory only when the FIFO is empty and still nothing
fits. ``alloc_busy`` is high while a request or a release is in progress or a
free is in the FIFO, and ``STATUS`` reports it as route engine work.

Delete reserve
~~~~~~~~~~~~~~

Each bank holds a delete reserve of one block of each size below its largest (1
to 15 words in a node bank, 1 to 29 slots in the result bank), as allocated
runs that adds never see. Initialization lays the blocks out largest first,
each in the first page with room. They fill a node bank up to word 120 and the
result bank up to slot 435 with only the last page short, and that page goes on
the list of its free run.

A delete request below the largest size gets the reserve block of its size. A
delete shrinks its array by one granule. When a free with ``refill`` set
leaves quarantine, the reserve takes back the block one granule shorter from
the front of the array, if that block is missing, and the last granule is
released. A delete that finds its block missing waits for that refill, which
is already in the FIFO because the route engine completes a command only after
its frees are accepted. Should the FIFO empty with the block still missing,
the delete is served like an add.

Occupancy
~~~~~~~~~

The free count of a bank (``alloc_cmd_free_words``) counts the granules that
are in no live array, so quarantined and reserve granules count as free. It
drops when a response is sent and rises when a free is accepted. Beside it,
``alloc_cmd_largest_class`` gives the largest class that has a page. It reads
32 while a whole page remains and 0 when no page has a free granule. Pages can
still fragment (a page of scattered single free granules is class 1), and
software tells a fragmented bank from a full one by comparing the two, as the
interface specification shows under "Occupancy".

ACL engine and probe
--------------------

``brl_acl_probe`` holds everything that a lookup compares: the bucket banks
of every tuple, the tuple masks and the stashes. ``brl_acl_upd`` changes them
from outside. It reads and writes the bucket banks through the arbiter like
the route engine, writes one tuple mask or one stash entry per clock, and sees
only the mask and the stash head of the tuple it is working on. It also owns
the active version bit, which it flips in a clock of its choosing between two
lookups, and ``brl_key`` samples that bit.

Engine and probe boundary
~~~~~~~~~~~~~~~~~~~~~~~~~

The two units meet at the ports below. Every access, write and read-back
concerns the command tuple, so nothing crosses per tuple except the access
valids and grants of ``brl_slot_arb``. Widths are those of the small build.

==============================  =======  =====  =================================================
Signal                          From     Bits   Use
==============================  =======  =====  =================================================
``aclupd_arb_acc``              engine   1,428  one bank access per way (write flag, address,
                                                bucket), which the probe gives to the bank of
                                                every tuple
``arb_probe_acl_valid``         arbiter  16     the tuple and way that take the access
``probe_aclupd_rdata``          probe    1,412  the bucket read in each way, from the tuple
                                                granted last on that way
``aclupd_probe_tuple``          engine   3      the command tuple, for the writes and read-back
``aclupd_probe_mask_write``,    engine   36     writes the mask of that tuple
``aclupd_probe_mask``
``aclupd_probe_stash_write``,   engine   354    replaces the stash head of that tuple as it
``aclupd_probe_stash_entry``                    wraps to the tail
``aclupd_probe_stash_clear``    engine   1      clears the inactive live bit of that head
``aclupd_probe_stash_clean``,   engine   2      the stash cleanup after a commit, for every tuple
``aclupd_version``                              in one clock
``probe_aclupd_mask``           probe    35     the mask of that tuple
``probe_aclupd_stash_live``,    probe    317    live bits and key of the stash entry of that
``probe_aclupd_stash_key``                      tuple that reaches the head in the next clock
==============================  =======  =====  =================================================

The engine takes the read-back in the clock it drives the tuple, so a path
runs from the engine's command register through the probe's tuple mux and
back into the engine's compares in one clock. The first version of this
boundary read back the stash head itself and wrote the deleted entry back
from it, and ``make synth BUILD=small UNIT=brl_acl_upd`` missed setup by
54 ps on that path. The engine therefore compares the entry next to the head
and registers the result, and in the next clock, when that entry is at the
head, it writes a new rule or sends the clear from its flops. The mask
read-back only feeds the decode decision, which ends at the engine's flops,
so no path runs from a read-back port to an output port of the engine.

The path still crosses the boundary twice, and the tuple and read-back ports
have budgets of their own on both sides ("Ports and constraints"). We keep
the read-back combinational rather than register it in the probe, which would
give the engine its compares a clock later and change its command sequence.

The split leaves each unit with about 4,000 port bits in both builds, where
the earlier boundary, with every mask, every stash entry and every tuple's
read data on its ports, had 34,635 on the probe and 24,732 on the engine in
the small build (68,963 and 47,592 in the large). The counts are port bits of
the elaborated unit, for example::

  yosys -p "read_slang -f rtl/brl_small.f --top brl_acl_probe; stat" | grep "port bits"

Probe
~~~~~

The probe keeps no copy of a bucket or of the stash. It compares the four
bucket entries of a tuple on the outputs of its two banks and the four stash
entries on the stash flops, all in cycle 2. The stash flops are in
``brl_acl_stash``, which the probe instantiates. Inside one tuple only copies of
one rule can hit, because a key is unique in each version and the copies of a
moved rule are identical. The hits are therefore ORed together in the same
clock, and only the tuple's match, priority, rule and action are registered.
This keeps 36 flops per tuple instead of 36 per entry. A lookup matches an
entry only if the entry's live bit for the lookup's version is set, and that
bit is tested in the same clock. This keeps a rule staged in the inactive
version from matching before its commit.

The probe does not pipeline the masks either. It reads a tuple's mask in
cycle 0 for the hash and again in cycle 2 for the compare. This is safe
because the engine changes a mask only while its tuple holds no entry in
either version, and then no lookup in flight can match anything in that
tuple. The bound checker of ``brl_acl_probe`` follows the live bits of every
bank write and asserts that nothing of the tuple is live in its banks or its
stash in the clock a mask changes. The masks are not reset. A mask matters
only while its tuple holds an entry, and reset empties every tuple.

Across tuples the larger priority wins, and a tie goes to the lower tuple
index. Groups of four tuples are reduced in cycle 3 and the groups in cycle 4,
and a delay line carries the result to cycle 37.

Bucket hashes
~~~~~~~~~~~~~

Bucket addresses come from ``acl_hash`` in ``brl_pkg``, which the engine uses
too. The masked key is folded by XOR to 32 bits for way 0 and to 29 bits for
way 1. We read the fold as a polynomial over GF(2), reduce it modulo a
primitive polynomial whose degree is the bucket address width, and XOR in a
constant offset per way. The whole hash is a constant XOR matrix. Each address
bit is one XOR tree of the masked key, and the fold costs about a third of a
full 315-bit matrix. ``host_hash`` is built the same way over the 140 bits of
VRF and address, without a fold.

We chose this form for what it does to single key bits. Fold position i moves
the address by x^i modulo the polynomial, and for a primitive polynomial of
degree n these columns are distinct and nonzero over any 2^n - 1 consecutive
positions. With 7 address bits (small build) or 9 (large build), each fold
position of a way therefore moves the address in a different way. Two key bits
share a column in one way only when the fold puts them on the same position,
32 or 29 bits apart, and because the widths differ no two bits share both. Two
keys that differ in one or two bits therefore never share both buckets. For
example, destination ports 4 and 8 in otherwise equal keys get different
buckets in both ways. We do not use a CRC-16 cut to the address width,
because its low bits come from its last few steps, and it gave way 1 the same
column for destination port bits 1 to 7.

``hash_poly`` lists the polynomials without their top term:

=======  ===========  ================  ================  =========================
Build    ACL address  ACL ways 0 and 1  Host address      Host ways 0 and 1
=======  ===========  ================  ================  =========================
small    7 bits       0x65, 0x39        10 bits           0x01B, 0x31D
large    9 bits       0x173, 0x16D      14 bits           0x3303, 0x0CF
formal   1 bit        x + 1, x          2 bits            x^2 + x + 1 in both
=======  ===========  ================  ================  =========================

For the two ACL widths we took, among the primitive polynomials of each
width, a pair with few ones in its columns. Over both ways of the small build
the matrix holds 158 ones where the CRC-16 matrix held 164 (counted from the
columns that ``hash_columns`` prints), and the XOR depth is the same. Even so
the mapped probe grew from 51,340 to 53,447 cells in ``make synth BUILD=small
UNIT=brl_acl_probe`` when it took these hashes, and its worst register path
kept its slack. We think the CRC-16 rows of way 1 were close to the parity of
the whole key, which the mapper can share between rows.

The formal build is the odd one. A one-bit address that sees all key bits is
the key's parity. With parity in both ways, all keys would get the same pair
of buckets and no cuckoo path could exist. Way 1 there takes x, so its address
is fold position 0 alone (key bits 0, 29, 58 and so on). Its host ways hash
alike, which no proof relies on.

``dv/scripts/hash_columns.py`` checks these properties on the package's own
functions, and ``make test`` runs it as ``hash_columns`` in each build. Slang
evaluates both hashes of the small, large and formal builds for each key bit
alone, and the script prints the column of each key bit and the rank of each
way. It fails when a column is zero, when two bits of one key field share a
column in a way while sitting on different fold positions, when two key bits
share a column in both ways, or when a way's rank is below its address width.
A field with more positions than the address has nonzero columns (all fields
in the formal build) must use all nonzero columns instead, and the check
across ways is then skipped. Way 1 of a one-bit address may ignore key bits
but must differ from way 0.

Stage commands
~~~~~~~~~~~~~~

The engine runs one stage command at a time and has one port per way (in
``brl_acl_port``). Each port holds one request (address, write flag, tuple)
until its grant, and registers the bucket it reads in the clock after the
grant. That register is the only copy of a bucket in the engine. The tuple
mux in front of it is in the probe, one per way, an AND-OR on the one-hot
grants of the last access on that way, so only the two buckets of the
engine's tuple leave the probe. All consumers (the duplicate compare, the path
search, the writes and the cleanup) work from the register. A write is always
formed from the bucket read back just before it, with one entry replaced or
some live bits changed, so the write data is logic on the register and not a
second register. Both stay unchanged until the grant. The engine drives one
access per way (``aclupd_arb_acc``) with a valid bit per tuple, and the probe
gives the access to the bank of each tuple.

The stash of each tuple is a ring of four entries in the probe that moves on
by one entry in every clock. The engine looks only at the live bits and key of
the entry that reaches the head of its tuple's ring in the next clock, and can
rewrite the head as it wraps to the tail, one entry per clock through the
port. An add writes its new rule over a free head, and a delete clears the
head's inactive live bit. Lookups do not see
the turning, because the probe compares each stash entry wherever it sits. We
chose the ring because it saves the enable mux of each stash flop (only the
tail of a ring has a second input), and the engine needs one compare and one
tuple mux of one entry instead of four. The price is dynamic power in a tuple
whose stash holds rules, because its flops toggle wherever neighbouring entries
differ. An empty stash holds zeros and does not toggle.

An add masks its key on acceptance. In the next clock the two hash units give
the home buckets and both reads are issued. In the four clocks after that,
each entry of the tuple's stash passes the place next to the head and is
compared with the key.
When both buckets are back, a match live in the inactive version in a bucket
or the stash answers duplicate. Otherwise the rule is written into a free
slot, in the bucket with more free slots. A delete clears the inactive live
bit of the matching entry in its bucket, or waits until the entry comes to the
head of the stash and clears the bit as it wraps.

A stage command completes in the clock after its last write is granted. The
grant is the clock in which the write is performed, so an acl_commit queued
behind it cannot flip the version over a write that is still waiting for a
slot.

Cuckoo moves
~~~~~~~~~~~~

When both home buckets are full, we search a cuckoo path. It starts in a
random home bucket (node 0) and evicts a random slot. The hash unit of the
other way turns the victim's key into its alternate bucket, which becomes the
next node and is read. The alternate must not already be a node of the path
in that way, nor the other home bucket. If it is, the other slot gets one try,
and after that the search gives up. The search stops at the first node with a
free slot, or gives up when node 8 is full, which bounds a path at 8 moves.
The path is kept as one address and one slot per node and nothing else. A
search that gives up changes nothing in the banks. The rule then replaces the
first free stash entry that comes to the head, or the answer is table full
when the scan found no free entry.

The path is executed from the free end back. Step j reads node j and node j-1
again, and because they are in different ways both reads run in parallel.
Node j is then written with the entry of node j-1 in the slot that was free or
evicted, and the next step starts only after that write is granted. Node 0
finally takes the new rule. For example, with nodes 0 (way 1), 1 (way 0) and
2 (way 1), where node 2 has a free slot, the engine reads nodes 2 and 1,
writes node 2, reads nodes 1 and 0, writes node 1, reads node 0 and writes
it. Each hash unit serves both the home bucket of its way (in decode) and the
alternate bucket of a victim leaving the other way (in the search), because
the two are never needed in the same clock.

Commit and cleanup
~~~~~~~~~~~~~~~~~~

acl_commit flips the version in one clock and completes. Cleanup waits
``ACL_DRAIN_CLOCKS`` + 2 clocks, so that the last lookup of the old version
has passed its compares, and then copies the active live bit into the
inactive one. The stash of every tuple is cleaned in one clock, in the probe,
on the engine's ``aclupd_probe_stash_clean``. The engine counts, per tuple, the
stash entries that it deleted while they were live in the active version, and
takes them off the tuple's entry count in that clock, because those are the
entries the cleanup frees. The buckets
come from a list of those written since the previous commit, which
``brl_acl_clean`` keeps in a RAM of 2,048 entries ({way, tuple, address}).
Each stage write adds one entry in the clock it is performed. Cleanup then
reads each listed bucket once and writes it back only if its inactive bits
differ. A bucket written twice in one batch is listed twice, and the second
visit finds it clean and writes nothing. A batch with more than 2,048 stage
writes stops filling the list, and cleanup then sweeps both ways of every
bucket of the tuples the batch touched. The next ACL command waits until
cleanup ends.

Moves and the clearing rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each move copies before it clears, and a moved rule must match in every
clock. Because the banks and the stash are sampled in different clocks, the
engine must keep one rule. The old copy of a moved entry, in a bucket or in
the stash, is cleared no earlier than the clock in which its new copy is
performed. A bank write is performed in the clock in which the arbiter
presents it to the bank. A stash write is performed in the clock in which the
engine drives it into the tail of the ring, and the flops show the new value
from the next clock.

Take a bank write performed in clock c, a stash write in clock d, and a lookup
that accesses the banks in clock t. No lookup accesses the banks in clock c,
because the write holds the slot. The lookup sees the bank write if t > c and
the stash write if d <= t.

========================  ==================================  =============================================
Move                      Rule                                Lookups that find the rule
========================  ==================================  =============================================
stash to bucket           stash cleared in d >= c             t < c in the stash (not yet cleared, d > t),
                                                              t > c in the bucket
bucket to stash           bucket cleared in c >= d            t < c in the old bucket, t > c in the stash
                                                              (d <= c < t)
bucket to bucket          second write after the first        both copies are read in the same clock
========================  ==================================  =============================================

For example, the engine writes rule R into a bucket in clock 100 and clears
its stash entry in clock 100. A lookup that reads the banks in clock 99
compares the stash as it stands in clock 100, which still holds R, and a
lookup that reads them in clock 101 finds R in the bucket. Had the engine
cleared the stash in clock 99, the lookup that read the banks in clock 99
would have found R in neither place. The probe's unit test breaks the rule by
one clock in both directions to pin down the sampling clock.

At the edges of the stash offset, a bucket to stash move with the stash write
in d = t shows that lookup both copies, because the bucket clear cannot be
performed before t + 1. A stash to bucket move with d = c = t + 1 shows it the
old stash copy only.

The engine itself moves entries only between buckets. A rule enters a stash
only as a new rule, live in the inactive version, and leaves it only through
a stage delete and the cleanup after a commit. The first two rows therefore
hold for any later engine that moves entries through the stash, but no test
exercises them. In a bucket to bucket move the old copy is overwritten at
least three clocks after the new copy is performed, because the next step of
the path reads its buckets again first. The engine's unit test looks for each
rule of the active version in every clock in which a lookup could take the
banks, in the banks as written before that clock and in the stash of the next
clock.

Search limits and area
~~~~~~~~~~~~~~~~~~~~~~

The search follows one random path and does not backtrack, and the host-route
search works the same way, so an add can answer table full while another path
exists. The loss shows only above the rated 50% load. In ``acl_fill`` (``make
test``), tuple 0 of the small build held 447 rules in its 512 slots when it
had answered table full 9 times (456 adds), and in the large build 1,695 of
2,048 (1,704 adds).

The plan gives the probe 50,000 cells and the engine 40,000, of which about
23,000 are the stash, all in the small build. The stash now sits in the probe,
so its share went with it: the probe's budget is 73,000 cells and the
engine's 17,000, 90,000 together as before. The tuple mux of the engine's
reads moved too, but it had no budget line of its own.

In ``make synth BUILD=small UNIT=brl_acl_upd`` the engine has 20,144 cells,
one of them the macro of the written-bucket list, over its 17,000. It keeps
2,199 flops, and its 3,356 XOR and XNOR cells are the two hash units and the
key compares of the home buckets and the stash entry. Its worst setup slack
before placement is +485 ps, on a path from a bank grant into the entry
counts. The probe has 83,603 cells, 48 of them macros, over its 73,000.
Together the two units are 103,747 cells against 90,000, where they were
105,679 before the move. No clock-gate wrapper is used.

Reset and initialization
------------------------

All units use the synchronized reset. After it ends, ``brl_lpm_upd`` clears
the root table and the host ways (the host ways through ``brl_lpm_host``) and
``brl_acl_upd`` clears the ACL banks, each through its bank ports. Each raises
its ``*_init_done`` when finished, and request and command ready stay low
until both have.

At the same time the allocator writes the reserve table and the maps of the
reserve pages, one bank and size per clock (544 clocks), with request and free
ready low. That ends before the route engine has cleared the host ways (1,024
clocks in the small build), so ``init_done`` does not wait for the allocator.
The node and result banks are not cleared, because after reset no array is
linked into them.

Valids, states, counters, pointers and credits are reset. Fields captured with
a command (its opcode too) and the decisions of a plan are not, because they
are always loaded in the clock before the valid or state that reads them
rises. Pipeline data registers of the lookup path (``brl_key``, the levels,
the probe and the stash compare) load in every clock and have no enable, to
avoid a feedback multiplexer on each bit, since ASAP7 has no enable flop.
Their contents matter only while the valid that travels with them is set.

Level profile
-------------

Each trie node is one word in the bank of its level, and a level needs as many
words as it has distinct nodes. A prefix of length n has a node at each level L
with 4L < n, named by its VRF, family and first 4L bits. A /0 sits in the root
entry and an IPv6 /128 in the host ways, so neither has a node. For example, an
IPv4 /24 has nodes at L0 to L5 and an IPv6 /48 at L0 to L11.

We sized the large build's split of node words (the level table under "Build
parameters" in the interface specification) from the route tables of the
full-size tests. The ``level_profile`` test (``make test``, both builds) runs
the generators of those tests with the run's seed into the reference model
alone and counts the nodes. At seed 11 the large build needs:

=====  ==================  ==============  =============  ====================
Level  ``perf_route_mix``  ``cap_routes``  ``cap_v6_48``  Largest, % of depth
=====  ==================  ==============  =============  ====================
0      16                  12              12             0.2
1      118                 107             103            1.2
2      407                 240             241            4.0
3      503                 259             255            4.9
4      4,350               4,084           4,020          9.2
5      41,895              63,471          62,555         49.2
6      8,823               29,448          29,312         49.6
7      4,570               14,978          14,930         48.8
8      256                 16              16             3.1
9      4,063               256             256            39.7
10     15,835              4,096           4,096          48.3
11     16,841              65,536          65,536         50.0
12     4,435               0               0              43.3
13     3,401               0               0              41.5
14     2,285               0               0              27.9
15     1,129               0               0              13.8
=====  ==================  ==============  =============  ====================

The ``perf_route_mix`` column counts the 100K-prefix load plus the adds of the
command phases. The 64K lone /48s of the capacity tests give L11 one full
array of 16 words under each of 4,096 level-10 nodes. The count makes the same
generator calls as the tests, but a long test can draw other random numbers in
between, so its table may be another draw from the same generators. The long
tests therefore print the model's live words per level beside the free counts,
which gives the exact need of that run.

Every VRF and family whose routes reach a level needs a node there, even with
a single route, so we first give each bank one node per VRF and family beside
its delete reserve. Both families reach L0 to L7, which need
2 x ``NUM_VRF`` + 120 words, and only IPv6 reaches L8 to L15, which need
``NUM_VRF`` + 120. In the large build that is 8,312 and 4,216 words, so L0 to
L3 get five tiles (10,240 words) and the quiet IPv6 levels keep 8,192. The
``vrf_fill`` test adds an IPv4 /32 and an IPv6 /64 in every VRF to check this.

A busy level gets about twice its largest need, in whole tiles of 2,048 words
(the macro depth). L11 stops at 131,072 words, because a deeper bank would
widen the node pointer past 17 bits and the root entry past one 39-bit macro.
The words left over go to L4, because real IPv4 tables spread over many more
/16s than the 32 /12 blocks per VRF of the test generator. The node pointer
is as wide as the deepest bank needs (17 bits in the large build, 12 in the
small).

The factor of two is a judgement. ``cap_routes`` ends with level 11 made up of
full 16-word arrays, and other tables and seeds have not been run at full
size.

``level_profile`` fails when a level's largest need is above 75% of its depth
less the 120-word delete reserve. We keep that quarter for page
fragmentation, because ``route_churn`` on the small build strands about 16% of
L5 in runs shorter than the arrays that want them. The test also checks that
``FREE_WORDS`` of each node bank reads the depth after reset.

Small build
~~~~~~~~~~~

The small build has no rated route count. Its banks follow the same VRF rule
(632 words at L0 to L7 and 376 at L8 to L15 for 256 VRFs), so L0 and L1 get
768 words, three tiles of the 256-word macro that these banks take. L15 gives
up the 512 words, because among the small build's long tests only the IPv6
/61 to /64 routes of ``route_churn`` reach it (158 nodes at seed 11), while
``rotated_fill`` and ``route_flap`` add IPv4 /24s only. Beyond that rule the
small build's level profile was not sized from node counts as the large one
was. ``rotated_fill`` needs 1,024 words at L5, a quarter of the bank. The fill
of ``route_churn`` to 90% of the result bank would need 36,889 node words
(18,243 at L5 alone), more than the 32,768 that the small build has in all.
That test takes table full where the model allows it, so its count is printed
and not checked.

The /21 to /24 mix of ``route_churn`` fills node bank L5 first, so the test
never holds the table near 90% of the result bank. At seed 11 (``make perf``)
the first table full came at 5,451 of 32,768 result slots (16.6%), when an add
needed a run of 3 granules in L5 and the longest free run there was 2. The
words held in each bank match the live arrays after the fill, after the churn
and after all routes are deleted, which shows that nothing leaks.

The small build answers table full from about 3,450 routes of
``route_random``'s mix. Run with ``+COMMANDS=20000`` at seeds 7 and 8 (``make
test BUILD=small`` with that plusarg), the test had 862 and 894 adds refused
from about command 11,500 on, all of them in node bank 9 (about 800 of its
1,024 words in use, child arrays of 7 to 9 words) or bank 10 (904 of 1,024),
and every lookup matched the model. CI runs 2,000 commands, which stay below
that limit.

Physical design
---------------

Both builds are synthesized and timed whole by ``make synth``. ``make pnr
BUILD=small`` lays out every unit of the small build alone and then the whole
small build from those hardened units. The large build goes through ``make
synth BUILD=large`` only.

Macros
~~~~~~

Each bank is one ``brl_ram_1rw`` and tiles one macro shape, in rows of the
macro depth and columns of the macro width. The node banks L2 to L14 of the
small build fit a node word (73 bits) in two 39-bit columns. Every node bank
of the large build needs three, because its node word is 82 bits wide (the
node pointer grows to 17 bits and the result slot pointer to 19). The whole
builds have 145 macros (small) and 1,548 (large), counted from the shapes that
``brl_ram_1rw`` picks for the depths in the interface specification.

==============================  ================  ================  =================
Bank                            Small             Large             Shape
==============================  ================  ================  =================
Root table                      2                 4                 256x64 (small),
                                                                    2048x39 (large)
Node banks L0, L1               3 each            15 each           256x128 (small),
                                                                    2048x39 (large)
Node banks L2, L3               2 each            15 each           2048x39
Node bank L4                    4                 69                2048x39
Node bank L5                    4                 189               2048x39
Node bank L6                    4                 87                2048x39
Node bank L7                    4                 45                2048x39
Node banks L8, L9               2 each            12 and 15         2048x39
Node bank L10                   2                 48                2048x39
Node bank L11                   4                 192               2048x39
Node banks L12 to L14           2 each            15, 12, 12        2048x39
Node bank L15                   2                 12                as L0
Result bank, each of 4 lanes    4                 64                2048x39
Host ways, each of 2            12                136               256x256 (small),
                                                                    2048x39 (large)
ACL banks, each of 2 per tuple  3                 6                 256x256
Allocator page map, next and    1 each            16 each           2048x39
previous links
Allocator heads and reserve     3 each            3 each            256x32
ACL cleanup list                1                 1                 2048x39
Result FIFO of ``brl_key``      1                 1                 256x256
==============================  ================  ================  =================

Synthesis timing
~~~~~~~~~~~~~~~~

``make synth`` times the netlist of each build after buffering it. Synthesis
leaves each net on one driver, and the flow buffers only after global
placement, so the timing step runs ``repair_design -pre_placement``, which
buffers to the slew and capacitance limits of the Liberty with no wires. It
then reports the worst setup slack at WC on paths to flop data pins, macro
inputs and outputs, and the recovery and removal slack of the reset tree
(with an ideal clock).

A bank of more than 32 macros spans a field of macros about a millimetre
across once placed (L11 of the large build is 192 macros of 2,048 words).
Because the timing of ``make synth`` has no wires, a path that ends at the
macros of such a bank or starts at their outputs must keep at least 500 ps of
slack there, and a path that does not is registered in the RTL. The rule
covers the update engines' access words and read data as well as the lookups.
``make synth`` prints one line per such bank with its macro count and the
worst slack into and out of its macros. Only the large build has such banks
(L4 to L7, L10, L11, the four result lanes and the two host ways), and no
register has been added around a bank for this rule.

In the large build every one of these banks keeps the margin with the child
address counted in the read cycle, which puts a masked popcount and a 17-bit
add behind the macro outputs of L4 to L7, L10 and L11. The least slack out of
the macros is 1,113 ps (L7) and into them 1,282 ps (L7), in ``make synth
BUILD=large`` (figures in the README's "Measured results").

The reset removal slack of ``make synth`` is taken with an ideal clock and
will change with the skew of a real clock tree, which only the units laid out
alone have had.

``make synth`` also checks the port budgets ("Ports and constraints") against
the netlist. It counts the input and output ports on each row of the budget
table by the delays that the timer read, and it reports the least time that
the budgets leave for the logic of any path from an input port to an output
port, which is the required time at the output less the input delay. The
step fails when a port has no delay or delays of no row, when such a path is
left less than 0 ps (its input and output delays and the setup uncertainty
add up to the period or more), or when ``brl_top`` or ``brl_tm_top`` has a
port off the block row or a timed ``rst_n``. The flow tracks the constraint
file alone, so ``syn/run.sh`` keeps a hash of it and of the port budgets in
the work folder and starts the flow over from synthesis when either changes.
Otherwise a new budget would leave the delays of the last synthesis in place
for the check to read.

Unit layouts
~~~~~~~~~~~~

``make pnr BUILD=small`` runs the stock OpenROAD flow on ASAP7 for each unit
in the table below, two at a time, smallest first, and then for ``brl_top``
(see "Whole-build layout"). ``UNIT=brl_key`` picks one unit, ``UNIT=brl_top``
runs the whole-build step alone, and ``PNR_JOBS=1`` runs one unit at a time.
Each run takes ``syn/config.mk`` and ``syn/constraint.sdc`` unchanged, with
the unit as the top module. A unit contains its own RAMs and nothing of its
neighbours, which it sees only as ports. The flow takes every unit to a routed
block and then writes its abstract: a LEF of its outline, pins and
obstructions, and a Liberty timing model for each corner.

==================  ======  ==============================================  ===================================
Run                 Macros  Macro shapes                                    Contents
==================  ======  ==============================================  ===================================
``brl_slot_arb``    0                                                       per-bank arbitration, forced bubble
``brl_key``         1       one 256x256                                     intake, credit counter, result FIFO
``brl_cmd``         0                                                       command framing and decode, queues,
                                                                            completion merge, registers
``brl_alloc``       9       three 2048x39, six 256x32                       page maps, list links and heads,
                                                                            delete reserve
``brl_lpm_upd``     0                                                       route engine, host-route engine
``brl_lpm_pipe``    86      52 2048x39, 24 256x256, eight 256x128,          root table, node banks L0 to L15,
                            two 256x64                                      result bank lanes, host ways
``brl_acl_upd``     1       one 2048x39                                     ACL engine, written-bucket list
``brl_acl_probe``   48      48 256x256                                      ACL banks of every tuple, masks,
                                                                            stashes, hashes, compares, priority
                                                                            tree
==================  ======  ==============================================  ===================================

The macro counts are those that ``brl_ram_1rw`` picks for the small build. An
array of at most 4,096 bits stays in flops and is not counted.

Whole-build layout
~~~~~~~~~~~~~~~~~~

The whole small build is too large to lay out flat here. A flow run needs
about 18 GB for 60,000 cells, and the whole build (budget about 190,000
cells) would need about 53 GB, where the machine has 23 GB. We therefore lay
it out as a hierarchy. After the unit runs, ``brl_top`` is synthesized with
every unit except ``brl_slot_arb`` as a black box, and placed and routed with
those units as hardened blocks, taken from their abstracts. ``brl_slot_arb``,
the reset synchronizer and the port packing stay as cells between them,
because the arbiter's grants are combinational and it is small. The source
of each hardened unit is left out of that synthesis, and slang takes the
unit's ports from its Liberty model, because the unit's localparams would
otherwise reach the black box as parameters that the model does not have.

The unit runs keep their abstracts in ``build/small/blocks``, each beside a
stamp that holds a hash of the unit's sources, the commit and the command
that made it. The sources are the unit's RTL and that of every module it
instantiates, the package, the file list and the flow files in ``syn/``.
``syn/run.sh`` refuses to start the whole-build step if an abstract is missing
or its hash differs from that of the current sources, so a stale abstract
never makes a figure. It also keeps no abstract from a run whose sources
changed while it ran.

The whole-build run times every path between two units as a real path: from
the launching flop inside one block, through its output pin, the wires and
any glue or arbiter logic, to the capturing flop inside the other, with the
top-level clock tree and each block's own tree in its timing model. The
sign-off table gives the worst such path at each corner.

Note that in a trial of this step up to floorplan, on a wrapper of
``brl_slot_arb`` (hardened), ``brl_key`` and ``brl_cmd``, the arcs through
the hardened unit had the same delay at BC as at WC (272 ps), although the
unit's BC model differs from its WC model. The top-level BC figures of a
hardened unit therefore cannot be trusted until the timer is shown to take
each corner's model. The trial then stopped in macro placement (MPL-0005),
because a pin of the hardened unit on M6 could not be aligned with the top
level's track grid. The unit's pins were placed on M4 to M7 by the pin-ring
settings, and a hardened unit needs its pins on the grid that the top level
routes on.

Floorplan
~~~~~~~~~

The floorplan is set by utilization, with 40% of the core for cells and
macros and a placement density of 0.60. The macros of ``brl_lpm_pipe`` are
placed by a script (see "Floorplan of the route pipe"), and those of the other
units by the flow's macro placer. Both keep a halo of 6 um
at the sides of each macro and 3 um above and below, so macros side by side
are 12 um apart. Rows stop 2 um short of a macro, which leaves 8 um of rows
(148 sites across) in each gap between side-by-side macros. The smaller halo
above and below lets the 84 um tall result FIFO macro of ``brl_key`` fit in
the 91 um core that its cells give it. We need these channels because the repair after global placement
puts buffers along long wires, and many of them land over macros. Detailed
placement looks for a site only within 500 sites and 100 rows (27 um) of where
a cell was put. No macro is wider than 33 um, so with the channels any point
over a macro is at most 19 um from a row.

With a halo of 2 um the macros touched, and most of the macro area lay beyond
that reach. With the 6 um halo and the macro placer, the placement of
``brl_lpm_pipe`` on the release sources (84 macros on a die of 0.97 mm)
legalized at the default reach in about 3 minutes, with
no cell over a macro. Repair inserted 30,926 buffers, and 9,824 of them and
7,115 other cells were placed in the channels. The table compares a halo of 2 um with one of 6 um all round
after the flow's floorplan step. The die does not change, because utilization
sets it. Row area between macros counts the row sites that have a macro within
30 um on both sides, left and right or above and below.

=================  ======  ======  =================  =========  ================  ===========
Unit               Macros  Die     Macro area beyond             Row area between
                                   27 um of a row                macros
                                   halo 2 um          halo 6 um  halo 2 um         halo 6 um
=================  ======  ======  =================  =========  ================  ===========
``brl_lpm_pipe``   84      968 um  190,366 um² (74%)  0          6,061 um²         106,755 um²
``brl_acl_probe``  48      754 um  86,860 um² (65%)   0          1,870 um²         39,375 um²
``brl_alloc``      9       345 um  646 um² (5%)       0          316 um²           4,894 um²
=================  ======  ======  =================  =========  ================  ===========

These figures come from the flow's floorplan and place steps run alone on
``syn/config.mk`` with one or two threads, not from a whole ``make pnr``. The
2 um figures of ``brl_lpm_pipe`` come from earlier sources with the same
macros. With the 6 um halo the floorplan step took 16 minutes for
``brl_lpm_pipe`` and 6 minutes for ``brl_alloc``, most of it in macro
placement, and macro placement took 9 minutes for ``brl_acl_probe``.

Ports and constraints
~~~~~~~~~~~~~~~~~~~~~

Every unit gets the flow's default core margin of 1 um, and its pins go on
the die edge, on two layers each way (M4 and M6 on the left and right edges,
M5 and M7 on the top and bottom) at one-track spacing. On a 91 um square die
``place_pins`` finds 13,032 pin slots with this setting and 3,728 with the
flow's default of one layer each way at two-track spacing, so the setting
gives about 36 pins per um of die edge and the default about 10. We keep it
for ``brl_lpm_upd``, whose 5,370 port bits would need a die of about 130 um
with the default, where its cells give a core of about 90 um.

==================  =========  ===========  =========================================
Unit                Port bits  Perimeter    Perimeter of the core that sizes the die
                               the pins
                               need
==================  =========  ===========  =========================================
``brl_acl_probe``   3,963      110 um       about 3,000 um, set by its 48 macros
``brl_acl_upd``     4,055      113 um       about 500 um (124 um a side)
``brl_lpm_upd``     5,370      149 um       about 360 um (90 um a side)
==================  =========  ===========  =========================================

The port bits are those of the small build (see "Engine and probe boundary"
for the count), and the needed perimeter is at 36 pins per um. Both ACL units
would fit even the default setting. The core sides follow from the cell and
macro area at 40% utilization.

Note that the smaller engine no longer fits its own macro. The flow's
floorplan step, run on the netlist of ``make synth BUILD=small
UNIT=brl_acl_upd``, makes a core of 125 um a side and stops with IFP-0002,
because the 2048x39 macro of the written-bucket list is 166.6 um tall. The
old engine, with the stash, had the cells for a larger core. The floorplan
needs a lower utilization for this unit, or the list a macro of another
shape, and neither has been tried.

``brl_slot_arb`` has only the valids and grants as ports,
because the access words go from the engines straight to the banks.

Each port has a maximum and a minimum delay against the 400 MHz clock. The
flops on the far side of a port hang off the same chip clock tree as ours, so
their clock arrives about as late as ours does. We model them as a virtual
clock at the insertion delay of our own tree. After clock-tree synthesis, and
before the flow repairs timing, ``syn/insertion.tcl`` finds the register whose
clock arrives at the median of the unit's registers at WC and references
every port delay to its clock pin. Before that the clock is ideal and the
reference adds nothing. In ``brl_slot_arb``, for example, the clock reaches
that pin at 90.7 ps at WC and 57.6 ps at BC.

The reference pin gives each corner its own insertion delay, and it moves
with the tree as routing changes it. A virtual clock with a fixed latency
cannot do this in this flow, because one SDC serves both corners and a clock
latency has one value for each of early and late. Given as a range from the
BC to the WC figure, it cost ``brl_key`` 760 hold endpoints (about 94 ps
each, the difference between the corners) and ``brl_cmd`` 692, and the
repair after clock-tree synthesis stopped at the flow's buffer limit in both.
Note that a port budget is still off by the skew between the median register
and the flop behind the port, which the median keeps small.

A path between two units is split into a share for the sender after its
clock edge, one for the wire, and one for the receiver before its capture,
which together take the period less the setup uncertainty (2,450 ps). The
sender's output delay is the wire plus the receiver's share, and the
receiver's input delay is the sender's share plus the wire. Units that each
meet their budgets therefore meet the path between them. A port's boundary
follows from its name, which starts with the unit that drives it.

==============================  ===================  ===================  ===============================
Boundary                        Input delay,         Output delay,        Ports
                                maximum              maximum
==============================  ===================  ===================  ===============================
Block                           1,000 ps             1,000 ps             every port of ``brl_top`` and
                                                                          ``brl_tm_top``, and the block's
                                                                          own ports on a unit alone
Between two units               1,100 ps             1,650 ps             all others
Arbiter, in ``brl_slot_arb``    900 ps               1,100 ps             every other port of the
                                                                          arbiter
Arbiter, in its neighbours      1,650 ps             1,850 ps             the other valids, grants,
                                                                          use bits and strobes named
                                                                          ``arb_*`` or ``*_arb_*``
Key intake, in ``brl_key``      500 ps               800 ps               ``arb_key_bubble``,
                                                                          ``key_arb_intake_busy``,
                                                                          ``key_lpmupd_walk_ready``
Key intake, at its ends         1,950 ps             2,250 ps             the same ports of
                                                                          ``brl_slot_arb`` and
                                                                          ``brl_lpm_upd``
Pipe intake                     450 ps               2,300 ps             ``key_pipe_intake``, in
                                                                          ``brl_key`` and
                                                                          ``brl_lpm_pipe``
ACL read-back, in the probe     600 ps               1,250 ps             ``aclupd_probe_tuple``,
                                                                          ``probe_aclupd_mask``,
                                                                          ``probe_aclupd_stash_*``
ACL read-back, in the engine    1,500 ps             2,150 ps             the same ports of
                                                                          ``brl_acl_upd``
Default action                  550 ps               2,200 ps             ``cmd_default_action``, in
                                                                          ``brl_acl_probe`` and
                                                                          ``brl_cmd``
==============================  ===================  ===================  ===============================

Between two units the sender gets 800 ps, the wire 300 ps and the receiver
1,350 ps. The arbiter's grants are combinational from the engines' valids and
the pipes' use bits, so a path through it is split four ways: 600 ps in the
sender, 300 ps of wire on each side, 450 ps in ``brl_slot_arb`` and 800 ps in
the receiver. The access words that go with the valids (``lpmupd_arb_node``
into ``arb_pipe_node``, for example) carry the arb word in their names but
run from the engine straight to the bank, so they keep the unit row. The
block ports keep the block's own budget of 1,000 ps outside on each side.

The ACL read-back leaves ``brl_acl_upd``'s command register on
``aclupd_probe_tuple``, goes through the probe's mask and stash muxes and
comes back into the engine's compares in the same clock. With the unit row on
both of the probe's ports, its mux had 2,500 - 50 - 1,100 - 1,650 = -300 ps.
The path is split five ways instead: 300 ps in the engine up to the tuple
port, 300 ps of wire, 600 ps in the probe, 300 ps of wire and 950 ps in the
engine after the read-back ports. Each side's delay is the other side's share
plus the wires. For example, the probe's output delay of 1,250 ps on
``probe_aclupd_mask`` is the wire and the engine's 950 ps, and the engine's
input delay of 1,500 ps on the same port is its own 300 ps, both wires and
the probe's 600 ps.

On a miss the probe puts ``brl_cmd``'s default action on
``probe_pipe_result`` through two gates, so the default action runs from a
register of ``brl_cmd`` through the probe to the merge register of
``brl_lpm_pipe``. It gets 250 ps in ``brl_cmd``, 300 ps of wire, 250 ps in the
probe and 300 ps of wire, which leaves the pipe the 1,350 ps of the unit row.

The request intake is combinational in ``brl_key``. The arbiter's forced
bubble (``arb_key_bubble``) clears ``req_ready``, and the accept that follows
leaves on ``key_arb_intake_busy`` and, inverted, on ``key_lpmupd_walk_ready``.
``brl_slot_arb`` takes the busy into its run counter and next bubble, and
``brl_lpm_upd`` takes the walk ready into its state register. The arbiter's
bubble flop is therefore the only register in the loop between the two
units. The arbiter rows on both of ``brl_key``'s ports would leave it
2,450 - 1,650 - 1,850 = -1,050 ps between them, so the path from the bubble
flop gets 200 ps in the arbiter after the clock, 300 ps of wire, 1,150 ps in
``brl_key``, 300 ps of wire and 500 ps in the unit that captures it. ``req_valid`` reaches the same two outputs from the block row with 650 ps
left in ``brl_key``, and the bubble reaches ``req_ready`` with 950 ps. The
bubble strobe to ``brl_cmd`` leaves the same flop and keeps the arbiter rows,
which only give ``brl_cmd`` less time than it could have.

The pipe's root-bank use bit (``pipe_arb_root_use``) is two gates from
``brl_key``'s intake register, so the arbiter path of that bit starts in
``brl_key``. The 600 ps that the arbiter rows give the pipe as the sender must
then hold ``brl_key``'s flop, the wire and the two gates, and the intake ports
take 150 ps in ``brl_key`` and 150 ps in the pipe. The other use bits leave
flops of the pipe.

The bubble flop reaches ``arb_key_bubble`` with 83 ps of its 200 ps to spare
in ``make synth BUILD=small UNIT=brl_slot_arb`` and with 43.4 ps at WC in the
routed layout of ``make pnr BUILD=small UNIT=brl_slot_arb``. In ``make synth
BUILD=small UNIT=brl_key`` the least time that the budgets leave between two
ports is 350 ps (``pipe_key_result_valid`` to ``res_valid``), and the intake
register reaches ``key_pipe_intake`` with 28 ps of its 150 ps to spare. In
the routed layout of ``make pnr BUILD=small UNIT=brl_key`` that margin is
8.8 ps at WC, the unit's worst setup path.

Barite-TM adds four rows of its own for the paths that pass through one of
its units (Barite-TM microarchitecture, "Area and timing"). No two rows share
an input or an output delay, because the budget check tells a port's row by
the delays that the timer read.

A unit alone keeps the block row on the ports that its block exposes, for
example ``req_*`` on ``brl_key`` or ``out_t*`` on ``brl_tm_egress``. The
exception is ``xoff``, which ``brl_tm_admit`` drives to ``brl_tm_csr`` as well
as out of the block. It stays on the unit row, whose delays are the tighter
ones for both setup and hold.

======================  ===========  ==============================================
Constraint              Value        Reason
======================  ===========  ==============================================
Clock period            2,500 ps     400 MHz
Input delay, maximum    see above    the sender's share and the wire
Input delay, minimum    40 ps        clock-to-output of a platform flop at BC
Output delay, maximum   see above    the wire and the receiver's share
Output delay, minimum   0 ps         at the block ports
Output delay, minimum   -20 ps       at unit ports, so that with the 20 ps of hold
                                     uncertainty the sender holds its data the
                                     40 ps after the edge that the receiver assumes
Port delay reference    measured     clock pin of the register at the median
                                     clock arrival of the unit's tree at WC
Setup uncertainty       50 ps        jitter and on-chip variation
Hold uncertainty        20 ps        on-chip variation only
Hold repair margin      20 ps        routed BC hold can end below the repair's view
``rst_n`` of a block    false path   reaches only the reset synchronizer, which
top                                  times its own release
======================  ===========  ==============================================

A hold check launches and captures on the same clock edge, so jitter does not
apply to it, and once the clock is propagated the skew of the tree is in the
timing. The 20 ps of hold uncertainty covers on-chip variation, because the
platform has no derate tables. Note that a hold uncertainty of 50 ps makes each
enabled flop fail hold through its own feedback mux (clock-to-output plus one
gate is about 50 ps at BC), which is why ``brl_cmd`` ran out of hold buffers
with it. A unit laid out alone takes its ``rst_n`` from a flop of the
synchronizer, and the recovery and removal checks of its flops then stay in.

The slow corner (WC) sets the setup figures, and both corners are checked for
hold. The budgets let a unit close alone, and the whole-build run then checks
every path between units with real wires and clocks.

Sign-off
~~~~~~~~

A unit passes when every net is routed, the router reports no DRC violation
and no setup or hold slack is negative at either corner. ``syn/signoff.sh``
prints one line per unit from the flow's reports (cells, macros, hardened
blocks, area, worst setup and hold slack at WC and BC, DRC count, ports, the
peak memory of the largest process and the wall time of the run) and fails a
unit with a missing report, figure or unparsed line. After ``brl_top`` it
prints a line for the whole build, with the cells and macros of the top level
and the hardened units together, the worst slack of any of those runs, the
largest peak memory and the sum of the wall times, and then the worst path
between two units at each corner. The slack figures come from the extracted wires of the
routed design (``6_final.spef``). The results are in the README under
"Measured results".

Layout buffers count in the cells of a unit. In ``brl_alloc`` the hold repair
added 909 of them, most at the inputs of its macros, whose clock arrives late
at BC.

Floorplan of the route pipe
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``brl_lpm_pipe`` places its 86 macros by script
(``syn/brl_lpm_pipe_macros.tcl``, read through the flow's
``MACRO_PLACEMENT_TCL`` only when ``UNIT`` is ``brl_lpm_pipe``), and the
macro placer has nothing left to place. The script takes the core area from
the floorplan, the macro sizes from their LEFs and the halo from
``MACRO_PLACE_HALO``, so it follows any change of utilization or build.

Each bank is placed as one block of its tiles, in the rows and columns that
``brl_ram_1rw`` gives it. The blocks follow the lookup: root table, levels 0 to
15, then the result lanes side by side. They fill columns of the core height,
the first running down from the top edge, the next up from the bottom edge,
and so on, so the chain snakes across the core and each bank stands next to
the bank that addresses it. The spare width is shared out as equal channels
after each column, where the logic of the banks on either side is placed. For
the small build this gives these columns:

======  ==========================================  =================
Column  Banks, in lookup order                      Direction
======  ==========================================  =================
0       root table, L0, L1, L2                      down
1       L3, L4                                      up
2       L5, L6                                      down
3       L7, L8, L9                                  up
4       L10, L11, L12                               down
5       L13, L14, L15                               up
6       result lanes 0 to 3                         down
======  ==========================================  =================

We worked these columns out from the macro sizes in the LEFs and the halo,
for a core of about 811 um (40% utilization), and the unit has not been laid
out with them. Column 0 is 809 um tall, so a slightly smaller core moves L2
into column 1, which the script does by itself. The host ways take 136 um at
the left edge, the columns are 65 um wide (the result lanes 129 um), and
about 20 um of channel is left after each column.

We place the banks this way because of the paths that cross between them.
Every path that reaches a macro now starts at the bank's own input registers,
and the only wire of any length is the one into those registers: from the
macro outputs of level L through the child count into the address and enable
registers of level L+1, from the root table's output into those of level 0,
and from the level-15 search into the registered best match and the result
bank's inputs. With the chain in order, each of these joins a bank to its
neighbour, less than the height of one column apart. The result lanes follow
level 15, and the merge into the result register sits beside them.

The two host ways stand one above the other at the left edge, way 0 level
with the top of column 0. Their addresses come from the host hash beside the
root table, and their compare ends in the search register of level 0, so both
paths run to the top of the first column. Each way's tile registers sit
beside its macros, and the compare reads only those registers, so the wire
from the ways to level 0 is a register-to-register path of one clock with
about 1 ns of logic in it.

The script checks that every macro belongs to a known bank and that the
blocks fit the core, and it stops the flow with an error otherwise. We ran the
flow's floorplan step alone on the netlist of ``make synth BUILD=small
UNIT=brl_lpm_pipe`` with the earlier depths of L0, L1 (512 words) and L15
(1,024), which have 84 macros. The script placed them all as described, the
macro placer found every macro fixed, and the step took 7 minutes. The step
has not been run with the present depths. The power grid
step then warns that it skips vias between M4 and M5 at macro edges
(PDN-0110), which we have not looked into. A whole layout of the new design
has not been run.

The release layout that this replaces took the macros from the flow's macro
placer, which spread the 24 host-way macros across a die of about 1 mm. The
host buckets were then compared on the way outputs, and the net from a macro
output stayed unbuffered because the macro's Liberty gives a flat 218 ps into
any load. The worst path ran from a host-way macro to the level-0 best-match
register (-2,500 ps at WC after clock-tree synthesis), and the host read data
of the route engine, the host write data, the route engine's node read data
and a result-lane chip enable missed by 2,152, 885, 619 and 220 ps. The
design review table lists this fault with its fix.

The first runs of ``brl_acl_upd`` and ``brl_acl_probe`` were stopped in global
routing and in placement, because a layout of either takes longer than the
time it had beside the others. The README gives the best figures of their
runs.

Test plan
---------

``make coverage`` runs the CI unit and top-level tests of the small build with
Verilator line and branch coverage and the cover properties of the bound
checkers, then merges the data of all tests. It passes when at least 90% of
the lines and 90% of the branches of the RTL (the files in ``rtl/``) are hit,
and each cover point below is hit at least once. A test that fails or writes
no coverage data fails the target too. Each exclusion from the line and branch
figures is listed in ``dv/coverage_waivers.txt`` with its reason, and we
exclude only code that no legal input can reach (the default arm of a case
that already lists all states, for example) or that does not run in
simulation. A waiver gives a piece of the excluded source line, or a function
header to exclude the whole function. The constant functions that build the
hash matrices and pick the macro shapes are excluded this way, because they
run only at elaboration.

CI does not build the small tests twice. ``make test-builds
COVERAGE_BUILD=small`` compiles the small build's tests with the coverage
flags, and ``make coverage COVERAGE_FROM=build/small`` merges the data of that
run. In this form the target also fails when a test of that run neither passed
nor is listed as a known issue, or when a data file is older than its test
binary. CI runs the small build's tests at seed 17 too, on the same compile,
and that run keeps its data apart (``logs/seed17/``), so the figures come from
seed 11 alone.

The cover points are the named ``cover property`` statements of the checkers
in ``dv/sva``. The script prints each of them with its hit count. A cover point
missing from the table below, a row without its cover property and an unnamed
cover property each fail the target. A command cover point is hit when a
completion of that opcode and status is transferred. The pairs of opcode and
status that the interface specification rules out ("Commands") have no cover
point.

=====================================  =====================  ==============================================
Cover point                            Checker                Hit when
=====================================  =====================  ==============================================
``cov_route_add_ok``                   ``brl_cmd_chk``        route add completes ok
``cov_route_add_table_full``           ``brl_cmd_chk``        route add completes table full
``cov_route_add_duplicate``            ``brl_cmd_chk``        route add completes duplicate
``cov_route_add_invalid``              ``brl_cmd_chk``        route add completes invalid
``cov_route_del_ok``                   ``brl_cmd_chk``        route delete completes ok
``cov_route_del_not_found``            ``brl_cmd_chk``        route delete completes not found
``cov_route_del_invalid``              ``brl_cmd_chk``        route delete completes invalid
``cov_acl_add_ok``                     ``brl_cmd_chk``        ACL stage add completes ok
``cov_acl_add_table_full``             ``brl_cmd_chk``        ACL stage add completes table full
``cov_acl_add_duplicate``              ``brl_cmd_chk``        ACL stage add completes duplicate
``cov_acl_add_invalid``                ``brl_cmd_chk``        ACL stage add completes invalid
``cov_acl_del_ok``                     ``brl_cmd_chk``        ACL stage delete completes ok
``cov_acl_del_not_found``              ``brl_cmd_chk``        ACL stage delete completes not found
``cov_acl_del_invalid``                ``brl_cmd_chk``        ACL stage delete completes invalid
``cov_acl_commit_ok``                  ``brl_cmd_chk``        ACL commit completes ok
``cov_acl_commit_invalid``             ``brl_cmd_chk``        ACL commit completes invalid (extra beats)
``cov_len_0``                          ``brl_lpm_upd_chk``    a route command of length 0 completes
``cov_len_1_to_4``                     ``brl_lpm_upd_chk``    a route command of length 1 to 4 completes
``cov_len_level_boundary``             ``brl_lpm_upd_chk``    a route command of length 8, 12, ... 60 (last
                                                              position of a level) completes
``cov_len_32``                         ``brl_lpm_upd_chk``    an IPv4 route command of length 32 completes
``cov_len_64``                         ``brl_lpm_upd_chk``    an IPv6 route command of length 64 completes
``cov_len_128``                        ``brl_lpm_upd_chk``    a host route command completes
``cov_collapse_one``                   ``brl_lpm_upd_chk``    a delete removes exactly one empty node
``cov_collapse_several``               ``brl_lpm_upd_chk``    a delete removes two or more nodes
``cov_host_cuckoo_move``               ``brl_lpm_upd_chk``    a host route add moves an entry
``cov_delete_uses_reserve``            ``brl_alloc_chk``      a delete is given a reserve block
``cov_alloc_waits_quarantine``         ``brl_alloc_chk``      an allocation waits for the quarantine
``cov_merge_left``                     ``brl_alloc_chk``      a release joins a free run on its left
``cov_merge_right``                    ``brl_alloc_chk``      a release joins a free run on its right
``cov_merge_both``                     ``brl_alloc_chk``      a release joins free runs on both sides
``cov_page_whole_again``               ``brl_alloc_chk``      a release leaves its page wholly free
``cov_out_of_memory``                  ``brl_alloc_chk``      an allocation answers out-of-memory
``cov_reserve_refill``                 ``brl_alloc_chk``      an array leaving quarantine refills the
                                                              reserve
``cov_insert_free_slot``               ``brl_acl_upd_chk``    an add takes a free slot of a bucket
``cov_insert_displace_1``              ``brl_acl_upd_chk``    an add places its rule after one move
``cov_insert_displace_8``              ``brl_acl_upd_chk``    an add places its rule after eight moves
``cov_insert_stash``                   ``brl_acl_upd_chk``    an add places its rule in the stash
``cov_table_full``                     ``brl_acl_upd_chk``    an add finds no path and a full stash
``cov_commit_during_displacement``     ``brl_acl_upd_chk``    an ACL commit waits behind a displacement
``cov_cleanup_list``                   ``brl_acl_upd_chk``    cleanup runs from the written-bucket list
``cov_cleanup_sweep``                  ``brl_acl_upd_chk``    cleanup sweeps the touched tuples
``cov_stash_match``                    ``brl_acl_probe_chk``  a lookup matches a stash entry
``cov_bucket_match_way0``              ``brl_acl_probe_chk``  a lookup matches an entry of way 0
``cov_bucket_match_way1``              ``brl_acl_probe_chk``  a lookup matches an entry of way 1
``cov_version_filtered``               ``brl_acl_probe_chk``  an entry with an equal key is not live in the
                                                              lookup's version
``cov_tuple_tie``                      ``brl_acl_probe_chk``  two tuples match with equal priority
``cov_forced_bubble``                  ``brl_slot_arb_chk``   the arbiter forces an intake bubble
``cov_result_fifo_full_backpressure``  ``brl_key_chk``        the result FIFO is full with ``res_ready`` low
``cov_reset_mid_traffic``              ``brl_key_chk``        reset is asserted with lookups in flight
``cov_key_fifo_pairs``                 ``brl_key_fifo_chk``   four or more entry pairs wait in the RAM part of
                                                              the result FIFO
``cov_key_fifo_full``                  ``brl_key_fifo_chk``   the result FIFO is full
``cov_host_hit_v6``                    ``brl_lpm_pipe_chk``   an IPv6 lookup hits a host route
``cov_walk_host``                      ``brl_lpm_pipe_chk``   a walk of length 128 reads both host buckets
``cov_res_lane_3``                     ``brl_lpm_pipe_chk``   a best match sits in lane 3 of its result word
``cov_live_rule_checked``              ``brl_acl_move_chk``   a lookup is checked against the one watched rule
                                                              while that rule is live in its version
=====================================  =====================  ==============================================

Checkers and reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers' ownership and bank-copy properties use associative arrays, so
they run in simulation only. The reset checks of the checkers and of the
testbench start at the second rising edge of a reset, because in simulation a
reset that is already low at time 0 reaches the flops behind the reset
synchronizer only at the first rising edge.

The model answers an ACL lookup by a scan over all rules of the version, in
order of priority and then tuple, and the first match wins. To keep that scan
cheap at 16K rules, the model masks the lookup once per tuple and keeps a
64-bit fold of each rule's masked key. A rule then costs one word compare
unless its fold agrees, and only then is the whole key compared.

The model accepts a table full from a route add while the free words of a
bank could all lie in runs shorter than the array. That bound is weak for
arrays of two or more granules, and the model checks only the first 200 such
answers.

In ``make test`` each result is compared with the model. The long tests of
``make perf`` compare only every 64th result while updates stream, and every
result of their probe passes. ``route_flap`` and ``rotated_fill`` compare all
results, and ``+SAMPLE=n`` sets another period. The scoreboard still checks the
tag, order and latency of each result, and all checker properties run in full
in every test. The summary line of a test gives the number of results compared
with the model and, where sampling left some out, how many.

``unit_lpm_upd`` crowds 40 host routes into four buckets per way (32 slots) to
force cuckoo moves. In ``make test`` at seeds 1 to 30, such a set made no move
at seeds 17, 23 and 26, because the search missed the few adds that needed one
near the end. The bench therefore draws the set again, up to four times, until
an add makes a move.

Testbench sampling and builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The drivers take a beat at the rising edge and drive the next one at the
falling edge, and the scoreboard samples the ports at the same rising edge.
The simulator can run these blocks in any order within the edge, so a test
never compares a count that the scoreboard keeps with one that a driver keeps
at the edge where both move. The command driver numbers each packet itself
when it takes the last beat, and its send task returns that number, or 0 for a
packet that a reset cut. The numbering is the scoreboard's (the first command
is 1, and a reset does not restart it). The testbench compares the two counts
at each falling edge, where both have settled, and fails the test at the first
difference. The lookup driver counts accepted requests in the same way. A test
waits for its commands by comparing the scoreboard's completed sequence
number with the number that the driver returned, which can make the wait one
clock late but never early.

``make test`` keeps a build while its inputs are unchanged, and a new seed
costs no compile. Beside each build the script writes a stamp, which is a hash
of the Verilator command line with its defines, the C++ optimization levels,
the Verilator and compiler versions, and the content of each file that the
compile read. That file list is the one Verilator writes into
``V<top>__verFiles.dat``, and it contains the ``.f`` lists and all included
files. The next call computes the stamp again and runs the old binary only when
both agree. A failed build is not kept. When a source file changes while
Verilator runs, no stamp is written, because the binary may hold either version
of the file, and the next call builds again. ``REBUILD=1`` forces a fresh
build.

Updates meeting lookups
~~~~~~~~~~~~~~~~~~~~~~~

The ``race_*`` tests offer a lookup in every clock, and each one looks up only
the few entries that its commands change. Each command therefore meets lookups
of its entries at every pipeline stage. The model alone accepts, for each
result, any table between the lookup's first and last command in flight, so a
result that flips back to the old table after an earlier one showed the new
table would pass. The scoreboard's order check catches that, and it is on in
all tests (``+NO_ORDER_CHECK`` turns it off). Because each command takes effect
at one clock, a result must fit a table at least as new as the one the result
before it fitted, for the route fields and the ACL fields separately. The check
assigns each result the oldest table it fits, which never rejects a legal
sequence.

Some race tests aim keys at chosen buckets. Because the host and ACL bucket
hashes are affine over GF(2), the test solves for the key bits that take a
random key to the bucket pair it wants, calling ``host_hash`` and ``acl_hash``
of ``brl_pkg``. This steers the stimulus only, and expected values still come
from the model. Keys spread over two buckets of each way have 16 host slots, or
8 ACL slots and the 4-entry stash, so a few more keys than that force moves,
fill the stash and end in table full. The interface specification promises no
table full at or below the rated capacity for keys that hash like random keys,
and keys aimed this way can break that at any load, so these tests allow it.

Two buckets per way cannot give a long chain, because the search does not
return to a bucket that is already on its path in that way, nor to the other
home bucket, so a path over them ends after two moves. To reach the bound of
8, ``race_acl_chain`` and ``race_reset_mid`` aim rules at a line of buckets
that alternate between the ways. Each bucket of the line but the last holds
two rules whose other bucket is the next one along, so a search from the first
bucket can only walk the whole line, and the last bucket has room. The test
fills the last bucket with four blockers before it adds the line from the far
end back, so that each rule lands in the nearer of its buckets (an add takes
the bucket with more free slots), and then deletes the blockers. A second line
starts at the other home bucket, because the search starts in either one at
random. Each line takes two chains before its end is full.

=========================  ==================================================================
Test                       Race
=========================  ==================================================================
``race_route_flap``        One prefix added, deleted and added again back to back, with
                           duplicate adds and repeated deletes among them. The prefixes are a
                           /32 under a /24 that comes and goes, a /16 whose delete collapses
                           two levels, an IPv6 /64, the /0, and a VRF whose /0 and only /8
                           meet at its root entry.
``race_route_collapse``    Deep IPv4 and IPv6 chains deleted and the same shapes added at once
                           in another VRF, so that freed arrays are taken again when their
                           quarantine ends, and a child array that shrinks and grows under
                           lookups of both siblings.
``race_route_oom``         The node bank of levels 8 to 15 with the fewest words (level 15 in
                           the small build, level 8 in the large) filled with IPv6 routes of
                           one VRF, 16 under each parent, until a route that needs one word
                           there is refused. Every add is predicted from the model and
                           ``LARGEST_CLASS``. Then deletes of routes whose parent has no other
                           child each free one word, with an add right behind that needs one
                           and must succeed.
``race_host_trie``         A /64 and a /128 of one address added and deleted in all six
                           orders, alone, under a /0 and under a /48, and a host route that an
                           IPv4 lookup normalizes to.
``race_host_moves``        22 host routes aimed at 16 slots, so that adds move routes or are
                           refused, with the /64 above them added and deleted from time to
                           time.
``race_acl_stash``         Rules aimed at 8 slots and the stash of an IPv4 tuple and then an
                           IPv6 tuple. A commit behind each displacing add, stash rules staged
                           for delete while an add finds no room, freed stash entries taken
                           again, rules staged for delete that later adds move, a replace,
                           and the emptied tuple taking a new mask.
``race_acl_versions``      A rule added and deleted before its commit, deleted and added again,
                           four staged steps on one key, commits with nothing staged and back
                           to back, and a tuple emptied and given a new mask.
``race_acl_swap``          One key with a low rule that stays and a high rule that moves to
                           another tuple at each commit, in batches of filler changes that
                           make cleanup run long. A lookup that sees neither high rule returns
                           the low one, which neither version gives.
``race_acl_tie``           Equal priorities (0) in tuple 0, a low tuple, a high tuple and the
                           last tuple, with the rules of the low and high tuples aimed into
                           their stash.
``race_vrf``               The same routes and rules in VRF 0 and the last VRF with different
                           results, each VRF emptied and refilled under lookups of both. Where
                           the build has a VRF whose host route or rule for the same key lands
                           in a bucket that VRF 0 lookups read, it is placed there too.
``race_mixed``             Route and ACL commands on the same lookup keys in random order, so
                           that both engines compete for idle slots.
``race_reset_mid``         Reset asserted half way through an 8-move displacement chain, while
                           ``STATUS`` shows an ACL cleanup running, and at 50, 70 and 90% of a
                           deep IPv6 route add. After each reset the command, lookup and both
                           register ports are driven in the first clock, and the table is
                           built again and checked.
``race_default_action``    40 ``CONTROL`` writes of a new default action while lookups that
                           miss all rules stream. A result that left before the write's first
                           channel was taken must carry the old action, a lookup requested
                           after its response the new one, and a lookup in flight across it
                           either.
``race_acl_sweep``         A batch of more than 2,048 stage writes over all tuples of the
                           small build (8), so that cleanup sweeps them, with live, deleted
                           and replaced rules looked up during the sweep.
``race_acl_chain``         Lines of 1 to 8 links in tuples 0 to 7 and adds aimed at each
                           line's home pair, so that the first two adds from either home
                           bucket move all rules of the line, later ones reach the stash, and
                           then table full follows.
=========================  ==================================================================

The route tests end by comparing the route counters and ``FREE_WORDS`` with
the model's live arrays, and the ACL tests by comparing ``ACL_V0`` and
``ACL_V1``. Coverage runs of seed 11 on the small build (``make test
COVERAGE=1``) give these hits:

===========================  ===================================  =====
Test                         Cover point                          Hits
===========================  ===================================  =====
``race_host_moves``          ``cov_host_cuckoo_move``             26
``race_acl_stash``           ``cov_insert_stash``                 16
``race_acl_stash``           ``cov_stash_match``                  1,624
``race_acl_tie``             ``cov_tuple_tie``                    3,184
``race_acl_chain``           ``cov_insert_displace_8``            4
``race_acl_chain``           ``cov_insert_stash``                 32
``race_reset_mid``           ``cov_insert_displace_8``            3
``race_acl_sweep``           ``cov_cleanup_sweep``                1
===========================  ===================================  =====

No race test hits ``cov_commit_during_displacement``, because
``race_acl_chain`` sends each commit only after the add has completed. The
ports do not show whether a reset of ``race_reset_mid`` cut its route add in
the walk or in the writes.

Because the chain length of an add is not visible at the ports,
``race_acl_chain`` reads it from command clocks, from the last beat of the
stage add to its completion, with a lookup offered in every clock. In ``make
test BUILD=small SEED=11`` the first aimed add into each line took 187, 283,
379, 475, 571, 667, 763 and 859 clocks for lines of 1 to 8 links. Each link
adds 96 clocks, and the 8-link line gave a chain of 8 moves. The longest aimed
add of each line took 346 to 1,242 clocks, 128 more per link. A plain add into
a bucket with room took 47 clocks. The large build gave the same figures. Each
line held 8 of its 10 aimed adds, which is two chains from each home bucket and
the 4-entry stash, and answered table full to the rest.

In the same run ``race_acl_sweep`` staged 2,149 writes over 8 tuples, and
``STATUS`` bit 4 stayed set for about 72,800 clocks after the commit. The same
batch in ``make test BUILD=large SEED=11``, where each tuple has four times
the buckets, kept it set for about 269,600 clocks. The cleanup time follows
the bucket count of the touched tuples and not the number of writes, as a
sweep should. The batch of 47 stage deletes behind it, cleaned from the list,
took about 3,000 clocks in both builds.

``race_default_action`` saw 572 of 673 results (small build) and 574 of 675
(large build) in flight across a ``CONTROL`` write. The interface
specification allows either action for those and gives no order between two
results in flight across the same write. The test counts results that show an
older action than the result before them, without failing on them, and
neither run found one. The scoreboard keeps the action of each ``CONTROL``
write from the clock the test starts it, and accepts on an ACL miss any
action held between the lookup's request and its result. Under result
backpressure a lookup can be in flight across several writes.

Reads followed by writes in one bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A macro drives its read data on each enabled clock, writes included, and on a
write it shows the old word of the written address. An engine that reads a
word, writes the same bank in the next clock and only then takes the word it
read gets the wrong word on silicon. The ``race_*`` tests seldom let an engine
do that. Their lookups read the very banks that the commands change, so an
engine rarely finds two free clocks in a row in one bank.

The ``hazard_*`` tests mix the lookups of the changed entries with as many
lookups that read no node, result or host bank. These are IPv4 lookups in a
VRF without routes, and in the small build also lookups of out-of-range VRFs,
which read no bank at all. In some phases the tests also hold the result port
off, so that intake idles for runs of clocks and the ACL banks come free as
well. A lookup is offered in every clock throughout, and the scoreboard checks
each result.

=====================  ======================================================================
Test                   Engine work
=====================  ======================================================================
``hazard_route_copy``  In four VRFs, one level-4 node with a result array of 30 slots (/17
                       to /20) and a child array of 16 words (/24s), and a /28 and a /32
                       under four of the /24s. The routes are added in random order and then
                       added and deleted at random 1,200 times, with half of the deletes
                       followed at once by an add of the same prefix, so each command copies
                       an array of up to 30 slots or 16 words. Two VRFs are then emptied,
                       which collapses their nodes up to the root, and half of one is added
                       back.
``hazard_host_moves``  20 host routes aimed at two buckets of each way (16 slots) under a
                       /64. Each of 300 rounds tops the buckets up to 16 routes and deletes a
                       route that shares no bucket with the next add, so that the add finds
                       its home buckets full and must move routes to reach the free slot. Two
                       routes of those home buckets are deleted right behind it (the add may
                       just have moved them), and two adds fill the buckets again. The /64 is
                       deleted and added from time to time.
``hazard_acl_moves``   24 rules aimed at two buckets of each way (8 slots and the 4-entry
                       stash), in an IPv4 tuple and then an IPv6 tuple, in 200 rounds of the
                       same shape as the host test, with a commit after each step because a
                       deleted rule leaves its slot only then. The commit right behind each
                       add waits on the port while the add moves rules. Then 25 batches of
                       random adds and deletes over 48 rules of tuple 0, each ending in a
                       commit, give cleanup long lists of buckets to read and write back.
=====================  ======================================================================

Each test ends with a lookup of each of its routes or rules against the model.
The route tests then compare ``FREE_WORDS`` with the model's live arrays,
delete all routes, and expect each bank to read its depth in ``FREE_WORDS``
and 32 in ``LARGEST_CLASS``, which also checks the allocator's own RAMs. The
ACL test compares ``ACL_V0`` and ``ACL_V1``.

The tests cannot show that an engine took two clocks in a row in one bank,
because the bank ports are inside the block. As a measure of the chance it had,
each test prints the clocks in which intake took no lookup, nor in the clock
before, while a command was in flight. Moves can be shown, though. When a host
round starts with all 16 slots held, the only free slot at its add lies outside
the add's home buckets, so an add that answers ok has moved at least one route,
and the test prints how many did. In the ACL test the free slot is outside the
home buckets or in the stash, so such an add has moved a rule or used the
stash.

All three tests passed in ``make test BUILD=small SEED=11 EXTRA_SEEDS=17`` and
in the same run of the large build. Idle pairs counts the clocks described
above, and the last column counts the adds that had to move an entry (host),
or move one or use the stash (ACL), and answered ok.

=====================  =====  ====  ========  ==========  =====================
Test                   Build  Seed  Commands  Idle pairs  Adds that moved
=====================  =====  ====  ========  ==========  =====================
``hazard_route_copy``  small  11    2,046     13,994
``hazard_route_copy``  small  17    2,070     14,503
``hazard_route_copy``  large  11    2,018     13,381
``hazard_route_copy``  large  17    2,040     13,091
``hazard_host_moves``  small  11    1,909     11,017      290 of 300
``hazard_host_moves``  small  17    1,919     11,073      286 of 300
``hazard_host_moves``  large  11    1,940     11,142      268 of 300
``hazard_host_moves``  large  17    1,923     11,132      280 of 300
``hazard_acl_moves``   small  11    4,713     6,621       154 of 199, 154 of 200
``hazard_acl_moves``   small  17    4,673     6,610       160 of 198, 160 of 199
``hazard_acl_moves``   large  11    4,708     7,052       154 of 200, 159 of 199
``hazard_acl_moves``   large  17    4,701     6,880       163 of 200, 160 of 199
=====================  =====  ====  ========  ==========  =====================

Each test took at most 12 s of wall time. The figures in the table were taken
with a behavioural RAM model that did not yet return the old word on a write.
Every top-level test of ``make test`` also passed at seed 11 on both builds
with a RAM model that shows the inverted old word on each write, so in these
tests no engine took a word from the read data in the clock after it wrote
the same bank. With the wrapper that returns the old word on any enabled
access, all three pass at seed 11 on both builds and on the macro grid
(``make test-builds``).

Late reads planted on copies of the engines are described in the Mutants
document under "Late read data probe". The two that take the word a write
returns in a result copy are caught by ``hazard_route_copy`` and by no other
top-level test, but that test also catches them on a RAM model that keeps
read data across writes. No test is therefore yet shown to depend on the word
a write returns.

SRAM macro grid
~~~~~~~~~~~~~~~

Synthesis maps each RAM of more than 4,096 bits to a grid of SRAM macros,
while the other simulations use a plain array. ``make test-macros`` compiles
the small build's testbench with ``BRL_SYNTH_MACROS`` and the macro models of
``dv/macros`` in ``build/small-macros``, so that the tile multiplexers and
macro shapes that synthesis builds carry real traffic. It runs all route,
ACL, race, reset, hazard and meeting (``meet_*``) tests, with
``latency_throughput``, ``cpl_backlog``, ``reg_reads_busy`` and
``cmd_long_packets``.

We picked the tests that make the most macro accesses per second of
simulation. At seed 11 these make over 300,000 per CPU second, where the other
12 CI tests of that time (mostly register and port tests) made under 150,000.
The accesses were counted in one run of the 41 CI tests of that time on the
grid, with a counter bound to ``brl_ram_1rw`` for that run only, and all 41
passed there. The hazard and meeting tests were added later and were not counted. The
hazard tests run on the grid because they give the update engines a read and
a write of one bank in consecutive clocks, and the meeting tests because they
put two requests on one entry.

The compile is most of the cost. In ``make test-builds JOBS=4`` the grid
compile took 504 s beside 510 s (small) and 539 s (large), each at two jobs
on a machine busy with other work, and its tests took 104 s (52 CPU seconds).

Formal proofs
-------------

A harness drives the unit's inputs freely, under only the assumptions given
below, and states its property as immediate assertions, because Yosys takes no
implications or sequences in a proof. The same property is written as
concurrent SVA in a bound checker, so each simulation checks it as well.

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
``brl_acl_move``       A rule live in the version a lookup samples matches   smtbmc (bitwuzla)   bounded, 35 clocks after seven
                       that lookup, from its add completing to its delete,                       warm-up adds
                       moves included
``brl_free_list``      No array that a lookup in flight can still read is    smtbmc (yices)      bounded, 22 clocks from the end
                       set free in its page map or handed out again, and no                      of initialization, and 22
                       array crosses a page                                                      clocks from the warm-up
=====================  ====================================================  ==================  ==============================

The ordering proofs follow one marked item. The solver may set bit 0 of the tag
of any one lookup or command, and the harness counts the items that must leave
before it. The proof shows that the marked item leaves exactly once, at the
clock that count reaches zero, which rules out a lost, duplicated or reordered
item at any position. The k-induction proofs carry helper assertions that tie
the harness counts to the unit's queues. For example, the mark is in one of the
intake register, the pipe stand-in, a head flop, the pair being read, a RAM
pair or the lone entry of ``brl_key_fifo``, and in no other. These helpers name
internal signals and must follow a change to those queues.

The ``brl_key`` harness replaces ``brl_lpm_pipe`` by a stand-in that returns
lookups in order after any number of clocks, which includes the fixed depth of
the real pipe. The ``brl_cmd`` harness answers each engine's commands in the
order it took them, after any number of clocks and with any status. The
``brl_slot_arb`` harness takes the bank use of the pipe from the stage plan of
``brl_pkg``, where a lookup may leave any bank idle, and assumes that a walk
does not read a bank at which the route engine itself waits. The bound 33 + s
is a bubble period, plus s clocks for the bubble to reach the bank, plus one
for the bubble register.

The proofs of the ACL moves and of the free lists use the formal build of
``brl_pkg`` (``BRL_BUILD_FORMAL``). It has four tuples of two buckets per way,
two trie levels, pages of four granules, arrays of up to three node words or
three result slots, and node and result banks of two pages each. Two levels
give a lookup latency of 12 clocks and a quarantine (``QUARANTINE_CLOCKS``)
of 13 clocks, so a freed array comes back within a few dozen clocks. The other
proofs use the small build.

``make formal`` runs each task of the SymbiYosys harnesses in ``dv/formal`` as
a job of its own, two at a time (``FORMAL_JOBS``), each within
``FORMAL_TIMEOUT`` (1,800 s). It prints one line per task and fails when any
task fails, stays undecided, times out or cannot start. On a shared machine
running other builds, ``make formal`` took 11 to 18 minutes in two full runs,
and its longest task (the bounded check of ``brl_acl_move``) 362 to 512 s. In
a CI run beside two layouts, the two ACL move tasks took 658 s and 450 s.

Free lists
~~~~~~~~~~

The ``brl_free_list`` harness runs the real ``brl_alloc`` (with
``brl_alloc_reserve``, ``brl_alloc_bank``, ``brl_alloc_run`` and its RAMs)
against a stand-in for the route engine. The stand-in owns up to two arrays.
It asks for any bank and size, and each array it gets is reserved, then linked
by a commit, then unlinked by a later commit, and freed with quarantine from
the clock after that commit on. An array that was never linked may be freed at
once without quarantine. A commit is one parent word write and may link and
unlink several arrays in one clock. A free of an unlinked array may ask for a
reserve refill.

A lookup enters in every clock except a commit clock, because the commit
write holds the parent's slot. It holds each array that is linked when it
enters, and it can read that array for ``STG_RES_ACC`` clocks, up to its
result read. An array is guarded while it is reserved, linked or unlinked, and
after its free for as long as a lookup holds it. The assertions say that no
write of a page map sets a granule of a guarded array, that no allocation
overlaps a guarded array, and that no allocation crosses a page.

We check the property as a bounded proof from two starting points. An
unbounded proof is out of reach at this size (abc pdr stayed undecided after
several minutes), and the solver time of the bounded check grows by about half
with each clock of depth beyond the first fifteen. Both tasks start from a
state that Yosys simulates before the proof, because the initialization pass
alone would use up the depth.

- ``reset`` starts five clocks before the end of the initialization pass,
  with all choices free, and runs 22 clocks.
- ``warm`` first plays a fixed schedule in simulation. The stand-in reserves a
  three-word array in bank 0, links it, lets two lookups take it, unlinks it
  and frees it in the next clock, which is the tightest case for the
  quarantine. The proof starts a few clocks before that array leaves
  quarantine (the schedule is stretched by two idle clocks to match the
  quarantine of 13 clocks) and runs 22 clocks with all choices free.
- ``reach`` is a cover on the warm start. It must find the freed array handed
  out again, after its last lookup has left, within the same depth (it does so
  at step 20). Without it, a passing ``warm`` task would not show that the
  depth reaches a release.

The route engine's half of the argument, that frees are sent only after the
commit has been performed, is not proved. ``brl_lpm_upd_chk`` checks it in
every simulation.

ACL moves
~~~~~~~~~

The ``brl_acl_move`` harness runs the real ``brl_acl_upd`` and
``brl_acl_probe``, with the bank slots granted as ``brl_slot_arb`` does. All
commands go to tuple 0, one at a time. Each rule matches on the destination
port alone, and its key is three bits wide, so eight rules compete for four
buckets and the stash. In the formal build way 0 hashes the key's parity and
way 1 sees port bit 15 but no lower port bit. Key bit 0 goes to port bits 0
and 1 and moves neither home bucket. Key bit 1 goes to port bits 2 and 15 and
moves only the way-1 bucket, and key bit 2 goes to port bit 15 and moves both
(port bit 15 carries the XOR of key bits 1 and 2). Each pair of home buckets
then holds two rules, and cuckoo paths exist. The solver picks adds, deletes
and commits, when to take each completion, and a lookup in any clock. A
lookup samples the active version, as ``brl_key`` does, or the inactive one,
which shows staged rules before their commit. One key is watched for the
whole trace.

A lookup of the watched key must hit that rule on the probe's result port, in
cycle ``STG_ACL_OUT`` (9 in the formal build), in two cases:

- it sampled the active version, and the rule is live there by the
  completions and commits seen so far
- it sampled the inactive version, and an add of the rule has completed since
  the last commit with no delete of it taken since.

A displacement needs both home buckets of a key to be full, which takes
several adds at about ten clocks each. The script therefore first simulates
seven adds of keys 0 to 6 with no lookups, which leaves one bucket slot free,
and the proof starts two clocks before the seventh add completes. From there a
single further add can need a cuckoo path. The ``reach`` task is a cover on
the same start. It must find the watched rule copied by a cuckoo move while a
checked lookup reads the banks in the clock before or after the copy, within
the depth (it does so at step 27). The harness finds moves at the bank ports.
It follows the bucket slots that hold each rule, and a move is a granted write
that puts a rule already added into a slot that did not hold it. Both
harnesses read the RTL through the small build's file list.

``brl_acl_move_chk`` keeps the property of active-version lookups as
concurrent SVA on the top-level result, so every simulation checks it. The
allocator side of the free-list property is concurrent SVA in
``brl_alloc_chk`` (no granule released or handed out again before its
quarantine ends) and ``brl_lpm_upd_chk`` (frees only after the commit), and
``QUARANTINE_CLOCKS`` exceeds ``STG_RES_ACC`` by construction.
