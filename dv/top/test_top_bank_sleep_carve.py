import cocotb

from test_top_bank_sleep import low_occupancy

READ_SHARE = 0.3
# per port, and with the shared pool within the buffer less the held cells of each build
CARVE = {1: 2000, 4: 700}
SHARED_POOL = {1: 12000, 4: 11000}


@cocotb.test()
async def low_occupancy_sleep_carve(dut):
    """The low-occupancy traffic with CARVE set on every port and a share of READ responses."""
    num_ports = len(dut.mac_rx_tvalid)
    await low_occupancy(dut, carve=CARVE[num_ports], read_share=READ_SHARE, shared_pool=SHARED_POOL[num_ports])
