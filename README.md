# Barite-LPM

Barite-LPM is an SRAM-based route and ACL lookup engine. Every clock it accepts
one lookup and answers, at a fixed latency of 37 clocks, the VRF-qualified
IPv4 or IPv6 longest-prefix match and the five-tuple ACL classification of that
request. Routes live in a tree-bitmap trie of stride 4 (16 levels, one SRAM bank
per level) with IPv6 /128 host routes in a two-way hash, and ACL rules in up to
16 tuples of two-way cuckoo tables. Hardware update engines change both tables
through the lookups' idle bank slots without stalling or corrupting a lookup.

```
 cmd AXIS 128b ──► brl_cmd ──► route cmds ──► brl_lpm_upd ◄──► brl_alloc
 AXI4-Lite ◄────►     │     ──► ACL cmds ───► brl_acl_upd        │
 cpl AXIS 64b ◄──     │  (in-order completions)  │        │        │
                      │               update-side bank requests    │
                      │                          ▼        ▼        ▼
                      │                       brl_slot_arb (per bank, 1-in-32 bubble)
                      │                          │        │
 lookup req ──► brl_key ─► brl_lpm_pipe (root, L0..L15, result bank, host ways)
 result ◄────── (result FIFO, credits) ◄─ merge ◄─ brl_acl_probe (tuple banks, stash)
```

## Features

- One lookup per clock, 37 clocks of latency for every lookup, results in order
  with credit-based backpressure.
- 4,096 VRFs, IPv4 /0 to /32, IPv6 /0 to /64 and /128 host routes (large build).
- ACL of up to 16 tuples, each a two-way cuckoo table with a four-entry stash,
  priority resolution across tuples, two versions with an atomic commit.
- Hardware route add and delete with copy-on-write arrays, one-word commits,
  node collapse, a quarantine for freed arrays and a delete reserve.
- 128-bit AXI4-Stream commands with in-order 64-bit completions, AXI4-Lite
  status and counters, and a C register header (`include/brl_regs.h`).
- Two builds from one source: `small` (256 VRFs, 8 tuples) and `large`
  (4,096 VRFs, 16 tuples).

The ports, commands, results, registers and ordering rules are in
`doc/interface.rst`. The microarchitecture is in `doc/design.rst` and the
design review in `doc/design_review.rst`.

## Using it

```
make lint                       # Verilator -Wall and slang, both builds; Verible format check
make test BUILD=small SEED=11   # unit and top-level tests of one build
make elab                       # Yosys elaboration: no latch, loop, undriven or multi-driven net
make mutants                    # deliberate one-line RTL bugs, each run against its unit test
make synth BUILD=small          # ORFS synthesis on ASAP7 at 400 MHz (BUILD=large too)
make pnr BUILD=small            # ORFS place and route of the small build (not yet run)
make perf                       # long tests: figures, capacity and allocator wear
```

CI runs `.ci/run`, which calls `make lint`, `make test BUILD=small SEED=11`,
`make test BUILD=large SEED=11`, `make elab` and `make mutants`. Every test
prints `TEST PASSED` or `TEST FAILED`, and `make test` closes with a count line.
A test listed in `dv/tests/known_issues.txt` may fail without failing the run.

## Measured results

The test figures with a target are also checks in the tests that measured
them. The cell count and slack come from the synthesis reports.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Lookup latency | at most 48, identical | 37 clocks for every lookup, both builds | `latency_throughput` and every top-level test (`make test`) |
| Throughput, no updates | 1 result per clock | 3,999 results in 3,999 clocks | `latency_throughput` (`make test`) |
| Throughput, both engines saturated | at least 31 per 32 clocks | worst 32-clock window 31, 7,964 results in 8,219 clocks | `latency_throughput` (`make test`) |
| ACL insert at 50% load, 90% lookups | at most 200 clocks | 28.8 clocks (unit), 97.7 to 98.8 clocks (top level, small build, inserts made one at a time) | `unit_acl_upd` (`make test`), `perf_acl_load` (`make perf`) |
| Route command at 90% lookups | at most 400 clocks on a 100K-prefix table | 135.2 clocks back to back and 122.5 one at a time, on a 3,000-prefix table of the large build | `perf_route_mix +PREFIXES=3000` (`make perf`) |
| Route command at 100% lookups | none | 628 clocks (small), 688 (large) | `latency_throughput` (`make test`) |
| Cells, small build | about 60K (design review) | 466,056 cells and 132 SRAM macros | `make synth BUILD=small` |
| Setup slack at 400 MHz, slow corner, before placement | no negative slack | +713 ps on data paths | `make synth BUILD=small` |

