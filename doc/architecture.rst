Penstemon-TLB architecture
==========================

Each core's lookups go to its own ITLB and DTLB. Their misses cross a
crossbar to a shared L2 TLB split into slices, and L2 misses go to a pool of
walk contexts that share the walk caches, the update engine and one AXI4
master. A shootdown unit broadcasts each invalidation to all of these and
completes the command once none of them can return a covered translation. One
clock and one active-low asynchronous reset serve the whole block, the APB4
slave included, so there is no clock crossing. What you see at the ports is
specified in the interface specification, and the contracts between units
are in the unit-interface guide.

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
     - Unit interfaces
   * - ``pst_l1tlb``
     - 2 per core
     - ITLB (one port) and DTLB (two ports), two-stage lookup, merging miss
       queue, fills
     - L1 TLB
   * - ``pst_xbar``
     - 1
     - Miss requests to slices by address hash, credits, fill return
     - Crossbar and L2 slices
   * - ``pst_l2slice``
     - ``NUM_SLICES``
     - L2 array, three-size probe, MSHRs, walk requests, invalidation
       filters and sweeps, scrub
     - Crossbar and L2 slices
   * - ``pst_walk``
     - 1
     - ``NUM_WALKERS`` walk contexts and their shared step engine
     - Walker
   * - ``pst_pwc``
     - 1
     - Stage-1 walk cache (S1WC), stage-2 walk cache (S2WC), nested TLB
       (NTLB)
     - Walk caches
   * - ``pst_adupd``
     - 1
     - A, D and AF updates by exclusive pairs
     - Update engine and memory port
   * - ``pst_axi``
     - 1
     - AXI4 master, ID allocation, exclusive pairs, poison
     - Update engine and memory port
   * - ``pst_sdn``
     - 1
     - Invalidation ports, batches, epoch, acknowledgments, completions
     - Shootdown unit
   * - ``pst_csr``
     - 1
     - APB4 slave, per-core contexts, global control, RAS registers
     - Register block
   * - ``pst_ras``
     - 1
     - Error collection, error log, counters, interrupt
     - Error reporting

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
the rule is therefore per attempt, as the interface specification states
(section Accessed, dirty and access-flag updates).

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

Context changes and walks in flight
-----------------------------------

Every request carries the context snapshot of its lookup to the end, and a
walk that a descriptor restarts, a miss that an L1 sends again after a
dropped fill and a slot that replays all use that snapshot. The epoch rule
and the stale marking stop results of covered entries, but they cannot see a
change that no tag holds. The stage-2 root is in no L1 or L2 tag, and the
S2WC and the NTLB are keyed by the VMID alone, so a walk through a VM's old
stage-2 root that finishes after ``INV_S2_VMID`` would leave entries that
lookups under the new root hit. A VMID given to another VM, and a PCID or an
ASID given to another address space, have the same gap.

An outstanding request whose context a descriptor retires is therefore made
answer-only. It is still answered, but its result is written into no L1,
no L2 and no walk cache, and no later miss merges with it. The descriptor
types that retire a context are the guest PCID, global and all-PCID flushes,
the host by-ASID flush and the stage-2 by-VMID flush, and ``pst_inv_marks``
decides which contexts each one marks. It compares only the mode, VMID and
tag ID. This coarse match marks more requests than a command covers, which
costs a walk each and nothing else, and it lets every holder of a request
take the same decision from the context alone.

Holders
~~~~~~~

Every unit that holds an outstanding request compares each broadcast
descriptor with the request's context and sets the mark on a match:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Holder
     - How it keeps the mark
   * - L1 pending slot, replays included
     - A registered compare one cycle after the descriptor, so the compare
       stays off the hit path. A slot that hands its request to a miss-queue
       entry in that cycle passes the result on.
   * - L1 miss-queue entry
     - Compares every descriptor while it is allocated, and is marked by a
       marked slot that allocates or joins it. A marked entry takes no new
       waiter.
   * - Slice MSHR, park and replay entry
     - Takes the request's mark and crossed bit, and compares every
       descriptor while it holds the request. A marked MSHR takes no merge
       and no fill-window join, and a marked miss merges into no MSHR.
   * - Walk context
     - Takes the request's mark, and compares the descriptor of the cycle in
       which it is loaded and of every later cycle until its result leaves.
       It stays marked through every restart, and takes every walk-cache
       answer that it captures after it is marked as a miss.

The mark travels with the request in the ``MREQ`` record, so the miss
request, the slice request, a park entry and the walk request carry it. A
request that crosses from one holder to the next in the cycle of a
descriptor must not lose it, so the sender ORs its own match of that cycle
into the mark it sends: the L1 in the cycle in which the crossbar takes the
miss request, and the MSHR in the cycle in which the walker takes the walk
request.

Crossed bits
~~~~~~~~~~~~

Between the L1 and the MSHR a request passes places that hold no context
compare: the crossbar's request register, the slice's input queue and the
slice stages S0 to S3. Each of them keeps a sticky crossed bit per request,
set by any broadcast descriptor at all in a cycle in which the request is
held there, the cycle in which the next holder takes it included. A request
spends exactly one cycle in the crossbar's register, so there the bit is
that cycle's broadcast ORed into the mark, with no flop. The MSHR or park
entry that takes the request ORs the crossed bit into its mark. A
request that met any descriptor on the way is thus marked, whether or not
the descriptor matched its context, and one more walk is the whole cost.

