Barite-LPM interface specification
==================================

Barite-LPM answers one route lookup and one ACL classification per clock. A
lookup request carries a VRF, an address family, a destination and source
address, ports, protocol, DSCP and a tag. Its result carries the next hop of
the longest matching route prefix in that VRF and family, and the rule index
and action of the highest-priority matching ACL rule. Software changes the
route table and the ACL through a command stream and reads status through an
AXI4-Lite port. Everything runs on one clock with one asynchronous active-low
reset.

Build parameters
----------------

Two builds exist and are selected when the RTL is compiled (the ``large`` build
defines ``BRL_BUILD_LARGE``). The build parameters can be read from the
``BUILD0`` and ``BUILD1`` registers.

=============================  ===========  ===========
Parameter                      small        large
=============================  ===========  ===========
VRFs (``NUM_VRF``)             256          4,096
ACL tuples (``NUM_TUPLES``)    8            16
Rated ACL rules per tuple      256          1,024
Rated IPv6 host routes         4,096        65,536
Trie node words                32,768       524,288
Result slots                   32,768       524,288
Result words                   8,192        131,072
Host buckets per way           1,024        16,384
ACL buckets per bank           128          512
Lookup latency (clocks)        40           40
=============================  ===========  ===========

A result word holds four result slots. The IPv6 host routes are kept in two
ways of buckets with four entries each, and every ACL tuple in two banks of
buckets with two entries each, so both tables have twice their rated size in
entries.

The trie node words are split over the 16 levels. Level L holds the nodes that
cover prefix lengths 4L+1 to 4L+4, and after reset ``FREE_WORDS[L]`` reads the
depth of its bank:

=====  ======  =======
Level  small   large
=====  ======  =======
0      768     10,240
1      768     10,240
2      1,024   10,240
3      2,048   10,240
4      4,096   47,104
5      4,096   129,024
6      4,096   59,392
7      4,096   30,720
8      2,048   8,192
9      1,024   10,240
10     1,024   32,768
11     4,096   131,072
12     1,024   10,240
13     1,024   8,192
14     1,024   8,192
15     512     8,192
=====  ======  =======

Every VRF and family whose routes reach a level needs one node there, and
every bank has room for all of them beside its delete reserve (see
"Occupancy"). Levels 0 to 7 hold at least 2 x ``NUM_VRF`` words beyond the
reserve, and levels 8 to 15, which only IPv6 prefixes reach, at least
``NUM_VRF``. One IPv4 /32 and one IPv6 /64 can therefore be added in each VRF
of an empty table without table full.

Ports
-----

All ports are synchronous to ``clk``. Multi-bit fields are little-endian
(bit 0 is the least significant). The reset column gives the value of an
output while ``rst_n`` is low. Data outputs carry no meaning while their valid
is low, and their value in reset is not specified.

===================  =====  =====  =====  ==================================================
Port                 Dir    Width  Reset  Meaning
===================  =====  =====  =====  ==================================================
``clk``              in     1             Clock
``rst_n``            in     1             Asynchronous reset, active low
``cmd_tvalid``       in     1             Command beat valid
``cmd_tready``       out    1      0      Command beat accepted
``cmd_tdata``        in     128           Command beat
``cmd_tlast``        in     1             Last beat of a command
``cpl_tvalid``       out    1      0      Completion valid
``cpl_tready``       in     1             Completion accepted
``cpl_tdata``        out    64            Completion
``cpl_tlast``        out    1             Always 1 with ``cpl_tvalid``
``axil_awvalid``     in     1             Write address valid
``axil_awready``     out    1      0      Write address accepted
``axil_awaddr``      in     12            Write byte address
``axil_wvalid``      in     1             Write data valid
``axil_wready``      out    1      0      Write data accepted
``axil_wdata``       in     32            Write data
``axil_wstrb``       in     4             Write byte strobes
``axil_bvalid``      out    1      0      Write response valid
``axil_bready``      in     1             Write response accepted
``axil_bresp``       out    2             OKAY (0) or SLVERR (2)
``axil_arvalid``     in     1             Read address valid
``axil_arready``     out    1      0      Read address accepted
``axil_araddr``      in     12            Read byte address
``axil_rvalid``      out    1      0      Read data valid
``axil_rready``      in     1             Read data accepted
``axil_rdata``       out    32            Read data
``axil_rresp``       out    2             Always OKAY (0)
``req_valid``        in     1             Lookup request valid
``req_ready``        out    1      0      Lookup request accepted
``req_vrf``          in     12            VRF
``req_fam``          in     1             0 IPv4, 1 IPv6
``req_dst``          in     128           Destination address (IPv4 in bits [31:0])
``req_src``          in     128           Source address (IPv4 in bits [31:0])
``req_sport``        in     16            Source port
``req_dport``        in     16            Destination port
``req_proto``        in     8             Protocol
``req_dscp``         in     6             DSCP
``req_tag``          in     16            Returned with the result
``res_valid``        out    1      0      Lookup result valid
``res_ready``        in     1             Lookup result accepted
``res_tag``          out    16            Tag of the request
``res_route_hit``    out    1             A route prefix matched
``res_nh``           out    20            Next hop of the longest match, 0 on a miss
``res_len``          out    8             Matched length (0 to 32, 0 to 64 or 128), 0 on a
                                          miss
