Mutation results
================

A mutant is a deliberate test bug: one RTL line changed by one operator from a
fixed list. The table ``dv/mutants/mutants.tsv`` holds each mutant's file,
line, old text, new text and the make target that must catch it. The table
was drawn by ``scripts/mutants_draw.sh`` and committed before any run. Rows
are only ever added, and a row leaves the table only when its line no longer
builds or is gone.

You run the mutants of one or more units with::

   MUTANT_TIMEOUT=600 scripts/mutants_run.sh common regs time phase gate

Each mutant is applied to its own copy of the tree under ``build/mutants/``,
never to the product tree, and the unit's make target runs on that copy. A
mutant is killed when the target fails, the testbench's cycle watchdog
included. A copy that does not build and a wall-clock time-out count as
failures of the run, not as kills. A survivor keeps its copy, so you can
inspect it and rerun its equivalence proof.

Shares drawn
------------

The requirements ask for 30 mutants across the units, each unit's share
joining when its own tests first pass. The shares of common, regs, time,
phase and gate are drawn (rows M01 to M12). The shares of rx, queue, checker,
merge and dma are not drawn yet.

Results
-------

The table below was measured by ``scripts/mutants_run.sh common regs time
phase gate`` with a 600 s time-out. The script's build check reads the
common wrappers with each unit and allows interface ports on the unit's top
module, and each unit's target must pass on an unmutated copy of the tree
before its mutants run.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Class
     - Result
     - Catching test or waiver reason
   * - M01
     - common
     - control
     - killed
     - ``test-common``, async FIFO run: the reset flush is never acknowledged
       and the cycle watchdog ends the test
   * - M02
     - common
     - data
     - killed
     - ``test-common``, RAM run with macros: 1R1W reads return wrong data
   * - M03
     - regs
     - control
     - killed
     - ``test-regs``, reset values: ``RING_CTRL_CAPTURE`` and
       ``RING_CTRL_VIOLATION`` read back with the enable bit set
   * - M04
     - regs
     - data
     - killed
     - ``test-regs``, unmapped addresses: a hole in the port region answers
       OKAY instead of an error
   * - M05
     - time
     - control
     - killed
     - ``test-time``, time base, rate changes: a new increment is not taken
       and the master time leaves the model's
   * - M06
     - time
     - control
     - killed
     - ``test-time``, port synchronizer, acquisition: the slave takes a new
       rate only while an adjust is in flight, so no port locks
   * - M07
     - time
     - data
     - killed
     - ``test-time``, port synchronizer, acquisition: the pending step is
       never cleared and no port locks
   * - M08
     - phase
     - control
     - killed
     - ``test-phase``: control result with no control query outstanding,
       also caught by the bound assertion on control results
   * - M09
     - phase
     - data
     - waived
     - Equivalent. The subtraction is 33 bits wide, so the 30-bit cycle time
       is zero-extended to 33 bits whether the concatenation carries three
       leading zeros or one. ``dv/mutants/M09.eqy`` proves the mutated
       ``ets_phase_divide`` equal to the original.
   * - M10
     - gate
     - control
     - killed
     - ``test-gate``, first schedule: class vectors after class 0 are never
       written, so windows of classes 1 to 7 are wrong
   * - M11
     - gate
     - control
     - killed
     - ``test-gate``: preprocessing never leaves the offset pass and the cycle
       watchdog ends the test
   * - M12
     - gate
     - data
     - killed
     - ``test-gate``: a window that opened in the previous cycle gets a wrong
       open time, also caught by the bound window assertion

Of the 12 rows, 11 are killed and one is waived as equivalent. The waivers,
each with its reason, are kept in ``dv/mutants/waivers.tsv``. The
requirements allow at most two in the project.

Equivalence proof
-----------------

A surviving mutant is waived only when no behaviour change is possible, and
that is shown by an equivalence run of the mutated module against the
original. After ``scripts/mutants_run.sh phase`` has left the survivor's copy
in ``build/mutants/M09``, you rerun the proof from the repository root with::

   eqy -f -j 8 -d build/mutants/eqy_M09 dv/mutants/M09.eqy

The run ends with every partition proved equal and exit status 0.
