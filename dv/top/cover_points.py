from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

import registers as regs
from model import commands as cm

N_BINS = [8, 16, 64, 128, 192, 256]
K_BINS = [16, 32, 64, 128, 256]


def _bucket(value, bins):
    return next((edge for edge in bins if value <= edge), bins[-1])


@CoverPoint("top.command.opcode", xf=lambda command: command.opcode,
            bins=sorted(cm.OPCODE_NAMES))
@CoverPoint("top.command.barriers", xf=lambda command: (command.wait_en, command.arrive_en),
            bins=[(False, False), (True, False), (False, True), (True, True)])
def sample_command(command):
    pass


@CoverPoint("top.mma.format", xf=lambda command: command.a_fmt, bins=[cm.FMT_FP16, cm.FMT_BF16])
@CoverPoint("top.mma.n", xf=lambda command: _bucket(command.n, N_BINS), bins=N_BINS)
@CoverPoint("top.mma.k", xf=lambda command: _bucket(command.k, K_BINS), bins=K_BINS)
@CoverPoint("top.mma.c_zero", xf=lambda command: command.c_zero, bins=[True, False])
@CoverPoint("top.mma.tile", xf=lambda command: command.tile, bins=[0, 1])
@CoverPoint("top.mma.offset", xf=lambda command: command.col_block > 0, bins=[False, True])
@CoverCross("top.mma.format_x_c_zero", items=["top.mma.format", "top.mma.c_zero"])
def sample_mma(command):
    pass


@CoverPoint("top.axi.ar_size", xf=lambda size, beats: size, bins=[4, 6])
@CoverPoint("top.axi.ar_beats", xf=lambda size, beats: beats, bins=[1, 2, 4, 8, 16],
            rel=lambda value, edge: value <= edge and value * 2 > edge or value == edge)
def sample_read(size, beats):
    pass


@CoverPoint("top.axi.aw_size", xf=lambda size, beats: size, bins=[4, 6])
def sample_write(size, beats):
    pass


PER_QUEUE = (regs.RETIRED0, regs.POINTERS0, regs.WDOG_LIMIT0)
REGISTERS = sorted({value + 4 * queue * (value in PER_QUEUE)
                    for name, value in vars(regs).items()
                    if name.isupper() and name != "ID_VALUE" and isinstance(value, int)
                    for queue in range(3)})


@CoverPoint("top.apb.register", xf=lambda access: access.address, bins=REGISTERS)
@CoverPoint("top.apb.write", xf=lambda access: access.write, bins=[False, True])
@CoverPoint("top.apb.slverr", xf=lambda access: access.error, bins=[False, True])
def sample_access(access):
    pass


@CoverPoint("top.fault.code", xf=lambda code: code,
            bins=[cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR, cm.ERR_WATCHDOG])
def sample_fault(code):
    pass


def sample(command):
    sample_command(command)
    if command.opcode == cm.OP_MMA:
        sample_mma(command)


def report(log, path=None):
    coverage_db.report_coverage(log.info, bins=False)
    if path is not None:
        coverage_db.export_to_yaml(filename=str(path))
