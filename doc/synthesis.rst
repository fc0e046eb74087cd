Synthesis and layout
====================

Penstemon-TLB is synthesized and laid out with the OpenROAD flow scripts on
the ASAP7 PDK. One clock (``clk``) serves the whole block at 450 MHz, a period
of 2,222 ps. The flow reads the RTL of ``rtl/pst_full.f`` with the slang
frontend, and ``syn/pst_sram_1p_asap7.v`` takes the place of
``rtl/pst_sram_1p.v`` so that every RAM behind ``pst_sram_1p`` becomes
``fakeram7_128x64`` macros. The flop arrays of the L1 TLBs, the walk caches
and the miss queues stay in flops, because every entry is compared in one
cycle.

All settings are in ``syn/config.mk`` and ``syn/constraint.sdc``, and every
build below uses the same two files.

Builds
------

``PST_BUILD`` selects the top and its parameters.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - ``PST_BUILD``
     - Top
     - Parameters
   * - ``full``
     - ``pst_top``
     - ``NUM_CORES=8``, ``NUM_SLICES=4``, ``NUM_WALKERS=8``
   * - ``layout``
     - ``pst_top``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``, ``NUM_WALKERS=8``
   * - ``l1tlb``
     - ``pst_l1tlb``
     - DTLB: ``ENTRIES=48``, ``NUM_PORTS=2``, ``IS_ITLB=0``
   * - ``l2slice``
     - ``pst_l2slice``
     - ``NUM_CORES=2``
   * - ``walk``
     - ``pst_walk``
     - ``NUM_SLICES=2``, ``NUM_WALKERS=8``
   * - ``pwc``
     - ``pst_pwc``
     - ``S1WC_ENTRIES=64``, ``S2WC_ENTRIES=64``, ``NTLB_ENTRIES=64``
   * - ``csr``
     - ``pst_csr``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``, ``NUM_WALKERS=8``
   * - ``sdn``, ``ras``
     - ``pst_sdn``, ``pst_ras``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``

``syn/config.mk`` also has the builds ``itlb``, ``xbar``, ``adupd`` and
``axi``, and a reduced size of every unit build for layout.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2,222 ps
     - ``clk``
   * - Clock uncertainty
     - 50 ps
     - ``clk``
   * - Input delay, maximum and minimum
     - 600 ps, 30 ps
     - every input but ``clk``, ``rst_n`` included
   * - Output delay, maximum and minimum
     - 600 ps, 0 ps
     - every output

Every port delay is measured from the clock pin of one flop of the unit
(``-reference_pin``, the first register clock pin in sorted order), not from
the ideal clock edge. The neighbouring unit sits on the same balanced clock
tree, so its flops see about the same insertion delay at each corner, and a
delay taken from the ideal edge would hide that delay from hold at the fast
corner. The minimum input delay of 30 ps is below the smallest clock-to-output
time of the platform's flops at the fast corner (about 32 ps), and the
minimum output delay is 0 ps, because the receiving unit checks hold through
its own minimum input delay. On an unplaced netlist, which has no clock tree,
these settings give the same figures as delays from the ideal edge.

The SDC holds no timing exception. The netlist timing run of ``make synth``
adds one: ``set_false_path -from rst_n``. The synthesized reset net drives
every control flop without a buffer tree, so its recovery and removal checks
are meaningless before placement. The layout flow buffers the reset and times
it with the SDC alone.

Port budgets
~~~~~~~~~~~~

Every unit is timed alone with the same SDC, so each of its ports carries a
budget for the logic on the far side of the unit boundary. The output delay
of 600 ps is the time that the receiving unit may spend between its input pin
and its first flop, and the input delay of 600 ps is the time at which the
driving unit may still change its output. A unit run proves only its own
side: an output path (clock to output pin) of at most 1,572 ps and an input
path (input pin to flop) of at most 1,572 ps, which is 2,222 ps less 50 ps of
uncertainty and 600 ps of budget.

A connection between two units meets timing in the whole design when the
output arrival of the driver and the input path of the receiver add up to no
more than 2,172 ps. The unit runs therefore cover a connection only when one
of these holds:

* The driver's output comes straight from a flop. Its arrival (clock to Q,
  well under 100 ps at the slow corner) is inside the 600 ps that the
  receiver assumed, so the receiver may use its full 1,572 ps.
* The driver's output path is at most 600 ps, which is the input delay the
  receiver assumed.
* The receiver's input path is at most 600 ps, which is the output delay the
  driver assumed.

A connection with a long combinational output path on one side and a long
input path on the other can pass both unit runs and still fail in the whole
design. The netlist timing of ``pst_top`` in ``make synth`` checks every
connection directly, because no port delay applies inside the top.
``syn/sta.sh`` lists in its section ``paths between units`` every endpoint
that a path from another unit reaches with less than 222 ps of slack (10 %
of the period), with the worst such path, and ``paths_between_units`` gives
their number. The search runs through the input and the output pins of every
unit instance, so a crossing path is found even where a worse path of the
endpoint's own unit ends at the same flop. Logic and flops of ``pst_top``
itself count as the unit ``(top level)``, and paths from or to the block's
ports are left out, because the SDC budgets them.

The section ``worst 10 paths between units`` gives the ten worst crossing
endpoints whatever their slack. When fewer than ten are under 222 ps, the
search is repeated without the slack limit and keeps the worst 1,000
endpoints of each pin set. ``worst_10_exact`` is ``yes`` when the tenth path
is no better than the last path of every pin set that filled its 1,000, so
no crossing path outside the list can be worse. Note that each pin set
keeps one path per endpoint, so a crossing path is missed where a worse path
from a block port reaches the same endpoint through the same pins.

