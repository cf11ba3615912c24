import cocotb

from test_top_frame_sizes import run_sweep


@cocotb.test()
async def frame_length_sweep_long(dut):
    """Every frame length from 6,501 to 9,216 bytes, RoCEv2 and other frames."""
    await run_sweep(dut, long_half=True)
