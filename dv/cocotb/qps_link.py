# Switch port links for cocotbext-pcie

import collections

import cocotb
from cocotb.triggers import Event, FallingEdge

from cocotbext.pcie.core.dllp import Dllp, FcType
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp

FC_FIELDS = ("ph", "nph", "cplh", "pd", "npd", "cpld")
FC_BITS = {"ph": 8, "nph": 8, "cplh": 8, "pd": 12, "npd": 12, "cpld": 12}
FC_CLASS_FIELDS = {FcType.P: ("ph", "pd"), FcType.NP: ("nph", "npd"), FcType.CPL: ("cplh", "cpld")}
FC_TIMER_FIELD = {FcType.P: "next_fc_p_tx", FcType.NP: "next_fc_np_tx", FcType.CPL: "next_fc_cpl_tx"}
FC_STRUCT_BITS = 60
FC_INF_BITS = 6
DWORDS_BITS = 5


def unpack_fc(value):
    fields = {}
    shift = FC_STRUCT_BITS
    for name in FC_FIELDS:
        shift -= FC_BITS[name]
        fields[name] = (value >> shift) & ((1 << FC_BITS[name]) - 1)
    return fields


def pack_fc(fields):
    value = 0
    for name in FC_FIELDS:
        value = (value << FC_BITS[name]) | (fields[name] & ((1 << FC_BITS[name]) - 1))
    return value


def pack_inf(flags):
    value = 0
    for name in FC_FIELDS:
        value = (value << 1) | int(bool(flags[name]))
    return value


def tlp_credit_need(header):
    """Credit class, header credits and data credits of a TLP from its first bytes."""
    fmt = header[0] >> 5
    kind = header[0] & 0x1F
    length = ((header[2] & 0x03) << 8) | header[3]
    if fmt & 0x4:
        return None
    if kind in (0b00000, 0b00001):
        fc_class = FcType.P if (fmt & 0x2) and kind == 0 else FcType.NP
    elif kind in (0b00010, 0b00100, 0b00101, 0b01100, 0b01101, 0b01110):
        fc_class = FcType.NP
    elif kind & 0x18 == 0x10:
        fc_class = FcType.P
    elif kind in (0b01010, 0b01011):
        fc_class = FcType.CPL
    else:
        return None
    data = 0
    if fmt & 0x2:
        data = ((length or 1024) + 3) // 4
    return fc_class, 1, data


def credit_fits(limit, consumed, need, bits):
    half = 1 << (bits - 1)
    return ((limit - (consumed + need)) & ((1 << bits) - 1)) <= half


