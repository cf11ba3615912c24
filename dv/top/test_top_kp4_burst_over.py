import cocotb

from kprate import ROCE_KINDS, SHORT, run_burst

# four times the 1,900 cycles of the burst tolerance
BEYOND = 4 * 1900 // 5

# RoCEv2 on every port, the slow ports sending for about as long as port 0
ROCE_FAST = 800
ROCE_SLOW = 450


@cocotb.test()
async def short_beyond_tolerance(dut):
    """Four times as long as the tolerance: frames of the fast port are lost, each one counted, and the other
    ports lose none."""
    await run_burst(dut, f"{BEYOND} frames of 65 bytes at a beat every cycle", SHORT, BEYOND, False)


@cocotb.test()
async def roce_beyond_tolerance(dut):
    """RoCEv2 frames of 65 bytes on every port, 4,000 cycles of them on the fast port: only the fast port loses
    frames, each dropped whole and counted once in DROP_OVERFLOW."""
    await run_burst(dut, f"{ROCE_FAST} RoCEv2 frames of 65 bytes at a beat every cycle, {ROCE_SLOW} on each other port",
                    SHORT, ROCE_FAST, False, kinds=ROCE_KINDS, other=ROCE_SLOW)
