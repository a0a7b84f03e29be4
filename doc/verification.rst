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
does not fail the run only when it fails with its listed failure and nothing
else. Each line gives the text that every ``ERROR`` line of that failure
carries. The run must exit with status 1 and print its summary line with
failures, every ``ERROR`` line must carry the listed text, and the log must
hold no simulator error, assertion, watchdog or other fatal message. Any
other failure of a listed test, a wall-clock time-out or a missing exit
status included, is reported as ``NOT-THE-LISTED-FAILURE`` and fails the
run. A listed test that passes is reported as ``LISTED-BUT-PASSES`` and a
listed name that no run has as ``LISTED-BUT-NOT-RUN``, and both fail the
run, so you must remove such a line from the list and from the known issues
of the README. The run ends with ``tests: N passed, M failed``.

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

The cycle watchdog of the testbench also checks each port on its own, in the
random tests and in every other top-level test. It counts the cycles in which
a port is open, its transmit ready is high, its partner has room for a TLP of
512 bytes in every class, and the model expects a TLP whose only outcome is a
delivery on that port. A cycle with ready low leaves the count as it is, and
the count restarts at every accepted beat and whenever one of the other
conditions is gone. At 2,048 the run fails with a message that names the port
and lists the TLPs owed to it, and every run prints its longest count at the
end. The longest waits in that state that follow from the specification are a
few hundred cycles: the stale TLPs of a reopened port are drained at one per
cycle (at most the header credits and three spares of every path toward the
port), a completion owed after a containment leaves within 256 cycles, and a
TLP from a source slower than the egress starts only when its remaining beats
can arrive in time (about 300 cycles for 512 bytes from a Gen1 x4 drive). The
limit is set well above these waits, and a port starved while other ports keep
moving still fails within it. You can set another limit with
``+port_progress_limit=N``, where 0 turns the check off.

Seeds 4 to 23 of ``random`` and ``random_events`` were run once outside the
suite on both builds, on the testbench binaries of the clean-clone
``bash .ci/run`` of commit 9511aea (80 runs). All passed, so no seed was added
to the suite.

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
* Queue window. A TLP toward a downstream port is queued at its egress 5 to
  32 cycles after its sop. The model keeps the cycles in which each port
  opened and closed, and judges the TLP by the port state over that window,
  widened by one cycle on each side because the model sees a port change one
  cycle apart from the switch. A TLP must be forwarded when the port was open
  throughout the window, and dropped as PORT_CLOSED or answered when it was
  closed throughout. When the port opened or closed inside the window, either
  outcome is accepted. The model takes a port as closed in the cycle after
  link_up falls, in the trigger cycle of a surprise link-down or a stall, and
  6 cycles after the eop of a TLP that trips a receive check.
* TLPs sent while dn_fc_valid is low. A drive that keeps its link up after
  its port closed can still send, and the switch does not take those TLPs.
  The model expects no outcome for a TLP whose sop the port model drove at
  most two cycles before the model saw dn_fc_valid low, or later, because
  each side sees the other one cycle late. For a sop from two cycles before
  to one cycle after that edge on a contained port, the CONTAINED record
  counter may also be one higher, and the log FIFO of the bridge is no longer
  compared.
* Status of a stale request. A stale request is answered CA when its port was
  contained with CPL_CA set in some cycle of its window, and UR when it was
  not. A release takes effect somewhere between the sop of the release write
  and the sop of its completion, so both statuses are accepted for a request
  whose window meets that interval.
* Status of a drained request. A request queued while its port was open and
  taken back when the port closed is answered CA when the port was contained
  with CPL_CA set at the close, also when its completion is built after the
  release write, and UR otherwise. The model fixes this status at the close.
  It does not follow a CPL_CA bit that is set while the port is already
  contained, where the specification gives CA, so a test must not set CPL_CA
  on a contained port while requests toward it wait for their answers.
* Old link. When a port opens, the model withdraws the forwarding of every TLP
  it still expected on the old link. Such a TLP sent on the new link fails the
  test as a TLP of the old link.
* Reopen bound. In every test, the model checks that dn_fc_valid rises with
  dn_link_disable low within 32 cycles of the latest of the events the
  specification lists, with 3 cycles more for sampling. It sees two of those
  events later than the switch does. The release is seen when the completion
  of the release write leaves, although the write takes effect earlier. The
  last outcome of a TLP received on the port, or of a fresh TLP toward it, is
  seen when that outcome shows at a port, and a TLP that may have been dropped
  without a visible trace holds the start of the bound until the end of the
  test. The bound therefore never starts early, but it can start late, which
  only makes the check weaker. A reopen before the completion of the release
  write has left is counted apart and not judged, because the model cannot
  tell when the write took effect. A reopen that comes before the model has
  seen every other event is counted but not judged either. The bound is
  therefore judged only where another event comes after the release, as in
  ``stale_stream`` and ``reopen_thrice`` below. While Link
  Disable or Secondary Bus Reset is set, or a write that changes them waits
  for its completion, the bound does not start, and afterwards it counts from
  the completion of the write that cleared them, because the specification
  does not say from which cycle it counts once these bits are cleared. A close
  that meets a hot reset, rst_n or dn_hot_reset is not checked. At the end of
  every test that reads the record counters, a ``MEASURED`` line gives these
  counts and the longest delay that was judged.
* Interrupt enables in flight. For a link change or a containment while a
  configuration write to Command, MSI Control, Slot Control or QPS_CTN_CTL of
  a downstream bridge waits for its completion, the model also accepts the
  messages that the old enables give. An MSI write that only one of the two
  settings sends is optional. For an upstream wire that only the old enables
  change, the message to the old level and the message back are each
  optional, so the model does not check that such a pair is complete. The
  INTx tests check that the messages of one wire alternate.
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

Stale TLPs and the reopen
~~~~~~~~~~~~~~~~~~~~~~~~~

