import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from kpenv import CLK_NS, FIRST_ACCESS_CYCLE, RESET_ACCEPT_EDGE, RESP_OKAY, regs, watchdog
from kpmac import wire_record
from kppower import QPNS, FrameMaker, ListSource, PowerEnv
from test_top_qchannel import Channel, manual_read

# Cycles count from the one in which rst_n rises (cycle 0), and an output is taken as it stands before the edge
# that ends its cycle. An edge is numbered from the change it follows, edge 1 ending the cycle of that change.
EXIT_ACCEPT_EDGE = 3

RESET_CYCLES = 8
STOPPED_CYCLES = 200
WATCH_CYCLES = 24
FRAMES = 12
READIES = ("mac_rx_tready", "cr_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")


class Trace:
    """The Q-Channel outputs and the ready outputs as they stand before every edge."""

    def __init__(self, env):
        self.env = env
        self.samples = {}
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.samples[self.env.edge_index()] = {
                "rst_n": int(dut.rst_n.value), "qreqn": int(dut.qreqn.value), "qacceptn": int(dut.qacceptn.value),
                "qdeny": int(dut.qdeny.value), "readies": {name: int(getattr(dut, name).value) for name in READIES}}

    def stop(self):
        self.running = False

    def cycle(self, zero_edge, cycle):
        """Sample of a cycle counted from the one that edge zero_edge + 1 ends."""
        return self.samples.get(zero_edge + 1 + cycle)


async def mid_cycle(env, after_ps=CLK_NS * 500):
    await RisingEdge(env.dut.clk)
    await Timer(after_ps, "ps")


async def reset_pulse(env, cycles, on_release=None):
    """rst_n low from mid-cycle for cycles edges; returns the edges that end the first and last cycle of the
    reset. on_release runs in cycle 0, right after rst_n rises."""
    dut = env.dut
    await mid_cycle(env)
    env.in_reset = True
    env.port_up = False
    dut.rst_n.value = 0
    first = env.edge_index() + 1
    for listener in env.reset_listeners:
        listener(first)
    await ClockCycles(dut.clk, cycles)
    last = env.edge_index()
    await Timer(CLK_NS * 500, "ps")
    dut.rst_n.value = 1
    task = cocotb.start_soon(on_release()) if on_release is not None else None
    env.reset_cycle = env.cycle
    env.model.reset()
    env.expected.clear()
    env.credit_queue.clear()
    env.cnp_seen.clear()
    env.host_timing.clear()
    env.pfc_by_port = [[] for _ in range(env.num_ports)]
    env.in_reset = False
    return first, last, task


def check_reset_cycles(env, trace, first, last, label):
    for edge in range(first, last + 1):
        sample = trace.samples.get(edge)
        if sample is None:
            env.error(f"{label}: no sample at edge {edge}")
            continue
        if sample["rst_n"]:
            env.error(f"{label}: rst_n high at edge {edge}, inside the reset")
        if sample["qacceptn"] or sample["qdeny"]:
            env.error(f"{label}: qacceptn {sample['qacceptn']} qdeny {sample['qdeny']} in reset, at edge "
                      f"{edge - first + 1} of {last - first + 1}")


def first_error(env, label, wrong):
    if wrong:
        env.error(f"{label} in {len(wrong)} cycles, first {wrong[0]}")


async def traffic_after(env, source, maker):
    await env.bring_up(reset=False)
    value = await env.read(regs.ID)
    if value != 0x4B500000 | env.num_ports:
        env.error(f"ID reads 0x{value:08x} after the reset")
    for _ in range(FRAMES):
        source.records.append(wire_record(maker.wire(), 0))
    while source.records or env.driver.busy():
        await ClockCycles(env.dut.clk, 16)
    await env.finish(qpns=QPNS)


async def start(dut, seed):
    env = PowerEnv(dut, seed)
    source = ListSource()
    env.driver.set_source(0, source)
    await env.bring_up()
    return env, source, FrameMaker(random.Random(seed))


