import cocotb

from kprate import SHORT, run_burst

# four times the 1,900 cycles of the burst tolerance
BEYOND = 4 * 1900 // 5


@cocotb.test()
async def short_beyond_tolerance(dut):
    """Four times as long as the tolerance: frames of the fast port are lost, each one counted, and the other
    ports lose none."""
    await run_burst(dut, f"{BEYOND} frames of 65 bytes at a beat every cycle", SHORT, BEYOND, False)