Running synthesis
-----------------

``make synth`` runs ``syn/synth.sh layout``, the two-core, two-slice build
that ``make pnr`` lays out unit by unit, as one design. You can synthesize
the full-size design with ``syn/synth.sh full`` or any unit of
``syn/config.mk`` with ``syn/synth.sh <unit>`` (``syn/synth.sh pwc``). The
script runs the flow to the Yosys netlist (``SYNTH_HIERARCHICAL=1``, so every
unit above the platform's keep size stays a module) and then OpenSTA on that
netlist at the slow corner (WC) with the SDC. The work folder is
``build/synth/<build>/`` for a unit and ``build/synth/<build>_area/`` for
``layout`` and ``full``, and the flow log is ``synth.log`` in it.

The ``layout`` and ``full`` builds are mapped with the flow's area script
(``ABC_AREA=1``) and the units with its speed script. The speed script runs
five rounds of restructuring and mapping on every module and takes about an
hour on ``pst_pwc`` alone. ``PST_ABC_AREA=0`` or ``1`` overrides the choice.
Note that the two scripts give different netlists, so a slack of the whole
design is not directly comparable with the slack of a unit run.

The script adds ``--disable-instance-caching=false`` to the slang arguments
of ``syn/config.mk``. Without it the slang frontend builds one module per
instance, and the full build then maps sixteen L1 TLBs and four slices one
by one. With it, instances with equal parameters share one module, so the
full build holds two L1 TLB modules (ITLB and DTLB) and one slice module.
The core and slice numbers are input ports for this reason. The option is
marked experimental in the frontend.

The script prints:

* the modules built by elaboration, by name and count (``modules.txt``),
* the cell, flop and macro count of every unit instantiated by the top, and
  the total, checked against the Yosys total,
* the worst setup slack of every unit, with the number of failing endpoints
  and of endpoints within 10 % of the period,
* the worst slack and the total negative slack,
* the 20 worst endpoints and the full worst path of every unit that is within
  10 % of the period,
* every endpoint within 10 % of the period that a path from another unit
  reaches (see Port budgets).

The script exits with 1 when a step fails or a report section is missing, and
with 2 when setup is not met. Note that the netlist is not placed, so wire
delay is absent and high-fanout nets carry no buffers. The figures are a
guide for the RTL, not a sign-off.

Running layout
--------------

``make pnr`` runs ``syn/pnr.sh``. The layout build is too large to route in
one piece on this machine (see Layout decision), so the script lays out its
units one at a time at reduced sizes, as separate tops from the same config
and SDC, smallest first: ``adupd``, ``axi``, ``csr``, ``sdn``, ``xbar``,
``ras``, ``itlb``, ``l1tlb``, ``pwc``, ``walk`` and ``l2slice``, each with
four threads. You can name the units to run
(``syn/pnr.sh walk``). The script copies ``rtl/`` and ``syn/`` to
``build/pnr/src/`` first, so that edits made during a run of several hours do
not reach it. Each unit runs the full flow in ``build/pnr/<unit>/`` to the
final report at the slow and fast corners (``CORNERS = WC BC``).

The script then opens the routed database with its extracted parasitics,
times it at each corner, and asks the router whether every net is routed and
whether any net has an antenna violation. It fails a unit when any of these
is missing or unmet:

* the flow's metrics and reports (``6_finish.rpt``, ``5_route_drc.rpt``,
  ``drt_antennas.log``, ``synth_stat.txt``),
* worst setup slack and worst hold slack of at least 0 ps at WC and at BC,
* every net routed (``design_is_routed``),
* no router DRC violation (``detailedroute__route__drc_errors``),
* no antenna violation (``detailedroute__antenna__violating__nets`` and
  ``check_antennas``),
* the flow's own worst setup and hold slack (``finish__timing__setup__ws``,
  ``finish__timing__hold__ws``) of at least 0 ps.

For each unit it prints the reduced parameters, the cell count, the macro
count, the cell area, the four slack figures and the routing state. With
``PST_PNR_CHECK_ONLY=1`` the script only checks layouts that have finished
in ``PST_PNR_WORK`` (default ``build/pnr``), which needs ``src/`` there.

Results
-------

The table gives the figures of the unit builds that finished. Slack is the
worst setup slack at the slow corner on the unplaced netlist. The target is
0 ps or more at 2,222 ps, and a path under 222 ps (10 % of the period) is
treated as failing because wire delay and buffering are missing. Rows marked
"earlier RTL" were taken before the last change to that unit and have not
been repeated.

