import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog
from kpmodel.model import CAP_MARGIN, DECISION_WRITTEN, NUM_CELLS

CAP = NUM_CELLS - CAP_MARGIN
JUMBO = 9216
JUMBO_CELLS = JUMBO // 64
FILL_FRAMES = 110

# The failed jumbo frame fits below the cap with room for 20 of its own cells written before its check, far
# more than the two the model counts, because the count depends on write timing that the ports do not show.
CHARGED = CAP - JUMBO_CELLS - 20
TOP_UP = CHARGED - FILL_FRAMES * JUMBO_CELLS

# without held cells the probe fits with about 60 cells to spare, while the failed frame holds about twice that
PROBE_CELLS = 100
PROBE_DELAY = 12
CONTROL_DELAY = 600

# the host output stage may read this many cells of a stalled host ahead, which releases them early
HOST_AHEAD = 16


@cocotb.test()
async def held_cells_decide(dut):
    """A frame that fits under the cap by its charges is dropped while a failed jumbo frame's cells return.

    The host is stalled while lossy frames of one queue fill the buffer to CHARGED cells. A jumbo frame
    with an FCS error is admitted and then fails, and a probe frame follows it on the same port once its
    last beat is in. The probe's decision falls after the failed frame's charge has left the counters and
    while most of its cells are still held, so the held cells alone take it over the cap. The same frame
    sent again once the cells are back is admitted.
    """
    env = PortsEnv(dut, seed=131)
    dut._log.info("cap %d cells, filled to %d, probe of %d cells", CAP, CHARGED, PROBE_CELLS)

    async def body():
        # one queue with a floor over the whole buffer, so that only the cap can refuse a frame
        await env.bring_up(ports=1, shared_pool=0, floor=0, queue_regs={(0, 0, regs.Q_FLOOR): 16383})
        env.driver.wire_rate = None
        env.host.pause = True
        env.credit_hold = True

        for index in range(FILL_FRAMES):
            env.queue_wire(packets.with_fcs(packets.udp_sized(JUMBO - 4, seed=index)), 0)
        env.queue_wire(packets.with_fcs(packets.udp_sized(64 * TOP_UP - 4, seed=FILL_FRAMES)), 0)
        await env.wait_idle()
        await ClockCycles(dut.clk, 400)
        if env.model.charged_total != CHARGED:
            env.error(f"the model charges {env.model.charged_total} cells after the fill, {CHARGED} planned")

        failed = env.queue_wire(packets.with_fcs(packets.udp_sized(JUMBO - 4, seed=500)), 0, fcs_error=True,
                                label="failed")
        probe = env.queue_wire(packets.with_fcs(packets.udp_sized(64 * PROBE_CELLS - 4, seed=501)), 0,
                               label="probe")
        probe.not_before = 1 << 60

        def release_probe(port, record, beat):
            if record is failed and beat == env.driver.beats(record) - 1:
                probe.not_before = env.cycle + PROBE_DELAY

        env.driver.beat_listeners.append(release_probe)
        await env.wait_idle()
        env.driver.beat_listeners.remove(release_probe)

        decided, _ = env.decision_cycles(probe, probe.start_cycle)
        held = env.model.held(decided)
        env.log.info("failed frame ends at cycle %d, probe starts at %d and is decided about cycle %d with %d "
                     "cells held", failed.end_cycle, probe.start_cycle, decided, held)
        if failed.outcome is None or not failed.outcome.admitted:
            env.error("the model did not admit the failed frame before its verdict")
        if probe.outcome is None or probe.outcome.reason != "CAP":
            env.error(f"the model does not drop the probe for the cap: {probe.outcome}")
        if CHARGED + DECISION_WRITTEN + PROBE_CELLS > CAP:
            env.error("the probe would exceed the cap without held cells")

        await ClockCycles(dut.clk, CONTROL_DELAY)
        control = env.queue_wire(packets.with_fcs(packets.udp_sized(64 * PROBE_CELLS - 4, seed=502)), 0,
                                 label="control")
        await env.wait_idle()
        if control.outcome is None or not control.outcome.forwarded:
            env.error(f"the model does not admit the control frame: {control.outcome}")

        charged = await env.read(regs.CHARGED)
        env.log.info("CHARGED %d with the host stalled, model %d (the host stage may have read up to %d "
                     "cells ahead)", charged, env.model.charged_total, HOST_AHEAD)
        if not env.model.charged_total - HOST_AHEAD <= charged <= env.model.charged_total:
            env.error(f"CHARGED {charged}, model {env.model.charged_total}")
        cap_drops = await env.read64(regs.drop_stat(0, "CAP"))
        if cap_drops != 1:
            env.error(f"CAP drops of queue 0: {cap_drops}, 1 expected (the probe)")

        env.host.pause = False
        env.credit_hold = False
        await env.finish_ports()

    await watchdog(body(), 400000)
