import cocotb
from cocotb.triggers import RisingEdge

import stimulus as st
from env import watchdog
from model import commands as cm
from tb_errors import begin, start, store_error_mid_burst

FREE_PORTS = ("cmd_free_load", "cmd_free_mma", "cmd_free_store")
QUEUE_DEPTH = 32


# QUEUES FULL AT THE PORT
async def fill_queue(dut, queue, seed):
    """A queue fills with NOPs waiting on a barrier that another queue arrives on later.

    The NOPs beyond the queue depth wait at the port, while the arriving NOP of the third
    queue still gets in and releases them all.
    """
    env = await start(dut, seed)
    others = [other for other in range(3) if other != queue]
    builder = st.Builder()
    gate = builder.barrier(1, qsel=others[0])
    builder.sync(idle=True)
    for _ in range(QUEUE_DEPTH + 4):
        builder.add(cm.Nop(qsel=queue).wait(gate, 0))
    builder.add(cm.Nop(qsel=others[1]).arrive(gate))
    begin(env)
    lowest = {"free": QUEUE_DEPTH}

    async def watch_free():
        port = getattr(dut, FREE_PORTS[queue])
        while True:
            await RisingEdge(dut.clk)
            lowest["free"] = min(lowest["free"], int(port.value))

    watcher = cocotb.start_soon(watch_free())
    await watchdog(env.run_stream(builder.stream, barriers=(gate,)), 20000)
    watcher.cancel()
    assert lowest["free"] == 0, f"{cm.QUEUE_NAMES[queue]} free count fell only to {lowest['free']}"


@cocotb.test()
async def load_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_LOAD, 301)


@cocotb.test()
async def mma_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_MMA, 302)


@cocotb.test()
async def store_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_STORE, 303)


# WRITE ERROR PLACES
@cocotb.test()
async def store_error_last_beat(dut):
    """SLVERR on the B response of a STORE burst whose failing bytes are in its last beat.

    The STORE's 8 KiB of output rows are contiguous, so they go out as 1 KiB bursts, and the
    failing 16 bytes end the third of them.
    """
    await store_error_mid_burst(dut, 311, from_acc=False, fault_offset=3 * 1024 - 16)