The following tests run in both builds. Each one checks every TLP through the
model and the scoreboard, and then checks the outcomes of its own stream
against the specification independently. A stream TLP is stale when its sop
comes at least 8 cycles after the eop of the malformed TLP that contained the
drive and more than 33 cycles before the drive's link came up. It is fresh
when its sop follows the cycle the link came up. A stale TLP must not reach
the new link, and a stale read must be answered once with UR or CA as stated
under "Status of a stale request" above. A fresh TLP must be forwarded. Every
read must be answered or forwarded. Each test prints its figures in
``MEASURED`` lines.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``stale_stream``
     - Single-beat posted writes (4-dword header, 16 bytes) and 64-byte reads
       from port 0 toward drive 1, and in the accelerator build also from
       port 2, with two TLPs waiting at each source in every cycle, so the
       stream runs as fast as credits allow. CPL_CA is clear. The drive is
       contained by a malformed TLP and released 40 cycles later, and it keeps
       its link up for 200 cycles after dn_link_disable rises, so the
       link-down is the last event of the reopen bound and the model measures
       the bound from it. The link must come up within 3,000 cycles of the
       release. Stale reads get UR, stale writes are dropped, and reads and
       writes after the link-up reach the drive.
   * - ``stale_ca``
     - Reads only, CPL_CA set, and a new link that trains for 200 cycles
       after the release. Reads queued before the release get CA, and reads
       that arrive after the release write has completed and before the
       link-up get UR. At least one read must fall in each group.
   * - ``reopen_thrice``
     - Three containments, each released at once, with the stream running
       throughout and the drive holding its link up for 60 cycles after
       dn_link_disable rises. The model must count one reopen per round.
   * - ``trigger_after_reopen``
     - Four rounds in which a malformed TLP from the drive arrives 0, 1, 3
       and 8 cycles after its new link comes up (the first one is queued
       before the link-up). The port must be contained again, and
       dn_link_disable must rise within 16 cycles of the switch seeing the
       eop.
   * - ``reset_stale_drain``
     - Ten stale reads are sent while port 0 accepts no transmit beat, so
       their answers wait, and the release is sent without waiting for its
       own completion. Six cycles after port 0 accepts beats again, rst_n is
       asserted, and in a second round the upstream link goes down. A
       configuration read queued during the reset must start in the first
       cycle the upstream link is up, and the drive is used again
       afterwards. The reads are limited to ten because a configuration
       write cannot pass reads that hold every non-posted credit of port 0.
   * - ``stall_stale_backlog``
     - QPS_STALL_TIMEOUT is 1. The stream runs while the port is contained
       and stops when dn_fc_valid rises after the release. The new link
       trains for 40 cycles, so every stream TLP is stale, and no fresh TLP
       is sent toward the port until the checks are done, because a fresh
       TLP would start the timer. The port must stay up and QPS_CTN_STS must
       read 0 after the backlog has drained. The test prints how many stale
       TLPs were still owed an outcome at the link-up. The egress drains the
       stale TLPs while the new link trains, so few or none are left at the
       link-up, and the test cannot show a stale backlog meeting the stall
       timer after the reopen.
   * - ``release_host_held``
     - QPS_STALL_TIMEOUT is 1. In the first round, up_tx_ready of port 0 is
       held low for 3,000 cycles from the release write on, while a stream of
       at most 28 TLPs toward the contained drive waits for its answers. The
       port may reopen before the completion of the release write leaves, and
       after port 0 takes beats again it must reopen within the bound counted
       from that completion, stay up, answer or drop every stale TLP and read 0
       in QPS_CTN_STS with STALL clear in QPS_ERR_STS. The stream has at most
       14 reads because a stale read keeps a non-posted credit of port 0 until
       its answer has left, and a release write behind reads that hold all 16
       would never be sent. In the second round, port 0 is held before four
       posted writes of the drive and the malformed TLP that contains it.
       dn_fc_valid must stay low for the 3,000 cycles in which those writes
       cannot leave, and rise within the bound of the later of the last write
       and the release completion.
   * - ``intx_lost_link``
     - The host advertises four posted header credits and holds their
       returns. The drive sends writes and then Assert_INTA, which waits
       behind them, and its link then goes down. No Assert_INTx or
       Deassert_INTx may leave port 0 for it, also after the port has been
       released and reopened. A new Assert_INTA and Deassert_INTA on the new
       link must give exactly one message each.

Error signalling tests
----------------------

``error_messages`` checks the error kinds, their messages and the messages of
the drives. It clears every containment trigger enable of the downstream
bridges, so that the ports stay open, and causes five kinds at the upstream
bridge and at bridges 1 and 2: a malformed write (one dword beyond its
Length), a posted write that nothing claims, a completion whose Requester ID
routes nowhere, a poisoned write and a receiver overflow. For the overflow,
the egress that the reads of the port go to is stalled (port 1 for the
upstream port, port 0 for a drive), reads are sent within credits until the
non-posted header credits that the switch advertises are all used, and one
more read is sent past them. Header credits never change, so the shared pool
plays no part in it. A read is queued only while the port model holds nothing
else, because a read queued ahead of the overflowing one could wait for
credits that the stalled reads hold. After each overflow the stall ends and
the test waits until the partner can use every header credit again, so that
the second overflow of a round starts from the full credits. An overflow not
reached within 5,000 cycles fails the round. QPS_ERR_SEV is set away from its
reset value (0x65E4 upstream and 0x6D49 downstream) so that every bridge maps
its kinds onto all three severities. The test runs these rounds:

#. Reporting off. Error status and Device Status bits are set, and no error
   message is sent.
#. Correctable, Non-Fatal, Fatal and Unsupported Request Reporting Enable
   set, one kind masked per bridge, and every error caused twice. Exactly
   one message is sent per unmasked kind.
#. Error status cleared, every error caused once more. Each unmasked kind
   sends its message again.
#. Device Control enables clear except Unsupported Request Reporting Enable,
   and SERR# Enable set in Command. Only ERR_NONFATAL and ERR_FATAL are
   sent, and Signaled System Error is set in the bridges that sent them.
#. SERR# Enable set in Bridge Control of bridge 1 and clear in bridge 2.
   Drives 1 and 2 each send ERR_COR, ERR_NONFATAL and ERR_FATAL. The three
   messages of drive 1 leave on port 0, those of drive 2 are dropped with
   ERROR_MSG records, and both bridges set Received System Error. Drive 2
   then sends an ERR_FATAL with routing 101 (gathered to the root complex),
   which must leave on port 0 because SERR# Enable gates only routing 000.
   After Received System Error is cleared, an ERR_COR alone leaves it clear.

The test keeps its own account of the status bits, masks, severities and
enables it has written, and from it counts the messages it expects per
Requester ID and code. It compares that count with the error messages seen
at port 0 and with QPS_ERR_STS, Device Status and Signaled System Error read
back after each round. The reference model predicts the same messages,
records and registers independently and checks them as in every other test.

``error_kind_bridge`` sets every reporting enable and then has the host send,
for each downstream bridge k, a poisoned Type 1 write to Cache Line Size of
bridge k and a Type 1 read of device 1 below bridge k with ARI Forwarding
Enable clear. Each request must get a UR completion with the Completer ID of
bridge k, and the write must leave the register unchanged. UNSUPPORTED, the
Device Status bits, Signaled System Error, the ERR_NONFATAL message and the
log must appear in the upstream bridge alone, which received the requests.
The poisoned write also sets POISONED and Detected Parity Error there.

``poisoned_consumed`` runs in both builds on seeds 1 and 2 and covers the
poisoned messages that the switch consumes. Every reporting enable is set and
no error kind is masked. The host sends a local MsgD with Message Code 0x50
(Set_Slot_Power_Limit) and Length 1, and each drive sends a local MsgD with
Message Code 0x7F (Vendor_Defined Type 1) and Length 1. Link Disable is then
set in every downstream bridge, and once every downstream port is closed the
host sends a broadcast MsgD, which no port takes. Each message is sent three
times, each time as a case of its own: with EP set, with EP clear, and as a
Msg without data with EP set. The error status, the Device Status, the log
FIFO and the reason counters of every bridge are cleared before each case.
The poisoned MsgD must be consumed without a record or a completion and set
POISONED, Non-Fatal Error Detected and Detected Parity Error (Status of the
upstream bridge for the host, Secondary Status of bridge k for drive k) in
the bridge of the receiving port, and that bridge must send one ERR_NONFATAL
and set Signaled System Error. The two controls must set nothing. After each
case the test reads QPS_ERR_STS, Device Status, Status, Secondary Status, the
log FIFO count, QPS_LOG_FULL_DROPS and every QPS_REASON_COUNT of every bridge.
It compares each value with the model's prediction, requires the model to
know the compared bits, and also compares the prediction with the outcome
above. Every TLP delivered other than an error message or a configuration
completion fails the case.

