import cocotb

from test_top_pfc_partner import MIN_CROSSINGS_LONGEST, RESPONSE_LONGEST, zero_loss_case


@cocotb.test()
async def lossless_partner_longest_delay(dut):
    """The longest partner response whose headroom fits the buffer, with the same traffic."""
    # the host drains at nearly its full rate between stalls, because each pause lets a response delay of
    # traffic into headroom
    await zero_loss_case(dut, 504, RESPONSE_LONGEST, MIN_CROSSINGS_LONGEST, 100000, 160000, busy=0.1,
                         run=(2000, 6000), stall=(2000, 5000))
