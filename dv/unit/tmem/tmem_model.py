"""Reference model of the tile memory: bank contents and per-bank arbitration."""

from collections import deque

BANKS = 64
ROWS = 256
LANES = 4
AGE_LIMIT = 4
WAIT_MAX = 31
READ_LATENCY = 2

# 4-lane ports in fixed priority order
PORTS = ("dma_wr", "dma_rd", "epi_rd")
READ_PORTS = ("dma_rd", "epi_rd")


class TmemModel:
    """Cycle model of the four tmem ports.

    A lane request is (bank, row) for reads and (bank, row, data) for writes.
    The operand request is a dict {bank: row} or None.
    """

    def __init__(self):
        self.mem = {}
        self.reset()

    def reset(self):
        """Clear arbitration and read pipeline state; the banks keep their contents."""
        self.age = {port: [0] * LANES for port in PORTS}
        # every bank reserved in the first cycle after reset
        self.reserved = set(range(BANKS))
        self.pipe = deque([None] * READ_LATENCY)

    def arbitrate(self, op, lanes):
        """Return (op granted, {port: [granted per lane]}) for one cycle."""
        op_gnt = op is not None and not self.reserved.intersection(op)
        op_banks = set(op) if op_gnt else set()

        contenders = {}
        for rank, port in enumerate(PORTS):
            for lane in range(LANES):
                request = lanes[port][lane]
                if request is None:
                    continue
                # longest wait first, ties in fixed order
                key = (-self.age[port][lane], rank, lane)
                contenders.setdefault(request[0], []).append((key, port, lane))

        gnt = {p: [False] * LANES for p in PORTS}
        for bank, entries in contenders.items():
            if bank in op_banks:
                continue
            _, port, lane = min(entries)
            gnt[port][lane] = True
        return op_gnt, gnt

    def step(self, op, lanes):
        """Advance one clock edge.

        Returns (op granted, lane grants, responses due now). Responses are
        (op data {bank: data} or None, {port: [data or None per lane]}, {port:
        [valid per lane]}); data is None where the location was never written.
        """
        op_gnt, gnt = self.arbitrate(op, lanes)
        due = self.pipe.popleft()

        op_data = {b: self.mem.get((b, row)) for b, row in op.items()} if op_gnt else None
        lane_data = {p: [None] * LANES for p in READ_PORTS}
        lane_valid = {p: [False] * LANES for p in READ_PORTS}
        for port in READ_PORTS:
            for lane in range(LANES):
                if gnt[port][lane]:
                    bank, row = lanes[port][lane][:2]
                    lane_valid[port][lane] = True
                    lane_data[port][lane] = self.mem.get((bank, row))
        self.pipe.append((op_gnt, op_data, lane_data, lane_valid))

        for lane in range(LANES):
            if gnt["dma_wr"][lane]:
                bank, row, data = lanes["dma_wr"][lane]
                self.mem[(bank, row)] = data

        for port in PORTS:
            for lane in range(LANES):
                if lanes[port][lane] is None or gnt[port][lane]:
                    self.age[port][lane] = 0
                else:
                    self.age[port][lane] = min(self.age[port][lane] + 1, WAIT_MAX)
        # A held lane keeps its bank, so the banks of lanes aged in the next
        # cycle are known now. A denial leaves no bank reserved.
        self.reserved = set()
        if op is None or op_gnt:
            self.reserved = {lanes[port][lane][0] for port in PORTS for lane in range(LANES)
                             if self.age[port][lane] >= AGE_LIMIT}
        return op_gnt, gnt, due
