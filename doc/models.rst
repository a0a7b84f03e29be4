===============
Protocol models
===============

Two Murphi models check the protocols that the order queues, the egresses,
the ingress header stores and the containment unit share. They run at the
smallest sizes at which requests collide, and each rule they forced is listed
below as a rule for the design.
The path model (``model/qps_path.m``) holds the messages of one path and one
closing port. The pipeline model (``model/qps_live.m``) holds the live-context
handoff between an ingress and its readers, cycle by cycle.

Running the models
==================

Run ``make model``. It calls ``model/run.sh``, which needs rumur (Debian
package ``rumur``) and a C compiler. For each model the script generates the
checker's C code in ``/tmp/model_build``, compiles it with
``cc -O2 -mcx16``, and runs it with two threads and a limit of 300 seconds.
You can change these with ``MODEL_BUILD``, ``MODEL_THREADS`` and
``MODEL_TIMEOUT``. The run fails on a missing tool, a rumur or compiler
error, an error found by the checker, a cover that is never reached, or the
time limit. A failing run prints the end of the checker output, and the full
trace is in ``<build>/<model>.log``. The models are not part of CI.

.. list-table:: Results of ``make model`` (8-core machine at a load of about 10)
   :header-rows: 1

   * - Model
     - States
     - Time
     - Result
   * - ``qps_path``
     - 3,253,972
     - 91 s
     - no error, every cover reached
   * - ``qps_live``
     - 1,018,846
     - 131 s
     - no error, every cover reached

Each time includes the liveness proof, which takes about half of it.

Path model
==========

The path model is written as agents that exchange messages: two source
ingresses, the order queue and egress of one downstream port, the generator,
the containment unit, and the DLL with its link partner. A message in flight
(take-back request, take-back answer, release, hand-off to the generator) is
state of its own, so every order of arrival is explored. A message that
arrives in a state that does not expect it stops the run with an error.

.. list-table:: Size of the path model
   :header-rows: 1

   * - Part
     - Size
   * - Source 0
     - Two header store entries. Cut-through TLPs of any class (P, NP, CPL),
       one at a time, each with a good, malformed or nullified tail.
   * - Source 1
     - One entry. Good posted writes, stored before they are enqueued.
   * - Order queue
     - One token FIFO of depth 2 per source and class, with the posted barrier
       of each NP and CPL token.
   * - Egress
     - Up to two picked TLPs, one header credit of the partner per class.
   * - Link and containment
     - Surprise link-down, a trigger with the link still up, the DLL taking a
       disabled link down, link-up, reopening.

The model checks these properties:

* Order. When a TLP is picked, no earlier posted TLP of its path and, for a
  completion, no earlier completion of its path is still queued.
* One outcome. Every TLP leaves its entry with exactly one outcome. A good TLP
  is forwarded once (eop accepted with link_up high), dropped with one
  PORT_CLOSED record, or answered once by the generator. A malformed TLP has
  exactly its MALFORMED record, and a nullified TLP has no outcome.
* Credits. The partner never holds more TLPs of a class than it advertised,
  and the credits available to the egress, those of TLPs picked and not
  ended, and those held by the partner never add up to more than the limit.
* No token FIFO overflows, and a taken-back token is the newest of its FIFO.
* Progress. From every reachable state, once triggers stop, every TLP can
  still reach its outcome and every entry can be freed. With a partner that
  never returns NP credits and no trigger, every posted TLP still reaches its
  outcome, so posted traffic passes requests stalled on credits.
* Covers. Each of these is reached: take-back granted behind a waiting head,
  take-back denied, release before the tail, the generator waiting for a bad
  tail, an eop taken by a down link, a closing egress holding a picked TLP, a
  token arriving at a drained port, and a posted write starting while a
  request waits for NP credit.

The model leaves out:

* relaxed ordering, ID-based ordering, and completions of I/O and
  configuration writes, which pass the barrier,
* broadcast, and more than one egress,
* the closed port's own ingress and its part of the reopening condition,
* modular credit counters and their wrap (a credit is a count from 0 to 1),
* the generator's completion on its way to the requester (one step), and the
  stall timer,
* the 16-cycle and 256-cycle containment bounds and the scheduler's weights,
* cut-through and bad tails on source 1. That configuration (21.6 million
  states) was run once for 616 seconds and found no error, but it does not fit
  the time limit.