class SwitchLink(SimPort):
    """Data link layer model of one switch port, seen by cocotbext-pcie as a link partner."""

    def __init__(self, name, beat_bits, lanes, expected_credits, rng, ready_ratio=0.8, gap_ratio=0.1):
        super().__init__(fc_init=[[1] * 6] * 8)
        self.name = name
        self.beat_bits = beat_bits
        self.beat_bytes = beat_bits // 8
        self.beat_dwords = beat_bits // 32
        self.lanes = lanes
        self.expected_credits = expected_credits
        self.rng = rng
        self.ready_ratio = ready_ratio
        self.gap_ratio = gap_ratio
        self.max_link_speed = 5
        self.max_link_width = lanes
        self.rx_handler = self._accept_tlp
        self.errors = []

        # Link state
        self.fc_seen = False
        self.active = False
        self.active_event = Event()
        self.link_up = 0
        self.link_event = Event()

        # Switch credits (unwrapped) and our count of what it received
        self.adv_previous = None
        self.adv_total = {}
        self.received_total = dict.fromkeys(FC_FIELDS, 0)
        self.initial_credits = None

        # Partner credits as seen by the switch
        self.limit = dict.fromkeys(FC_FIELDS, 0)
        self.infinite = dict.fromkeys(FC_FIELDS, False)
        self.consumed = dict.fromkeys(FC_FIELDS, 0)

        # Receive driver
        self.rx_pending = collections.deque()
        self.rx_beats = None
        self.rx_index = 0
        self.rx_gap = 0
        self.rx_last_dwords = 0
        self.rx_tlps = 0

        # Transmit sink
        self.tx_ready = 1
        self.tx_buffer = None
        self.tx_need = None
        self.tx_held = None
        self.tx_tlps = 0
        self.tx_completions = []
        self.tx_queue_out = collections.deque()
        self.tx_queue_event = Event()
        cocotb.start_soon(self._run_deliver())

    def error(self, text):
        message = f"{self.name}: {text}"
        self.errors.append(message)
        self.log.error(message)

    # Hold DLLPs back until the switch port is ready for FC initialization
    async def handle_tx(self, pkt):
        if not self.active:
            await self.active_event.wait()
            if isinstance(pkt, Dllp):
                # Drop the DLLP built before the credits were known; the next one is rebuilt
                return
        await super().handle_tx(pkt)

    async def ext_recv(self, pkt):
        if not self.active:
            return
        await super().ext_recv(pkt)

    async def _accept_tlp(self, tlp):
        self.rx_pending.append(tlp)

    async def _run_deliver(self):
        while True:
            while not self.tx_queue_out:
                self.tx_queue_event.clear()
                await self.tx_queue_event.wait()
            await self.send(self.tx_queue_out.popleft())

    async def wait_link(self):
        if not self.link_up:
            await self.link_event.wait()

    # Start FC initialization with the credits the switch advertised
    def _start_link(self):
        state = self.fc_state[0]
        for name in FC_FIELDS:
            counter = getattr(state, name)
            counter.rx_initial_allocation = self.initial_credits[name]
            counter.rx_credits_allocated = self.adv_total[name] & counter.rx_field_mask
            counter.rx_credits_received = 0
        self.active = True
        self.active_event.set()

    def _track_advertised(self, adv):
        for name in FC_FIELDS:
            bits = FC_BITS[name]
            delta = (adv[name] - self.adv_previous[name]) & ((1 << bits) - 1)
            if delta > (1 << (bits - 1)):
                self.error(f"fc_adv.{name} moved by {delta}, more than half the field")
            self.adv_total[name] += delta
            outstanding = self.adv_total[name] - self.received_total[name]
            header = name[:-1] + "h" if name.endswith("d") else name
            header_credits = self.initial_credits[header]
            bound = header_credits if name.endswith("h") else 32 * header_credits
            if outstanding > bound:
                self.error(f"{outstanding} {name} credits outstanding, above {bound}")
        self.adv_previous = adv
        if not self.active:
            return
        state = self.fc_state[0]
        changed = False
        for fc_class, (header, data) in FC_CLASS_FIELDS.items():
            for name in (header, data):
                counter = getattr(state, name)
                target = self.adv_total[name] & counter.rx_field_mask
                if counter.rx_credits_allocated != target:
                    counter.rx_credits_allocated = target
                    setattr(state, FC_TIMER_FIELD[fc_class], 0)
                    changed = True
        if changed:
            self.start_fc_update_timer()

    def _update_link(self, fc_valid, fc_adv, link_disable, hot_reset):
        if fc_valid and not self.fc_seen:
            self.fc_seen = True
            self.initial_credits = unpack_fc(fc_adv)
            self.adv_previous = dict(self.initial_credits)
            self.adv_total = dict(self.initial_credits)
            for name in FC_FIELDS:
                if self.initial_credits[name] != self.expected_credits[name]:
                    self.error(f"initial {name} credits {self.initial_credits[name]}, "
                               f"expected {self.expected_credits[name]}")
        elif self.fc_seen and not fc_valid:
            self.error("fc_valid fell after FC initialization")
            self.fc_seen = False
            self.link_up = 0
            self.link_event.clear()
            return
        if not self.fc_seen:
            return

        self._track_advertised(unpack_fc(fc_adv))

        if not self.active and not link_disable and not hot_reset:
            self._start_link()
        if self.link_up and (link_disable or hot_reset):
            self.error("link_disable or hot_reset asserted while the link is up")
        if self.active and not self.link_up and self.fc_state[0].initialized.is_set():
            self.link_up = 1
            self.link_event.set()
            self.log.info("%s: link up", self.name)

        state = self.fc_state[0]
        for name in FC_FIELDS:
            counter = getattr(state, name)
            self.infinite[name] = counter.tx_is_infinite()
            self.limit[name] = counter.tx_credit_limit & ((1 << FC_BITS[name]) - 1)

    def _receive_cycle(self):
        idle = (0, 0, 0, 0, 0, 0)
        if not self.link_up:
            return idle
        if self.rx_beats is None:
            if not self.rx_pending:
                return idle
            data = bytes(self.rx_pending[0].pack())
            need = tlp_credit_need(data)
            if need is None:
                self.error(f"cannot classify TLP {self.rx_pending[0]!r}")
                self.rx_pending.popleft()
                return idle
            fc_class, header_need, data_need = need
            header, data_field = FC_CLASS_FIELDS[fc_class]
            header_free = self.adv_total[header] - self.received_total[header]
            data_free = self.adv_total[data_field] - self.received_total[data_field]
            if header_free < header_need or data_free < data_need:
                return idle
            self.rx_pending.popleft()
            self.received_total[header] += header_need
            self.received_total[data_field] += data_need
            dwords = len(data) // 4
            self.rx_beats = [data[offset:offset + self.beat_bytes]
                             for offset in range(0, len(data), self.beat_bytes)]
            self.rx_last_dwords = dwords - (len(self.rx_beats) - 1) * self.beat_dwords
            self.rx_index = 0
            self.rx_gap = 0
            self.rx_tlps += 1
        if self.rx_gap:
            self.rx_gap -= 1
            return idle
        chunk = self.rx_beats[self.rx_index]
        sop = int(self.rx_index == 0)
        eop = int(self.rx_index == len(self.rx_beats) - 1)
        beat = (1, sop, eop, 0, int.from_bytes(chunk, "little"), self.rx_last_dwords if eop else 0)
        self.rx_index += 1
        if eop:
            self.rx_beats = None
        elif self.rng.random() < self.gap_ratio:
            # Keep receive gaps short, well inside the RX gap limit
            self.rx_gap = self.rng.randint(1, 3)
        return beat

    def _transmit_cycle(self, valid, sop, eop, nullify, data, dwords):
        beat = (sop, eop, nullify, data, dwords)
        if self.tx_held is not None and (not valid or beat != self.tx_held):
            self.error("transmit beat changed or withdrawn before it was accepted")
        if not self.link_up:
            self.tx_ready = 1
        else:
            self.tx_ready = int(self.rng.random() < self.ready_ratio)
        self.tx_held = beat if valid and not self.tx_ready else None
        if not (valid and self.tx_ready):
            return

        if sop:
            if self.tx_buffer is not None:
                self.error("sop while a transmit TLP is open")
            self.tx_buffer = bytearray()
            header = data.to_bytes(self.beat_bytes, "little")[:16]
            self.tx_need = tlp_credit_need(header)
            if self.tx_need is None:
                self.error(f"transmit TLP with unknown Fmt/Type 0x{header[0]:02x}")
            else:
                self._consume(self.tx_need, 1)
        elif self.tx_buffer is None:
            self.error("transmit beat outside a TLP")
            return

        if not eop:
            self.tx_buffer.extend(data.to_bytes(self.beat_bytes, "little"))
            return
        if nullify:
            if self.tx_need is not None:
                self._consume(self.tx_need, -1)
            self.tx_buffer = None
            self.log.info("%s: nullified transmit TLP", self.name)
            return
        if not 1 <= dwords <= self.beat_dwords:
            self.error(f"eop dwords {dwords} outside 1..{self.beat_dwords}")
            dwords = self.beat_dwords
        self.tx_buffer.extend(data.to_bytes(self.beat_bytes, "little")[:dwords * 4])
        packet = bytes(self.tx_buffer)
        self.tx_buffer = None
        if not self.link_up:
            return
        try:
            tlp = Tlp.unpack(packet)
        except Exception as exc:
            self.error(f"undecodable transmit TLP {packet[:16].hex()} ({exc})")
            return
        expected_bytes = tlp.get_header_size() + (tlp.length * 4 if tlp.has_data() else 0) + (4 if tlp.td else 0)
        if len(packet) != expected_bytes:
            self.error(f"transmit TLP of {len(packet)} bytes, header says {expected_bytes}: {tlp!r}")
            return
        if not tlp.check():
            self.error(f"malformed transmit TLP {tlp!r}")
            return
        self.tx_tlps += 1
        if tlp.is_completion():
            self.tx_completions.append(f"{tlp.fmt_type.name} {tlp.status.name} to {tlp.requester_id} tag {tlp.tag}")
        self.tx_queue_out.append(tlp)
        self.tx_queue_event.set()

    # Check and take partner credits at sop, give them back on nullify
    def _consume(self, need, sign):
        fc_class, header_need, data_need = need
        for name, amount in zip(FC_CLASS_FIELDS[fc_class], (header_need, data_need)):
            if amount == 0 or self.infinite[name]:
                continue
            bits = FC_BITS[name]
            if sign > 0 and not credit_fits(self.limit[name], self.consumed[name], amount, bits):
                self.error(f"TLP sent beyond {name} CREDIT_LIMIT {self.limit[name]} "
                           f"(consumed {self.consumed[name]}, need {amount})")
            self.consumed[name] = (self.consumed[name] + sign * amount) & ((1 << bits) - 1)

    def cycle(self, outputs):
        """Advance one clock with the switch outputs of this port; returns its inputs."""
        self._update_link(outputs["fc_valid"], outputs["fc_adv"],
                          outputs.get("link_disable", 0), outputs.get("hot_reset", 0))
        self._transmit_cycle(outputs["tx_valid"], outputs["tx_sop"], outputs["tx_eop"],
                             outputs["tx_nullify"], outputs["tx_data"], outputs["tx_dwords"])
        valid, sop, eop, nullify, data, dwords = self._receive_cycle()
        return {
            "rx_valid": valid,
            "rx_sop": sop,
            "rx_eop": eop,
            "rx_nullify": nullify,
            "rx_data": data,
            "rx_dwords": dwords,
            "tx_ready": self.tx_ready,
            "link_up": self.link_up,
            "link_speed": 5,
            "link_width": self.lanes,
            "fc_limit": pack_fc(self.limit) if self.link_up else 0,
            "fc_inf": pack_inf(self.infinite) if self.link_up else 0,
            "fc_limit_valid": self.link_up,
        }


