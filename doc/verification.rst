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
does not fail the run, unless it left no exit status. A listed test that hit
the wall-clock limit is reported as a known failure with that cause, and an
unlisted one fails the run. A listed test that passes is reported as ``LISTED-BUT-PASSES`` and a listed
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

Random tests
------------

``random`` sends 2,000 requests from randomly chosen ports, and
``random_events`` sends 1,500 and injects an event before a transaction with
a chance of 3 percent. The traffic profile (request mix, sizes, digest,
Relaxed Ordering, ID-Based Ordering, poisoning, receive gaps, transmit
backpressure and split completions) is drawn once per seed. Each partner
advertises infinite completion credits with even chance, and each downstream
partner gives only two non-posted header credits with even chance.

The events are a malformed, poisoned, nullified, truncated or unroutable TLP,
a receiver overflow, a surprise link-down, a poisoned write on an armed port,
an egress stall, Secondary Bus Reset, Link Disable, a move of a port's bus
numbers or memory window, rst_n and an upstream link-down. A contained port is
released after the event. Bus numbers and windows are moved only once no
delivery is owed, so the random tests do not reprogram under traffic (see
``bus_reprogram`` below). After the drain, both tests read every record
counter, QPS_LOG_CTL, QPS_LOG_FULL_DROPS and QPS_LOG_INFO of every bridge, and
QPS_BUF_STATUS. A ``random_events`` run in which no beat moves for 100,000
cycles while deliveries are owed fails at once.

You run one seed outside the suite on a built testbench as
``build/tb_storage/Vqps_tb_top +test=random_events +seed=N +verilator+seed+N
+verilator+rand+reset+2``, and ``+verbose`` adds the expectations, deliveries
and model decisions to the log.

Model tolerances
----------------

The model accepts either outcome in the following cases, which the
specification leaves open.

* Hot reset and records. The specification gives no time within which a
  dropped TLP gets its record, and a hot reset discards every TLP that the
  switch still holds. At an upstream link-down, the model therefore takes a
  record as possibly lost when the switch may not have written it yet (the
  TLP's eop arrived within 32 cycles before, or a drop toward a closed port is
  still within its 264-cycle window), and a drop it has not settled yet as
  possibly written. A later read of that record counter or of
  QPS_LOG_FULL_DROPS is accepted at any value in the resulting range, and the
  log FIFO of the bridge is no longer compared when such a record would have
  been stored in it.
* Reopen at link-up. A TLP is taken as routed between its sop and 32 cycles
  later. When a port's link comes up, a TLP that the model gave a closed
  outcome may also be forwarded if its sop was at most 32 cycles before the
  link-up. The port may still be closed until 4 cycles after the link-up,
  plus 2 cycles for every TLP with a closed outcome toward it that can have
  been routed in the 64 cycles before the link-up (or since fc_valid rose, if
  that was later). A TLP whose sop comes before the end of that window may get
  either outcome, and each one adds 2 cycles to the window. A drop in either
  case is given a record time that reaches 264 cycles past the window.
* Configuration write in flight. A TLP whose sop is at or after the sop of a
  configuration write and before the eop of that write's completion may be
  handled with the registers before or after the write, and writes take
  effect one at a time in their order. For memory requests and completions,
  the model routes the TLP, source validation included, under every register
  state that can apply, and accepts each distinct outcome: forwarded to a
  port, answered with UR or CA, or dropped with its record. The error kind,
  the status bits and the record of an outcome count only for the outcome
  that occurs. Until it is known, the model does not compare QPS_ERR_STS, the
  Device Status bits, Signaled Target Abort or Signaled System Error of the
  ingress bridge. A drop is known only when no delivery has come by the end
  of the test, and its record is placed in the log with a time window from 4
  cycles before to 32 cycles after the TLP's eop.

Configuration under traffic
---------------------------

``bus_reprogram`` sends single-dword reads toward a window of port 2 and
completions toward the bus range of port 2 from the upstream port, one every
2 to 6 cycles while at most 4 wait in the port model, and rewrites the bridges
meanwhile. Bridge 1 first takes the window
and then the bus range of bridge 2 and gives them back, so the traffic moves
between ports. Bridge 2 then closes its window (base above limit), so the
reads are answered with UR, and moves its bus range above every other range,
so the completions are dropped as UNEXPECTED_CPL, and each is restored. Apart
from the model, the test checks each TLP against the write interval its sop
fell in. It fails unless some TLPs fell between a write and its completion,
and unless the traffic reached port 1, UR answers and drops.

Containment tests
-----------------

The containment tests count cycles at the switch's sampling edge, so the
trigger cycle T of a malformed TLP or a surprise link-down is the edge at
which the switch first sees the eop beat or the low link_up. A bound is met
when the last transmit beat of the port is accepted by T + 16 and the last
completion owed for a waiting request is accepted by T + 256. A stall trigger
is known only within its window, which runs from the timeout counted from the
later of the last accepted beat and the sop of the oldest waiting request to
32 cycles after it, so its bounds are checked from the last cycle of the
window.

