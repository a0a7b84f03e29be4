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
listed first and the top-level testbenches before the unit testbenches.
`scripts/verilate.sh` holds the Verilator flags that both targets use, so a
mutant is built exactly like the testbench it is run against. C++ objects
are cached with ccache in `build/ccache`. A mutant changes one RTL line, so
only the few generated files that hold that logic miss the cache (two of
eight C++ files for a row of the route unit), and the rest of its testbench
comes from the unmutated build.

Set `JOBS` to limit the parallelism, for example `JOBS=2 bash .ci/run` on a
two-core machine. `python3 scripts/mutants.py run --unit route` runs the rows
of one unit.

`make test` took 1,591 s on the 8-core machine from an empty compiler
cache, while a `make mutants` run shared the machine (load average 9 to 12).
Most of it is the C++ compile of the testbench classes of the egress and
ingress unit testbenches (one file of the egress testbench alone needs more
than 14 minutes of CPU at `-Os`) and the storage `random_events` run on
seed 3, which runs into its cycle watchdog after about ten minutes. `make
mutants` took 2,148 s in a second clone at the same time, most of it in the
seven egress rows, whose testbench class file is recompiled for every row.
`make formal` took 38 s, and `make lint` and `make elab` about a minute each. The
full `bash .ci/run` was not timed end to end, and the two-core time was not
measured.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Upstream egress throughput, four drives returning 512-byte completions to 4 KB reads, 20,000 cycles | at least 48 bytes per cycle | 54.0 bytes per cycle (storage build, test `throughput`) | `make test` |
| The same with the shared pool held by the idle upstream posted class | at least 48 bytes per cycle | 54.0 bytes per cycle (test `throughput_pool_drained`) | `make test` |
| Upstream posted data credits grown into the pool while the drives hold their credits | above the minimum of 256 | 572, with 128 lines allocated, shrinking to 500 at idle (test `throughput_pool_drained`) | `make test` |
| Idle cut-through latency, worst port pair | at most 32 cycles | 30 cycles (storage, x4 to x8), 20 cycles (accelerator), test `latency` | `make test` |
| Last completion owed after a stall trigger | at most 256 cycles | 43 cycles (test `stall_trigger`, both builds) | `make test` |
| Last transmit beat after a containment trigger, port busy at the trigger, 16 requests queued | at most 16 cycles | 2 to 10 cycles over the surprise, poisoned-write, overflow and malformed triggers (test `containment_figures`, both builds) | `make test` |
| Last owed completion after a containment trigger, every upstream NP header credit queued toward the port | at most 256 cycles | 61 to 71 cycles for those four triggers, 17 to 49 cycles for the stall trigger (test `containment_figures`, both builds) | `make test` |
| Planted faults caught | 30 rows, at most 2 waived | 27 caught, 2 waived (M19, M25), 1 listed survivor (M07, see known issues); the ingress rows were rerun after their testbench was corrected | `make mutants` |
| Formal proofs of the order queue (FIFOs of 2) and one buffer bank (8 rows) | every property proved or bounded as documented | 4 proofs complete, the order queue with all three classes bounded at 8 cycles, in 38 s | `make formal` |
| Murphi path model | under 5 minutes | 3,253,972 states in 91 s | `make model` |
| Murphi live-context model | under 5 minutes | 1,018,846 states in 131 s | `make model` |

## Known issues

Each line is a failing test, a missed target, a check not run or a feature
not yet built. The failing tests stay in the suite and are listed, each with
its root cause as far as it is known, in `dv/known_failing.txt`.