``poisoned_drops`` first checks, on each downstream port, that EP counts
only on a TLP with data: a malformed poisoned write sets no POISONED, and
reads with EP set (one forwarded, one answered UR) are handled as if EP were
clear. It then sends poisoned TLPs that routing or access control drops, as
UNSUPPORTED from the host and from each drive, UNEXPECTED_CPL, ERROR_MSG and,
in the storage build, ACCESS. Each must leave exactly its one drop record and
set POISONED and Detected Parity Error (Status of the upstream bridge, or
Secondary Status of bridge k) in the bridge of the receiving port, with
ERR_NONFATAL for POISONED where it is enabled. A last round repeats some cases
with POISONED masked.

The containment unit testbench drives the receive events of each ingress
together with its records, as the ingress does: two TLPs can end in one
cycle, one of their records then follows a cycle later, and a poisoned
message can end with an event and no record. The model takes the triggers,
the MALFORMED, OVERFLOW and POISONED kinds and Detected Parity Error from the
events. The testbench ends with directed cases after a reset: UR answers
that name another bridge as completer, poisoned drop records of every reason
with and without data, a consumed poisoned message on every port (POISONED,
Detected Parity Error, the Device Status bit and one message of the kind's
severity, and no record), and on every downstream port two triggers that end
in one cycle (MALFORMED with OVERFLOW, TRUNCATED with an armed poisoned
write) and an OVERFLOW whose record waits a cycle behind another record. The
port must be contained in the cycle after the events, with every TRIGGER
bit of that cycle. Each case is read back through QPS_CTN_STS, QPS_ERR_STS,
the log counters and the status events and compared with its model.

Sop inside an open TLP
----------------------

``sop_in_open_tlp`` runs in both builds on seeds 1 and 2. The DLL model
leaves a TLP open after a set number of beats and cuts it with the sop of
the next TLP: at the second beat, in place of the eop, two cycles after the
second beat, and three in a row, on a drive port (x4 or x8) and on the
upstream port. Each cut TLP must get exactly one MALFORMED record with its
header as received, every other TLP must be delivered, and a posted stream
longer than the drive's header credits proves that the credits came back.
In the cut-through cases the egress has started the cut TLP and must end it
with a nullified eop. With MALFORMED_EN set the test checks containment
counted from the cutting sop as T: TRIGGER, dn_link_disable by T + 16, the
TLP of the cutting sop dropped as CONTAINED, answers to waiting reads within
256 cycles, then the release and the reopen.

``trigger_with_failing_sop`` runs in both builds on seeds 1 and 2 and gives
each downstream port in turn two receive triggers with the same cycle T: a sop
that fails an open write, and the one-beat TLP of that sop. Port 0 holds its
transmit ready low, so the host takes nothing, and the drive sends one-dword
reads to host memory until it has used every non-posted header credit that
the switch advertised. The host then starts 48 reads toward the drive, which
the drive leaves unanswered, so that transmit beats cross the port at the
trigger. Twenty cycles after its last read the drive sends the sop beat and
the second beat of a write with a 3-dword header and Length 32 (five beats on
an x4 port, three on x8), and in the next cycle the one-beat TLP. Port 0
takes TLPs again 42 cycles after the sop of the write. Each port runs three
rounds.

=====================================  ===========  ==========================================  ======================================
Round                                  QPS_CTN_CTL  One-beat TLP                                Expected
=====================================  ===========  ==========================================  ======================================
Overflowing read                       0x21F        MRd, Length 1, beyond the non-posted        OVERFLOW record, TRIGGER MALFORMED
                                                    header credits                              and OVERFLOW
Overflowing read, MALFORMED_EN clear   0x217        The same read                               OVERFLOW record, TRIGGER OVERFLOW
Poisoned write                         0x31F        MWr, Length 1, EP set, within the credits   CONTAINED record, TRIGGER MALFORMED
=====================================  ===========  ==========================================  ======================================

The write gets one MALFORMED record in every round. The TLP of the failing sop
is open at T, so the overflow check (rule 4) applies to it ahead of the
containment of an open TLP (rule 5), while the poisoned check (rule 6) comes
after it. The poisoned write is therefore dropped as CONTAINED, sets no
POISONED error kind and adds no TRIGGER bit.

The test compares QPS_CTN_STS, QPS_ERR_STS and the record counters of the
bridge with the reference model, and it checks that the model predicts the
outcome in the table. It reads both records from the log in either order,
because the two are written in the same cycle. Counted from T, the switch's
sampling edge of the failing sop, dn_link_disable must rise and dn_fc_valid
must fall between T + 6 and T + 16, a host read must cross the port at or
after T, no transmit beat may be accepted after T + 16, and every read left
waiting must get exactly one answer within 256 cycles of T. The cycle T + 6
in which the triggers take effect is not visible at the ports. Because it is
the same in every round, the second and third rounds on a port must raise
dn_link_disable and drop dn_fc_valid at the same offsets from T as the first. After each
round the test clears the error status, releases the port, waits for the new
link and sends traffic through the port in both directions. You can run one
round per port with ``+trigger_case=overflow``, ``overflow_alone`` or
``poisoned``.

The ingress unit testbench sends sops inside open TLPs in eleven placements
on each of its ports, including a chain of writes failed by sops while the
posted credits are nearly full. Its model expects one record per failed TLP
six cycles after the failing sop, the credits back and the new TLP
delivered.

The same testbench predicts the receive events (``rx_event``) of every TLP
from the receive rules and compares them with the ingress cycle by cycle at
every drain, and its containment model closes the port from the events. Its
directed cases send a poisoned local message that the port consumes, a
poisoned broadcast whose egress mask is empty (upstream port), and a cutting
sop whose own one-beat read is beyond the non-posted header credits, which
must give the malformed and overflow events in one cycle. During the run on
the port's own triggers the downstream ports also arm the poisoned trigger.

Eop dwords field
----------------

``eop_dwords_field`` runs in both builds on seeds 1 and 2. The DLL model can
send a TLP in a chosen number of beats with a chosen dwords field in its eop
beat, and every beat before the eop beat is full. The test sends 3-dword
writes on every drive port and on the upstream port, in four shapes whose
dword count still matches the header:

* full beats of 16 dwords (Length 13), then an eop beat with a field of 0,
* full beats, then an eop beat with a field of W/32 + 1 (Length 22 on x4,
  30 on x8),
* one beat with a field of 0, which counts as one non-posted header credit
  because dword 0 then reads as 0,
* one beat with a field of W/32 + 1.

Each bad TLP is followed in the next cycle by a good write. With
MALFORMED_EN clear the bad TLP must get exactly one MALFORMED record with
its header as received (all zero for the one-beat TLP with a field of 0), set
the MALFORMED error kind and reach no port, and the good write must be
delivered. A 128-dword write held 40 cycles before an eop beat with a field
of 0 must end in a nullified eop at the egress that has started it (required
from the upstream port and from x8 drives). A bad TLP sent past the posted
header credits, while its target holds them, must be dropped as MALFORMED
and not as OVERFLOW, with OVERFLOW_EN set on a drive port. The idle credit
check of each port follows its cases. With MALFORMED_EN set, every shape contains the drive port
with T at the bad eop beat: the good write behind it is dropped as
CONTAINED, QPS_CTN_STS shows TRIGGER MALFORMED, dn_link_disable rises
between T + 6 and T + 16, and after the release the port carries traffic
again. Register reads are compared with the model.