``link_down_cut_through`` takes a link down in the middle of a 512-byte
write, in both directions. Toward a drive, the drive's link goes down once
the switch has sent it a beat of the write. From a drive, the test waits
until port 0 has sent the sop of the write while the drive is still sending
it, then takes the drive's link down. The drive holds its last beat for 48
cycles, within the RX gap limit, because a drive sending at its own rate
finishes before port 0 starts. For the drive at Gen5 (30% receive gaps) the
test fails if port 0 has not started by the tail, because the idle
cut-through latency target puts the start inside the held beat. The drive
trained at Gen1 (80% gaps) is slower than port 0, and the start rule for a
slower source lets the switch wait for the tail, so its link goes down in
the held beat whether or not port 0 has started. The test then requires one
nullified eop at port 0 within 16 cycles of the trigger if port 0 had
started and none otherwise, no copy of the write at the host, CONTAINED with
the surprise link-down TRIGGER bit alone, and the SURPRISE_DOWN error kind.
The reference model checks the CONTAINED record of the write and every other
register and TLP.

The transmit bound can only fail where the switch has something to send after
closing. ``containment_figures`` and ``containment_two_ports`` keep 512-byte
posted writes crossing the port at every trigger except the stall, which a
beat would restart, and like ``link_down_cut_through`` they fail when the port
accepted no beat from the trigger on. In the stall rounds of ``containment_figures`` and
``trigger_mid_drain`` the drive returns its held non-posted credits in the
cycle after the window, so the waiting reads could then cross a port that had
not closed. In ``trigger_mid_drain`` with the tail cut by the link-down, the
drive's link falls with link_disable and its credits are lost, so that round
cannot show a late beat.

``two_triggers_one_cycle`` places a second trigger of port 1 at every cycle
of that window. In each round two reads of the root complex reach the drive,
two more wait for non-posted credits, and the stall timer runs out with a
timeout of 200 cycles. Two 512-byte writes take the drive's two posted
header credits before the reads, and two more wait behind the reads, because
the drive holds back its posted and non-posted credit returns. The other
trigger is placed so that it takes effect at one offset, from 4 cycles before
the window to 4 cycles after it. In the rounds where it takes effect before
the window, the posted credits come back 16 cycles before the switch sees the
trigger, so the waiting writes are crossing the port at the trigger. In the
other rounds every held credit comes back in the cycle after the first
trigger that can have closed the port, because a beat before the stall would
restart its timer. A switch that kept sending after closing could then cross
the port after the bound. In the surprise sweep the credits returned after
the trigger are lost with the link, so there only the rounds before the window
carry traffic across the trigger. A
malformed TLP takes effect 6 cycles after the switch sees its eop, so its eop
is placed 6 cycles earlier. The
first sweep uses the malformed eop of a write that started before the window,
with the drive's link held up long enough for the eop to arrive. The second
sweep uses a surprise link-down. After each round the test clears the error
status, releases the port and waits for a new link, so every round starts
from an open port. Each round must show the following:

* CONTAINED set, and TRIGGER holding the other trigger alone, the stall alone
  or both. Before the window it must be the other trigger alone, and after it
  the stall alone.
* The STALL error kind exactly when TRIGGER has the stall bit, because the
  stall timer stops when the port closes.
* For the malformed write, the MALFORMED error kind and one MALFORMED record,
  whichever trigger came first, because the malformed check comes before the
  containment check of an open TLP. SURPRISE_DOWN when the surprise bit is set.
* No CONTAINED record, both waiting reads answered exactly once within the
  bound, and any nullified ending of the write at port 0 by T + 16.
* No transmit beat of port 1 after T + 16. Each sweep fails unless some round
  had transmit beats of port 1 from T on.

Across each sweep, ordered by offset, TRIGGER must go from the other trigger
alone through both bits to the stall alone, and at least one offset must set
both bits. This relies on the stall timer running out at the same offset in
every round, which holds when the switch handles the same stimulus from an
open, idle port in the same way. The specification itself only bounds the
stall cycle to the window. The reference model cannot tell which trigger came
first, so during a round it leaves the TRIGGER field and the STALL bit of
QPS_ERR_STS to the test and compares every other register, record and TLP as
usual.

You can run one sweep or a narrower range of offsets with ``+sweep=malformed``
or ``+sweep=surprise``, ``+sweep_from=N`` and ``+sweep_to=N``. The test stops
sweeping after a round that leaves a TLP that the model expects undelivered,
such as a register read that disagreed with the model, because every later
settle would then wait for its full limit.

Error signalling tests
----------------------

``error_messages`` checks the error kinds, their messages and the messages
of the drives. It clears every containment trigger enable of the downstream
bridges, so that the ports stay open, and causes five kinds at the upstream
bridge and at bridges 1 and 2: a malformed write (one dword beyond its
Length), a posted write that nothing claims, a completion whose Requester ID
routes nowhere, a poisoned write and, at the downstream bridges only, a
receiver overflow (a read past the non-posted header credits while port 0 is
stalled). The overflow is caused once per round, and a round fails if it is
not reached within 5,000 cycles. QPS_ERR_SEV is set away from its reset value
(0x65E4 upstream and 0x6D49 downstream) so that every bridge maps its kinds
onto all three severities. The test runs these rounds:

#. Reporting off. Error status and Device Status bits are set, and no error
   message is sent.
#. Correctable, Non-Fatal, Fatal and Unsupported Request Reporting Enable
   set, one kind masked per bridge, and every error except the overflow
   caused twice. Exactly one message is sent per unmasked kind.
#. Error status cleared, every error caused once more. Each unmasked kind
   sends its message again.
#. Device Control enables clear except Unsupported Request Reporting Enable,
   and SERR# Enable set in Command. Only ERR_NONFATAL and ERR_FATAL are
   sent, and Signaled System Error is set in the bridges that sent them.
