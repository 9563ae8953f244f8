"""Reference model of the tile memory: bank contents, lane buffers and per-bank arbitration."""

from collections import deque

BANKS = 64
ROWS = 256
LANES = 4
AGE_LIMIT = 4
WAIT_MAX = 31
READ_LATENCY = 2
LANE_DEPTH = 2

# 4-lane ports in fixed priority order
PORTS = ("dma_wr", "dma_rd", "epi_rd")
READ_PORTS = ("dma_rd", "epi_rd")


class TmemModel:
    """Cycle model of the four tmem ports.

    A lane request is (bank, row) for reads and (bank, row, data) for writes.
    The operand request is a dict {bank: row} or None. Each lane accepts a
    presented request while its ready is set and keeps up to two accepted
    requests. The oldest of them, or the accepted one when none is kept, is the
    lane's head, which is what the banks arbitrate.
    """

    def __init__(self):
        self.mem = {}
        self.reset()

    def reset(self):
        """Clear the lanes, arbitration and read pipeline; the banks keep their contents."""
        self.age = {port: [0] * LANES for port in PORTS}
        self.queue = {port: [deque() for _ in range(LANES)] for port in PORTS}
        # no lane ready and every bank reserved in the first cycle after reset
        self.ready = {port: [False] * LANES for port in PORTS}
        self.reserved = set(range(BANKS))
        self.pipe = deque([None] * READ_LATENCY)
        self.wr_done = [False] * LANES

    def idle(self):
        return not any(q for port in PORTS for q in self.queue[port])

    def banks_held(self, port):
        """Banks named by the accepted requests of one port."""
        return {request[0] for q in self.queue[port] for request in q}

    def heads(self, lanes):
        """Head of every lane in this cycle, given the presented requests."""
        accepted = {p: [lanes[p][l] is not None and self.ready[p][l] for l in range(LANES)]
                    for p in PORTS}
        heads = {p: [None] * LANES for p in PORTS}
        for port in PORTS:
            for lane in range(LANES):
                if self.queue[port][lane]:
                    heads[port][lane] = self.queue[port][lane][0]
                elif accepted[port][lane]:
                    heads[port][lane] = lanes[port][lane]
        return accepted, heads

    def arbitrate(self, op, heads):
        """Return (op granted, {port: [granted per lane]}) for one cycle."""
        op_gnt = op is not None and not self.reserved.intersection(op)
        op_banks = set(op) if op_gnt else set()

        contenders = {}
        for rank, port in enumerate(PORTS):
            for lane in range(LANES):
                request = heads[port][lane]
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
        """Advance one clock edge with the presented operand and lane requests.

        Returns (op granted, bank grants, accepted, heads, responses due now,
        write done now). Responses are (op data {bank: data} or None, {port:
        [data or None per lane]}, {port: [valid per lane]}); data is None where
        the location was never written. Write done is the bank grant of each DMA
        write lane in the cycle before.
        """
        accepted, heads = self.heads(lanes)
        op_gnt, gnt = self.arbitrate(op, heads)
        due = self.pipe.popleft()
        done = self.wr_done

        op_data = {b: self.mem.get((b, row)) for b, row in op.items()} if op_gnt else None
        lane_data = {p: [None] * LANES for p in READ_PORTS}
        lane_valid = {p: [False] * LANES for p in READ_PORTS}
        for port in READ_PORTS:
            for lane in range(LANES):
                if gnt[port][lane]:
                    bank, row = heads[port][lane][:2]
                    lane_valid[port][lane] = True
                    lane_data[port][lane] = self.mem.get((bank, row))
        self.pipe.append((op_gnt, op_data, lane_data, lane_valid))

        for lane in range(LANES):
            if gnt["dma_wr"][lane]:
                bank, row, data = heads["dma_wr"][lane]
                self.mem[(bank, row)] = data
        self.wr_done = list(gnt["dma_wr"])

        for port in PORTS:
            for lane in range(LANES):
                queue = self.queue[port][lane]
                if accepted[port][lane]:
                    queue.append(lanes[port][lane])
                if gnt[port][lane]:
                    queue.popleft()
                assert len(queue) <= LANE_DEPTH
                self.ready[port][lane] = len(queue) < LANE_DEPTH
                if heads[port][lane] is None or gnt[port][lane]:
                    self.age[port][lane] = 0
                else:
                    self.age[port][lane] = min(self.age[port][lane] + 1, WAIT_MAX)
        # A head that is not granted stays the head, so the banks of lanes aged in the
        # next cycle are known now. A denial leaves no bank reserved.
        self.reserved = set()
        if op is None or op_gnt:
            self.reserved = {heads[port][lane][0] for port in PORTS for lane in range(LANES)
                             if self.age[port][lane] >= AGE_LIMIT}
        return op_gnt, gnt, accepted, heads, due, done