You can run one group of cases with ``+eop_case=open``, ``cut_through``,
``overflow`` or ``contained``, and one shape with ``+eop_shape=N`` (0 to 3 in
the order above).

The ingress unit testbench ends eop beats with a dwords field of 0 or of
W/32 + 1 on each of its ports. The cases are an empty eop beat after a TLP of
whole beats and an eop beat that carries W/32 dwords of a TLP one dword
longer, both on one-beat and on longer TLPs, a field of 31, a TLP beyond the
header credits of its class with either field, one-beat writes of 1 and 2
dwords beyond the posted header credits, and nullified eops with either
field. A one-beat TLP with a field of 0 is expected as a 3-dword MRd of
Length 0, because dword 0 reads as 0. Every case is followed by a good TLP and
runs in three rounds: forwarded with prompt egress readers, routed at random,
and with the malformed trigger enabled on a drive port. The model expects
exactly one MALFORMED record six cycles after every such eop that is not
nullified, never OVERFLOW, a malformed tail at every egress that read the TLP,
the credits back and the next TLP delivered. A nullified eop must leave no
record and take no credit. The run fails unless at least one of these TLPs was
read at an egress before its eop.

Nullified TLPs and spare entries
--------------------------------

A nullified TLP takes no credit, so while its header-store entry and lines
wait to be freed they come from the spare entries of its class and the nullify
reserve of its ingress. ``nullify_spares`` and ``drain_spares`` hold every
posted header credit of a source but one, make it send runs of nullified
writes of six or seven beats, and then send a write on the last credit. That
write must be forwarded and the source must log no OVERFLOW record, which the
tests read from QPS_REASON_COUNT of the source bridge. A round also fails
unless the port model sent every nullified write of its run.

In the first rounds of ``nullify_spares`` the held writes wait at a stalled
egress and the run goes to the other egresses of the source, with a broadcast
or an unclaimed read after each write in some rounds. The later rounds add
the worst case of the spare count. Every port except the source first sends
512-byte writes into a stalled egress, so its posted class grows until the
shared pool runs low, and the round fails unless one of those classes stopped
below its maximum and their pool lines add up to no more than the pool of
the interface specification (28 lines in the storage build, 166 in the
accelerator build). The run then goes to egresses whose transmit ready is
low in half the cycles, and every third write holds its last beat for 16, 24
or 40 cycles so that its egress starts it before the nullified eop arrives.
The two writes behind it follow back to back. A round fails unless the
egresses end at least one write of the run with a nullified eop. These rounds
run from the upstream port in both builds and also from port 1 toward port 2
in the accelerator build.

``drain_spares`` removes a drive by surprise while a source's writes toward it
are queued. The source is port 0 and the drive port 1 in the storage build,
and the source is drive 1 and the drive port 2 in the accelerator build. The
source first grows its posted class by sending writes into a stalled egress
and lets them go, and then queues as many of 31 writes of 512 bytes toward the
stalled drive as its allowance leaves room for next to the run. Writes of 4
bytes toward the stalled egress take the other credits but one. The drive's
link then goes down, and 0, 16 or 48 cycles later the source sends 12
nullified writes of six beats to every other port it reaches except the
stalled egress (the removed drive included), the write on its last credit and
the rest of the 512-byte writes, which reach the contained port. The
containment drain hands the lines of the queued writes back to the source
ingress while the nullified entries wait to be freed. Each round also requires
the drive to be contained and, in the accelerator build, the source drive to
stay uncontained.

Shared pool
-----------

``throughput_pool_drained`` runs in the storage build. It lets the upstream
posted class grow into the shared pool and then measures the read throughput
as ``throughput`` does. The drives advertise 64 posted data credits and hold
their credit returns, so once they are full the 256-byte writes that port 0
sends stay in the switch. Port 0 sends a write whenever one fits its credits,
until none has fit for 600 cycles. The class must then stand at least 84 and
at most 112 data credits above its minimum of 256, because it grows until the
pool of 28 lines holds fewer than 8 free lines. The switch must hold more
writes than the minimum alone allows, and ALLOC_LINES in QPS_BUF_STATUS must
lie between 4 and 5 lines per held write.

Note that the 96 guaranteed lines of the class are not a bound the test can
use. A held write of 256 bytes fills 4 lines, so even the whole pool cannot
lift the allocated lines above 92.

When the drives return their credits, the class gives lines back while the
pool is low. At idle its data credits must be at least 68 below the peak,
because the pool climbs from 7 free lines or fewer to 24. They must also stay
at least 16 above the minimum, which are the 4 lines the class keeps once the
pool holds 24 free lines.

The storage run on seed 1 grows the class to 340 data credits (21 pool
lines, 84 lines allocated for 21 held writes) and shrinks it to 272 at idle,
so it gives 17 lines back and the pool ends with 24 free lines.

Three tests check the give-back at idle against figures derived from the
specification and the configuration: a pool of 28 lines in the storage build
and 166 in the accelerator build, and a give-back that stops when the pool
holds 24 free lines, so the upstream posted class keeps 16 data credits
(storage) or 568 (accelerator) above its minimum of 256. No register shows
the pool, so the tests work it out from fc_adv at every port.

* ``pool_give_back`` (both builds, seeds 1 to 3). Every partner has a
  400-cycle credit round trip. The drives advertise 2 posted headers and 64
  posted data credits and hold their returns, so the host's 512-byte writes
  grow the upstream posted class until the pool is low. The drives then
  release their credits and the host sends a 64-byte write every 60 cycles.
  At idle the pool must hold exactly 24 free lines.
* ``pool_give_back_burst`` (storage, seeds 1 to 3). The same with 256-byte
  writes, so the pool reaches 24 free lines during a burst of returns in
  consecutive cycles.
* ``pool_give_back_ports`` (both builds, seeds 1 to 3). The host and port 1
  grow together behind held credits in both directions and then both drain.
  Writes 480 cycles apart are then timed so that both ports return credits in
  the same cycle. The test follows the pool's low state cycle by cycle from
  the returns, checks that no line is given back while the pool is not low
  and that no class grows while it is low, and prints how far past 24 free
  lines the pool went, which the specification bounds at 23 + k for k ports.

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
   * - proved equivalent
     - the SymbiYosys task named by the row passed on the copy
     - no
   * - waived (survived)
     - the test passed on a row waived in the table
     - no
   * - survived, listed as a known issue
     - the test passed on a row listed as a known issue in the table
     - no
   * - SURVIVED
     - the test passed on any other row, or the proof of the row failed
     - yes
   * - LISTED-BUT-CAUGHT
     - a waived or listed row was caught, so its entry is out of date
     - yes
   * - NOT RUN
     - a build error, a wall-clock time-out, a missing status, a line that
       is gone, or a proof that is undecided or hit its 300 s limit
     - yes

A build error or a wall-clock time-out is never a catch. A row leaves the
table only if its line no longer exists or it does not build, and later
draws only add rows. ``python3 scripts/mutants.py draw --add`` refills the
table to 30 rows from the same seeded shuffle, keeping half of them in
control logic. Row M03 left the table when the trigger decoder of
``qps_contain`` was removed, and M31 was drawn in its place. ``dv/mutants_enabled.txt`` lists the units whose rows
run. The run ends with ``mutants: N passed, M failed``, where caught, proved
and waived rows pass.