.. list-table::
   :header-rows: 1
   :widths: 24 20 12 10 10 24

   * - Command
     - RTL
     - Cells
     - Flops
     - Slack (ps)
     - Result
   * - ``syn/synth.sh l1tlb`` (DTLB)
     - this tree
     - 112,578
     - 13,858
     - 401.0
     - met, no endpoint under 222 ps
   * - ``syn/synth.sh itlb``
     - this tree
     - 62,762
     - 8,879
     - 504.6
     - met, no endpoint under 222 ps
   * - ``syn/synth.sh l2slice``
     - earlier RTL (before the fill-window join)
     - 67,648
     - 8,109
     - 269.4
     - met, no endpoint under 222 ps, 24 macros
   * - ``syn/synth.sh xbar`` (two cores, two slices)
     - earlier RTL (before the reset gate)
     - n/a
     - n/a
     - 386.4
     - met
   * - ``syn/synth.sh walk``
     - earlier RTL (two-cycle walk-cache lookup)
     - 132,834
     - 21,784
     - 303.1
     - met
   * - ``syn/synth.sh axi``
     - this tree
     - 3,184
     - 447
     - 782.5
     - met
   * - ``syn/synth.sh adupd``
     - this tree
     - 9,762
     - 1,573
     - 318.1
     - met
   * - ``syn/synth.sh csr``
     - this tree
     - 3,706
     - 681
     - 447.3
     - met
   * - ``pst_csr`` at full size (see Small units)
     - this tree
     - 11,809
     - 2,469
     - 380.6
     - met
   * - ``syn/synth.sh sdn``
     - this tree
     - 1,440
     - 318
     - 1,229.1
     - met
   * - ``syn/synth.sh ras``
     - earlier RTL (before the carry-save sum)
     - 7,740
     - 516
     - 151.7
     - under the 222 ps margin
   * - ``syn/synth.sh ras``
     - this tree
     - 5,916
     - 500
     - 570.0
     - met
   * - ``syn/synth.sh pwc`` (see Walk-cache area)
     - earlier RTL (before the shared compare)
     - 194,530
     - 27,856
     - 154.8
     - under the 222 ps margin
   * - ``syn/synth.sh pwc``
     - shared compare, before the registered touches
     - 166,484
     - 27,856
     - -27.2
     - not met, total negative slack -472.8 ps
   * - ``syn/synth.sh pwc``
     - earlier RTL (registered touches, before the filled bit)
     - 169,363
     - 28,085
     - 226.7
     - met, no endpoint under 222 ps

The slice row was taken before the fill-window join and the later slice
changes, the last of which is the no-fill rule on the L2 tag in
``pst_l2_mshr``. The crossbar row was taken before its request readies
were held low in reset. The walker row was taken before the unreachable
control logic was removed, before the per-walk clears moved into one task
and before the three-cycle walk-cache lookup. The last walk-cache row was
taken before the filled bit and the three-cycle lookup.

The DTLB's worst path runs from the slot states through the replay count and
the stage-2 allocation into the ``mreq`` register, and the ITLB's from
``notice_mqid`` through the acceptance and the stage-1 port select into the
error-address register. The slice's worst path runs from ``sdn_bc_valid`` to
the valid-pair flops, because a broadcast now gates only the fill's write and
grant, not the S0 address select. The walker's worst path runs from port to
port (``ad_rsp_ctx`` to ``cancel_valid``) through the timeout arbiter, so its
margin rests on both port budgets; its worst internal path has 733.9 ps.

The slice's return notice into the crossbar's return arbitration was checked
by the port budget rule on the two netlists with OpenSTA:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Signal
     - Slice output arrival (ps)
     - Crossbar input path (ps)
     - Sum, limit 2,172 ps
   * - ``ret_pre_valid``
     - 1,116.1
     - 487.5
     - 1,603.6
   * - ``ret_pre_dest``
     - 991.8
     - 428.0
     - 1,419.8
   * - ``ret_pre_mqid``
     - 991.8
     - 166.2
     - 1,158.0

The crossbar figures come from its two-core, two-slice netlist. The
full-size crossbar has not been timed.

The unit rows come from the speed script. The two-core build as one design
is described under Two-core build and the full-size run under Full-size
build.

Small units
~~~~~~~~~~~

