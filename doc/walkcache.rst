Walk caches
===========

``pst_pwc`` holds the three walk caches that ``pst_walk`` consults. The S1WC
keeps guest (or host stage-1) table pointers, the S2WC keeps stage-2 table
pointers, and the NTLB keeps finished IPA-to-PA translations. Each is a
fully associative array of 64 flop entries with one parity bit per entry,
built from the shared store module ``pst_pwc_store``. The compare and
invalidation logic of each structure sits in ``pst_pwc``.

Structures
----------

An entry stores its fill record exactly as the walker sends it, so the field
layouts are the ``S1F``, ``S2F`` and ``NTF`` records of
``rtl/include/pst_defs.vh``. The S1WC stores its record with the hit field
set, so that the stored word is the response and parity covers every bit
that can leave.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Structure
     - Hit when
     - Answer
   * - S1WC
     - Mode, VMID, tag ID and stage-1 root page equal the key, and the VPN
       lies in the entry's region at its level
     - Deepest level that hits
   * - S2WC
     - VMID equal, and the IPA page lies in the entry's region at its level
     - Deepest level that hits
   * - NTLB
     - VMID equal, and the IPA page lies in the entry's page at its size
     - Any hit

The region of a level-0, level-1 or level-2 entry is the 512 GiB, 1 GiB or
2 MiB region that the table pointer read at that level maps. The S1WC has no
global entries, because table pointers are never global. Two entries that
hit at the same level are resolved to the lower index.

Lookups
-------

A lookup takes three cycles, so ``PWC_LAT`` is 3. For a lookup issued in
cycle ``u`` the store works as follows:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - ``u`` (C0)
     - Every entry is compared with the key, and the hits are registered,
       one vector per level.
   * - ``u + 1`` (C1)
     - Hits of entries written or cleared at the end of ``u`` are masked.
       The deepest level with a hit is chosen, the lowest hit entry of that
       level is selected as a one-hot vector, and its record is read through
       an AND-OR tree. The select, the ``pwc_selected_s2`` flag and a copy
       of the record with its valid, parity and filled bits are registered.
       The entry's not-recently-used bit is set.
   * - ``u + 2`` (C2)
     - If the selected entry was written or cleared at the end of ``u + 1``,
       the lookup answers a miss without a check. Otherwise the parity and
       filled bit of the copy are checked, and the answer is registered.
   * - ``u + 3``
     - The answer is seen on ``s1_rsp`` or ``s2_rsp``.

The stage-2 port looks up the S2WC and the NTLB together and answers both in
one record. Each structure applies the rules of this section on its own.

A lookup therefore never returns an entry that was written or cleared at the
end of ``u`` or ``u + 1``. An entry changed at the end of ``u`` is masked in
C1, and a shallower level that hit can still answer. An entry changed at the
end of ``u + 1`` is found only after the select, so the structure answers a
miss even when a shallower level also hit. In both cases the data no longer
belongs to the compared key, or the entry's error has already been reported.
A miss is always a correct answer, so these rules cost at most a repeated
walk step.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Register of ``pst_pwc_store``
     - Reset
     - Contents
   * - ``pwc_lk_valid_s1``, ``pwc_hit_s1``
     - Yes
     - Lookup valid and the hit vector of each level, for C1
   * - ``pwc_written_s1``, ``pwc_cleared_s1``
     - Yes
     - Entries written or cleared at the end of the last cycle, read by the
       mask in C1 and by the stale test in C2
   * - ``pwc_selected_s2``, ``pwc_sel_s2``
     - Yes
     - An entry was selected, and the one-hot select, for C2
   * - ``pwc_copy_entry_s2``, ``pwc_copy_valid_s2``,
       ``pwc_copy_parity_s2``, ``pwc_copy_filled_s2``
     - No
     - Copy of the selected entry, for C2
   * - ``pwc_rsp_hit_s3``
     - Yes
     - Answer hit
   * - ``pwc_rsp_entry_s3``
     - No
     - Answer record, loaded only with a hit

The copy registers have no reset, because they are read only while
``pwc_selected_s2`` is set. Reset clears that flag and the select, so a
lookup in flight at a reset gives neither a hit nor an error event after it.

Each entry has one key compare, which serves invalidation, lookups and the
duplicate check of fills, in that order of priority. A descriptor takes the
compare of every structure it can clear: any descriptor takes the S1WC, and
a stage-2 descriptor (``INV_S2_IPA`` or ``INV_S2_VMID``) takes the S2WC and
the NTLB. A lookup issued in the same cycle as such a descriptor answers a
miss from that structure.

Fills and replacement
---------------------

The walker sends fills only from walks that no descriptor has made
answer-only, and it takes every answer to a marked walk's lookup as a miss
(Walker, section Answer-only walks). A marked walk still issues its
lookups, so the structures answer them, check parity and clear a corrupt
entry as for any other lookup. The walk caches themselves take no part in
the mark.

