# Enumeration through the switch

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from cocotbext.pcie.core import Device, MemoryEndpoint, RootComplex
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from qps_link import SwitchBench, SwitchLink

CLOCK_PS = 1740
CONFIG_TIMEOUT_NS = 20000
MEMORY_TIMEOUT_NS = 50000
LINK_UP_CYCLES = 4000

# Build figures from the interface specification
VENDOR_ID = 0x0000
UPSTREAM_DEVICE_ID = 0x5100
DOWNSTREAM_DEVICE_ID = 0x5101
CREDITS_X8 = dict(ph=32, nph=16, cplh=32, pd=256, npd=16, cpld=256)
CREDITS_X4 = dict(ph=16, nph=8, cplh=16, pd=128, npd=8, cpld=256)
BUILDS = {
    "storage": dict(ports=4, beat_bits=256, lanes=4, credits=CREDITS_X4),
    "accel": dict(ports=2, beat_bits=512, lanes=8, credits=CREDITS_X8),
}
MPS_512 = 2

ENDPOINT_VENDOR_ID = 0x1234
MEMORY_BAR_SIZE = 0x10000
PREFETCH_BAR_SIZE = 0x100000
TRANSFERS = [(0x000, 4), (0x101, 3), (0x200, 1024), (0x7FD, 600), (0xFF0, 32)]


class Host(RootComplex):
    """Root complex that records every non-posted request left without a completion."""

    def __init__(self):
        super().__init__()
        self.timeouts = []

    async def perform_nonposted_operation(self, req, timeout=0, timeout_unit="ns"):
        completions = await super().perform_nonposted_operation(req, timeout, timeout_unit)
        if not completions:
            self.timeouts.append(repr(req))
        return completions


class Checks:
    def __init__(self, log):
        self.log = log
        self.passed = []
        self.failed = []

    def check(self, name, condition, detail=""):
        if condition:
            self.passed.append(name)
            self.log.info("PASS %s", name)
        else:
            self.failed.append(f"{name}: {detail}")
            self.log.error("FAIL %s: %s", name, detail)
        return condition


def children(bus):
    return sorted(bus.devices, key=lambda dev: (dev.device_num, dev.function_num))


async def config_read(host, dev_id, register):
    return await host.config_read_dword(dev_id, register, timeout=CONFIG_TIMEOUT_NS)


async def check_tree(host, checks, ports):
    """Check that enumeration found the switch bridges and one endpoint per port."""
    root_bus = host.host_bridge.bus
    root_ports = [dev for dev in root_bus.devices if dev.subordinate]
    if not checks.check("tree: one root port", len(root_ports) == 1, f"{len(root_ports)} found"):
        return None
    link_bus = root_ports[0].subordinate
    found = [(dev.pcie_id, dev.vendor_id, dev.device_id) for dev in children(link_bus)]
    if not checks.check("tree: upstream bridge alone on the link bus",
                        len(found) == 1 and found[0][0].device == 0 and found[0][1:] == (VENDOR_ID, UPSTREAM_DEVICE_ID),
                        f"found {found}"):
        return None
    upstream = children(link_bus)[0]
    checks.check("tree: upstream bridge has a Type 1 header", upstream.header_type == 1,
                 f"header type {upstream.header_type}")
    internal = upstream.subordinate
    bridges = children(internal)
    found = [(str(dev.pcie_id), dev.vendor_id, dev.device_id) for dev in bridges]
    expected = [(str(PcieId(internal.bus_num, index, 0)), VENDOR_ID, DOWNSTREAM_DEVICE_ID) for index in range(ports)]
    if not checks.check(f"tree: exactly {ports} downstream bridges on the internal bus", found == expected,
                        f"found {found}, expected {expected}"):
        return None
    endpoints = []
    for index, bridge in enumerate(bridges):
        port = index + 1
        below = children(bridge.subordinate) if bridge.subordinate else []
        found = [(str(dev.pcie_id), dev.vendor_id, dev.device_id) for dev in below]
        bus = bridge.subordinate.bus_num if bridge.subordinate else None
        expected = [(str(PcieId(bus or 0, 0, 0)), ENDPOINT_VENDOR_ID, 0x0100 + port)]
        checks.check(f"tree: port {port} has exactly its own endpoint", found == expected,
                     f"found {found}, expected {expected}")
        endpoints.append(below[0] if len(below) == 1 else None)
    return root_ports[0], upstream, bridges, endpoints