``res_acl_hit``      out    1             An ACL rule matched
``res_rule``         out    16            Rule index of the best rule, 0 on a miss
``res_action``       out    4             Action of the best rule, default action on a miss
``res_error``        out    1             The request's VRF was out of range
===================  =====  =====  =====  ==================================================

Every port follows the valid/ready rules of AXI4-Stream or AXI4-Lite. A
transfer happens in a clock where valid and ready are both high, and valid
with its data is held until then. The command and completion ports are
AXI4-Stream, the register port is an AXI4-Lite slave without the ``prot``
signals, and the lookup request and result ports use the same handshake with
the fields above as their data.

Lookups
-------

Route lookup
~~~~~~~~~~~~

The route table holds, for every VRF and family, a set of prefixes with a
20-bit next hop each. IPv4 prefixes have lengths 0 to 32. IPv6 prefixes have
lengths 0 to 64, and IPv6 host routes have length 128. A lookup returns the
longest prefix of the request's VRF and family that matches the destination
address. IPv4 addresses are taken from bits [31:0] of the address fields, and
bits [127:32] are ignored. An IPv4 lookup never matches an IPv6 route, whatever
the address bits.

When a prefix matches, ``res_route_hit`` is 1 and ``res_nh`` and ``res_len``
give the next hop and length of the longest one. A /0 route matches every
address of its VRF and family. Otherwise all three fields are 0.

ACL classification
~~~~~~~~~~~~~~~~~~

The ACL is a set of rules in up to ``NUM_TUPLES`` tuples. Every rule of a tuple
uses the tuple's mask, and the key of a lookup is

    {VRF, family, source address, destination address, source port,
    destination port, protocol, DSCP}

with IPv4 addresses in the same place as for routes. A mask selects, per field:

=====================  ==============================================================
Mask field             Meaning
=====================  ==============================================================
VRF exact              1: the VRF must be equal, 0: any VRF
source length          0 to 32 (IPv4) or 0 to 128 (IPv6) leading address bits compared
destination length     as for the source
source-port length     0 to 16 leading bits of the port compared
destination-port len.  as for the source port
protocol exact         1: equal, 0: any
DSCP exact             1: equal, 0: any
=====================  ==============================================================

The family is always compared. A rule matches a lookup when every compared bit
of the lookup's key equals the rule's key. Key bits that the mask does not
compare are ignored, both in the rule and in the lookup. Among all matching
rules the one with the larger 16-bit priority wins. When two rules of different
tuples have the same priority, the rule of the lower tuple index wins. A tuple
holds at most one rule with a given masked key in each version, so ties inside
one tuple cannot happen.

When a rule matches, ``res_acl_hit`` is 1 and ``res_rule`` and ``res_action``
are the rule's 16-bit index and 4-bit action. Otherwise ``res_acl_hit`` and
``res_rule`` are 0 and ``res_action`` is the default action from the ``CONTROL``
register. A lookup in flight while ``CONTROL`` is written may see either value.

VRF range
~~~~~~~~~

A request whose ``req_vrf`` is ``NUM_VRF`` or larger is answered with a route
miss, an ACL miss with the default action, and ``res_error`` set to 1. Every
other result has ``res_error`` 0.

