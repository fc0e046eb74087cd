Penstemon-TLB documentation
===========================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - `Penstemon-TLB interface specification <interface.rst>`_
     - Specification of the ports, registers, formats, invalidation, context
       changes such as a stage-2 root move, and performance targets
   * - `Penstemon-TLB architecture <architecture.rst>`_
     - Microarchitecture, block diagram, budgets, and the answer-only mark
       that keeps walks of retired contexts out of the caches
   * - `Design review <design_review.rst>`_
     - Review findings, fixes and the tests that cover them
   * - `Unit interfaces <internals.rst>`_
     - Contracts between the units inside ``pst_top``
   * - `L1 TLB <l1tlb.rst>`_
     - The per-core ITLB and DTLB, their lookup pipeline, miss queue, fills,
       shootdown and parity errors
   * - `Crossbar and L2 slices <l2.rst>`_
     - Miss routing and fill return, the shared L2 TLB slices with their
       MSHRs and fill window, and the MSHR proofs
   * - `Walker <walk.rst>`_
     - Walk contexts, updates, results and fills, invalidation, the walk
       timeout and the exactly-once proof
   * - `Walk caches <walkcache.rst>`_
     - Lookups, fills, invalidation and parity of the S1WC, S2WC and NTLB
   * - `Update engine and memory port <memport.rst>`_
     - A, D and AF update pairs, the AXI4 master and its cancel and reset
       rules
   * - `Shootdown unit <shootdown.rst>`_
     - Invalidation batches and epochs, latency and the shootdown proofs
   * - `Register block <registers.rst>`_
     - APB timing, per-core contexts and the outputs to the other units
   * - `Error reporting <ras.rst>`_
     - Error sources, counters, the error interrupt and the error log
   * - `Protocol models <models.rst>`_
     - Murphi models of the shootdown protocol and the slice pipeline, their
       results and what they leave out
   * - `Test plan <test_plan.rst>`_
     - Testbenches, features and their tests, cover points, coverage, proofs
       and the mutation table
   * - `Synthesis and layout <synthesis.rst>`_
     - Builds and constraints, unit and two-core timing, the layout results
       and the netlist checks
   * - `Known issues and check results <known_issues.rst>`_
     - Check results, CI time and known issues