#. SERR# Enable set in Bridge Control of bridge 1 and clear in bridge 2.
   Drives 1 and 2 each send ERR_COR, ERR_NONFATAL and ERR_FATAL. The three
   messages of drive 1 leave on port 0, those of drive 2 are dropped with
   ERROR_MSG records, and both bridges set Received System Error. After
   Received System Error is cleared, an ERR_COR alone leaves it clear.

The test keeps its own account of the status bits, masks, severities and
enables it has written, and from it counts the messages it expects per
Requester ID and code. It compares that count with the error messages seen
at port 0 and with QPS_ERR_STS, Device Status and Signaled System Error read
back after each round. The reference model predicts the same messages,
records and registers independently and checks them as in every other test.

Ordering cover points
---------------------

The scoreboard counts every pass that the ordering rules permit, by kind, and
the random tests print the counts. A completion of a local configuration
write counts as passing posted TLPs when it leaves on the upstream port while
an error message, INTx message or MSI write of the switch is still waiting,
and that TLP was expected at least 256 cycles before the write arrived, so it
was certainly built first. The random tests did not hit this point.
``config_write_passes_posted`` therefore lets a drive take the host's only
posted header credit, which the host keeps, makes every downstream bridge
build ERR_NONFATAL with an unsupported write, and writes a bridge register.
The test fails unless the write's completion leaves before the messages and
the point is counted.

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

Formal
------

``make formal`` runs SymbiYosys on small configurations of the order queue,
one buffer bank, the ingress credit manager and the egress scheduler, with
Yosys reading the RTL through its slang frontend. Two proofs run at a time,
each with a limit of 120 seconds. The script prints one line per property
(proved, bounded with its depth, FAILED or undecided) and a summary line. It
fails on anything but proved or the bound listed for the proof, and a
time-out counts as undecided.

Each checker module in ``dv/sva/`` holds an independent reference of its
unit, written from the unit contract in the microarchitecture document: a
ring of tokens per class with a count of earlier posted tokens, a reference
free list, the partner's view of the credit counters, or the previous cycle
of every queue head. Every property is written once with the macros of
``dv/sva/qps_fv_defs.svh``. The formal build turns it into a clocked
immediate assertion of one expression, because Yosys takes nothing else, and
simulation turns it into the concurrent twin. Assumptions on the
surroundings become assertions in simulation, except the ones marked
formal-only below. The harnesses and SymbiYosys files are in ``formal/``, and
the checkers sit under ``dv/`` so that the copies made for planted faults
contain them.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Engine
     - Result
   * - Order queue, port 0 path, posted and non-posted traffic
     - FIFOs of 2
     - ``abc pdr``
     - proved
   * - Order queue, port 0 path, posted and completion traffic
     - FIFOs of 2
     - ``abc pdr``
     - proved
   * - Order queue, generator path
     - 2 completion entries
     - ``abc pdr``
     - proved
   * - Order queue, port 0 path, all three classes
     - FIFOs of 2
     - ``smtbmc bitwuzla``
     - bounded, depth 8
   * - Buffer bank
     - 8 rows
     - ``smtbmc yices``, k-induction of depth 6
     - proved
   * - Ingress credit manager, upstream port
     - storage build credits
     - ``smtbmc bitwuzla``
     - bounded, depth 6
   * - Ingress credit manager, downstream x4 port
     - storage build credits
     - ``smtbmc bitwuzla``
     - bounded, depth 6
   * - Egress scheduler, upstream egress
     - one downstream port and the generator
     - ``smtbmc bitwuzla``
     - bounded, depth 8

A bounded proof finds no failure within that many cycles from reset and says
nothing beyond them. The depths are set by the time limit.

Order queue
~~~~~~~~~~~

The harness ``formal/qps_fv_order_queue.sv`` uses a configuration of its own
with one downstream port, egress port 1, and header credits that give FIFOs
of 2 entries per class on the path from port 0 and 2 completion entries on
the generator path. Token fields that the queue only carries (data credits,
line count, shared, INTx) are held at zero, the entry is limited to 2 bits
and the ID hash to 1 bit. The queue treats every value of these fields
alike. The proof of the port 0 path with all three classes at once did not
finish within the limit with ``abc pdr``, so the unbounded proofs take the
non-posted and the completion class one at a time with the posted class.
Interactions between the non-posted and completion FIFOs of one path are
therefore covered only by the bounded check.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``*_valid_matches``, ``*_head_in_order``
     - Every enqueued token reaches the head of its FIFO exactly once, in
       enqueue order, until it is popped or taken back.
   * - ``p_never_waits``
     - A posted head is always eligible.
   * - ``np_ok_allowed``, ``cpl_ok_allowed``
     - A request or completion is eligible only when no posted token
       enqueued earlier on the path is still queued, or its relaxed
       ordering (completions), passes-posted (completions) or ID-based
       exception applies. An ID-based token may pass only posted tokens with
       a different ID hash.
   * - ``np_pop_allowed``, ``cpl_pop_allowed`` (formal only)
     - A request or completion is popped only under the same rule.
   * - ``np_progress``, ``cpl_progress``
     - A head with no earlier posted token queued, or a relaxed or
       passes-posted completion, is eligible in the same cycle.
   * - ``answer_once``, ``answer_taken``, ``answer_quiet``
     - Every take-back request gets one answer in the next cycle, and
       ``taken`` is high exactly when the named token was still queued and
       not popped in the request cycle.

