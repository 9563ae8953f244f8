"""Verilator builds for cocotb tests, driven by the RTL file lists."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("YWM_BUILD", REPO / "build"))


def read_filelist(flist):
    """Return (sources, include dirs) of a .f file, following nested -f."""
    sources, incdirs = [], []
    for line in (REPO / flist).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sub_sources, sub_incdirs = read_filelist(line[3:].strip())
            sources += [s for s in sub_sources if s not in sources]
            incdirs += [i for i in sub_incdirs if i not in incdirs]
        elif line.startswith("+incdir+"):
            path = REPO / line[len("+incdir+"):]
            if path not in incdirs:
                incdirs.append(path)
        elif (REPO / line) not in sources:
            sources.append(REPO / line)
    return sources, incdirs


class PortsOnlyVerilator(Verilator):
    """Verilator runner that makes only the toplevel's own signals visible to cocotb.

    The stock runner marks every signal of the design public, which on the
    full engine multiplies Verilator's memory and build time.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def build(name, toplevel, filelists, extra_sources=(), parameters=None,
          defines=None, extra_args=(), ports_only=False):
    """Build toplevel with Verilator under build/<name> and return the runner.

    With ports_only, cocotb sees the toplevel's signals and nothing below it.
    """
    sources, incdirs = [], []
    for flist in filelists:
        file_sources, file_incdirs = read_filelist(flist)
        sources += [s for s in file_sources if s not in sources]
        incdirs += [i for i in file_incdirs if i not in incdirs]
    sources += [Path(s) for s in extra_sources]
    runner = get_runner("verilator")
    if ports_only:
        runner = PortsOnlyVerilator()
        control = BUILD / name / "public_ports.vlt"
        control.parent.mkdir(parents=True, exist_ok=True)
        control.write_text(f'`verilator_config\npublic_flat_rw -module "{toplevel}" -var "*"\n')
        sources.insert(0, control)
    runner.build(
        sources=sources,
        includes=incdirs,
        hdl_toplevel=toplevel,
        build_dir=BUILD / name,
        parameters=parameters or {},
        defines=defines or {},
        build_args=[
            "--assert",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-CFLAGS", "-O1",
            # Small generated functions keep each compiler run within a few GB.
            "--output-split", "20000",
            "--output-split-cfuncs", "2000",
            "-j", os.environ.get("YWM_BUILD_JOBS", str(min(os.cpu_count() or 2, 4))),
            *extra_args,
        ],
        always=False,
        waves=False,
    )
    return runner


def run(runner, name, toplevel, test_module, test_dir, testcase=None, seed=1,
        extra_env=None, plusargs=()):
    """Run cocotb tests of test_module (a module in test_dir) with a fixed seed."""
    # The runner hands its own sys.path to the simulator as PYTHONPATH.
    for path in (str(REPO / "dv"), str(Path(test_dir).resolve())):
        if path not in sys.path:
            sys.path.insert(0, path)
    env = dict(extra_env or {})
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=BUILD / name,
        test_dir=BUILD / name,
        seed=seed,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        results_xml=str(BUILD / name / f"results_{test_module}_{testcase or 'all'}.xml"),
    )
