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

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. It needs Verilator 5.052, slang and Yosys with the slang
frontend on `PATH`. `.ci/run` checks for them and calls `make ci`.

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
| `make pnr` | the OpenROAD flow on the 2-core, 2-slice build (`NUM_CORES=2`, `NUM_SLICES=2`, from the same config and SDC) |

`make test FILTER=walk` runs only the tests whose names contain `walk`.

## Measured results

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