async def report_logs(host, log):
    """Show the head log record and reason counts of every switch bridge, for diagnosis only."""
    stack = [dev for bus in host.host_bridge.bus.children for dev in bus.devices]
    while stack:
        dev = stack.pop(0)
        if dev.vendor_id != VENDOR_ID or not dev.subordinate:
            continue
        info = await config_read(host, dev.pcie_id, 0x120)
        header = [await config_read(host, dev.pcie_id, 0x124 + 4 * index) for index in range(3)]
        counts = [await config_read(host, dev.pcie_id, 0x160 + 4 * reason) for reason in range(10)]
        log.info("log of %s: info 0x%08x, head header %s, reason counts %s", dev.pcie_id, info,
                 " ".join(f"{value:08x}" for value in header), counts)
        stack.extend(dev.subordinate.devices)


async def check_bridge_registers(host, checks, bridge, name):
    """Read back what enumeration wrote into a virtual bridge."""
    child = bridge.subordinate
    buses = await config_read(host, bridge.pcie_id, 0x18)
    expected = child.primary | (child.bus_num << 8) | (child.last_bus_num << 16)
    checks.check(f"{name}: bus numbers", buses & 0xFFFFFF == expected,
                 f"read 0x{buses & 0xFFFFFF:06x}, wrote 0x{expected:06x}")

    memory = await config_read(host, bridge.pcie_id, 0x20)
    expected = ((bridge.mem_base >> 16) & 0xFFF0) | (((bridge.mem_limit >> 16) & 0xFFF0) << 16)
    checks.check(f"{name}: memory window", memory == expected, f"read 0x{memory:08x}, wrote 0x{expected:08x}")

    prefetch = await config_read(host, bridge.pcie_id, 0x24)
    expected = (((bridge.prefetchable_mem_base >> 16) & 0xFFF0) | 0x1) \
        | ((((bridge.prefetchable_mem_limit >> 16) & 0xFFF0) | 0x1) << 16)
    checks.check(f"{name}: prefetchable window", prefetch == expected,
                 f"read 0x{prefetch:08x}, expected 0x{expected:08x}")
    upper = [await config_read(host, bridge.pcie_id, 0x28), await config_read(host, bridge.pcie_id, 0x2C)]
    expected = [bridge.prefetchable_mem_base >> 32, bridge.prefetchable_mem_limit >> 32]
    checks.check(f"{name}: prefetchable upper 32 bits", upper == expected,
                 f"read {[hex(value) for value in upper]}, wrote {[hex(value) for value in expected]}")

    command = await config_read(host, bridge.pcie_id, 0x04)
    checks.check(f"{name}: Memory Space and Bus Master Enable", command & 0x7 == 0x6,
                 f"Command 0x{command & 0xFFFF:04x}")

    control = await config_read(host, bridge.pcie_id, 0x48)
    checks.check(f"{name}: Max_Payload_Size 512 bytes", (control >> 5) & 0x7 == MPS_512,
                 f"Device Control 0x{control & 0xFFFF:04x}")


async def transfer_bar(host, checks, dev, function, bar, rng, label):
    """Write and read back a set of transfers in one BAR, and compare with the endpoint memory."""
    base = dev.bar_addr[bar]
    patterns = []
    for offset, length in TRANSFERS:
        data = bytes(rng.getrandbits(8) for _ in range(length))
        await host.mem_write(base + offset, data, timeout=MEMORY_TIMEOUT_NS)
        patterns.append((offset, data))
    for offset, data in patterns:
        name = f"{label} BAR{bar} 0x{offset:03x}+{len(data)}"
        try:
            read = await host.mem_read(base + offset, len(data), timeout=MEMORY_TIMEOUT_NS)
        except Exception as exc:
            checks.check(f"{name} read", False, f"{exc}")
            continue
        checks.check(f"{name} read back", read == data, f"first mismatch at byte "
                     f"{next((i for i, (a, b) in enumerate(zip(read, data)) if a != b), len(read))}")
        stored = bytes(function.regions[bar][offset:offset + len(data)])
        checks.check(f"{name} in endpoint memory", stored == data, "endpoint memory differs")
    return patterns


