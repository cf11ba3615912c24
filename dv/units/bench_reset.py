from cocotb.handle import Immediate
from cocotb.triggers import Timer


async def fall_reset(clock, reset):
    """Assert an active-low reset from its released level, before the clock starts.

    A random start value of 0 would give a write of 0 no falling edge, and the
    registers behind a closed clock gate would keep their start values through reset.
    The model's own copy of the clock input starts with a value of its own, so the
    clock is held low from the start to keep its first evaluation from seeing a
    rising edge while the reset is released.
    """
    clock.value = Immediate(0)
    reset.value = Immediate(1)
    await Timer(1, unit="ns")
    reset.value = 0
    await Timer(1, unit="ns")
