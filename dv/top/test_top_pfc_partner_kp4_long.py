import cocotb

from test_top_pfc_partner_kp4 import MIN_CROSSINGS_LONGEST, RESPONSE_LONGEST, zero_loss_case


@cocotb.test()
async def lossless_partner_longest_delay(dut):
    """The longest partner response whose headroom fits the buffer on all four ports."""
    await zero_loss_case(dut, 704, RESPONSE_LONGEST, MIN_CROSSINGS_LONGEST, 90000, 140000, busy=0.3)
