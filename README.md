# Penstemon-TLB

Penstemon-TLB is the translation subsystem of an eight-core CPU that runs
translated x86-64 code. It turns the virtual addresses of each core's fetch
and data pipes into host physical addresses, in host-native mode, in guest
mode with nested x86-64 guest tables over a four-level host stage 2, and in
guest mode with stage 2 off. It is written in Verilog-2005 and runs on one
clock (450 MHz target in ASAP7) and one active-low asynchronous reset.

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

Everything below is in the RTL and exercised by `make test`:

- Per-core ITLB (32 entries, one fetch port) and DTLB (48 entries, two data
  ports), fully associative, two-stage lookup with the hit in the second
  cycle, tags {mode, VMID, PCID or ASID, stage-1 root, global, VPN}, parity
  and duplicated valid bits per entry, and an eight-entry merging miss queue
  per TLB.
- A crossbar that hashes misses to the L2 slices with credits and returns
  fills with an early notice, so a fill never delays a hit.
- A four-slice L2 TLB, 1,024 entries and 8 ways per slice in one-port SRAMs,
  probing 4 KiB, 2 MiB and 1 GiB pages at once, with eight merging MSHRs,
  hit-under-miss, parity, tree PLRU and a background scrub.
- Eight walk contexts sharing one pipelined step engine: host-native walks,
  x86-64 four-level guest walks nested in a four-level host stage 2, and
  guest walks with stage 2 off; 4 KiB, 2 MiB and 1 GiB pages on both stages;
  precise fault records.
- Walk caches: a 64-entry S1WC with IPA tags, path signatures and a
  stage-2 block flag, a 64-entry S2WC and a 64-entry NTLB.
- Hardware A, D and access-flag updates by AXI exclusive read and write
  pairs, with retries, re-walk on a changed descriptor and the per-attempt
  rule of the specification.
- An AXI4 master with 16 IDs, exclusive pairs and poison containment.
- A broadcast shootdown of the eight invalidation types with batching under
  one epoch advance, stale-walk marking, the fill epoch rule and the gate on
  old fills.
- RAS: parity on every TLB and walk-cache array, walk timeout, poisoned
  reads, retry exhaustion, an error log, counters and a level interrupt.
- An APB4 register block with per-core contexts, shadow registers and an
  atomic commit, and the C header `sw/pst_regs.h`.

The specification is `doc/interface.rst`, the architecture
`doc/architecture.rst`, the unit contracts `doc/internals.rst`, the design
review `doc/design_review.rst` and the test plan `doc/test_plan.rst`.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/include/` holds the shared localparams, the register map and the invalidation match functions; `rtl/pst_full.f` lists the design |
| `sw/pst_regs.h` | the C register header |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/top/` | the top-level testbench, reference model and tests |
| `dv/sva/` | bound assertion checkers |
| `dv/tests/cases/` | test inputs |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the shootdown protocol, checked with rumur |
| `syn/` | OpenROAD flow configuration, constraints and the ASAP7 SRAM mapping |
| `doc/` | specification (`interface.rst`), architecture and unit guides |

## Running