async def scan_absent(host, checks, bridge, port):
    """Config reads to devices 1 to 31 behind a downstream port must all end in UR."""
    bus = bridge.subordinate.bus_num
    bad = []
    for device in range(1, 32):
        req = Tlp()
        req.fmt_type = TlpType.CFG_READ_1
        req.requester_id = PcieId(0, 0, 0)
        req.completer_id = PcieId(bus, device, 0)
        req.set_addr_be(0x000, 4)
        completions = await host.perform_nonposted_operation(req, CONFIG_TIMEOUT_NS, "ns")
        if len(completions) != 1:
            bad.append(f"{device}: {len(completions)} completions")
            continue
        cpl = completions[0]
        if cpl.status != CplStatus.UR:
            bad.append(f"{device}: status {cpl.status.name}")
        elif cpl.completer_id != bridge.pcie_id:
            bad.append(f"{device}: Completer ID {cpl.completer_id}, expected {bridge.pcie_id}")
    checks.check(f"port {port}: devices 1 to 31 behind it answer UR", not bad, "; ".join(bad))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def enumerate_switch(dut):
    build = os.environ.get("QPS_BUILD", "storage")
    setup = BUILDS[build]
    seed = int(os.environ.get("QPS_SEED", "1"))
    rng = random.Random(seed)
    log = dut._log
    checks = Checks(log)
    ports = setup["ports"]
    log.info("cocotb enumeration: %s build, %d downstream ports, seed %d", build, ports, seed)

    # Assert reset before the first clock edge
    dut.rst_n.value = 0
    dut.clk.value = 0

    # Attach the host and one memory endpoint per downstream port
    upstream = SwitchLink("up", 512, 8, CREDITS_X8, random.Random(rng.getrandbits(32)))
    downstream = [SwitchLink(f"dn{port}", setup["beat_bits"], setup["lanes"], setup["credits"],
                             random.Random(rng.getrandbits(32))) for port in range(1, ports + 1)]
    host = Host()
    host.max_payload_size = MPS_512
    host.make_port().connect(upstream)
    functions = []
    for port, link in enumerate(downstream, start=1):
        function = MemoryEndpoint()
        function.vendor_id = ENDPOINT_VENDOR_ID
        function.device_id = 0x0100 + port
        function.add_mem_region(MEMORY_BAR_SIZE)
        function.add_prefetchable_mem_region(PREFETCH_BAR_SIZE)
        Device(function).connect(link)
        functions.append(function)

    bench = SwitchBench(dut, upstream, downstream, setup["beat_bits"])
    bench.initialize()
    await Timer(CLOCK_PS, unit="ps")
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    await ClockCycles(dut.clk, 16)
    dut.rst_n.value = 1
    cocotb.start_soon(bench.run())

    try:
        await exercise(dut, log, checks, bench, host, functions, ports, rng)
    except Exception as exc:
        checks.check("test ran to the end", False, f"{type(exc).__name__}: {exc}")
    finish(log, build, checks, bench, host)