A row whose fault no test can observe is settled by a proof instead of a
test. Its test column names a SymbiYosys task as ``formal/<file>.sby:<task>``,
and ``make mutants`` runs that task in the copy with the fault planted. Such a
row counts as proved equivalent, not as a survivor or a waiver. Two rows are
settled this way, and one row is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Settled by
   * - M07
     - ``store_ready`` of ``qps_ingress`` resets to 1 instead of 0
     - ``formal/ingress_start.sby``, task ``start_prove``
   * - M25
     - the default of ``read_store_gnt`` in ``qps_tlp_gen`` is 1 instead of 0
     - ``formal/tlp_gen_read.sby``, task ``small_prove``
   * - M19
     - ``tx_nullify`` of ``qps_egress_beat`` resets to 1
     - waived, because tx_nullify is meaningful only with a valid eop beat and
       its reset value is replaced at the first loaded beat

``store_ready`` differs between the copy and the product only while rst_n is
low and in the first cycle after it rises. It is read only by the next values
of fc_valid and of ``quiescent`` (read in ``qps_ingress.sv``), which are held
in reset while rst_n is low. The checker ``dv/sva/qps_reset_start_props.sv``,
bound into ``qps_contain_port`` and ``qps_config``, states that fc_enable is
low in the first cycle after reset, so fc_valid stays low in both, and that
in the second cycle the settle count has not reached its end, so the hold
ignores ``ingress_quiescent``, and no register read is presented, so the
status bit that shows ``quiescent`` is not sampled. From the third cycle on,
the copy and the product hold the same values. The harness
``formal/qps_fv_ingress_start.sv`` instantiates the containment state of the
upstream port and of a downstream port and the configuration unit of the
storage build with free inputs, and the task proves the checker by
k-induction of depth 3 with ``smtbmc yices``. Checked in the fourth cycle
instead, ``no_early_read`` fails at step 5, so the properties are not empty.

``read_store_gnt`` takes its default only when no source index matches the
read head, and it is read only by ``read_granted``, which also needs
``read_present``. The checker ``dv/sva/qps_tlp_gen_read_props.sv`` states
that ``read_present`` is high only while the read head names a source below
NSRC. The harness ``formal/qps_fv_tlp_gen_read.sv`` instantiates
``qps_tlp_gen`` with one downstream port and one non-posted header credit per
port, assumes that every completion request names a source below NSRC, as
every requester does, and proves the checker with ``abc pdr``. Without the
assumption on the configuration requests the property fails at step 3. The
same task on the storage build's configuration had not finished after 600
seconds.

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
   * - Ingress credit manager, narrow counters
     - 3-bit header and 5-bit data counters, 2 header and 4 to 8 data
       credits per class
     - ``smtbmc yices``, k-induction of depth 4
     - proved
   * - Ingress credit manager, narrow counters, covers (not run by
       ``make formal``)
     - as above
     - ``smtbmc bitwuzla``
     - reached within depth 12
   * - Egress scheduler, upstream egress
     - one downstream port and the generator
     - ``smtbmc bitwuzla``
     - bounded, depth 8
   * - Egress scheduler, round robin
     - two downstream ports and the generator
     - ``smtbmc yices``, k-induction of depth 16
     - proved

A bounded proof finds no failure within that many cycles from reset and says
nothing beyond them. The depths are set by the time limit.

The last run of ``make formal`` (commit c59cfc8, clean clone, no other build
on the machine) passed in 48 s of wall time and 96 s of CPU time. It proved
138 properties and bounded 45. The proofs took these times, in seconds of
wall and CPU time as SymbiYosys reports them (0 means under one second):

.. list-table::
   :header-rows: 1

   * - Task
     - Wall
     - CPU
   * - ``order_queue`` ``port_posted_request``
     - 15
     - 15
   * - ``order_queue`` ``port_posted_completion``
     - 16
     - 17
   * - ``order_queue`` ``generator_path``
     - 4
     - 4
   * - ``order_queue`` ``port_path_bmc``
     - 16
     - 16
   * - ``buffer_bank`` ``rows8``
     - 0
     - 0
   * - ``ingress_credit`` ``narrow_prove``
     - 2
     - 2
   * - ``egress_sched`` ``upstream_bmc``
     - 11
     - 12
   * - ``egress_sched_rr`` ``bound_prove``
     - 12
     - 22

Two proofs run at a time.

Order queue
~~~~~~~~~~~

The harness ``formal/qps_fv_order_queue.sv`` uses a configuration of its own
with one downstream port, egress port 1, and no header credits on port 0 and
on the non-posted class of port 1. It sets the ``DEPTH_LIMIT`` parameter of
``qps_order_queue`` to 2, which caps every FIFO at 2 entries (the three spare
entries of each class would give 3). The default of 0 leaves the depths that
``qps_path_depth`` gives, so the RTL is unchanged in both builds. With FIFOs
of 3 the two unbounded proofs of the port 0 path took 92 and 108 s of CPU time
each and did not finish within the 120 s limit on a loaded machine. Token
fields that the queue only carries (data credits, line count, shared, INTx
and ``stale_ca``) are held at zero, the entry is limited to 2 bits and the ID
hash to 1 bit. The queue treats every value of these fields alike.

The stale stamp is free. The harness drives a ``port_open`` input, stamps
every enqueued token stale exactly while it is low, and lets the port open
again only while ``fresh`` is low, as the egress does. The reference counts
the fresh tokens it holds, and ``fresh_matches`` checks the ``fresh`` output
against it, so the fresh count of every FIFO is proved with stale and fresh
tokens mixed, popped and taken back. Stale and fresh tokens alike must pass
``*_head_in_order``, so a stale token is drained in enqueue order. That a
stale pick consumes no partner credits is a rule of the scheduler, not of the
queue, and is checked by the stale-token checker in the egress unit
testbench. A deliberate test bug on a copy of the RTL, in which the fresh
count ignores take-backs, fails ``fresh_matches`` at step 4 of the bounded
task.

The proof of the port 0 path with all three classes at once did not finish
within the limit with ``abc pdr``, so the unbounded proofs take the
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
   * - ``fresh_matches``
     - ``fresh`` is high exactly while the queue holds a token enqueued while
       the port was open.
   * - ``stale_first`` (harness)
     - While the port is open, a fresh head is popped only when no stale
       token is left in its FIFO.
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
``qps_ingress_credit``, and ``dv/sva/qps_ingress_credit_bind.sv`` binds the
checker into it. The checker keeps the partner's received counters,
restarted at every FC initialization, the credits counted and not yet
returned, the returns on their way to ``fc_adv``, and the allowance agreed
with the shared pool. The partner keeps within the advertisement (formal
only), a TLP counts at most the 256 data credits of a 1,024-dword Length
field (a malformed TLP is counted as sent), returns name only held credits,
and the port enables FC initialization only when nothing of the last link is
held.

The proof runs on narrow counters, so that it reaches a wrap. The parameters
``HDR_W`` and ``DATA_W`` of ``qps_ingress_credit`` set the widths of the
header and data counters. They are 8 and 12 in both builds, and the harness
sets them to 3 and 5. Every class then has 2 header credits,
a minimum of 4 data credits and a maximum of 8 (a growth factor of 4), so one
grow and one shrink step are possible and every window stays within half the
counter range, as the credit formula needs. ``fc_adv`` wraps after 6 returned
header credits or 28 returned data credits.

