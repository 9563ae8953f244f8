# yellowwood-mma

yellowwood-mma is the matrix unit of a compute tile. It takes 256-bit commands from a vector core,
moves 4-D tensor tiles between AXI memory and a 256 KiB swizzled tile memory, computes
D = A·B + C on an 8 x 8 array of fused dot units into 128 KiB of accumulator memory, and stores
results through an epilogue. Software sees it through an APB4 register port and one interrupt.

```
 command port (256-bit)          APB4              interrupt
        |                          |                   ^
  +-----v--------------------------v-------------------+--+     +-----+
  |  cmd: queues, validation, dispatch, retire, registers |<--->| bar |
  +-----+----------------------+---------------------+----+     +-----+
        | LOAD                 | MMA                 | STORE, STORE_ACC
  +-----v------+      +--------v-------+      +------v------+
  | tdma load  |----->|      tmem      |----->| tdma store  |
  +-----^------+      | 64 x 4 KiB     |      +--^------+---+
        |             +--------+-------+         |      |
        |                      | operands        |      |
        |              +-------v------+          |      |
        |              | seq, opc,    |   +------+--+   |
        |              | dot 8 x 8    |<->|   acc   |   |
        |              +--------------+   +----+----+   |
        |                                      | rows   |
        |                                 +----v----+   |
        |                                 |   epi   |---+
        | AR, R                           +---------+   | AW, W, B
  +-----+-----------------------------------------------v-----+
  |                 AXI4 manager, 512-bit data                 |
  +------------------------------------------------------------+
```

The design is described in `doc/`: `interface.rst` (ports, commands, registers, ordering),
`numerics.rst` (the fused step and epilogue arithmetic to the bit), `architecture.rst`,
`design_review.rst` and `verification.rst`. Software uses `sw/ywm_regs.h`.

## Features that work today

- Command port with three 32-entry queues and per-queue free counts, validation of every command
  at dispatch, dispatch and retire pointers, in-order retirement, 32 transaction barriers with
  phase, arrival and byte counts, a watchdog per queue, fault halt and clear, error log and
  interrupt.
- LOAD and STORE of 4-D tensor boxes with zero fill, burst merging, 4 KiB splits, 32 read and
  16 write tags, out-of-order completion, swizzled tile memory, AXI error handling.
- MMA in FP16 and BF16: M = 64, N = 8 to 256, K any multiple of 16, C zero or from either
  accumulator tile at any column offset, double-buffered operand fetch, forwarding between chained
  MMAs.
- STORE_ACC in raw mode (FP32 words unchanged) at any element-aligned start.
- The default build and the builds without sparsity, FP4 or FP8 output pass lint and elaboration.

Other formats, sparsity and the epilogue arithmetic are specified but not built yet. Commands
that need them fault with ERR_FEATURE.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, and Python 3.11 or later
with the packages pinned in `dv/requirements.txt`. CI runs:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the default and the three reduced builds |
| `make test` | model tests, unit tests, the barrier proof and the top-level tests, with assertions on |
| `make elab` | Yosys elaboration of every build, failing on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proof of barrier phase and counts |
| `make mutants` | the mutation table in `dv/mutants/mutants.tsv`, each fault applied to a copy of the tree |
| `make test-top-long`, `make test-gemm` | longer top-level runs and the GEMM utilization measurement |
| `make -C syn synth-unit`, `make synth` | ASAP7 synthesis and per-stage timing of one dot unit, and of the full array |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| FP16 256 x 256 x 256 GEMM from memory, 160-cycle latency, store included | 87.8% of peak MAC slots | 85% | `make test-gemm` |
| Chained K = 16, N = 8 MMAs on one tile | 8 cycles per MMA, no idle array cycle | at most one idle cycle | `make test` (seq unit test) |
| FP16 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| BF16 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| Dot unit worst slack at 3,125 ps, ASAP7 slow corner, after synthesis | 918 ps | 0 ps or more | `make -C syn synth-unit` |
| 2 x 2 dot array worst slack at 3,125 ps, after synthesis | 672 ps | 0 ps or more | `make -C syn synth SYN_PARAMS="Rows 2 Cols 2" SYN_VARIANT=array2x2` |
| 128 KiB LOAD at 160-cycle latency | 58.8 bytes per cycle | | `make test` (tdma unit test) |
| 64 x 256 raw STORE_ACC | 1,206 cycles | | `make test` (tdma unit test) |

## Known issues

- TF32, FP8, INT8, FP4 with block scales, 2:4 sparsity, the epilogue arithmetic (scale, bias,
  ReLU, conversions) and the absolute-maximum write are not built. They fault with ERR_FEATURE.
  The dot unit tests for TF32, FP8, INT8 and FP4 are kept and marked as expected failures.
- The FP8 GEMM utilization target (80%) cannot be measured until FP8 is built.
- The full 8 x 8 dot array has not been timed. One unit is about 48,500 cells, so the array is
  about 3.1 million cells. A hierarchical `make synth` run of it was stopped after about 55 minutes,
  still in technology mapping of the first units. Only one unit and a 2 x 2 array were timed, and
  no stage of either misses 3,125 ps.
- `make pnr` is not set up. The 2 x 2 array (about 182,000 cells) is beyond what the layout flow
  can route on the available machines.
- The tile-memory operand port has no stall bound when lanes of different DMA and epilogue ports
  keep meeting on one bank. The directed case is kept in the tmem unit test as an expected
  failure.
- The coverage target (90% of lines and branches, cover points) is not built.
- Mutation testing: of the 30 drawn faults, 20 are killed by tests and 7 are proved equivalent
  (`dv/formal/mutants`). Three tdma faults (ids 16, 18 and 20, reset values of registers that are
  written before they are read) survive and are not yet proved equivalent, so the tdma share of
  the table is not yet part of `make mutants` in CI. The other units' shares are.
- The barrier proof covers phase and counts. The burst-accounting proof of tdma is not written.
- pyuvm is pinned but the testbenches do not use it yet.
- Byte counts for barriers are 32 bits, so a LOAD box of 4 GiB or more gives a wrong arrival byte
  count.
- The top level supports only the 8 x 8 array; the array parameters serve the dot array's own
  layout builds.
- CI takes longer than the ten-minute aim, mostly in `make elab` and the simulator builds.
