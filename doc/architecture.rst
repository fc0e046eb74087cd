Penstemon-TLB architecture
==========================

Each core's lookups go to its own ITLB and DTLB. Their misses cross a
crossbar to a shared L2 TLB split into slices, and L2 misses go to a pool of
walk contexts that share the walk caches, the update engine and one AXI4
master. A shootdown unit broadcasts each invalidation to all of these and
completes the command once none of them can return a covered translation. One
clock and one active-low asynchronous reset serve the whole block, the APB4
slave included, so there is no clock crossing. What you see at the ports is
specified in ``doc/interface.rst``, and the contracts between units are in
``doc/internals.rst``.

Block diagram
-------------

::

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
   | pst_l2slice x NUM_SLICES          |<===||
   | SRAM ways, MSHRs, filters         |    ||
   +-----------------------------------+    ||
       | walk requests  ^ results           ||
       v                |                   ||
   +-----------------------------------+    ||    +-----------------+
   | pst_walk                          |<===||===>| pst_pwc         |
   | NUM_WALKERS contexts, step engine |<-------->| S1WC S2WC NTLB  |
   +-----------------------------------+          +-----------------+
       | reads          | update list
       |                v
       |        +-----------------+
       |        | pst_adupd       |
       |        +-----------------+
       |                |  exclusive pairs
       v                v
   +-----------------------------------+
   | pst_axi                           |----> AXI4 master
   +-----------------------------------+

   ===  invalidation broadcast and acknowledgments
   APB4 ---> pst_csr ---> contexts to the L1s, limits to walk, adupd, slices
   each unit ---> RAS events ---> pst_ras ---> log, counters, err_irq

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 12 48 24

   * - Unit
     - Instances
     - Job
     - Guide
   * - ``pst_top``
     - 1
     - Ports, unit wiring and the per-core generate loops
     - ``doc/internals.rst``
   * - ``pst_l1tlb``
     - 2 per core
     - ITLB (one port) and DTLB (two ports), two-stage lookup, merging miss
       queue, fills
     - ``doc/l1tlb.rst``
   * - ``pst_xbar``
     - 1
     - Miss requests to slices by address hash, credits, fill return
     - ``doc/l2.rst``
   * - ``pst_l2slice``
     - ``NUM_SLICES``
     - L2 array, three-size probe, MSHRs, walk requests, invalidation
       filters and sweeps, scrub
     - ``doc/l2.rst``
   * - ``pst_walk``
     - 1
     - ``NUM_WALKERS`` walk contexts and their shared step engine
     - ``doc/walk.rst``
   * - ``pst_pwc``
     - 1
     - Stage-1 walk cache (S1WC), stage-2 walk cache (S2WC), nested TLB
       (NTLB)
     - ``doc/walkcache.rst``
   * - ``pst_adupd``
     - 1
     - A, D and AF updates by exclusive pairs
     - ``doc/memport.rst``
   * - ``pst_axi``
     - 1
     - AXI4 master, ID allocation, exclusive pairs, poison
     - ``doc/memport.rst``
   * - ``pst_sdn``
     - 1
     - Invalidation ports, batches, epoch, acknowledgments, completions
     - ``doc/shootdown.rst``
   * - ``pst_csr``
     - 1
     - APB4 slave, per-core contexts, global control, RAS registers
     - ``doc/registers.rst``
   * - ``pst_ras``
     - 1
     - Error collection, error log, counters, interrupt
     - ``doc/ras.rst``

``pst_sram_1p`` (one read-or-write port, no write mask, read data one cycle
after the address) wraps each L2 way, and ``syn/`` maps it onto ASAP7
``fakeram7_128x64`` macros. All other arrays are made of flops inside its own
unit. The shared encodings and record layouts are localparams in
``rtl/include/pst_defs.vh``, and all agents decide invalidation coverage
with the functions of ``rtl/include/pst_inv_match.vh``, so all agents agree
on what a descriptor removes.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - Structure
     - Size
     - Note
   * - ITLB, DTLB
     - 32 and 48 entries
     - Fully associative flops
   * - L1 miss queue
     - 8 entries per TLB
     - Merging, 8 pending requests per port
   * - L2 slice
     - 1,024 entries, 128 sets, 8 ways
     - Ways 0 to 5 hold 4 KiB, way 6 2 MiB, way 7 1 GiB pages
   * - L2 MSHRs
     - 8 per slice
     - Merging
   * - Slice invalidation filters
     - 4 per slice
     -
   * - S1WC, S2WC, NTLB
     - 64 entries each
     - Fully associative flops
   * - AXI IDs
     - 16
     - Shared by walk reads and exclusive pairs
   * - Epoch
     - 3 bits
     - At most two epochs in flight

