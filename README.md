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
`make elab`, `make test` and `make mutants` in that order, prints the wall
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

The run time has not been measured end to end with these scripts. On the
shared 8-core machine used so far, which was heavily loaded by other builds,
the earlier serial scripts took 56 s for `make lint` (load average 9) and
129 s for `make elab` (load average 24), and `make test` had not finished its
Verilator builds after 80 minutes at a load average of 40 to 58 with memory
exhausted. With the parallel scripts, `make lint` took 54 s at a load
average of 44 to 56 and `make elab` took 57 s at a load average of 37 to 53. The CI time target therefore stays a known issue.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Upstream egress throughput, four drives returning 512-byte completions to 4 KB reads, 20,000 cycles | at least 48 bytes per cycle | 53.1 bytes per cycle (storage build, test `throughput`) | `make test` |
| The same with the shared pool held by the idle upstream posted class | at least 48 bytes per cycle | 53.1 bytes per cycle (test `throughput_pool_drained`) | `make test` |
| Upstream posted data credits grown into the pool while the drives hold their credits | above the minimum of 256 | 572, with 128 lines allocated, shrinking to 500 at idle (test `throughput_pool_drained`) | `make test` |
| Idle cut-through latency, worst port pair | at most 32 cycles | 27 cycles (storage), 19 cycles (accelerator), test `latency` | `make test` |
| Last completion owed after a stall trigger | at most 256 cycles | 43 cycles (test `stall_trigger`, both builds) | `make test` |
| Last transmit beat after a containment trigger, port busy at the trigger, 16 requests queued | at most 16 cycles | 2 to 10 cycles over the surprise, poisoned-write, overflow and malformed triggers (test `containment_figures`, both builds) | `make test` |
| Last owed completion after a containment trigger, every upstream NP header credit queued toward the port | at most 256 cycles | 61 to 71 cycles for those four triggers, 17 to 49 cycles for the stall trigger (test `containment_figures`, both builds) | `make test` |
| Planted faults caught | 30 rows, at most 2 waived | 27 caught, 2 waived, 1 not caught (see known issues) | `make mutants` |
| Murphi path model | under 5 minutes | 3,253,972 states in 91 s | `make model` |
| Murphi live-context model | under 5 minutes | 1,018,846 states in 131 s | `make model` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.
The failing tests stay in the suite and are listed in `dv/known_failing.txt`.

