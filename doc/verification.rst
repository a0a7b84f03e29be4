Verification
============

The block is verified at two levels. Each unit has a self-checking unit
testbench with its own reference model of the unit contracts, and the whole
switch has a class-based constrained-random testbench with one
transaction-level reference model written from the interface specification.
Expected values come from these models, never from the RTL.

Running the tests
-----------------

``make test`` builds every unit testbench and the top-level testbench of
both builds with Verilator, runs them on fixed seeds with random initial
state (``+verilator+rand+reset+2``) and assertions on, and runs the cocotb
enumeration test of both builds. Every test prints its progress and ends
with a line ``<test>: N passed, M failed``. A run passes only if it exits
with status 0 and prints that line with no failures. A missing log or exit
status, a crash, a build error and the 900 s wall-clock limit all count as
failures.

A test listed in ``dv/known_failing.txt`` is reported as ``KNOWN-FAIL`` and
does not fail the run, unless it hit the wall-clock limit or left no exit
status. A
listed test that passes is reported as ``LISTED-BUT-PASSES`` and a listed
name that no run has as ``LISTED-BUT-NOT-RUN``, and both fail the run, so
you must remove such a line from the list and from the known issues of the
README. The run ends with ``tests: N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - Level
     - Location
     - Seeds
   * - Unit testbenches
     - ``dv/unit/<unit>/``
     - 1, 2, 3
   * - Top-level tests
     - ``dv/tb/``, selected with ``+test=<name>``, listed in ``dv/tests.txt``
     - as listed
   * - cocotb enumeration
     - ``dv/cocotb/``
     - 1

Top-level testbench
-------------------

Each port has a DLL model. The receive driver sends TLPs only within the
credits that the switch advertises. The transmit model accepts beats at the
Gen5 line rate of the port (438 bits per cycle on x8, counted over TLP bytes
plus 8 bytes of framing), applies random backpressure where a test asks for
it, advertises its own credits and returns them after a round trip of 200
cycles, and checks that the switch never exceeds them. The configuration
agent reaches every bridge through the upstream port, and every test starts
by configuring the switch because the registers reset to the PCIe defaults.

The reference model predicts, for every TLP that enters the switch, exactly
one outcome: forwarded once with the header it leaves with, dropped with one
log record of a given reason, or answered with one completion. The
scoreboard matches every transmitted TLP byte for byte against the
predictions, checks the ordering rules on every path, and reads the
per-reason record counters of each bridge at the end of each test.

Planted faults
--------------

``dv/mutants.tsv`` lists 30 deliberate test bugs. Each row is a one-line
fault planted in a copy of the RTL, never in the product, to show that a
testbench notices it. The lines were drawn once with ``shuf`` from the RTL
of every unit, half of them in control logic, and each fault was taken from
the fixed list of operators in ``scripts/mutants.py``. The row names the
original line, the mutated line and the unit testbench that must catch it.
``make mutants`` applies each row to a copy under ``build/mutants/``, builds
the named testbench with the flags of ``make test`` and runs it on seed 1.
It first builds and runs each unmutated unit testbench, and the rows of a
unit whose unmutated testbench fails are reported as not run. Each row is
printed as one of these outcomes:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
     - Fails the run
   * - caught
     - the test failed or its cycle watchdog fired
     - no
   * - waived (survived)
     - the test passed on a row waived in the table
     - no
   * - survived, listed as a known issue
     - the test passed on a row listed as a known issue in the table
     - no
   * - SURVIVED
     - the test passed on any other row
     - yes
   * - LISTED-BUT-CAUGHT
     - a waived or listed row was caught, so its entry is out of date
     - yes
   * - NOT RUN
     - a build error, a wall-clock time-out, a missing status or a line
       that is gone
     - yes

A build error or a wall-clock time-out is never a catch. A row leaves the
table only if its line no longer exists or it does not build, and later
draws only add rows. ``dv/mutants_enabled.txt`` lists the units whose rows
run. The run ends with ``mutants: N passed, M failed``, where caught and
waived rows pass.