.. list-table::
   :header-rows: 1

   * - Task
     - Counters and credits
     - Engine
     - Result
   * - ``narrow_prove``
     - 3-bit header and 5-bit data counters, credits above
     - ``smtbmc yices``, k-induction of depth 4
     - every property proved
   * - ``narrow_cover``
     - as above
     - ``smtbmc bitwuzla``, depth 12
     - every cover reached, not run by ``make formal``

The covers (formal only) show that the proof is not empty. For every class
the checker's environment reaches a wrap of the header and of the data
counter of ``fc_adv`` while fc_valid stays high, and a shrink while fc_valid
is high after a grow of the same class. They are reached at steps 8 to 11
from reset. ``make formal`` does not run ``narrow_cover``, because it needs
about 30 seconds on an idle machine and over 120 on a loaded one, which would
put the target past its time. You run it with
``sby -f formal/ingress_credit.sby narrow_cover``, and you must run it again
after any change to the harness or to the checker's assumptions.
The induction covers every reachable state, so the properties hold past any
number of wraps, grows and shrinks. No formal task uses the counter widths or
the credits of the builds. These are checked only in simulation, where the
checker is bound into every ingress of the ingress unit testbench.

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
     - The data allowance stays between its minimum and the growth factor
       times the header credits, in steps of 4.
   * - ``init_credits``
     - FC initialization starts from the initial credits with nothing held.
   * - ``hdr_adv_forward``, ``data_adv_forward``
     - fc_adv never moves backward by the credit formula.
   * - ``hdr_in_use_matches``, ``size_matches``, ``in_use_matches``,
       ``returns_match``, ``answer_matches``, ``grow_cls_matches``,
       ``held_within_*``, ``closed_*_window``
     - The internal counters follow the reference. These hold the
       induction together.

A deliberate test bug on a copy of the RTL, never in the product, leaves the
withheld shrink step in ``fc_adv`` (the term ``- (withhold[c] ? STEP : 0)``
of the ``data_alloc`` update is removed). It passed the earlier bounded check
of depth 6, because a grow followed by a shrink needs about 9 cycles from
reset. On the copy, ``narrow_prove`` is undecided, because its induction step
fails, so ``make formal`` fails. A bounded run of the narrow harness on the
copy fails ``data_conserved`` of the completion class at step 8, after a grow
and a shrink, in 41 seconds. In simulation the window limits are checked only
while no overrun by the partner is outstanding, because the ingress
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

``pick_bound`` holds a port to 3 cycles only while it is the only port with a
queued head. The harness has port 1 as its only port source, where this
condition always holds. With a bound of 1 the check fails at step 5,
and a deliberate test bug on a copy of the RTL that drops the credit check
from the eligibility fails ``pick_data_fits`` at step 4. Heads of a TLP whose tail is still open,
which wait for their lines, are outside ``pick_bound``.

Round robin between ports
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``formal/qps_fv_egress_sched_rr.sv`` instantiates
``qps_egress_sched`` for the upstream egress of a configuration with two
downstream ports, so ports 1 and 2 and the generator are its sources, and
the checker ``dv/sva/qps_egress_sched_rr_props.sv`` bounds the wait of a
port head. A decision is a pick of a port source by the open scheduler.
``decision_bound`` counts the decisions that pass over a head while it stays
eligible (open, room, a steady partner limit that covers two maximum TLPs,
order check passed, data ready, no restore, steady weights) and the generator
has nothing queued, and it fails when the count exceeds the bound. The
generator is served first, so its picks are not decisions, and a bound holds
only while it is idle. ``generator_not_decision`` checks that every open pick
that is not a decision comes from the generator.

The proof ``bound_prove`` is a k-induction of depth 16 with
``smtbmc yices``. The heads may be stale, and the alternation of stale and
fresh picks of an open port adds state that an induction of depth 12 or 14
does not close, although the base case holds to that depth. Depth 16 proves
it. It restricts the surroundings in these ways:

* the partner advertises infinite credits, so eligibility rests on the heads,
  and the credit checks stay with the one-port proof above,
* the lines of every head are in the store (``live_in`` inactive),
* the weights of ports 1 and 2 are 0 or 1, so the quantum is 32 data credits,
* every port TLP carries 31 or 32 data credits, so one TLP costs at least a
  quantum.

Under these limits at most 7 decisions pass over an eligible head. With a
bound of 6 a bounded run fails at step 14, and with a bound of 5 at step 12, so
7 is the exact bound. The helper ``deficit_ceiling`` (formal only) asserts
that no deficit exceeds one quantum, which holds the induction together.

With smaller TLPs a port can win up to a quantum's worth of decisions in a
row, so the bound grows with the weights and has no proof. Without the
``DECISIONS`` parameter the checker takes its bound from the weights, as the
following reasoning gives it. Let Q be 32 times the weight of a port (a
weight of 0 counts as 1). Between two grants of a waiting port, another port
is granted at most Q + 2 times per refill, because each grant charges at
least one credit a cycle late. With one other port, a decision with no
positive deficit goes to the waiting port, because the other port was granted
last. With two or more other ports, the refill decision can go to another
port each time, and a port whose deficit fell to the floor of -16,384 waits
until refills of Q a round bring it above zero. The checker's bound is four
times the decisions between two grants plus one, because the head needs at
most three grants of its port to be reached by the class round robin, plus
one cycle before it is seen. A deficit can fall far below zero only when a
TLP costs more than the quantum, which takes a weight of 1 (or 0) and TLPs
over 496 bytes. With the reset weight of 8 it cannot happen.

Stale tokens
~~~~~~~~~~~~

The checker ``dv/sva/qps_egress_stale_props.sv`` states the rules of stale
TLPs (Interface specification, Stale TLPs) at one egress, and
``dv/sva/qps_egress_stale_bind.sv`` binds it into every ``qps_egress`` of the
egress unit testbench. The bind reads internal signals, so the egress has no
port for them: the stamped tokens (``enq_stamped``), the take-backs granted by
the queue (``u_queue.taken``), the heads offered to the scheduler
(``sched_valid``), the credits consumed by a pick (``u_sched.pick_of_cls``),
the context of an accepted beat (``u_fetch.ctx``) and the stall timer
qualifier (``queue_fresh``). The checker keeps, per FIFO, its stale and fresh
tokens and the stale tokens queued behind the fresh group, and it runs in
simulation only. A deliberate test bug on a copy of the RTL, in which an open
port no longer drains stale heads, fails ``stale_drains`` on seed 1 of the
egress unit testbench.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``stale_stamp``
     - A token is stamped stale exactly when ``port_open`` is low at its
       enqueue.
   * - ``fresh_one_group``
     - A fresh token is never queued behind a stale token that follows a
       fresh one, so a FIFO holds at most one group of fresh tokens.
   * - ``stale_pop_order``
     - A popped head is stale exactly when stale tokens wait ahead of the
       fresh group of its FIFO, so stale tokens leave ahead of fresh ones.
   * - ``stale_first``
     - A token goes to the link only when no stale token of its FIFO is
       queued.
   * - ``stale_not_charged``, ``stale_not_sent``, ``stale_not_transmitted``
     - A stale token never consumes partner credits, is never picked for the
       link and never appears on an accepted transmit beat.
   * - ``stale_drains``
     - While any head is stale and the egress has room, a token is picked in
       every cycle.
   * - ``stall_fresh_only``
     - The stall timer qualifier is high exactly while a fresh token is
       queued.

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
   * - ``qps_egress_sched_rr_props``, ``qps_egress_stale_props``
     - egress unit testbench (``dv/unit/egress/files.f``), all four egress
       instances
     - runs in ``make test``
   * - ``qps_tlp_gen_read_props``
     - generator unit testbench (``dv/unit/tlp_gen/files.f``)
     - runs in ``make test``
   * - ``qps_reset_start_props``
     - containment unit testbench (``dv/unit/contain/files.f``, every
       ``qps_contain_port``) and configuration unit testbench
       (``dv/unit/config/files.f``)
     - runs in ``make test``

