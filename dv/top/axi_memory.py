import itertools
import logging
from dataclasses import dataclass, field

from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiRSource,
                                        AxiWSink)

import cover_points
from axi_checker import BEAT_BYTES, strobe_runs


def pause_pattern(rng, probability):
    """Endless pause generator: True (stall) with the given probability each cycle."""
    if probability <= 0:
        return itertools.repeat(False)
    return (rng.random() < probability for _ in itertools.count())


@dataclass
class MemoryTiming:
    read_latency: tuple = (2, 12)  # cycles from AR to first beat
    write_latency: tuple = (2, 12)  # cycles from last W beat to commit and B
    ar_stall: float = 0.0
    r_stall: float = 0.0
    aw_stall: float = 0.0
    w_stall: float = 0.0
    b_stall: float = 0.0
    interleave: bool = True  # R beats of different IDs interleave
    reorder: bool = True  # bursts complete out of issue order
    # (burst, cycle) -> commit cycle, or None to be asked again next cycle
    commit_rule: object = None


# AXI MEMORY
@dataclass
class ReadBurst:
    arid: int
    beats: list  # (address, data bytes, resp)
    ready_cycle: int
    sent: int = 0


@dataclass
class WriteBurst:
    awid: int
    address: int
    beats_total: int
    size: int
    writes: list = field(default_factory=list)  # (address, bytes)
    beats: int = 0
    commit_cycle: int = 0
    last_w_cycle: int = 0
    resp: int = 0