It also assumes that a link does not train again before the containment unit
has closed the port after its loss. This holds because fc_valid falls within
16 cycles of the link-down, long before a link can train.

Pipeline model
==============

The pipeline model is synchronous. One rule is one clock cycle, and every
register takes its next value from the values of the previous cycle. It holds
one ingress with two header store entries and three lines, TLPs of one or two
lines toward either of two egresses, and one-line TLPs toward both (shared,
as for a broadcast). In each cycle the partner gives nothing, a header, a
line, the last line with a good or malformed tail, or marks the open TLP bad.
Each egress goes, stalls (scheduler, bank or transmit ready), or unwinds its
TLP as on a close. The ingress has one header and line RAM read port, and
when both egresses ask for it in one cycle the lower-numbered one wins.

.. list-table:: One TLP in the pipeline model
   :header-rows: 1

   * - Cycle
     - Ingress
     - Egress
   * - t
     - Header written, final flag cleared, live context shows the entry, token
       enqueued
     -
   * - t+1 or later
     - Lines written and listed in the live context
     - Pick
   * - After the pick
     - Tail: line RAM written, final flag set, live state final
     - Header and line RAM read granted. Without a recorded tail, the live
       context is copied in this and every later cycle until its state is final.
   * - Each line
     -
     - Read issued once the line is listed, data one cycle later, then the
       line is freed in order (not for a shared TLP)
   * - End
     - Frees the remaining lines at one per cycle, then the entry
     - Release with the count of freed lines, or a nullified eop and release
       at once if the state is bad

A checker table records, for every line, the entry and position of the TLP
that wrote it. The model checks these properties:

* A read or free names a line that the TLP owns at that position. This catches
  a read of a freed or rewritten line and stale indices from a reused entry.
* No line is freed twice, the free list matches the line owners, and every
  held line belongs to a live entry.
* An entry is freed only when no line, token, reader, release or take-back
  answer names it, and no reader holds an entry that the ingress is freeing.
* An egress that copies the live context always finds its entry there, and no
  RAM content of a freed entry is ever read.
* Progress. From every reachable state, once unwinds and bad marks stop, every
  entry and line can be freed, and no state is stuck.
* Covers. Each of these is reached: take-back denied by a pick, take-back
  granted, a reader copying the live context of an open TLP, a reader taking
  the line RAM, a release before the tail after a line was freed, a line freed
  by the reader rewritten in the same TLP, two readers of one TLP, and an
  entry received while the other is being freed.

A nullified tail takes the same path as a malformed one in this model, so the
live state has the values open, good, malformed and bad. The model leaves out:

* banks, skid buffers and the reservations. The partner sends a header only
  with a free entry and a line only with a free line, and a line freed in one
  cycle can be written in the next.
* credits and the bound on entries held beyond them,
* read latencies above one cycle, and the generator as a reader,
* shared TLPs of two lines, and more than one ingress.

What the models found
=====================

Each counterexample below was found by the path model before the rule that
fixes it was added. The first, third and fourth come back when their rule is
taken out of a copy of the final model. Each directed test reproduces the case
on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Counterexample
     - Rule for the design
     - Directed test
   * - A take-back masked the token in its FIFO and was granted at once. The
       entry was freed and reused while the masked token still sat behind a
       waiting head, and the next token overflowed the FIFO (path model).
     - A granted take-back removes the token from its FIFO in the answer
       cycle. The token is the newest of its source and class, because the
       ingress enqueues no token of that class before every answer is in, so
       the removal undoes the last push. Nothing of the entry is freed before
       the answer.
     - With the egress out of posted credits, send a posted write, then posted
       writes with nullified tails, then posted writes up to the credit limit,
       all from one port, and check that no token FIFO overflows.
   * - Close and reopen were pulses to the egress. A trigger after a reopen
       reached the egress before the reopen did (path model).
     - The containment unit drives the egress with a level (port closed). The
       egress unwinds while the level is high and resumes only when it is low.
       A reopen is not acknowledged.
     - In an egress unit test, lower the closed level for one cycle and raise
       it again, and check one unwind and drain and one answer per request.
   * - A port closed by a trigger other than a link-down was reopened while
       its link was still up. The partner then returned a credit of the old
       link after the egress had restarted its counters, and the egress held
       more credits than the limit (path model).
     - A port reopens only after link_up and fc_limit_valid have been seen low
       since it closed, whatever the trigger. The egress restarts its partner
       credit counters at that reopen.
     - Contain a port by a malformed TLP from its drive while the drive holds
       credits of delivered TLPs, release it as soon as HOLDING allows, and
       let the DLL model return those credits before it drops the link. Check
       that no credit counter exceeds the limit after reopening.
   * - After a reopen, the egress started a TLP before link-up. Its eop was
       taken with link_up low, so it was not delivered, and no close followed
       to take it back. The request was never answered and its credit was
       lost (path model, progress).
     - The egress starts a TLP only while link_up and fc_limit_valid are high
       (the port is open). A TLP whose eop is taken with link_up low then
       always belongs to a link that went down while the port was open, and
       that link-down closes the port and takes the TLP back.
     - Reopen a port with requests queued toward it, keep link_up low for 100
       cycles before the DLL model trains, and check that nothing is started
       before link-up and that each request is forwarded once.