The environment pops only a valid head, one class per source per cycle,
enqueues only into a FIFO with room, and takes back only the newest token of
a class in a cycle without an enqueue of that class. The formal build also
assumes that a request or completion is popped only when ``head_order_ok``
is high.

The pop checks run in the formal build only. A closed egress drains its
FIFOs one token per cycle in any order, and the drained tokens are dropped or
answered, never sent (Interface specification, Containment, queued TLPs), so
the ordering rules (Interface specification, Ordering) do not apply to them.
The queue has no input that tells a drain from a transmission. In the order
queue unit testbench the pop checks failed on exactly such a drain, and the
failure came from the property, not from the queue. The scheduler can tell
the two apart, and its ``pick_ordered`` property checks every pick of an open
port instead.

Buffer bank
~~~~~~~~~~~

The harness ``formal/qps_fv_buffer_bank.sv`` instantiates
``qps_buffer_bank`` with 8 rows and 2 data bits. It assumes that the
allocator allocates only an eligible bank and that frees name allocated rows
only. With ``abc pdr`` a bank of 16 rows did not finish within 300 seconds,
and a bank of 64 rows had not finished when it was stopped after three
minutes. The 1,024-line counter of ``qps_buffer`` has no proof because
``qps_buffer`` has the fixed size of the package.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``alloc_row_was_free``
     - A row is handed out only while it is free, so it is never held by two
       TLPs.
   * - ``free_map_matches``
     - The free bitmap equals the reference free list in every cycle.
   * - ``free_plus_allocated``
     - Free rows plus allocated rows equal the row count in every cycle, so
       allocations minus frees equal the rows held.
   * - ``alloc_writes_next``
     - Every allocation is written in the next cycle.
   * - ``eligible_has_row``, ``eligible_progress``
     - An eligible bank has a free row, and a bank with two free rows is
       eligible in the next cycle.

Ingress credit manager
~~~~~~~~~~~~~~~~~~~~~~

The harness ``formal/qps_fv_ingress_credit.sv`` instantiates
``qps_ingress_credit`` with the credits of the storage build, and
``dv/sva/qps_ingress_credit_bind.sv`` binds the checker into it. The checker
keeps the partner's received counters, restarted at every FC initialization,
the credits counted and not yet returned, the returns on their way to
``fc_adv``, and the allowance agreed with the shared pool. The partner
keeps within the advertisement (formal only), a TLP counts at most the 256
data credits of a 1,024-dword Length field (a malformed TLP is counted as
sent), returns name only held credits, and the port enables FC
initialization only when nothing of the last link is held.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``hdr_conserved``, ``data_conserved``
     - While fc_valid is high, the partner's window plus the credits held
       plus the returns in flight equal the header credits or the data
       allowance. No credit is lost or duplicated, modulo the counter width.
   * - ``hdr_window_limit``, ``data_window_limit``, ``held_hdr_limit``
     - The window never exceeds the credits of the class, so credits in use
       never exceed those advertised.
   * - ``allowance_range``, ``allowance_steps``, ``grow_has_room``
     - The data allowance stays between its minimum and 32 times the header
       credits, in steps of 4.
   * - ``init_credits``
     - FC initialization starts from the initial credits with nothing held.
   * - ``hdr_adv_forward``, ``data_adv_forward``
     - fc_adv never moves backward by the credit formula.
   * - ``hdr_in_use_matches``, ``size_matches``, ``in_use_matches``,
       ``returns_match``, ``answer_matches``, ``grow_cls_matches``,
       ``held_within_*``, ``closed_*_window``
     - The internal counters follow the reference. These hold the
       induction together.

The bounded check starts from reset, so within its depth the received
counters do not wrap. A k-induction task (``upstream_prove``) is in
``formal/ingress_credit.sby`` but is not run by ``make formal``, because at
depths 3 and 4 it gave no answer within four minutes, and ``abc pdr`` gave
none within two. The wrap of the counters is therefore checked only in
simulation. The depth is also too short for a grow followed by a shrink. A
deliberate test bug on a copy of the RTL, which leaves the withheld step in
``fc_adv``, passes the check at depth 6, and a run of depth 10 on that copy
gave no answer within 400 seconds. In simulation the window limits are checked
only while no overrun by the partner is outstanding, because the ingress
testbench overruns credits on purpose.

Egress scheduler
~~~~~~~~~~~~~~~~

The harness ``formal/qps_fv_egress_sched.sv`` instantiates
``qps_egress_sched`` for the upstream egress of a configuration with one
downstream port, so its sources are port 1 (posted, non-posted and
completion heads) and the generator (posted and completion heads). The heads
are free inputs under the queue contract (a head changes only by a pop or a
take-back, and a take-back never meets a pop of the same head). The partner
returns only credits of TLPs it has received, advertises at most 127 header
and 2,047 data credits at initialization, and keeps its credit valid low for
at least two cycles once it drops. Its infinite flags are set at
initialization and do not change while its credit valid stays high
(``infinite_steady``).

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``pick_once``, ``pick_head_valid``, ``pick_token_head``
     - At most one head is popped per cycle, and the pick names it.
   * - ``drain_only_closed``, ``open_only_open``
     - A drain happens only while the port is not open, and a pick of an
       open port only with room.
   * - ``pick_ordered``
     - A pick of an open port takes a head that passed the ordering check in
       the previous cycle and has stayed at the head since. With the order
       queue properties, no pick of an open port makes a forbidden pass.
   * - ``pick_hdr_fits``, ``pick_data_fits``
     - A pick while the partner's credits are valid fits them by the credit
       formula, counting every pick and restore.
   * - ``drain_progress``
     - A port that is not open drains a token in every cycle with room.
   * - ``pick_bound``
     - A head that stays eligible (open, room, a steady partner limit that
       covers two maximum TLPs, order check passed, data ready by its tail
       state) is picked within 3 cycles. A head of a port is bounded only
       while the generator and every other port have nothing queued, because
       the generator is served first and the ports share a deficit-weighted
       round robin.