Each structure accepts one fill per cycle. A fill is kept when
``pst_epoch_accept`` is true for its epoch, the current epoch, whether the
last batch held one descriptor, and whether that descriptor covers the fill
(``pst_inv_covers_s1wc``, ``pst_inv_covers_s2wc`` or ``pst_inv_covers_ntlb``).
A fill that arrives in the same cycle as the first descriptor of a batch is
judged against that batch, because the descriptor's clear lands on the same
clock edge as the fill. The fill takes the lowest invalid entry, or when every
entry is valid the lowest entry whose not-recently-used bit is clear. A fill,
or a lookup that selects the entry (before its parity check), sets an entry's
bit, and when every bit would be set, all bits except those of the current
accesses are cleared. A fill is dropped when a valid entry that is not being
cleared in the same cycle already holds its key (the same level and region, or
the same page and size for the NTLB). Walkers that fill the same table pointer
at the same time therefore leave one entry. The check needs the key compare,
so it is made only in a cycle without a lookup on the fill's port (the stage-1
port for the S1WC, the stage-2 port for the S2WC and the NTLB) and without a
descriptor that takes the structure. Otherwise the fill is written unchecked.
A second entry with the same key costs only capacity, because a lookup selects
one of them and each is invalidated by its own record.

Invalidation
------------