Latency, order and flow control
-------------------------------

Results leave in request order, each with the tag of its request. Every result
of a build takes the same number of clocks, its lookup latency L from the
build-parameter table. A request transferred in clock n never has its result
valid before clock n + L, and its result is transferred in clock n + L when
``res_ready`` is high in that clock and every earlier result has left. A
result that cannot leave waits in an internal FIFO and keeps its place.

``req_ready`` drops before a result could be lost, so the result port can be
held off for any time, and no result is lost, duplicated or reordered.
``req_ready`` depends only on internal registers and never on ``req_valid``.
With ``res_ready`` held high and no update work (``STATUS`` bits 1, 2 and 4
all 0), ``req_ready`` stays high and one result leaves every clock. While the
update engines have work waiting, ``req_ready`` is low for at most one clock
in every 32.

Commands
--------

A command is an AXI4-Stream packet of 128-bit beats on the command port. Its
last beat has ``cmd_tlast`` set. The opcode in beat 0 fixes the number of
beats, and the statuses that each command can complete with are listed beside
it.

=========  ====================  =====  =============================================
Opcode     Command               Beats  Statuses
=========  ====================  =====  =============================================
``0x01``   route add             2      ok, table full, duplicate, invalid
``0x02``   route delete          2      ok, not found, invalid
``0x03``   ACL stage add         4      ok, table full, duplicate, invalid
``0x04``   ACL stage delete      4      ok, not found, invalid
``0x05``   ACL commit            1      ok, invalid
=========  ====================  =====  =============================================

Every command carries a 16-bit tag, which is returned in its completion. Bits
not listed below are reserved, must be written as zero and are ignored. A field
marked for add only is ignored by the delete of the same kind. In every address
field, an IPv4 address sits in bits [31:0] and bits [127:32] are ignored.

Route commands
~~~~~~~~~~~~~~

==========  =========  =======================================================
Beat        Bits       Field
==========  =========  =======================================================
0           [7:0]      opcode
0           [23:8]     tag
0           [39:28]    VRF
0           [40]       family (0 IPv4, 1 IPv6)
0           [55:48]    prefix length
0           [83:64]    next hop (route add only)
1           [127:0]    prefix
==========  =========  =======================================================

Address bits beyond the prefix length are ignored, so 10.1.2.3/16 names the
same prefix as 10.1.0.0/16. An add of a prefix that is already in the table
returns duplicate and leaves its next hop unchanged. A delete of a prefix that
is not in the table returns not found.

ACL stage commands
~~~~~~~~~~~~~~~~~~

==========  =========  =======================================================
Beat        Bits       Field
==========  =========  =======================================================
0           [7:0]      opcode
0           [23:8]     tag
0           [27:24]    tuple
0           [39:28]    VRF
0           [40]       family (0 IPv4, 1 IPv6)
0           [63:48]    priority (stage add only)
0           [79:64]    rule index (stage add only)
0           [83:80]    action (stage add only)
0           [95:88]    protocol
0           [101:96]   DSCP
1           [127:0]    source address
2           [127:0]    destination address
3           [15:0]     source port
3           [31:16]    destination port
3           [39:32]    source length
3           [47:40]    destination length
3           [52:48]    source-port length
3           [60:56]    destination-port length
3           [64]       VRF exact
3           [65]       protocol exact
3           [66]       DSCP exact
==========  =========  =======================================================

ACL commands build the next version of the ACL without changing what lookups
see. Stage add puts a rule into the staged version, and stage delete removes
the rule of the tuple whose masked key equals the command's masked key from the
staged version. Stage add of a masked key that the staged version of the tuple
already holds returns duplicate. Stage delete of a key it does not hold returns
not found. To change the priority, rule index or action of a rule, software
stages a delete and an add of the same key.

A tuple takes its mask from the first stage add into it while it holds no rule
in either version. A stage add or stage delete whose mask differs from the
mask of a tuple that holds rules is invalid. The mask comparison covers every
mask field. A tuple whose last rule has gone from both versions is free to
take a new mask.

ACL commit
~~~~~~~~~~

==========  =========  =======================================================
Beat        Bits       Field
==========  =========  =======================================================
0           [7:0]      opcode
0           [23:8]     tag
==========  =========  =======================================================