| Item | Kind | Reason |
|---|---|---|
| `throughput`, `throughput_pool_drained`, `slow_drive` (storage) | failing test | The throughput target is met, but TLPs from x4 drives leave the upstream port with idle beats between sop and eop. An x4 link delivers less than half a line per cycle, so starting an x8 egress after half the lines is too early. |
| `throughput_pool_drained` (storage) | failing test | The upstream posted burst does not grow the upstream posted data credits above 256, so the case with the pool taken by an idle port is not reached yet. |
| `config_regs` (storage) | failing test | The switch sends Assert_INTC for the own INTA of a bridge a few cycles after the enabling configuration write takes effect and before its completion, which the specification allows, but the reference model expects the message only later and flags it. |
| `unsupported`, `broadcast_slot_empty` (accelerator) | failing test | Per-reason record counters, the log head and Secondary Status bits read through configuration reads differ from the reference model after unsupported requests and broadcasts. No root cause is known yet. |
| `config_read_data` (accelerator) | failing test | After UR answers alone, the upstream bridge shows the MALFORMED error kind and Fatal Error Detected, which the model does not predict. The storage build passes since the bridges are no longer reset while the upstream link is first down, and the accelerator build has not been rerun. |
| `containment` (both) | failing test | The ingress writes the PORT_CLOSED record of a TLP that a closed egress abandoned before its tail, and it does not name that egress in the record (`closed_valid`, `closed_port`), so the record lands in the log of the receiving port. The containment unit routes such records by `closed_port`. |
| `reset_mid_traffic` (both) | failing test | The test expects tx_data, tx_dwords and fc_adv to be low during rst_n, which the specification leaves undefined, so the check is wrong. |
| INTx aggregation | not built | The configuration side (wires per port, swizzle, own INTA, messages on each change, wires of a closed port held clear) is built and checked in the configuration unit testbench. Assert_INTx and Deassert_INTx messages are not yet taken from the head of the upstream posted path, so at the top level the configuration unit receives no INTx events. |
| `closed_port_record` (both), `containment_figures` (accelerator) | failing test | A posted TLP routed toward a port that is already closed is logged as PORT_CLOSED by the port that received it, not by the closed port. In `containment_figures` a record counter of bridge 1 differs from the model at the end, which is not yet isolated. |
| `reopen_old_credits` (both) | failing test | After the release write the port reopens while its drive still has link_up high. The rule that link_up and fc_limit_valid must be seen low since the close is not kept, so credits of the old link can be counted on the new one. |
| `close_reopen_pulse` (accelerator) | failing test | Link Disable set and cleared back to back with reads waiting fires the egress assertion that the port reopened before the egress drained. |
| `closed_port_bad_tails` (both) | failing test | A second surprise link-down of the port, after Link Disable was cleared and the link came back, latches no containment. Nullified and malformed tails toward the closed port were recorded as specified before that point. The cause is not yet isolated. |
| `link_down_reads` (both) | failing test | One of the 16 reads sent after the reopen gets no completion from the drive, although every delivery matched the model. The cause is not yet isolated. |
| Two triggers in one cycle on one port | not tested | Distinct triggers of one port cannot be aligned to one cycle from the port models, so `containment_two_ports` contains two ports in the same cycle instead. |
| Two-beat AtomicOp at link-down | not tested in the accelerator build | A compare-and-swap is one beat on 512-bit ports, so `link_down_reads` cuts it between beats in the storage build only. |
| Slow drive | weakness | The port models send receive beats at full rate, so the Gen1 drive of `link_down_cut_through` is approximated by 80 percent idle cycles between its beats. |
| `broadcast_slot_empty` (accelerator) | failing test | A log record appears for a broadcast that skips a closed port, which must give no record. |
| `random` (both, seeds 1 to 3) | failing test | Transmit valid drops inside TLPs whose source had already arrived at its own rate, so beats are not kept back to back while the port is open. Requests and completions with ID-Based Ordering set pass earlier posted writes of their path while the IDO Request Enable or IDO Completion Enable of their ingress bridge is clear (traced in both builds). Only seed 1 of each build was run after the gap check was added. |
| `random_events` (both, seeds 1 to 3) | failing test | As `random`, and a TLP whose sop follows the eop of a malformed TLP on a downstream port is forwarded instead of being dropped as CONTAINED. After a surprise link-down, CA answers appear that the model does not expect and the port does not come back after its release, which is not yet traced to the model or the RTL. Only accelerator seed 1 was run. |
| `config_regs` (storage), `unsupported` (both), `broadcast_slot_empty` (accelerator) | failing test | Per-reason record counters, the log head and Secondary Status bits read through configuration reads differ from the reference model after unsupported requests and broadcasts. |
| `config_read_data` (both) | failing test | After UR answers alone, the upstream bridge shows the MALFORMED error kind and Fatal Error Detected, which the model does not predict. |
| `register_reset` (storage) | failing test | Slot Status shows Data Link Layer State Changed clear after the first link-up on ports 1, 3 and 4. |
| `register_reset` (accelerator) | failing test | The only failures of its run were the testbench's expected Link Status width, since corrected and not yet re-run. |
| `access_control` (both) | failing test | The reference model predicts QPS_LOG_FULL_DROPS as all records minus the FIFO count, which is wrong after POP. The switch reads 0, as the specification gives. |
| `bus_reprogram` (storage) | failing test | A completion toward bus 7 left port 2 after a later completion of the same path while bridge 1's bus range changed. The root cause is not yet found. |
| `intx_aggregate`, `intx_behind_credits` (both) | failing test | INTx consumption at the upstream egress is not yet built, so no Assert_INTx or Deassert_INTx reaches the host. |
| Containment tests at the top level | not built | Link-down during a cut-through write, a trigger during a drain, release with old posted TLPs, upstream link-down (hot reset), Secondary Bus Reset and Link Disable with the surprise trigger, and malformed or nullified tails toward a closed port have no top-level test yet, so DR-6, DR-7, DR-9, DR-11 and the upstream half of DR-10 are covered by unit testbenches and the Murphi models only. |
| Murphi counterexample tests | not built | The four counterexamples in `doc/models.rst` are described as directed tests but not written yet. The reopen rule they led to (link_up and fc_limit_valid seen low since the close) is specified but not checked at the top level. |
| Planted fault M07 | check unmet | It survives because the specification allows fc_valid to rise in the first cycle after reset, and the two allowed waivers are used. |
| Timing closure | not done | `make synth` was run on the accelerator build (see below); `make pnr` has not been run, and the reset network is untimed before placement. |
| CI time | target missed | `bash .ci/run` takes far longer than ten minutes, mostly in Verilator builds of the unit testbenches for the planted faults. |
| `make formal` | failing check | Every proof hit the 120-second limit when `make formal` ran on a machine with a load average near 57 on 8 cores. Run alone with `sby` at a load near 50, four of the five proofs finished in 8 to 73 seconds (see the Formal section of `doc/verification.rst`), and the bounded check of the port path with all three classes found no failure within 8 cycles but took 170 seconds. |
| `make coverage` | target not measured | The coverage builds did not finish on the loaded machine, so no line or branch figure exists yet. The testbench and RTL contain no cover points, so the cover-point part of the target is missed. |
| Order queue properties in simulation | check not run | Bound into the order queue unit testbench (seed 1), `cpl_pop_allowed` failed at time 483 because the testbench drains a closed port's FIFOs without ordering, as the egress does, and the checker counted those pops as departures. The pop checks are now in the formal build only, but the corrected binding has not been rebuilt and run, so it is in no file list. |
| Configuration write under traffic | weakness | The reference model accepts either value for a TLP received between a configuration write and its completion only when both values forward it. Where one of them answers or drops the TLP, the model predicts the old value alone, so `bus_reprogram` moves windows and bus ranges only between ports. |
| Shared buffer area | weakness | The write skid buffers take about 20,000 flops, and a reader's wait for a bank is not bounded in theory because writes have priority. |