The pipeline model found no counterexample of the handoff as planned. To show
that its checks can fail, each of these changes was applied to a copy and
caught: a take-back granted against a pick in the same cycle, a take-back
granted with its token left in the FIFO, a reader that takes the line RAM
without a recorded tail, a reader that stops copying the live context, the
ingress freeing from the first line instead of after the reader's count, a
reader of a shared TLP freeing lines, and a final flag left set when an entry
is reused. The last one is a stale-index case: a reader that picks the reused
entry before its tail reads the previous TLP's line indices. Its directed test
is to unwind a TLP before its tail, send the next TLP into the same entry, and
let the same egress pick it before its tail.

Rules the models rely on
========================

These rules were decided while the models were written. The specification and
the RTL of the ingress, the order queue, the egress, the generator and the
containment unit must keep them.

Path rules
----------

* The ingress writes the MALFORMED record at the tail, whoever holds the TLP.
  A reader never logs a TLP whose state is malformed or nullified. A reader
  that disposes of a good posted TLP or completion after its tail at a closed
  port logs PORT_CLOSED. The ingress logs PORT_CLOSED for a good posted TLP or
  completion that its reader abandoned before the tail. A nullified TLP has no
  record.
* Every posted token that leaves a FIFO counts as a posted departure for the
  barrier, whether it was picked, drained or taken back. Without this, a
  request queued behind a taken-back or drained posted write waits forever.
* A take-back of a token that was picked in the same cycle or earlier, or
  drained, is answered "not taken". The ingress then waits for the release of
  the reader. The release and the answer can arrive in either order.
* A closing egress takes back its picked TLPs first and restores their
  credits, then drains its FIFOs one token per cycle in a fixed order.
  Requests go to the generator, posted TLPs and completions are dropped. A
  request handed over before its tail is never released as abandoned. The
  generator waits for its tail, answers once if it is good, and otherwise
  releases it without a completion.
* The egress sends the eop of a TLP only when its state is final. A bad TLP
  ends with a nullified eop, and the egress restores its credit.

Pipeline rules
--------------

* The header and line RAM read of a reader is granted in one cycle. If the
  entry's final flag was set at the grant, the reader uses the line RAM.
  Otherwise the TLP is the one in the live context, the line RAM data is
  ignored, and the reader copies the live context in the grant cycle and in
  every later cycle until its state is final.
* The header write of an entry clears its final flag, because the line RAM
  still holds the previous TLP's line indices.
* A reader frees a line only after its read data has returned, in line order.
  Its release states how many lines it freed, and a read still in flight at
  the release is left to the ingress, which frees the lines after that count.
* Readers of a shared TLP free no lines and release with a count of zero. The
  ingress counts the queues and readers that hold the TLP. A take-back goes
  to every queue of the TLP, and each queue removes the token or answers that
  it was picked. The ingress frees the lines at one per cycle and then the
  entry when the tail is final, every queue has answered and every reader has
  released.
* A pick wins over a take-back request in the same cycle.
* The ingress sends no new header while a take-back request or answer is
  outstanding, so the taken-back token is always the newest of its FIFO.
