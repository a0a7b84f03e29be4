Microarchitecture
=================

This document describes how the units of Qinling-PSW connect inside
``qps_switch``. What is seen at the ports and registers is specified in the
interface specification, and this document never overrides it. The types
named here are defined in ``qps_pkg``, and every module takes them as type
parameters.

Units and instances
-------------------

Port 0 is the upstream port and ports 1 to N are downstream ports. A TLP
source is a port (0 to N) or the generator, whose source number is N+1.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Job
   * - ``qps_ingress``
     - one per port
     - Receive, decode, checks, credits, header store, live context, line writes
   * - ``qps_route``
     - one per port
     - Routing decision from the header and the register snapshot
   * - ``qps_buffer``
     - one
     - 1,024 lines in 16 banks, allocator, free bitmaps, shared pool
   * - ``qps_egress``
     - one per port
     - Order queue (``qps_order_queue``), scheduler, header and line fetch, beat assembly
   * - ``qps_tlp_gen``
     - one
     - Completions and messages that the switch originates, with its own header store
   * - ``qps_config``
     - one
     - Virtual bridge registers, snapshot, INTx and MSI
   * - ``qps_contain``
     - one
     - Port state, containment, error status, log records and counters

Primitives are ``qps_ram_1p``, ``qps_ram_1r1w``, ``qps_reset_sync``,
``qps_fifo`` and ``qps_rr_arb``.

Interface contracts
-------------------

Every interface below is synchronous to ``clk``. A struct with a ``valid``
field carries one transfer in each cycle where ``valid`` is high unless a
grant or ready signal is named.

Routing
~~~~~~~

``route_req`` carries the received header for one cycle. ``route_rsp`` is
valid exactly ``QPS_ROUTE_LAT`` cycles later, in request order, one per
cycle. The route unit samples the snapshot in the request cycle.

Enqueue
~~~~~~~

``enq`` pushes one token into the FIFO of (source, class) at every egress
whose bit is set in ``mask``. The header RAM write of the entry happens in
the same cycle or earlier, so a header read granted in the next cycle sees
it. FIFOs are sized by ``qps_path_depth`` and never refuse a token. A token
with more than one egress has ``shared`` set, and its readers free no lines.

Sources leave ``stale`` and ``stale_ca`` at 0, and each egress stamps the
tokens it takes. A token enqueued in a cycle in which ``port_open`` of the
egress is low gets ``stale`` set. It also gets ``stale_ca`` set when
``port_contained`` and CPL_CA of the port were high in that cycle.

Take-back
~~~~~~~~~

``takeback_req`` names the newest token of (source, class) for every egress
in ``mask``. Each of these egresses answers in the next cycle on
``takeback_rsp[source]`` with ``taken`` high if the token was still queued
and not picked, and removes it. A token not taken has a reader, which will
release it. The ingress enqueues no token of the same class before every
answer is in, and it frees nothing of the entry until then.

Live context
~~~~~~~~~~~~

``live`` shows the entry being received from the cycle its token is
enqueued until at least one cycle after ``state`` leaves ``QPS_TAIL_OPEN``.
``lines[i]`` is valid for ``i < count``, and a line is listed only after its
``line_wr_done``, so a read requested in the next cycle returns its data.
``count`` never decreases while the same entry is shown. The line RAM entry
is written, and the entry's final flag set, in the cycle ``state`` becomes
final.

Header store reads
~~~~~~~~~~~~~~~~~~

A reader holds ``hdr_rd_req`` (store, entry) until the store grants it.
The store answers exactly ``QPS_HDR_RD_LAT`` cycles after the grant on
``hdr_rd_rsp`` with ``reader`` set. ``final_valid`` is high when the tail
had been recorded at the grant, and then ``lines`` is valid. Otherwise the
reader uses the live context, which it must have watched since the grant
cycle. Readers are the egresses (numbered by port) and the generator
(number N+1). Each store has one read port, shared by a round-robin arbiter.
The store's own disposal read takes the port ahead of every reader in the
cycle it asks, which it does in at most one cycle of four.
The store keeps nothing of an ungranted request, so a reader can replace it
with another before the grant (the upstream egress does so for INTx
consumption).

Release
~~~~~~~

A reader that ends with an entry sends ``release_out`` once, naming the
store, the entry, ``freed`` (the lines it freed, always the first
``freed`` lines in order) and ``abandoned`` (it ended before it saw a final
state). The store counts releases against the readers of the entry. When the
last reader has released and the tail is final, the store frees the entry at
once if no lines remain and no PORT_CLOSED record is due. Otherwise it reads
the entry, frees it, and then frees the remaining lines at one per cycle and
writes the record. The lines of a nullified TLP take the free port ahead of
those of a counted one (see Ingress). The credits of a counted TLP are
returned after its lines. A store can take a release from every reader in one
cycle.

A request answered by the switch has the generator as its only reader. The
generator releases the request entry when the egress has released the
generator's completion, so the request keeps its NP credit until then.

INTx consumption
~~~~~~~~~~~~~~~~

Routing sets ``intx`` in the token of an Assert_INTx or Deassert_INTx
message from a downstream port, which is queued on the posted path toward
port 0. The upstream egress hides such a head from its scheduler, so the
message never takes a context, a credit or a transmit beat. One message at a
time is taken from the posted heads of the downstream paths, by round robin.
It is popped like a picked token, which refuses a take-back in the same
cycle, and it can only reach the head after every posted TLP ahead of it on
its path has been picked. The egress waits until the source's live context no
longer shows the entry open, reads the header on its own header read port
when the fetch stage is not using it, and reads again if the tail was not yet
final. A good tail gives one ``intx_evt`` pulse (``port`` the source,
``intx`` the message code bits 1:0, ``level`` high for Assert_INTx). A bad
tail gives none. Either way the egress releases the entry with no freed
lines and ``abandoned`` clear, in the first cycle in which the fetch stage
does not drive ``release_out``, so the ingress returns its credits as for a
delivered TLP and writes no record of its own.