The unit builds of ``pst_csr``, ``pst_sdn`` and ``pst_ras`` have two cores and
two slices. Because the address decode of ``pst_csr`` and the error sums of
``pst_ras`` grow with the core count, both were also synthesized with the
full-size parameters (``NUM_CORES=8``, ``NUM_SLICES=4``, ``NUM_WALKERS=8``)
by the flow command of ``syn/synth.sh`` with ``VERILOG_TOP_PARAMS`` set,
and their netlists were timed with ``syn/sta.sh`` (``NUM_CORES=1`` on the
make command line is the flow's thread count):

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk PST_BUILD=csr \
     WORK_HOME=build/syn/csr8 NUM_CORES=1 \
     "VERILOG_TOP_PARAMS=NUM_CORES 8 NUM_SLICES 4 NUM_WALKERS 8" \
     SYNTH_SLANG_ARGS="<slang arguments of syn/synth.sh>" \
     build/syn/csr8/results/asap7/pst_csr/base/1_2_yosys.v
   syn/sta.sh build/syn/csr8/results/asap7/pst_csr/base/1_2_yosys.v pst_csr

The worst path of ``pst_csr`` is the read from ``apb_paddr`` through the
address decode and the read multiplexer to ``apb_prdata``, which uses both
port budgets. It meets timing with 447.3 ps at two cores and 380.6 ps at
eight cores (11,809 cells, 2,469 flops), so the decode stays combinational
and the APB timing of the register block is unchanged.

``pst_ras`` missed the margin with 151.7 ps. Its per-class error sums were a
chain of selected partial sums over the event sources (from ``l1_count`` to
``ras_inc_s1``), and a counter clear (``csr_count_clear``) passed through the
32-bit adder. Each source now adds its count or zero, which Yosys maps to one
carry-save tree, and a clear selects the sum of the last two registered
increments after the adder. The counter timing given in Error reporting,
section Counters, is unchanged. ``pst_ras`` now meets timing with 570.0 ps at
two cores (``syn/synth.sh ras``) and 372.8 ps at eight cores and four slices,
24 event sources (11,501 cells, 532 flops, the command above with
``PST_BUILD=ras``, ``WORK_HOME=build/syn/ras8`` and
``VERILOG_TOP_PARAMS=NUM_CORES 8 NUM_SLICES 4``).

Two-core build
~~~~~~~~~~~~~~

``make synth`` synthesizes the layout build (``pst_top`` with
``NUM_CORES=2``, ``NUM_SLICES=2``, ``NUM_WALKERS=8``) as one design, maps it
to ASAP7 with the area script and times it unplaced at the slow corner. It
fails when the worst setup slack is under the 222 ps margin, not only when
it is negative. The unit table, the worst path and the paths between units
below come from a ``make synth`` run of this tree's RTL. The register slacks
of the walk-cache lookup come from an earlier run, on the RTL with the
three-cycle walk-cache lookup (``PWC_LAT`` of 3) but before four later
changes: the per-walk clears of ``pst_walk_ctl`` in one task, the shared
permission function in the L2 hit check, the clear of every matching way
when an L2 hit fails its permission check, and the no-fill rule on the L2
tag. That run gave 881,118 cells and the same worst slack.

Elaboration builds one module per kind of unit, so the two DTLBs, the two
ITLBs and the two slices share their modules.
``pst_sdn`` falls under the keep size and is flattened into ``pst_top``, so
its logic counts as ``(top level)``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 12 14 14 12

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Failing endpoints
     - Worst slack (ps)
   * - ``pst_l1tlb`` (DTLB, ITLB)
     - 4
     - 382,140
     - 45,474
     - 0
     - 0
     - 372.5 (DTLB), 809.4 (ITLB)
   * - ``pst_pwc``
     - 1
     - 179,169
     - 28,955
     - 0
     - 0
     - 230.0
   * - ``pst_l2slice``
     - 2
     - 149,728
     - 16,282
     - 48
     - 0
     - 493.2
   * - ``pst_walk``
     - 1
     - 130,943
     - 21,775
     - 0
     - 0
     - 650.2
   * - ``pst_xbar``
     - 1
     - 10,636
     - 1,773
     - 0
     - 0
     - 708.1
   * - ``pst_adupd``
     - 1
     - 10,060
     - 1,573
     - 0
     - 0
     - 783.8
   * - ``pst_ras``
     - 1
     - 7,022
     - 500
     - 0
     - 0
     - 1,105.8
   * - ``pst_csr``
     - 1
     - 5,256
     - 681
     - 0
     - 0
     - 905.0
   * - ``pst_axi``
     - 1
     - 3,343
     - 447
     - 0
     - 0
     - 746.2
   * - ``(top level)``, with ``pst_sdn``
     - 1
     - 1,345
     - 318
     - 0
     - 0
     - 1,327.3
   * - Total
     -
     - 879,642
     - 117,778
     - 48
     - 0
     - 230.0

Setup is met. The worst slack is 230.0 ps, the total negative slack is 0 and
no endpoint of the 121,849 timed is under the 222 ps margin. The worst path
is in the S1WC replacement logic of ``pst_pwc``: from
``u_pwc/u_s1wc/pwc_touched[63]`` through the fold of the touches into the
not-recently-used bits, the victim choice over 64 entries and the fill
enable, to the data flops of entry 1. It meets the margin by 8.0 ps. The
three-cycle lookup did not change this logic.

The lookup stages that failed setup by 100.1 ps when the lookup took two
cycles now have room. The slacks below are the worst endpoint of each
register over the three stores. They were read from the netlist of the
earlier ``make synth`` run with OpenSTA's ``report_checks``, run outside the
script with the libraries, SDC and reset exception of ``syn/sta.sh``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Register
     - Written in
     - Slack (ps)
   * - ``pwc_copy_entry_s2``
     - C1 (worst path from the stale mask through the level pick, select
       and read)
     - 628.4
   * - ``pwc_sel_s2``
     - C1
     - 841.4
   * - ``pwc_touched``
     - C1 and fills
     - 299.0
   * - ``pwc_parity``
     - Fills and clears
     - 266.1
   * - ``u_pwc/pwc_ras_num``
     - C2
     - 1,394.7

No path between units is under the 222 ps margin. The ten worst crossing
endpoints all come from the shootdown broadcast descriptor in ``pst_sdn``
(flattened into the top level) and end in the data flops of S1WC entry 0 of
``pst_pwc``, with 555.5 ps of slack each. ``worst_10_exact`` is ``yes``, so
every other crossing endpoint has at least 555.5 ps of slack, among them the
L1 to crossbar, slice to crossbar notice, walker to walk cache and walker to
AXI and update engine paths, except where a path from a block port hides one
(see Port budgets).

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Slack (ps)
     - Start (``(top level)``, ``pst_sdn``)
     - End (``u_pwc``)
   * - 555.5
     - ``u_sdn.bc_desc[4]``
     - ``u_pwc/u_s1wc/pwc_entry[0]`` bits 86, 89, 115, 117, 119, 137, 138,
       139, 140 and 144

``make synth`` took about 75 minutes on this tree beside two layouts and a
mutation run (36 minutes 11 seconds at 2.93 GB peak in the earlier run), and
exits with 0. That run predates the 222 ps margin check of
``syn/synth.sh``, and its worst slack of 230.0 ps passes that check.

Full-size build
~~~~~~~~~~~~~~~

``syn/synth.sh full`` was run on an earlier tree with module sharing and
the speed script, at the time as ``make synth``. Its log shows one
module per kind of unit after elaboration: two ``pst_l1tlb`` modules (ITLB
and DTLB) for the sixteen L1 instances, one ``pst_l2slice`` for the four
slices, three ``pst_l2_check`` modules (way checks with different
parameters) and three ``pst_pwc_store`` modules. The canonical netlist shrank
from 78 MB (one module per instance) to 20 MB, and the Yosys process stayed
below 1.3 GB of memory.

The run did not finish. It was stopped after about 95 minutes, while ABC was
mapping ``pst_pwc``, the 18th module. By then it had mapped ``pst_adupd``,
``pst_axi``, ``pst_csr``, the ITLB and DTLB modules of ``pst_l1_array``,
``pst_l1_missq``, ``pst_l1_slots`` and ``pst_l1tlb``, the three
``pst_l2_check`` modules, ``pst_l2_inv``, ``pst_l2_mshr`` and ``pst_l2slice``.
Left were ``pst_pwc`` and its three stores, ``pst_ras``, ``pst_sdn``,
``pst_walk`` with its kept submodules, ``pst_xbar`` and ``pst_top``. The
mapping of ``pst_pwc`` and its stores alone takes about an hour in
``syn/synth.sh pwc``. No full-size cell count, slack, total negative slack,
worst path or list of paths between units exists yet, so the paths that
cross unit boundaries are checked only by the port budgets of the unit
runs.

Layout decision
~~~~~~~~~~~~~~~

The layout build is laid out unit by unit at reduced sizes. Its larger
units at their layout-build sizes map to 62,762 (ITLB) to 169,363 cells
(walk caches) in the Results table, some of them on earlier RTL. The whole
build holds two DTLBs, two ITLBs, two slices and the walker besides the
smaller units, so it is several hundred thousand cells.
On ASAP7 about 60,000 cells take 18 GB to route and about 30,000 cells route
in an hour, and a machine of two cores takes two to three times as long. By
these figures the walker alone would need more memory than the machine has,
and eight to twelve hours of routing. ``make pnr`` therefore uses
``PST_SIZE=reduced``. The larger units are cut to the sizes below, and
the smaller ones keep their layout-build parameters (see Layout results).

.. list-table::
   :header-rows: 1
   :widths: 12 44 14 30

   * - Unit
     - Reduced parameters
     - Mapped cells
     - Note
   * - ``walk``
     - ``NUM_SLICES=2``, ``NUM_WALKERS=2``
     - 34,288
     - 6,126 flops, 410.6 ps slack unplaced
   * - ``itlb``
     - ``ENTRIES=8``, ``NUM_PORTS=1``, ``IS_ITLB=1``
     - 34,775
     - 42,773 cells with 16 entries
   * - ``l1tlb``
     - ``ENTRIES=8``, ``NUM_PORTS=2``, ``IS_ITLB=0``
     - 56,751
     - above the 40,000-cell guide
   * - ``pwc``
     - ``S1WC_ENTRIES=8``, ``S2WC_ENTRIES=8``, ``NTLB_ENTRIES=8``
     - 23,722
     -
   * - ``l2slice``
     - ``NUM_CORES=2``, ``NUM_MSHRS=4``, ``NUM_WAITERS=8``
     - 54,957
     - 7,754 flops, 24 macros

The figures are those that chose the sizes, taken on the RTL of that time.
The walker and slice figures come from ``syn/synth.sh <unit> reduced``. The
ITLB, DTLB and walk-cache figures come from the flow's synthesis step alone,
run as shown under Small units with ``VERILOG_TOP_PARAMS`` set to the
parameters given and without the module sharing of ``syn/synth.sh``.

The L1 cells sit mostly in the miss queue and the slots, which the entry count
does not change (13,000 cells of slots and 10,000 of miss queue in the ITLB at
8 entries), and a second port doubles the slots. The DTLB is nevertheless laid
out with both data ports, so it stays above the 40,000-cell guide. The slice
stays above the 40,000-cell guide even when reduced, because most of its cells
are at its own level (32,351) and in its eight way checks, which the MSHR
count does not change. With four 4 KiB ways, two replay slots and two filters
it maps to 41,135 cells, but only six ways have been built and tested, so that
size is not used.

The reduced units keep the pipeline stages of the full-size units, but
their compare and select trees are shallower, so a reduced layout that meets
timing does not clear the full-size design. Wire lengths of the full-size
arrays are not shown either.

Walk-cache area
~~~~~~~~~~~~~~~

``pst_pwc`` holds three structures of 64 entries, and most of its flops are
the 25,700 bits of their records. The logic around them is the per-entry
compare of the lookup key, the fill key and the broadcast descriptor, the
write enables of the record flops, and the read multiplexer of the selected
entries. The entries now have one key compare each, shared between
invalidation, lookups and the duplicate check of fills as Walk caches, section
Lookups, describes, so the separate duplicate compare and the descriptor's
VMID, tag ID and IPA region compares are gone. The invalidation rules are
unchanged. A lookup that meets a descriptor taking its structure answers a
miss, and a fill that meets a lookup or such a descriptor is written without
the duplicate check.

.. list-table::
   :header-rows: 1
   :widths: 34 14 12 14 10 16

   * - RTL
     - Mapped cells
     - Flops
     - Area (um2)
     - Slack (ps)
     - Worst endpoint
   * - Before (separate compares)
     - 194,530
     - 27,856
     - 28,062.6
     - 154.8
     - ``u_s1wc/pwc_used``
   * - After (shared compare)
     - 166,484
     - 27,856
     - 24,025.8
     - -27.2
     - ``u_ntlb/pwc_used``
   * - Registered touches
     - 169,363
     - 28,085
     - 24,241.1
     - 226.7
     - ``u_ntlb/pwc_entry``

Both rows come from ``syn/synth.sh pwc``: cells, flops and area from the
Yosys cell report of the mapped netlist, slack from ``syn/sta.sh`` at the
slow corner. The before row is the RTL of the commit that precedes the
shared compare. The after row is the shared compare with the replacement
bits set from the selection, before the change described below, and it
misses timing. The last row registers the touches, before the filled bit
and the three-cycle lookup. ``syn/synth.sh pwc`` was not run on this tree,
whose walk-cache paths are given by ``make synth`` (see Two-core build).

Yosys alone gives the generic counts below, reading ``rtl/pst_pwc_store.v``
and ``rtl/pst_pwc.v`` with ``read_slang`` and running
``synth -top pst_pwc -noabc -flatten`` and ``stat``. These runs take a few
minutes instead of an hour.

.. list-table::
   :header-rows: 1
   :widths: 30 20 15 35

   * - RTL
     - Generic cells
     - Flops
     - Largest cell types
   * - Before (separate compares)
     - 172,019
     - 27,584
     - 61,810 OR, 38,553 XOR, 31,353 MUX
   * - After (shared compare)
     - 114,512
     - 27,584
     - 31,755 MUX, 28,466 OR, 16,665 XOR

The flops are the same, because the records, the valid, parity and
replacement bits and the registered hit vectors are unchanged.

The worst path before ran from the stale mask of the S1WC through the level
and entry select, the read multiplexer and the parity tree into the
not-recently-used bits. The bits are now set from the selection ahead of the
parity check, which takes the parity tree off that path.

After the shared compare the worst path runs from ``sdn_bc_valid`` through
the key select of the NTLB, the entry compares, the duplicate check and the
fill enable into the not-recently-used bits (-27.2 ps). The S1WC and S2WC
have the same path from ``s1_lk_valid`` and ``sdn_bc_valid`` with 97.1 ps and
134.6 ps, and the page register of the error event in ``pst_pwc`` is reached
from the S1WC parity check with 219.9 ps. With the touches of a cycle
registered and folded into the bits in the next cycle, which chooses the
same victims, and the event page is selected after its flops. The unit then
meets timing with 226.7 ps, 4.7 ps above the margin, and its worst path runs
from the broadcast descriptor (``sdn_bc_desc``) into the NTLB records.

Layout results
~~~~~~~~~~~~~~

The table gives every unit whose layout had finished and been checked by
``syn/pnr.sh`` when these figures were taken (``syn/pnr.sh <unit>``, which
``make pnr`` runs for every unit). Slack figures are in ps at the slow (WC)
and fast (BC) corners, on the routed database with extracted parasitics.
The flow repairs hold to 5 ps above zero (``HOLD_SLACK_MARGIN``), and the
unit pins are spread over M4 and M6 and over M5 and M7, at least four tracks
apart, because pins on every second track of one layer stalled detailed
routing along the edges of the small units.

.. list-table::
   :header-rows: 1
   :widths: 10 22 9 10 9 9 9 9 14

   * - Unit
     - Parameters
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Result
   * - ``sdn``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``
     - 2,410
     - 280.3
     - 1,009.9
     - 27.6
     - 1,322.9
     - 2.4
     - passes: every net routed, no DRC or antenna violation
   * - ``axi``
     - defaults
     - 4,515
     - 504.8
     - 760.6
     - 25.3
     - 875.8
     - 2.8
     - passes: every net routed, no DRC or antenna violation
   * - ``csr``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``, ``NUM_WALKERS=8``
     - 6,122
     - 710.4
     - 129.6
     - 34.8
     - 596.6
     - 1.4
     - passes: every net routed, no DRC or antenna violation
   * - ``xbar``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``
     - 13,498
     - 1,684.3
     - 217.9
     - 24.0
     - 624.6
     - 0.8
     - passes: every net routed, no DRC or antenna violation
   * - ``ras``
     - ``NUM_CORES=2``, ``NUM_SLICES=2``
     - 7,781
     - 886.3
     - 468.6
     - 29.9
     - 1,057.0
     - 0.4
     - passes: every net routed, no DRC or antenna violation
   * - ``pwc``
     - ``S1WC_ENTRIES=8``, ``S2WC_ENTRIES=8``, ``NTLB_ENTRIES=8``
     - 27,188
     - 3,931.5
     - 93.5
     - 38.0
     - 850.8
     - 0.4
     - passes: every net routed, no DRC or antenna violation
   * - ``adupd``
     - ``NUM_WALKERS=8``
     - 11,647
     - 1,473.3
     - 72.2
     - 23.5
     - 545.8
     - 0.3
     - passes: every net routed, no DRC or antenna violation
   * - ``itlb``
     - ``ENTRIES=8``, ``NUM_PORTS=1``, ``IS_ITLB=1``
     - 37,163
     - 5,172.7
     - 222.5
     - 28.5
     - 693.4
     - 1.8
     - passes: every net routed, no DRC or antenna violation
   * - ``walk``
     - ``NUM_SLICES=2``, ``NUM_WALKERS=2``
     - 40,991
     - 5,330.0
     - 278.8
     - 31.7
     - 710.2
     - 1.1
     - passes: every net routed, no DRC or antenna violation

``sdn`` took 21 minutes and ``axi`` 29 minutes on a shared machine. Their
worst hold paths at BC are ``sdn_slot_valid_q[1]`` (2.4 ps) and
``axi_id_discard[12]`` (2.8 ps), and clock tree synthesis inserted 396 and
385 hold buffers. Earlier ``sdn`` layouts, with the port delays taken from
the ideal clock edge, failed hold at BC by 1.8 ps, and with a 20 ps hold
margin stopped in clock tree synthesis at the resizer's buffer limit.

``csr`` took 42 minutes. Its worst setup path is the APB decode from
``apb_paddr`` to ``apb_pslverr``, which runs from input to output through
both port budgets.

``xbar``, on the RTL with the crossbar's reset gate, took 66 minutes (56 of
them in detailed routing, 4.7 GB peak) while two larger units were placed
and routed beside it. On the RTL before the reset gate its worst setup path
ran from the miss-request input ``l1_mreq`` to the output ``l1_mreq_ready``
through both port budgets.

