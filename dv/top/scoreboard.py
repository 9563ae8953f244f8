from pyuvm import uvm_scoreboard, uvm_subscriber

import cover_points
import registers as regs
from axi_checker import AxiChecker
from model import commands as cm


class CheckFailure(AssertionError):
    pass


class Feed(uvm_subscriber):
    """Hands each transaction of one monitor to a scoreboard method."""

    def __init__(self, name, parent, handler):
        super().__init__(name, parent)
        self.handler = handler

    def write(self, item):
        self.handler(item)


def describe(record):
    return (f"queue {cm.QUEUE_NAMES[record.queue]} seq {record.seq} "
            f"{cm.OPCODE_NAMES.get(record.opcode, record.opcode)} "
            f"{cm.ERR_NAMES.get(record.err, record.err)} detail {record.detail:#x}")


class Scoreboard(uvm_scoreboard):
    """Checks the engine against the reference model.

    Bursts are checked as the AXI monitor sees them, against the boxes of the commands the
    command monitor has seen accepted. At the end of a stream, compare() reads back
    retirements, the error log, halts and barriers over APB and compares them and the
    memory with the model.
    """

    def build_phase(self):
        self.commands = Feed("commands", self, self.write_command)
        self.axi = Feed("axi", self, self.write_axi)
        self.apb = Feed("apb", self, self.write_access)

    def connect_phase(self):
        self.env = self.cdb_get("env")
        self.checker = AxiChecker(self.env)

    # MONITOR FEEDS
    def write_command(self, accepted):
        env = self.env
        env.accepted[accepted.queue] += 1
        if env.first_accept_cycle is None:
            env.first_accept_cycle = accepted.cycle
        env.accept_cycles.append(accepted.cycle)
        cover_points.sample(accepted.command)

    def write_axi(self, event):
        checker = self.checker
        if event.kind == "ar":
            checker.on_ar(event.payload)
        elif event.kind == "aw":
            checker.on_aw(event.payload)
        elif event.kind == "w_presented":
            if not checker.w_expected():
                self.env.fail("WVALID high before the AW of its burst was accepted")
        elif event.kind == "w":
            checker.on_w(*event.payload)
        elif event.kind == "r_last":
            checker.on_r_last(event.payload)
        elif event.kind == "b":
            checker.on_b(event.payload)
            self.env.last_b_cycle = event.cycle

    def write_access(self, access):
        cover_points.sample_access(access)

    # END OF STREAM
    async def read_error_log(self):
        registers = self.env.registers
        status = await registers.read(regs.ERR_STATUS)
        entries = []
        for _ in range(status & 0x1F):
            data0 = await registers.read(regs.ERR_DATA0)
            seq = await registers.read(regs.ERR_DATA1)
            detail = await registers.read(regs.ERR_DATA2)
            detail |= (await registers.read(regs.ERR_DATA3) & 0xFF) << 32
            entries.append(dict(queue=data0 & 3, opcode=(data0 >> 4) & 0xF,
                                err=(data0 >> 8) & 0x1F, seq=seq, detail=detail))
            await registers.write(regs.ERR_POP, 1)
        return entries, status >> 16

    def _detail_ok(self, expected, seen):
        if expected.err in (cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR):
            kind = "read" if expected.queue == cm.Q_LOAD else "write"
            events = self.env.axi.error_events
            choices = {expected.detail} | {burst for k, burst, _ in events if k == kind} | {
                beat for k, _, beat in events if k == kind}
            return seen in choices
        if expected.err in (cm.ERR_BAR_UNINIT, cm.ERR_BAR_COUNT, cm.ERR_BAR_BYTES,
                            cm.ERR_WATCHDOG, cm.ERR_BAR_INIT):
            return seen == expected.detail
        return True

    async def compare(self, barriers=(), compare_memory=True):
        """Compare retirements, the error log, barriers, halts and memory with the model."""
        env = self.env
        registers = env.registers
        model = env.model
        env.check()
        problems = []
        seen = await env.retired()
        expected = model.retired_counts()
        if seen != expected:
            problems.append(f"RETIRED {seen}, model {expected}")

        entries, overflow = await self.read_error_log()
        if len(entries) != len(model.error_log) or overflow != model.error_overflow:
            problems.append(f"error log {entries} (overflow {overflow}), model "
                            f"{[describe(e) for e in model.error_log]} "
                            f"(overflow {model.error_overflow})")
        else:
            # entries of different queues may land in either order
            entries.sort(key=lambda entry: (entry["queue"], entry["seq"]))
            for got, want in zip(entries, sorted(model.error_log,
                                                 key=lambda record: (record.queue, record.seq))):
                same = (got["queue"], got["opcode"], got["err"], got["seq"]) == (
                    want.queue, want.opcode, want.err, want.seq)
                if not same or not self._detail_ok(want, got["detail"]):
                    problems.append(f"error log entry {got}, model {describe(want)}")

        # the entries read here are popped, so the model forgets them too
        model.error_log.clear()

        status = await registers.read(regs.QSTATUS)
        for queue in range(3):
            if bool((status >> (8 * queue)) & 1) != model.halted[queue]:
                problems.append(f"queue {cm.QUEUE_NAMES[queue]} halted "
                                f"{bool((status >> (8 * queue)) & 1)}, model "
                                f"{model.halted[queue]}")

        for bar in barriers:
            await registers.write(regs.BAR_SELECT, bar)
            word = await registers.read(regs.BAR_STATUS)
            left_bytes = await registers.read(regs.BAR_BYTES)
            state = model.barriers[bar]
            got = (word & 1, (word >> 1) & 1, word >> 16, left_bytes)
            want = (state.phase, int(state.initialized), state.arrivals_left, state.bytes_left)
            if got != want:
                problems.append(f"barrier {bar} (phase, init, arrivals, bytes) {got}, "
                                f"model {want}")

        if compare_memory:
            await env.wait_axi_quiet()
            self.checker.check_complete()
            problems += env.errors
            differences = model.memory.compare(env.memory, limit=1 << 20)
            ranges = []
            for address, want, got in differences:
                if ranges and ranges[-1][1] == address:
                    ranges[-1][1] = address + 1
                else:
                    ranges.append([address, address + 1, want, got])
            if differences:
                problems.append(f"memory: {len(differences)} bytes differ in {len(ranges)} ranges")
            for low, high, want, got in ranges[:12]:
                problems.append(f"memory {low:#x}..{high:#x}: first byte model {want:#04x}, "
                                f"seen {got:#04x}")
        cover_points.report(env.log, f"coverage_{env.seed}.yml")
        if problems:
            self.dump_case(problems)
            raise CheckFailure("\n".join(problems[:20]))

    def dump_case(self, problems):
        """Write the accepted stream and the mismatches, to hand a failure back as a case."""
        env = self.env
        lines = [f"# seed {env.seed}"]
        for (queue, seq), command in sorted(env.model.commands.items()):
            lines.append(f"{cm.QUEUE_NAMES[queue]:5} {seq:3} {command.encode():064x}  {command}")
        lines += ["# expected versus seen"] + [f"# {problem}" for problem in problems]
        with open(f"case_seed{env.seed}.txt", "w") as handle:
            handle.write("\n".join(lines) + "\n")