ACL commit makes the staged version the active one in one step and starts the
next staged version as a copy of it. It completes with ok, or with invalid when
its packet is malformed. After the commit has completed, the block brings the
entries changed since the previous commit up to date in the new staged
version. ``STATUS`` bit 4 reads 1 while this cleanup runs, and the next ACL
command waits for it to end.

Argument checks
~~~~~~~~~~~~~~~

A command is invalid, changes nothing, and still completes in order with status
invalid when any of these holds:

* the opcode is not in the table above,
* the packet has fewer beats than its opcode needs (``cmd_tlast`` early), or
  more (``cmd_tlast`` missing on the last beat, in which case the extra beats up
  to and including the one with ``cmd_tlast`` are discarded),
* the VRF is ``NUM_VRF`` or larger (only possible in the small build),
* a route command has an IPv4 length over 32, or an IPv6 length from 65 to
  127 or over 128,
* an ACL command names a tuple of ``NUM_TUPLES`` or more (only possible in
  the small build), a source or destination length over 32 (IPv4) or 128
  (IPv6), or a port length over 16,
* an ACL stage command's mask differs from the mask of a tuple that holds
  rules.

A malformed packet (a bad opcode or beat count) produces exactly one
completion, with the opcode and tag of its beat 0. A packet is never split or
merged with the next one.

Completions
~~~~~~~~~~~

Every command produces one completion on the completion stream, in command
order, whatever engine ran it. Each completion is one 64-bit beat with
``cpl_tlast`` set.

=========  ===============================================================
Bits       Field
=========  ===============================================================
[15:0]     tag of the command
[23:16]    opcode of the command as received
[27:24]    status
[63:28]    zero
=========  ===============================================================

======  ============  ==========================================================
Value   Status        Returned when
======  ============  ==========================================================
0       ok            The command took effect.
1       table full    An add found no room. The table is unchanged.
2       not found     A delete named an absent prefix or rule. Nothing changed.
3       duplicate     An add named a present prefix or rule. Nothing changed.
4       invalid       The command failed the argument checks. Nothing changed.
======  ============  ==========================================================

At or below the rated capacity of the build (the table above, with the route
table of a realistic mix of prefix lengths and with ACL and host keys that hash
like random keys) table full is not returned. Keys chosen to fall into the same
few buckets can fill those buckets and their stash at any load, and an add that
finds no room there returns table full.

Ordering rules
--------------

Route and ACL commands run in their own engines and can finish in either order
inside the block, but completions always leave in command order. Each engine
runs its commands one at a time in command order, so a command finds the table
that the commands before it left.

A command is in flight from the clock its last beat is accepted until the
clock its completion is transferred, both included. A route command or an ACL
commit takes effect at one clock while it is in flight. Lookups transferred
from that clock on see it, and earlier ones do not. So a lookup transferred in
the clock of the last beat or of the completion may see the effect or not, a
lookup transferred after the completion sees it, and in request order the
results never go back to an older table. Holding off the completion port only
makes the window longer.

Every lookup result therefore equals the answer of a table in which each
command completed before the request has taken effect, and the commands in
flight have taken effect up to some point in command order. The route table
and the ACL are independent, so this holds for the route fields with the route
commands and for the ACL fields with the ACL commits, each on its own. For
example, with a /64 in the table, an IPv6 host route added below it followed
at once by a delete of the /64 gives lookups of the host address the /64 or
the host route, and never a miss.

ACL stage commands change no result. Each lookup is classified against one
version only, not a mixture of two, and rules keep matching while the hardware
moves them between buckets.

Requests that meet
~~~~~~~~~~~~~~~~~~