``ras`` took 25 minutes. Its worst setup path runs from the event input
``slice_event`` to ``ras_inc_s1``, and its worst hold path at BC, with
0.4 ps, from the input ``csr_count_clear`` to a counter flop, so routing
took 4.6 ps of the 5 ps hold margin there.

``pwc``, on the RTL with the filled bit and the three-cycle lookup, took 101
minutes (73 of them in detailed routing, 9.2 GB peak) while the ``l1tlb``
layout was synthesized and placed beside it. Its worst setup path at WC
runs from the lookup input ``s1_lk_valid`` into an S1WC record, through the
600 ps input budget. An earlier layout, on the RTL before the filled bit and
the three-cycle lookup, had 27,561 cells and 87.4 ps of setup slack at WC,
with its worst path from the broadcast descriptor input ``sdn_bc_desc``.

``adupd`` took 32 minutes in its third run, the first on a machine not
shared with a CI run. Its worst setup path runs from the input
``walk_stale`` to the output ``xwr_data`` through both port budgets, and its
worst hold path at BC, with 0.3 ps, from the input ``walk_addr`` into the
address register ``ad_addr``.

``itlb`` took 154 minutes, about an hour of it waiting for memory while
other builds ran, and 63 minutes in detailed routing at 13.3 GB peak. Its
worst setup path at WC runs from the fill input ``fill_mqid`` to the
response register ``l1_rsp_va_q`` through the input budget, and its worst
hold path at BC, with 1.8 ps, ends at an entry's valid flop ``l1_vld_q``.

