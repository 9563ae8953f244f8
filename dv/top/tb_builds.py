import cocotb
import numpy as np

import stimulus as st
from env import REG_BUILD, REG_WDOG_LIMIT0
from model import commands as cm
from tb_errors import WDOG_DEFAULT, read, sync_pages, write
from tb_errors_decode import (BF16, E4M3, E5M2, FP16, RSVD, TF32, desc, fp4_mma, mma,
                              narrow_mma, run_cases, sparse_mma, store_acc)

BUILD_DEFAULT = 0x8807
FEATURE_BITS = {"en_sparse": 1, "en_fp4": 2, "en_fp8_out": 4}


def job_then(seed, left_out):
    """Checks BUILD, then runs a small FP16 and BF16 job against the model."""
    async def then(env):
        build = await read(env, REG_BUILD)
        want = BUILD_DEFAULT & ~FEATURE_BITS[left_out]
        assert build & 0xFF07 == want, f"BUILD {build:#x}, expected {want:#x}"

        # the cases ran with a short watchdog limit, which the job's waits would outlast
        for queue in range(3):
            await write(env, REG_WDOG_LIMIT0 + 4 * queue, WDOG_DEFAULT)
        faults = len(env.model.error_history)
        rng = np.random.default_rng(seed)
        job = st.Builder(next_bar=10)
        st.job_stream(job, env.initial, rng, [st.Job(FP16, 16, 32, 0, 3),
                                              st.Job(BF16, 8, 16, 1, 0)])
        sync_pages(env)
        await env.send(job.stream)
        await env.wait_retired(env.model.retired_counts(), poll=16)
        assert len(env.model.error_history) == faults, "the job faulted in the model"
    return then


@cocotb.test()
async def no_sparse_build(dut):
    """Without sparsity, sparse MMAs fault with ERR_FEATURE after the format and shape
    rules and ahead of the descriptor rules, and dense jobs run."""
    cases = [("sparse FP16 K 32", mma(k=32, sparse=True, a=desc(0, 4), b=desc(256, 4)),
              cm.ERR_FEATURE),
             ("sparse BF16 K 64", mma(a_fmt=BF16, b_fmt=BF16, sparse=True), cm.ERR_FEATURE),
             ("sparse FP16 K 16", mma(k=16, sparse=True), cm.ERR_SHAPE),
             ("sparse, reserved format", mma(a_fmt=RSVD, sparse=True), cm.ERR_FORMAT),
             ("sparse, columns past 256", mma(k=32, sparse=True, col_block=31, n=16),
              cm.ERR_SHAPE),
             ("sparse TF32 K 8", narrow_mma(TF32, 8, sparse=True, meta=desc(2048, 1)),
              cm.ERR_SHAPE),
             ("sparse FP4 K 128", fp4_mma(k=128, sparse=True, a=desc(0, 4), b=desc(128, 4),
                                          meta=desc(2048, 1)), cm.ERR_FEATURE),
             ("sparse, metadata past tile memory", sparse_mma(meta=desc(16321, 1)),
              cm.ERR_FEATURE),
             ("sparse, metadata outside the conflict-free rule",
              sparse_mma(meta=desc(1024, 3)), cm.ERR_FEATURE),
             ("E4M3", narrow_mma(E4M3, 32), cm.ERR_WATCHDOG),
             ("dense FP16", mma(), cm.ERR_WATCHDOG)]
    await run_cases(dut, 301, cases, features={"en_sparse": False},
                    then=job_then(301, "en_sparse"), budget=20000)


@cocotb.test()
async def no_fp4_build(dut):
    """Without FP4, FP4 MMAs fault with ERR_FEATURE after the format and shape rules, and
    FP16 and BF16 jobs run."""
    cases = [("FP4 K 64", fp4_mma(), cm.ERR_FEATURE),
             ("FP4 K 128", fp4_mma(k=128, a=desc(0, 4), b=desc(128, 4)), cm.ERR_FEATURE),
             ("FP4 K 32", fp4_mma(k=32), cm.ERR_SHAPE),
             ("FP4 with FP16", fp4_mma(b_fmt=FP16), cm.ERR_FORMAT),
             ("FP4, columns past 256", fp4_mma(col_block=30, n=24), cm.ERR_SHAPE),
             ("FP4 without scales", fp4_mma(scale_a=desc(1024, 0)), cm.ERR_FORMAT),
             ("E5M2", narrow_mma(E5M2, 32), cm.ERR_WATCHDOG),
             ("BF16", mma(a_fmt=BF16, b_fmt=BF16), cm.ERR_WATCHDOG)]
    await run_cases(dut, 302, cases, features={"en_fp4": False},
                    then=job_then(302, "en_fp4"), budget=20000)


@cocotb.test()
async def no_fp8_out_build(dut):
    """Without FP8 output, E4M3 and E5M2 STORE_ACCs fault with ERR_FEATURE after the format
    and shape rules, and raw stores run."""
    cases = [("E4M3 output", store_acc(tensor=3, out_fmt=cm.OUT_E4M3), cm.ERR_FEATURE),
             ("E5M2 output", store_acc(tensor=3, out_fmt=cm.OUT_E5M2), cm.ERR_FEATURE),
             ("E4M3 into 4 bytes", store_acc(tensor=1, out_fmt=cm.OUT_E4M3), cm.ERR_FORMAT),
             ("E5M2, columns past 256", store_acc(tensor=3, out_fmt=cm.OUT_E5M2, col_block=31,
                                                  n=16), cm.ERR_SHAPE),
             ("E4M3, amax entry of 2 bytes", store_acc(tensor=3, out_fmt=cm.OUT_E4M3,
                                                       amax_en=True, amax_tensor=2),
              cm.ERR_FEATURE),
             ("FP16 output", store_acc(tensor=2, out_fmt=cm.OUT_FP16), cm.ERR_WATCHDOG),
             ("FP4 MMA", fp4_mma(), cm.ERR_WATCHDOG),
             ("raw", store_acc(), cm.ERR_WATCHDOG)]
    await run_cases(dut, 303, cases, features={"en_fp8_out": False},
                    then=job_then(303, "en_fp8_out"), budget=20000)
