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
state (``+verilator+rand+reset+2``) and assertions on, and then runs the
cocotb enumeration test of both builds. Every test prints its progress and
ends with a line ``<test>: N passed, M failed``. The run ends with a summary
line, and it fails if any test fails that is not listed in
``dv/known_failing.txt``.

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
the named testbench and runs it. A row counts as caught when the test fails
or its cycle watchdog fires. A build error or a wall-clock time-out is not a
catch. A row leaves the table only if its line no longer exists or it does
not build, and later draws only add rows. ``dv/mutants_enabled.txt`` lists
the units whose rows run.