Lookup path
-----------

The L1 lookup has two stages. Stage 1 compares the request and the core's
current context against all entries, and beside the compare it checks each
entry's parity and its duplicated valid bits, masking failing entries out of
the hit vector. The miss-queue merge compare runs in stage 1 as well. Stage 2
selects the hit, checks the permissions and the dirty rule for a store, and
drives the response, so a hit is answered in cycle 2 and each port takes one
lookup per cycle. A parity error, a mismatched valid pair or a multi-hit
invalidates the entries involved and is handled as a miss.

A miss takes one of the port's eight pending slots and joins or allocates one
of the TLB's eight miss-queue entries. Entries merge on the whole context
snapshot (roots included) and the 4 KiB VPN. A new entry sends its request to
``pst_xbar`` in stage 2, carrying the access type and privilege of the
request that allocated it. When the fill returns, the L1 writes it under the
epoch rule and checks each waiting request against it. A waiting request that
fails its own check is sent again as a miss of its own, and a fault or error
answers only the waiters with the allocating request's access type and
privilege. A fill's responses take the port's response slot ahead of new
hits. The crossbar sends a notice one cycle before the fill, and the L1 drops
the ready of each port that will answer a waiter, so a hit accepted earlier is
never delayed.

``pst_xbar`` picks a slice by an XOR fold of the 4 KiB VPN, arbitrates
round-robin among the ``2 x NUM_CORES`` requesters of each slice, and sends
only with a credit for the slice's four-entry input queue. Returns are
arbitrated round-robin among slices for each TLB, one fill per TLB per cycle.
Each direction is one registered stage.

``pst_l2slice`` keeps each way in its own SRAM. The 4 KiB, 2 MiB and 1 GiB
ways each take their own index from the VA in the same cycle, so one probe
covers all three sizes. Valid bits are flops in duplicated pairs, which lets
reset and a whole-slice clear take one cycle. The pipeline has four stages:

- S0 arbitrates among an invalidation probe, a fill, a parked miss, a new
  lookup, a sweep step and a scrub step, in that order. While a sweep or scrub is pending, one S0
  slot in eight is kept for it, so a sweep of 128 sets ends within 1,024
  cycles under any load.
- S1 reads the SRAMs.
- S2 compares tags, checks parity and the invalidation filters, and
  announces a hit's return to the crossbar.
- S3 returns the hit or hands the miss to an MSHR.

A hit that fails the request's permission check or dirty rule is handled as a
miss. The eight MSHRs merge on context and VPN until their first accepted
walk result, keep serving hits meanwhile, and send one walk request each. A
walk result is written under the epoch rule and forwarded to all waiters. A
fault or error goes only to waiters with the walk's access type and
privilege, and the MSHR walks again for the others. An MSHR whose
translation is about to be written keeps taking misses of its page until two
cycles after the write, when every lookup that read the set earlier has
passed S3. Such a miss joins the held translation if it passes the miss's
permission check, so it never walks a second time. Outside that window an
MSHR takes no new waiter after its first result, so it makes at most six
walks, one per access type and privilege. A miss that cannot join takes its
own MSHR, which writes nothing while another MSHR of its page may still
write, so one page never occupies two ways.
A splintered result (guest page larger than the combined page) is forwarded
but never written, because its fragments would sit in sets that a by-VA probe
cannot find. Victims are chosen by tree PLRU within the 4 KiB ways.

Misses are admitted to MSHRs oldest first. A miss that finds every MSHR busy
waits in a four-entry park queue in arrival order, and only the head replays
through S0. MSHRs are kept for the parked misses by count, so a newer miss
that cannot merge allocates only when more MSHRs are free than misses are
parked, and otherwise parks behind them. The walk request,
the forward to a waiter and the fill each pick round robin, and a forward
that loses the return port to a hit holds lookups out of S0 for a cycle. Each
parked miss therefore waits for at most one lifetime of the MSHRs busy when it
parked, and every lookup has the answer-time bound that the specification
states in terms of the walks ahead of it. The slice's number is a constant
input (``slice_id``), so every slice is the same module.

L2-hit budget
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step, without contention
     - Cycle
   * - Request accepted at the lookup port
     - 0
   * - L1 stage 1 compare and merge compare
     - 1
   * - L1 stage 2 miss, miss-queue entry, request to the crossbar
     - 2
   * - Crossbar to the slice input queue
     - 3
   * - Slice S0, SRAM address
     - 4
   * - Slice S1, SRAM data
     - 5
   * - Slice S2 compare and parity, return announced
     - 6
   * - Crossbar return, notice at the L1
     - 7
   * - Fill at the L1, epoch check and array write
     - 8
   * - Response valid
     - 9 (target 9)

