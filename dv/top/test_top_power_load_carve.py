import cocotb

from kpenv import watchdog
from test_top_power_load import tenth_load

READ_SHARE = 0.3
# per port, and with the shared pool within the buffer less the held cells of each build
CARVE = {1: 2000, 4: 700}
SHARED_POOL = {1: 12000, 4: 11000}


@cocotb.test()
async def tenth_load_carve(dut):
    """The tenth load with CARVE set on every port and a share of READ responses: gated register bits and
    sleeping banks."""
    num_ports = len(dut.mac_rx_tvalid)
    await watchdog(tenth_load(dut, 701, carve=CARVE[num_ports], read_share=READ_SHARE,
                              shared_pool=SHARED_POOL[num_ports]), 400000)
