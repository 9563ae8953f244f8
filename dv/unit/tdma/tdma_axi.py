"""AXI4 subordinate for the DMA tests: memory, reordering, error injection and checks."""

import random

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

PAGE = 4096


def beat_span(addr, size, beat):
    """Byte range [lo, hi) of one INCR beat."""
    width = 1 << size
    aligned = addr & ~(width - 1)
    lo = addr if beat == 0 else aligned + beat * width
    return lo, aligned + (beat + 1) * width


class AxiMemory:
    """Memory behind the DMA port with random timing; every request is checked."""

    def __init__(self, dut, base, size, seed, read_latency=(4, 40), write_latency=(4, 40)):
        self.dut = dut
        self.base = base
        self.mem = np.zeros(size, dtype=np.uint8)
        self.rng = random.Random(seed)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.errors = []
        self.cycle = 0
        self.read_poison = set()  # byte addresses that answer SLVERR on R
        self.write_poison = set()  # byte addresses whose burst answers an error on B
        self.write_poison_resp = 2
        self.read_allowed = set()  # bytes a read may touch
        self.write_allowed = set()  # bytes a write may strobe
        self.written = {}  # byte address -> times strobed
        self.ready_prob = 0.7
        self.w_ready_rule = None  # cycle -> WREADY while a burst is open, in place of ready_prob
        self.aw_ready_rule = None  # cycle -> AWREADY, in place of ready_prob
        self.aw_inside_box = False  # every byte an AW addresses must be in write_allowed
        self.aw_shown_cycle = None  # first cycle the AW on the port was seen valid
        self.b_rule = None  # due bursts -> burst to answer or None, in place of the random pick
        self.beat_prob = 0.85
        self.outstanding_writes = []  # (lo, hi, id) from AW until B handshake
        self.aw_log = []  # (cycle, lo, hi)
        self.b_error_cycle = None
        self.reads = []
        self.writes = []
        self.ar_log = []  # (addr, len, size) of every accepted AR
        self.max_writes_out = 0
        self.max_reads_out = 0
        self.strobed_after_error = 0  # W beats with strobes accepted after a B error
        self.poison_sent = []  # (cycle, addresses of other reads still owing beats)
        self.aw_queue = []

    def in_reset(self):
        """Drop every transfer in flight; the memory partner shares the DMA reset."""
        if int(self.dut.rst_ni.value):
            return False
        self.reads = []
        self.writes = []
        self.aw_queue = []
        self.aw_shown_cycle = None
        return True

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # ADDRESS CHECKS
    def check_ax(self, kind, ident, addr, length, size, burst):
        if burst != 1:
            self.error(f"{kind} burst type {burst}")
        if length > 15:
            self.error(f"{kind} len {length} over 15")
        if size not in (4, 6):
            self.error(f"{kind} size {size}")
        if kind == "AR" and addr & 15:
            self.error(f"{kind} address {addr:#x} not 16-byte aligned")
        lo, _ = beat_span(addr, size, 0)
        _, hi = beat_span(addr, size, length)
        if (lo // PAGE) != ((hi - 1) // PAGE):
            self.error(f"{kind} {addr:#x} len {length} size {size} crosses 4 KiB")
        if kind == "AR":
            for a in range(lo, hi):
                if a not in self.read_allowed:
                    self.error(f"AR id {ident} reads {a:#x} outside the box")
                    break
        return lo, hi

    # TASKS
    def start(self, cocotb_start):
        for coro in (self._clock_count(), self._ar(), self._r(), self._aw(), self._w(), self._b(),
                     self._stability()):
            cocotb_start(coro)

    async def _clock_count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    async def _stability(self):
        """Valid held and payload stable until ready on AR, AW and W."""
        dut = self.dut
        channels = {
            "AR": ("m_axi_arvalid", "m_axi_arready", ["m_axi_arid", "m_axi_araddr", "m_axi_arlen",
                                                      "m_axi_arsize"]),
            "AW": ("m_axi_awvalid", "m_axi_awready", ["m_axi_awid", "m_axi_awaddr", "m_axi_awlen",
                                                      "m_axi_awsize"]),
            "W": ("m_axi_wvalid", "m_axi_wready", ["m_axi_wdata", "m_axi_wstrb", "m_axi_wlast"]),
        }
        pending = {}
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not dut.rst_ni.value:
                pending = {}
                continue
            for name, (valid, ready, payload) in channels.items():
                v = int(getattr(dut, valid).value)
                if name in pending:
                    if not v:
                        self.error(f"{name} valid dropped before ready")
                    elif [int(getattr(dut, p).value) for p in payload] != pending[name]:
                        self.error(f"{name} payload changed before ready")
                pending.pop(name, None)
                if v and not int(getattr(dut, ready).value):
                    pending[name] = [int(getattr(dut, p).value) for p in payload]

    async def _ar(self):
        dut = self.dut
        dut.m_axi_arready.value = 0
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset():
                dut.m_axi_arready.value = 0
                continue
            if int(dut.m_axi_arready.value) and int(dut.m_axi_arvalid.value):
                ident = int(dut.m_axi_arid.value)
                addr = int(dut.m_axi_araddr.value)
                length = int(dut.m_axi_arlen.value)
                size = int(dut.m_axi_arsize.value)
                self.check_ax("AR", ident, addr, length, size, int(dut.m_axi_arburst.value))
                self.ar_log.append((addr, length, size))
                if any(r["id"] == ident for r in self.reads):
                    self.error(f"ARID {ident} reused while outstanding")
                due = self.cycle + self.rng.randint(*self.read_latency)
                self.reads.append({"id": ident, "addr": addr, "len": length, "size": size,
                                   "beat": 0, "due": due})
                self.max_reads_out = max(self.max_reads_out, len(self.reads))
            dut.m_axi_arready.value = int(self.rng.random() < self.ready_prob)

    async def _r(self):
        dut = self.dut
        dut.m_axi_rvalid.value = 0
        current = None
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset():
                current = None
                dut.m_axi_rvalid.value = 0
                continue
            if current is not None and int(dut.m_axi_rready.value):
                current["beat"] += 1
                if current["beat"] > current["len"]:
                    self.reads.remove(current)
                current = None
            if current is None:
                dut.m_axi_rvalid.value = 0
                ready = [r for r in self.reads if r["due"] <= self.cycle]
                if ready and self.rng.random() < self.beat_prob:
                    current = self.rng.choice(ready)
                    lo, hi = beat_span(current["addr"], current["size"], current["beat"])
                    lane0 = lo & ~63
                    data = bytearray(64)
                    for a in range(lo, hi):
                        data[a - lane0] = self.mem[a - self.base]
                    poison = any(a in self.read_poison for a in range(lo, hi))
                    if poison:
                        self.poison_sent.append((self.cycle, [r["addr"] for r in self.reads
                                                              if r is not current]))
                    dut.m_axi_rid.value = current["id"]
                    dut.m_axi_rdata.value = int.from_bytes(data, "little")
                    dut.m_axi_rresp.value = 2 if poison else 0
                    dut.m_axi_rlast.value = int(current["beat"] == current["len"])
                    dut.m_axi_rvalid.value = 1

    async def _aw(self):
        dut = self.dut
        dut.m_axi_awready.value = 0
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset():
                dut.m_axi_awready.value = 0
                continue
            if int(dut.m_axi_awready.value) and int(dut.m_axi_awvalid.value):
                ident = int(dut.m_axi_awid.value)
                addr = int(dut.m_axi_awaddr.value)
                length = int(dut.m_axi_awlen.value)
                size = int(dut.m_axi_awsize.value)
                lo, hi = self.check_ax("AW", ident, addr, length, size,
                                       int(dut.m_axi_awburst.value))
                if addr not in self.write_allowed:
                    self.error(f"AW {addr:#x} starts outside the box")
                if self.aw_inside_box:
                    outside = [a for a in range(lo, hi) if a not in self.write_allowed]
                    if outside:
                        self.error(f"AW {addr:#x} len {length} size {size} addresses "
                                   f"{outside[0]:#x} outside the box")
                # an AW presented before the error must stay until AWREADY
                shown = self.aw_shown_cycle if self.aw_shown_cycle is not None else self.cycle
                if self.b_error_cycle is not None and shown > self.b_error_cycle + 1:
                    self.error(f"AW {addr:#x} accepted after a write error")
                burst = {"id": ident, "addr": addr, "len": length, "size": size, "beat": 0,
                         "lo": None, "hi": None, "error": False, "aw_cycle": self.cycle,
                         "shown_cycle": shown}
                self.aw_queue.append(burst)
                self.aw_log.append(burst)
                if any(w["id"] == ident for w in self.writes):
                    self.error(f"AWID {ident} reused while outstanding")
                self.writes.append(burst)
                self.max_writes_out = max(self.max_writes_out, len(self.writes))
                self.aw_shown_cycle = None
            elif int(dut.m_axi_awvalid.value) and self.aw_shown_cycle is None:
                self.aw_shown_cycle = self.cycle
            if self.aw_ready_rule:
                dut.m_axi_awready.value = int(self.aw_ready_rule(self.cycle))
            else:
                dut.m_axi_awready.value = int(self.rng.random() < self.ready_prob)

    async def _w(self):
        dut = self.dut
        dut.m_axi_wready.value = 0
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset():
                dut.m_axi_wready.value = 0
                continue
            if int(dut.m_axi_wready.value) and int(dut.m_axi_wvalid.value):
                if not self.aw_queue:
                    self.error("W beat without an accepted AW")
                    continue
                burst = self.aw_queue[0]
                lo, hi = beat_span(burst["addr"], burst["size"], burst["beat"])
                strb = int(dut.m_axi_wstrb.value)
                data = int(dut.m_axi_wdata.value).to_bytes(64, "little")
                lane0 = lo & ~63
                if strb and self.b_error_cycle is not None and self.cycle > self.b_error_cycle:
                    self.strobed_after_error += 1
                for lane in range(64):
                    if (strb >> lane) & 1:
                        a = lane0 + lane
                        if not lo <= a < hi:
                            self.error(f"WSTRB lane {lane} outside beat {lo:#x}-{hi:#x}")
                            continue
                        if a not in self.write_allowed:
                            self.error(f"W strobes {a:#x} outside the box")
                        if any(a in self.write_poison for a in range(lo, hi)):
                            burst["error"] = True
                        self.written[a] = self.written.get(a, 0) + 1
                        burst["lo"] = a if burst["lo"] is None else min(burst["lo"], a)
                        burst["hi"] = a + 1 if burst["hi"] is None else max(burst["hi"], a + 1)
                        self.mem[a - self.base] = data[lane]
                for a in range(lo, hi):
                    if a in self.write_poison:
                        burst["error"] = True
                last = int(dut.m_axi_wlast.value)
                if last != int(burst["beat"] == burst["len"]):
                    self.error(f"WLAST {last} on beat {burst['beat']} of len {burst['len']}")
                burst["beat"] += 1
                if burst["beat"] > burst["len"]:
                    self.aw_queue.pop(0)
                    burst["due"] = self.cycle + self.rng.randint(*self.write_latency)
            if self.w_ready_rule:
                ready = bool(self.aw_queue) and self.w_ready_rule(self.cycle)
            else:
                ready = bool(self.aw_queue) and self.rng.random() < self.ready_prob
            dut.m_axi_wready.value = int(ready)

    async def _b(self):
        dut = self.dut
        dut.m_axi_bvalid.value = 0
        current = None
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset():
                current = None
                dut.m_axi_bvalid.value = 0
                continue
            if current is not None and int(dut.m_axi_bready.value):
                current["b_cycle"] = self.cycle
                if current["error"] and self.b_error_cycle is None:
                    self.b_error_cycle = self.cycle
                self.writes.remove(current)
                current = None
            if current is None:
                dut.m_axi_bvalid.value = 0
                done = [w for w in self.writes if "due" in w and w["due"] <= self.cycle]
                if self.b_rule:
                    current = self.b_rule(done)
                elif done and self.rng.random() < 0.85:
                    current = self.rng.choice(done)
                if current is not None:
                    dut.m_axi_bid.value = current["id"]
                    dut.m_axi_bresp.value = self.write_poison_resp if current["error"] else 0
                    dut.m_axi_bvalid.value = 1

    def overlapping_pairs(self):
        """Pairs of write bursts with overlapping strobed bytes, in AW order."""
        count = 0
        for i, first in enumerate(self.aw_log):
            for second in self.aw_log[i + 1:]:
                if first["lo"] is not None and second["lo"] is not None and \
                        first["lo"] < second["hi"] and second["lo"] < first["hi"]:
                    count += 1
        return count

    def overlap_errors(self):
        """Bursts whose strobed bytes overlap a burst that had no B response at their AW."""
        found = []
        for i, first in enumerate(self.aw_log):
            for second in self.aw_log[i + 1:]:
                if first["lo"] is None or second["lo"] is None:
                    continue
                outstanding = second["aw_cycle"] < first.get("b_cycle", 1 << 60)
                if outstanding and first["lo"] < second["hi"] and second["lo"] < first["hi"]:
                    found.append(f"AW {second['addr']:#x} at {second['aw_cycle']} overlaps "
                                 f"{first['addr']:#x} whose B came at {first.get('b_cycle')}")
        return found

    # MEMORY ACCESS
    def fill_random(self, seed):
        rng = np.random.default_rng(seed)
        self.mem[:] = rng.integers(0, 256, size=self.mem.size, dtype=np.uint8)

    def read(self, addr, count):
        return self.mem[addr - self.base:addr - self.base + count]