The table gives the outcome wherever two requests can meet on one entry,
tuple, packet, port or register. Where it says the order is free, either
outcome can be seen and both are correct.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - Two route commands on one prefix, such as an add right behind a delete
       of it, or two adds
     - The second finds the table that the first left. A second add returns
       duplicate and keeps the first next hop, an add behind a delete returns
       ok, and a second delete returns not found.
   * - A lookup of a prefix whose add or delete is in flight, also a delete
       that collapses nodes
     - The lookup sees the table before or after the command, within the
       in-flight window above. While a delete collapses the nodes of a prefix,
       a lookup of its addresses returns the deleted route or the longest
       route that stays, and never a miss while such a route exists.
   * - Route commands on prefixes that share a trie node, a child or result
       array, a root entry or a host bucket
     - Each command changes only its own prefix. A lookup of another prefix
       finds it at every clock, also while a host route add moves other host
       routes between buckets.
   * - Two route commands in flight together whose changes a lookup reads at
       different depths (a /0 add and then a /32 delete, for example)
     - A lookup sees their effects in command order. It can see the first
       without the second, but never the second without the first.
   * - An IPv6 host route and a trie route that covers its address
     - The host route is the longer match. Each command takes effect at its
       own clock, in command order.
   * - Commands on host routes that an add ahead of them is moving between
       buckets
     - A moved route is found at every clock. A delete of it finds it wherever
       it now sits and returns ok, and an add of it returns duplicate.
   * - A route add right behind a delete that frees the space it needs
     - The add waits until the freed arrays have left quarantine, which takes
       at most one lookup latency, and then uses the space. It does not answer
       table full.
   * - Deletes back to back that each shrink an array of the same size in one
       bank
     - Every delete returns ok and never table full, whatever the free space
       of the bank.
   * - Stage add and stage delete of one key in one batch
     - Each finds the staged version as the commands before it left it. An add
       then a delete leaves the key absent, and no lookup sees it. A delete
       then an add replaces the rule at the next commit. A second delete
       returns not found and a second add returns duplicate, whatever the
       active version holds.
   * - A replace across a commit
     - A lookup in flight across the commit sees the old rule or the new one,
       and always one of them.
   * - Stage commands and a commit
     - A stage command accepted before the commit is part of the version it
       activates. One accepted after it changes the next staged version, which
       starts as a copy of the new active one, and no lookup sees it before
       the next commit.
   * - A commit with nothing staged
     - Completes ok and flips ``STATUS`` bit 3. No result changes.
   * - A commit or a stage delete behind a stage add that moves rules
     - The commit takes effect after the add has placed its rule, so the
       version it activates holds the rule. A stage delete of a moved rule
       finds it wherever it now sits. Every rule of the tuple, moved or not,
       matches at every clock.
   * - A stage add that finds both of its buckets and the stash of its tuple
       full
     - The add returns table full and changes nothing. Every rule of the
       tuple, including those its search read, matches at every clock.
   * - A stage command or a commit that arrives while cleanup runs
     - It waits until cleanup has ended and then runs as usual. A read of
       ``STATUS`` whose address is accepted in the clock of its completion or
       later shows bit 4 at 0, unless a later commit has started a new
       cleanup. Lookups in the meantime see the active version.
   * - A stage add or delete with a new mask into a tuple whose last rule is
       leaving it
     - The command is invalid while any rule of the tuple is live in either
       version, which includes a rule whose delete is staged but not yet
       committed. Once the commit of the last delete has completed, or a rule
       that was only ever staged has been deleted again, the next stage add
       gives the tuple its new mask, also when it comes right behind that
       commit.
   * - A malformed ACL commit or stage packet while changes are staged
     - It completes as invalid in its place and changes nothing. The active
       version and ``STATUS`` bit 3 stay as they were, and the staged changes
       wait for the next good commit.
   * - Route and ACL commands in flight together
     - The order inside the block is free. Completions follow the first
       ordering rule above, and each table follows its own commands.
   * - A command that arrives while the completion port is held off
     - The block takes a few commands ahead of their completions (how many is
       not specified) and then holds ``cmd_tready`` low for as long as
       ``cpl_tready`` stays low. No command or completion is lost, and once
       ``cpl_tready`` is high the completions leave in command order.
   * - A malformed packet among good commands
     - It completes as invalid in its place in command order. The beat after
       its ``cmd_tlast`` starts a new packet, and the commands around it run
       as usual.
   * - Commands with equal tags, or lookups with equal tags
     - Tags are returned unchanged and never checked, so equal tags are
       allowed. Completions and results come back in order, which tells them
       apart.
   * - A lookup offered in a clock whose intake slot an update takes (a
       forced bubble)
     - ``req_ready`` is low in that clock, at most once in 32 clocks, and the
       request is taken in a later clock. Its latency counts from its own
       transfer.
   * - Lookups offered while the result port is held off
     - ``req_ready`` stays high until at least L results are in flight or
       waiting, and then drops. From then on each result transferred lets one
       more request in. No result is lost.
   * - A lookup with an out-of-range VRF among other lookups
     - It keeps its place in request order and has the same latency, with the
       result given under "VRF range". It reads no table and changes no other
       result.
   * - An AXI4-Lite read and write in the same clock, or a read between a
       write's address and data
     - The order is free, so a read of ``CONTROL`` returns the old or the new
       value.
   * - A write to a read-only or unlisted address
     - The write answers SLVERR and changes nothing. Reads around it return
       what they would without the write.
   * - A ``CONTROL`` write of a new default action while lookups are in
       flight
     - Every lookup transferred after the write response gets the new action,
       and no result transferred before the write's address and data have both
       been accepted has it. A lookup in flight across the write can carry
       either action, and two such results can show the old and the new
       action in either order.
   * - A counter clear while commands are in flight
     - A command in flight at the clear is counted when its completion is
       transferred, after the clear.
   * - A counter clear and a counted event or a counter read in one clock
     - The clear takes effect in one clock, and the events and reads on each
       side of it are given under "Counters".
   * - A read of a counter or ``LAST_ERROR`` in the clock of a counted event
     - Given under "Counters" by the lag of each counter and of
       ``LAST_ERROR``.
   * - A read of ``ROUTES_V4``, ``ROUTES_V6`` or ``HOST_ROUTES`` meeting a
       route command
     - A read whose address is accepted after the command's completion counts
       its effect. One that meets the command in flight may count it or not.
   * - A read of ``STATUS`` meeting an ACL commit
     - A read whose address is accepted after the commit's completion shows
       the new active version in bit 3. One that meets the commit in flight
       may show either version.
   * - A read of ``ACL_V0`` or ``ACL_V1`` meeting stage commands or a commit
     - A read accepted after a commit's completion shows both versions at the
       count of the version it activated, also while cleanup runs, because
       the new staged version starts as a copy. A read that meets a stage
       command in flight may count it or not. Both registers are exact once
       ``STATUS`` bits 2 and 4 read 0.
   * - A read of ``FREE_WORDS`` or ``LARGEST_CLASS`` meeting a route command
     - The order is free while the command is in flight or ``STATUS`` bit 1
       reads 1, and a read can show the bank before, after or part way through
       the command. Once bit 1 reads 0, both registers are exact.
   * - Reset while commands, lookups, completions or register accesses are in
       flight
     - Everything in flight is discarded with no completion, result or
       response, and the tables are cleared whatever a cut command had
       written. A packet cut by the reset is dropped, and the first beat after
       initialization is beat 0 of a new packet.
   * - A write whose address or data alone had been taken when reset came
     - The half-taken write is dropped and never pairs with a later write.
   * - A transfer presented in the first clock after reset
     - Given under "Reset and initialization". Nothing presented then is
       lost.