With every checker above bound, the unit testbenches passed these runs. Each
was built with ``scripts/verilate.sh`` and run on its own, not through
``make test``.

.. list-table::
   :header-rows: 1

   * - Unit testbench
     - Seeds
     - Checks passed
     - Failed
   * - egress
     - 1, 2, 3
     - 2,114,583, 2,163,115 and 2,138,901
     - 0
   * - order queue
     - 1
     - 3,337,982
     - 0
   * - generator
     - 1
     - 1,190,070
     - 0
   * - containment
     - 1, 2, 3
     - 6,720,793, 6,720,012 and 6,721,249
     - 0
   * - configuration
     - 1
     - 765,349
     - 0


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
point in total and per build. Unhit line ranges are written to
``build/coverage/uncovered.txt``, and the runs that hit each cover point to
``build/coverage/cover_points.txt``.

Lines and branches are the points on Verilator's line and branch pages. A
line counts as hit when any instance of its module hit it. A branch point
counts once for each parameter set of its module, so an arm must be taken in
every instance that has its own parameters (every port of ``qps_route``,
every bridge of ``qps_config_bridge``). The merged file joins the points of
the two builds where their module and parameters agree. A unit is the group
of files whose names start with its name (``qps_route``, ``qps_config`` and
so on). ``qps_switch*`` form the unit ``switch``, and the wrappers, FIFO,
arbiter and package form ``common``.

The target fails in any of these cases:

* lines or branches are below 90% in total or in any unit,
* a cover point named in the table below is missing from the testbench or was
  never hit, or no cover point exists,
* a run of the test list has no coverage file,
* an exclusion cannot be parsed, gives no reason, names a missing file or
  matches no point,
* an excluded point, or a line that an exclusion removes, was hit.

When you already have one coverage file per run, for example from a test run
with coverage builds, you can report from them without building anything.
Set ``COVERAGE_DAT`` to their folder. Each file must be named after its run
as ``<build>_<test>_<seed>.dat``, and the builds must use
``scripts/coverage_main.cpp`` as their main so that a run that fails a check
still writes its file.

Exclusions
~~~~~~~~~~

Each line of ``dv/coverage_exclusions.txt`` gives a file and a line range,
optionally ``arm=`` with the point kind (``if``, ``else``, ``elsif``,
``case``, ``block``, ``cond_then`` or ``cond_else``) and ``instance=`` with a
regular expression of the instance path, and then the reason. An excluded
point leaves both the line and the branch figures.

Only points that cannot be hit are excluded. They were found by listing, in
the C++ that Verilator 5.052 generates for both builds, the coverage points
that no statement increments, and each was then read in the RTL. They fall
into three groups:

* functions that only set localparams, which run during elaboration,
* case items and returning arms of functions that Verilator folds or compiles
  without their counters (the register tables of a bridge, the byte-enable
  decoders of the generator, the type check of the ingress),
* arms that a parameter makes constant in some instances: ``FROM_UP`` in
  ``qps_route``, ``DOWN`` in ``qps_config_bridge`` and ``qps_contain_port``,
  the port number in ``qps_ingress``, and the peer-to-peer setting of the
  storage build for ports 3 and 4.

One more point cannot be taken for a functional reason: QPS_STALL_TIMEOUT is
RO 0 in the upstream bridge, so its saturation arm is excluded there. Points
that never count but share their module and parameters with a point of the
other build are not excluded, because the merged point cannot be told apart
by instance. These are the width select of ``qps_egress_fetch`` and the
take-back arms of the generator path in ``qps_egress_path_queue``, and they
stay in the figures as unhit branches.

Closing tests
~~~~~~~~~~~~~

The following tests were written for the points that the other tests left
unhit. The routing tests compare every TLP they send with their own
expectation from the interface specification (the port it leaves on, or the
status of the answer and the port it returns to), and ``regs_byte_enables``
compares register reads with the register tables of the specification. The
reference model checks every TLP, record and register read as in every other
test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``route_windows``
     - Memory and prefetchable windows of every downstream bridge at base and
       limit and one dword outside, from port 0 and from every drive, a
       prefetchable window over three 4 GB regions and one below 4 GB, and
       Memory Space and Bus Master Enable cleared in each bridge.
   * - ``route_ids``
     - Completions and ID-routed messages at the secondary and subordinate
       bus of every port and just outside the ranges, every implicit message
       routing code from every port, error messages with SERR# Enable clear
       and set, a broadcast while Link Disable holds every downstream link
       down, Type 0 and Type 1 requests of every kind (device 0, other
       devices with and without ARI Forwarding Enable, functions, poisoned
       writes, requests from drives), I/O, locked and AtomicOp requests, UR
       answers for every First DW BE and Last DW BE shape, and reserved Fmt
       and Type pairs.
   * - ``route_access``
     - Source validation of requests, messages and completions at both ends
       of the bus range, peer-to-peer redirect with Bus Master Enable of the
       upstream bridge set and clear, egress control, and peer completions,
       from every drive.
   * - ``route_bridge_id``
     - ID-routed messages to the upstream bridge after its Primary Bus
       Number was moved away from the bus number it captured, and a poisoned
       Type 1 write to bridge 1.
   * - ``regs_byte_enables``
     - In every bridge, a pattern, its complement through a partial set of
       byte lanes (the 14 partial sets in turn), the pattern through the other
       lanes and the reset value in every writable dword, ones written to
       every fourth read-only dword, and the write-1-to-clear bits raised by
       UR, CA (with the requester on either side), poisoned and error events
       and then written through the other lanes, as zeros and as ones.
       Arbitration weights of 0, Max_Payload_Size codes above 512 bytes, a
       stall timeout above 24 bits, and an upstream link-down with six
       configuration reads queued behind a stalled upstream transmit.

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

The first column of the table below is the test plan that ``make coverage``
checks, with ``<class>`` standing for ``posted``, ``np`` and ``cpl``. A
point of the testbench that is not in the table is reported but does not
fail the target.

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
   * - ``stale_answer_ur``, ``stale_answer_ca``
     - The model predicts the UR or the CA answer of a stale request.
   * - ``queue_window_either``
     - A port opens or closes inside the queue window of a TLP toward it, so
       the model accepts either outcome.
   * - ``reopen_bound_checked``
     - The model judges a reopen against the reopen bound.
   * - ``intx_of_lost_link``
     - The model forgets an INTx message received before the link-down or
       containment that cleared its port's wires.
   * - ``tx_nullified_upstream``, ``tx_nullified_downstream``
     - Port signals: a nullified eop beat is accepted on port 0, or on a
       downstream port.
   * - ``hot_reset_asserted``, ``link_disable_asserted``
     - Port signals: dn_hot_reset or dn_link_disable rises on a downstream
       port after the upstream link has been up since rst_n.

