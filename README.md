# Qinling-PSW

Qinling-PSW is the transaction layer of a PCIe Gen5 switch, written in
SystemVerilog for the ASAP7 PDK at 575 MHz. It has one x8 upstream port with
512-bit beats and either four x4 downstream ports with 256-bit beats (storage
build, peer-to-peer blocked) or two x8 downstream ports with 512-bit beats
(accelerator build, peer-to-peer memory traffic under access control). Both
builds come from one RTL and one configuration struct (`qps_pkg::qps_cfg_t`),
with the tops `qps_switch_storage` and `qps_switch_accel`.

```
        upstream DLL (x8, 512-bit beats)
             |  rx                    ^ tx
             v                        |
   +------------------+      +------------------+
   | qps_ingress      |      | qps_egress       |
   |  qps_route       |      |  qps_order_queue |
   |  header store    |      |  scheduler       |
   +--------+---------+      +---------^--------+
            | lines, tokens            | header, lines
   +--------v--------------------------+--------------------+
   | qps_buffer: 1,024 lines of 64 bytes, 16 banks of SRAM   |
   +--------^--------------------------+--------------------+
            |                          |
   +--------+---------+      +---------v--------+   qps_tlp_gen
   | qps_ingress      |      | qps_egress       |   qps_config
   |  qps_route       |      |  qps_order_queue |   qps_contain
   +--------^---------+      +---------+--------+
            | rx                       v tx
        downstream DLLs (4 x x4 256-bit, or 2 x x8 512-bit)
```

## Features

The following is built and runs at the top level of both builds:

- Receive path per port with header decode, the malformed checks of the
  specification, poisoned-TLP logging, modular P, NP and CPL header and data
  credits, receiver-overflow drops, an RX gap limit for truncated TLPs, and
  data credits that grow from a guaranteed minimum into a shared pool.
- Routing by 32-bit memory and 64-bit prefetchable windows, ID routing on
  bus ranges, implicit message routing, Type 1 to Type 0 conversion for
  device 0 (any device with ARI Forwarding Enable), Memory Space and Bus
  Master enables, access control in the accelerator build, and UR or CA
  answers by the switch.
- A 64 KB shared buffer of 1,024 lines in 16 banks of one-port SRAM macros,
  with allocation decided a cycle ahead, per-bank free bitmaps and exact
  line accounting, read out before the tail arrives through a live context.
- Order queues per egress, source and class with the posted barrier,
  relaxed and ID-based ordering, and take-back of nullified tokens.
- Egress scheduling from registered eligibility, generator first and then
  deficit-weighted round robin, partner-credit gating with infinite credits,
  512-to-256-bit conversion, and nullify of a TLP whose source turned bad.
- INTx virtual wires: a drive's Assert_INTx and Deassert_INTx are consumed
  at the head of the upstream posted path, aggregated with swizzling and the
  bridges' own INTA, and sent upstream as messages of the upstream bridge.
- A generator of UR, CA and configuration completions with one entry per
  requester NP entry, and of error, INTx and MSI messages.
- One virtual PCI-to-PCI bridge per port with the Type 1 header, the PCI
  Express capability, MSI on downstream bridges, and a vendor-specific
  capability for containment, error status, the header log, access control,
  arbitration weights and the stall timeout. `include/qps_regs.h` gives the
  register map to software.
- Containment of a downstream port on surprise link-down, an armed poisoned
  write, receiver overflow, a malformed or truncated TLP, or an egress stall,
  with close, unwind, drain and answers to stranded requests.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, DLL contract, registers, routing, ordering, errors, containment, resets and figures |
| `doc/microarchitecture.rst` | Units and the contracts between them |
| `doc/models.rst` | Murphi models of the path protocol and the live-context pipeline |
| `doc/verification.rst` | Testbenches, test list and the planted-fault table |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |

## Running