Registers
---------

The AXI4-Lite port has 32-bit registers at the byte addresses below. Address
bits [1:0] are ignored, so a transfer to 0x015 reaches ``CONTROL``. Reads of
any address answer OKAY, and addresses not listed read zero. Writes answer
OKAY to ``CONTROL`` and SLVERR to every other address, and then change nothing.
Write and read transactions are handled one at a time. ``wstrb`` bytes that are
0 leave the byte unchanged. The reset column gives the value read once
initialization has ended (see "Reset and initialization").

=========  =====================  ====  ============  =====================================
Address    Name                   Type  Reset         Contents
=========  =====================  ====  ============  =====================================
``0x000``  ``ID``                 RO    0x42524C4D    Block identification
``0x004``  ``VERSION``            RO    0x00010000    Release of the block, below
``0x008``  ``BUILD0``             RO    build         Build parameters, below
``0x00C``  ``BUILD1``             RO    build         Build parameters, below
``0x010``  ``STATUS``             RO    0x00000001    Initialization and engine state, below
``0x014``  ``CONTROL``            RW    0x00000000    Default action and counter clear, below
``0x020``  ``LOOKUPS``            RO    0             Lookup requests accepted
``0x024``  ``WALKS``              RO    0             Trie walks issued by the route engine
``0x028``  ``BUBBLES``            RO    0             Intake slots forced idle for updates
``0x02C``  ``MALFORMED``          RO    0             Packets with a bad opcode or beat count
``0x030``  ``CPL_OK``             RO    0             Completions with status ok
``0x034``  ``CPL_FULL``           RO    0             Completions with status table full
``0x038``  ``CPL_NOTFOUND``       RO    0             Completions with status not found
``0x03C``  ``CPL_DUPLICATE``      RO    0             Completions with status duplicate
``0x040``  ``CPL_INVALID``        RO    0             Completions with status invalid
``0x050``  ``ROUTES_V4``          RO    0             IPv4 prefixes in the table
``0x054``  ``ROUTES_V6``          RO    0             IPv6 prefixes of length 0 to 64
``0x058``  ``HOST_ROUTES``        RO    0             IPv6 host routes
``0x05C``  ``ACL_V0``             RO    0             ACL rules live in version 0
``0x060``  ``ACL_V1``             RO    0             ACL rules live in version 1
``0x064``  ``LAST_ERROR``         RO    0             Last completion with a status other
                                                      than ok, below
