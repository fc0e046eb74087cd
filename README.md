# Penstemon-TLB

Penstemon-TLB is the translation subsystem of an eight-core CPU that runs
translated x86-64 code. It turns the virtual addresses of each core's fetch
and data pipes into host physical addresses, in host-native mode, in guest
mode with nested x86-64 guest tables over a four-level host stage 2, and in
guest mode with stage 2 off. It is written in Verilog-2005 and runs on one
clock (450 MHz target in ASAP7) and one active-low asynchronous reset.

This is release 1.0 with the answer-only mark and walk cancellation on a
pipeline flush. The figures below come from runs of this tree.

```
 lookup ports (3 per core)                        invalidation ports
     |        ^ responses                             |      ^ inv_done
     v        |                                       v      |
 +-----------------------------------+          +-----------------+
 | pst_l1tlb, 2 per core             |<========>| pst_sdn         |
 | ITLB 32, DTLB 48, miss queues     |    ||    | batch, epoch    |
 +-----------------------------------+    ||    +-----------------+
     | misses         ^ fills             ||
     v                |                   ||
 +-----------------------------------+    ||
 | pst_xbar                          |    ||
 +-----------------------------------+    ||
     | requests       ^ returns           ||
     v                |                   ||
 +-----------------------------------+    ||
 | pst_l2slice x 4                   |<===||
 | SRAM ways, MSHRs, filters         |    ||
 +-----------------------------------+    ||
     | walk requests  ^ results           ||
     v                |                   ||
 +-----------------------------------+    ||    +-----------------+
 | pst_walk                          |<===||===>| pst_pwc         |
 | 8 walk contexts, step engine      |<-------->| S1WC S2WC NTLB  |
 +-----------------------------------+          +-----------------+
     | reads          | update list
     |                v
     |        +-----------------+
     |        | pst_adupd       |
     |        +-----------------+
     v                v  exclusive pairs
 +-----------------------------------+
 | pst_axi                           |----> AXI4 master
 +-----------------------------------+

 APB4 ---> pst_csr ---> contexts, limits      units ---> pst_ras ---> err_irq
```

## Features

- Per-core ITLB (32 entries, one fetch port) and DTLB (48 entries, two data
  ports), fully associative, hit in the second cycle, parity and duplicated
  valid bits per entry, and an eight-entry merging miss queue per TLB.
- A crossbar that hashes misses to the L2 slices with credits and returns
  fills with an early notice, so a fill never delays a hit.
- A four-slice L2 TLB, 1,024 entries and 8 ways per slice in one-port SRAMs,
  probing 4 KiB, 2 MiB and 1 GiB pages at once, with eight merging MSHRs, a
  park queue, hit-under-miss, parity, tree PLRU and a background scrub.
- Eight walk contexts sharing one pipelined step engine: host-native walks,
  x86-64 four-level guest walks nested in a four-level host stage 2, and
  guest walks with stage 2 off, with 4 KiB, 2 MiB and 1 GiB pages on both
  stages and precise fault records.
- Walk caches: a 64-entry S1WC with IPA tags and path signatures, a 64-entry
  S2WC and a 64-entry NTLB.
- Hardware A, D and access-flag updates by AXI exclusive read and write
  pairs, with retries and re-walk on a changed descriptor.
- An AXI4 master with 16 IDs, exclusive pairs and poison containment.
- A broadcast shootdown of the eight invalidation types, batched under one
  epoch advance, with stale-walk marking and a gate on old fills.
- An answer-only mark on every request outstanding at a command that
  retires its context, so a stage-2 root moves, and a VMID, PCID or ASID is
  reused, with the covering invalidation alone.
- Walk cancellation on a core pipeline flush: a one-cycle flush of any of a
  core's lookup ports cancels its outstanding lookups, frees their IDs at
  once and stops every walk that serves only those lookups, with a count of
  cancelled walks in `CANCEL_COUNT`.
- RAS: parity on every TLB and walk-cache array, walk timeout, poisoned
  reads, retry exhaustion, an error log, counters and a level interrupt.
- An APB4 register block with per-core contexts, shadow registers and an
  atomic commit, and the C header `sw/pst_regs.h`.

The [documentation index](doc/index.rst) lists the interface specification,
the architecture, the unit guides, the design review and the test plan. The
RTL is in `rtl/` (file list `rtl/pst_full.f`, shared localparams in
`rtl/include/`), the testbenches, checkers and tests in `dv/`, the proofs in
`formal/`, the protocol models in `model/` and the flow scripts in `syn/`.

## Running