class AxiMemory:
    """AXI4 subordinate over a GlobalMemory with latency, reordering and error injection.

    cocotbext-axi supplies the channel endpoints and their pause generators. Its AxiRam
    serves one burst at a time in order, which cannot show 32 reads in flight at 160
    cycles or out-of-order completion, so the scheduling lives here.
    """

    def __init__(self, dut, memory, faults, timing, rng):
        self.memory = memory
        self.faults = faults
        self.timing = timing
        self.rng = rng
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.bus_b = bus.write.b
        reset = dut.rst_n
        self.ar = AxiARSink(bus.read.ar, dut.clk, reset, False)
        self.r = AxiRSource(bus.read.r, dut.clk, reset, False)
        self.aw = AxiAWSink(bus.write.aw, dut.clk, reset, False)
        self.w = AxiWSink(bus.write.w, dut.clk, reset, False)
        self.b = AxiBSource(bus.write.b, dut.clk, reset, False)
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.log.setLevel(logging.WARNING)
        self.set_timing(timing)
        self.reads = []
        self.writes = []  # in AW order, awaiting their W beats
        self.committing = []
        self.held = []  # bursts whose commit cycle the commit rule has not given yet
        self.last_commit = {}
        self.current_read = None
        self.error_events = []  # (kind, burst address, beat address)
        self.reset_state()

    def set_timing(self, timing):
        self.timing = timing
        self.ar.set_pause_generator(pause_pattern(self.rng, timing.ar_stall))
        self.r.set_pause_generator(pause_pattern(self.rng, timing.r_stall))
        self.aw.set_pause_generator(pause_pattern(self.rng, timing.aw_stall))
        self.w.set_pause_generator(pause_pattern(self.rng, timing.w_stall))
        self.b.set_pause_generator(pause_pattern(self.rng, timing.b_stall))

    def reset_state(self):
        """The memory subordinate shares ARESETn with the block: everything in flight is lost."""
        # the cocotbext sources keep their queues through a reset, so empty them here
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self.reads = []
        self.writes = []
        self.committing = []
        self.held = []
        self.responses = []  # (bid, bresp) presented in order, oldest first
        self.last_commit = {}
        self.current_read = None
        self.early_w = []

    def _beat_addresses(self, address, length, size):
        step = 1 << size
        aligned = address & ~(step - 1)
        return [address] + [aligned + n * step for n in range(1, length + 1)]

    def accept_ar(self, ar, cycle):
        arid, address = int(ar.arid), int(ar.araddr)
        length, size = int(ar.arlen), int(ar.arsize)
        beats = []
        for index, beat_address in enumerate(self._beat_addresses(address, length, size)):
            lane0 = beat_address & ~(BEAT_BYTES - 1)
            end = (beat_address & ~((1 << size) - 1)) + (1 << size)
            data = self.memory.read(lane0, BEAT_BYTES)
            resp = 0
            hit = self.faults.read_error(beat_address, end)
            if hit is not None:
                resp = hit[0]
                if all(beat[2] == 0 for beat in beats):
                    cover_points.sample_error("R", index, length + 1)
                self.error_events.append(("read", address, beat_address))
            beats.append((beat_address, bytes(data), resp))
        low, high = self.timing.read_latency
        self.reads.append(ReadBurst(arid, beats, cycle + self.rng.randint(low, high)))

    def accept_aw(self, aw, cycle):
        self.writes.append(WriteBurst(int(aw.awid), int(aw.awaddr), int(aw.awlen) + 1,
                                      int(aw.awsize)))

    def accept_w(self, beat, cycle):
        burst = next((item for item in self.writes if item.beats < item.beats_total), None)
        if burst is None:
            # W may lead its AW, and the channel endpoints may deliver them an edge apart
            self.early_w.append(beat)
            return
        addresses = self._beat_addresses(burst.address, burst.beats_total - 1, burst.size)
        beat_address = addresses[burst.beats]
        lane0 = beat_address & ~(BEAT_BYTES - 1)
        data = int(beat.wdata).to_bytes(BEAT_BYTES, "little")
        strobe = int(beat.wstrb)
        for low, high in strobe_runs(strobe):
            burst.writes.append((lane0 + low, data[low:high]))
        burst.beats += 1
        if burst.beats == burst.beats_total:
            self.writes.remove(burst)
            burst.last_w_cycle = cycle
            if self.timing.commit_rule is not None:
                self.held.append(burst)
                return
            low, high = self.timing.write_latency
            self._schedule(burst, cycle + self.rng.randint(low, high))

    def _schedule(self, burst, commit):
        if not self.timing.reorder:
            commit = max(commit, max(self.last_commit.values(), default=0) + 1)
        commit = max(commit, self.last_commit.get(burst.awid, 0) + 1)
        self.last_commit[burst.awid] = commit
        burst.commit_cycle = commit
        self.committing.append(burst)

    def tick(self, cycle):
        """Per-cycle work after the edge: take requests, commit writes, feed R and B."""
        while not self.ar.empty():
            self.accept_ar(self.ar.recv_nowait(), cycle)
        while not self.aw.empty():
            self.accept_aw(self.aw.recv_nowait(), cycle)
        early, self.early_w = self.early_w, []
        for beat in early:
            self.accept_w(beat, cycle)
        while not self.w.empty():
            self.accept_w(self.w.recv_nowait(), cycle)
        for burst in list(self.held):
            commit = self.timing.commit_rule(burst, cycle)
            if commit is not None:
                self.held.remove(burst)
                self._schedule(burst, max(commit, cycle))

        # commit writes whose time has come, in random order among IDs
        due = [burst for burst in self.committing if burst.commit_cycle <= cycle]
        for burst in due:
            self.committing.remove(burst)
            hit = None
            for address, data in burst.writes:
                hit = hit or self.faults.write_error(address, address + len(data))
            if hit is None:
                for address, data in burst.writes:
                    self.memory.write(address, data)
            else:
                self.error_events.append(("write", burst.address, hit[1]))
                step_bits = burst.size
                beat = ((hit[1] >> step_bits) - (burst.address >> step_bits))
                cover_points.sample_error("B", beat, burst.beats_total)
            if self.timing.commit_rule is not None:
                self.responses.append((burst.awid, 0 if hit is None else hit[0]))
                continue
            transaction = self.b._transaction_obj()
            transaction.bid = burst.awid
            transaction.bresp = 0 if hit is None else hit[0]
            self.b.send_nowait(transaction)
        if self.timing.commit_rule is not None:
            self._present_b()

        # read data, up to two beats queued at the R source
        while self.r.count() < 2:
            burst = self._next_read(cycle)
            if burst is None:
                break
            beat_address, data, resp = burst.beats[burst.sent]
            burst.sent += 1
            transaction = self.r._transaction_obj()
            transaction.rid = burst.arid
            transaction.rdata = int.from_bytes(data, "little")
            transaction.rresp = resp
            transaction.rlast = burst.sent == len(burst.beats)
            self.r.send_nowait(transaction)
            if burst.sent == len(burst.beats):
                self.reads.remove(burst)
                if self.current_read is burst:
                    self.current_read = None

    def _present_b(self):
        """B responses of a commit rule, presented in the cycle after their commit.

        The channel source presents a response one cycle later when it had just taken one
        than when it was idle, so two responses due two cycles apart would be taken one
        cycle apart. Timed sweeps drive the B channel here instead.
        """
        bus = self.bus_b
        if int(bus.bvalid.value) and int(bus.bready.value) and self.responses:
            self.responses.pop(0)
        if self.responses:
            ident, resp = self.responses[0]
            bus.bid.value = ident
            bus.bresp.value = resp
            bus.bvalid.value = 1
        else:
            bus.bvalid.value = 0

    def _next_read(self, cycle):
        if self.current_read is not None and not self.timing.interleave:
            return self.current_read
        ready = [burst for burst in self.reads if burst.ready_cycle <= cycle]
        if not self.timing.reorder:
            ready = ready[:1] if self.reads and self.reads[0].ready_cycle <= cycle else []
        if not ready:
            return None
        burst = self.rng.choice(ready)
        self.current_read = burst
        return burst

    def busy(self):
        return bool(self.reads or self.writes or self.committing or self.held or self.responses
                    or self.early_w
                    or not self.r.idle()
                    or not self.b.idle())
