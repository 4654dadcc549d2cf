Design review
=============

Every row below is a fault found in the design or its documents, shown by a
concrete case that fails, with its severity, how the design answers it and the
test or run that covers it. Rows 16 and 17 were found by the first full-size run of
``perf_route_mix`` and by the ACL move proof, and they are kept here because
their fixes changed the architecture.

Tests are top-level tests (``make test``, picked by ``+TEST=``), unit
testbenches (``unit_<name>``) or make targets. A covering run that does not
pass yet is also listed under the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - An IPv6 ACL stage add carries about 403 bits of key, mask, priority,
       rule index, action, tuple, tag and opcode. Three 128-bit beats cannot
       hold them, so every such add would be rejected or truncated.
     - high
     - The opcode fixes the beat count, and ACL stage add and delete take
       four beats.
     - ``acl_basic`` (IPv6 rule with every field at its widest),
       ``cmd_errors`` (one beat short and one long per opcode)
   * - 2
     - Result arrays started on word boundaries, so a node with one prefix
       used a whole four-slot word. 65,536 IPv6 /48s alone in their nodes take
       half the result words, and 256K IPv4 prefixes no longer fit.
     - high
     - Result pointers address slots, arrays start in any lane, and the four
       lanes are separate RAMs with their own write enables.
     - ``unit_pipe`` (lookups across lanes with partial lane writes during
       traffic), ``route_random``, and ``cap_v6_48`` on the large build
       (``make perf``)
   * - 3
     - Two-way cuckoo tables with two-entry buckets stop near 90% load and
       with four-entry buckets near 98%. 16K rules in 16 x 1,024 slots and
       64K host routes in 64K slots can never be reached.
     - high
     - Tuples and host ways have twice the rated slots, and the rated
       capacity is 50% load.
     - ``acl_fill``, and ``cap_acl`` and ``cap_host`` on the large build
       (``make perf``)
   * - 4
     - A delete that shrinks an array needs a new block. When the last free
       block has just been taken and sits in quarantine, or free space is
       fragmented, the delete returns table full, and every later delete does
       too.
     - high
     - An allocation waits for its bank's quarantine before answering
       out-of-memory. Every bank keeps a delete reserve of one block per size,
       which only deletes use and which the delete's own freed array refills.
       Deletes never fail for memory.
     - ``unit_lpm_upd`` and ``unit_alloc`` (fill to out-of-memory, then
       delete everything, with the first two deletes back to back at one
       reserve size)
   * - 5
     - Cleanup after a commit visits only buckets. A rule placed in the stash
       stays live in one version, vanishes at the next commit and is freed,
       and stash entries deleted in staging are never freed.
     - high
     - Every commit also cleans every stash entry of every tuple, in one
       clock because the stash is in flops.
     - ``unit_acl_upd`` (stash rule across two unrelated commits, stash rule
       deleted and its slot reused)
   * - 6
     - Quarantine and completion are counted from the clock a commit is
       issued. A commit can wait up to 31 clocks for a slot, so a lookup that
       read the old parent can read a released array, and a lookup after the
       completion can still see the old table.
     - high
     - The arbiter's grant of a write is its performed strobe. Quarantine and
       the completion start from the clock the commit is performed.
     - ``latency_throughput`` (route commands delayed by the slot guarantee
       at full lookup load), ``route_grow_race``, the bound checker of the
       route engine (no free before the commit is performed), and the
       ``brl_free_list`` proof of ``make formal``
   * - 7
     - The small build comes to about 60K cells, above what the flow routes
       comfortably.
     - medium
     - The budget is stated, and the result FIFO and delay lines stay small.
     - ``make synth BUILD=small`` cell count per unit (two units over
       budget), ``make pnr BUILD=small``
   * - 8
     - Free blocks never merge. A route flapping in one node takes a two-slot
       array from bump space and leaves a one-slot block each time, and after
       about 16,000 flaps no two-slot block is left. Adding /24s to 16,384
       nodes in rotation on the large build likewise strands about 460K slots
       in small blocks and fills the table near 123K routes.
     - high
     - The delete reserve is refilled from its own size's free list before a
       freed array is split, which keeps a flapping route's arrays whole.
       Rotated loading is answered by row 10.
     - ``route_flap`` (``make perf``), and ``rotated_fill`` for the merge
   * - 9
     - An IPv4 lookup normalized to bits [127:96] can equal an IPv6 host
       route's address in the same VRF. The host ways compare only VRF and
       address, so the lookup returns the host route with length 128.
     - high
     - A host-way hit counts only for IPv6 lookups, and IPv4 lookups do not
       read the host ways.
     - ``v4_v6_host_alias``, ``unit_pipe``
   * - 10
     - With the reserve of row 8 refilled first, a flapping route keeps its
       arrays whole, but /24s added to 1,024 nodes in rotation still fill the
       small build's result bank at 7,625 of 16,384 routes, because
       neighbouring free blocks never merge.
     - high
     - Every bank is cut into pages of 32 granules with a free map each, and
       pages are listed by their longest free run in the allocator's own RAM.
       A release sets its bits in the free map, so free neighbours merge and
       an emptied page is whole again.
     - ``rotated_fill``, ``route_churn``, ``route_flap``, ``unit_alloc``
       (merge with the left, the right and both neighbours)
   * - 11
     - A staged ACL write still waiting for its slot when ``acl_commit``
       flips the version makes a lookup after the commit's completion miss the
       new rule.
     - high
     - A stage command completes only after every write it issued has been
       performed at its bank, and a commit behind it cannot flip over a
       queued write.
     - ``acl_commit_behind_stage`` (100% lookup load, writes held back to the
       forced bubble), ``unit_acl_upd``
   * - 12
     - The whole small build, about 190K cells at its budget, needs about
       57 GB to place and route, far more than the 23 GB of the machine the
       flow runs on, and a layout of the whole build could never pass there.
     - high
     - ``make pnr BUILD=small`` lays out every unit of the small build alone
       from the one configuration and SDC. The whole-build layout is listed as
       not run, with its cell count and the memory it would need.
     - ``make pnr BUILD=small`` (five units pass, ``brl_lpm_pipe`` misses
       timing and the two ACL units have not finished)
   * - 13
     - The ACL stash, 32 entries of 353 bits in the small build, is in no
       unit's budget and costs about 22.6K cells as flops with a multiplexer
       per bit.
     - medium
     - The stash has its own line of about 23K cells inside the ACL engine's
       budget of 40K.
     - ``make synth BUILD=small UNIT=brl_acl_upd`` (over budget)
   * - 14
     - Pages still fragment. A checkerboard of one-word holes leaves every
       page in class 1, and a two-word add then fails with a quarter of the
       bank free.
     - medium
     - Capacity is not claimed to be independent of the order of updates. The
       occupancy registers give every bank's largest free class beside its
       free count, so software can tell a fragmented bank from a full one.
     - ``route_churn`` (occupancy at the first table full), ``cap_routes``
       on the large build (``make perf``)
   * - 15
     - With only match, priority, rule index and action registered after the
       bucket compare, the version filter has no live bits left to test, and
       staged rules match before their commit.
     - low
     - The live bit of the lookup's version is ANDed into each match in the
       compare clock.
     - ``acl_basic`` (lookups between stage and commit), ``unit_probe``
   * - 16
     - A level profile that gives level 10 of the large build only 16,384
       words fails, because every IPv6 prefix longer than /44 needs its own
       level-10 node in a random table. ``perf_route_mix`` answered table full
       from about 98,000 of its 100,000 prefixes with 416K node words free,
       and level 11 could not hold 64K lone /48s beside its delete reserve.
     - high
     - The split is sized from node counts of the full-size test tables, with
       about twice the largest need at each busy level and 131,072 words at
       level 11. The node pointer follows the deepest bank (17 bits in the
       large build).
     - ``level_profile`` (``make test``, both builds), ``perf_route_mix``,
       ``cap_routes`` and ``cap_v6_48`` on the large build (``make perf``)
   * - 17
     - Way 1 of the ACL hash, a CRC-16 cut to the index width, gives the same
       index change for destination-port bits 1 to 7 and several other key
       bits. Rules that differ only in those bits share a way-1 bucket and the
       cuckoo loses capacity. The host hash has the same fault.
     - medium
     - Each index is the folded key modulo a primitive polynomial of the
       index width, with a different polynomial per way.
     - ``hash_columns`` (``make test``), ``acl_fill``, ``cap_acl`` and
       ``cap_host`` on the large build (``make perf``)
   * - 18
     - ``brl_lpm_copy`` and ``brl_lpm_host`` each declare their own
       ``UPD_READ_CLOCKS`` (2), which hides the constant of the same name in
       ``brl_pkg``. If the pipe returns update reads one clock later and the
       package says 3, the route engine still takes copied words and host
       buckets after 2 clocks, which are the words of other accesses, and no
       checker of the pipe sees it.
     - low
     - Both local declarations are removed, and the engine takes the delay
       from ``brl_pkg``.
     - ``unit_lpm_upd`` (its bank model returns read data after the bench's
       own delay, with noise in every other clock), ``stage_deep_copy``,
       ``hazard_host_moves``. A copy of ``brl_lpm_copy`` with the delay set
       to 3 fails ``stage_deep_copy``, ``hazard_route_copy`` and four other
       route tests.
   * - 19
     - The build check of ``brl_acl_probe`` compares its reduction stage
       (``STG_RESULT``) with ``STG_MERGE``, while its delay line ends at
       ``STG_ACL_OUT``. A stage plan with ``STG_ACL_OUT`` below
       ``STG_RESULT`` passes the check and fails later on a delay line of no
       stages.
     - low
     - Compare with ``STG_ACL_OUT``. The check runs only at elaboration and
       changes no netlist.
     - ``make lint`` and ``make elab`` on both builds
   * - 20
     - The microarchitecture notes give old timing in sections that the
       latency change did not touch. The formal build is said to have a
       lookup latency of 9 and a quarantine of 10 clocks (10 and 11 are
       right), the ACL move proof names ``STG_MERGE`` as its result cycle
       (``STG_ACL_OUT``, still 7), and the layout notes say that neither
       timing fix has been made. The README gives a latency of 37 clocks in
       three places.
     - low
     - Restate the figures from runs of the current design, each with the
       target that measured it.
     - No test, a text change in the microarchitecture notes and the README
   * - 21
     - The lookup pipeline notes say that ``pipe_arb_node_use`` comes from
       flops through one AND. At levels 1 to 15 it is the registered
       child-found bit ANDed with a compare of the 5-bit level limit against
       the level number, and at level 0 two flops ANDed with a zero test of
       the limit. The path is a few gates either way, and only the text is
       wrong.
     - low
     - Say "through a few gates", as the bank sharing notes do.
     - No test, a text change in the microarchitecture notes
   * - 22
     - The synthesis notes say that every bank of more than 32 macros keeps
       500 ps of slack out of its macros. That figure comes from a large-build
       run from before the child address moved into the read cycle, which puts
       a masked popcount and a 12-bit add (17-bit in the large build) behind
       the macro outputs of L4 to L7, L10 and L11. In ``make synth
       BUILD=small UNIT=brl_lpm_pipe`` the worst path from a level bank ends
       at the child address register with 1,269 ps of slack (level 4),
       against 1,935 ps into the word register of the same level.
     - low
     - Run ``make synth BUILD=large`` again and restate the line. No RTL
       change was needed. Every bank keeps the margin, with 1,113 ps out of
       the macros of L7 as the least.
     - ``make synth BUILD=large``
   * - 23
     - The release layout of ``brl_lpm_pipe`` (``make pnr BUILD=small
       UNIT=brl_lpm_pipe``) misses setup by 2,500 ps at WC after clock-tree
       synthesis. The host buckets are compared straight off the way outputs,
       and the macro placer spreads the 24 host-way macros over a die about
       1 mm across, so one unbuffered net runs about a millimetre from a
       macro output to the level-0 best-match register. The host read data of
       the route engine (-2,152 ps), the host write data (-885 ps) and a
       result-lane chip enable (-220 ps) miss too, and an earlier placement
       had 1.6 ns of wire from the level-6 search to a level-7 chip enable.
     - high
     - Every bank takes its enable, write enable, address and write data from
       registers beside it, loaded in the clock before the access, so lookups
       claim each bank one clock ahead and update accesses are performed one
       clock after their grant. Each host-way tile registers its read data
       beside its macros, and the buckets are compared a clock later. Update
       reads return 3 clocks after the grant (4 from a host way), and the
       lookup latency grows from 38 to 40 clocks. A macro placement script
       places the banks in level order and the host ways beside the root
       table and level 0.
     - ``make test`` on both builds, ``make test-macros``, ``unit_pipe`` (read
       data and walk report timing), ``unit_ram`` (tile registers) and the
       assertions of ``brl_lpm_pipe_chk``. ``make synth BUILD=small
       UNIT=brl_lpm_pipe`` for the timing before placement (+1,004 ps from
       register to register, +374 ps on a path from port to port). The
       layout has not been run on the new design.
   * - 24
     - ``brl_acl_upd`` kept the tuple masks and the stashes and drove all of
       them to ``brl_acl_probe``, and the probe returned the read data of every
       tuple's banks. That made 34,635 port bits on the probe and 24,732 on the
       engine in the small build (68,963 and 47,592 in the large), more than
       the edge of a core sized by their cells can take. Every unit layout got
       an empty 80 um ring with pins on every track of M4 to M7, and neither
       ACL layout finished in two runs.
     - high
     - The masks and the stashes are flops of the probe (the stashes in
       ``brl_acl_stash``). The engine writes one mask or one stash entry per
       clock through a narrow port and reads back only the mask of its command
       tuple and the live bits and key of one stash entry of that tuple. The tuple mux of the engine's reads moved
       into the probe, so only the two buckets of the command tuple cross. The
       stash cleanup after a commit runs in the probe on a strobe from the
       engine. Each unit now has about 4,000 port bits, and the 80 um ring is
       gone from the flow setup.
     - ``unit_probe`` (masks and stash entries written through the port, the
       mask and the stash entry next to the head read back in every clock,
       clears, cleanups, stash moves one clock early, on the same edge and
       one clock late), ``unit_acl_upd``,
       ``make formal`` (``brl_acl_move``), ``make mutants``, and the port
       bits of both units in the microarchitecture notes under "Engine and
       probe boundary"
   * - 25
     - ``brl_acl_probe`` took the unit row of the port budgets on its
       read-back boundary, 1,100 ps in on ``aclupd_probe_tuple`` and 1,650 ps
       out on ``probe_aclupd_mask``, ``probe_aclupd_stash_live`` and
       ``probe_aclupd_stash_key``, which its tuple mux joins with no flop
       between. That left the mux 2,500 - 50 - 1,100 - 1,650 = -300 ps, so no
       layout of the unit alone could close. The netlist of ``make synth
       BUILD=small UNIT=brl_acl_probe``, timed with those budgets, missed
       setup by 715 ps from the tuple to the stash key. The default action, from ``cmd_default_action`` to
       ``probe_pipe_result``, was left -300 ps as well.
     - high
     - The read-back path gets a row on each side and is split five ways:
       300 ps in ``brl_acl_upd`` up to the tuple port, 300 ps of wire, 600 ps
       in the probe, 300 ps of wire and 950 ps in the engine. The default
       action gets 250 ps in ``brl_cmd``, 300 ps of wire, 250 ps in the probe
       and 300 ps of wire. ``make synth`` now fails when the budgets of a path
       from an input port to an output port leave its logic less than 0 ps.
     - ``make synth BUILD=small UNIT=brl_acl_probe`` (+185 ps from the tuple
       to the stash key, the unit's worst setup slack) and ``make synth
       BUILD=small UNIT=brl_acl_upd`` (read-back to the decode +177 ps,
       command register to the tuple port +134 ps). The engine's worst setup
       slack, -165 ps from ``arb_aclupd_grant`` to its entry counts, is on
       the arbiter boundary and not covered by this row. Neither unit has
       been laid out with these budgets.
   * - 26
     - After reset, one IPv4 and one IPv6 route (10.0.0.0/8 and 2001::/16)
       are added in VRF 0, then VRF 1 and so on. Every VRF and family with a
       route longer than /4L needs a node at level L. L0 and L1 of the small
       build (512 words) and L1 to L3 of the large build (8,192) held exactly
       two nodes per VRF, and the 120-word delete reserve came out of the
       same bank. The small build answered table full from the 393rd add (VRF
       196) and the large from the 8,073rd (VRF 4,036), below the rated VRF
       count.
     - high
     - Levels 0 to 7 hold at least 2 x ``NUM_VRF`` + 120 words and levels 8
       to 15 at least ``NUM_VRF`` + 120. In the small build L0 and L1 grow to
       768 words and L15 gives up 512. In the large build L1 to L3 grow to
       10,240 words and L4 gives up 6,144. The node word totals and the
       deepest bank of each build, and so the pointer widths, stay the same.
     - ``vrf_fill`` (an IPv4 /32 and an IPv6 /64 in every VRF, every add ok)
       on both builds, and ``level_profile`` for the tables of the long tests
   * - 27
     - Found by the port budget check of ``make synth``. ``brl_key`` took the
       arbiter rows on ``arb_key_bubble`` (1,650 ps in) and
       ``key_arb_intake_busy`` (1,850 ps out), which its intake joins through
       ``req_ready`` and the accept with no flop between. The budgets left the
       unit 2,450 - 1,650 - 1,850 = -1,050 ps, and its layout missed setup by
       1,296 ps on that path. ``make synth BUILD=small UNIT=brl_key`` also
       flagged the bubble to ``key_lpmupd_walk_ready`` (-850 ps) and to
       ``req_ready`` (-200 ps), and ``req_valid`` to the busy (-400 ps) and to
       the walk ready (-200 ps).
     - high
     - ``brl_slot_arb`` registers the busy into its run counter and bubble
       flop, and that flop is the only register in the loop between the two
       units. The path from it gets a row on each side and is split five
       ways: 200 ps in the arbiter, 300 ps of wire, 1,150 ps in ``brl_key``,
       300 ps of wire and 500 ps in ``brl_slot_arb`` or ``brl_lpm_upd``.
     - ``make synth BUILD=small UNIT=brl_key`` (least budget between two
       ports 350 ps), ``make synth BUILD=small
       UNIT=brl_slot_arb`` (bubble flop to ``arb_key_bubble`` +83 ps),
       ``make synth BUILD=small UNIT=brl_lpm_upd`` (+272 ps from
       ``key_lpmupd_walk_ready`` to its state register, timed on its
       netlist), and ``make pnr BUILD=small UNIT="brl_slot_arb brl_key"``
       (routed setup at WC +43.4 ps in ``brl_slot_arb``, on the bubble flop
       to ``arb_key_bubble``), then ``make pnr BUILD=small UNIT=brl_key``
       again after row 29 (routed setup at WC +8.8 ps). The layout of
       ``brl_key`` misses hold at BC by 0.3 ps inside the unit, at the
       address of its result FIFO macro, which this row does not cover
       (README, known issues).
   * - 28
     - Found by the port budget check of ``make synth``. The update engines'
       access words (``lpmupd_arb_root``, ``lpmupd_arb_node``,
       ``lpmupd_arb_res``, ``lpmupd_arb_host`` and ``aclupd_arb_acc``, and
       ``arb_pipe_*`` and ``arb_probe_acl`` at the banks) matched the arbiter
       rows by name, although they go from the engine straight to the bank.
       The two rows add up to 3,500 ps for a path of 2,750 ps, so
       ``brl_lpm_upd`` had 600 ps for them and missed setup by 380 ps from
       ``lpmupd_key_walk`` to ``lpmupd_arb_node`` in ``make synth
       BUILD=small UNIT=brl_lpm_upd``.
     - medium
     - The access words keep the unit row on both sides. Only the valids,
       grants, use bits and strobes take the arbiter rows.
     - ``make synth BUILD=small UNIT=brl_lpm_upd`` (now -180 ps on the same
       path, which is logic deeper than the unit row allows and is listed
       in the README's known issues). ``brl_lpm_pipe``, ``brl_acl_upd`` and
       ``brl_acl_probe`` only gain time from the change, and only the
       pipe has been run again.
   * - 29
     - Found by the port budget check of ``make synth``. The pipe's
       root-bank use bit is two gates from ``brl_key``'s intake register, so
       the arbiter path of that bit starts in ``brl_key``. The unit row on
       ``key_pipe_intake`` and the arbiter row on ``pipe_arb_root_use`` left
       the gates -500 ps, and ``make synth BUILD=small UNIT=brl_lpm_pipe``
       missed setup by 576 ps on that path.
     - high
     - The intake ports get a row of their own with 150 ps in ``brl_key``
       and 150 ps in the pipe, which with the wire is the 600 ps that the
       arbiter rows give the pipe as the sender.
     - ``make synth BUILD=small UNIT=brl_lpm_pipe`` (+74 ps on the root use
       bit, the unit's worst setup slack), ``make synth BUILD=small
       UNIT=brl_key`` (+28 ps from the intake register to
       ``key_pipe_intake``) and ``make pnr BUILD=small UNIT=brl_key``
       (+8.8 ps at WC on the same path, the unit's worst routed setup
       slack)
