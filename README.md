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
- Stale TLPs and a bounded reopen: every token records at enqueue whether its
  port was open and, if not, the answer the port gave (UR, or CA while
  contained with CPL_CA set). Stale TLPs are dropped or answered at the head,
  also after the port has opened again, and never reach the new link, so a
  stream of requests toward a removed drive cannot hold its port closed. The
  stall timer counts only fresh TLPs.
- Three spare header-store entries per class and a nullify reserve of lines
  per ingress (31 lines per x8 port, 18 per x4 port), both derived from an
  asserted free-latency bound of nullified entries, with strict priority of
  nullified disposals over the lines that a drain hands back.
- INTx messages of a lost link: an Assert_INTx or Deassert_INTx received
  before the link-down or containment that cleared its port's wires never
  changes a wire.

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
`make elab`, `make formal`, `make test`, `make coverage` and `make mutants` in
that order. It prints the free disk at its start and end, the wall time, CPU time (user and
system) and load of each phase (`phase lint: <seconds> s, <seconds> s CPU`) and
of the whole run, the peak size of the build folder (sampled every 10 s) and the
size of the compiler cache. It ends with one line `N passed, M failed` that adds
the counts of the test and mutant runners and counts a failed lint or elab phase
as one failure. The run fails if any phase fails. A build that fails because the
disk is full is reported as `the disk is full`, and the run then ends with
`ci: FAILED, the disk filled up`. The tools are Verilator 5.052, slang and Yosys
with its slang frontend, which the machine image provides.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds side by side (waivers with reasons in `scripts/waivers.vlt`) |
| `make elab` | Yosys elaboration of both builds side by side, failing on any latch, async-load flop, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches on seeds 1 to 3, top-level tests of both builds with coverage collection, and the cocotb enumeration test |
| `make mutants` | The planted faults of `dv/mutants.tsv`, each on a copy of the RTL |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make synth` | Synthesis and timing of both builds with the OpenROAD flow for ASAP7, outside CI |
| `make pnr` | Unit layouts with the OpenROAD flow for ASAP7 at the WC and BC corners, outside CI (`syn/pnr.mk`, `syn/pnr_constraint.sdc`) |
| `make gls` | Reset check from unknown state in Icarus and smoke test in Verilator on the synthesized netlists, outside CI |
| `make formal` | SymbiYosys proofs and bounded checks of the order queue, a buffer bank, the ingress credit manager and the egress scheduler at small sizes (`formal/`, with the checkers in `dv/sva/`) |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests of both builds (exclusions in `dv/coverage_exclusions.txt`) |

`make test` and `make mutants` each write one makefile of builds and runs
under `build/` and run it with `make -j $JOBS` (default `nproc`), so every
Verilator C++ compile and every simulation shares one job server. Builds are
listed first and longest first: the egress and ingress unit testbenches, the
two top-level testbenches, the two cocotb builds and then the other unit
testbenches. The runs known to be long (storage `random_events` seed 3 and the
INTx, `credit_wrap` and `config_regs` tests) start ahead of the others. At the
end, `make test` lists its five slowest builds by CPU time and its ten slowest
runs by wall time, from the `.time` file that each job writes into
`build/logs`.

`make test` builds the two top-level testbenches with `--coverage-line
--coverage-user` and the main in `scripts/coverage_main.cpp`, and every
top-level run writes its own coverage file
(`build/coverage/dat/<build>_<test>_<seed>.dat`). That main ends a run at a
failed check as `$finish` would, so that a failing run still writes its
coverage file, and it exits with status 1, which the runner counts as a
failure. `make test` deletes the old coverage files when it starts.

`scripts/verilate.sh` holds the Verilator flags that both targets use, so a
mutant is built exactly like the testbench it is run against. Five build
settings keep the C++ compile short:

- The fast path is compiled at `-O1` rather than `-Os`. On the model files of
  the storage testbench gcc needed 512 CPU seconds at `-Os` and 262 at `-O1`
  (measured on a loaded machine), and seven storage tests took 93.2 CPU
  seconds at `-Os` and 90.2 at `-O1`.

- Verilator's grouping of generated files is off (`--output-groups 0`), so
  every generated file is a compile job of its own. With `-j 2` alone,
  Verilator joined each testbench into two files, which compiled on two cores
  at most and missed the compiler cache as a whole when one line changed.
- Functions over 5,000 statements are split (`--output-split-cfuncs 5000`).
  gcc at `-Os` needed 204 CPU seconds for one 10,000-line sequential-logic
  function of the storage testbench and 8 seconds for the same code split.
- Fast-path files over 4 MB (`LARGE_CPP_KB`) are compiled without
  optimization, like the slow-path files, because gcc needs many minutes to
  optimize one long coroutine. No testbench produces such a file now. The
  egress and ingress unit testbenches keep their models out of the timed test sequence (the
  egress models run in one clocked block, the ingress models in a class), so
  Verilator no longer copies them into it at every wait.
- Testbench class files are compiled in groups of 20 (`CLASS_GROUP_SIZE`).
  The storage testbench has 163 of them, and each compile spent most of its
  time loading the 136 MB precompiled header of the model. One by one they
  took 318 of the 642 CPU seconds of its C++ compile, and in groups 66. The
  unit testbenches have no class files.

The cocotb test builds the two switch tops through cocotb's runner, which
gets the first two settings as build arguments. It rebuilds a top when an RTL
file or `dv/cocotb/run_enumerate.py` is newer than the model. These builds cannot
take objects from the testbench builds, because they translate another top (the
switch without the testbench) with cocotb's VPI options, so every generated file
differs.

C++ objects are cached with ccache in `build/ccache`, which `.ci/run` caps at
4 GB (`CCACHE_MAXSIZE`). A mutant changes one RTL line, so only the generated
files that hold that logic miss the cache, and the rest of its testbench comes
from the unmutated build. The egress rows each took 23 to 32 CPU seconds to build
and the ingress rows 22 to 37, except ingress row M11 (116 s), which changes
more of the generated files. A mutant build reads the cache but adds nothing to it
(`CCACHE_READONLY`), because no later build uses a mutant's objects.

`make mutants` builds each unmutated unit testbench in the folder that
`make test` uses (`build/unit/<unit>`). Verilator skips a translation whose
sources and options are unchanged, so after `make test` these builds take
well under a second. Each planted fault is then built, run and its object
folder deleted in one job, so no more than `$JOBS` of these folders are on disk
at a time. The copy of the sources and the build and run logs stay in
`build/mutants/<id>`. The units start in the order of the CPU time of their
last `make test` build, longest first, or in a fixed order (egress, ingress,
contain and then the others) in a tree where `make test` has not run. After
`make test`, `.ci/run` deletes the precompiled headers of the top-level and
cocotb builds, which no later phase uses.

`make coverage` on its own builds both tops with the coverage flags in
`build/coverage` and runs the top-level tests there. With
`COVERAGE_DAT=build/coverage/dat` it builds and runs nothing and reports from
the coverage files of the last `make test`, which is how `.ci/run` calls it.
Lines and branches are those that carry a Verilator coverage point. The target
prints its figures per unit and writes the unhit lines to
`build/coverage/uncovered.txt`.

Set `JOBS` to limit the parallelism, for example `JOBS=2 bash .ci/run` on a
two-core machine. `python3 scripts/mutants.py run --unit route` runs the rows
of one unit.

### CI time

The last complete run of `bash .ci/run` was on a clean clone of commit
c59cfc8, with an empty `HOME` and an empty compiler cache, on eight cores
(`JOBS=8`) with no other build on the machine. It ended with
`243 passed, 0 failed`. The commits after c59cfc8 change documents and the
`draw --add` command of `scripts/mutants.py`, which CI does not run.

| Phase | Make target | Wall time | CPU time |
|---|---|---|---|
| Lint | `make lint` | 28 s | 46 s |
| Elaboration | `make elab` | 32 s | 61 s |
| Formal | `make formal` | 48 s | 96 s |
| Tests | `make test` | 458 s | 3,588 s |
| Coverage report | `make coverage` | 12 s | 13 s |
| Planted faults | `make mutants` | 650 s | 4,962 s |
| Whole run | `bash .ci/run` | 1,229 s | 8,766 s |

The build folder, compiler cache included, peaked at 5,362 MB. On eight
cores the whole run meets the half-hour aim, and lint, elab and test took
518 s against the aim of ten minutes. The longest steps of the test phase are
the build of the containment unit testbench (563 CPU seconds, 349 s of wall
time), the builds of `tb_storage` (492 CPU seconds, 351 s) and `tb_accel`
(405 CPU seconds, 322 s) with coverage, and the cocotb enumeration test of
the storage build (202 s of wall time). Every phase took 35 to 50 percent
more CPU time than in the clean-clone run of commit d7b33e6, also lint, elab
and formal, whose inputs barely changed, which points to a slower machine
rather than to the change.

On two cores (`taskset -c 0,1`, `JOBS=2`) a clean-clone run of the same
commit also ended with `243 passed, 0 failed`, in 5,249 s for the whole run
(10,403 s CPU) and 1,878 s for lint, elab and test (lint 26 s, elab 26 s,
test 1,826 s), with formal 36 s, coverage 15 s and planted faults 3,319 s.
For its first twenty minutes two layout runs used the other six cores of the
machine. That is within thirty minutes only on eight cores, and lint, elab
and test miss the ten-minute aim on two cores (see known issues).

The unit testbench builds that set the length of earlier runs were cut
without dropping a check. The egress unit testbench now runs its models in one
clocked block, and the ingress unit testbench keeps them in a class, so
Verilator no longer copies them into the test sequence at every wait. Built
cold with `-j 2` on a loaded machine, the egress testbench went from 1,449 to
125 CPU seconds and the ingress testbench from 658 to 127. Each planted-fault
object folder is deleted once its run ends, so at most `$JOBS` of them are on
disk at a time. Before that change a run kept all 30 (about 7 GB), and the
disk filled. `make test` builds the top-level testbenches with coverage, which
added 41 percent to the storage build, and `make coverage` then only merges the
coverage files of those runs.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Upstream egress throughput, four drives returning 512-byte completions to 4 KB reads, 20,000 cycles | at least 48 bytes per cycle | 54.0 bytes per cycle (storage build, test `throughput`) | `make test` |
| The same with the shared pool held by the idle upstream posted class | at least 48 bytes per cycle | 54.0 bytes per cycle (test `throughput_pool_drained`) | `make test` |
| Upstream posted data credits grown into the pool while the drives hold their credits | above the minimum of 256 | 340, with 84 lines allocated from a storage pool of 28 lines, shrinking to 272 at idle, where the pool holds 24 free lines again (test `throughput_pool_drained`) | `make test` |
| Idle cut-through latency, worst port pair | at most 32 cycles | 30 cycles (storage, x4 to x8), 21 cycles (accelerator), test `latency` | `make test` |
| Requests queued toward an egress whose path FIFOs are full at a containment, last one handed to the generator | within the 256 cycles of the containment bound, which also covers the completion leaving | 84 to 195 cycles after the close, with 102 to 390 TLPs queued (egress unit testbench, full close window, seeds 1 to 3, all egresses, clean-clone run of commit c59cfc8) | `make test` |
| Last completion owed after a stall trigger | at most 256 cycles | 43 to 45 cycles (test `stall_trigger`, both builds, clean-clone run of commit c59cfc8) | `make test` |
| Last transmit beat after a containment trigger, port busy at the trigger, 16 requests queued | at most 16 cycles | 2 to 9 cycles over the surprise, poisoned-write, overflow and malformed triggers (test `containment_figures`, both builds, clean-clone run of commit c59cfc8) | `make test` |
| Last owed completion after a containment trigger, every upstream NP header credit queued toward the port | at most 256 cycles | 59 to 71 cycles for those four triggers, 17 to 49 cycles for the stall trigger (test `containment_figures`, both builds, clean-clone run of commit c59cfc8) | `make test` |
| Reopen after a containment or link-down, from the latest event that the specification (Containment) lists | at most 32 cycles (specification) | 1 to 23 cycles over the reopens the model judged in 14 runs, worst in `release_holding` (storage); reopens before the release write's completion left are not judged (clean-clone run of commit c59cfc8) | `make test` |
| Free latency of a nullified header-store entry, eop to free | at most 18 cycles (microarchitecture document, Spare entries), asserted in every run | worst 15 cycles (`drain_spares`, accelerator build), 13 in `nullify_spares` | `make test` |
| Planted faults caught | 30 rows, at most 2 waived | 27 caught, 2 proved equivalent by SymbiYosys (M07, M25), 1 waived (M19), 0 survivors, in the clean-clone run of commit c59cfc8 | `make mutants` |
| Formal checks at small sizes | every property proved or bounded as documented | 138 properties proved (order queue with FIFOs of 2 and stale stamps, buffer bank of 8 rows, ingress credit manager with narrow counters by induction, egress round robin between two port sources and the generator by induction of depth 16), 45 bounded to depth 8 (order queue with all three classes, egress scheduler), 48 s wall and 96 s CPU in the clean-clone run of commit c59cfc8 | `make formal` |
| Unit layouts at 575 MHz, WC and BC corners | no negative setup or hold slack, no router DRC violation, every net routed | storage upstream routing unit: 3,232 cells, setup 473.1 ps (WC) and 867.2 ps (BC), hold 22.8 and 27.4 ps; storage x4 routing unit: 3,071 cells, setup 501.7 and 862.1 ps, hold 23.2 and 30.0 ps; 0 DRC violations and 0 unrouted nets in both, laid out on commit c59cfc8, whose routing unit and package are those of this tree. No other unit laid out (see known issues) | `make pnr` |
| Setup slack at 575 MHz, slow corner, after synthesis | at least 0 | storage build 176.3 ps, accelerator build 310.7 ps, 0 endpoints failing in either, on the RTL of commit 517b7a2, before the revision of the reopen, spare-entry and INTx rules (not run since, see known issues) | `make synth` |
| Slack of the loops named by the design review | at least 0 | scheduler 401.8 ps, bank allocation 328.6 ps, free bitmap 287.5 ps (storage); 408.1, 364.4 and 337.2 ps (accelerator), RTL of commit 517b7a2 | `make synth` |
| Cells and macros after synthesis | none given | storage 850,549 cells, 166,164 um2, 60 macros; accelerator 588,221 cells, 129,533 um2, 50 macros, RTL of commit 517b7a2 | `make synth` |
| Flip-flop bits outside the macros | none given | storage 120,713, accelerator 81,338, RTL of commit 517b7a2 | `make synth` |
| Pins a reset synchronizer reaches | control outputs only | the 33 (storage) and 19 (accelerator) control outputs and the synchronizer chains, RTL of commit 517b7a2 | `make synth` |
| Line and branch coverage of the top-level tests of both builds, every unit, with the exclusions of `dv/coverage_exclusions.txt` | 90 percent of lines and of branches in every unit, and the test plan's cover points | 99.7 percent of lines (3,148 of 3,157), 97.1 percent of branches (4,274 of 4,403), every unit at 95.3 percent or more of branches and 98.7 percent or more of lines, 65 of 65 cover points hit, from the top-level runs of the clean-clone run of commit c59cfc8 | `make test`, `make coverage` |
| `bash .ci/run`, clean clone, empty compiler cache, commit c59cfc8 | 30 minutes for the whole run, 10 for lint, test and elab | eight cores: 1,229 s for the whole run, 518 s for lint, elab and test; two cores: 5,249 s for the whole run, 1,878 s for lint, elab and test | `bash .ci/run` |
| Murphi path model | under 5 minutes | 3,253,972 states in 91 s | `make model` |
| Murphi live-context model | under 5 minutes | 1,018,846 states in 131 s | `make model` |

## Known issues

Each line is a failing test, a missed target, a check not run or a feature
not yet built. The failing tests stay in the suite and are listed, each with
its root cause as far as it is known, in `dv/known_failing.txt`.

| Item | Kind | Reason |
|---|---|---|
| Egress start after a bad release | not reproduced | On an earlier tree, seed 1 of the egress unit testbench of that time showed the storage upstream egress present the sop of TLP 919 as a new beat one cycle after it had released that TLP as bad. That run was not replayed, so its cause is not known. In the current fetch stage a TLP starts only while the registered tail state of its context is open or good and the context is not done. A bad release reads the same registered state and marks the context done, and the tail state of a context never leaves a final value, so a released context cannot start. The egress unit testbench checks every sop against the releases, and its head window turns the tails of short TLPs bad 0 to 8 cycles after the egress reads their header. Before the unwind and reset changes, seeds 1 to 60 of the egress unit testbench found no such start (seed 31 failed on the drain only). With them and the head window, seeds 1 to 21, 23, 25, 27, 29 and 31 found none either. Per egress and seed the window turned 159 to 476 tails bad after the header read, and 5 to 34 of those TLPs had already sent their sop and were ended with a nullified eop. |
| Nullified TLPs beyond the spares | weakness | Each class of an ingress has three header-store entries beyond its header credits, and each ingress keeps a nullify reserve of 31 lines (x8) or 18 lines (x4), both derived from a free-latency bound of 18 cycles from the eop of a nullified TLP to the free of its entry (microarchitecture document, Spare entries). An assertion checks the bound for every entry in every run, and another the uncounted lines of each ingress against its reserve. The nullified drain now takes its entries in rotation and queues a second line list, after `nullify_spares` showed an entry held 34 cycles while the drain took lower-numbered entries first. The worst free latency printed by the top-level tests is 15 cycles (`drain_spares`, accelerator build). The bound was not derived again cycle by cycle for the wait on the second line list, and in the storage build the cycles that a line waits in the buffer skid are not covered by it. `nullify_spares` and `drain_spares` also pass on the RTL before the revision, so they do not show the hazards of the design review rows DR-20 to DR-22 failing, and the ingress unit case of long nullified runs does not reach the rate that exposed the old pick order. |
| Two-beat AtomicOp at link-down | not tested in the accelerator build | A compare-and-swap is one beat on 512-bit ports, so `link_down_reads` cuts it between beats in the storage build only. |
| Slow drive | weakness | The port models send receive beats at full rate, so the Gen1 drive of `link_down_cut_through` is approximated by 80 percent idle cycles between its beats. The start rule for a slower source lets the switch hold that drive's 512-byte write until its tail, so the test accepts a link-down before port 0 starts it, and the cut-through case from a drive is checked on the Gen5 drive. |
| Log FIFO after a port closes | weakness | The switch writes the PORT_CLOSED records of a closing port in an order the specification leaves open, so the model stops comparing a log's FIFO registers once two different records may have landed in either order. The record counters are still compared. |
| Configuration write under traffic | weakness | For memory requests and completions received between a configuration write and its completion, the model accepts every outcome that the registers before and after each write in flight give (another port, a UR or CA answer, or a drop with its record), and `bus_reprogram` moves windows and bus ranges between ports and to nowhere under traffic. Messages and configuration requests are still routed with the registers the model holds when it sees their eop, and the receive checks (Max_Payload_Size) use the value in force at the eop. An outcome left open expects no error message for its error kind, and a poisoned TLP left open counts its POISONED record even when it is dropped. `random_events` still reprograms only once traffic has settled. |
| Interrupts and configuration writes | weakness | The model accepts the messages of either value of the interrupt enables (Interrupt Disable, MSI Enable, the event enables and INT_EN) for a link change or containment while a write to them is in flight, each as optional, so it does not check that an Assert_INTx and Deassert_INTx pair is complete there, nor that the switch sent the messages of the old value. `intx_aggregate` changes the link of a port four times while a write to Slot Control or to Interrupt Disable of its bridge waits for its completion. A write to MSI Control or QPS_CTN_CTL, and a containment inside such a write, are not exercised. |
| Progress check per port | weakness | Every top-level test fails when an open port with partner credits for a 512-byte TLP in every class, transmit ready and a TLP owed to it accepts no beat for 2,048 ready cycles. The longest wait seen was 55 cycles. The check covers the transmit side only. A port whose partner never gets receive credits back is caught only by the 100,000-cycle check of `random_events` and the idle credit check at the end of a test. |
| `make formal` | partial | The order queue is proved with its FIFOs capped at 2 entries (a depth parameter of the proof harness), below the 3 entries that the spare entries give in both builds. Interactions between the non-posted and completion FIFOs of one path are bounded to depth 8 only. The egress scheduler is bounded to depth 8 for one port source and the generator, and the round robin between ports is proved only with infinite credits, weights of 0 or 1 and TLPs of 31 or 32 data credits, with at most 7 decisions passing over an eligible head. The ingress credit manager is proved by induction only with 3-bit and 5-bit counters and small credits, and its covers of a grow, a shrink and a wrap are run by hand, outside `make formal`. Banks of 16 and 64 rows and the 1,024-line counter are not proved. The order queue's pop checks run in the proof only, because the queue cannot tell a drain of a closed port from a send. The stale-token, round-robin, generator-read and reset-start checkers run in the egress, generator, containment and configuration unit testbenches. |
| Timing after the revision | check not run | `make synth` met 575 MHz at the slow corner in both builds on the RTL before the revision of the reopen, spare-entry and INTx rules (commit 517b7a2). It has not been run on the revised RTL, in which the scheduler also weighs the stale bits of its heads and the nullified drain of the ingress store has a second line list and a rotating pick, nor on the later receive, error-kind and pool changes. Among those, the low flag of the shared pool now counts the give-backs on the registered requests of its cycle, so a count and a compare lie on the path from those requests through the flag to the credit managers of every ingress. The unit layouts time that path only in pieces, and only the routing units have been laid out. |
| Layout sign-off | check not complete | `make pnr` lays out units with the stock flow at both corners. Only the two routing units of the storage build have been laid out, and both meet sign-off (see Measured results). The buffer (295,646 cells with 32 macros), the x8 egress (90,762), the containment unit (70,948), the x8 ingress (67,502), the x4 ingress (50,153) and the x4 egress (47,691) are above 40,000 cells and have no reduced configuration. The buffer cannot be reduced through its parameters, because the line width and the bank count are package constants. The generator (22,727 cells) and the configuration unit (19,074) were not laid out, and no unit of the accelerator build was synthesized alone. |
| Gate-level checks | check not run | `make gls` has not finished on either build. The storage netlist synthesis was still in technology mapping after 2.5 hours on a loaded machine, the accelerator build was not synthesized, and the smoke test on a whole netlist has not been tried. The reset testbench and the macro models were run only on small netlists. |
| CI time | target missed on two cores | A clean-clone `bash .ci/run` of commit c59cfc8 took 1,229 s for the whole run and 518 s for lint, elab and test on eight cores, which meets both aims. On two cores it took 5,249 s for the whole run against the aim of thirty minutes and 1,878 s for lint, elab and test against the aim of ten. In the test phase (1,826 s) the longest builds were the containment unit testbench (688 CPU seconds) and the two top-level testbenches with coverage (466 and 347), and the two cocotb runs took 470 s of wall time. The planted-fault phase (3,319 s) is its 37 builds and runs (30 planted faults and 7 unmutated unit testbenches). The eight-core run of this commit took 35 to 50 percent more CPU time per phase than the clean-clone run of commit d7b33e6, also in lint, elab and formal, so part of the rise is the machine. |
| Reopen checks | weakness | The model checks the reopen bound only where the release write's completion leaves before the reopen, because it cannot see the cycle the write takes effect. Reopens before that completion are counted and not judged. `stall_stale_backlog` leaves no stale TLP queued toward the port at its link-up on the current RTL, because the single-beat stream drains before the link comes up, so the case of the design review row DR-25 is checked at the top level only as far as no STALL trigger follows the reopen. The egress unit testbench answers up to 17 stale requests per egress after a reopen. |
| Beat outside a TLP | weakness | A receive beat without sop while no TLP is open is ignored by the ingress, and the specification says nothing of it. The assertion "beat outside a TLP" of the receive stage fires on it, although the data link layer contract does not forbid it. The DLL models never send such a beat. |
| Pool growth by several ports | weakness | Several classes can grow in the same cycle while the pool is just above its low mark, so the pool can fall below 8 free lines, and the specification gives no bound for that. A trial with four drives growing together, which is not in the suite, ended at 4 free lines. |
| UR answers under load | weakness | In the generator unit testbench at saturated load, UR answers of requests that routing rejects waited up to 346 cycles (storage), because they queue in a per-port FIFO as deep as the port's NP entries. The specification bounds only the answers owed by a closed port, which took at most 44 cycles there. |
| Round robin with three or more port sources | weakness | Found by reasoning, not in a test. A port whose deficit fell far below zero can miss refill decisions and wait about 16,384 divided by its quantum refill rounds. It needs a weight of 1 and TLPs over 496 bytes, and it cannot happen at the reset weight of 8. |
| Shared buffer | weakness | The storage write skid (20,480 bits) is sized by the DR-16 testbench case (depth 4 overflowed, 8 passes), not by a proof. A reader's wait for a bank is not bounded by a proof either. A reader refused in one cycle ranks first in the next, but two such readers can still meet on one bank, and reads of eligible banks give way in the cycle after a writer waited. An x8 egress keeps its beats back to back through two waiting reads of one TLP and pauses at a third, as the accelerator `random` run on seed 2 did before a refused reader ranked first. The accelerator `random_events` run on seed 2 paused the same way while the allocator stepped its bank order by one bank a cycle, which kept a writer on one bank for up to three lines in a row. Egress 0 read another TLP from the same banks in step, so egress 1 lost lines 3, 4 and 6 of an eight-line write. The step is now three banks, and that run passes, but nothing bounds the number of waiting reads in one TLP. |