Walks
-----

``pst_walk`` holds ``NUM_WALKERS`` walk contexts. A context runs one walk at
a time, because each step of a walk depends on the one before. All contexts
share one pipelined step engine, which issues at most one S1WC lookup, one
stage-2 lookup, one memory read and one descriptor check per cycle, so the
memory reads of eight walks overlap. A nested walk translates the guest root
and each guest table pointer through stage 2 before it reads the guest
descriptor, and then translates the leaf IPA, for up to 24 memory reads. Host
native walks and walks with stage 2 off are one-stage subsets of the same
engine.

A walk starts with an S1WC lookup for the deepest cached guest level. Each
IPA is looked up in the NTLB, and an NTLB miss starts a stage-2 walk from the
deepest S2WC level. Both lookups answer ``PWC_LAT`` (3) cycles after they are
issued. The entry is selected in the second cycle and the parity of a copy of
it is checked in the third. The walk caches are flops with parity per entry. A hit with bad
parity is a miss, clears the entry and raises a RAS event.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Cache
     - Key
     - Holds
   * - S1WC
     - Mode, VMID, tag ID, stage-1 root page, level, VA prefix at the level
     - Next table PA and IPA pages, a 32-bit path signature of the IPA
       pages of all tables on the path, the ``s2blk`` flag, accumulated
       write, user and NX, the next table page's stage-2 permissions
   * - S2WC
     - VMID, level, IPA prefix at the level
     - Next stage-2 table PA page
   * - NTLB
     - VMID, IPA page at its size
     - PA page, size, stage-2 permissions, memory type

The path signature sets bit ``pst_sig_index(page)`` for each guest table
page on the entry's path. A stage-2 by-IPA invalidation clears an S1WC entry
whose next-table IPA page matches, whose signature has the page's bit set, or
whose ``s2blk`` flag is set. The flag marks an entry with a table page (the
next table included) mapped by a stage-2 block larger than 4 KiB. Software
invalidates such a block by any one IPA inside it, which need not be the
table page's IPA, so every by-IPA of the VMID clears the entry.

A walk decides fault or success before it writes anything. On success it
builds the update list (host AF first, guest A from the root down, guest D
last), checks stage-2 write permission on each guest table page in it, and
hands the list to ``pst_adupd`` one descriptor at a time. Only after all
updates succeeded does it return the result to the slice and fill the walk
caches, one fill per cycle per structure, each carrying the epoch in which it
was validated. Every walk returns exactly once, as a translation, a fault or
an error.

Updates and the memory port
---------------------------

``pst_adupd`` runs one exclusive pair per walk context, and pairs of
different contexts run concurrently. For each descriptor it reads the
context's stale flag, makes the exclusive read, compares the data with the
value the walk used (ignoring A and D, or AF), reads the stale flag again, and
makes the exclusive write of the data with the bits set. It answers the
walker with done, changed, retries exhausted, no exclusive support, poison or
aborted. A walk told changed or aborted restarts from the root. Exclusive
pairs cover one word each, so a list of several words cannot be atomic, and
the rule is therefore per attempt, as ``doc/interface.rst`` states.

``pst_axi`` takes IDs from a free list of 16 and drops its ready when none is
free. It issues single-beat 8-byte reads, picks the lane by address bit 3,
and routes each R beat by ID to the walker (with a poison flag for SLVERR and
DECERR) or to the update engine (with the raw response). An exclusive pair
keeps its ID from the read until the write response, or until a release when
no write follows. When a walk times out, the walker cancels its context. The
ID of the outstanding read then stays allocated until the late response
arrives, and the response is dropped. That is why the pool has more IDs than
there are walk contexts.

Shootdown
---------

``pst_sdn`` accepts one command per core and gathers all commands waiting
when a batch starts into that batch, under one advance of the 3-bit epoch. It
broadcasts the batch's descriptors on consecutive cycles to all L1s, all
slices, ``pst_pwc`` and ``pst_walk``, marking the first, the last, and a batch
of one. It completes all commands of the batch together once every agent
has acknowledged. Eight cores invalidating at once therefore share one round.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Agent
     - Work for each descriptor
   * - L1
     - Clears matching entries with its own comparators and acknowledges once
       no hit read before the clear can still leave stage 2. A stage-2 hit on
       an entry cleared after its stage-1 read is turned into a miss.
   * - Slice, by-VA type
     - Runs a three-size probe through the pipeline and clears the matching
       valid bits
   * - Slice, other types
     - Installs a filter that turns matching S2 hits into misses, starts a
       sweep of all 128 sets, and retires the filter when the sweep ends.
       A type that finds no free filter clears all valid bits of the slice
       and retires all filters instead, so the acknowledgment never waits.
   * - Walk caches
     - Clear matching entries. A descriptor broadcast in cycle ``t`` is in
       effect for every lookup issued in cycle ``t+1`` or later.
   * - Walker
     - Marks stale each walk in flight that ``pst_inv_stales_walk`` matches

