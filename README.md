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

The test command is `bash .ci/run`. It installs cocotb 2.1.0 and
cocotbext-pcie 0.2.16 with pip and runs `make lint`, `make elab`,
`make test` and `make mutants`. The tools are Verilator 5.052, slang and
Yosys with its slang frontend, which the machine image provides.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds (waivers with reasons in `scripts/waivers.vlt`) |
| `make elab` | Yosys elaboration of both builds, failing on any latch, async-load flop, combinational loop, undriven or multiply driven net |
| `make test` | Unit testbenches, top-level tests of both builds and the cocotb enumeration test |
| `make mutants` | The planted faults of `dv/mutants.tsv`, each on a copy of the RTL |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make synth` | Synthesis and timing of both builds with the OpenROAD flow for ASAP7, outside CI |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Upstream egress throughput, four drives returning 512-byte completions to 4 KB reads, 20,000 cycles | at least 48 bytes per cycle | 53.1 bytes per cycle (storage build, test `throughput`) | `make test` |
| The same with the shared pool held by the idle upstream posted class | at least 48 bytes per cycle | 53.1 bytes per cycle (test `throughput_pool_drained`) | `make test` |
| Upstream posted data credits grown into the pool while the drives hold their credits | above the minimum of 256 | 572, with 128 lines allocated, shrinking to 500 at idle (test `throughput_pool_drained`) | `make test` |
| Idle cut-through latency, worst port pair | at most 32 cycles | 27 cycles (storage), 19 cycles (accelerator), test `latency` | `make test` |
| Last completion owed after a stall trigger | at most 256 cycles | 43 cycles (test `stall_trigger`, both builds) | `make test` |
| Planted faults caught | 30 rows, at most 2 waived | 27 caught, 2 waived, 1 not caught (see known issues) | `make mutants` |
| Murphi path model | under 5 minutes | 3,253,972 states in 91 s | `make model` |
| Murphi live-context model | under 5 minutes | 1,018,846 states in 131 s | `make model` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.
The failing tests stay in the suite and are listed in `dv/known_failing.txt`.

| Item | Kind | Reason |
|---|---|---|
| `throughput`, `throughput_pool_drained`, `slow_drive` (storage) | failing test | The throughput target is met, but TLPs from x4 drives leave the upstream port with idle beats between sop and eop. An x4 link delivers less than half a line per cycle, so starting an x8 egress after half the lines is too early. |
| `config_regs` (storage), `unsupported` (both), `broadcast_slot_empty` (accelerator) | failing test | Per-reason record counters, the log head and Secondary Status bits read through configuration reads differ from the reference model after unsupported requests and broadcasts. |
| `config_read_data` (both) | failing test | After UR answers alone, the upstream bridge shows the MALFORMED error kind and Fatal Error Detected, which the model does not predict. |
| `containment` (both) | failing test | A PORT_CLOSED record for a TLP routed toward an already closed port is written to the log of the port that received it instead of the closed port's log, and in the storage build Slot Status does not show Data Link Layer State Changed on some ports after the first link-up. |
| `reset_mid_traffic` (both) | failing test | A UR answer in the first cycle after reset leaves Device Status clear, and two deliveries are missing after the reset. |
| INTx aggregation | not built | Assert_INTx and Deassert_INTx messages are not yet taken from the head of the upstream posted path, so the configuration unit receives no INTx events. The rule that holds the wires of a closed port clear is in the specification only. |
| Containment tests at the top level | not built | Link-down during a cut-through write, a trigger during a drain, release with old posted TLPs, upstream link-down (hot reset), Secondary Bus Reset and Link Disable with the surprise trigger, and malformed or nullified tails toward a closed port have no top-level test yet, so DR-6, DR-7, DR-9, DR-11 and the upstream half of DR-10 are covered by unit testbenches and the Murphi models only. |
| Murphi counterexample tests | not built | The four counterexamples in `doc/models.rst` are described as directed tests but not written yet. The reopen rule they led to (link_up and fc_limit_valid seen low since the close) is specified but not checked at the top level. |
| Planted fault M07 | check unmet | It survives because the specification allows fc_valid to rise in the first cycle after reset, and the two allowed waivers are used. |
| Timing closure | not done | `make synth` was run on the accelerator build (see below); `make pnr` has not been run, and the reset network is untimed before placement. |
| CI time | target missed | `bash .ci/run` takes far longer than ten minutes, mostly in Verilator builds of the unit testbenches for the planted faults. |
| Shared buffer area | weakness | The write skid buffers of the storage build take 20,480 flops, sized for a burst rather than proven. Single-beat TLPs with payload from every x4 port at once, while the free lines sit in three banks, can overflow a skid (assertion) or a tail queue of the ingress. A reader's wait for a bank is not bounded in theory because writes have priority. |