A message consumed in this way can take effect before the posted TLPs ahead of
it have left the switch, but never ahead of them upstream. Those TLPs are
already in the fetch ring, the ring transmits in order, and the Assert_INTx
or Deassert_INTx that the configuration unit builds from the event enters
the ring only later, through the generator path. Header reads of the fetch
stage have priority, so under a pick in every cycle the consumption waits.

A message that port k received before the link-down or containment that
cleared its wires is ignored when it is consumed, also after the port has
opened again, and no state beyond ``port_open`` is needed for that. The
message holds its entry in the header store of port k from its sop until the
upstream egress releases it, and the egress releases it in the cycle of its
``intx_evt`` pulse or later, never earlier. The egress must keep that order.
Port k reopens only after a cycle in which its ingress is quiescent, so
``fc_enable`` rises at least two cycles after the pulse, and ``port_open``
rises only after that, with link-up. The pulse therefore finds ``port_open``
of port k low, and the configuration unit ignores it. The reopen does not
wait for an egress with nothing queued, and the guarantee does not need it,
because it rests on the ingress alone. The containment unit testbench holds the
ingress of a port busy across a surprise link-down and the release, and checks
that the port stays closed until the ingress is quiescent and opens in the
cycle after link-up even while stale tokens are queued toward it.

Line store
~~~~~~~~~~

``line_wr`` offers one 64-byte line. ``line_wr_done`` returns the line used
for each offered line, in order, after a variable delay bounded by the skid
depth. ``line_rd_req`` is held until ``line_rd_gnt``, and ``line_rd_rsp``
carries the data ``QPS_BUF_RD_LAT`` (3) cycles after the grant, in grant
order. A request must come from a register, because the grant is decided in
the cycle it is first presented.
Frees arrive on any number of ports in one cycle. ``pool_req.grow`` asks for
one line for the class and ``pool_gnt`` answers in the next cycle.
``pool_req.shrink`` gives one line back and is never refused. ``pool_low``
counts the shrinks on the requests of the current cycle as lines already back.

Generator requests
~~~~~~~~~~~~~~~~~~

An ingress issues ``gen_req`` for a request the switch answers with UR, at
the tail, and only if the tail is good. The generator never refuses it.
The configuration unit and the egresses use ``gen_req`` with a ready.
``passes_posted`` marks the completion of a configuration or I/O write.
``bridge`` of an ingress request is the answering bridge that routing chose
when the request was received, and the generator builds the Completer ID
from it, so a Secondary Bus Number written in between cannot move the answer
to another bridge. An egress request is answered by the bridge of its own
port, and a local configuration access by the ID it was addressed to.

An egress hands a stale non-posted request to the generator with the status
that its token recorded at enqueue (UR, or CA while the port was contained
with CPL_CA set). That happens also after the port has opened again, and the
generator answers with ``status`` as given, because it has no input of port
state. An egress request waits in no queue. The round robin over the 2N+1
requesters takes it within one round while the two-entry read queue has room,
and the completion is enqueued four cycles after its header read is
granted. In the generator testbench, with every requester offering a request
in most cycles and one egress at a time offering one per cycle, the slowest
answer to a closed-port request was enqueued 44 cycles after it was offered
(storage build, ``make test``, run unit_tlp_gen on seeds 1 to 3). UR answers
from an ingress wait in a FIFO as deep as the port's NP entries, and under the
same saturated load the slowest was enqueued after 346 cycles. The
specification bounds only the answers owed by a closed port.

Log records
~~~~~~~~~~~

Every ingress and egress drives ``log_rec`` for one cycle per record, and
the containment unit takes a record from every producer in every cycle.
A record goes to the log of ``port``, except that a PORT_CLOSED record of an
egress goes to that egress's log, and a PORT_CLOSED record of an ingress goes
to the log of ``closed_port`` when ``closed_valid`` is set. An ingress sets
them when it writes the record of a TLP that a closing egress abandoned
before its tail.

Receive triggers and error kinds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ingress also drives ``rx_event`` (see Receive events under Ingress),
whose bits stand for every TLP of their kind that ends its receive checks in
the cycle, with or without a record. They come in the cycle in which the
TLP's record would arrive if no record were waiting.

The containment triggers of downstream port k are ``poison_drop``,
``overflow`` and ``malformed`` of ingress k, gated by the enables in
QPS_CTN_CTL of bridge k, and latch containment at the next clock edge. Two
triggers that end in one cycle therefore set their TRIGGER bits together,
also when the ingress holds one of their records for a cycle. The events of
every port, port 0 included, set the MALFORMED, OVERFLOW and POISONED error
kinds through ``error_set`` one cycle later, which is the cycle in which a
record would set them. Records set only UNSUPPORTED, UNEXPECTED_CPL and
ACCESS, and fill the log FIFO and the reason counters.

Status events
~~~~~~~~~~~~~

The containment unit drives ``status_event`` of every bridge, one pulse per
event, and the configuration unit sets the matching Status, Secondary Status
and Device Status bits. The unit derives the events from its own inputs:

* the error kinds of each port's log give Correctable, Non-Fatal, Fatal and
  Unsupported Request Detected in the same cycle as QPS_ERR_STS,