A slice tags each hit with the newest epoch whose descriptors were all in
effect at that hit's S2 check, so a hit read before a by-VA probe cleared its
entry carries the older epoch.

Epoch rule
~~~~~~~~~~

Each fill (a walk result, an L2 hit, a walk-cache fill) carries the epoch in
which it was validated. An agent accepts a fill of its own epoch or newer. A
fill exactly one epoch old is accepted only when the last batch held one
descriptor and that descriptor does not cover the fill. Any other fill is
dropped, and the requester asks again. Faults and errors are never cached and
are delivered whatever their epoch.

Two details keep the one-epoch check exact. First, the L1s, the slices and the
walk caches take the new epoch with the batch's first descriptor, but the
walker takes it only after the last one. A walk that completes in the middle
of a batch has not yet been matched against the rest of the batch, and it must
carry the old epoch so the receivers drop it. Second, each buffer on the fill
path reports whether it holds a translation older than the current epoch, and
``pst_sdn`` starts no batch while any does, nor before every acknowledgment of
the previous batch has arrived. At most two epochs are therefore in flight.

Stale walks
~~~~~~~~~~~

A descriptor marks a walk stale when it covers the walk's context or could
cover its result. A leaf can turn out to be global, so a guest by-VA
descriptor marks all guest walks of the VMID in the same 1 GiB region
whatever its PCID, and a host by-VA descriptor does the same for host walks
whatever the ASID. A stage-2 by-IPA marks all nested walks of the VMID. A
stale walk issues no further exclusive read or write. It restarts from the
root with its original context snapshot and fills nothing from the stale
attempt. The walk timeout count starts again at each such restart, so a storm
of invalidations delays a walk but never turns it into a timeout error.

The single-page bound of 48 cycles covers the batch's broadcast (one cycle
per descriptor), the slice's by-VA probe of about 11 cycles, and a few cycles
of acknowledgment and completion. A command that arrives just after a batch
started waits for it and completes in the next round within the same bound.

RAS
---

Parity is checked on every use of an L1, L2, S1WC, S2WC or NTLB entry. A
failing entry is invalidated and the request continues as a miss, so a
flipped bit costs one refetch and never leaves the block. Each slice also
scrubs one set every ``SCRUB_INTERVAL`` cycles through the sweep hardware and
its reserved S0 slots. Each unit sends its events to ``pst_ras`` (one per
cycle per source), which counts them per class, keeps the first in the error
log, and drives ``err_irq`` for enabled classes. A poisoned walk read ends the
walk with an error, and nothing it read is cached or returned.

Registers and contexts
----------------------

``pst_csr`` holds each core's mode, VMID, PCID, ASID and three roots, and
drives each core's active context to its L1s as one ``CTX`` record. The mode
is written directly, and the other fields go through shadow registers that a
commit copies into the active context together. A miss carries the context
snapshot of its request through the miss queue, crossbar, MSHR and walk, so a
context write never mixes an old tag with a new root.

Reset
-----

All control flops are reset by ``rst_n``. The L2 valid bits and each flop
array's valid bits clear in reset, so no unit needs an initialization sweep
and the block accepts lookups in the first cycle after reset. A reset in
mid-traffic abandons each outstanding lookup, invalidation and AXI
transaction, so the AXI slave must be reset with the block.

Verification and build
----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Contents
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build
   * - ``make test``
     - Unit and top-level tests in Verilator at full size and at two cores
       and two slices, including the performance measurements
   * - ``make elab``
     - Yosys reads the design and checks for latches, loops, undriven and
       multiply driven nets
   * - ``make model``
     - rumur models of the shootdown protocol and of the slice pipeline,
       described in ``doc/models.rst``
   * - ``make formal``
     - SymbiYosys proofs at small sizes
   * - ``make synth``
     - Synthesis and slow-corner timing of the two-core, two-slice build
   * - ``make pnr``
     - ASAP7 OpenROAD flow, unit by unit at reduced sizes from one config and SDC

The design review findings and their fixes are listed in
``doc/design_review.rst``.