``0x100``  ``FREE_WORDS[n]``      RO    bank depth    Free granules of bank n, at
                                                      ``0x100 + 4n``
``0x180``  ``LARGEST_CLASS[n]``   RO    32            Longest usable free run in bank n, at
                                                      ``0x180 + 4n``
=========  =====================  ====  ============  =====================================

The banks of ``FREE_WORDS`` and ``LARGEST_CLASS`` are the node banks of levels
0 to 15 (n = 0 to 15, depths in the level table) and the result bank (n = 16,
at ``0x140`` and ``0x1C0``, depth the result slots of the build).

==========  =======  ===================================================
Register    Field    Meaning
==========  =======  ===================================================
VERSION     [31:16]  Major release
VERSION     [15:0]   Minor release
BUILD0      [15:0]   ``NUM_VRF``
BUILD0      [23:16]  ``NUM_TUPLES``
BUILD0      [24]     1 in the large build
BUILD1      [7:0]    Lookup latency in clocks
BUILD1      [15:8]   log2 of the host buckets per way
BUILD1      [23:16]  log2 of the ACL buckets per bank
BUILD1      [31:24]  log2 of the result words
STATUS      [0]      Initialization done
STATUS      [1]      Route engine busy, with a command or with freed arrays
                     still waiting to return to the free lists
STATUS      [2]      ACL engine busy
STATUS      [3]      Active ACL version
STATUS      [4]      ACL cleanup running
CONTROL     [3:0]    ACL default action
CONTROL     [8]      Write 1 to clear every counter, reads 0
LAST_ERROR  [15:0]   Tag
LAST_ERROR  [23:16]  Opcode
LAST_ERROR  [27:24]  Status
==========  =======  ===================================================

Bits that are not listed read 0. The ``LAST_ERROR`` fields are laid out like
the low bits of a completion.

Counters
~~~~~~~~

The registers from ``LOOKUPS`` to ``CPL_INVALID`` are the counters. They are 32
bits wide, wrap, and count from reset or from the last counter clear. Every
counted event belongs to one clock, given in the table below as the clock of a
handshake or a ready level sampled at the ports. A read whose address is
accepted in clock *a* returns the events of every clock up to *a* minus the
lag, and none of a later clock.

===============  ==============================================================  ===
Counter          Clock of the event                                              Lag
===============  ==============================================================  ===
``LOOKUPS``      The request handshake (``req_valid`` and ``req_ready``)         1
``WALKS``        The clock in which a route walk takes the intake slot           1
``BUBBLES``      The forced idle intake clock (``req_ready`` low)                0
``MALFORMED``    The first clock after the bad packet's last beat in which       0
                 ``cmd_tready`` is high
``CPL_*``        The completion handshake (``cpl_tvalid`` and ``cpl_tready``)    0
===============  ==============================================================  ===

For example, a lookup accepted in clock 100 is returned by a read whose address
is accepted in clock 101, and not by one accepted in clock 100. A completion
transferred in clock 100 is returned by a read accepted in clock 100.

