import bisect
from dataclasses import dataclass, field

import cover_points
from model import commands as cm
from model.engine import TensorEntry, address_ranges, box_rows

BEAT_BYTES = 64

# CONSTANT FIELDS
AXI_INCR = 0b01
AXI_CACHE = 0b0011
AXI_PROT = 0b000
AXI_LOCK = 0
AXI_QOS = 0
READ_TAGS = 32
WRITE_TAGS = 16

AR_FIELDS = ("arid", "araddr", "arlen", "arsize", "arburst", "arcache", "arprot", "arlock",
             "arqos")
AW_FIELDS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot", "awlock",
             "awqos")


def strobe_runs(strobe):
    """(low, high) byte-lane runs of set strobe bits."""
    runs = []
    lane = 0
    while strobe >> lane:
        if (strobe >> lane) & 1:
            start = lane
            while (strobe >> lane) & 1:
                lane += 1
            runs.append((start, lane))
        else:
            lane += 1
    return runs


def burst_range(address, length, size):
    """Bytes AXI assigns to an INCR burst: from the address to the end of its last beat."""
    step = 1 << size
    return address, (address & ~(step - 1)) + (length + 1) * step


# BYTE SETS
class Intervals:
    """A set of bytes kept as sorted, disjoint, non-adjacent [low, high) intervals."""

    def __init__(self, intervals=()):
        self.lows, self.highs = [], []
        for low, high in intervals:
            self.add(low, high)

    def __iter__(self):
        return iter(zip(self.lows, self.highs))

    def __len__(self):
        return len(self.lows)

    def __eq__(self, other):
        return self.lows == other.lows and self.highs == other.highs

    def holding(self, low):
        """The interval that holds byte low, or None."""
        index = bisect.bisect_right(self.lows, low) - 1
        if index >= 0 and low < self.highs[index]:
            return self.lows[index], self.highs[index]
        return None

    def contains(self, low, high):
        found = self.holding(low)
        return found is not None and high <= found[1]

    def overlap(self, low, high):
        """First byte of [low, high) in the set, or None."""
        index = bisect.bisect_right(self.lows, low) - 1
        if index >= 0 and low < self.highs[index]:
            return low
        if index + 1 < len(self.lows) and self.lows[index + 1] < high:
            return self.lows[index + 1]
        return None

    def add(self, low, high):
        if high <= low:
            return
        first = bisect.bisect_left(self.highs, low)
        last = bisect.bisect_right(self.lows, high)
        if first < last:
            low = min(low, self.lows[first])
            high = max(high, self.highs[last - 1])
        self.lows[first:last] = [low]
        self.highs[first:last] = [high]

    def missing(self, other):
        """First byte of other that this set lacks, or None."""
        for low, high in other:
            found = self.holding(low)
            if found is None or found[1] < high:
                return low if found is None else found[1]
        return None


@dataclass
class CommandBytes:
    """In-bounds bytes of one LOAD, STORE or STORE_ACC, and those its bursts have taken."""
    seq: int
    opcode: int
    box: Intervals
    amax: bool = False  # a STORE_ACC that writes its absolute maximum after the tile
    claimed: Intervals = field(default_factory=Intervals)  # addressed by an AR or AW
    written: Intervals = field(default_factory=Intervals)  # strobed W bytes
    rewrite: tuple = None  # the amax element, once its burst may write it again
    amax_seen: bool = False  # the burst of the amax word has been matched
    closed: bool = False  # retired while the AXI port was quiet, so it owns no later burst


@dataclass
class WriteBurst:
    ident: int
    address: int
    size: int
    beats: int
    owner: CommandBytes
    claim: tuple  # (low, high) bytes the burst may write
    aw_cycle: int
    span: tuple = None  # (low, high) in-bounds bytes from AWADDR, the range Store ordering holds
    seen: int = 0
    strobed: list = field(default_factory=list)
    earlier: list = field(default_factory=list)