Because the deficit-weighted round robin between ports has no fixed bound,
``pick_bound`` holds a port to 3 cycles only while it is the only port with a
queued head. The harness has port 1 as its only port source, where this
condition always holds. With a bound of 1 the check fails at step 5,
and a deliberate test bug on a copy of the RTL that drops the credit check
from the eligibility fails ``pick_data_fits`` at step 4. Heads of a TLP whose tail is still open,
which wait for their lines, are outside ``pick_bound``.

Simulation twins
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Status
   * - ``qps_order_queue_props``
     - order queue unit testbench (``dv/unit/order_queue/files.f``), all four
       egress instances
     - runs in ``make test``
   * - ``qps_buffer_bank_props``
     - buffer unit testbench (``dv/unit/buffer/files.f``), every bank of both
       builds
     - runs in ``make test``
   * - ``qps_ingress_credit_props``
     - ingress unit testbench (``dv/unit/ingress/files.f``), all three
       ingress instances
     - runs in ``make test``
   * - ``qps_egress_sched_props``, ``qps_path_props``,
       ``qps_order_queue_props``
     - egress unit testbench (``dv/unit/egress/files.f``), all four egress
       instances
     - runs in ``make test``


The first runs of the bound checkers failed on wrong assumptions and on
testbench faults, not on the RTL. The credit checker assumed that a counted
TLP carries at most 32 data credits, but a malformed TLP is counted by its
Length field, so the assumption allows 256. The scheduler checker assumed that
a head with its order flag set is valid, but the egress hides a posted INTx
head from the scheduler by clearing only its valid flag, so that assumption
was dropped. ``pick_bound`` bounded each port on its own, which the round
robin between ports does not promise, so it now holds only while the other
ports are idle. The held credit count of the checker was 9 bits wide and
wrapped after 512 picks of one class, so it is 32 bits wide. The egress unit
testbench set the infinite flags of the partner and moved its limits backward
while the credit valid stayed high, which the interface specification forbids
(``infinite_steady``, ``limit_*_forward``). It now changes them only while
fc_limit_valid is low, at a reopen, a reset or a re-initialization before a
window, so its random traffic phases no longer see flags change under
traffic.

Coverage
--------

``make coverage`` builds the top-level testbench of both builds with
``--coverage-line --coverage-user``, runs every test of ``dv/tests.txt`` on
its seeds with one coverage file per run, merges them with
``verilator_coverage`` and reports line and branch coverage of the files in
``rtl/``, per unit and in total, followed by the hit count of every cover
point in total and per build. Lines and branches are the points on
Verilator's line and branch pages. Exclusions are listed in
``dv/coverage_exclusions.txt`` as a line range and a reason. The script
fails when lines or branches are below 90%, when any cover point is never
hit, when no cover point exists, or when a run of the test list has no
coverage file. Unhit line ranges are written to
``build/coverage/uncovered.txt``, and the runs that hit each cover point to
``build/coverage/cover_points.txt``.

When you already have one coverage file per run, for example from a test run
with coverage builds, you can report from them without building anything.
Set ``COVERAGE_DAT`` to their folder. Each file must be named after its run
as ``<build>_<test>_<seed>.dat``, and the builds must use
``scripts/coverage_main.cpp`` as their main so that a run that fails a check
still writes its file.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the module
``qps_tb_cover``, which ``qps_tb_top`` instantiates. Most of them count
events of the testbench classes: the scoreboard's matches and permitted
passes, the reference model's triggers, routing decisions and register
writes, and the port models' credit counters and link changes. The classes
raise a counter in the class ``qps_cover``, and the module turns each change
of a counter into a one-cycle pulse that its cover property counts. The last
four points watch the ports of the switch directly. Verilator 5.052 also
counts an unlabelled immediate ``cover`` inside a class function, but names
it only ``cover`` and the class, so every point sits in the module with its
own label. Verilator merges a point inside a generate loop over its instances
into one count, so the port points are written as reductions over all ports.