class SwitchBench:
    """Drives every port of the switch top from its SwitchLink once per clock."""

    INPUT_WIDTHS = {
        "rx_valid": 1, "rx_sop": 1, "rx_eop": 1, "rx_nullify": 1, "rx_data": None,
        "rx_dwords": DWORDS_BITS, "tx_ready": 1, "link_up": 1, "link_speed": 4,
        "link_width": 6, "fc_limit": FC_STRUCT_BITS, "fc_inf": FC_INF_BITS, "fc_limit_valid": 1,
    }
    STATUS_WIDTHS = {"tx_valid": 1, "fc_valid": 1, "fc_adv": FC_STRUCT_BITS}
    BEAT_WIDTHS = {"tx_sop": 1, "tx_eop": 1, "tx_nullify": 1, "tx_data": None, "tx_dwords": DWORDS_BITS}

    def __init__(self, dut, upstream, downstream, down_bits):
        self.dut = dut
        self.upstream = upstream
        self.downstream = downstream
        self.down_bits = down_bits
        self.cycles = 0
        self.written = {}
        self.handles = {}
        self.running = True

    def _handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def _read(self, name):
        return int(self._handle(name).value)

    def _write(self, name, value):
        if self.written.get(name) != value:
            self.written[name] = value
            self._handle(name).value = value

    def initialize(self):
        for name in self.INPUT_WIDTHS:
            self._write(f"up_{name}", 0)
            self._write(f"dn_{name}", 0)

    def _sample(self, prefix, count, beat_bits, extra):
        """Split the output vectors of one side into per-port dictionaries."""
        ports = [dict(tx_sop=0, tx_eop=0, tx_nullify=0, tx_data=0, tx_dwords=0) for _ in range(count)]
        names = dict(self.STATUS_WIDTHS)
        names.update(extra)
        for name, bits in names.items():
            vector = self._read(f"{prefix}_{name}")
            for index in range(count):
                ports[index][name] = (vector >> (index * bits)) & ((1 << bits) - 1)
        if any(port["tx_valid"] for port in ports):
            for name, bits in self.BEAT_WIDTHS.items():
                bits = bits or beat_bits
                vector = self._read(f"{prefix}_{name}")
                for index in range(count):
                    if ports[index]["tx_valid"]:
                        ports[index][name] = (vector >> (index * bits)) & ((1 << bits) - 1)
        return ports

    async def run(self):
        clock = self.dut.clk
        count = len(self.downstream)
        while self.running:
            await FallingEdge(clock)
            self.cycles += 1
            up_outputs = self._sample("up", 1, 512, {})[0]
            down_outputs = self._sample("dn", count, self.down_bits, {"link_disable": 1, "hot_reset": 1})

            up_inputs = self.upstream.cycle(up_outputs)
            down_inputs = [link.cycle(outputs) for link, outputs in zip(self.downstream, down_outputs)]

            for name, bits in self.INPUT_WIDTHS.items():
                self._write(f"up_{name}", up_inputs[name])
                field_bits = bits or self.down_bits
                value = 0
                for index in reversed(range(count)):
                    value = (value << field_bits) | down_inputs[index][name]
                self._write(f"dn_{name}", value)

    def errors(self):
        result = []
        for link in [self.upstream] + list(self.downstream):
            result.extend(link.errors)
        return result
