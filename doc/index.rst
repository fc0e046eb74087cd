Penstemon-TLB documentation
===========================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - `Penstemon-TLB interface specification <interface.rst>`_
     - Specification of the ports, registers, formats, invalidation and
       performance targets
   * - `Penstemon-TLB architecture <architecture.rst>`_
     - Microarchitecture, block diagram and budgets
   * - `Design review <design_review.rst>`_
     - Review findings, fixes and the tests that cover them
   * - `Unit interfaces <internals.rst>`_
     - Contracts between the units inside ``pst_top``
   * - `L1 TLB <l1tlb.rst>`_
     - L1 TLB
   * - `Crossbar and L2 slices <l2.rst>`_
     - Crossbar and L2 slices
   * - `Walker <walk.rst>`_
     - Walker
   * - `Walk caches <walkcache.rst>`_
     - Walk caches
   * - `Update engine and memory port <memport.rst>`_
     - Update engine and AXI memory port
   * - `Shootdown unit <shootdown.rst>`_
     - Shootdown unit
   * - `Register block <registers.rst>`_
     - Register block
   * - `Error reporting <ras.rst>`_
     - Error reporting
   * - `Protocol models <models.rst>`_
     - Protocol models
   * - `Test plan <test_plan.rst>`_
     - Test plan, cover points and coverage results
   * - `Synthesis and layout <synthesis.rst>`_
     - Synthesis, timing and layout
   * - `Known issues and check results <known_issues.rst>`_
     - Check results, CI time and known issues
