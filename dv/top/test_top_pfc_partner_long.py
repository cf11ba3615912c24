import cocotb

from test_top_pfc_partner import MIN_CROSSINGS_LONGEST, RESPONSE_LONGEST, zero_loss_case


@cocotb.test()
async def lossless_partner_longest_delay(dut):
    """The longest partner response whose headroom fits the buffer, with the same traffic."""
    await zero_loss_case(dut, 504, RESPONSE_LONGEST, MIN_CROSSINGS_LONGEST, 100000, 160000, busy=0.3)