async def exercise(dut, log, checks, bench, host, functions, ports, rng):
    # Bring every link up
    links = [bench.upstream] + list(bench.downstream)
    for _ in range(LINK_UP_CYCLES):
        if all(link.link_up for link in links):
            break
        await RisingEdge(dut.clk)
    for link in links:
        checks.check(f"{link.name}: link up", link.link_up, f"no link after {LINK_UP_CYCLES} cycles")
    if not all(link.link_up for link in links):
        return
    log.info("all links up after %d cycles", bench.cycles)

    # Enumerate through the upstream port
    await host.enumerate(timeout=CONFIG_TIMEOUT_NS)
    log.info("enumeration done after %d cycles", bench.cycles)
    tree = await check_tree(host, checks, ports)
    await report_logs(host, log)
    if tree is None:
        return
    _, upstream_bridge, bridges, endpoints = tree

    # Enable the endpoints and every bridge above them
    for dev in endpoints:
        if dev is not None:
            await dev.enable_device()
            await dev.set_master()

    # Check what enumeration wrote into the switch bridges and endpoints
    await check_bridge_registers(host, checks, upstream_bridge, "upstream bridge")
    for port, bridge in enumerate(bridges, start=1):
        await check_bridge_registers(host, checks, bridge, f"bridge {port}")
    for port, (dev, function) in enumerate(zip(endpoints, functions), start=1):
        if dev is None:
            continue
        checks.check(f"endpoint {port}: BARs assigned through the switch",
                     function.bar[0] == dev.bar_raw[0] and function.bar[1] == dev.bar_raw[1]
                     and function.bar[2] == dev.bar_raw[2],
                     f"endpoint holds {[hex(value) for value in function.bar]}")
        checks.check(f"endpoint {port}: Max_Payload_Size 512 bytes",
                     function.pcie_cap.max_payload_size == MPS_512,
                     f"MPS code {function.pcie_cap.max_payload_size}")

    # Write and read back memory behind every port
    written = {}
    for port, (dev, function) in enumerate(zip(endpoints, functions), start=1):
        if dev is None:
            continue
        for bar in (0, 1):
            written[(port, bar)] = await transfer_bar(host, checks, dev, function, bar, rng, f"port {port}")
    log.info("memory transfers done after %d cycles", bench.cycles)

    # Read every port back at once so that completions meet at the upstream port
    async def read_all(port, bar, dev):
        results = []
        for offset, data in written[(port, bar)]:
            try:
                read = await host.mem_read(dev.bar_addr[bar] + offset, len(data), timeout=MEMORY_TIMEOUT_NS)
            except Exception as exc:
                read = repr(exc)
            results.append((offset, data, read))
        return results

    tasks = {}
    for port, dev in enumerate(endpoints, start=1):
        if dev is not None:
            for bar in (0, 1):
                tasks[(port, bar)] = cocotb.start_soon(read_all(port, bar, dev))
    for (port, bar), task in tasks.items():
        results = await task
        bad = [f"0x{offset:03x}" for offset, data, read in results if read != data]
        checks.check(f"port {port} BAR{bar}: concurrent read back", not bad, f"mismatch at {bad}")

    # Scan devices 1 to 31 behind every downstream port
    for port, bridge in enumerate(bridges, start=1):
        await scan_absent(host, checks, bridge, port)

    await ClockCycles(dut.clk, 200)


def finish(log, build, checks, bench, host):
    """Fold adapter errors and request time-outs into the checks, report and fail on any failure."""
    bench.running = False
    errors = bench.errors()
    checks.check("port protocol and credits", not errors, "; ".join(errors[:20]))
    checks.check("no request timed out", not host.timeouts, "; ".join(host.timeouts[:10]))

    # The endpoints issue no requests, so no completion may leave a downstream port
    for link in bench.downstream:
        checks.check(f"{link.name}: no completion sent toward the endpoint", not link.tx_completions,
                     "; ".join(link.tx_completions[:5]))
    for link in [bench.upstream] + list(bench.downstream):
        log.info("%s: %d TLPs into the switch, %d out of it", link.name, link.rx_tlps, link.tx_tlps)
    log.info("simulated %d cycles", bench.cycles)
    results = os.environ.get("QPS_RESULTS")
    if results:
        with open(results, "w") as handle:
            json.dump({"build": build, "passed": checks.passed, "failed": checks.failed}, handle, indent=1)
    log.info("cocotb %s: %d passed, %d failed", build, len(checks.passed), len(checks.failed))
    assert not checks.failed, f"{len(checks.failed)} checks failed: {checks.failed[:5]}"