An event of the model counts when the model predicts it, and the scoreboard
then checks the outputs of the switch against that prediction. A point
counts the cycles in which its event happened at least once.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
   * - ``relaxed_cpl_passes_posted``
     - A completion with Relaxed Ordering leaves ahead of an earlier posted
       TLP of its path.
   * - ``id_based_passes_posted``
     - A request or completion with ID-Based Ordering leaves ahead of an
       earlier posted TLP of another ID.
   * - ``config_write_cpl_passes_posted``
     - A completion of a local configuration write leaves on port 0 ahead of
       a message or MSI write that the switch built at least 256 cycles
       before the write arrived.
   * - ``posted_passes_stalled_np``
     - A posted TLP leaves ahead of an earlier request while the partner has
       no non-posted credit for that request.
   * - ``posted_passes_np``, ``posted_passes_cpl``
     - A posted TLP leaves ahead of an earlier request or completion.
   * - ``np_and_cpl_reordered``
     - A request and a completion of one path leave out of arrival order.
   * - ``contain_surprise_down``, ``contain_poisoned_write``,
       ``contain_overflow``, ``contain_malformed``, ``contain_stall``
     - The trigger contains an open downstream port.
   * - ``two_triggers_one_cycle``
     - A second enabled trigger falls in the containing cycle, or a read of
       QPS_CTN_STS returns more than one TRIGGER bit.
   * - ``trigger_mid_drain``
     - An enabled trigger falls on a contained port within 256 cycles after
       the containing cycle.
   * - ``link_down_write_to_drive``
     - A drive's link goes down while the switch is sending it a 512-byte
       memory write.
   * - ``link_down_write_from_drive``
     - A drive's link goes down while it is sending a 512-byte memory write
       and another port is already sending that write on.
   * - ``rx_wrap_<class>_header``, ``rx_wrap_<class>_data``
     - The counter of credits received by the switch wraps, for each class
       (posted, np, cpl) and for headers and data (12 points).
   * - ``tx_wrap_<class>_header``, ``tx_wrap_<class>_data``
     - The counter of partner credits consumed by the switch wraps, for each
       class and for headers and data (12 points).
   * - ``infinite_cpl_credits``
     - The switch starts a completion toward a partner that advertised
       infinite completion credits.
   * - ``bus_moved_under_traffic``
     - A write that changes a bridge's bus numbers takes effect while a TLP
       other than a configuration request is still expected.
   * - ``window_moved_under_traffic``
     - The same for a memory or prefetchable window.
   * - ``peer_cpl_to_contained``
     - A completion from one drive is routed toward another drive whose port
       is contained.
   * - ``answer_ur``, ``answer_ca``
     - The switch answers a request with a UR or CA completion.
   * - ``type1_converted``
     - A Type 1 configuration request leaves as Type 0.
   * - ``message_err_cor``, ``message_err_nonfatal``, ``message_err_fatal``
     - A bridge of the switch sends that error message upstream.
   * - ``error_message_forwarded``
     - An error message from a drive leaves on port 0.
   * - ``message_assert_intx``, ``message_deassert_intx``
     - The switch sends Assert_INTx or Deassert_INTx upstream.
   * - ``msi_write``
     - A downstream bridge sends an MSI write upstream.
   * - ``hot_reset``, ``hot_reset_mid_traffic``
     - The upstream link goes down, and the same while a TLP other than a
       configuration request is still expected.
   * - ``rst_n_mid_traffic``
     - rst_n is asserted while such a TLP is expected or a port model is
       sending one.
   * - ``secondary_bus_reset``, ``link_disable``
     - A write that sets Secondary Bus Reset or Link Disable takes effect.
   * - ``sop_first_cycle_up``
     - A port model starts a TLP in the cycle its link comes up.
   * - ``rx_nullified``, ``rx_truncated``
     - The switch receives a nullified TLP, or one that the gap limit ends.
   * - ``malformed_type``, ``malformed_length``, ``malformed_max_payload``,
       ``malformed_4kb_crossing``
     - A TLP is malformed, and the first rule it breaks is a reserved type,
       a Length field that disagrees with the frame, a payload above
       Max_Payload_Size or a 4 KB crossing.
   * - ``poisoned_forwarded``
     - A poisoned TLP is forwarded.
   * - ``overflow_upstream``
     - A TLP overflows the receive credits of port 0.
   * - ``tx_nullified_upstream``, ``tx_nullified_downstream``
     - Port signals: a nullified eop beat is accepted on port 0, or on a
       downstream port.
   * - ``hot_reset_asserted``, ``link_disable_asserted``
     - Port signals: dn_hot_reset or dn_link_disable rises on a downstream
       port after the upstream link has been up since rst_n.

Results
~~~~~~~

The figures below come from the coverage phase of a clean-clone
``bash .ci/run`` of commit d602dc7, which merged the coverage files of the 120
top-level runs of ``make test``. Every run passed, and no line range is
excluded.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - RTL lines hit
     - 90%
     - 95.6% (2,940 of 3,075)
     - ``make coverage``
   * - RTL branches hit
     - 90%
     - 92.3% (3,865 of 4,188)
     - ``make coverage``
   * - Cover points hit
     - every point
     - 60 of 60
     - ``make coverage``

The error signalling points (``message_err_cor``, ``message_err_fatal`` and
``error_message_forwarded``) are hit by ``error_messages`` alone, and
``link_down_write_from_drive`` by ``link_down_cut_through`` and
``truncated_tlp``. Per unit, the configuration unit (79.8% of lines, 72.5% of
branches), the generator (87.8% of lines) and the routing unit (62.5% of
branches) are below 90%, although the totals meet it.

Layout and gate-level checks
----------------------------

The whole builds have 850,549 and 588,221 cells after ``make synth``, far
past the 40,000 cells up to which a block is laid out whole, so the block is
laid out unit by unit. ``make pnr`` takes every unit configuration in turn through the stock
OpenROAD flow for ASAP7, from one configuration (``syn/pnr.mk``, which
includes the synthesis and macro settings of ``syn/config.mk``) and one SDC
(``syn/pnr_constraint.sdc``). It runs outside CI. You can pick units with
``PNR_UNITS``, for example ``make pnr PNR_UNITS="storage:qps_route:1"``. The
results, logs and flow reports go to ``build/pnr``.

Unit configurations
~~~~~~~~~~~~~~~~~~~

