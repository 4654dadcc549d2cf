# Barite-LPM

Barite-LPM is an SRAM-based route and ACL lookup engine. Every clock it
accepts one lookup and answers, at a fixed latency of 40 clocks, the
VRF-qualified IPv4 or IPv6 longest-prefix match and the five-tuple ACL
classification of that request. Routes live in a tree-bitmap trie of stride 4
(16 levels, one SRAM bank per level) with IPv6 /128 host routes in a two-way
hash, and ACL rules in up to 16 tuples of two-way cuckoo tables. Hardware
update engines change both tables through the lookups' idle bank slots without
stalling or corrupting a lookup. The repository also holds Barite-TM, a
shared-buffer traffic manager with lossless classes, described under
[Barite-TM](#barite-tm).

```
 cmd AXIS 128b ──► brl_cmd ──► route cmds ──► brl_lpm_upd ◄──► brl_alloc (own RAM: page maps, lists)
 AXI4-Lite ◄────►     │     ──► ACL cmds ───► brl_acl_upd
 cpl AXIS 64b ◄──     │  (in-order completions)  │        │
                      │          update-side bank requests│
                      │                          ▼        ▼
                      │                       brl_slot_arb (per bank, 1-in-32 bubble)
                      │                          │        │
 lookup req ──► brl_key ─► brl_lpm_pipe (root, L0..L15, result bank, host ways)
 result ◄────── (result FIFO, credits) ◄─ merge ◄─ brl_acl_probe (tuple banks, masks, stash)
```

## Features

- One lookup per clock, 40 clocks of latency for every lookup, and results in
  order with credit-based backpressure.
- 256K IPv4 and 64K IPv6 prefixes in 4,096 VRFs, with IPv4 /0 to /32, IPv6 /0
  to /64 and 64K IPv6 /128 host routes (large build).
- ACL of 16K rules in 16 tuples (large build), each tuple a two-way cuckoo
  table with a four-entry stash, with priority resolution across tuples and two
  versions with an atomic commit.
- Hardware route add and delete with copy-on-write arrays, one-word commits,
  node collapse, a quarantine for freed arrays and a delete reserve. The
  allocator keeps every bank in pages of 32 granules with a free map each, so
  freed neighbours merge.
- 128-bit AXI4-Stream commands with in-order 64-bit completions, AXI4-Lite
  status and counters, and a C register header (`include/brl_regs.h`).
- Two builds from one source, `small` (256 VRFs, 8 tuples) and `large`
  (4,096 VRFs, 16 tuples).

Release 1.0 is out. The sources have since rebuilt the route pipe and the
boundary between the two ACL units for layout, which moved the lookup latency
from 38 to 40 clocks. Release 1.1 waits for the layouts of that logic (see the
known issues), so the `VERSION` register at 0x004 still reads 0x00010000, with
the major number (1) in bits [31:16] and the minor number (0) in bits [15:0].

The documents are in `doc/`. The interface specification gives the ports,
commands, results, registers and ordering rules, and the microarchitecture
notes describe the units. The design review lists the faults found in the
architecture with the test that covers each, and the mutant notes describe the
deliberate test bugs that check the unit tests.

## Building and testing

```
make lint                       # Verilator -Wall and slang, both builds of both blocks, and the Verible format check
make test BUILD=small SEED=11   # unit and top-level tests of one build
make test EXTRA_SEEDS="3 5"     # the same, then seeds 3 and 5 on the same compile
make test SEED=5 REBUILD=1      # compile again even though no source or flag changed
make test-builds SEED=11        # both builds' tests of both blocks in parallel, and make test-macros beside them
make test-macros                # the small build's busiest top-level tests on the SRAM macro grid
make elab                       # Yosys elaboration of both blocks: no latch, loop, undriven or multi-driven net
make coverage                   # line, branch and cover-point coverage of the CI tests
make formal                     # SymbiYosys proofs at small sizes
make mutants                    # deliberate one-line RTL bugs, each run against its unit test
make synth BUILD=small          # ORFS synthesis on ASAP7, timed at 400 MHz after buffering (BUILD=large too, UNIT= one unit)
make pnr BUILD=small            # ORFS layout of every unit of the small build, then of the whole build from them
make gates                      # gate-level test of the small build's netlist in Icarus
make perf                       # long tests: full-size figures, capacity and allocator wear
```

CI runs `.ci/run`, which calls these targets in turn and prints the wall time
of each:

- `make lint` and `make elab`
- `make test-builds SEED=11 COVERAGE_BUILD=small EXTRA_SEEDS=17
  EXTRA_SEEDS_BUILD=small`, which runs the tests of both builds of both
  blocks at seed 11, compiles the engine's small-build tests with coverage,
  runs the small builds again at seed 17, and runs `make test-macros` at seeds
  11 and 17
- `make coverage COVERAGE_FROM=build/small`, which merges the seed-11 data of
  that run instead of building the tests again
- `make formal`, beside the test builds, and `make mutants`

Every test prints `TEST PASSED` or `TEST FAILED`, and each build's run closes
with a count line. The run includes `hash_columns`, which checks the index
columns of the ACL and host hashes of every build. A run at a further seed is
named after its test and seed (`route_random@17`), and its logs go in
`build/<build>/logs/seed<n>/`. A test listed in `dv/tests/known_issues.txt`
(or, for the traffic manager, `dv/tm/tests/known_issues.txt`) may fail
without failing the run, and every one listed is also under the known issues
below.

`make test-macros` runs 38 top-level tests of the small build on the SRAM
macro grid that synthesis builds, where the other simulations use a plain
array. Its count line is `test-small-macros`, and a failure fails CI like any
other test. The microarchitecture notes explain the choice of tests under
"SRAM macro grid".

## Measured results

Test figures that have a target are also checks in the tests that measured
them. Cells and slack come from the synthesis reports, before placement and
after the buffering that `make synth` does on the netlist. Rows marked "(1.0)"
come from the logic of release 1.0, at a lookup latency of 38 clocks, and were
not run again on the current sources. The other rows come from the current
sources. The long runs ran beside each other and beside other work, so their
wall times are those of a busy machine.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Lookup latency | at most 48, identical | 40 clocks for every lookup, both builds | `latency_throughput` and every top-level test (`make test`) |
| Throughput, no updates | 1 result per clock | 3,999 results in 3,999 clocks | `latency_throughput` (`make test`) |
| Throughput, both engines saturated | at least 31 per 32 clocks | worst 32-clock window 31, and 7,962 results in 8,170 clocks (small) and 7,961 in 8,168 (large) | `latency_throughput` (`make test`) |
| Route command at 90% lookups | at most 400 clocks on a 100K-prefix table | mean 150.4 clocks per add (106 adds) and 163.1 per delete (94 deletes) on the loaded table of 79,872 IPv4 and 20,128 IPv6 prefixes, from 133.0 and 136.5 in 1.0. 1,000 commands back to back complete 150.7 clocks apart. The load took 154.5 clocks per prefix with no table full, and 100,000 probes match the model | `perf_route_mix` (`make perf`, large build, 17 min) |
| Route command at 100% lookups | none | mean 406.2 clocks (small) and 406.6 (large) over 114 commands, from 390.6 and 393.4 at a latency of 38 | `latency_throughput` (`make test`) |
| ACL insert at 50% load, 90% lookups | at most 200 clocks | mean 34.8 clocks over 1,638 inserts from 45% to 50% load (large), and in 1.0 34.5, with 35.7, 35.2 and 35.2 at seeds 1, 2 and 3 and 94.8 over 204 inserts (small). 24.6 (small) and 29.5 (large) in the unit test of 1.0 | `perf_acl_load` (`make perf`), `unit_acl_upd` (`make test`) |
| ACL command after a commit | none | accepted 5 clocks after the commit completes, after batches of 16, 200 and 1,000 adds, and completed 376, 4,909 and 22,706 clocks later, behind the cleanup | `perf_acl_load` (`make perf`, large build, 54 s) |
| ACL capacity (1.0) | 16K rules | 16,384 rules over 16 tuples with no table full, and every rule matches (seeds 11, 1, 2 and 3) | `cap_acl` (`make perf`, large build, 39 to 111 s) |
| Host route capacity (1.0) | 64K IPv6 /128 | 65,536 host routes with no table full, and every one matches (seeds 11, 1, 2 and 3) | `cap_host` (`make perf`, large build, 4 to 11 min) |
| Route capacity (1.0) | 256K IPv4 and 64K IPv6 | 262,144 IPv4 prefixes of the realistic mix and 65,536 IPv6 /48s, each alone in its level-11 node, added in random order with no table full, and all 327,680 match | `cap_routes` (`make perf`, large build, 57 min) |
| Route capacity, /48s first (1.0) | 256K IPv4 and 64K IPv6 | 65,536 lone IPv6 /48s, then 262,144 IPv4 prefixes, with no table full, and every prefix matches | `cap_v6_48` (`make perf`, large build, 64 min) |
| Rotated fill, small build (1.0) | no table full | 16,384 /24s in rotation over 1,024 nodes with no table full | `rotated_fill` (`make perf`, 4 min) |
| Route flap, small build (1.0) | no table full, no lost words | 20,000 add and delete pairs at 85.6 clocks per command, with no table full and free words per bank unchanged | `route_flap` (`make perf`, 6 min) |
| Route churn, small build (1.0) | no leak | first table full at 5,451 of 32,768 result slots (16.6%), and every word is free again once the table is emptied | `route_churn` (`make perf`, 6 min) |
| Small build's long tests at seed 3 (1.0) | as for seed 11 | all four pass. `route_flap` takes 85.7 clocks per command with no table full and free words unchanged, `rotated_fill` has no table full, `route_churn` reaches its first table full at 5,412 of 32,768 result slots (16.5%) with no leak, and `perf_acl_load` takes 95.3 clocks over 204 inserts | `make perf PERF_LARGE= SEED=3` (4 min) |
| Cells, small build | about 190K, per unit below | 191,059 cells and 145 SRAM macros, 224,854 after 33,795 buffers | `make synth BUILD=small` (36 min beside other work) |
| Setup slack at 400 MHz, slow corner, small build | no negative slack | +825 ps on clocked paths after buffering, reset recovery +2,205 ps and removal +61 ps | `make synth BUILD=small` |
| Cells, large build | none | 407,962 cells and 1,548 SRAM macros (brl_acl_probe 219,329, brl_lpm_pipe 114,895, brl_acl_upd 24,576, brl_lpm_upd 24,323, brl_alloc 13,591, brl_cmd 7,197, brl_key 3,923, glue 128), 507,748 after 99,786 buffers | `make synth BUILD=large` (67 min beside other work) |
| Setup slack at 400 MHz, slow corner, large build | no negative slack | +851 ps on clocked paths after buffering, reset recovery +2,205 ps and removal +61 ps | `make synth BUILD=large` |
| Slack at banks of more than 32 macros, large build | at least 500 ps into and out of the macros, before placement | all 12 banks meet. Into the macros from +1,955 ps (result lanes 1 and 2) to +2,076 ps (host way 1), and out of them from +1,129 ps (level 5) to +2,214 ps (host way 1) | `make synth BUILD=large` |
| Small build on other seeds (1.0) | every test passes | all 62 top-level and 9 unit tests pass at seeds 1 to 5 and 11 on one compile (427 passed with `hash_columns`). One seed's tests take 97 to 113 s of simulation | `make test BUILD=small EXTRA_SEEDS="1 2 3 4 5"` |
| Large build on other seeds (1.0) | every test passes | all 71 tests pass at seeds 1, 2 and 3 on one compile (214 passed with `hash_columns`) | `make test BUILD=large SEED=1 EXTRA_SEEDS="2 3"` |
| Line and branch coverage | 90% each | 98.9% of lines (2,492 of 2,520) and 99.0% of branches (754 of 762), with 55 of 55 cover points hit | `make coverage` |
| Simulation speed, large build, 90% lookups | 20,000 clocks per second | `route_random` ran at 39,562 in the last run of `.ci/run`, with a synthesis of the traffic manager beside it, and at 18,118 and 23,151 in two earlier runs with layouts and other builds beside them, and the long tests of `make perf` at 16,742 (`perf_route_mix`) and 16,921 (`perf_acl_load`) on a loaded machine. In 1.0 it ran at 16,270 to 24,484 under lighter load | every test prints it (`make test`, `make perf`) |
| Top-level tests on the SRAM macro grid, small build (1.0) | every test passes | all 38 pass at seeds 11 and 17 in CI, and at seeds 1, 2 and 3 (115 passed with `hash_columns`) | `make test-builds`, `make test-macros SEED=1 EXTRA_SEEDS="2 3"` |
| CI wall-clock time | about 30 minutes with coverage, formal and mutants (10 minutes for lint, test and elab alone) | 656 s (10.9 min) for all six targets on a clean clone with an empty HOME, with a synthesis of the traffic manager beside it, of which `make test-builds` took 531 s (145 small runs at seeds 11 and 17, 73 large, 77 on the macro grid, and 66 and 33 runs of the traffic manager's small and large builds) and `make mutants` 100 s. The longest test is `vrf_fill` on the large build (75 s) | `.ci/run` |

Cells per unit in the small build, before buffering:

| Unit | Budget | Cells (`make synth BUILD=small`) |
|---|---|---|
| brl_acl_probe | 73K (50K and the stash's 23K) | 83,818 |
| brl_acl_upd | 17K (40K less the stash's 23K) | 22,515 |
| brl_lpm_pipe | 35K | 41,427 |
| brl_lpm_upd | 25K | 22,230 |
| brl_alloc | 12K | 10,012 |
| brl_cmd | 12K | 7,095 |
| brl_key | 8K | 3,857 |
| top-level glue with brl_slot_arb | 8K | 105 |

`make formal` passes eight tasks. The ordering proofs of brl_key (results
never lost, duplicated or reordered, and no request without a free FIFO entry),
brl_slot_arb (no update in a lookup's slot, and every waiting update granted
within the bubble period) and brl_cmd (every accepted command completed once,
in order) are unbounded. The proof that an array on a free list is never
visible to a lookup in flight is bounded at 22 clocks from two starting
points, and the proof that a displaced ACL rule matches in every clock at 35
clocks after seven warm-up adds. Each bounded proof has a cover task showing
that its depth reaches a release or a move.

`make mutants` runs the 31 deliberate test bugs of `dv/mutants/table.csv`,
each on a copy of `rtl/` against its own unit test. 28 are killed, one is
proved equivalent with eqy (row 5) and two are waived with their reasons
(rows 17 and 23). The run took 100 s in the last run of `.ci/run`.

`make pnr BUILD=small` lays out the small build (ASAP7, 400 MHz, both
corners) in two steps. It first takes every unit alone, two at a time,
through the whole flow to a routed block with its LEF and Liberty abstracts.
It then places and routes `brl_top` with the hardened units as blocks and the
top-level glue and `brl_slot_arb` as cells, and so times every path between
two units as a real path. The whole-build step takes only abstracts whose
recorded source hash matches the current sources. `syn/signoff.sh` prints
this table. Slack is in ps, taken from the extracted wires of the routed
design with the port budgets of the microarchitecture notes ("Ports and
constraints"), and area is that of the cells and macros. Cells include the
buffers of layout. Memory is the peak of the largest process of a run, and
time is its wall time on a machine shared with other work. The whole-build
row adds the cells and macros of the top level and the hardened units, and
gives the worst slack, the largest memory and the summed time of those runs.

| Unit | Cells | Macros | Area (um²) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Ports | Peak memory | Wall time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| brl_slot_arb | 241 | 0 | 20 | +43.4 | +33.9 | +130.1 | +24.8 | 0 | 137 | 1.1 GB | 5 min | pass |
| brl_key | 5,063 | 1 | 3,460 | +8.8 | +29.0 | +85.4 | -0.3 | 0 | 974 | 3.8 GB | 22 min | miss, hold at BC (known issues) |
| brl_cmd | | 0 | | | | | | | 1,520 | | | not run to the end |
| brl_alloc | | 9 | | | | | | | 572 | | | not run |
| brl_lpm_upd | | 0 | | | | | | | 5,370 | | | not run |
| brl_lpm_pipe | | 86 | | | | | | | 5,340 | | | not run |
| brl_acl_upd | | 1 | | | | | | | 4,055 | | | not run |
| brl_acl_probe | | 48 | | | | | | | 3,963 | | | not run |
| whole build | | | | | | | | | | | | not run |

brl_slot_arb and brl_key were laid out from the current sources with these
port budgets, whose delays refer to the clock pin of the register at the
median of each unit's clock tree. The intake path between the two units has
a budget split of its own ("Ports and constraints" in the microarchitecture
notes). brl_key meets setup at both corners and misses hold at BC by 0.3 ps
inside the unit, which is under the known issues. Its first run with these
budgets gave +89.0 ps of setup at WC and -5.2 ps of hold at BC on the same
hold path, and the figures above are from its second run. brl_cmd was last
laid out with an earlier set of budgets, and that run was stopped in routing.
The other units were not laid out with these constraints, so their rows and
the whole-build row are empty, and the whole-build step has not yet run on
`brl_top`. The figures of release 1.0 came from earlier sources and
constraints and are no longer in the table. The port bits of the units that
were not laid out come from the elaboration of the current sources (`yosys -p
"read_slang -f rtl/brl_small.f --top <unit>; stat"`). The largest, 5,370 on
brl_lpm_upd, takes about 150 um of core edge at the pin spacing of
`syn/config.mk`, less than the 360 um edge of the core that its cells give it.

The gate-level check (`make gates`) passes on the netlist of `make synth
BUILD=small` of the release commit. Started from unknown values in Icarus,
every control output is known after reset, and 13 commands and 26 lookups
match the model. It took 13 minutes. It has not been run on the current
sources.

## Barite-TM

Barite-TM is a shared-buffer traffic manager for four 100G ports, built in
this repository beside the lookup engine and usable alone. It has its own top
(`brl_tm_top`), package, file lists, tests, documents and register header
(`include/brl_tm_regs.h`), and it shares only the RAM wrappers, the FIFOs and
the reset synchronizer with Barite-LPM. Packets arrive already classified with
an egress port and a class. Each is admitted whole into a buffer of 128-byte
cells or dropped whole and counted, queued per egress port and class, and sent
under strict priority and DWRR. Lossless classes raise PFC (xoff) before the
buffer that an ingress port and priority may use runs out, and keep headroom
for the data on the wire.

```
 in AXIS x4 ──► brl_tm_ingress x4 ──► admission request ──► brl_tm_admit ──► xoff[4][8]
 (256b, tuser)   (skid FIFO in RAM,   ◄── admit / drop ────     ▲  (pools, thresholds,
                  pointer log)                                  │   releases)
                      │ cell writes, links, replays             │ releases
                      ▼                                         │
                 brl_tm_buf (8 banks of 4 x 256b lanes, link banks, free lists)
                      │ cell reads                        ▲
                      ▼                                   │
 out AXIS x4 ◄── brl_tm_egress x4 ◄── descriptors ── brl_tm_queue ◄── enqueue (ingress)
                      ▲ pick window           ▲ dequeue
                      └──── brl_tm_sched x4 ──┘ ◄── pause[4][8]
 AXI4-Lite ◄──► brl_tm_csr (configuration, counters in RAM, sticky errors, irq)
```

Features:

- Four ingress and four egress AXI4-Streams of 256 bits, one packet admitted
  and one dequeued per clock, and the idle latency from the last ingress beat
  to the first egress beat at most 32 clocks.
- 32 queues (four ports by eight classes) in a shared buffer of 2,048 cells
  (small build) or 16,384 (large).
- MIN per queue, an ingress reserve and headroom per lossless ingress pair, and
  a shared pool under dynamic thresholds with alpha from 1/64 to 8, with the
  pool of each packet recorded so that its release undoes exactly what it
  took.
- PFC xoff and xon per ingress port and priority with a floor and hysteresis,
  and received pause honoured at the pick.
- Seven counted drop reasons, statistics counters in RAM, sticky errors and an
  interrupt.

The traffic manager's documents are its interface specification
(`doc/tm_interface.rst`: ports, packet flow, admission and PFC, reset, rates
and registers), its microarchitecture notes (`doc/tm_design.rst`) and its
design review (`doc/tm_design_review.rst`). Its targets take `BLOCK=tm`, and
the engine's commands are unchanged:

```
make test BLOCK=tm BUILD=small SEED=11   # unit and top-level tests of the traffic manager
make synth BLOCK=tm BUILD=small          # ORFS synthesis of brl_tm_top, timed at 400 MHz after buffering
make lint BLOCK=tm                       # lint of the traffic manager alone (make lint takes both blocks)
```

Its reference model (`dv/tm/ref/brl_tm_ref_pkg.sv`) keeps every packet's
expected fate, the order of every flow and the admission pools as the ports
show them. Every top-level test checks each delivered packet byte for byte
against it, every counter against its count, and, after draining, that every
occupancy register reads zero and that all cells of the buffer can be filled
again.

Measured on the current sources. Each figure that has a target is a check
in the test that measured it, and the small build's figures are from seed 11.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Egress rate, 129 B to 9,216 B, permutation of the ports at one beat per clock | at least 0.99 beats per clock per port | 0.9973 to 0.9977 (small), nothing dropped | `tm_line_rate` (`make test BLOCK=tm`) |
| Packets per clock, 64 B on every port | one admitted and one dequeued per clock | 1.0000 taken and 0.9980 forwarded | `tm_small_packets` |
| Ingress share, 64 B on every port | within 5% | 0.2500 packets per clock on each port, no spread | `tm_small_packets` |
| One queue of 32 B packets on one port | one packet per clock | 1.0000 | `tm_queue_drain` |
| Idle latency, last ingress beat to first egress beat | at most 32 clocks | 21 clocks | `tm_latency` |
| Start of a paused class after pause | at most 32 clocks | at most 16 clocks, with pause raised at every beat offset of 32 B to 9,216 B packets | `tm_pause` |
| Start of a waiting DWRR class on an idle port | ceil(9,216 / Q) + 18 clocks (23 at the reset quantum) from the latest of its pause falling, the last beat of the packet in progress and its queuing | at most 16 clocks (9,216 B) and 12 clocks (64 B and 129 B) after a pause falls, and 54 clocks of margin on every start with quanta down to 1 byte | `tm_pause_restart`, `tm_bounds` |
| Last ingress beat to queuing, seen through `QUEUE_PACKETS` | counted by a read 134 clocks after the last beat (84 to the queue and the counters' 50) | counted by a read 21 clocks (small) and 22 clocks (large) after the last beat, with the admission round robin busy on all four ports | `tm_bounds` |
| One queue drained while three ingress ports write one-beat packets every clock | one packet per clock, and pause honoured within 32 clocks | 1.0000 packets per clock from the held queue, at most one idle clock while a packet was owed, and 11 clocks from pause to the last start | `tm_buf_write_starve` |
| High-water marks after `CONTROL[17]` | zero, then the highest counts after later admissions | every peak register equal to the model after the clear, a drain and three admissions | `tm_peak_clear` |
| DWRR byte share | within 2% of the quantum share over 10,000 packets per class | largest relative error 0.0007 | `tm_dwrr` |
| Lossless incast, three ports into one, sender response 100 clocks | no lossless packet lost | none lost, in order and byte-exact, with HR 240 cells from the formula, and xoff rising 47 to 61 times per pair | `tm_incast_lossless` |
| Alpha 8 on paused lossy queues | reservations never pass the buffer | 24 packets of 72 cells admitted one at a time, 1,728 cells of S = 1,792 | `tm_alpha8_paused` |
| Cells free after every test | every cell | all 2,048 (small) and 16,384 (large) cells free and filled again after the drain, and every occupancy register reads zero | every top-level test |
| Tests, both builds | every test passes | 26 top-level and 7 unit tests pass on each build at seed 11, and the small build's again at seed 17 | `make test-builds` in `.ci/run` |
| Cells, small build | at most 60K before buffering | 168,233 cells and 293 SRAM macros (brl_tm_buf 84,444, brl_tm_admit 17,882, brl_tm_queue 12,725, brl_tm_csr 12,583, four brl_tm_sched 4,740 each, four brl_tm_ingress 3,141 each, four brl_tm_egress 2,174 each, glue 5), 195,396 instances after 27,163 buffers. The budget is missed (known issues) | `make synth BLOCK=tm BUILD=small` (12 min beside `.ci/run`) |
| Setup slack at 400 MHz, slow corner, small build | no negative slack | +594 ps on clocked paths after buffering (in brl_tm_admit, from the decision's queue index to `shared_used_q`), with every port on the block's budget row and `rst_n` a false path, reset recovery +2,211 ps and removal +59 ps | `make synth BLOCK=tm BUILD=small` |

## Known issues

None of the issues below is a corrupted result or a hang, and each entry
gives the reason. The traffic manager's entries come first.

- Barite-TM is far over its cell budget: 168,233 cells in `make synth BLOCK=tm BUILD=small` against 60K. Most of it is brl_tm_buf
  (84,444 cells), whose four transmitters each select a 256-bit beat from any
  of the 32 lanes of the eight banks. A bank that serves one read at a time
  would cut that to about 13K but lost 3% to 6% of the read clocks of long
  packets in the unit test, against the 99% line-rate target, so it was not
  taken (microarchitecture notes, "Area and timing"). brl_tm_admit (about
  17.9K against an aim of 12K), brl_tm_csr and brl_tm_queue are over their aims
  too. The budget is an area figure, and no function or test depends on it.
- Barite-TM has no layout yet. `make pnr` does not take `BLOCK=tm`, and at
  its present size the small build could not be laid out whole on this
  machine. Its timing comes from `make synth BLOCK=tm BUILD=small` alone,
  with no wires and an ideal clock.
- Barite-TM has no proofs, mutants or coverage figures. `make formal`,
  `make mutants` and `make coverage` cover the lookup engine only. The
  properties that the traffic manager's architecture asks to prove (no cell
  allocated twice, no broken or cyclic queue list, no counter underflow,
  reservations within the buffer) run as concurrent assertions in every
  simulation of its checkers instead.
- One egress port sends packets of 33 to 64 bytes of one queue at one packet
  every 3 clocks, because the scheduler keeps only one-beat packets in flight.
  The block still forwards one 64-byte packet per clock over its four ports,
  and line rate is promised from 129 bytes. A change of class while one-beat
  picks are in flight waits up to 3 clocks, and a queue that empties under
  its own accepted dequeue can lose a clock.
- The scheduler change that keeps one-beat packets in flight (design review
  of the traffic manager, row 7) has not had a review of its own.
- `out_tvalid` falls inside packets for a few hundred clocks per test at full
  load (287 clocks in `tm_incast_lossless`), when a transmitter loses bank
  conflicts and its TX FIFO runs dry. AXI4-Stream and the interface
  specification allow it, and the rate checks count it, but a MAC that cannot
  take an underrun would need a larger TX FIFO or a start threshold.
- brl_tm_admit's file is still longer than about 600 lines of logic (935
  lines, about 800 of them code) after its xoff and high-water parts moved into
  their own modules. It is a style limit.
- The traffic manager's top-level tests do not reach counter saturation and
  its sticky bit, the CONTROL enables, the counter clear or the write strobe
  merge, and they use the headroom formula at response delays of 50 and 100
  clocks only. `unit_csr` covers the counter clear and the write strobes, and
  no test reaches a counter's saturation. They are limits of the tests.
- The traffic manager's refusal check assumes that a packet's admission is
  decided within 192 clocks of its first beat, which the specification does
  not bound, and xoff is checked against its rules after the block settles,
  not against its 4-clock bound. Across a reset, only packets overtaken by a
  later packet of their flow are checked for refusal, because the ports do
  not show the fate of packets in flight. `tm_buf_write_starve` lets an
  egress port idle for at most 16 clocks while it owes a packet, and a packet
  is owed only once both its last ingress beat and the fall of its class's
  pause are more than 32 clocks old. These two figures are the test's own
  and looser than the idle bound of the interface specification
  ("Scheduling"), which `tm_bounds` and `tm_pause_restart` check. They are
  limits of the checks.
- A last ingress beat with `in_tkeep` all zero counts as one byte. The
  interface specification requires at least one byte on every beat, so only a
  sender that breaks it sees this.
- The bound of 84 clocks from a packet's last beat to its queuing and the
  bound on an idle egress port hold only while every bank of the buffer has a
  free cell (certain while `CELLS_USED` is at most 252, or 2,044 in the large
  build), and the first only while no earlier packet of the same ingress port
  that failed at its last beat still has cells to return. A replayed pointer
  goes back to its free list only in a clock in which no transmitter reads its
  bank, and nothing limits that wait. This was found by reading the logic and
  no test builds the case (`tm_bounds` measured 34 clocks behind failed
  packets). It can delay a packet's queuing and counting, and no packet is
  lost.
- An accepted class write waits `SETTLE_CLOCKS` = 44 clocks after it
  applies, which leaves no clock to spare against the rule that xoff uses the
  new value from the clock after the response. `tm_class_write_xoff` checks
  xoff in that clock after 80 class writes, 48 of which move it, and fails
  with 43 on a copy of the sources at seeds 11 and 17 of the small build and
  seed 11 of the large one.
- After a class write S can stand above its formula for one sweep pass. The
  decisions of the clocks around the apply still use the old class fields,
  and one of them can leave a queue or pair holding more than its new reserve
  after the pass has read that index, so the S that decisions use from 44
  clocks after the apply counts those cells as shared room until the next
  pass ends, at most 44 clocks later. The buffer check of every admission
  still keeps the cells in use within the buffer. This was found by reading
  the RTL, and no test builds the case.
- The class write check decides its last entry with two subtracts after the
  term adders in one clock. The large build of the traffic manager has not
  been synthesized, so its wider sum is not timed.
- A DWRR class with a small quantum leaves its port idle after a largest
  packet of its class, because the scheduler adds one quantum per clock. With
  a quantum of 1 byte the port sat idle for 9,147 clocks in `tm_bounds`. The
  interface specification gives the bound, ceil(9,216 / Q) + 18 clocks, which
  is 23 clocks at the reset quantum of 2,048.

- brl_acl_upd misses setup by 165 ps in `make synth BUILD=small
  UNIT=brl_acl_upd`, on the path from `arb_aclupd_grant` to its entry
  counts, which takes about 965 ps of logic against the 800 ps that the
  arbiter's row leaves a receiver. The ACL read-back between the two ACL units
  has a budget split of its own and meets it on both sides: +185 ps from the
  tuple to the stash key in `make synth BUILD=small UNIT=brl_acl_probe` (the
  unit's worst setup slack) and +177 ps into the engine's decode. Neither unit
  has been laid out with these budgets. It is a budget miss of the unit alone,
  and no fix is made.
- `race_route_oom` and `cpl_all_codes` fill the smallest node bank of levels
  8 to 15 to table full, which takes about 8,000 route adds and about 57 s
  each in the large build. There `cpl_all_codes` deletes only the last 64
  routes, so the bank is shown to come back whole in the small build only, and
  `race_route_oom` runs lookups only in its delete and add rounds, not during
  the fill. They are limits of the tests.
- brl_acl_probe (83,818 cells against 73K) and brl_acl_upd (22,515 against
  17K) are over their cell budgets in `make synth BUILD=small`. The
  stash and its 23K of the engine's 40K moved into brl_acl_probe, whose budget
  is now 73K. The budgets are area figures that no
  function or timing depends on, and the microarchitecture notes break them
  down under "ACL engine and probe".
- Release 1.1 is not made, because only brl_slot_arb (pass) and brl_key
  (hold miss above) have been laid out with the current port budgets, and the
  whole small build has not been laid out
  from its hardened units. `make pnr BUILD=small` now hardens every unit and
  then lays out `brl_top` from their abstracts. A trial of that step with
  brl_slot_arb hardened stopped in macro placement, because a block pin that
  the pin settings put on M6 is off the top level's track grid, and its
  timing showed the hardened block's WC delay at BC as well. Both are open
  (microarchitecture notes, "Physical design").
- brl_key, laid out from the current sources with the split budgets of its
  intake (`make pnr BUILD=small UNIT=brl_key`), meets setup at both corners
  (+8.8 ps at WC, from the intake register to `key_pipe_intake`) and misses
  hold at BC by 0.3 ps, from a read register of its result FIFO to the
  address of its 256x256 macro, whose hold time is 50 ps. The hold repair
  after clock-tree synthesis keeps a 20 ps margin on estimated wires, and the
  routed wires leave this path just short of it. It is the best of two runs,
  and it is not fixed.
- brl_tm_buf answers the ingress writes and frees and the egress reads with
  grants and a cell pointer that are combinational from the valids and
  access words, so `make synth BLOCK=tm BUILD=small UNIT=brl_tm_buf` fails
  its port budget check (1,257 ps of logic from `ing_buf_wr_valid` to
  `buf_ing_wr_ptr`, -1,557 ps of setup). Budget splits would leave each share
  35 ps to 85 ps, so a register on the buffer's grants and pointer is
  expected to be the fix, and it is not made. The unit has never been laid
  out alone, and the whole traffic manager meets timing in `make synth
  BLOCK=tm BUILD=small`.
- Units synthesized alone miss setup on logic deeper than their port budgets
  allow: `make synth BUILD=small UNIT=brl_lpm_upd` by 180 ps (from
  `lpmupd_key_walk` to `lpmupd_arb_node`), and with `BLOCK=tm` brl_tm_sched
  by 103 ps (`cfg` to `boost_q`), and brl_tm_admit by 120 ps (a class
  reserve in `cfg` through the xoff pair state to `u_xoff.pair_state_q`).
  Units synthesized alone also show -8 ps to -23 ps of reset removal at their `rst_n` port, with an ideal clock and no
  buffering of the reset tree. The whole builds meet timing in `make synth`,
  and these are budget misses of the units alone, not fixed.
- The layouts of brl_acl_upd and brl_acl_probe did not finish in two runs
  each, because a run took longer than the machine could give it beside the
  other work. Both ran with about 30,000 ports between them and an 80 um pin
  ring. The tuple masks and the stashes have since moved into brl_acl_probe,
  which leaves each unit with about 4,000 port bits and no ring, and neither
  unit has been laid out since. These are layouts not run to the end rather
  than timing or function failures. The flow's floorplan step now stops on
  brl_acl_upd, whose 166.6 um tall list macro does not fit the 125 um core
  that its cells give it at 40% utilization (see "Ports and constraints" in
  the microarchitecture notes).
- brl_lpm_pipe missed setup by 2,500 ps in its release layout, on paths from
  the host-way macros, which the macro placer spread across the die, into the
  level-0 best match and the route engine's host read data. The RTL now
  registers every bank's inputs and each host-way tile's read data beside the
  macros, at a lookup latency of 40 clocks, and a script places the macros in
  level order. The new layout has not been run, so the unit's timing after
  placement is not known.
- The registers beside the route pipe's banks take brl_lpm_pipe to 41,427
  cells in `make synth BUILD=small`, over its 35K budget.
  About 5,150 of them are the host-way tile registers and about 2,800 the bank
  input registers. The budget is an area figure that no function or timing
  depends on.
- The large build's simulations run below the 20,000 clocks per second aimed
  at when the machine is loaded (`route_random` at 18,118 in a run of
  `.ci/run` with other builds beside it, `perf_route_mix` at 16,742). It is a figure of the testbench's
  speed on a busy machine, and no result depends on it.
- The unit port budgets refer to the clock pin of the register at the middle
  of each unit's clock tree, not to a virtual clock. A virtual clock with the
  insertion delay as its latency needs one range for both corners in one
  constraint file, which gave brl_key 760 hold violations and brl_cmd 692.
  It departs from the plan of a virtual clock per unit, and the
  microarchitecture notes give the reason.
- The timing of the whole builds comes from `make synth`, with no wires and an
  ideal clock, so the 500 ps kept at banks of more than 32 macros stands in
  for the wires and the reset removal slack above will change with a real
  clock tree. It is an estimate short of layout rather than a failing path, and
  only the units laid out alone have been checked with a clock tree.
- The large build's level profile gives each busy level about twice the
  largest need of the full-size test tables at seed 11, which is a judgement,
  and other tables or seeds have not been run at full size. It is a capacity
  margin, and a level that runs out answers table full and leaves the table
  unchanged.
- The small build answers table full from about 3,450 routes of
  `route_random`'s mix, in node banks 9 and 10. The small build has no rated
  route count, every lookup matched the model, and CI's 2,000 commands stay
  below the limit (details under "Level profile" in the microarchitecture
  notes).
- `route_churn` never holds the table near 90% of the result bank, because
  its /21 to /24 mix fills node bank L5 first. It is a limit of the test, no
  leak was found, and the microarchitecture notes give its figures under
  "Level profile".
- Both cuckoo searches (host routes and ACL) follow one random path without
  backtracking, so table full can come while another path exists. It is a
  capacity loss that `acl_fill` sees only above the rated 50% load, and a
  refused add leaves the table unchanged (figures, and the redraw it forced in
  `unit_lpm_upd`, under "ACL engine and probe" and "Test plan" in the
  microarchitecture notes).
- An IPv6 /128 walk reads both host ways, although its report carries only
  the bucket addresses. It costs power in a slot that no lookup or update
  wanted, and no result depends on it.
- A counter clear drops a lookup accepted in its own clock but counts a
  malformed packet whose last beat falls in that clock. The interface
  specification states both edges, and software sees a defined count either
  way.
- The reference model accepts a table full while a bank's free words could all
  lie in runs shorter than the array, which is a weak bound for arrays of two
  or more granules, and it checks only the first 200 such answers. It is a
  limit of the check, and a table full leaves the table unchanged.
- In the formal build, way 1 of the one-bit ACL hash sees 11 of the 315 key
  bits and the two host ways hash alike, which `hash_columns` allows there
  only. It holds only in the formal build, which the proofs use and which is
  never shipped, and the shipped builds pass the full check.
- The race tests cut a route add by reset at 50, 70 and 90% of its measured
  262 clocks, and the ports do not show whether a cut fell in the walk or in
  the writes. It is a limit of what the test can observe, and the table is
  built again and checked after every reset.
- `race_default_action` does not fail a result that shows an older default
  action after a newer one. The interface specification allows either value
  for every lookup in flight across the write, and no run has shown one.
- The `hazard_*` tests give the update engines runs of free slots in which to
  read and then write one bank in consecutive clocks, but the ports do not
  show whether the engines did. It is a limit of what the tests can observe,
  and each test prints the clocks that gave the engines the chance.
- No test is yet shown to depend on the word that a write returns, because
  `hazard_route_copy` also catches its two planted late reads on a RAM model
  that holds read data across writes. It is a weakness of the tests, and the
  design passes on the wrapper that returns the old word and on the macro
  grid.
- Of the five planted late reads that were caught, the race tests and
  `route_random` miss two, and the sixth (in the ACL bank port) is argued
  invisible, not proved. These are bugs planted on copies, not faults of the
  design (see "Late read data probe" in the mutant notes).
- The top-level tests are not shown to catch the planted late read of the
  host engine (L5), because `hazard_host_moves` and `race_host_moves` spun in
  a zero-time draw on it before a test ended with a failure after a million
  draws in one time step, and the probe has not been run since. It is a bug
  planted on a copy and not in the design, and `unit_lpm_upd` catches it.
- The long tests of `make perf` compare one result in 64 with the model while
  updates stream, and every compared result matches. It is a sampling
  limit of the long runs, because tag, order and latency are checked for every
  result and `make test` compares every result.
- The free-list and ACL move proofs of `make formal` are bounded, and the
  route engine's half of the free-list argument (frees only after the commit
  is performed) is checked in simulation, not proved. These are proof limits,
  and the same properties run as concurrent SVA in every simulation.
- The checkers' ownership and bank-copy properties use associative arrays and
  run in simulation only. It is a limit of `make formal`, and every simulation
  runs them.
- Mutant rows 17 (a reset value read only after it is loaded) and 23 (a start
  strobe whose only reader is idle) survive. They are the two plain waivers
  allowed, and `dv/mutants/table.csv` argues for each that the fault changes
  nothing the block does, which is an argument and not a proof.
- The reset checks of the checkers and of the testbench start at the second
  rising edge of a reset, because in simulation a reset that is already low at
  time 0 reaches the flops behind the reset synchronizer only at the first
  rising edge. It is a start-up limit of simulation, and every reset is still
  checked from that edge on.
- The capacity runs of `make perf` (`cap_acl`, `cap_host`, `cap_routes`,
  `cap_v6_48`), its small-build wear runs and the other-seed runs were not
  run again on the current sources, and their rows above are marked (1.0).
  The current sources ran `perf_route_mix` and `perf_acl_load` only. These
  runs take hours, and we expect, without a run, that two more clocks of
  lookup latency leave the tables' capacity as it was.
- CI runs the large build's tests at seed 11 only, and the full-size route
  runs of `make perf` come from seed 11 alone. It is a limit of seed coverage,
  and every other seed run so far passes (results above).