``walk``, on this tree's RTL (the three-cycle walk-cache lookup and the
clear task), took 106 minutes, 70 of them in detailed routing at 12.2 GB
peak, with a CI run on two other cores beside it. Its worst setup path at WC
runs from the step engine's context register ``eng_ctx`` to an update value
register ``w_af_val``. Earlier attempts on older RTL were stopped in detailed
routing, once for lack of memory and three times for time or to free the
machine.

The other units have no finished layout:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - State
   * - ``l1tlb``
     - the DTLB with both data ports at eight entries: 60,178 cells and
       8,050.5 um2 after global routing, with 11.7 ps of setup and 5.2 ps of
       hold slack at that stage. The worst setup path runs from the
       broadcast descriptor input ``sdn_bc_desc`` through the 600 ps input
       budget into the answer register of an L1 slot (``l1_sl_ans_q``). The
       second attempt ended its first detailed-routing iteration after 40
       minutes with 16,660 violations at 18.2 GB and was stopped in the
       second iteration, 173 minutes after its start, to free the machine.
       The first attempt was stopped in detailed routing when the machine
       shut down.
   * - ``l2slice``
     - ``NUM_CORES=2``, ``NUM_MSHRS=4``, ``NUM_WAITERS=8``. The first attempt,
       at the ``CORE_UTILIZATION`` of 40 in ``syn/config.mk``, reached global
       routing with 65,696 cells and 16,810.2 um2 (8,142.5 um2 of standard
       cells and 24 macros), with 139.7 ps of setup and 5.0 ps of hold slack
       at WC at that stage. It then waited for the 20.7 GB of free memory
       that ``syn/pnr.sh`` asks for a route of that size, which needs the
       machine to itself, and was lost when the machine shut down. The
       second attempt, at a ``CORE_UTILIZATION`` of 30 for this unit alone,
       stopped in detailed placement, which could not place 5 of 56,421
       cells (DPL-0036). That setting was not kept.