The flow elaborates the unit alone as its top module, with ``CFG`` set to the
build's configuration struct and, for the per-port units, ``PORT`` set to the
port number. Downstream ports 1 to N differ only in the port number, so port 1
stands for all of them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Configurations (build:unit:port)
   * - Buffer with its data-store macros
     - ``qps_buffer``
     - ``storage:qps_buffer``, ``accel:qps_buffer``
   * - Egress with its order queue, x8 and x4
     - ``qps_egress``
     - ``storage:qps_egress:0``, ``storage:qps_egress:1``, ``accel:qps_egress:0``,
       ``accel:qps_egress:1``
   * - Ingress with its header-store macros, x8 and x4
     - ``qps_ingress``
     - ``storage:qps_ingress:0``, ``storage:qps_ingress:1``, ``accel:qps_ingress:0``,
       ``accel:qps_ingress:1``
   * - Routing of each ingress
     - ``qps_route``
     - ``storage:qps_route:0``, ``storage:qps_route:1``, ``accel:qps_route:0``,
       ``accel:qps_route:1``
   * - Generator
     - ``qps_tlp_gen``
     - ``storage:qps_tlp_gen``, ``accel:qps_tlp_gen``
   * - Configuration
     - ``qps_config``
     - ``storage:qps_config``, ``accel:qps_config``
   * - Containment
     - ``qps_contain``
     - ``storage:qps_contain``, ``accel:qps_contain``

Constraints
~~~~~~~~~~~

Every unit is timed at 575 MHz at the slow corner (WC, the SS libraries) and
the fast corner (BC, the FF libraries), for setup and hold at both. Each
input and output port has its own minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock period
     - 1,739 ps
   * - Input delay, maximum and minimum
     - 521.7 ps (30% of the period) and 40 ps
   * - Output delay, maximum and minimum
     - 521.7 ps and -20 ps
   * - Input drive and output load
     - BUFx2_ASAP7_75t_R and 4 fF
   * - Timing exceptions
     - none

A unit port gets the same budget as a link port. Paths that cross units are
timed whole only by ``make synth``, after synthesis. The unit reset is timed
like any other input, because inside the switch it comes from the flop of a
reset synchronizer. The top-level SDC declares rst_n a false path, which
holds only at the switch boundary.

The floorplan starts at 40% utilization. A unit whose ports would not fit
on the die edge at 40% gets a lower utilization, which ``syn/run_pnr.sh``
works out after synthesis from the port bits (pins two tracks apart on M4
and M5, about 9.9 per um of edge, with 25% margin). The flow's timing reports
after each step are skipped (``SKIP_REPORT_METRICS``), because they take
longer than the steps on the large units, and the routed unit is reported by
``syn/pnr_report.tcl`` instead.

Reading the results
~~~~~~~~~~~~~~~~~~~

``syn/pnr_report.tcl`` reads the final database with its extracted
parasitics and writes ``qps_pnr.rpt`` (cells, area, utilization, macros,
unrouted nets, and the worst and total slack of setup and hold at each
corner) and the worst paths in ``qps_pnr_paths.rpt``. ``syn/read_pnr_reports.py``
prints one line per unit, with the router's DRC count from the flow's
``5_2_route.json``. It fails on a missing report, section or figure, or an
unparsed line, and it reports a unit as missed where any slack is negative
or a DRC violation or an unrouted net remains. Cells count every standard
cell, including buffers that the flow inserted, and leave out fill, tap and
end cells.

Layout results
~~~~~~~~~~~~~~

Slack is in ps, area in um2. Every figure in this table was printed by
``make pnr`` on the RTL of this tree.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Utilization
     - Macros
     - WC setup worst, total
     - WC hold worst, total
     - BC setup worst, total
     - BC hold worst, total
     - DRC
     - Unrouted nets
   * - ``storage:qps_route:1``
     - 3,060
     - 340.6
     - 18.9%
     - 0
     - 504.9, 0
     - 8.4, 0
     - 875.3, 0
     - 20.1, 0
     - 0
     - 0
   * - ``storage:qps_route:0``, first attempt
     - 3,009
     - 349.8
     - 19.3%
     - 0
     - 497.9, 0
     - -0.1, -0.1
     - 879.7, 0
     - 16.2, 0
     - 0
     - 0
   * - ``storage:qps_route:0``, second attempt
     - 3,043
     - 352.3
     - 19.5%
     - 0
     - 481.7, 0
     - 18.5, 0
     - 882.8, 0
     - 26.2, 0
     - 0
     - 0

The x4 routing unit and the first attempt of the upstream routing unit were
laid out before ``HOLD_SLACK_MARGIN`` was added to ``syn/pnr.mk``, with the
flow's hold repair aiming at zero slack. The second attempt of the upstream
routing unit ran from clock tree synthesis on with the margin, on the same
placement. Both routing units meet every sign-off figure. The x4 routing
unit (port 1) has not been laid out again with the margin.

The die of a routing unit (44.6 um square) is set by its 1,281 port bits, of
which the configuration snapshot takes 1,125. The x4 routing unit took
3,025 s from synthesis to the final step on three cores of a shared machine,
most of it in detailed routing (31 minutes, 2.4 GB).

In its first attempt the upstream routing unit (port 0) missed hold at the
slow corner by 0.09 ps on one path, from the input ``snap[650]`` to the flop
``decode_data[66]``. The path has the minimum input delay of 40 ps and two cells, and it arrives
at 103.50 ps against a clock latency of 90.51 ps and a hold time of 13.08 ps.
The flow repairs hold after clock tree synthesis and after global routing,
on estimated parasitics, and this path came out short only with the
extracted parasitics of the routed unit. The margin in ``syn/pnr.mk`` makes
those repairs aim at 20 ps. The second attempt took 824 s from clock tree
synthesis to the final step.

