import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import packets
from kprate import RateEnv, watchdog

SEED = 731
FRAMES = 8000
BOUND = 16


class ReadTimer:
    """Cycles from each accepted read address to the first cycle of its read data."""

    def __init__(self, dut):
        self.dut = dut
        self.latencies = []
        self.addresses = []

    async def run(self):
        dut = self.dut
        edges = 0
        accepted = None
        while True:
            await RisingEdge(dut.clk)
            edges += 1
            if accepted is not None and int(dut.s_axil_rvalid.value):
                self.latencies.append(edges - accepted[0])
                self.addresses.append(accepted[1])
                accepted = None
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                accepted = (edges, int(dut.s_axil_araddr.value))


@cocotb.test()
async def counter_reads_under_drop_storm(dut):
    """Every counter word read while 64-byte lossy frames are refused by an empty pool, one a cycle."""
    env = RateEnv(dut, SEED, 1, 512, None)

    async def body():
        await env.bring_up_rate(shared_pool=0, floor=0)
        timer = ReadTimer(dut)
        cocotb.start_soon(timer.run())

        frames = [packets.with_fcs(packets.udp_sized(60, seed=index)) for index in range(FRAMES)]
        env.load_wire(0, frames)
        while not env.feeds[0].records[0].start_cycle:
            await RisingEdge(dut.clk)

        words = []
        for _name, addr in env.model.counter_addrs():
            words += [addr, addr + 4]
        previous = {}
        storm_reads = 0
        while env.feeds[0].pending() or env.driver.busy():
            for addr in words:
                value = await env.read(addr)
                storm_reads += 1
                if addr in previous and value < previous[addr] and not addr & 4:
                    env.error(f"counter word 0x{addr:04x} went from {previous[addr]} to {value}")
                previous[addr] = value
                if not (env.feeds[0].pending() or env.driver.busy()):
                    break
        await ClockCycles(dut.clk, 100)

        figures = await env.finish_rate(strict=False)
        env.report("KP1 drop event every cycle", figures)
        worst = max(timer.latencies)
        env.log.info("%d counter reads during the storm, %d in all; read data at most %d cycles after the "
                     "address", storm_reads, len(timer.latencies), worst)
        slow = [(addr, latency) for addr, latency in zip(timer.addresses, timer.latencies) if latency > BOUND]
        if slow:
            env.error(f"{len(slow)} reads took more than {BOUND} cycles, worst {worst}, first at 0x{slow[0][0]:04x}")
        env.check()

    await watchdog(body(), 100000)