Cells per unit from `make synth BUILD=small`: brl_acl_upd 170,259,
brl_acl_probe 78,735, brl_lpm_upd 77,918, brl_alloc 54,013, brl_lpm_pipe
45,998, brl_cmd 19,068, brl_key 16,511, top-level glue 3,554. That run
predates the page-list allocator. Synthesized alone
(`make synth BUILD=small UNIT=brl_alloc`), brl_alloc now takes 10,070 cells
and 9 SRAM macros against its budget of 12K, with +521 ps of setup slack
before placement.

`make mutants` runs all 30 deliberate test bugs in `dv/mutants/table.csv`,
each against its own unit test: 26 killed, one proved equivalent with eqy, two
waived and one survivor (row 33). The run took 3,431 s of CPU, at least 14
minutes on 4 cores. See `doc/mutants.rst`.

## Known issues

- The small build synthesizes to 466K cells against the budget of about 60K.
  brl_acl_upd (path store and hash trees) and brl_acl_probe (64 compares of 315
  bits, 16 hashes) are the largest. `make pnr BUILD=small` has not been run.
- `make synth BUILD=large` has not been run. The small build took about 70
  minutes of synthesis here.
- The route command figure has not been measured on the 100K-prefix table.
  The large build simulates at about 1,100 clocks per second, so loading the
  table takes about 3 hours. The capacity tests `cap_host`, `cap_acl` and
  `cap_v6_48` have only run at reduced sizes (6,000 host routes on the large
  build, every rule and host route of the small build).
- Freed arrays now merge in their pages. `rotated_fill` (16,384 /24s added
  to 1,024 nodes in rotation, small build) passes with no table full, and every
  bank still had a wholly free page at the end. It took 850 s of wall-clock time
  on a shared machine (284 s of processor time), so it stays in `make perf`.
  Pages can still fragment, which `LARGEST_CLASS` shows.
- `route_churn` (small build, `make perf`) passes, but it never holds the
  table near 90% of the result bank. Its mix of /21 to /24 prefixes in random
  /20s fills node bank L5 (4,096 words) with level-5 nodes first. The first
  table full came at 5,452 of 32,768 result slots (16.6%), when L5 held 3,972
  words of live arrays beside its 120-word delete reserve and the add needed a
  run of 3 granules where the longest free run was 2. In every bank the words
  held match the live arrays after the fill, after the churn and after every
  route is deleted, so nothing leaks. The churn then fragments L5 further. At
  its end L5 had 624 free words outside the reserve and no run longer than 2,
  and 10,549 of its 50,000 commands answered table full. The model allows table
  full while a bank's free words could all lie in runs shorter than the array,
  which is a weak bound for arrays of two or more granules, and only the first
  200 answers are checked. `route_flap` has not been run on the page-list
  allocator.
- ACL cleanup after a commit that follows more than 16 written buckets per
  way sweeps every bucket of the touched tuples. In `perf_acl_load` (small
  build, 200 single stage adds, then a commit) it took about 1,400 polls of
  `STATUS`, several thousand clocks, and the next ACL command waits for it.
- Both cuckoo searches (host routes and ACL) follow one random path without
  backtracking, so table full can come while another path exists. ACL tuples
  first report table full at 456 of 512 slots (small) and 1,632 of 2,048
  (large), above the rated 50%.
- Mutant row 33 (reset value of `probe_valid_s2` in brl_acl_probe) survives
  the probe unit test and has no waiver, so `make mutants` fails. The test
  needs a check that no ACL hit comes out without a lookup after a reset in
  mid-stream.
- The coverage and formal targets are not built yet.
- CI took 27 minutes on an 8-core machine, above the 10-minute aim, and will
  take longer on 2 cores. Verilator inlines every task call of the test
  program into one C++ function, which `run_tests.sh` compiles at -O0.
- The checkers' ownership and bank-copy properties use associative arrays and
  run in simulation only. The reset checks of the checkers and of the
  testbench start at the second rising edge of a reset, because in simulation
  a reset that is already low at time 0 reaches the flops behind the reset
  synchronizer only at the first rising edge. CI runs seed 11 only.
