import os
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env import (REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_POINTERS0, REG_RETIRED0, CheckFailure,
                 Env, MemoryTiming, Sync, pause_pattern, watchdog)
import stimulus as st
from model import commands as cm
from model.engine import NUM_BARRIERS, QUEUE_DEPTH
from soak_stream import SoakStream
from tb_formats_staging import FULL_BUILD, Staging, check_no_new_faults, mma, random_operand
from tb_traffic import begin, w_ready_stretches

# cycles without a retirement, while commands are outstanding, that count as a hang
PROGRESS_CYCLES = 60000
POLL_CYCLES = 256


def soak_timing(rng):
    """Memory latency, reordering and backpressure of one stream."""
    read_high = int(rng.choice([8, 40, 120, 250]))
    write_high = int(rng.choice([4, 30, 100]))

    def stall():
        return float(rng.choice([0.0, 0.1, 0.3, 0.5]))
    return MemoryTiming(read_latency=(int(rng.integers(1, read_high // 2 + 2)), read_high),
                        write_latency=(1, write_high), ar_stall=stall(), r_stall=stall(),
                        aw_stall=stall(), w_stall=stall(), b_stall=stall(),
                        interleave=rng.random() < 0.8, reorder=rng.random() < 0.8)


class RetireMonitor:
    """Reads RETIRED and POINTERS of every queue while a stream runs.

    RETIRED never falls and never passes the commands accepted, the retire pointer follows
    it, the occupancy stays within what is accepted and not retired, and some command
    retires within PROGRESS_CYCLES while any is outstanding.
    """

    def __init__(self, env):
        self.env = env
        self.retired = [0, 0, 0]
        self.last_progress = env.cycle
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def _pointers(self, queue):
        word = await self.env.registers.read(REG_POINTERS0 + 4 * queue)
        return word & 0x1F, (word >> 8) & 0x1F, (word >> 16) & 0x3F

    async def _poll(self):
        env = self.env
        while self.running:
            for _ in range(POLL_CYCLES):
                await RisingEdge(env.dut.clk)
            progress = False
            for queue in range(3):
                before = await self._pointers(queue)
                retired = await env.registers.read(REG_RETIRED0 + 4 * queue)
                after = await self._pointers(queue)
                accepted = env.accepted[queue]
                name = cm.QUEUE_NAMES[queue]
                if retired < self.retired[queue]:
                    env.fail(f"RETIRED of the {name} queue fell from {self.retired[queue]} to "
                             f"{retired}")
                if retired > accepted:
                    env.fail(f"RETIRED of the {name} queue {retired} passes the {accepted} "
                             f"commands accepted")
                progress |= retired != self.retired[queue]
                self.retired[queue] = retired
                dispatch, pointer, occupancy = before
                if before[1] == after[1]:
                    if pointer != retired % QUEUE_DEPTH:
                        env.fail(f"{name} retire pointer {pointer} with RETIRED {retired}")
                    if occupancy > accepted - retired:
                        env.fail(f"{name} occupancy {occupancy} with {accepted} accepted and "
                                 f"{retired} retired")
                if occupancy > QUEUE_DEPTH or (dispatch - pointer) % QUEUE_DEPTH > occupancy:
                    env.fail(f"{name} pointers {before} out of step")
            outstanding = sum(env.accepted) > sum(self.retired)
            if progress or not outstanding:
                self.last_progress = env.cycle
            elif env.cycle - self.last_progress > PROGRESS_CYCLES:
                env.fail(f"no retirement for {env.cycle - self.last_progress} cycles with "
                         f"RETIRED {self.retired} of {env.accepted} accepted")

    async def stop(self):
        self.running = False
        await self.task


class HoldCount:
    """Cycles in which the port holds a command (cmd_ready low) after the first acceptance."""

    def __init__(self, env):
        self.cycles = 0
        self.holds = 0
        cocotb.start_soon(self._count(env))

    async def _count(self, env):
        dut = env.dut
        held = False
        while True:
            await RisingEdge(dut.clk)
            now = env.first_accept_cycle is not None and not int(dut.cmd_ready.value)
            self.cycles += now
            self.holds += now and not held
            held = now


async def run_soak(env, stream, barriers, timeout_cycles, enable):
    """Send the stream under the retirement monitor, then compare everything with the model.

    A fault the model does not expect, a failed monitor check or a hang ends the test at
    once with a case file.
    """
    async def body():
        monitor = RetireMonitor(env)
        sender = cocotb.start_soon(env.send(stream))

        async def watch():
            await check_no_new_faults(env)
            if env.errors:
                env.dump_case(list(env.errors))
            env.check()
            for _ in range(64):
                await RisingEdge(env.dut.clk)
        while not sender.done():
            await watch()
        await sender
        target = env.model.retired_counts()
        while any(seen < want for seen, want in zip(await env.retired(), target)):
            await watch()
        await monitor.stop()
        await env.scoreboard(barriers)
        await check_end_state(env, enable)
    await watchdog(body(), timeout_cycles)


async def check_end_state(env, enable):
    """Empty queues with their pointers on the accepted count, the interrupt status and
    irq_o under the enables that the stream ran with."""
    problems = []
    for queue in range(3):
        word = await env.registers.read(REG_POINTERS0 + 4 * queue)
        dispatch, pointer, occupancy = word & 0x1F, (word >> 8) & 0x1F, (word >> 16) & 0x3F
        expected = env.accepted[queue] % QUEUE_DEPTH
        if (dispatch, pointer, occupancy) != (expected, expected, 0):
            problems.append(f"{cm.QUEUE_NAMES[queue]} POINTERS (dispatch, retire, occupancy) "
                            f"{(dispatch, pointer, occupancy)} after {env.accepted[queue]} "
                            f"commands")
    status = await env.registers.read(REG_IRQ_STATUS)
    if status != env.model.irq_status:
        problems.append(f"IRQ_STATUS {status:#x}, model {env.model.irq_status:#x}")
    if int(env.dut.irq.value) != bool(env.model.irq_status & enable):
        problems.append(f"irq_o {int(env.dut.irq.value)} with IRQ_ENABLE {enable:#x} and model "
                        f"IRQ_STATUS {env.model.irq_status:#x}")
    if env.model.error_history:
        problems.append(f"model faults {env.model.error_history}")
    if problems:
        env.dump_case(problems)
        raise CheckFailure("\n".join(problems))


def stream_length(seed):
    return int(np.random.default_rng(seed).integers(30, 201))


async def soak(dut, seed, commands):
    """One random stream of about the given number of commands, checked against the model."""
    rng = np.random.default_rng([seed, 1])
    timing = soak_timing(rng)
    env = Env(dut, seed=seed, timing=timing, features=FULL_BUILD)
    await env.start()
    if rng.random() < 0.2:
        env.axi.w.set_pause_generator(w_ready_stretches(random.Random(seed)))
    gaps = float(rng.choice([0.0, 0.0, 0.2, 0.6]))
    if gaps:
        env.command_gaps = pause_pattern(random.Random(seed + 1), gaps)
    # A quarter of the streams go to the port in job order regardless of the free counts,
    # so commands are held at the port behind full queues.
    env.ignore_free_counts = rng.random() < 0.25
    enable = int(rng.integers(0, 0x80))
    await env.registers.write(REG_IRQ_ENABLE, enable)
    generator = SoakStream(env.initial, seed, commands, job_order=env.ignore_free_counts)
    stream = generator.build()
    count = sum(1 for item in stream if not isinstance(item, Sync))
    env.log.info("seed %d: %d commands, %s, timing %s, command gaps %.1f, held at the port %s",
                 seed, count, generator.counts, timing, gaps, env.ignore_free_counts)
    begin(env)
    holds = HoldCount(env)
    await run_soak(env, stream, range(NUM_BARRIERS), 100000 + 4000 * count, enable)
    env.log.info("seed %d: %d commands retired as the model retires them, RETIRED %s, %d AR "
                 "and %d AW bursts checked, %d commands held at the port for %d cycles in all",
                 seed, count, await env.retired(), env.checker.ar_count, env.checker.aw_count,
                 holds.holds, holds.cycles)


@cocotb.test()
async def soak_stream(dut):
    """The stream of YWM_SOAK_SEED, of YWM_SOAK_COMMANDS commands or the seed's own length."""
    seed = int(os.environ["YWM_SOAK_SEED"])
    commands = int(os.environ.get("YWM_SOAK_COMMANDS", stream_length(seed)))
    await soak(dut, seed, commands)


# REDUCED CASES
@cocotb.test()
async def store_acc_over_own_amax(dut):
    """From seed 1111: a raw STORE_ACC whose amax word lands in its own box, and a second
    STORE_ACC over part of that box. The second one's data must stand over the amax word,
    and the box checker must give the amax burst to the first."""
    env = Env(dut, seed=1111, timing=MemoryTiming(write_latency=(1, 30), w_stall=0.1,
                                                  b_stall=0.1), features=FULL_BUILD)
    await env.start()
    rng = np.random.default_rng(1111)
    builder = st.Builder()
    staging = Staging(env.initial, 0x1000_0000)
    a = random_operand(rng, "fp16", 64, 16).stage(staging)
    b = random_operand(rng, "fp16", 64, 16).stage(staging)
    loaded = staging.finish(builder)
    done = builder.barrier(1, qsel=cm.Q_MMA)
    builder.add(mma(a, b, 64, tile=0, col_block=8).wait(loaded, 0).arrive(done))
    base, extent, stride = 0x20_0150_0AC0, [58, 66, 2, 1], [240, 15840, 31728]
    st.fill_random(env.initial, rng, base, stride[2])
    builder.store_tensor(1, cm.ESZ_4, base, extent, stride)
    builder.add(cm.StoreAcc(tensor=1, start=[0, 1, 0, 0], tile=0, col_block=8, n=64,
                            out_fmt=cm.OUT_RAW, amax_en=True, amax_tensor=1,
                            amax_start=[3, 3, 0, 0]).wait(done, 0))
    builder.add(cm.StoreAcc(tensor=1, start=[0, 1, 0, 0], tile=0, col_block=8, n=40,
                            out_fmt=cm.OUT_RAW).wait(done, 0))
    begin(env)
    await run_soak(env, builder.stream, range(NUM_BARRIERS), 40000, 0)