The test command is `make ci`, which `.ci/run` calls after it installs the
Debian packages it uses and checks that Verilator, slang, Yosys, SymbiYosys
and eqy are on the path. `make ci` runs the CI targets side by side and
prints the wall time and processor time of each. `PST_JOBS`
sets the job count (default `nproc`).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout build |
| `make test` | every unit and top-level test in the `tests.txt` files under `dv/`, on fixed seeds, from random initial state, with assertions on (`make test FILTER=walk` runs the tests whose names contain `walk`) |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or multiply driven net, or a register without reset that is not waived |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make mutants` | rows 1 to 30 (the drawn rows) of the mutation table `dv/mutants.tsv` of deliberate test bugs, each applied to a copy and run against its test, and the equivalence proofs under `dv/eqy/`; `make mutants-all` runs every row (outside CI) |
| `make coverage` | line, branch and expression coverage of the RTL per file, and the test plan's cover points |
| `make model` | rumur checks of the protocol models under `model/` (outside CI) |
| `make synth` | synthesis of the two-core, two-slice build as one design and its slow-corner timing (outside CI) |
| `make pnr` | the OpenROAD flow, unit by unit at reduced sizes from one config and SDC, because the two-core, two-slice build is too large to route here (outside CI) |
| `make netlist-test`, `make netlist-reset` | the two-core smoke test on the netlist of the layout build, and its reset from X in Icarus (outside CI) |

## Measured results

Each figure below is printed as a `PERF` line by the named test, which
`make test` runs, and is from one `make test` run of this tree. The top-level figures are from the full-size build (8
cores, 4 slices, 8 walkers).

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 2 cycles | 2 cycles | `top_perf_l1` |
| L1 hits per port per cycle | 1 | 1.000 | `top_perf_l1` |
| L2-hit fill latency, port idle | 9 cycles | 9 cycles | `top_perf_l2` |
| L2-hit fill latency, hits every cycle on the port | 9 cycles | 9 cycles | `top_perf_l2` |
| nested walks per 100 cycles, 60-cycle memory, warm walk caches, 64 MiB random footprint | 4 | 4.98 | `top_perf_walk` |
| hits per fetch port per cycle during those walks (lowest port) | 1 | 1.000 | `top_perf_walk` |
| single-page invalidation, every lookup port busy, walks in flight | 48 cycles | 9 cycles | `top_perf_inv` |
| eight INVLPGs issued in one cycle | 48 cycles | 16 cycles | `top_perf_inv` |
| nested walks per 100 cycles, walker alone | 4 | 5.24 | `walk_perf` |
| last memory access of a cancelled walk after its flush, walk-throughput load | 16 cycles | none after the flush cycle in 24 flushes with reads in flight | `top_perf_flush` |
| walker's share of that stop, every context cancelled at once | 13 cycles (unit contract) | 10 cycles | `walk_cancel_all` |
| worst lookup answer time, every port missing on faulting and slow pages | the bound of the specification | 42,175 cycles (bound 12,299,893) | `top_bound_stress` |
| the same with a walk limit of 2,000 cycles | the bound of the specification | 9,784 cycles | `top_bound_stress_b` |
| answers of the full-size random test, per run of about 85,000 cycles | none | 2,556 to 4,396 | `top_random`, `_b`, `_c`, `_d` |
| answers of the two-core random test, per run of about 200,000 cycles | none | 21,384 to 39,206 | `top2_random`, `_b`, `_c`, `_d` |

The walk figures are measured with the accessed bits and access flags of the
benchmark's tables set in advance, as the interface specification states
(section Performance targets), so those
walks issue no updates. With those bits clear, so that walks issue hardware
updates, `top_perf_walk` measures 1.58 walks per 100 cycles. That is not the
target's condition.

The random tests answer far fewer lookups than in release 1.0 (19,848 to
49,145 and 52,101 to 90,311), because their table edits issue context-wide
flushes every few hundred cycles, and every miss outstanding at such a
flush is answered without being cached (Known issues).

Unit layouts, each a separate top at the parameters given, from
`syn/config.mk` and `syn/constraint.sdc` (slack in ps, WC the slow corner,
BC the fast corner, all routed with no DRC or antenna violation):

| unit | parameters | cells | area (um2) | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|---|
| `sdn` | `NUM_CORES=2`, `NUM_SLICES=2` | 2,410 | 280.3 | 1,009.9 | 27.6 | 1,322.9 | 2.4 |
| `axi` | defaults | 4,515 | 504.8 | 760.6 | 25.3 | 875.8 | 2.8 |
| `csr` | `NUM_CORES=2`, `NUM_SLICES=2`, `NUM_WALKERS=8` | 6,122 | 710.4 | 129.6 | 34.8 | 596.6 | 1.4 |
| `ras` | `NUM_CORES=2`, `NUM_SLICES=2` | 7,781 | 886.3 | 468.6 | 29.9 | 1,057.0 | 0.4 |
| `adupd` | `NUM_WALKERS=8` | 11,647 | 1,473.3 | 72.2 | 23.5 | 545.8 | 0.3 |
| `xbar` | `NUM_CORES=2`, `NUM_SLICES=2` | 13,642 | 1,722.7 | 177.2 | 34.0 | 612.4 | 2.7 |
| `pwc` | 8 entries in each of `S1WC`, `S2WC`, `NTLB` | 27,188 | 3,931.5 | 93.5 | 38.0 | 850.8 | 0.4 |
| `itlb` | `ENTRIES=8`, `NUM_PORTS=1`, `IS_ITLB=1` | 37,163 | 5,172.7 | 222.5 | 28.5 | 693.4 | 1.8 |
| `walk` | `NUM_SLICES=2`, `NUM_WALKERS=2` | 40,991 | 5,330.0 | 278.8 | 31.7 | 710.2 | 1.1 |

Each row is measured by `syn/pnr.sh <unit>`, which `make pnr` runs for
every unit. The rows of `sdn`, `axi`, `adupd`, `pwc` and `xbar` are of
this tree's RTL of that unit, and the `csr` and `ras` rows of their RTL
before `CANCEL_COUNT`. The `walk` and `itlb` rows are
of the release 1.0 RTL of those units, before the answer-only mark, the
L1's late fill kill and walk cancellation, and have not been run again. `l1tlb` (the
DTLB with both ports) and `l2slice` have no finished layout, because their
detailed routes need most or all of this machine's 23 GB (Synthesis and
layout, section Layout results).

## Known issues

The check results of this tree, the CI time and every failing test, missed
target, unbuilt feature and known weakness are listed in
[Known issues and check results](doc/known_issues.rst).