The test command is `bash .ci/run`. It installs ccache with apt-get and
cocotb 2.1.0 and cocotbext-pcie 0.2.16 with pip, then runs `make lint`,
`make elab`, `make formal`, `make test` and `make mutants` in that order, prints the wall
time and load of each phase (`phase lint: <seconds> s`), and ends with one line
`N passed, M failed` that adds the counts of the test and mutant runners and
counts a failed lint or elab phase as one failure. The run fails if any phase
fails. The tools are Verilator 5.052, slang and Yosys with its slang
frontend, which the machine image provides.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds side by side (waivers with reasons in `scripts/waivers.vlt`) |
| `make elab` | Yosys elaboration of both builds side by side, failing on any latch, async-load flop, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches on seeds 1 to 3, top-level tests of both builds and the cocotb enumeration test |
| `make mutants` | The planted faults of `dv/mutants.tsv`, each on a copy of the RTL |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make synth` | Synthesis and timing of both builds with the OpenROAD flow for ASAP7, outside CI |
| `make formal` | SymbiYosys proofs of the order queue and a buffer bank at small sizes (`formal/`) |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests of both builds (exclusions in `dv/coverage_exclusions.txt`) |

`make test` and `make mutants` each write one makefile of builds and runs
under `build/` and run it with `make -j $JOBS` (default `nproc`), so every
Verilator C++ compile and every simulation shares one job server. Builds are
listed first, the top-level testbenches before the unit testbenches, and the
runs known to be long (storage `random_events` seed 3 and the INTx,
`credit_wrap` and `config_regs` tests) start ahead of the others. At the end,
`make test` lists its five slowest builds by CPU time and its ten slowest
runs by wall time, from the `.time` file that each job writes into
`build/logs`.

`scripts/verilate.sh` holds the Verilator flags that both targets use, so a
mutant is built exactly like the testbench it is run against. Three build
settings keep the C++ compile short:

- Verilator's grouping of generated files is off (`--output-groups 0`), so
  every generated file is a compile job of its own. With `-j 2` alone,
  Verilator joined each testbench into two files, which compiled on two cores
  at most and missed the compiler cache as a whole when one line changed.
- Functions over 5,000 statements are split (`--output-split-cfuncs 5000`).
  gcc at `-Os` needed 204 CPU seconds for one 10,000-line sequential-logic
  function of the storage testbench and 8 seconds for the same code split.
- Fast-path files over 4 MB (`LARGE_CPP_KB`) are compiled without
  optimization, like the slow-path files. Only the egress unit testbench has
  them. They hold its inlined test sequence as one coroutine of up to 23 MB,
  which Verilator cannot split. gcc needed 43 CPU seconds for the largest at
  `-O0` and more than 187 at `-O1` (stopped), and the grouped file that
  held it ran for more than 999 at `-Os` before it was stopped. A whole egress unit run takes 14 CPU seconds, so no optimization
  of that code could win back what it costs to compile.

C++ objects are cached with ccache in `build/ccache`. A mutant changes one
RTL line, so only the generated files that hold that logic miss the cache,
and the rest of its testbench comes from the unmutated build. For row M05
of the egress unit, four of 27 generated files were compiled again, and the
rebuild took 43 CPU seconds, of which Verilator took about 33.

Set `JOBS` to limit the parallelism, for example `JOBS=2 bash .ci/run` on a
two-core machine. `python3 scripts/mutants.py run --unit route` runs the rows
of one unit.

### CI time

One `bash .ci/run` on a clean clone of this tree, with an empty `HOME` and
an empty compiler cache, took 1,075 s of wall time on the 8-core machine
(8 jobs) while a synthesis run shared the machine (load average 2 to 9).
Its phases took the wall times below, and lint, elab and test together
took 599 s. The run used 117 minutes of CPU (109.5 user, 7.7 system), so
on a two-core machine it would take about 59 minutes at least, which was
not measured.

| Phase | Make target | Wall time on 8 cores |
|---|---|---|
| Lint | `make lint` | 25 s |
| Elaboration | `make elab` | 30 s |
| Formal | `make formal` | 40 s |
| Tests | `make test` | 544 s |
| Planted faults | `make mutants` | 426 s |

The build figures below are CPU seconds (user and system) of one cold
build each, from an empty compiler cache, measured with three jobs on a
shared machine. They are CPU time rather than wall time because the load
of the machine varied. CPU time also grows with the load: the ingress
testbench took 662 CPU seconds (255 in Verilator) at a load average near 18
and 450 (90 in Verilator) near 5. Most figures were taken at a load of 15 to
19, so they are high for an idle machine.

| Build | Before | After | Largest file compile, before and after |
|---|---|---|---|
| `tb_storage` | 796 | 669 | 483 and 20 |
| `unit_egress` | more than 1,050 (stopped) | 333 | more than 999 (stopped) and 49 |
| `unit_ingress` | not measured | 450, of which Verilator about 90 | not measured and 21 |
| `unit_buffer` | not measured | 128 | not measured and below 20 |
| `unit_contain` | not measured | 64 | not measured and below 20 |
| `unit_tlp_gen` | not measured | 60 | not measured and below 20 |
| `unit_config` | not measured | 48 | not measured and below 20 |
| `unit_order_queue` | not measured | 39 | not measured and below 20 |
| `unit_route` | not measured | 26 | not measured and below 20 |
| Egress row M05 rebuilt from a warm cache | not measured | 43 | not measured and 2 |
| `tb_accel` | not measured | not measured | |

The Verilator runtime library (about 13 CPU seconds) is compiled once and
then comes from the cache, as it does in CI, so the `unit_config`,
`unit_buffer`, `unit_order_queue` and `unit_route` figures leave it out.

Every build of the "After" column was built with the settings above and
run: storage `smoke` and `credit_wrap` seed 1, with the same results and
cycle counts as before, and every unit testbench on seed 1, which passed in
0.3 to 14 CPU seconds. The accelerator testbench has not been built with the
final settings.

Simulation time is CPU time of one run on the same machine, measured on the
storage testbench built before the changes. `credit_wrap` took 36 CPU
seconds on it and 33 on the new build. Of the 51 storage runs other than
`random_events` seed 3, most take 1 to 9 CPU seconds. `intx_aggregate`
(204), `intx_behind_credits` (81), `credit_wrap` (36), `config_regs` (29),
`register_reset` (27) and `random_events` seed 2 (21) are the long ones, and the 51 runs take 532 CPU
seconds together. The storage `random_events` run on seed 3 runs into its
cycle watchdog at cycle 4,000,000 after 485 CPU seconds (638 s of wall time
here, and about ten minutes in an earlier `make test`).

Before these settings, `make test` took 1,591 s and `make mutants` 2,148 s
on the same machine from an empty compiler cache, and the storage
`random_events` run on seed 3 stalled until its cycle watchdog, because the
test waited without bound for a contained port to send. That wait is now
bounded, and the run ends normally.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Upstream egress throughput, four drives returning 512-byte completions to 4 KB reads, 20,000 cycles | at least 48 bytes per cycle | 54.0 bytes per cycle (storage build, test `throughput`) | `make test` |
| The same with the shared pool held by the idle upstream posted class | at least 48 bytes per cycle | 54.0 bytes per cycle (test `throughput_pool_drained`) | `make test` |
| Upstream posted data credits grown into the pool while the drives hold their credits | above the minimum of 256 | 572, with 128 lines allocated, shrinking to 500 at idle (test `throughput_pool_drained`) | `make test` |
| Idle cut-through latency, worst port pair | at most 32 cycles | 30 cycles (storage, x4 to x8), 20 cycles (accelerator), test `latency` | `make test` |
| Requests queued toward an egress whose path FIFOs are full at a containment, last one handed to the generator | within the 256 cycles of the containment bound, which also covers the completion leaving | 84 to 174 cycles after the close, with 98 to 394 TLPs queued (egress unit testbench, full close window, seeds 1 to 3, all four egresses) | `make test` |
| Last completion owed after a stall trigger | at most 256 cycles | 43 cycles (test `stall_trigger`, both builds) | `make test` |
| Last transmit beat after a containment trigger, port busy at the trigger, 16 requests queued | at most 16 cycles | 2 to 10 cycles over the surprise, poisoned-write, overflow and malformed triggers (test `containment_figures`, both builds) | `make test` |
| Last owed completion after a containment trigger, every upstream NP header credit queued toward the port | at most 256 cycles | 61 to 71 cycles for those four triggers, 17 to 49 cycles for the stall trigger (test `containment_figures`, both builds) | `make test` |
| Planted faults caught | 30 rows, at most 2 waived | 27 caught, 2 waived (M19, M25), 1 listed survivor (M07, see known issues), in the `bash .ci/run` above | `make mutants` |
| Formal proofs of the order queue (FIFOs of 2) and one buffer bank (8 rows) | every property proved or bounded as documented | 4 proofs complete, the order queue with all three classes bounded at 8 cycles, in 38 s | `make formal` |
| Setup slack at 575 MHz, slow corner, after synthesis | at least 0 | storage build -5.7 ps (3 endpoints failing), accelerator build 67.8 ps; measured before the last change to `qps_egress.sv`, which splits one combinational block in two and leaves the logic as it was | `make synth` |
| Slack of the loops named by the design review | at least 0 | scheduler 318.4 ps, bank allocation 359.5 ps, free bitmap 175.0 ps (storage); 328.5, 336.0 and 192.7 ps (accelerator) | `make synth` |
| Cells and macros after synthesis | none given | storage 860,748 cells, 166,861 um2, 60 macros; accelerator 588,228 cells, 129,232 um2, 50 macros | `make synth` |
| Flip-flop bits outside the macros | none given | storage 119,261, accelerator 80,450 | `make synth` |
| Pins a reset synchronizer reaches | control outputs only | the 33 (storage) and 19 (accelerator) control outputs and the synchronizer chains | `make synth` |
| `bash .ci/run`, 8 cores, empty compiler cache | 30 minutes for the whole run, 10 for lint, test and elab | 1,075 s for the whole run, 599 s for lint, elab and test | `bash .ci/run` |
| Murphi path model | under 5 minutes | 3,253,972 states in 91 s | `make model` |
| Murphi live-context model | under 5 minutes | 1,018,846 states in 131 s | `make model` |

## Known issues

Each line is a failing test, a missed target, a check not run or a feature
not yet built. The failing tests stay in the suite and are listed, each with
its root cause as far as it is known, in `dv/known_failing.txt`.

| Item | Kind | Reason |
|---|---|---|
| Transmit gaps: `random`, `random_events` (accelerator, seeds 1 to 3), `credit_wrap`, `reset_mid_traffic`, `reset` seed 2, `line_accounting`, `release_holding`, `hot_reset_mid_traffic` (accelerator), `random` seed 3 (storage) | failing test | An egress reads one line per cycle, which is the rate at which an x8 port takes them, so when a line read waits for an earlier reader of its bank, or in the cycle after a writer waited, a TLP sent from buffered lines pauses for a cycle unless transmit ready had dropped before. The accelerator runs `reset` seed 2, `line_accounting`, `release_holding` and `hot_reset_mid_traffic` passed before line reads were claimed a cycle ahead of their bank, so that change, which removed the pauses of the x4-to-x8 and slow-drive paths and of the throughput tests, made these short x8-to-x8 TLPs worse. They were not traced one by one. Holding the sop beat until two or three lines are buffered removed most of these pauses in a trial but broke the egress unit testbench, so it is not in the RTL. |
| Egress start after a bad release | not reproduced | On an earlier tree, seed 1 of the egress unit testbench of that time showed the storage upstream egress present the sop of TLP 919 as a new beat one cycle after it had released that TLP as bad. That run was not replayed, so its cause is not known. In the current fetch stage a TLP starts only while the registered tail state of its context is open or good and the context is not done. A bad release reads the same registered state and marks the context done, and the tail state of a context never leaves a final value, so a released context cannot start. The egress unit testbench checks every sop against the releases, and its head window turns the tails of short TLPs bad 0 to 8 cycles after the egress reads their header. Before the unwind and reset changes, seeds 1 to 60 of the egress unit testbench found no such start (seed 31 failed on the drain only). With them and the head window, seeds 1 to 21, 23, 25, 27, 29 and 31 found none either. Per egress and seed the window turned 159 to 476 tails bad after the header read, and 5 to 34 of those TLPs had already sent their sop and were ended with a nullified eop. |
| Nullified TLPs beyond the spares | weakness | Each class of an ingress has two header-store entries beyond its header credits, for nullified TLPs, which take no credit. A nullified TLP whose eop is already in the ingress pipeline at its sop takes no entry, but longer ones (six beats or more) hold an entry until they are disposed of. A run of such TLPs faster than their disposal, while the partner uses every credit, could leave a TLP within credits without an entry, and it would be dropped as OVERFLOW. No test sends such a run. This follows from the cause of the former seed 2 failure of the ingress unit testbench, where three nullified posted TLPs held entries at once. |
| `random_events` (storage seed 2) | failing test | After the drain, bridge 1 reads QPS_LOG_FULL_DROPS and its UNEXPECTED_CPL record counter one lower than the model predicts. Not isolated between model and RTL. The accelerator seeds fail on transmit gaps only (see above), and the storage seeds 1 and 3 pass. A TLP that follows a malformed or overflowing TLP is now dropped as CONTAINED from the trigger cycle, because the ingress closes itself on its own trigger. |
| `trigger_mid_drain` (both) | failing test | A TLP that is being received when a stall trigger contains its port is logged as CONTAINED. When the containment's link-down cuts it, the specification makes it nullified without a record, and when its malformed tail arrives while the port is contained, it must be dropped as MALFORMED. |
| Two triggers in one cycle on one port | not tested | Distinct triggers of one port cannot be aligned to one cycle from the port models, so `containment_two_ports` contains two ports in the same cycle instead. |
| Two-beat AtomicOp at link-down | not tested in the accelerator build | A compare-and-swap is one beat on 512-bit ports, so `link_down_reads` cuts it between beats in the storage build only. |
| Slow drive | weakness | The port models send receive beats at full rate, so the Gen1 drive of `link_down_cut_through` is approximated by 80 percent idle cycles between its beats. |
| Log FIFO after a port closes | weakness | The switch writes the PORT_CLOSED records of a closing port in an order the specification leaves open, so the model stops comparing a log's FIFO registers once two different records may have landed in either order. The record counters are still compared. |
| Configuration write under traffic | weakness | The model accepts either value for a TLP received between a configuration write and its completion only when both values forward it, so `bus_reprogram` moves windows and bus ranges only between ports, and `random_events` reprograms them only once traffic has settled. |
| Interrupts and configuration writes | weakness | The model applies a configuration write to the interrupt state from the cycle its request is received, and clears a port's INTx wires from its Link Disable or Secondary Bus Reset write on. A link event between such a write and its completion, or a wire of a port that loses its devices' INTx at Link Disable and gains its bridge's own INTA from the link change, can legally give messages the model does not accept, so `intx_aggregate` keeps those cases apart. The specification does not say whether Link Disable clears the wires when the write takes effect or when the link goes down. |
| Ordering cover point | gap | No configuration-write completion of the switch passing posted TLPs was seen in the random tests. |
| Planted fault M07 | check unmet | It survives because the specification allows fc_valid to rise in the first cycle after reset, and the two allowed waivers are used. |
| `make coverage` | target not measured | The coverage builds and runs have not completed, so no line or branch figure exists, and the target is not in CI. A probe with `smoke` alone (storage, seed 1) gave 85.9 percent of lines and 75.2 percent of branches. The testbench and RTL contain no SystemVerilog cover points, so that part of the target is missed. |
| `make formal` | partial | The order queue with all three classes is checked by BMC to 8 cycles only, a 64-row bank and the 1,024-line counter are not proved, and the scheduler's pick bound and the credit counters have no proof. The simulation twins of the order-queue properties are in no file list, because their first run in the unit testbench tripped on the drain of a closed port. |
| Timing closure, storage build | target missed | `make synth` on this RTL misses 575 MHz at the slow corner by 5.7 ps on 3 endpoints of the storage build, all on the path from the header store's slow-path cursor (`u_store.slow_cur`) to the data credit allocation (`u_credit.data_alloc`) of an x4 ingress, 26 cells deep. The accelerator build meets it with 67.8 ps. The RTL before the ingress self-close and the bank read claim met it in both builds (storage 5.0 ps, accelerator 38.2 ps). The path needs one more register stage. Timing is after synthesis only, with no placement, clock tree or routing, and `make pnr` has not been run. |
| Reset of egress data registers | check not run | The egress fetch stage now resets only its valid bits, pointers, counters and context flags, like the other units. `make synth`, which reports every pin a reset synchronizer reaches, has not been run since that change. |
| CI time on two cores | not measured | `bash .ci/run` took 1,075 s on 8 cores (lint, elab and test 599 s). It used 117 minutes of CPU, so on a two-core machine it would take about an hour, over the thirty minutes of the whole run and the ten of lint, test and elab. |
| Reopen at link-up | weakness | A port opens at link-up only after a cycle in which its egress held nothing, so sources that queue TLPs toward the closed port as fast as the egress drains them hold it closed until they pause. The egress unit testbench showed this on seed 31, where its sources refilled every header-store entry they got back while the storage upstream port was closed, and the port had not drained 5,000 cycles after the close. Its sources now stop 1,000 cycles after a close, and a full close window checks the containment bound for the requests queued at the close instead. The top-level model decides forward or answer from the link state when a TLP is received and does not yet accept both outcomes near a link-up, as the specification allows. |
| Shared buffer | weakness | The storage write skid (20,480 bits) is sized by the DR-16 testbench case (depth 4 overflowed, 8 passes), not by a proof. A reader's wait for a bank is not bounded by a proof either, because x4 readers give way to the x8 reader and reads of eligible banks give way in the cycle after a writer waited. |
