=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it, including operations that meet on the same state, full queues,
and errors and resets in mid-operation, and by recomputing its budgets. Each
row gives a case that failed, its severity, the fix now in the design, and the
test or run that covers it. Rows DR-1 to DR-18 come from the review of the
first plan, rows SR-1 to SR-5 from the review of the plan after those
fixes, and rows RF-1 to RF-8 from a review of the landed RTL and testbench.
Rows DR-19 to DR-25 come from the review of the revised reopen, spare-entry
and INTx rules. DR-19 and DR-20 are weaknesses of the landed design that led
to the revision, and DR-21 to DR-25 were found in the revised plan.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 36 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A local configuration write, or a write answered with UR, had its payload stored in lines that no reader freed. A reader that ended a TLP nullified at its tail left its unread lines behind and returned credits for a TLP that was never counted.
     - serious
     - Only TLPs that an egress forwards get lines. Each reader releases a TLP with the number of lines it freed, and the ingress frees the rest. Credits are returned only for counted TLPs.
     - Top-level test ``line_accounting``, ingress unit testbench
   * - DR-2
     - Type 1 configuration requests to a downstream port's secondary bus were converted for every device number, so enumeration found 32 copies of each drive.
     - serious
     - Convert only device 0, or any device when ARI Forwarding Enable is set, and answer the others with UR.
     - Top-level test ``scan_devices``, cocotb enumeration test (devices 1 to 31 behind every downstream port)
   * - DR-3
     - A completion the switch builds with inline data (a configuration read) had a payload but no line and never became ready. Where a header-only TLP keeps its digest was not defined.
     - minor
     - Readiness follows the TLP's line count. A header-only TLP keeps its digest in the entry's inline dword.
     - Top-level tests ``digest_header_only``, ``config_read_data``, ``register_reset`` and ``msi_events``
   * - DR-4
     - On the x4-to-x8 path the first beat is due about 23 cycles after the header, so stages after the enqueue have about 9 cycles of slack, not 16.
     - minor
     - Latency is budgeted per path, and the stages after the enqueue are capped at 9 cycles.
     - Top-level test ``latency``
   * - DR-5
     - A broadcast toward a port whose link was down was logged, and an ordinary suspend filled the header log.
     - minor
     - A broadcast skips closed ports without a record and counts as forwarded once it has been sent on every port it was queued at.
     - Top-level test ``broadcast_slot_empty``
   * - DR-6
     - A closing egress lost the TLPs it had picked but not delivered. Their reads got no completion, and the leaked non-posted credits stopped reads to every drive.
     - serious
     - On closing, the egress takes back every picked and undelivered TLP, including the one in progress, restores its credits and answers each request once. A TLP is delivered only if link_up is high at its eop handshake.
     - Egress unit testbench (close, unwind and drain), top-level test ``link_down_reads``
   * - DR-7
     - A reader that abandoned a TLP before its tail left the ingress unable to tell which lines were freed, and a closed egress logged a TLP that later proved malformed or nullified.
     - serious
     - Readers free lines in order and release with their count. The ingress disposes of the TLP at its tail and writes the one record. A nullified TLP gets none, and the malformed reason wins over PORT_CLOSED.
     - Ingress unit testbench (abandon before the tail, PORT_CLOSED at a good tail), top-level tests ``closed_port_bad_tails`` and ``link_down_cut_through``
   * - DR-8
     - An ingress took back a token in the cycle an egress picked it, so the entry was reused while the egress still read it.
     - serious
     - Take-back is a request that the order queue grants only if the token has not been picked. The ingress frees nothing before the grant.
     - Order-queue unit testbench (take-back against pick in the same cycle), Murphi model ``qps_live``
   * - DR-9
     - After containment, credits of the new link restarted while TLPs of the old link still held entries and lines, so the new partner could overrun the header store.
     - serious
     - A port reopens only when it holds nothing of its last link. link_disable or a low fc_valid holds the link down until then, and credits restart afterwards. At link-up the port opens only after a cycle in which its egress held nothing, so requests that reached it while it was closed are answered before it opens.
     - Murphi model ``qps_path`` (close and reopen), containment unit testbench, top-level tests ``release_holding``, ``reopen_old_credits`` and ``close_reopen_pulse``
   * - DR-10
     - rst_n under traffic left the links up with stale credit counters, so ports hung or overran credits afterwards.
     - serious
     - fc_valid is low during and after reset until the switch is ready, so every DLL takes its link down and reruns FC initialization. A hot reset does the same.
     - Top-level tests ``reset_mid_traffic`` (rst_n) and ``hot_reset_mid_traffic`` (upstream link-down)
   * - DR-11
     - Secondary Bus Reset or Link Disable was taken for a surprise link-down and latched containment.
     - minor
     - A link-down is a surprise only when every link control has stayed deasserted since the link came up.
     - Containment unit testbench, top-level test ``link_controls_no_surprise``
   * - DR-12
     - A drive trained at a low rate was forwarded cut-through into the x8 upstream port and held it idle for most of each TLP.
     - minor
     - A TLP from a slower source starts only when its remaining beats can arrive in time, judged from the negotiated speed times width.
     - Top-level test ``slow_drive``
   * - DR-13
     - The scheduler loop of credit compare, arbitration and credit update needed about 2.9 ns against a 1.74 ns period.
     - serious
     - Eligibility is registered. A class granted in one cycle is eligible in the next only if its credits covered two maximum TLPs.
     - Top-level test ``back_to_back``. ``make synth`` timing is reported in the README.
   * - DR-14
     - Nullified TLPs started by egresses stalled on transmit ready held entries and lines beyond the credits, so later TLPs within credits were lost.
     - serious
     - An egress that finds its TLP bad ends it with a data-less nullified beat and releases it at once. Each ingress keeps 9 lines outside the reservations, and entries in use never exceed credits in use plus two.
     - Top-level tests ``nullify_cut_through``, ``nullify_stalled_window`` and ``nullify_spares``
   * - DR-15
     - Choosing a write bank, its lowest free line and the macro address in one cycle needed about 1.85 to 2.3 ns.
     - serious
     - Writes are decided a cycle ahead from registered state, reads are requested a cycle early, and each bank registers its two lowest free lines.
     - Buffer unit testbench. ``make synth`` timing is reported in the README.
   * - DR-16
     - With free lines left in only one or two banks, a writer limited to its own banks built a backlog larger than its skid buffer and lost lines.
     - serious
     - Banks are chosen by demand over all banks, and a bank reserve of 129 lines keeps at least three banks with a free line. The skid bound is stated and asserted.
     - Buffer unit testbench (free lines concentrated in three and five banks, every writer active)
   * - DR-17
     - The minimum x4 completion credits covered only about 250 ns of credit round trip.
     - minor
     - The credit round trip of the DLL models (200 cycles) is specified, and the defaults must meet the throughput figure with it.
     - Top-level test ``throughput`` (DLL models with a 200-cycle credit round trip)
   * - DR-18
     - The accelerator build's fixed bank slots could not give each x8 writer six banks.
     - minor
     - Superseded by the demand-driven bank choice of DR-16.
     - None beyond DR-16
   * - DR-19
     - A port reopened only after a cycle in which nothing was queued toward it, so a stream of requests toward a closed drive (a host retrying a removed drive) held it closed for as long as the stream lasted.
     - serious
     - Each token records at enqueue whether its port was open. Tokens queued while the port is closed are stale for good and are dropped or answered at the head, also after the reopen. The reopen waits only for the port's own received TLPs and the tokens queued while it was open.
     - Top-level tests ``stale_stream`` and ``reopen_thrice``, egress unit testbench (sources refill every header-store entry while a port is closed)
   * - DR-20
     - Two spare entries per class did not cover nullified six-beat TLPs that an egress had started, which are freed up to 17 cycles after their eop, so a TLP within credits could be dropped as OVERFLOW.
     - serious
     - Three spares per class, derived from the stated free-latency bound of a nullified entry, which an assertion checks for every entry.
     - Top-level test ``nullify_spares`` (started entries, both builds), ingress unit testbench, the assertion in every run
   * - DR-21
     - Three nullified six-beat x8 TLPs held 16 or more uncounted lines against a nullify reserve of 9 lines per ingress, so a write within credits lost lines or the free lines fell below the bank reserve.
     - serious
     - The nullify reserve of each ingress is derived from the same bound (31 lines for an x8 port, 18 for an x4 port) and taken from the shared pool. An assertion checks that the uncounted lines of each ingress stay within it.
     - Top-level test ``nullify_spares`` with the pool used up by grown reservations, the assertion in every run
   * - DR-22
     - A drain of a closed port handed hundreds of lines back to the one-line-per-cycle free port of the source ingress, so nullified entries waited behind them past the bound and a TLP within credits was dropped as OVERFLOW. In the accelerator build the healthy peer source was then contained.
     - serious
     - Nullified disposals have strict priority on the line-list read and the line free port, and a counted disposal gives way between two lines. The bound is stated with drains in progress and asserted.
     - Top-level test ``drain_spares``, both builds, and the free-latency assertion in every run. The nullified drain of the ingress store also takes its entries in rotation and queues a second line list, after ``nullify_spares`` showed an entry held 34 cycles while lower-numbered entries went first.
   * - DR-23
     - An Assert_INTx queued behind stalled posted writes of a drive was consumed after the drive's surprise removal had cleared its wires, so the wire stayed asserted with no device left to deassert it.
     - serious
     - An INTx message received on a port before the link-down or containment that cleared its wires is ignored at the head of the upstream posted path.
     - Top-level test ``intx_lost_link``, both builds
   * - DR-24
     - A read toward a contained port with CA selected, stamped stale, reached the head after the release and was answered UR.
     - minor
     - A stale token records its answer status at enqueue.
     - Top-level test ``stale_ca``, both builds
   * - DR-25
     - The stall timer counted stale tokens drained after a reopen, so a healthy port with a small stall timeout was contained again for a stall.
     - minor
     - The stall timer counts only while a fresh token is queued toward the port.
     - Top-level test ``stall_stale_backlog``, both builds, which checks that no STALL trigger follows the reopen but drains its stale TLPs before the link-up, so no stale backlog meets the timer there (see the known issues of the README); egress unit testbench (stale requests answered after a reopen)
   * - SR-1
     - A drive keeps its link up but stops returning credits. TLPs toward it wait forever, and the upstream entries they hold are never freed.
     - serious
     - An egress stall timer (QPS_STALL_TIMEOUT, default 65,536 cycles) is a fifth containment trigger, and the drain frees the entries.
     - Top-level test ``stall_trigger``
   * - SR-2
     - A drive is pulled in the middle of a TLP and its DLL sends no further beat, so the open TLP holds its entry and lines and stalls every egress forwarding it.
     - serious
     - The RX gap limit of 64 cycles ends the TLP as TRUNCATED. Egresses forwarding it nullify it, and on a downstream port it is a malformed-TLP trigger.
     - Top-level test ``truncated_tlp``
   * - SR-3
     - One requester that accepts no completions fills the generator with answers, and answers to every other requester stop.
     - serious
     - Each requester port owns one completion entry per non-posted header credit. An answered request keeps its credit until its completion has left or been dropped.
     - Top-level test ``no_completion_requester``
   * - SR-4
     - An Assert_INTx queued before a link-down reaches the head of the upstream path afterwards and sets a wire that nothing will clear.
     - serious
     - From a link-down or containment until the port reopens, its wires are held clear and its queued INTx messages are consumed without a record.
     - Top-level test ``intx_behind_credits`` (its third phase: posted writes and an Assert_INTA behind a host short of credits, then a link failure, then the credits returned)
   * - SR-5
     - An idle upstream writer takes the shared pool, and four drives with 128 completion data credits each cannot reach 48 bytes per cycle upstream.
     - serious
     - Every x4 downstream port guarantees 256 completion data credits (80 lines). The storage pool shrinks to 86 lines.
     - Top-level test ``throughput_pool_drained``
   * - RF-1
     - TLPs from x4 drives, and some from x8 sources, leave a port with transmit valid low between sop and eop although their source is good. The start rule of the scheduler starts a half-rate source after half its lines, and egress line reads lose bank cycles to writes, so the line buffer runs dry. An egress reads at most one line per cycle, which is the rate at which an x8 port sends them, so a line read that waits for its bank is never made up, and a TLP whose lines were already written left with no line of margin. In the accelerator ``line_accounting`` run on seed 1, egress 0 lost bank 13 to egress 1 for one cycle on line 7 of a 512-byte completion and paused one cycle later.
     - serious
     - The testbench checks every port in every test for such gaps. A line read is now granted in the cycle it is presented and reaches its bank two cycles later, in the macro cycle of the writes placed in that cycle, so the allocator keeps those writes off the banks that reads claim. A cycle in which a writer waits turns reads of eligible banks away in the next cycle, which keeps the skid bound. A reader refused in the last cycle wins a bank first, then readers on x8 ports, then the rotating order. The allocator steps its bank order by three banks a cycle, so a writer does not place consecutive lines of a TLP in one bank. The read takes three cycles instead of two, the accelerator write skid holds two lines instead of one, and an x8 egress line buffer holds eight lines. The sop of a TLP waits until min(n, 3) of its n lines are in the line buffer of an x8 egress, or min(n, 2) on an x4 egress, which is the margin for reads that wait. The scheduler starts a TLP from a port once k(n) of its lines are written or its tail is good, with k derived from the source's negotiated speed and width, the egress width, the read pipeline and that hold, as the microarchitecture document gives it.
     - Buffer unit testbench (a read is refused only for a rival reader of its bank or a waiting writer, and twice in a row only for a rival that was also refused), rate window and bank wait window of the egress unit testbench (no pause inside any TLP while the sources keep their rates, or while two line reads of a TLP from written lines wait a cycle on an x8 port and one on an x4 port), transmit-gap check of the top-level scoreboard in every test, tests ``throughput``, ``throughput_pool_drained``, ``slow_drive``, ``latency``, ``back_to_back``, ``line_accounting``, ``release_holding``, ``hot_reset_mid_traffic``, ``credit_wrap``, ``reset_mid_traffic``, ``reset`` seed 2, ``random`` and ``random_events`` on seeds 1 to 3 (accelerator) and ``random`` seed 3 (storage)
   * - RF-2
     - Runs listed as known failures had passed for some time, and most listed failures had a symptom but no cause.
     - minor
     - The test runner fails a listed run that passes. Seven open questions were settled in the interface specification. The bridges are no longer held in reset while the upstream link is first down, a PORT_CLOSED record of an abandoned TLP names the closed egress, and the model counts full-FIFO records exactly.
     - ``make test`` (list check), top-level tests ``config_read_data``, ``unsupported``, ``containment``
   * - RF-3
     - No top-level test showed data credits above their minimum, and ``throughput_pool_drained`` never reached its premise.
     - minor
     - The test holds the drives' posted credits so that upstream writes accumulate, checks the advertised posted data credits above 256 with the pool taken, checks that they shrink back when the pool runs low, and then measures completion throughput. The pool-low flag has hysteresis, and a class grows only while its partner is short of credits.
     - Top-level test ``throughput_pool_drained``
   * - RF-4
     - The INTx inputs of the configuration unit were tied off, so INTx aggregation and SR-4 did not exist.
     - serious
     - The token carries an INTx flag from routing. The upstream egress hides such a token from its scheduler and consumes it at the head of its posted path: it reads the header once the tail is final, pulses ``intx_evt`` to the configuration unit for a good tail, and releases the entry like a delivered TLP, with no credits, beats or record. The message never enters the fetch ring, so it cannot pass the posted TLPs ahead of it. The configuration unit's aggregation, swizzle and closed-port rule are built.
     - Egress unit testbench (INTx messages toward both upstream egresses, seeds 1 to 3); configuration unit testbench; top-level tests ``intx_aggregate`` and ``intx_behind_credits``
   * - RF-5
     - Error-status logic (status events, error kinds of routing answers, Received System Error) sat in the switch top.
     - minor
     - Routing reports ERR_NONFATAL and ERR_FATAL from downstream devices, and the containment unit builds every status event from the answers of each ingress. The switch top only instantiates and wires.
     - Containment and routing unit testbenches
   * - RF-6
     - Wide data registers were reset, and every output, data included, was gated with the core reset.
     - minor
     - Only control outputs are gated during reset, data outputs are undefined while their valid is low, and the ingress, routing, configuration and containment units keep data registers out of reset. In the egress the order-queue slots, the line buffer, the header copies, the transmit data, dword count and context, and the INTx event fields are out of reset. The fetch stage resets only its valid bits, pointers, counters and context flags, and keeps the token, header fields and line indices of its contexts, its header and line read pipelines and the data fields of its release, answer and record outputs out of reset.
     - ``make synth`` names every pin a reset synchronizer reaches, and fails if one is a data output. With the fetch stage change the reset reaches only the control outputs (19 ports in the accelerator build, 33 in the storage build) and the synchronizers' own chains, and both builds meet 575 MHz after synthesis (storage 262.6 ps, accelerator 326.2 ps). The egress unit testbench and the top-level tests start from random register values (``+verilator+rand+reset+2``).
   * - RF-7
     - The random test carried no errors, link events or resets.
     - serious
     - Test ``random_events`` adds malformed, poisoned, nullified and truncated TLPs, unroutable requests, overflow, every containment trigger and its release, Secondary Bus Reset, Link Disable, reprogrammed bus numbers and windows, rst_n and upstream link-down.
     - Top-level test ``random_events``, seeds 1 to 3, both builds
   * - RF-8
     - About 130,000 flip-flop bits sat outside the macros, some without a sizing reason.
     - minor
     - Every ingress and buffer store above 2,000 bits has its sizing reason in the microarchitecture document. The ingress pack slots were halved and the accelerator skid cut to one line. ``make synth`` prints flip-flop bits per unit.
     - ``make synth`` (flip-flop bits per unit), buffer unit testbench (DR-16 case). The egress line buffers and path FIFOs now have their sizing reasons too.
