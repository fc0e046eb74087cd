Penstemon-TLB documentation
===========================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - ``interface.rst``
     - Specification of the ports, registers, formats, invalidation and
       performance targets
   * - ``architecture.rst``
     - Microarchitecture, block diagram and budgets
   * - ``design_review.rst``
     - Review findings, fixes and the tests that cover them
   * - ``internals.rst``
     - Contracts between the units inside ``pst_top``
   * - ``l1tlb.rst``
     - L1 TLB
   * - ``l2.rst``
     - Crossbar and L2 slices
   * - ``walk.rst``
     - Walker
   * - ``walkcache.rst``
     - Walk caches
   * - ``memport.rst``
     - Update engine and AXI memory port
   * - ``shootdown.rst``
     - Shootdown unit
   * - ``registers.rst``
     - Register block
   * - ``ras.rst``
     - Error reporting
   * - ``models.rst``
     - Protocol models
   * - ``test_plan.rst``
     - Test plan, cover points and coverage results
   * - ``synthesis.rst``
     - Synthesis, timing and layout
   * - ``known_issues.rst``
     - Check results, CI time and known issues
