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
make synth BUILD=large          # ORFS synthesis on ASAP7 at 400 MHz
make pnr BUILD=small            # ORFS place and route of the small build
make perf                       # route and ACL command figures on the large build
```

CI runs `.ci/run`, which calls `make lint`, `make test BUILD=small SEED=11`,
`make test BUILD=large SEED=11` and `make elab`.

## Measured results

Figures come from the tests named with them. `make test` runs on both builds
in CI, and every figure below is also a check in its test.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Lookup latency | at most 48, identical | 37 clocks for every lookup, both builds | `latency_throughput`, every top-level test (`make test`) |
| Throughput, no updates | 1 result per clock | 3,999 results in 3,999 clocks | `latency_throughput` (`make test BUILD=small`) |
| Throughput, both engines saturated | at least 31 per 32 clocks | worst 32-clock window 31, 7,964 results in 8,219 clocks | `latency_throughput` (`make test BUILD=small`) |
| ACL insert at 50% load, 90% lookups | at most 200 clocks | 28.8 clocks mean (small build) | `unit_acl_upd` (`make test BUILD=small`) |
| Route command, 100K prefixes, 90% lookups | at most 400 clocks | not yet measured, see known issues | `perf_route` (`make perf`) |

## Known issues

