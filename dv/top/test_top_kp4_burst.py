import cocotb

from kprate import JUMBO, SHORT, run_burst

JUMBO_FRAMES = 16

# one port at a beat every cycle beside three at 25 Gb/s, for the 1,900 cycles of the burst tolerance
WITHIN = 1900 // 5


@cocotb.test()
async def jumbo_no_limit(dut):
    """9,216-byte frames at a beat every cycle on one port lose nothing, however long the burst."""
    await run_burst(dut, f"{JUMBO_FRAMES} frames of 9,216 bytes at a beat every cycle", JUMBO, JUMBO_FRAMES, True)


@cocotb.test()
async def short_within_tolerance(dut):
    """65-byte frames at a beat every cycle for the 1,900 cycles of the tolerance lose nothing."""
    await run_burst(dut, f"{WITHIN} frames of 65 bytes at a beat every cycle", SHORT, WITHIN, True)
