import cocotb

from pfccases import headroom_minimum_frames, rejected_lossy, storm_watchdog
from test_top_pfc_partner import (CABLE, FLOOR, MAX_FRAME, PAUSE_QUANTA, REFRESH, RESPONSE_SHORTEST, XOFF, make_env,
                                  setup)


@cocotb.test()
async def storm_watchdog_drop_mode(dut):
    """Priority 3 held in XOFF with nothing read from it: drop mode, its interrupt and drops, then the exit."""
    await storm_watchdog(dut, make_env, setup, MAX_FRAME, FLOOR, XOFF)


@cocotb.test()
async def lossy_rejected_beside_headroom(dut):
    """A full shared pool rejects lossy frames while lossless frames fill headroom up to the cap: no lossless drop."""
    await rejected_lossy(dut, make_env, setup, MAX_FRAME, FLOOR, RESPONSE_SHORTEST)


@cocotb.test()
async def headroom_minimum_frames_kp1(dut):
    """Minimum frames at line rate on one lossless priority, headroom by the rule for a 128-byte MAX_FRAME."""
    await headroom_minimum_frames(dut, 1, CABLE, REFRESH, PAUSE_QUANTA, setup)