An epoch stamp taken at the send would be cheaper but is not exact. In a
batch of two descriptors a request that leaves in the second descriptor's
cycle already carries the new epoch, so the MSHR would see an equal epoch
while the second descriptor was never compared with the request. A request
can also wait in a full input queue while eight batches pass, and the 3-bit
epoch then wraps back to the value it left with.

Results
~~~~~~~

A marked walk context sends no S1WC, S2WC or NTLB fill and returns its
result with the ``RREC_AO`` flag set. It also uses no walk-cache entry. The
walk caches are keyed without the stage-2 root, so after a root move or a
VMID reuse they can hold entries of the context that replaced the walk's
own, and a walk that took them would mix two roots or two VMs' tables. From
the cycle after it is marked, a walk takes every walk-cache answer as a
miss and reads every descriptor through its own roots, so it runs as a cold
walk of up to 24 reads. The descriptor that marks a walk also stales it, so
an attempt that used the walk caches before the mark restarts.

A slice forwards a result with ``RREC_AO`` set when the walk set it or the
MSHR is marked, and writes no L2 entry for it. An L1 writes a fill only when
``RREC_AO`` is clear and its miss-queue entry is unmarked. Every waiter of a
marked request is answered as before.

The epoch rule is unchanged and still applies to the fills that are written.
A fill that it drops is asked for again with the entry's mark kept, and a
stale walk restarts as before and stays answer-only. Hits are unchanged,
because every entry that a hit can read was written by an unmarked request.
The price is one more walk for a page whose miss was outstanding during a
marking command, and the walks of marked requests run as cold walks.

Two windows remain, and the interface specification states both. Between the
first commit of a new stage-2 root and the broadcast of ``INV_S2_VMID``, the
S2WC and the NTLB can hold entries of both roots under one VMID, so a walk
answered in that window can mix them. Only lookups accepted up to
``inv_done`` can get such an answer. Closing the window would need the
stage-2 root in the S2WC and NTLB keys. A VMID is reused in the order leave,
invalidate and then start, so no walk of the new VM runs before the
broadcast. A lookup of the old VM that is outstanding at the command can
still hit an entry of the new VM whose tag it matches on a later L1 or L2
lookup. A core is expected to discard such answers, because it flushes its
pipeline when it leaves a VM.

Walk cancellation
-----------------

A core that flushes its pipeline pulses ``lk_flush_valid`` with a mask of
its lookup ports, and the lookups of those ports that are outstanding then
are cancelled. The cancellation travels down the miss path on registered
level signals that bypass the credited request path, so no queue can hold
it back:

#. In the flush cycle each L1 kills the masked ports' lookups in stage 2
   and their replays in stage 1, frees their pending slots and keeps their
   responses out of the response registers. A miss-queue entry left with no
   live waiter is orphaned and takes no new waiter.
#. Each L1 drives a registered vector of its orphaned entries whose request
   is outstanding to every slice. A bit stays set until the entry's one
   answer arrives, so a request still in the crossbar or the input queue is
   caught when it reaches S2.
#. A slice registers the vectors and treats every request of a set bit as
   dead. A dead lookup at S2 is answered ``STATUS_CANCELLED`` on its
   reserved return credit, a dead waiter gets ``STATUS_CANCELLED`` when its
   MSHR forwards, and a dead park head replays at once. An MSHR whose
   waiters are all dead withdraws its walk request or raises its bit of a
   registered cancel vector to the walker, takes no merge, counts as an MSHR
   that does not write, and frees on the walker's result.
#. A walk context whose MSHR's cancel bit is set issues no new read or
   exclusive pair. It drops the access it holds as at a walk timeout, so
   accesses that hold an AXI ID follow the orphaned-ID rule, and it returns
   one ``STATUS_CANCELLED`` result ahead of other results. A context whose
   result has left is not cancelled.
#. The orphaned L1 entry frees on its answer. A translation that reaches it
   is written unless it is answer-only.

The L1 register, the slice's input register and the slice's cancel
decision take three cycles, and the walker has 13 more for its result, so
the result of a cancelled walk leaves by cycle 16 after the flush.
``pst_ras`` counts cancelled walks in ``CANCEL_COUNT``, and a cancellation
raises no error class.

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
context write never mixes an old tag with a new root. A change that no tag
holds, such as a new stage-2 root, is made safe by the answer-only mark of
`Context changes and walks in flight`_.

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
       multiply driven nets, and in the layout build for registers without
       asynchronous reset that ``rtl/reset_waivers.txt`` does not list with
       a reason
   * - ``make model``
     - rumur models of the shootdown protocol and of the slice pipeline,
       described in the models guide
   * - ``make formal``
     - SymbiYosys proofs at small sizes
   * - ``make coverage``
     - Line, branch and expression coverage of the RTL per file, and the
       cover points of the test plan
   * - ``make mutants``
     - The CI rows of the mutation table ``dv/mutants.tsv`` (deliberate test
       bugs, each applied to a copy) and their equivalence proofs
   * - ``make mutants-all``
     - Every row of the mutation table, outside CI
   * - ``make synth``
     - Synthesis and slow-corner timing of the two-core, two-slice build
   * - ``make pnr``
     - ASAP7 OpenROAD flow, unit by unit at reduced sizes from one config and SDC
   * - ``make netlist-test``
     - The two-core smoke test on the synthesized netlist of the layout
       build, in Verilator, outside CI
   * - ``make netlist-reset``
     - Reset of the layout build's netlist from X in Icarus, outside CI

The design review findings and their fixes are listed in the design review.