# CHECKER
class AxiChecker:
    """Protocol and box checks on every AR, AW and W of the manager.

    Every burst is matched to one command: the oldest accepted LOAD (for AR) or store (for
    AW) whose box holds the burst's bytes and has not yet had them, taking first the
    commands that complete. A command's bursts take its in-bounds bytes exactly once, and
    a command that completes has taken all of them.
    """

    def __init__(self, env):
        self.env = env
        self.ar_count = 0
        self.aw_count = 0
        self.aw_cycles = []
        self.max_reads = 0
        self.max_writes = 0
        self.bursts = {"AR": [], "AW": []}  # (address, len, size) of every handshake
        self.write_bursts = None  # a list here collects every WriteBurst with its strobes
        self.reset_state()

    def reset_state(self):
        self.commands = {}  # (queue, seq) -> CommandBytes of the current model
        self.model = None
        self.reads_out = set()
        self.writes_out = {}  # awid -> WriteBurst awaiting B
        self.aw_order = []  # WriteBursts awaiting W beats, in AW order
        self.issue_order = {"R": [], "B": []}  # IDs awaiting R last or B, oldest first

    # COMMANDS
    def _tracked(self, queue):
        """CommandBytes of the accepted commands of a queue that move data, oldest first."""
        model = self.env.model
        if model is None:
            return []
        if model is not self.model:
            self.model, self.commands = model, {}
        opcodes = (cm.OP_LOAD,) if queue == cm.Q_LOAD else (cm.OP_STORE, cm.OP_STORE_ACC)
        tracked = []
        for seq in range(self.env.accepted[queue]):
            key = (queue, seq)
            if key not in self.commands:
                intervals = model.footprints.get(key)
                command = model.commands.get(key)
                if intervals is None or command is None or command.opcode not in opcodes:
                    continue
                box = Intervals(intervals)
                for low, high in self._cancelled_entry_box(queue, seq, command):
                    box.add(low, high)
                self.commands[key] = CommandBytes(seq, command.opcode, box,
                                                  bool(getattr(command, "amax_en", False)))
            tracked.append(self.commands[key])
        return tracked

    def _cancelled_entry_box(self, queue, seq, command):
        """Bytes of a cancelled command's box under the entry of a cancelled TENSOR.

        A TENSOR younger than a faulting command may have written its entry before the fault
        was found, and a younger LOAD or store that had started may use either entry.
        """
        model = self.env.model
        status = {r.seq: r.status for r in model.retirements[queue]}
        if status.get(seq) != "cancel":
            return []
        older = next((number for number in range(seq - 1, -1, -1)
                      if model.commands[(queue, number)].opcode == cm.OP_TENSOR
                      and model.commands[(queue, number)].index == command.tensor), None)
        if older is None or status.get(older) != "cancel":
            return []
        tensor = model.commands[(queue, older)]
        entry = TensorEntry(tensor.esize, tensor.base, list(tensor.extent), list(tensor.stride))
        size = command.size if command.opcode != cm.OP_STORE_ACC else [command.n, 64, 1, 1]
        return [piece for _, (lo, hi), address in box_rows(entry, command.start, size)
                if address is not None
                for piece in address_ranges(address, address + (hi - lo) * entry.esize_bytes)]

    def _owner(self, queue, low, claim_of, exclusive_claims=True, one_beat=False):
        """Oldest tracked command whose box gives the burst a claim not yet taken.

        Commands that the model completes come first. A faulted or cancelled command keeps
        bytes it never moved, and a later command over the same box (a retry after
        HALT_CLEAR) must not lose its bursts to it. A STORE_ACC burst may address box bytes
        that it leaves to a later burst, strobes low, so for it only the bytes already
        written count as taken.
        """
        model = self.env.model
        status = {r.seq: r.status for r in model.retirements[queue]} if model else {}
        tracked = sorted((record for record in self._tracked(queue) if not record.closed),
                         key=lambda record: (status.get(record.seq, "done") != "done",
                                             record.seq))
        amax = self._amax_burst(low, tracked) if one_beat else None
        if amax is not None:
            return amax
        refused = None
        rewrite = None
        owner = None
        for record in tracked:
            claim = claim_of(record)
            if claim is None:
                continue
            exclusive = exclusive_claims or record.opcode != cm.OP_STORE_ACC
            taken = (record.claimed if exclusive else record.written).overlap(*claim)
            if taken is None:
                owner = (record, claim)
                break
            if not exclusive and rewrite is None and self._amax_rewrite(record, claim):
                rewrite = (record, claim)
            refused = refused or (record.seq, taken)
        # only a burst that no command can take as new bytes may be an amax rewrite
        if owner is None and rewrite is not None:
            owner = rewrite
            owner[0].rewrite = (owner[1][0], owner[1][0] + 4)
        if owner is None:
            return None, refused
        addresses = getattr(self.env.model, "amax_addresses", {})
        if one_beat and addresses.get((queue, owner[0].seq)) == low:
            owner[0].amax_seen = True
        return owner

    def _amax_burst(self, low, tracked):
        """The STORE_ACC whose amax word a one-beat burst at low writes, if any.

        The word follows every burst of its tile and comes before every burst of a younger
        store, so a one-beat burst at the word's address is that word once the tile has
        addressed its whole box. Without this, a younger STORE_ACC over the same box could
        take the word as bytes of its own.
        """
        addresses = getattr(self.env.model, "amax_addresses", {})
        for record in sorted(tracked, key=lambda item: item.seq):
            if (record.amax and not record.amax_seen
                    and addresses.get((cm.Q_STORE, record.seq)) == low
                    and record.claimed.missing(record.box) is None):
                record.amax_seen = True
                claim = (low, low + 4)
                if record.written.overlap(*claim) is not None:
                    record.rewrite = claim
                return record, claim
        return None

    @staticmethod
    def _amax_rewrite(record, claim):
        """Whether a burst may write a STORE_ACC's amax element over its own tile.

        The absolute maximum is written after the tile and stands, so when its element lies
        inside the tile's box its 4 bytes are written twice. One burst starting on a 4-byte
        element may write those 4 bytes again; its beat may address more, strobes low.
        """
        low, high = claim
        return record.amax and record.rewrite is None and high - low >= 4 and not low % 4

    # ADDRESS CHANNELS
    def _common(self, kind, payload, tags):
        prefix = kind[:2].lower()
        ident, address = payload[f"{prefix}id"], payload[f"{prefix}addr"]
        length, size = payload[f"{prefix}len"], payload[f"{prefix}size"]
        fail = self.env.fail
        expected = {"burst": AXI_INCR, "cache": AXI_CACHE, "prot": AXI_PROT, "lock": AXI_LOCK,
                    "qos": AXI_QOS}
        for name, value in expected.items():
            if payload[f"{prefix}{name}"] != value:
                fail(f"{kind} Ax{name.upper()} {payload[prefix + name]:#x}, expected {value:#x}")
        if size not in (4, 6):
            fail(f"{kind} size {size} is neither 16 nor 64 bytes")
        if length > 15:
            fail(f"{kind} of {length + 1} beats exceeds 16")
        low, high = burst_range(address, length, size)
        if (low >> 12) != ((high - 1) >> 12):
            fail(f"{kind} {address:#x} len {length} crosses a 4 KiB boundary")
        # 16-byte beats only read or write the tail of a row or run past its last 64-byte
        # boundary, so such a burst never reaches the end of its 64-byte line
        if size == 4 and high // BEAT_BYTES != low // BEAT_BYTES:
            fail(f"{kind} {address:#x} len {length} of 16-byte beats is not the tail of a row "
                 f"or run")
        self.bursts[kind].append((address, length, size))
        if ident >= tags:
            fail(f"{kind} ID {ident} beyond {tags} tags")
        return ident, address, length, size, low, high

    def on_ar(self, payload):
        ident, address, length, size, low, high = self._common("AR", payload, READ_TAGS)
        self.ar_count += 1
        cover_points.sample_read(size, length + 1)
        if address & 0xF:
            self.env.fail(f"AR address {address:#x} not on a 16-byte chunk")
        if ident in self.reads_out:
            self.env.fail(f"ARID {ident} reused while its burst is outstanding")
        self.reads_out.add(ident)
        self.issue_order["R"].append(ident)
        self.max_reads = max(self.max_reads, len(self.reads_out))

        def claim_of(record):
            return (low, high) if record.box.contains(low, high) else None
        owner, claim = self._owner(cm.Q_LOAD, low, claim_of)
        if owner is None:
            where = (f"reads {claim[1]:#x} of LOAD {claim[0]} a second time" if claim
                     else "lies outside the box of every accepted LOAD")
            self.env.fail(f"AR {low:#x}..{high:#x} {where}")
            return
        owner.claimed.add(*claim)
        cover_points.sample_burst("AR", size, low, high, owner.box,
                                  self.env.model.row_starts.get((cm.Q_LOAD, owner.seq), ()))

    def on_aw(self, payload):
        ident, address, length, size, low, high = self._common("AW", payload, WRITE_TAGS)
        self.aw_count += 1
        self.aw_cycles.append(self.env.cycle)
        cover_points.sample_write(size, length + 1)
        if ident in self.writes_out:
            self.env.fail(f"AWID {ident} reused while its burst is outstanding")
        last_beat = (low & ~((1 << size) - 1)) + length * (1 << size)

        def claim_of(record):
            run = record.box.holding(low)
            if run is None:
                return None
            if record.opcode == cm.OP_STORE:
                return (low, high) if high <= run[1] else None
            # a STORE_ACC burst may run past its box in its last beat, strobes low there
            return (low, min(high, run[1])) if high <= run[1] or run[1] > last_beat else None
        owner, claim = self._owner(cm.Q_STORE, low, claim_of, exclusive_claims=False,
                                   one_beat=length == 0)
        if owner is None:
            where = (f"writes {claim[1]:#x} of store {claim[0]} a second time" if claim
                     else "lies outside the box of every accepted store")
            self.env.fail(f"AW {low:#x}..{high:#x} {where}")
            claim = (low, low)
        else:
            owner.claimed.add(*claim)
            cover_points.sample_burst("AW", size, low, high, owner.box,
                                      self.env.model.row_starts.get((cm.Q_STORE, owner.seq), ()))
            if owner.opcode == cm.OP_STORE_ACC and size != 6:
                self.env.fail(f"STORE_ACC {owner.seq} AW {address:#x} with size {size}")
        # the burst is kept even without an owner, so later W beats stay matched to their AWs
        burst = WriteBurst(ident, address, size, length + 1, owner, claim, self.env.cycle,
                           self._written_span(owner, claim, length == 0))
        burst.earlier = list(self.writes_out.values())
        self._check_aw_hold(burst)
        self.writes_out[ident] = burst
        if self.write_bursts is not None:
            self.write_bursts.append(burst)
        self.issue_order["B"].append(ident)
        self.max_writes = max(self.max_writes, len(self.writes_out))
        self.aw_order.append(burst)

    def _written_span(self, owner, claim, one_beat):
        """The in-bounds bytes a burst writes from AWADDR on, as Interface, Store ordering
        compares them. Ends are Python integers, so a range ending at 2^40 keeps its end."""
        low, high = claim
        if owner is None or high <= low:
            return None
        if owner.opcode == cm.OP_STORE:
            return claim
        addresses = getattr(self.env.model, "amax_addresses", {})
        if one_beat and addresses.get((cm.Q_STORE, owner.seq)) == low:
            return (low, low + 4)
        # a STORE_ACC beat may address the next box row with strobes low
        for row_low, row_high in getattr(self.env.model, "row_spans", {}).get(
                (cm.Q_STORE, owner.seq), ()):
            if row_low <= low < row_high:
                return (low, min(high, row_high))
        return claim

    def _check_aw_hold(self, burst):
        """An AW must wait for the B response of every outstanding burst it overlaps."""
        if burst.span is None:
            return
        low, high = burst.span
        for earlier in burst.earlier:
            if earlier.span is None:
                continue
            other_low, other_high = earlier.span
            if low < other_high and other_low < high:
                self.env.fail(f"AW {burst.address:#x} (ID {burst.ident}, bytes {low:#x}.."
                              f"{high:#x}) accepted while write ID {earlier.ident} (bytes "
                              f"{other_low:#x}..{other_high:#x}, AW at cycle "
                              f"{earlier.aw_cycle}) awaited its B")
                return

    # WRITE DATA
    def w_expected(self):
        """Whether a W beat may be presented: its AW was accepted at an earlier edge."""
        return bool(self.aw_order) and self.aw_order[0].aw_cycle < self.env.cycle

    def on_w(self, strobe, last):
        if not self.aw_order:
            self.env.fail(f"W beat (WSTRB {strobe:#x}) without an AW")
            return
        burst = self.aw_order[0]
        step = 1 << burst.size
        index = burst.seen
        beat_address = burst.address if index == 0 else (
            (burst.address & ~(step - 1)) + index * step)
        lane0 = beat_address & ~(BEAT_BYTES - 1)
        lane_low = beat_address - lane0
        lane_high = (beat_address & ~(step - 1)) - lane0 + step
        claim_low = max(lane0 + lane_low, burst.claim[0])
        claim_high = min(lane0 + lane_high, burst.claim[1])
        strobed = Intervals((lane0 + low, lane0 + high) for low, high in strobe_runs(strobe))
        owner = burst.owner
        for low, high in strobed:
            if low < claim_low or high > claim_high:
                self.env.fail(f"WSTRB {strobe:#x} on beat {beat_address:#x} (AWID "
                              f"{burst.ident}) strobes bytes outside {claim_low:#x}.."
                              f"{claim_high:#x} of its command's box")
            elif owner is not None and owner.written.overlap(low, high) is not None and (
                    low, high) != owner.rewrite:
                self.env.fail(f"WSTRB {strobe:#x} on beat {beat_address:#x} (AWID "
                              f"{burst.ident}) writes {owner.written.overlap(low, high):#x} "
                              f"of store {owner.seq} a second time")
            burst.strobed.append((low, high))
            if owner is not None:
                owner.written.add(low, high)
        # A STORE strobes every byte its bursts address. A STORE_ACC is held to its whole
        # box by check_complete instead, since it may leave addressed bytes to later bursts.
        if owner is not None and owner.opcode == cm.OP_STORE and self._completes(
                owner) and strobed != Intervals(
                [(claim_low, claim_high)] if claim_high > claim_low else []):
            self.env.fail(f"WSTRB {strobe:#x} on beat {beat_address:#x} (AWID {burst.ident}) "
                          f"does not set exactly the bytes {claim_low:#x}..{claim_high:#x}")
        burst.seen += 1
        if bool(last) != (burst.seen == burst.beats):
            self.env.fail(f"WLAST {last} on beat {burst.seen} of {burst.beats} "
                          f"(AWID {burst.ident})")
        if burst.seen == burst.beats:
            self.aw_order.pop(0)
            self._check_write_order(burst)

    def _completes(self, record):
        """Whether the model retires the command as done, so none of its strobes may drop."""
        for retirement in self.env.model.retirements[cm.Q_STORE]:
            if retirement.seq == record.seq:
                return retirement.status == "done"
        return False

    def _check_write_order(self, burst):
        """Written bytes of a burst must not meet those of a burst whose B was still owed
        when this one's AW was issued (the AW must wait for that B)."""
        for earlier in burst.earlier:
            for low, high in burst.strobed:
                for other_low, other_high in earlier.strobed:
                    if low < other_high and other_low < high:
                        self.env.fail(f"AW {burst.address:#x} (ID {burst.ident}) writes "
                                      f"{max(low, other_low):#x} while write ID "
                                      f"{earlier.ident} to it awaited its B")
                        return

    # RESPONSES
    def on_r_last(self, ident):
        self.reads_out.discard(ident)
        self._completed("R", ident)

    def on_b(self, ident):
        self.writes_out.pop(ident, None)
        self._completed("B", ident)

    def _completed(self, channel, ident):
        order = self.issue_order[channel]
        if ident in order:
            cover_points.sample_completion(channel, order[0] == ident)
            order.remove(ident)

    # COMPLETION
    def check_complete(self):
        """Every command the model completes has moved each of its in-bounds bytes.

        It is called with the AXI port quiet, so every command retired by then is closed.
        A faulted or cancelled command that never moved its bytes would otherwise take the
        bursts of a later faulted or cancelled command over the same bytes.
        """
        model = self.env.model
        if model is None:
            return
        for queue in (cm.Q_LOAD, cm.Q_STORE):
            self._tracked(queue)
            for retirement in model.retirements[queue]:
                record = self.commands.get((queue, retirement.seq))
                if record is not None:
                    record.closed = True
                if record is None or retirement.status != "done":
                    continue
                moved = record.claimed if queue == cm.Q_LOAD else record.written
                gap = moved.missing(record.box)
                if gap is not None:
                    name = cm.OPCODE_NAMES.get(record.opcode, record.opcode)
                    self.env.fail(f"{name} {record.seq} completed without moving byte {gap:#x} "
                                  f"of its box")