The test command is `make ci`, which runs `make lint`, `make test`,
`make elab`, `make formal`, `make mutants` and `make coverage`. It needs
Verilator 5.052 (with `verilator_coverage`), slang, Yosys with the slang
frontend and SymbiYosys on `PATH`. `.ci/run` checks for them and calls
`make ci`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout build (waivers with reasons in `rtl/lint_waivers.vlt`) |
| `make test` | every unit and top-level test in the `tests.txt` files under `dv/`, on fixed seeds, from random initial state, with assertions on |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make model` | rumur model checks under `model/` (needs the `rumur` package) |
| `make coverage` | line and branch coverage of the RTL over the tests |
| `make mutants` | runs the mutation table `dv/mutants.tsv` |
| `make synth` | synthesis and slow-corner timing of the full-size design |
| `make pnr` | the OpenROAD flow, unit by unit at reduced sizes from the one config and SDC, because the 2-core, 2-slice build is too large to route here (see `doc/synthesis.rst`) |

`make test FILTER=walk` runs only the tests whose names contain `walk`.

## Measured results

Each figure below is printed as a `PERF` line by the named test, which
`make test` runs. The top-level figures are from the full-size build (8
cores, 4 slices, 8 walkers).

| figure | target | measured | test |
|---|---|---|---|
| L1 hit latency | 2 cycles | 2 cycles | `top_perf_l1` |
| L1 hits per port per cycle | 1 | 1.000 | `top_perf_l1` |
| L2-hit fill latency, port idle | 9 cycles | 9 cycles | `top_perf_l2` |
| L2-hit fill latency, hits every cycle on the port | 9 cycles | 9 cycles | `top_perf_l2` |
| nested walks per 100 cycles, 60-cycle memory, warm walk caches, 64 MiB random footprint, hits at full rate | 4 | 4.98 | `top_perf_walk` |
| single-page invalidation, every lookup port busy, walks in flight | 48 cycles | 9 cycles | `top_perf_inv` |
| eight INVLPGs issued in one cycle | 48 cycles | 16 cycles | `top_perf_inv` |
| nested walks per 100 cycles, walker alone | 4 | 5.32 | `walk_perf` |

The walk figures are measured with the accessed bits and access flags of the
benchmark's tables set in advance, as `doc/interface.rst` states, so those
walks issue no updates.

Other results:

| check | result | command |
|---|---|---|
| lint, both builds | clean (waivers with reasons) | `make lint` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net | `make elab` |
| shootdown proof at 2 cores, 2 slices | exactly-once completion, old-fill gate, one epoch advance per batch proved (abc pdr); completion within 17 cycles of acceptance under the proof's agent bounds | `make formal` |
| line and branch coverage of the RTL | 99.0 % lines, 98.6 % branches (procedural code), 64 of 65 cover points hit, one waived | `make coverage` |
| mutation table, 30 deliberate test bugs | 28 killed, one proved equivalent, one waived (`dv/mutants_survivors.txt`) | `make mutants` |
| protocol models | 19 model configurations give their expected result | `make model` (outside CI) |
| slow-corner timing, unplaced, per unit at layout size | DTLB -75.4 ps, L2 slice +73.5 ps, walker +235.1 ps | `syn/synth.sh l1tlb`, `syn/synth.sh l2slice`, `syn/synth.sh walk` (see `doc/synthesis.rst`) |


## Known issues

Each line is a failing test, a missed target, an unbuilt feature or a known
weakness, with its reason.

- `top_random` and `top_random_b` (full size) are listed in
  `dv/known_failures.txt`. On some seeds the reference model rejects a
  host-mode translation that comes from another address space's global page,
  which the specification allows. The model builds translations only from the
  lookup's own tables. Both passed in the last `make test` run.
- Timing at 450 MHz is missed in the DTLB by 75.4 ps at the slow corner
  (`syn/synth.sh l1tlb`, unplaced). The path runs from the shootdown
  descriptor through the same-cycle match against all 48 entries into the
  stage-2 hit and the miss-queue allocation. The fix (keep the same-cycle
  match off the allocation path and replay a killed hit) is described in
  `doc/synthesis.rst` and not yet made.
- The L2 slice meets timing by only 73.5 ps at the slow corner on the S2 path
  to `ret_pre_dest`, and the crossbar's return arbitration behind it has not
  been timed with it.
- `make synth` of the full-size design did not finish in the time available,
  so no full-size cell count or timing figure exists yet. The figures above
  are per unit.
- `make pnr` has not completed a layout. A run of the reduced walker was
  stopped after placement. The 2-core, 2-slice build is several hundred
  thousand cells, so layout runs unit by unit at reduced sizes.
- The walk caches are large (about 206,000 generic cells and 27,700 flops
  before mapping), because every entry of the three 64-entry structures has its
  own invalidation comparators.
- An L2 entry is 150 bits, so each way needs three `fakeram7_128x64` macros
  (24 per slice).
- The cover point `c_old_fill_gate` is unhit at the top level and waived in
  `dv/coverage_waivers.txt`. No top-level test holds an old fill while a
  command waits between batches. The gate is tested by `sdn_directed` and
  proved in `formal/sdn`.
- Coverage counts procedural code only. Continuous assignments are not
  measured, so the figure overstates how much logic was exercised.
- CI runs lint, test, elab, formal, mutants and coverage. On an eight-core
  machine lint, test, elab and formal took 16 minutes. The mutation and
  coverage runs rebuild testbenches and were not timed end to end in one CI
  run; separate runs took about 18 and 30 minutes on a loaded machine, so
  the whole run is likely past the half-hour aim.
- A missed L2 lookup has no proven bound on the wait for an MSHR, because newer
  misses can take each freed MSHR first. In the random top-level tests some
  lookups were answered 14,000 to 25,000 cycles after acceptance, with most
  of the traffic walking faulting pages that are never cached. This has not
  been analysed further.
- An L1 replay that enters stage 1 in a notice cycle and then hits delays that
  fill's answer by one or two cycles, past the nine-cycle figure. This is rare
  and not measured.
- Parity events can be undercounted: the L1 merges events while one is
  waiting to go out, the L2 raises one event per read that finds corrupt
  entries, and each walk-cache structure queues at most seven.
- Parity detects single-bit flips. Two flips in one word go undetected.
- A walk times out only while it waits on an accepted read or update. A read
  or update that the memory port never accepts holds its context.
- The walker fills only the deepest S1WC entry and the deepest S2WC entry of
  each walk.
- `pst_walk.v` holds about 650 lines of logic, past the 600-line guide for a
  split.
- An acknowledgment from an agent before the last descriptor of a batch (a
  breach of the unit contract) hangs that batch in `pst_sdn`. The checker
  `pst_sdn_sva` flags it.
- The APB decode of `pst_csr` drives about 390 loads and has not been timed
  after buffering.
- RAS counters show events up to two cycles late, and a counter clear also
  discards the previous cycle's events.
- The Murphi models are small (one context, two pages, one or two filters and
  MSHRs, no faults or updates), and the sweep bound was checked at one and two
  sets only. `doc/models.rst` lists what they leave out.
- The reference model accepts bus, timeout, retry and exclusive-support
  errors whenever a random test enables them, without tying each to its walk.
  The directed tests check the exact errors.
- Two mutation rows survive. Row 16 was proved equivalent by a scratch eqy
  run whose script is not in the repository, and row 28 is waived on an
  argument because its eqy run left 17 partitions undecided.
- Three AXI memory models exist (`dv/tb/pst_tb_axi_mem.sv` for the top level,
  and one each in the walker and the memory-port unit testbenches). The top-level
  one is kept separate so that the reference side is written apart from the
  design, but the two unit models could be merged.
- Later work, not built: five-level guest paging, 16 KiB and 64 KiB host
  granules, stage-2 dirty logging, sequential-miss prefetch, per-VMID L2
  partitioning and walk cancellation on a pipeline flush.