| Item | Kind | Reason |
|---|---|---|
| Transmit gaps: `random` (accelerator, seeds 1 to 3), `random_events` (accelerator), `credit_wrap`, `reset_mid_traffic` and `reset` seed 2 (accelerator), `random` seed 3 and `random_events` seed 1 (storage) | failing test | An egress reads one line per cycle, which is the rate at which an x8 port takes them, so when a line read waits for an earlier reader of its bank, or in the cycle after a writer waited, a TLP sent from buffered lines pauses for a cycle unless transmit ready had dropped before. Holding the sop beat until two or three lines are buffered removed most of these pauses in a trial but broke the egress unit testbench (a sop of a TLP it did not hold), so it is not in the RTL. The x4-to-x8 and slow-drive paths and the throughput tests no longer pause. |
| `reset` (storage seed 1, accelerator seeds 1 and 2) | failing test | Testbench fault. After the upstream link-down in mid-traffic the switch starts a TLP whose sop the DLL model takes with its link down, and the hot reset cuts it. The model counts only a frame open at the link-down as cut, so it reports the next sop as a sop inside a TLP. The timing that exposes it came with the three-cycle line read, and accelerator seed 2 passed before. |
| Unit testbench `egress`, seed 1 | failing test | The storage upstream egress transmits the sop of a TLP that the testbench no longer holds. Trial builds showed the same on other seeds and ports once line reads took three cycles, with either start rule, so the cause lies in the longer read pipeline or in the testbench's three-cycle line model. It is not isolated, and until it is, a TLP sent twice or after its release cannot be ruled out. Seeds 2 and 3 pass. |
| INTx aggregation at the top level | not built | Assert_INTx and Deassert_INTx messages are flagged by routing and the upstream egress has an INTx event output wired to the configuration unit, but the egress does not yet consume the messages, so a drive's message is forwarded upstream unchanged. `intx_aggregate` and `intx_behind_credits` (both builds) fail on it, and SR-4 is covered by the configuration unit testbench only. |
| `random_events` (storage seed 1 and the runs above) | failing test | A TLP whose sop follows the eop of a malformed TLP on a downstream port is forwarded instead of dropped as CONTAINED, up to 7 cycles after the trigger. |
| `random_events` (storage seed 3) | failing test | After port 2 is released the test stops making progress until its cycle watchdog ends it at cycle 4,000,000, about ten minutes of wall time. The cause of the stall is not found. |
| `close_reopen_pulse` (accelerator) | failing test | Link Disable set and cleared back to back with reads waiting reopens the port before its egress has drained, which the egress assertion reports. |
| `closed_port_bad_tails`, `link_down_reads` (both) | failing test | A second surprise link-down after a Link Disable cycle latches no containment, and one of 16 reads after a reopen gets no completion. Neither is isolated between test, model and RTL. |
| `containment_figures`, `broadcast_slot_empty` (accelerator) | failing test | A record counter or log register read at the end differs from the model. Not isolated. The containment figures themselves are met. |
| `bus_reprogram` (storage) | failing test | A completion left port 2 after a later completion of its path while bridge 1's subordinate range was widened over bridge 2's. Not isolated between switch and scoreboard. |
| `config_regs` (storage) | failing test | The model expects Assert_INTC for a bridge's own INTA only after the completion of the enabling write, but the specification lets it leave as soon as the write takes effect. |
| Unit testbench `ingress`, seed 2 | failing test | The assertion that a class holds no more header-store entries than its header credits in use plus the spares fires on the storage upstream port. Seed 2 passed before the ingress data-register, pack-slot and credit-rule changes, and the cause is not found. Seeds 1 and 3 pass. |
| Two triggers in one cycle on one port | not tested | Distinct triggers of one port cannot be aligned to one cycle from the port models, so `containment_two_ports` contains two ports in the same cycle instead. |
| Two-beat AtomicOp at link-down | not tested in the accelerator build | A compare-and-swap is one beat on 512-bit ports, so `link_down_reads` cuts it between beats in the storage build only. |
| Slow drive | weakness | The port models send receive beats at full rate, so the Gen1 drive of `link_down_cut_through` is approximated by 80 percent idle cycles between its beats. |
| Configuration write under traffic | weakness | The model accepts either value for a TLP received between a configuration write and its completion only when both values forward it, so `bus_reprogram` moves windows and bus ranges only between ports, and `random_events` reprograms them only once traffic has settled. |
| Ordering cover point | gap | No configuration-write completion of the switch passing posted TLPs was seen in the random tests. |
| Planted fault M07 | check unmet | It survives because the specification allows fc_valid to rise in the first cycle after reset, and the two allowed waivers are used. |
| `make coverage` | target not measured | The coverage builds and runs have not completed, so no line or branch figure exists, and the target is not in CI. A probe with `smoke` alone (storage, seed 1) gave 85.9 percent of lines and 75.2 percent of branches. The testbench and RTL contain no SystemVerilog cover points, so that part of the target is missed. |
| `make formal` | partial | The order queue with all three classes is checked by BMC to 8 cycles only, a 64-row bank and the 1,024-line counter are not proved, and the scheduler's pick bound and the credit counters have no proof. The simulation twins of the order-queue properties are in no file list, because their first run in the unit testbench tripped on the drain of a closed port. |
| Timing closure | not done | `make synth` was not run on this RTL, so the reset-reach and flip-flop figures it now prints are not measured. The last run (accelerator build, earlier RTL) met 575 MHz on data paths, and the storage build missed by 4.6 ps on two endpoints. `make pnr` has not been run. |
| Reset of egress data registers | not done | The ingress, routing, configuration and containment units keep data registers out of reset, and the switch gates only control outputs, but the egress still resets its data registers. |
| CI time | target missed | `make test` alone took 1,591 s and `make mutants` 2,148 s from an empty compiler cache, against ten minutes for lint, test and elab and thirty for the whole run. |
| Shared buffer | weakness | The storage write skid (20,480 bits) is sized by the DR-16 testbench case (depth 4 overflowed, 8 passes), not by a proof. A reader's wait for a bank is not bounded by a proof either, because x4 readers give way to the x8 reader and reads of eligible banks give way in the cycle after a writer waited. |
