Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Diagnosis log, fail FIFOs and CONTINUE
     - not built in this release; DIAG_MODE is stored but only go/no-go runs
   * - Redundancy analysis, repair registers, repair chain, fuse controller
     - not built; the repair-port outputs are driven 0, the eFuse port is
       idle and ``repair_ready`` rises two cycles after reset; BURN is refused
   * - Word-oriented sequences (uCFdst levels, crCFdst) and the ROM programs
       that use them (March LR and the conversions)
     - not built; background sets 8 and 9 read as all zero
   * - Coverage, mutation and formal targets beyond the address generator
     - not run yet; they join CI once every unit runs at the top level
   * - Layout (``make pnr``) and full-size synthesis (``make synth``)
     - not set up yet