Every other unit configuration has not been laid out. The table gives the
cells of those that were synthesized with ``syn/pnr.mk`` (the flow's
``synth`` step, as ``make pnr`` runs it). They are six to a hundred times
the size of a routing unit, whose layout took 50 minutes. The buffer
floorplan was run with the flow's ``floorplan`` step and the same
configuration.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Port bits
     - State
   * - ``storage:qps_buffer``
     - 298,455 (32 macros fakeram7_64x256)
     - 5,394
     - Floorplan done (460.3 um square, 40% utilization); macro placement
       stopped after 19 minutes without a result
   * - ``storage:qps_egress:0``
     - 90,762
     - 5,009
     - Not laid out
   * - ``storage:qps_contain``
     - 68,139
     - 2,003
     - Not laid out
   * - ``storage:qps_egress:1``
     - 47,691
     - 4,753
     - Not laid out
   * - ``storage:qps_tlp_gen``
     - 22,727
     - 2,982
     - Not laid out
   * - ``storage:qps_config``
     - 19,074
     - 1,646
     - Not laid out
   * - ``storage:qps_ingress:0``
     - 62,746 (5 macros fakeregfile_128x64)
     - 3,273
     - Not laid out
   * - ``storage:qps_ingress:1``
     - 46,064 (5 macros fakeregfile_64x64)
     - 3,017
     - Not laid out

The buffer, the egress units, the ingress units and the containment unit
are above 40,000 cells, so sign-off needs them at a reduced size. No reduced
configuration has been defined yet. The buffer cannot get below that size
through its parameters, because its line width (``QPS_LINE_BITS``) and its
bank count (``QPS_BANKS``) are package constants and not parameters. No unit
of the accelerator build has been synthesized alone.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gls`` runs ``scripts/gls.sh`` on the synthesized netlist of each build
(``build/syn/results/asap7/qps_<build>/base/1_2_yosys.v``, as ``make synth``
leaves it, and synthesized by the script with the same configuration where
it is missing). It runs outside CI and needs Icarus Verilog, Verilator and
the flow.

The standard cells are simulated with the behavioural models that the ASAP7
platform of the flow ships (``$FLOW_HOME/platforms/asap7/verilog/stdcell``,
the RVT files), read where they lie and not copied into the repository.
Icarus does not support the edge-sensitive ``ifnone`` paths of their specify
blocks and warns about them, and both simulators run the netlist without
delays. The data-store and header-store macros are simulated with the models
in ``dv/gls/qps_gls_macros.v``, written from the pin lists of the platform's
Liberty files and the behaviour that the RAM wrappers assume: a registered
read, a read of the word written at the same edge returns the old contents,
the one-port output holds during a write, and the register files write
under their mask. An unknown enable or address at a clock edge makes the
whole array unknown, so that a bad access cannot pass unseen.

Reset from unknown state
^^^^^^^^^^^^^^^^^^^^^^^^

``dv/gls/qps_gls_reset_tb.v`` runs the netlist in Icarus, where every flop
and macro word starts unknown. Every input is driven to a known value, and
rst_n is held low for 16 cycles and then released. From the second reset
cycle to the end of the run, the testbench checks between clock edges that
every control output is 0 or 1.

.. list-table::
   :header-rows: 1

   * - Control outputs
     - Storage build
     - Accelerator build
   * - up_tx_valid, up_tx_sop, up_tx_eop, up_tx_nullify, up_fc_valid
     - 5
     - 5
   * - dn_tx_valid, dn_tx_sop, dn_tx_eop, dn_tx_nullify, dn_fc_valid,
       dn_link_disable, dn_hot_reset, one bit per downstream port each
     - 28
     - 14
   * - Total
     - 33
     - 19

The upstream link partner raises link_up and fc_limit_valid in the cycle
after up_fc_valid rises, with infinite credits, and the downstream links stay
down with transmit ready high. In the first cycle that link_up is high, the
testbench sends a one-beat CfgRd0 of register 0 (Requester ID 0x0100, Tag
0x5A). The access is taken if one CplD leaves the upstream port within 400
cycles with Length 1, status SC, Byte Count 4, Lower Address 0, the Requester
ID and Tag of the request, a known Completer ID, and the Vendor ID and Device
ID of the upstream bridge (0x0000 and 0x5100) as data. up_fc_adv must be
known while up_fc_valid is high. The run then idles for 200 cycles and fails
on any further upstream beat. The check passes on the line ``gls: PASSED``.

Smoke test
^^^^^^^^^^

The top-level testbench is built with Verilator with the netlist in place of
the RTL of the switch (the package ``qps_pkg`` is still compiled for the
types of the testbench) and runs the ``smoke`` test with seed 1 and random
initial state against the reference model. It passes like every other test,
on exit status 0 and a line ``N passed, 0 failed``.

Gate-level results
^^^^^^^^^^^^^^^^^^

No run of ``make gls`` has finished on this tree, so the gate-level sign-off
is open for both builds. The synthesis of the storage netlist with the
configuration of ``make synth`` had run for 2.5 hours on a shared machine,
and was still in technology mapping, when these results were written. The accelerator build has not been
synthesized for these checks, and the Verilator build of the smoke test on a
whole netlist has not been tried.