Netlist checks
--------------

Two targets outside CI check the synthesized netlist of the layout build
(``NUM_CORES=2``, ``NUM_SLICES=2``, ``NUM_WALKERS=8``). Both run
``syn/netlist.sh``, which synthesizes ``pst_top`` when the netlist in
``build/netlist/`` is missing or older than the RTL. Yosys reads the RTL with
the slang frontend and the Verilog-2005 keyword setting of the layout flow,
flattens it and maps it to its own generic gates and flops without ABC.
Initial values are dropped, as in the flow. ``pst_sram_1p`` stays a black box,
so the simulations use its behavioural model where layout places macros. The
netlist is written once as assignments (``pst_layout.v``, for Verilator) and
once as instances of the Yosys cell library (``pst_layout_gates.v``, for
Icarus with ``simcells.v``), because Icarus elaborates many assignments in one
module far more slowly.

``make netlist-reset`` runs ``dv/netlist/tb_reset.v`` in Icarus. Every flop
and RAM word starts at X and the inputs are held idle. The testbench clocks the
netlist for 3 cycles, holds ``rst_n`` low for 5 cycles and releases it. In each
reset cycle and in the 200 cycles after reset it checks that ``lk_req_ready``,
``lk_rsp_valid``, ``inv_req_ready``, ``inv_done``, ``apb_pready``,
``apb_pslverr``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_wlast``, ``m_axi_bready`` and ``err_irq`` are 0 or 1.
Note that a flop without reset whose next value is known while reset is held
becomes known at the first clock edge, and this check does not find it.