The walk caches take a batch's epoch at its first descriptor. Each
descriptor is compared with every entry of the three structures in the cycle
it is broadcast, and the covered entries are cleared at the end of that
cycle. The coverage is that of ``pst_inv_covers_s1wc``,
``pst_inv_covers_s2wc`` and ``pst_inv_covers_ntlb`` in
``rtl/include/pst_inv_match.vh``, but the descriptor is decoded once for all
entries: its type gives the entry modes it reaches and the fields it
compares, and the signature bit of its page is decoded to a one-hot mask.
Each entry then compares only those fields (VMID, tag ID, IPA page, or the
IPA region at the entry's level or page size). A descriptor broadcast in
cycle ``t`` is therefore in effect for every lookup issued in ``t + 1`` or
later. ``inv_ack`` pulses in the cycle after ``bc_last``. Reserved descriptor
types cover nothing here.

A descriptor meets the lookups in flight as follows:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Lookup issued in
     - Answer of a structure whose selected entry the descriptor clears
   * - ``t + 1`` or later
     - Never sees the entry
   * - ``t``
     - Miss, because the descriptor takes the structure's compare
   * - ``t - 1``
     - Miss, by the stale test in C2
   * - ``t - 2``
     - The entry, in cycle ``t + 1``
   * - ``t - 3``
     - The entry, in cycle ``t``

An answer from a cleared entry thus leaves at most one cycle after the
clear. The walker marks stale, in cycle ``t``, every busy walk that can hit
an entry the descriptor clears, so such an answer never ends in a fill or a
result (Walker, section Invalidations).

The VMID and tag ID compares of the S1WC, and the VMID and region compares
of the S2WC and the NTLB, are the lookup compares with the descriptor's
fields as the key (see Lookups).

Parity
------

Every entry carries even parity over its valid bit and its stored record.
The parity of the selected entry is checked on each lookup, in C2, on the
registered copy. A parity error turns the hit into a miss, clears the entry
at the end of C2 unless a fill writes it in that cycle, and raises a RAS
event of class ``RAS_PWC_PARITY`` in cycle ``u + 3``. Only the selected
entry of each lookup is checked. An entry with a bad tag bit that no lookup
selects stays until it is replaced or invalidated, and it can never produce
a hit that passes the check. Lookups in consecutive cycles that select the
same bad entry report one error, because the second finds the entry cleared
at the end of its C1 and answers a miss without a check.

A clear flips the entry's parity bit together with its valid bit. A valid bit
that later turns back on by itself therefore gives a parity error on the
next hit instead of reviving a stale entry. Entries that were never written
since reset hold random data and random parity, so each entry also has a
filled bit (``pwc_filled``), cleared by reset and set by its first fill. The
check fails for an entry whose filled bit is clear, so a valid bit that turns
on by itself in such an entry is caught the same way.

The errors found in a cycle are reported in the next cycle as one RAS event
with ``ras_count`` equal to their number. Each structure checks one entry per
lookup, so a cycle finds at most three errors, and every error is reported
exactly once without a queue. The event carries core 0 and a lookup page
shifted to a byte address: the VA page of the S1WC lookup when the S1WC found
an error, else the IPA page of the stage-2 lookup. The lookup pages pass
through three register stages (``pwc_s1_page_s3``, ``pwc_s2_page_s3``) to
meet the event.

Arrays
------

A fault injector reaches the arrays through these names. ``pwc_entry`` is an
unpacked array of records indexed by entry, and the others are vectors with
one bit per entry.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path below ``pst_pwc``
     - Contents
   * - ``u_s1wc.pwc_entry[i]``, ``u_s2wc.pwc_entry[i]``,
       ``u_ntlb.pwc_entry[i]``
     - Stored record of entry ``i`` (``S1F_W``, ``S2F_W`` or ``NTF_W`` bits)
   * - ``u_s1wc.pwc_valid``, ``u_s2wc.pwc_valid``, ``u_ntlb.pwc_valid``
     - Valid bits
   * - ``u_s1wc.pwc_parity``, ``u_s2wc.pwc_parity``, ``u_ntlb.pwc_parity``
     - Parity bits
   * - ``u_s1wc.pwc_filled``, ``u_s2wc.pwc_filled``, ``u_ntlb.pwc_filled``
     - Filled bits, set by the first fill of an entry after reset
   * - ``u_s1wc.pwc_used``, ``u_s2wc.pwc_used``, ``u_ntlb.pwc_used``
     - Not-recently-used bits, not covered by parity

Verification
------------

The testbench in ``dv/unit/pwc`` drives random lookups on both ports, random
fills with current, one-epoch-old and two-epoch-old epochs, and batches of
one to four random descriptors of every type, reserved types included. A
reference keeps every filled entry with the cycle it was filled and the cycle
a descriptor covered it. Every hit must return the data of an entry that was
live when the lookup was issued, and a lookup issued with a descriptor that
takes the structure must miss there. In the strict phases, the key universe is
small enough that no entry is replaced, so a lookup must also hit whenever a
live entry matches, at the deepest live level, and the reference and the
arrays must hold the same number of live entries in every cycle. The one
exception is a descriptor in the cycle after the lookup that clears live
entries of that level. The reference does not know which of them the store
selected, so it then accepts a miss, and it requires the miss when the
descriptor clears all of them. The reference drops a duplicate fill only in
the cycles in which the store checks for one. A wide phase then fills past
capacity to exercise replacement, with only the hit checks.

Before the strict phase, two directed cases broadcast a descriptor from one
cycle before to three cycles after a lookup and check the exact answer. In
the first, a by-VMID descriptor covers one entry of each structure, and all
three must hit only when the descriptor comes two or three cycles after the
lookup. In the second, an S1WC key is held at levels 1 and 2, and a by-IPA
descriptor covers only the level-2 entry. The lookup must hit at level 1
when the descriptor comes a cycle earlier, miss when it comes in the same or
the next cycle, and hit at level 2 after that.

Right after reset, the test writes a record whose parity bit agrees into two
entries of each structure that were never filled, turns their valid bits on,
and checks that a lookup of each record misses, raises the event and clears
the entry. The parity phase fills records with far-apart keys, flips one
stored bit or the parity bit of each, and checks that a lookup of the
corrupted key misses, that the event arrives with the lookup page, and that
the entry is cleared. It then invalidates records by VMID, turns their valid
bits back on, and checks that each is caught the same way. Finally it corrupts
four records of each structure, with the NTLB records at the IPAs of the S2WC
records, and looks them up on four consecutive cycles, so that every lookup
finds three errors. The errors reported must add up to exactly twelve, and at
least four events must carry a count above 1.

Two cases reset the block while a lookup of a corrupted entry is in flight,
and no error event may follow either reset. After the single-bit injections of
the parity phase, reset is pulsed between two clock edges while the copy of
the entry waits for its check, so only the reset of ``pwc_selected_s2`` keeps
the check from running. Later, reset is asserted in mid-traffic for three
cycles while the lookup is in its select cycle. That case alone would not show
a missing reset of ``pwc_selected_s2``, because the flag reloads from the
reset ``pwc_lk_valid_s1`` at the first clock edge in reset. The test fails
unless enough hits of each structure, fills dropped by the epoch rule, fills
dropped as duplicates and parity events occurred.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Run
   * - ``pwc_s1``, ``pwc_s2``
     - 20,000 cycles, seeds 1 and 2
   * - ``pwc_long_s3``
     - 60,000 cycles, seed 3
   * - ``pwc_refill_s1``, ``pwc_refill_s2``, ``pwc_refill_s3``
     - For each structure, filled to capacity with one entry left as the
       victim, a lookup of that entry and a fill of a new translation of the
       same key from two cycles before the lookup to three after it, on seeds
       1 to 3. The answer must be the new entry for a fill before the
       lookup, the miss for a fill at the end of the select cycle and the
       old entry after it, field by field.

The checker ``dv/sva/pst_pwc_sva.sv`` is bound in this testbench. It checks
that every hit and every error event follows a lookup issued ``PWC_LAT``
cycles before, that ``inv_ack``
follows a last descriptor, that only parity events are raised, that
``ras_count`` is nonzero exactly when ``ras_valid`` is high, and that
``inv_ack`` and ``ras_valid`` are low in reset.

The random phases do not check the replacement order, because their wide
phase accepts any miss. The refill tests check it in one case only (the one
entry whose used bit is clear), and they require the miss of a lookup whose
selected entry a fill rewrites at the end of its select cycle. A fill two or
three cycles after the lookup cannot rewrite the selected entry, because the
lookup's own select sets that entry's used bit, so those cases check that
the old entry is returned and the fill goes elsewhere.