@cocotb.test()
async def reset_in_run(dut):
    """A reset with qreqn high: both outputs low in reset, qacceptn up after it, the first read in its cycle."""
    env, source, maker = await start(dut, 731)

    async def body():
        trace = Trace(env)
        read = {}

        async def first_read():
            read["edge"], read["data"], read["resp"] = await manual_read(env, regs.ID)

        first, last, task = await reset_pulse(env, RESET_CYCLES, first_read)
        await task
        await ClockCycles(dut.clk, WATCH_CYCLES)
        trace.stop()
        check_reset_cycles(env, trace, first, last, "reset with qreqn high")

        wrong_accept, wrong_deny, wrong_ready = [], [], []
        for cycle in range(WATCH_CYCLES):
            sample = trace.cycle(last, cycle)
            accept = int(cycle >= RESET_ACCEPT_EDGE)
            if sample["qacceptn"] != accept:
                wrong_accept.append((cycle, sample["qacceptn"]))
            if sample["qdeny"]:
                wrong_deny.append(cycle)
            readies = sample["readies"]
            if cycle < FIRST_ACCESS_CYCLE and (readies["s_axil_awready"] or readies["s_axil_wready"] or
                                               readies["s_axil_arready"]):
                wrong_ready.append((cycle, readies))
            if cycle == FIRST_ACCESS_CYCLE and not (readies["s_axil_awready"] and readies["s_axil_wready"]):
                wrong_ready.append((cycle, readies))
        env.log.info("after the reset, qacceptn by cycle %s", [trace.cycle(last, cycle)["qacceptn"]
                                                              for cycle in range(8)])
        first_error(env, f"qacceptn off its value, which rises at edge {RESET_ACCEPT_EDGE} after rst_n rises,",
                    wrong_accept)
        first_error(env, "qdeny high after a reset with qreqn high", wrong_deny)
        first_error(env, f"register port ready off its value, which rises in cycle {FIRST_ACCESS_CYCLE},", wrong_ready)

        # the read held from cycle 0 is accepted in the cycle that ends at that edge
        accepted = read["edge"] - 1 if read["edge"] is not None else None
        env.log.info("read issued in cycle 0 accepted in cycle %s, data %s, response %s", accepted,
                     None if read["data"] is None else hex(read["data"]), read["resp"])
        if accepted != FIRST_ACCESS_CYCLE:
            env.error(f"the read held from cycle 0 was accepted in cycle {accepted}, {FIRST_ACCESS_CYCLE} expected")
        if read["data"] != 0x4B500000 | env.num_ports or read["resp"] != RESP_OKAY:
            env.error(f"the first read after reset returned {read['data']} with response {read['resp']}")

        await traffic_after(env, source, maker)

    await watchdog(body(), 100000)


@cocotb.test()
async def reset_in_stop(dut):
    """A reset during an accepted stop, released with qreqn low: the block stays stopped until qreqn rises."""
    env, source, maker = await start(dut, 732)
    channel = Channel(env)

    async def body():
        trace = Trace(env)
        start_edge = env.edge_index() + 1
        if not await channel.request_stop("stop before the reset", expect_accept=True):
            env.error("the quiet block did not accept the stop")
        await ClockCycles(dut.clk, 10)
        first, last, _ = await reset_pulse(env, RESET_CYCLES)

        # qreqn rises in cycle STOPPED_CYCLES
        await ClockCycles(dut.clk, STOPPED_CYCLES)
        await Timer(CLK_NS * 300, "ps")
        dut.qreqn.value = 1
        rise_cycle = env.edge_index() - last
        await ClockCycles(dut.clk, WATCH_CYCLES)
        trace.stop()
        check_reset_cycles(env, trace, first, last, "reset in a stop")

        denied = [edge for edge, sample in sorted(trace.samples.items()) if edge >= start_edge and sample["qdeny"]]
        if denied:
            env.error(f"qdeny high in {len(denied)} cycles, from edge {denied[0]} (rst_n rose after edge {last}, "
                      f"qreqn in cycle {rise_cycle})")

        wrong_accept, wrong_ready = [], []
        for cycle in range(rise_cycle + WATCH_CYCLES):
            sample = trace.cycle(last, cycle)
            accept = int(cycle >= rise_cycle + EXIT_ACCEPT_EDGE)
            if sample["qacceptn"] != accept:
                wrong_accept.append((cycle, sample["qacceptn"]))
            if not accept and any(sample["readies"].values()):
                wrong_ready.append((cycle, sample["readies"]))
        for edge in range(first, last + 1):
            if any(trace.samples[edge]["readies"].values()):
                wrong_ready.append((edge - last - 1, trace.samples[edge]["readies"]))
        env.log.info("qacceptn around the reset release %s and around qreqn rising in cycle %d %s",
                     [trace.cycle(last, cycle)["qacceptn"] for cycle in range(-2, 8)], rise_cycle,
                     [trace.cycle(last, cycle)["qacceptn"] for cycle in range(rise_cycle, rise_cycle + 6)])
        first_error(env, f"qacceptn off its value, low until edge {EXIT_ACCEPT_EDGE} after qreqn rises,",
                    wrong_accept)
        first_error(env, "a ready output high while stopped", wrong_ready)

        await traffic_after(env, source, maker)

    await watchdog(body(), 100000)