A malformed packet is normally counted in the clock after its last beat.
``cmd_tready`` can stay low after the last beat while earlier commands wait
for their completions, and the packet is then counted in the first clock in
which ``cmd_tready`` is high again. Every valid route command, and no other command,
makes exactly one walk. A walk cannot be seen at the ports, but it always
comes before its command's completion, so a read accepted in the clock of the
completion or later counts it. ``LAST_ERROR`` changes with ``CPL_*``, and a
read sees it with no lag.

A counter clear resets the counters from ``LOOKUPS`` to ``CPL_INVALID`` and
nothing else. ``STATUS``, ``CONTROL``, ``LAST_ERROR``, the route and ACL
counts, ``FREE_WORDS`` and ``LARGEST_CLASS`` keep their values, and only reset
clears ``LAST_ERROR``. The clear takes effect in clock *x*, the clock after the
later of the ``CONTROL`` write's address and data transfers. Events of clock
*x* and earlier are dropped, and events of every later clock are counted. A
read whose address is accepted in clock *x* or later returns the cleared
counts, and one accepted earlier returns the counts from before the clear.
Note that this puts a lookup accepted in clock *x* before the clear, while a
malformed packet whose last beat is transferred in clock *x* is counted after
it (its event clock is *x* + 1 or later).

Occupancy
~~~~~~~~~

Every bank is cut into pages of 32 granules (node words, or result slots), and
an array never crosses a page. A route add that creates or grows a node needs
one array per bank it touches (a child array of 1 to 16 words in the node bank
of its level, a result array of 1 to 30 slots in the result bank), and each
must fit inside one page.

``FREE_WORDS`` counts the granules of a bank that are in no array of the
table. That includes the bank's delete reserve (120 words in every node bank
and 435 slots in the result bank, held from reset for deletes only) and arrays
freed by recent commands that are still waiting out the lookup latency. It
falls when a command takes an array and rises when a command frees one.

``LARGEST_CLASS`` is the longest run of free granules in any one page of the
bank that an add could use now. It leaves out the delete reserve and arrays
still waiting out the lookup latency, and reads the page size while any page
of the bank is wholly free. An add that needs an array of n granules in a bank
finds room there exactly when that bank's ``LARGEST_CLASS`` is at least n, once
``STATUS`` bit 1 reads 0.

Freed neighbours in a page merge, so a bank that is emptied returns to a
``LARGEST_CLASS`` of a whole page. Free space can still be scattered, though.
After every other array of a page has been freed, for example, the page holds
many free granules and no run longer than the arrays that left. To tell a
fragmented bank from a full one, software compares the two registers:

==================  =====================  =====================================
Result bank         Result bank            Reading
``FREE_WORDS``      ``LARGEST_CLASS``
==================  =====================  =====================================
435                 0                      Full. Only the delete reserve is left.
9,000               32                     Room for an array of any size.
3,000               2                      Fragmented. An add that grows a result
                                           array past two slots can answer table
                                           full.
==================  =====================  =====================================

When a route add answers table full, software should read both registers for
the result bank and for the node banks of the levels the prefix passes
through. A ``LARGEST_CLASS`` below the size the add needed in any of them
explains the answer. Deleting routes of the same nodes, or of nodes that share
their pages, frees runs again. Deletes never answer table full, because they
draw on the reserve.

A C header with these addresses and fields is in ``include/brl_regs.h``.

Reset and initialization
------------------------

While ``rst_n`` is low, every valid and ready output is low, and lookups,
commands and completions in flight are discarded. A transfer in progress on
any port when reset is asserted is lost. Reset clears the route table and the
ACL, the counters, ``LAST_ERROR``, the ``CONTROL`` register and the active ACL
version, and every register then reads its reset value.

After ``rst_n`` rises, the block spends a few clocks in its reset synchronizer
and then clears its tables, which takes about one clock per host bucket of a
way. During this time ``req_ready`` and ``cmd_tready`` are low and ``STATUS``
bit 0 reads 0. The AXI4-Lite port accepts transfers from the third clock after
``rst_n`` rises, so a transfer presented in the first clock after reset is
accepted a few clocks later and completes normally. From the clock ``STATUS``
bit 0 reads 1, commands and lookups are accepted.