Results
~~~~~~~

The table compares two reports of ``make coverage`` on the same RTL. Before
is the target as it was on commit b70ca64, with no exclusions and the 120
runs of the previous test list. After adds the exclusions and nine runs of the
closing tests on seed 1: the four routing tests in both builds and
``regs_byte_enables`` in the accelerator build. The runs of the previous tests
were not repeated for it: their coverage files were reused with
``COVERAGE_DAT``, and the closing tests were run on builds of this tree with
the same coverage flags, compiled with ``-O0`` to save compile time, on a
machine with a load average near 30. The storage run of ``regs_byte_enables``
is not in the figures, because the 900 s wall-clock limit of the runner ended
it before it wrote its coverage file. The After report was made from a copy
of the test list without that row, and with the row ``make coverage`` fails
for the missing file.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines before
     - Lines after
     - Branches before
     - Branches after
   * - buffer
     - 98.5% (262 of 266)
     - 100.0% (262 of 262)
     - 100.0% (82 of 82)
     - 100.0% (82 of 82)
   * - common
     - 100.0% (27 of 27)
     - 100.0% (27 of 27)
     - 100.0% (236 of 236)
     - 100.0% (236 of 236)
   * - config
     - 79.8% (260 of 326)
     - 100.0% (260 of 260)
     - 72.5% (229 of 316)
     - 99.6% (229 of 230)
   * - contain
     - 99.0% (297 of 300)
     - 99.0% (297 of 300)
     - 91.7% (488 of 532)
     - 93.9% (490 of 522)
   * - egress
     - 98.3% (621 of 632)
     - 99.7% (621 of 623)
     - 95.4% (1,069 of 1,120)
     - 96.3% (1,069 of 1,110)
   * - ingress
     - 99.3% (911 of 917)
     - 99.9% (911 of 912)
     - 96.6% (1,530 of 1,584)
     - 98.0% (1,531 of 1,563)
   * - order_queue
     - 100.0% (8 of 8)
     - 100.0% (8 of 8)
     - 100.0% (10 of 10)
     - 100.0% (10 of 10)
   * - route
     - 98.8% (244 of 247)
     - 100.0% (247 of 247)
     - 62.5% (150 of 240)
     - 100.0% (160 of 160)
   * - switch
     - 100.0% (7 of 7)
     - 100.0% (7 of 7)
     - no branch points
     - no branch points
   * - tlp_gen
     - 87.8% (303 of 345)
     - 100.0% (303 of 303)
     - 98.5% (67 of 68)
     - 100.0% (67 of 67)
   * - total
     - 95.6% (2,940 of 3,075)
     - 99.8% (2,943 of 2,949)
     - 92.2% (3,861 of 4,188)
     - 97.3% (3,874 of 3,980)

Both reports hit 60 of 60 cover points. The exclusions alone, over the 120
previous runs, already lift every unit above 90% (routing 93.8% of branches,
configuration 99.6%), and the routing tests then reach every remaining
routing point. The one unhit configuration branch is the discard of
configuration requests queued at a hot reset. In the runs of these figures,
``regs_byte_enables`` took the upstream link down 12 cycles after it handed
six configuration reads to the port model, which was too early for any of
them to be queued. The test now stalls the upstream transmit, waits until the
switch has taken all six reads and then takes the link down, and it fails if
any of them is answered. ``make coverage`` has not been run again since that
change, so the figures above do not include it. The other unhit points are in
the containment, egress and ingress units and were not gone through, apart
from the Signaled Target Abort arm of the containment unit described below.

The error signalling points (``message_err_cor``, ``message_err_fatal`` and
``error_message_forwarded``) are hit by ``error_messages`` alone, and
``link_down_write_from_drive`` by ``link_down_cut_through`` and
``truncated_tlp``.

The closing tests found three faults of the switch and one gap of the
specification, all fixed since:

* ``route_ids``: a Msg or MsgD with routing 110 or 111 was dropped as
  UNSUPPORTED, where the receive checks make it MALFORMED, because the type
  check of the ingress tested only Fmt bit 0 for a Type of 10rrr.
* ``route_bridge_id``: routing took an ID-routed message as local by the
  Primary Bus Number of the upstream bridge instead of the bus number it
  captured. The UR for a poisoned configuration write to a downstream bridge
  carried the ID of the upstream bridge. The specification (Configuration
  accesses) now gives the ID of the bridge the write addresses.
* ``regs_byte_enables``: a CA answer of downstream bridge k to a read from
  port 0 toward its contained port left Signaled Target Abort in the Status
  register of bridge k clear. The containment unit now sees the answers of
  every egress and sets the bit. The test stops at the next step after the
  first failure and cuts its settles to 2,000 cycles once a check has
  failed, because the model keeps waiting for the register reads it
  predicted.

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

Slack is in ps, area in um2. Both units were laid out by ``make pnr`` on
commit c59cfc8, whose ``rtl/qps_route.sv`` and ``rtl/qps_pkg.sv`` are those
of this tree, so the layouts stand for the routing units of this tree.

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
   * - ``storage:qps_route:0``
     - 3,232
     - 369.7
     - 19.2%
     - 0
     - 473.1, 0
     - 22.8, 0
     - 867.2, 0
     - 27.4, 0
     - 0
     - 0
   * - ``storage:qps_route:1``
     - 3,071
     - 342.9
     - 17.9%
     - 0
     - 501.7, 0
     - 23.2, 0
     - 862.1, 0
     - 30.0, 0
     - 0
     - 0

Both routing units meet every sign-off figure. The die of a routing unit
(46.0 um square) is set by its 1,289 port bits, of which the configuration
snapshot takes 1,125. Each unit took 955 s from synthesis to the final step
on two cores, with the other unit and several testbench builds sharing the
machine. The hold repair aims at 20 ps above zero (``HOLD_SLACK_MARGIN`` in
``syn/pnr.mk``), because its estimate before detailed routing can come out
short of the routed result.

Every other unit configuration has not been laid out. The table gives the
cells of those that were synthesized with ``syn/pnr.mk`` (the flow's
``synth`` step, as ``make pnr`` runs it). The buffer, the ingress units and
the containment unit were synthesized on the RTL of this tree (commit
7189878), the other units on earlier RTL. They are six to a hundred times
the size of a routing unit, whose layout took 16 minutes. The buffer
floorplan was run with the flow's ``floorplan`` step and the same
configuration.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Port bits
     - State
   * - ``storage:qps_buffer``
     - 295,646 (32 macros fakeram7_64x256)
     - 5,394
     - Floorplan done (460.3 um square, 40% utilization); macro placement
       stopped after 19 minutes without a result
   * - ``storage:qps_egress:0``
     - 90,762
     - 5,009
     - Not laid out
   * - ``storage:qps_contain``
     - 70,948
     - 2,263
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
     - 67,502 (5 macros fakeregfile_128x64)
     - 3,273
     - Not laid out
   * - ``storage:qps_ingress:1``
     - 50,153 (5 macros fakeregfile_64x64)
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