``make netlist-test`` builds ``tb_top`` on the netlist in Verilator and runs
the two-core smoke test (``+test=smoke +seed=31``). Verilator writes the C++
model first, and ``make`` then compiles it with clang at -O0 through its
precompiled header and ccache, because gcc needs about 9 GB for some of the
generated files. The file list ``dv/netlist/tb.f`` leaves out the L1 checker
``pst_l1tlb_sva``, the stale-fill checker and the array fault injectors,
because they bind into units that the flat netlist does not have. The port
checker ``pst_top_sva``, the testbench model, the answer-time monitor and
the AXI memory stay in. Verilator has two-state values, so this test does
not see X.

The netlist is synthesized again only when a file under ``rtl/`` or the Yosys
commands change. ``dv/netlist/flop_groups.py`` lists the netlist's flops
without asynchronous reset by RTL register, and ``dv/netlist/mutate.py``
writes a netlist copy with one deliberate test bug (a flop's reset removed,
or one output bit inverted) for ``PST_NETLIST``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Command
     - RTL
     - Result
   * - ``syn/netlist.sh`` (synthesis step of ``make netlist-reset``)
     - this tree
     - 673,753 cells: generic gates with 115,905 flops, and 16 RAMs. 1,306
       s, 2.3 GB peak
   * - ``make netlist-reset``
     - this tree, as gate instances
     - passes, 2,665 checks. Icarus compile 119.5 s at 6.2 GB, run 92.3 s at
       2.4 GB
   * - ``make netlist-reset``
     - the RTL before the reset check, the walk-cache filled bit and the
       crossbar reset gate (645,170 cells)
     - passes, 2,665 checks. A copy with the reset of one DTLB slot-state
       flop removed (a deliberate test bug) fails 200 checks, with
       ``lk_req_ready`` X from cycle 6 after reset
   * - ``make netlist-test``
     - this tree, as assignments
     - the smoke test passes (10 responses, 10 checked by the model, 50 AXI
       reads, 16 AXI writes, worst lookup 1,089 cycles). The Verilator step
       took 450 s at 4.2 GB, the clang compile 291 s with four jobs and the
       run 6.7 s. A copy with ``lk_rsp_pa[14]`` inverted (a deliberate test
       bug, ``PST_NETLIST``) fails it with 3 wrong answers
   * - ``tb_reset.v`` in Icarus on the RTL
     - the RTL before the reset check
     - passes, 2,665 checks, and fails 205 checks with the reset of
       ``axi_ar_count`` removed in a copy

Timing findings
---------------

Each case below names the path as ``syn/synth.sh`` reports it, the logic on
it and the RTL change that removes it. Input and output ports are budgeted
600 ps of the cycle, which stands for the neighbouring unit's flop and wire.

DTLB broadcast into the miss queue and the used bits (fixed)
  ``sdn_bc_desc`` to ``u_missq/mq_state_q`` and ``u_array/l1_used_q`` in
  ``pst_l1tlb`` failed by 75.4 ps. The access check is now made against every
  entry in stage 1, so the stage-2 hit is an OR of a registered vector, and
  the shootdown match only suppresses the response. A hit that the
  descriptor covers goes back to replay.

Slice return notice (fixed)
  ``l2_addr_s2`` to the ``ret_pre_dest`` and ``ret_pre_mqid`` outputs of
  ``pst_l2slice``, 73.5 ps on the RTL before the S1 checks. The S2 compare
  and check (``g_check``) give ``l2_hit_s2``, which selects between the hit
  and a forwarded walk result for the notice, and ``pst_xbar`` arbitrates on
  the notice in the same cycle. Select ``ret_pre_dest`` and ``ret_pre_mqid``
  with ``l2_lk_s2``, which is decoded straight from S2 flops, and let a
  forward fire only while S2 holds no lookup, so that only
  ``ret_pre_valid`` waits for the compare.

RAS error sums (fixed)
  ``l1_count[1]`` to ``ras_inc_s1`` and ``csr_count_clear[3]`` to ``counts``
  in ``pst_ras``, 151.7 ps. The sums are now one multi-operand add per class,
  and a clear selects its value after the counter adder (see Small units).

Walk-cache replacement bits (fixed)
  ``u_s1wc/pwc_written_s1`` to ``u_s1wc/pwc_used`` in ``pst_pwc``, 154.8 ps,
  through the entry select, the read multiplexer, the parity tree and the
  all-used test, and after the shared compare ``sdn_bc_valid`` to
  ``u_ntlb/pwc_used``, -27.2 ps, through the key select and the duplicate
  check. The bits are now set from the selection ahead of the parity check,
  and the touches are registered (see Walk-cache area).

Slice broadcast into the way addresses (fixed)
  ``sdn_bc_valid`` through the S0 fill select into every way's RAM address
  and ``l2_addr_s1`` in ``pst_l2slice``, 2.8 ps. A fill that is ready in a
  broadcast cycle now keeps its S0 slot but writes nothing and is not
  granted, so the broadcast gates only the write, the valid-pair and PLRU
  updates and the grant. The free-waiter count is a register, which removed
  the next path (163.6 ps, a population count into S0 admission).

Walker broadcast into the fill arbiter (fixed)
  ``sdn_bc_desc`` through the broadcast match and the fill arbiter into the
  NTLB fill register in ``pst_walk``, 208.0 ps after the walker split. The
  match now gates the granted result or fill after the arbiters, so no
  result or fill of the matching kind leaves in the cycle of a matching
  descriptor, as before.

Known issues
------------

The synthesis and layout issues of this tree (the full-size run, the
unfinished layouts, the thin margins and the limits of the netlist checks)
are listed with the others in Known issues and check results, section
Timing, synthesis and layout.