* an error message it hands to the generator gives Signaled System Error,
* ``answer_req`` (the ingresses' UR and CA answers) gives UNSUPPORTED or
  ACCESS in the bridge of the ingress that issued it, and Signaled Target
  Abort on the requester's side of the answering bridge named in ``bridge``,
* ``system_error`` of ``qps_route``, which is valid with ``route_rsp`` for an
  ERR_NONFATAL or ERR_FATAL from a downstream device, gives Received System
  Error,
* the ``poisoned`` event of an ingress gives Detected Parity Error in the
  bridge of that ingress.

The error kind of an answer follows the port that received the request, not
the completer. Routing names another bridge as completer for a poisoned
Type 1 write to the internal bus and for a Type 1 request that bridge k
answers because ARI Forwarding Enable is clear, and both errors still go to
the upstream bridge. An access-control CA is always answered by the bridge of
the receiving port.

POISONED and Detected Parity Error follow the ``poisoned`` event alone. A
poisoned TLP that access control or routing drops, and a poisoned message
that the switch consumes without a record, set them exactly once, as a
forwarded one does. Records of any reason, PORT_CLOSED included, never set
POISONED.

``bridge_reset`` holds the bridges in their reset state from the upstream
link-down until the upstream link is up again. The upstream link being down
after rst_n does not assert it.

Port state
~~~~~~~~~~

``port_open`` allows an egress to transmit and the routing of tokens toward
the port. ``contain_drop`` makes an ingress drop every TLP whose sop it
receives and catch the TLP it has open (see TLP open at a trigger).
``poison_drop``, ``overflow_close`` and ``malformed_close`` give an ingress
the trigger enables of its port (POISON_EN with POISON_ARM, OVERFLOW_EN and
MALFORMED_EN), so it can close itself before ``contain_drop`` arrives.
``fc_enable`` allows an ingress to raise ``fc_valid``. ``quiescent`` says an
ingress holds no entry or line. ``drained`` says a closed egress holds no
fresh token, no picked TLP, no beat in its transmit register, no generator
request of a fresh token and no INTx message being consumed. Stale tokens
(queued while the port was closed) never hold ``drained`` low. ``drained`` is
taken from the current state, not registered. A token enqueued in the cycle
in which ``port_open`` rises is fresh and is sent on the new link, and one
enqueued while ``port_open`` is low is stale (see Stale tokens).

After a close, ``fc_enable`` rises when all of these hold:

* the port is not contained,
* at least three cycles have passed since the last close or release event,
  so that ``drained`` already reflects the close,
* ``link_up`` and ``fc_limit_valid`` have both been seen low since the close,
* the ingress is quiescent and the egress is drained in the same cycle.

``fc_enable`` and the fall of ``link_disable`` follow one cycle after the
last of these, and at most five cycles after a release write. An assertion
in ``qps_contain_port`` checks that a port that is not contained, whose old
link has been seen down and that is quiescent and drained stays closed for at
most four cycles.
``port_open`` then rises in the cycle after ``link_up`` rises (the registered
``link_up``) and stays high while the link is up. It does not wait for the
egress to be drained again, because a token queued while the port was closed
is stale and is answered or dropped at the head even after the reopen.

The reopen bound of the specification (16 cycles) counts from the events
themselves. The rest of it is spent before these inputs change, in the
ingress (last release to ``quiescent``) and the egress (last answer to
``drained``), and after ``fc_enable``, in the credit manager that raises
``fc_valid``.

A link-down is a surprise when the port's controls were quiet in every cycle
in which the link was up, so a containment latched in the cycle the link
falls does not hide it. The egress sees ``link_up`` one cycle late through
``port_open``, so its stall timer can still count in the first cycle the link
is down. The containment unit ignores a stall whose last counted cycle had
``link_up`` low. The stall timer counts only while a fresh token is queued
toward the port, so a stale backlog drained after a reopen never raises
``stalled``, and the containment unit takes ``stalled`` as it comes.

Ingress
-------

Each ingress is a five-stage pipeline. ``qps_ingress_rx`` holds stages 0 to
4: stage 1 registers the receive beat, stage 2 decodes the header and issues
``route_req``, and stage 3 checks and counts credits. It hands the beat, the
decoded header and a flag for a nullified eop or failing sop already behind
the sop to stage 5 in ``qps_ingress``, which meets the routing answer ``QPS_ROUTE_LAT``
cycles after the request. A beat reaches stage 5 exactly five cycles after it
was on the receive port. In stage 5 the ingress takes a header store entry,
enqueues the token through ``qps_ingress_track``, and hands the payload to
``qps_ingress_pack``, which realigns it past the header and offers whole lines
to the buffer, at most one per cycle.

The token of a stored TLP is enqueued when the TLP is the oldest in the tail
queue of ``qps_ingress_track``, so it waits while an older TLP still has lines
in the buffer's skid. Without such a wait it is queued 6 cycles after its sop
was on the receive port. The ingress asserts the 32-cycle upper bound of the
specification (Stale TLPs) for every token, and it prints the largest delay
seen at the end of each run.

A TLP whose nullified eop, or a sop that fails it, is already in stages 1
to 5 when its sop reaches stage 5 takes no entry and no line, because it
would hold an entry beyond the credits until its disposal. A nullified TLP of up to five beats without
gaps is therefore never stored.

A longer nullified TLP holds its entry only until the store has read the
entry's line list. The slow disposal has a fetch stage and two drains. The
fetch stage picks a ready entry, reads it, frees the entry and captures the
line list. It takes an uncounted entry (one with a nullified tail) ahead of
the counted ones. Among uncounted entries the pick rotates past the last one
it took, and among counted entries it takes the lowest ready one. Its read
wins the
read port in the cycle it asks, so every fetch takes exactly four cycles:
the pick, the read and the two cycles of read latency, with the capture in
the last. The entry is freed at its pick. A new TLP can take it in the next
cycle at the earliest, which is the cycle of the read and of the copy of the
entry state, and its header RAM write comes a cycle later still.

A captured counted entry waits in a hold register for the counted drain,
which frees its remaining lines at one per cycle, writes its PORT_CLOSED
record and then returns its credits. A captured uncounted entry goes straight
to the nullified drain. The nullified drain has strict priority on the line
free port, and the counted drain gives way between two lines, so a closing
or stale drain that hands back hundreds of lines never delays a nullified
TLP. The fetch picks a counted entry only while the hold register is free or
about to be emptied, and an uncounted entry only while the second line list
of the nullified drain is empty (see Spare entries). The fetch therefore
never waits with an entry in hand.

Spare entries
~~~~~~~~~~~~~

Each class has ``QPS_SPARE_ENTRIES`` (3) entries beyond its header credits,
for nullified TLPs, which take no credit. A TLP within credits gets an entry at
its sop in stage 5 when no more than three uncounted entries are held, plus
one for each counted TLP in the disposal stages, because such a TLP has given
back its entry but not yet its credit.

The spare count follows from the free latency of a nullified entry, counted
from its eop in stage 5 to the pick that frees it. The worst case is an entry
that an egress has started before its tail.

.. list-table::
   :header-rows: 1
   :widths: 60 15

   * - Step
     - Cycles
   * - Tail final (last line reported after the eop)
     - 5
   * - Egress release after the final state, including a delivery in the same cycle
     - 6
   * - Release registered and reader count updated, entry ready
     - 2
   * - Fetch of a counted entry in progress
     - 3
   * - Fetch of an earlier nullified entry that became ready just before
     - 2
   * - Free latency bound
     - 18

The nullified TLPs of a run end at least six cycles apart, and the first
three steps vary by at most four cycles from one entry to the next, so an
entry becomes ready at least two cycles after the one before it. A fetch takes
four cycles, so an entry waits at most two cycles for the fetch of an earlier
nullified entry, and these waits do not add up along the run. A taken-back
entry is ready 3 cycles after its tail, well inside the bound. Drains
do not lengthen the bound, because neither the hold register nor the counted
drain can hold back an uncounted pick.

The nullified drain holds two line lists. A capture goes to the second list
while the first is still freeing, and moves up in the cycle in which the first
frees its last line, so the free port frees the lines of back-to-back nullified
TLPs without a gap. A nullified entry can be picked whenever the second list is
empty. A TLP of L lines takes at least L beats on an x8 port and 2L beats on an
x4 port, and the free port frees one line per cycle, so the drain keeps up with
any run and the wait for the second list does not grow along it.

Among several ready nullified entries, the pick rotates past the entry picked
last. A run that reuses entries in the order of the free map would otherwise
pass over its highest entry again and again.

With the bound of 18 cycles, the worst case is a partner that holds every
header credit of a class but one, sends nullified TLPs of six beats back to
back, and then a TLP on its last credit. At that sop in stage 5 the nullified
TLPs ended 1, 7, 13 and 19 cycles earlier. The first three can still hold
their entries, and the fourth was picked one cycle earlier at the latest, so
three spares suffice. A seven-beat run leaves at most three in the same way.
A longer free latency would need a fourth spare, and the token FIFOs and the
generator's request slots (``QPS_NP_SLOTS_MAX``) grow with the spares.

The bound is asserted for every nullified entry in every run: the ingress
fails if an entry is still held 19 cycles after its eop. The count leaves out
the cycles in which a line of the port waits in the buffer skid beyond its
two nominal cycles while the entry's tail is not yet final, because the tail
cannot become final before its last line is reported. The argument above
assumes an egress that reads the header right after its pick and releases a
bad tail at once. A skid wait lengthens the real free latency by its own
length, so in the storage build, where a line can wait several cycles (see
Skid bound), the three spares hold only while the nullified TLPs' lines are
not held in the skid. This is listed among the known weaknesses.

Each ingress prints the largest free latency of its run at the end. The
table gives the worst in the top-level test ``nullify_spares`` (seed 1, run
by ``make test``), every round included.

.. list-table::
   :header-rows: 1

   * - Build
     - Port 0 (cycles)
     - Port 1 (cycles)
   * - Storage
     - 13
     - 7
   * - Accelerator
     - 13
     - 11

Nullify reserve
~~~~~~~~~~~~~~~

The lines of a nullified TLP are uncounted from its eop until they are
freed, because the partner sends new TLPs on the credits that the nullified
one gave back. Each ingress keeps a reserve of lines for them outside the
reservations, taken from the shared pool (``nullify_reserve_x8`` and
``nullify_reserve_x4``, returned by ``qps_nullify_reserve``).

A nullified TLP with L lines holds all of them until four cycles after its
pick, that is B + 4 cycles after its eop at the latest (B is the free
latency bound of 18 cycles), and then frees one per cycle. For TLPs of b
beats back to back, the lines held at any cycle are at most the sum over k
of min(L, B + 4 + L - k b). On an x8 port a beat carries at most one line,
so L <= b and the sum is at most B + 4 + b, which is 31 lines for TLPs of
nine beats. On an x4 port the largest sum over every TLP size is 18 lines,
for TLPs of 17 beats and nine lines and for TLPs of 11 beats and six lines.

.. list-table::
   :header-rows: 1

   * - Port width
     - Worst TLP size
     - Uncounted lines
     - Reserve
   * - x8
     - 9 beats, 9 lines
     - 31
     - 31
   * - x4
     - 17 beats, 9 lines, or 11 beats, 6 lines
     - 18
     - 18

The ingress asserts in every run that its uncounted lines stay within its
reserve, and it prints the largest count at the end of each run. The count
takes the lines of a nullified entry from its eop and removes the lines that
a reader freed only when that reader releases the entry, so it never
undercounts.

In the storage run of ``nullify_spares`` above, port 0 held at most 27
uncounted lines against its 31 and port 1 at most 10 against its 18, also
through the rounds that broke the free-latency bound. In the accelerator run,
port 0 held at most 28 and port 1 at most 27, against 31 each.

Receive events
~~~~~~~~~~~~~~

Besides its records, every ingress drives ``rx_event`` to ``qps_contain``,
which takes the POISONED error kind, Detected Parity Error and the receive
triggers of the port from it. The bits are registered in parallel with
``log_rec`` from the records decided in stage 5, so they leave in the cycle
in which those records would enter the log if no record waited. A bit stands
for every TLP of its kind that ends its receive checks in that cycle, whether
or not the TLP has a record.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Set for
   * - ``poisoned``
     - A poisoned TLP that passed rules 1 to 5, whatever follows: dropped by
       rule 6, routing or access control, forwarded, answered or consumed
   * - ``poison_drop``
     - A poisoned memory write dropped by rule 6 on an armed downstream port
   * - ``overflow``
     - A TLP dropped as OVERFLOW
   * - ``malformed``
     - A TLP dropped as MALFORMED or TRUNCATED, including a TLP failed by a
       sop

A consumed TLP has no record, so ``poisoned`` is the only trace of a poisoned
local message or of a poisoned broadcast that finds no open port. The upstream
port drives the bits as well, and its bridge takes POISONED and Detected
Parity Error from them.

Containment on a receive trigger
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A trigger TLP is known at its tail in stage 5, and its event reaches
``qps_contain`` in the next cycle, which raises ``contain_drop`` one cycle
later. The TLPs received meanwhile must still be dropped as CONTAINED, so the
ingress closes itself. When an event of a downstream port is a trigger whose
enable is set (``malformed_close``, ``overflow_close``, or ``poison_drop``
for a poisoned drop), it sets ``closing`` from the next cycle. While ``closing`` is set, every header
copy that moves between stages and every sop in stage 5 is marked contained,
and so is every new sop in stage 1. Because the pipeline keeps order, exactly
the TLPs whose sop followed the trigger are marked. ``closing`` falls once
``contain_drop`` is high.

If ``contain_drop`` does not follow within four cycles, ``closing`` falls
anyway. That happens only when a write to QPS_CTN_CTL clears the enable in
the trigger cycle, and the TLPs received in those cycles are then dropped as
CONTAINED on a port that stays open.

TLP open at a trigger
~~~~~~~~~~~~~~~~~~~~~

A TLP that is open when ``contain_drop`` rises is received to its end,
because the receive checks decide its outcome by the way it ends. Its later
beats are taken while ``link_up`` is high, also after ``fc_valid`` has
fallen. Only a sop needs ``fc_valid``.

The ingress delays ``contain_drop`` by four cycles (``contain_late``) to line
it up with stage 5. A TLP that is in stage 5 while ``contain_late`` is high
had a beat in stage 0, or was open there, in a cycle after the trigger cycle
T. Its sop therefore came at or before T, or it came later and the TLP is
already marked contained at sop. Such a TLP is caught in flight, and the
mark stays with it until its tail.

A caught TLP that holds a header store entry has its stored copy ended at
once. The ingress gives the tracker a nullified tail for the entry, stops the
packer and continues with the TLP as an unstored one. Every egress then ends
or drops the copy, and the store returns no credits when it frees the entry,
because the tail is nullified. The real tail counts the TLP against credits
unless it is nullified, returns its credits in the same cycle and writes its
one record. A TLP caught when its sop reaches stage 5 takes no entry. A
caught TLP whose eop is in stage 5 in the cycle it is caught keeps its entry
and gets a bad tail, and the store returns its credits as usual.

At the tail, the first rule that applies gives the outcome. The malformed or
overflow event of a caught TLP reaches ``qps_contain`` while the port is
contained, where it sets only the error status.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Order
     - Condition at the tail
     - Outcome
   * - 1
     - Nullified eop, or ``link_up`` low while the TLP is open
     - No record, not counted
   * - 2
     - Contained at sop (``contain_drop`` or ``closing`` at the sop)
     - CONTAINED
   * - 3
     - Cut by the gap limit
     - TRUNCATED
   * - 4
     - A sop that fails the open TLP, an eop dwords field out of range or a
       one-beat TLP under 3 dwords, Fmt and Type, then credits, then length
       and the other header checks
     - MALFORMED, OVERFLOW or MALFORMED
   * - 5
     - Caught in flight
     - CONTAINED
   * - 6
     - Poisoned memory write on an armed port
     - POISONED
   * - 7
     - Routing drop, or forwarded, answered or consumed
     - As routing decides

Eop dwords field
~~~~~~~~~~~~~~~~

Stage 0 checks the dwords field of every received eop beat that is not
nullified. A field of 0 or above W/32 marks the beat with ``dwords_bad``, and
so does a field of 1 or 2 on a sop beat, which ends a TLP shorter than 3
dwords. At its tail the TLP ends as MALFORMED ahead of the other checks of
rule 4. A
TLP that has been forwarded cut-through gets a malformed tail, which the
egress ends with a nullified eop beat. Stage 0 also clamps the field to W/32,
so the dword count of stage 2 and the packer never see more dwords than one
beat holds. A field of 0 is passed on unchanged, so dword 0 of a one-beat TLP
with that field reads as 0. The eop beats that stage 0 makes up itself when
``link_up`` falls or the gap limit fires are not checked.

Sop inside an open TLP
~~~~~~~~~~~~~~~~~~~~~~

A sop taken while a TLP is open ends that TLP and starts a new one in the
same beat. Stage 0 marks the sop beat with ``fail_open``, and also with
``fail_cut`` when the gap limit fires in the same cycle. The failed TLP gets
no beat of its own, so the stages that act on its end read the mark as the
sop passes:

* Stage 3 counts the failed TLP against credits while the sop is in stage 2.
  The sop's own credit check in the next cycle then sees it. Stage 3 holds a
  beat of the failed TLP or nothing in that cycle, so no other count meets
  it.
* While the sop is in stage 4, stage 5 holds a beat of the failed TLP or
  nothing. The ingress ends a stored copy as for a caught TLP (nullified tail,
  packer stopped) and returns the failed TLP's credits.
* When the sop is in stage 5, the ingress writes the failed TLP's record:
  CONTAINED if it was contained at sop, TRUNCATED if the gap limit fired in
  the sop cycle, and MALFORMED otherwise. The record and its event leave
  stage 5 five cycles after the sop, as those of a trigger TLP leave five
  cycles after its eop, so a malformed trigger takes effect in T + 6 with T
  the sop cycle.

When that record is an enabled trigger, the new TLP is open at T. It is
caught in flight at its sop, takes no entry, and ends as CONTAINED unless a
check of rule 4 comes first. Its beats and routing request otherwise go
through the stages as usual, and it is counted at its own eop.

A new TLP of one beat can have its own record in the same cycle as the
failed TLP. The events of both leave in that cycle, so a failed TLP dropped
as MALFORMED and a one-beat TLP dropped as OVERFLOW reach ``qps_contain``
together. The records leave in arrival order, and the ingress holds the newer
one for a cycle. One held record is enough, because every record ends a TLP,
and over a run of cycles that each send a record at most one more TLP ends
than starts (the one open when the run began). Assertions check that no third
record meets the two, and that the event of every record left in the record's
own cycle or the one before. The store's PORT_CLOSED records wait for a cycle
in which no record is pending.

A sop that arrives while the ingress discards beats after a cut ends the
discard and starts a TLP as usual, because no TLP is open.

Only the stage valids, the TLP framing state, the credit counters and the
queue pointers are reset. Beat data, header copies, the header RAM write data
and the slot contents of the tail queue are flops without reset, loaded only
with a valid beat or push. Every reader qualifies them with the matching
valid, and an assertion checks that a beat after sop finds its header loaded.

Credit manager
~~~~~~~~~~~~~~

``qps_ingress_credit`` keeps, per class, the allowance (size) and the data
credits in use (counted at stage 3, less every return). It sends at most one
pool request per port every three cycles, because a grow waits for its answer.
Shrinks take priority over grows. A shrink is issued only in a cycle with a
return of at least one step to that class, and that step is taken off the
return before fc_adv is raised, so fc_adv never moves backward. The thresholds
are those of the interface specification (Credits and buffer).

Returns from the store and from dropped TLPs are registered before they reach
the counters, which delays every rise of fc_adv by one cycle. fc_valid does
not rise while a registered return is pending, because that return belongs to
the credits before the restart.

Shared buffer
-------------

``qps_buffer`` takes one line per writer per cycle into a skid buffer. The
allocator pairs the skid heads with eligible banks from registered state, so a
line placed in cycle t is in the bank's write register in t+1 and in the macro
in t+2. ``line_wr_done`` reports the line in t+1.

A read request presented in cycle t is granted in t unless a reader ranked
before it asks for the same bank. Readers refused in t - 1 rank first, then
the readers of x8 ports, and ties go by a rotating order. The allocator
moves its bank order three banks every cycle, so the lines of TLPs written in
the same cycles sit in related banks, and egresses that read them at one line
per cycle walk the banks in step. A refused reader would then often meet the
next reader of the same walk on the same bank. The step is three because the
writer order moves a waiting writer one rank forward every cycle. With a step
of one the two cancel, a writer keeps one bank for up to as many lines in a row
as there are writers, and two x8 egresses that read such TLPs meet on that bank
for several lines. With the first rule a read waits
more than one cycle only when two readers refused in t - 1 ask for one bank,
or in the cycle after a writer waited. The grant is registered, the read
reaches the macro in t+2, and the data leaves in t+3. Because the macro
cycle of a read granted in t is the macro cycle of a write placed in t, the
allocator sees only the eligible banks that no read claims in t, so reads
never lose their bank to a write. To keep the writers' bound, a cycle in which
any writer is left waiting makes the next cycle refuse reads of eligible
banks, and the writers then have at least the three banks of the reserve.
Reads of banks without a free line are never refused for writers.

``qps_buffer_pool`` counts the free pool lines and the lines grown by each port
and class, answers grows in the next cycle in rotating order, and keeps the
low flag with the marks of 8 and 24 lines.

A credit manager decides a shrink with the low flag of its cycle, but the line
reaches the pool count two edges later. To avoid giving one line past 24, the
flag is the registered low state gated by a compare of the shrinks on the
current requests with the room left below 24 lines, which is registered as
well. The path from the request flops to the credit managers is then a count
of the shrink bits and one small compare. Shrinks on the requests of one
cycle are not ranked against each other, so ports that give back in the same
cycle can take the pool past 24 by one line less than their number.

Skid bound
~~~~~~~~~~

The bank reserve keeps at least three banks eligible in every cycle (an
assertion in ``qps_buffer``), and the allocator places a line for every waiting
writer up to the number of eligible banks.

* Accelerator build: three writers never outnumber the eligible banks, but
  reads can claim them. A waiting writer turns reads of eligible banks away in
  the next cycle, so a line waits at most one cycle and the skid holds 2
  lines.
* Storage build: five writers can each offer a line per cycle, the upstream
  writer with any long TLP and an x4 writer only with a run of single-beat TLPs
  that carry payload. While all five offer and only three banks are eligible,
  the waiting lines grow by 2 per cycle, shared out by the urgent-first
  rotation, so each skid grows by about 0.4 lines per cycle. The depth of 8
  lines holds such a burst for at least 15 cycles. The DR-16 case of the
  buffer unit testbench (all five writers offering in every cycle, free lines
  in three banks) passes with 8 lines and overflows a skid of 4. When the x4 writers offer
  at most one line in two cycles (TLPs of two or more beats), the demand is at
  most 6 lines in two cycles and a skid holds at most 2 lines.

An assertion fails if a line arrives at a full skid that does not place its
head in the same cycle. A longer burst of single-beat TLPs from every x4 port
while the free lines sit in three banks is not excluded by the credits, so the
storage bound is a sizing choice and not a proof. It is listed among the known
weaknesses.

Flop stores
-----------

The table lists every store above 2,000 bits outside the RAM macros,
summed over the instances of a build. ``make synth`` prints the flip-flop
bits of every unit.

.. list-table::
   :header-rows: 1

   * - Store
     - Storage build
     - Accelerator build
     - What fills it
   * - Buffer skid buffers
     - 20,480 bits (5 x 8 lines)
     - 3,072 bits (3 x 2 lines)
     - The burst of the skid bound above.
   * - Buffer write data pipeline
     - 5,120 bits (5 x 2 lines)
     - 3,072 bits (3 x 2 lines)
     - The macro write happens two cycles after placement, because the bank
       choice is made a cycle ahead from registered state. One line per writer
       per stage.
   * - Ingress beat stages 1 to 5
     - 7,680 bits (5 x 512 + 20 x 256)
     - 7,680 bits (15 x 512)
     - The payload waits two decode cycles and the three-cycle routing
       latency, because lines are only written for TLPs that an egress will
       forward.
   * - Ingress pack slots
     - 5,120 bits (5 x 2 lines)
     - 3,072 bits (3 x 2 lines)
     - An eop beat makes two lines and one leaves per cycle, so the queue
       holds at most two.
   * - Ingress tail queues
     - 8,240 bits (5 x 8 slots of 206 bits)
     - 4,944 bits (3 x 8 slots)
     - A slot keeps a stored TLP (nine line indices and the enqueue fields)
       from stage 5 until its last line is reported and its tail is seen.
       TLPs reach stage 5 at most one per cycle, and a line is reported at
       least four cycles after its beat leaves stage 5, so eight slots cover
       single-beat TLPs with a skid wait of up to four cycles.
   * - Egress line buffers
     - 14,336 bits (8 lines upstream, 5 lines on each of four x4 ports)
     - 12,288 bits (3 x 8 lines)
     - The six-cycle read loop of the egress pipeline below, with the two
       lines of margin that an x8 port holds back at the sop. An x4 port
       takes a line every second cycle, so three lines cover its loop.
   * - Egress path FIFOs
     - 15,963 bits
     - 15,615 bits
     - A FIFO per source and class holds one token for each header-store
       entry of that class of the source (its header credits plus the three
       spares), because every TLP a source holds can be queued toward one
       egress at once, and a full FIFO would have to stall the source's
       ingress. The figures are the flip-flop bits of the path queues that
       ``make synth`` printed for the RTL with two spares, before INTx
       consumption was added. ``make synth`` has not been run with three.

Egress data path
----------------

Each egress holds a ring of four contexts for picked TLPs. The fetch stage
reads the header through the source's header store, copies the line indices
from the live context until the tail is final, and issues one line read per
cycle in order, with a lookahead bounded by the line buffer. The beat stage
builds each beat from the header and the line at the head of the line
buffer, and frees each line once its last byte has been loaded.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``qps_egress_sched``
     - Eligibility, credit gating, weighted arbitration and the drain arbiter
   * - ``qps_egress_fetch``
     - Context ring, live-context copy, unwind, release, generator requests and records
   * - ``qps_egress_header``
     - Header read requests and the header fields the beat stage needs
   * - ``qps_egress_line``
     - Line reads with lookahead, line buffer and line frees
   * - ``qps_egress_build``
     - Beat commands, delivery and the release of bad contexts
   * - ``qps_egress_beat``
     - Beat assembly and the transmit register

Pipeline
~~~~~~~~

The table gives the cycles of an idle egress, counted from cycle t in which
the live context of the source first shows enough lines for the start rule,
and from cycle u in which a later line is first listed.

.. list-table::
   :header-rows: 1

   * - Step
     - From the start threshold
     - From a later line
   * - Eligibility registered, pick
     - t+1
     -
   * - Context allocated, header read granted
     - t+2
     -
   * - Live context copied
     - t+3
     - u+1
   * - Line read issued
     - t+3
     - u+1
   * - Line read request presented and granted
     - t+4
     - u+2
   * - Line data in the line buffer
     - t+8
     - u+6
   * - Transmit valid
     - t+9
     - u+7

A line listed after the start therefore reaches the beat stage two cycles
sooner than the first one. The table gives the earliest cycles. The sop beat
is loaded only once min(n, S) lines of the TLP are in the line buffer, where
n is its line count and S is 3 on an x8 egress and 2 on an x4 egress, so a
TLP whose first lines are written at the start leaves S - 1 cycles later than
the table shows.

An egress reads at most one line per cycle, which is also the rate at which
an x8 port consumes them, and a read that waits for its bank (for an earlier
reader of the same bank, or in the cycle after a writer waited) is never made
up while transmit ready stays high. The S - 1 lines held back at the sop are
the margin for such waits, so an x8 egress keeps the beats of one TLP back to
back through two waiting reads. An x4 egress takes a line every second cycle
and gains a cycle of margin with every line it sends, so one line held back
covers it. A TLP that follows another without an idle cycle starts with the
lines read ahead during the one before it, which are at least as many.

The read loop, from the issue of a read to the reuse of its line buffer slot,
is six cycles, and the margin keeps two more lines in it on an x8 egress. An
x8 egress holds eight lines, which is what one beat per cycle with that
margin needs, and an x4 egress holds five.

Start rule
~~~~~~~~~~

A TLP from a source that lists lines more slowly than the egress consumes
them must not start before enough of its lines are written, or transmit
valid drops between its sop and eop. Let P be the source's cycles per line,
p the egress cycles per line (1 on an x8 port, 2 on an x4 port), n the lines
of the TLP and m the lines still missing at the threshold. The last line is
listed about m P cycles after the threshold and is needed by beat (n - 1) p,
so by the table above, and with the sop held back by min(n, S) - 1 cycles,
no beat waits while m P <= (n - 1) p + 1 + min(n, S). The egress allows
m = floor(((n - 1) p + min(n, S)) r / 256), where r = 256 / P is the line
rate in 1/256 line per cycle, and keeps one cycle for a line whose write or
read waits and for the rounding of beat arrival to whole cycles.

The rate r is the negotiated width times a figure for the negotiated speed:
1, 3, 6, 13 and 27 for 2.5, 5, 8, 16 and 32 GT/s, which is the line rate of
one lane after encoding at 575 MHz, rounded down. The scheduler keeps, per
source, a register of r and a register of the nine thresholds
k(n) = n - min(n - 1, m), each computed from the rate register by a
multiplication with a constant. The eligibility compare then reads a 9-to-1
multiplexer of registered values, and the thresholds follow a change of link
speed or width within three cycles. A TLP also starts once its tail is good.

.. list-table::
   :header-rows: 1

   * - Source into egress
     - k(n) for n = 1 to 9
   * - Gen5 x4 into x8
     - 1, 1, 1, 2, 3, 3, 4, 4, 5
   * - Gen5 x8 into x8
     - 1 for every n
   * - Gen5 x8 into x4
     - 1 for every n
   * - Gen4 x4 into x8
     - 1, 2, 2, 3, 4, 5, 6, 6, 7
   * - Gen3 x4 into x8
     - 1, 2, 3, 4, 5, 6, 7, 8, 8
   * - Gen2 or slower x4 into x8
     - n

A 512-byte write with a 4-dword header and a digest from a Gen5 x4 drive has 9
lines and 9 beats at the x8 upstream port, so it starts with 5 lines written.
Counting each line as two beats that arrive at 0.856 beats per cycle at the
latest, its last 4 lines are listed within 10 cycles of the threshold and
reach the line buffer by cycle 16, while the sop, held until line 2 is in the
line buffer, is loaded in cycle 10 and beat 8 in cycle 18. The rule adds
latency only on the paths from a slower source.

Bad tails
~~~~~~~~~

A context whose tail turns bad (nullified, malformed or bad) is released at
once, oldest first, without waiting for transmit ready. Only a context with a
line read still waiting for its grant is held back, because the request
names one of its lines. The release counts a line freed in the same cycle and
restores the credits of the TLP.

The beat stage starts a TLP only while the registered tail state of its
context is open or good and the context is not done. The release reads the
same registered state and marks the context done in the cycle it drives
``release_out``, so a context can never start in or after the cycle of its
release. A TLP whose sop was loaded before its bad state was registered ends
with one nullified eop beat. If transmit ready is low at the release, the sop
that is already presented is held until it is accepted, and the nullified eop
follows it.

Closing
~~~~~~~

While the port closes, the scheduler moves every queued token into the ring
as a drain, one per cycle while the ring has room. The fetch stage reads the
header of each context and unwinds the oldest one in the cycle its header is
in. A request goes to the generator, a good posted TLP or completion is
released with a PORT_CLOSED record, and any other TLP is released without
one, as abandoned while its tail is open. A context with no line in flight or
buffered leaves the ring in the cycle it is unwound. Only a request waits for
a busy generator.

A context then stays in the ring for five cycles (pick, header request,
two cycles of header read, unwind), so the four contexts drain about four
tokens every five cycles while every header read is granted at once.

Stale tokens
~~~~~~~~~~~~

A token with ``stale`` set is dropped or answered when it reaches the head,
also after the port has opened again. The scheduler keeps stale heads out of
the registered eligibility and picks them through the drain arbiter that
serves a closed port, so a stale head is eligible whatever the partner's
credits and the ordering checks say. When an open port has both stale and
fresh heads it alternates one stale pick and one fresh pick. A stale pick
consumes no partner credits and enters the ring as a drain. The fetch stage
reads no lines for it and the beat stage skips it. It is unwound at the head
of the ring as on a closed port, except that an open port unwinds it only in
a cycle without a delivery or a bad release, because those use the same
``release_out`` register. A stale request goes to the generator with the
status recorded at its enqueue (CA when ``stale_ca`` is set, UR otherwise).
A fresh request unwound at a close gets CA when the port has been contained
with CPL_CA set at any time since it closed. A register keeps that state
until the port opens again, because the release write can take effect before
the drain has handed every fresh request to the generator.

Each path FIFO counts its fresh tokens, and the order queue shows whether any
is left. ``drained``, the reopen of the egress and the stall timer use that
flag and the fresh contexts of the ring. The egress therefore opens again
once no fresh context is left, even while stale contexts are still being
unwound, and a stale backlog drained after the reopen never starts the stall
timer. A stale INTx message on the upstream port is still consumed, but it
does not hold ``drained`` low.

A stale posted TLP is popped like any other, so it counts as a posted
departure for the barrier and the ID counters of its path. Because the port
reopens only without fresh tokens, every FIFO holds only stale tokens at the
reopen, and while the port stays open every stale token of a FIFO precedes
every fresh one. While the port is closed, stale tokens queue behind the
fresh ones that wait to be drained. A fresh TLP toward an open port can wait
for the stale tokens of every path of its egress, one pick in two, and not
only for those of its own path.

The following rules are checked by assertions in every run.

* A FIFO never holds two groups of fresh tokens with stale tokens between
  them, and its fresh count matches its contents.
* No fresh token is enqueued while the port is closed, and the port never
  opens with a fresh token or fresh context left.
* A stale token is never picked for the link, never consumes partner credits
  and never reaches the transmit register.

Reset
~~~~~

The fetch stage and its header, line and beat units reset only their valid
bits, pointers, counters and flags: the ring pointers, the context valids,
the per-context tail state, flags and line counters, the request and
pipeline valids, the lookahead count, the beat index and the valids of
``release_out``, ``line_free``, ``gen_req``, ``log_rec`` and the credit
restore. The token, header fields and line indices of each context, the
header and line read addresses and their context tags, and the data fields
of those outputs are loaded before their valid is set and are not reset. Every reader qualifies them with a valid bit or a ring
pointer.
