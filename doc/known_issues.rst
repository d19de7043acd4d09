Known issues
============

This list holds every feature not yet built, every target not yet met, every test that fails
and every weakness found by a test, a model or a reading of the RTL that is not yet mended.
A failing test named here is also listed in ``dv/known_failures.list``, so ``make test``
reports it without failing. A release has none of the first three kinds.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - LR, SC and AMO
     - The atomics unit (``rtl/l1/tsd_atomics*.sv``) is written and passes its own testbench
       (``amo``, ``amo_s2``), but it is not yet wired into the pipeline and the MSHR file. The
       core port answers LR, SC and AMO with ``RSP_ERROR`` and no side effect. The LR/SC
       forward-progress window therefore kills no snoop yet.
   * - Cache-block operations
     - cbo.clean, cbo.flush, cbo.inval and cbo.zero are answered ``RSP_ERROR`` with no side
       effect. The bus transactions (CleanShared, CleanInvalid, MakeInvalid, MakeUnique) are
       handled by the snoop pipeline and the memory port when another agent issues them.
   * - MSHR target merging
     - Each MSHR takes one target. A request to a line with a pending MSHR waits for the fill.
   * - L2 build
     - ``Build = BUILD_L2`` stops elaboration with an error. The L2 hit latency target is
       therefore not measured.
   * - ECC error injection, ECC logs and the maintenance engine
     - Their register windows are reserved and answer ``PSLVERR``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top_sc_upgrade_loses_c2``, ``top_random_atomics_c2``
     - LR, SC and AMO are not built.
   * - ``top_cbo_c2``
     - Cache-block operations are not built.
   * - ``top_fill_error_slverr_c2``, ``top_fill_error_decerr_c2``
     - Target merging is not built, so four loads to one failing line take four fills
       instead of one.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - state
   * - Line and branch coverage
     - Not part of ``make ci`` until every unit runs at the top level.
   * - Formal proofs
     - Not part of ``make ci`` until every unit runs at the top level.
   * - Place and route, equivalence, gate-level simulation
     - ``make pnr`` is not written yet. No routed netlist exists, so no equivalence check and
       no netlist simulation from unknown state has been run.
