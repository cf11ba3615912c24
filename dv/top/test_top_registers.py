import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import RESP_OKAY, RESP_SLVERR, packets, qp_data, regs, watchdog

QPN = 0x000F01
QPNS = (QPN, 0x000F02, 0x010F03, 0x000F04)
GLOBAL_RW = (regs.CTRL, regs.INT_ENABLE, regs.TICK_DIV, regs.SHARED_POOL, regs.CNP_INTERVAL, regs.WATCHDOG_TIME,
             regs.SLEEP_IDLE, regs.STRICT_MASK, regs.QP_ECN_MIN, regs.QP_ECN_MAX, regs.QP_ECN_SLOPE, regs.QP_INDEX,
             regs.QP_DATA_LO, regs.QP_DATA_HI)
OVERRUN = regs.global_stat("DROP_OVERRUN")
READ_ONLY = (regs.ID, regs.STATUS, regs.TIME_US, regs.BUF_USED, regs.CHARGED, regs.SHARED_USED)
# frames that may be dequeued ahead of the frame being read (Scheduling and host output)
DEQUEUE_AHEAD = 2
# STATUS holds QP_INIT_DONE, Q_STOPPED, BANK_AWAKE and BANK_LIVE
STATUS_FIELDS = 0x00FFFF03

# pause reception registers of a port block
P_PFC_RX_EN = 0x040
P_PFC_RX_RATE = 0x044
P_PFC_RX_LIMIT = 0x048
P_PFC_RX_PAUSE = 0x04C
P_PFC_RX_STUCK = 0x050
PFC_RX_RATE_RESET = {1: 76800, 4: 19200}
PFC_RX_WRITE_MASKS = {P_PFC_RX_EN: 0xFF, P_PFC_RX_RATE: 0x1FFFF, P_PFC_RX_LIMIT: 0xFFFF}
# port counters 18 to 27 (PFC_RX_FRAMES, CTRL_DISCARD and PFC_RX_XOFF of each priority), then CARVE_ADMIT and
# CARVE_MISS
PFC_RX_FIRST_STAT = 18
PORT_STAT_SLOTS = 30
INT_ENABLE_MASK = 0x7F
INT_PFC_RX_STUCK = 6


def pfc_rx_stat(port, index):
    return regs.PSTAT_BASE + regs.PSTAT_STRIDE * port + 8 * index


def pfc_rx_reset_values(num_ports):
    """Reset value of the pause reception registers and counters, by address."""
    values = {}
    for port in range(num_ports):
        values[regs.port_reg(port, P_PFC_RX_EN)] = 0
        values[regs.port_reg(port, P_PFC_RX_RATE)] = PFC_RX_RATE_RESET[num_ports]
        values[regs.port_reg(port, P_PFC_RX_LIMIT)] = 0
        values[regs.port_reg(port, P_PFC_RX_PAUSE)] = 0
        values[regs.port_reg(port, P_PFC_RX_STUCK)] = 0
        for index in range(PFC_RX_FIRST_STAT, PORT_STAT_SLOTS):
            values[pfc_rx_stat(port, index)] = 0
            values[pfc_rx_stat(port, index) + 4] = 0
    return values


def overrun_addrs(num_ports):
    """The global DROP_OVERRUN and that of every port."""
    return [OVERRUN] + [regs.port_stat(port, "DROP_OVERRUN") for port in range(num_ports)]


def field_masks(num_ports):
    """Writable bits of every RW register, by address."""
    masks = dict(regs.WRITE_MASKS)
    masks[regs.INT_ENABLE] = INT_ENABLE_MASK
    for prio in range(8):
        masks[regs.DRR_QUANTUM + 4 * prio] = 0xFFFF
    for port in range(num_ports):
        for offset, mask in regs.PORT_WRITE_MASKS.items():
            masks[regs.port_reg(port, offset)] = mask
        for offset, mask in PFC_RX_WRITE_MASKS.items():
            masks[regs.port_reg(port, offset)] = mask
        for k in range(8):
            masks[regs.port_reg(port, regs.P_DSCP_MAP + 4 * k)] = 0xFFFFFF
        for prio in range(8):
            for offset, mask in regs.QUEUE_WRITE_MASKS.items():
                masks[regs.queue_reg(port, prio, offset)] = mask
    return masks


def unmapped(num_ports):
    """Addresses in every gap of the map, and the blocks of ports that the build does not have."""
    addrs = [0x003C, 0x0080, 0x0400, 0x0FFC]
    for port in range(4):
        base = regs.port_reg(port, 0)
        if port >= num_ports:
            addrs += [base, base + regs.P_MAX_FRAME, base + regs.Q_BASE, base + 0x3FC,
                      base + P_PFC_RX_EN, base + P_PFC_RX_STUCK,
                      regs.PSTAT_BASE + regs.PSTAT_STRIDE * port, pfc_rx_stat(port, PFC_RX_FIRST_STAT)]
            continue
        addrs += [base + 0x060, base + 0x080, base + 0x0FC]
        for prio in range(8):
            addrs.append(regs.queue_reg(port, prio, 0x1C))
        addrs += [base + 0x200, base + 0x3FC]
        addrs += [pfc_rx_stat(port, PORT_STAT_SLOTS), pfc_rx_stat(port, PORT_STAT_SLOTS) + 4,
                  pfc_rx_stat(port, 31), regs.PSTAT_BASE + regs.PSTAT_STRIDE * port + 0xFC]
    addrs += [regs.GSTAT_BASE + 8 * len(regs.GLOBAL_STATS), regs.GSTAT_BASE + 0xFC, 0x2800, 0x2FFC]
    addrs += [regs.DSTAT_BASE + 0x20 * 8 * num_ports, 0x3FFC, 0x4000, 0x8000, 0xFFFC]
    return addrs


def counter_addrs(num_ports):
    addrs = []
    for port in range(num_ports):
        for name in regs.PORT_STATS:
            addrs.append(regs.port_stat(port, name))
        for index in range(PFC_RX_FIRST_STAT, PORT_STAT_SLOTS):
            if pfc_rx_stat(port, index) not in addrs:
                addrs.append(pfc_rx_stat(port, index))
    for name in regs.GLOBAL_STATS:
        addrs.append(regs.global_stat(name))
    for qid in range(8 * num_ports):
        for reason in regs.DROP_REASONS:
            addrs.append(regs.drop_stat(qid, reason))
    return addrs


@cocotb.test()
async def register_table(dut):
    """Reset value, access type and reserved bits of every register and counter of the build."""
    env = PortsEnv(dut, seed=561)
    ports = env.num_ports

    async def body():
        await env.reset()
        await env.wait_init()

        # reset values; DROP_OVERRUN has a test of its own
        reset = regs.reset_values(ports)
        reset.update(pfc_rx_reset_values(ports))
        for addr in overrun_addrs(ports):
            reset.pop(addr)
            reset.pop(addr + 4)
        for addr, value in sorted(reset.items()):
            seen = await env.read(addr)
            if seen != value:
                env.error(f"reset value at 0x{addr:04x}: read 0x{seen:08x}, table 0x{value:08x}")
        status = await env.read(regs.STATUS)
        if not status & regs.STATUS_QP_INIT_DONE or status & regs.STATUS_Q_STOPPED or status & ~STATUS_FIELDS:
            env.error(f"STATUS 0x{status:08x} after the QP clear")
        if (status >> regs.STATUS_BANK_LIVE_LSB) & 0xFF:
            env.error(f"STATUS.BANK_LIVE 0x{status >> 16 & 0xFF:02x} with an empty buffer")
        if not (status >> regs.STATUS_BANK_AWAKE_LSB) & 1:
            env.error(f"STATUS.BANK_AWAKE 0x{status >> 8 & 0xFF:02x} without bank 0, which never sleeps")

        # unmapped addresses answer SLVERR, reads with zero data
        for addr in unmapped(ports):
            value, resp = await env.read_resp(addr)
            if resp != RESP_SLVERR or value != 0:
                env.error(f"read of unmapped 0x{addr:04x}: data 0x{value:08x} response {resp}")
            resp = await env.write_resp(addr, 0xFFFFFFFF)
            if resp != RESP_SLVERR:
                env.error(f"write to unmapped 0x{addr:04x}: response {resp}")

        # read-only registers and every counter word ignore writes with OKAY
        counters = [addr for addr in counter_addrs(ports) if addr not in overrun_addrs(ports)]
        pause = [regs.port_reg(port, offset) for port in range(ports) for offset in (P_PFC_RX_PAUSE, regs.P_CARVE_USED)]
        for addr in list(READ_ONLY) + pause + [word for addr in counters for word in (addr, addr + 4)]:
            before = await env.read(addr)
            resp = await env.write_resp(addr, 0x5A5A5A5A)
            after = await env.read(addr)
            if resp != RESP_OKAY:
                env.error(f"write to read-only 0x{addr:04x}: response {resp}")
            if addr not in (regs.TIME_US, regs.STATUS) and after != before:
                env.error(f"write to read-only 0x{addr:04x} changed it from 0x{before:08x} to 0x{after:08x}")

        # write-only COMMIT reads zero, QP_CMD reads BUSY alone
        for value in (0xFFFFFFFE, 0):
            resp = await env.write_resp(regs.COMMIT, value)
            seen = await env.read(regs.COMMIT)
            if resp != RESP_OKAY or seen:
                env.error(f"COMMIT after writing 0x{value:08x}: response {resp}, reads 0x{seen:08x}")
        seen = await env.read(regs.QP_CMD)
        if seen:
            env.error(f"idle QP_CMD reads 0x{seen:08x}")
        resp = await env.write_resp(regs.QP_CMD, 0xFFFFFFFC)
        await ClockCycles(dut.clk, 50)
        seen = await env.read(regs.QP_CMD)
        if resp != RESP_OKAY or seen & ~1:
            env.error(f"QP_CMD after writing reserved bits: response {resp}, reads 0x{seen:08x}")

        # every writable field, its reserved bits, then the reset value
        masks = field_masks(ports)
        for addr, mask in sorted(masks.items()):
            for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A):
                await env.write(addr, pattern, model=False)
                seen = await env.read(addr)
                want = pattern & mask
                if any(addr == regs.port_reg(port, regs.P_MAX_FRAME) for port in range(ports)):
                    want = min(max(want, 64), 16320)
                if seen != want:
                    env.error(f"0x{addr:04x} after writing 0x{pattern:08x}: reads 0x{seen:08x}, "
                              f"fields give 0x{want:08x}")
            await env.write(addr, reset.get(addr, 0), model=False)

        # PFC_RX_RATE stores a written 0 as 1, PFC_RX_STUCK clears on ones and holds no bit without a pause
        for port in range(ports):
            addr = regs.port_reg(port, P_PFC_RX_RATE)
            for value, stored in ((0, 1), (1, 1), (2, 2), (0x20000, 1), (0xFFFE0000, 1), (0x1FFFF, 0x1FFFF),
                                  (0xFFFFFFFF, 0x1FFFF)):
                resp = await env.write_resp(addr, value)
                seen = await env.read(addr)
                if resp != RESP_OKAY or seen != stored:
                    env.error(f"port {port}: PFC_RX_RATE written 0x{value:08x} reads 0x{seen:08x} (response {resp}), "
                              f"0x{stored:05x} expected")
            await env.write(addr, PFC_RX_RATE_RESET[ports], model=False)
            addr = regs.port_reg(port, P_PFC_RX_STUCK)
            for value in (0xFFFFFFFF, 0xFF, 0):
                resp = await env.write_resp(addr, value)
                seen = await env.read(addr)
                if resp != RESP_OKAY or seen:
                    env.error(f"port {port}: PFC_RX_STUCK written 0x{value:08x} with no pause reads 0x{seen:08x} "
                              f"(response {resp})")

        # PORT_EN of every port, written with no traffic on the MAC
        for port in range(ports):
            await env.write(regs.CTRL, 0x100 | 1 << port, model=False)
            seen = await env.read(regs.CTRL)
            if seen != 0x100 | 1 << port:
                env.error(f"CTRL reads 0x{seen:08x} after enabling port {port}")
        await env.write(regs.CTRL, 0x100, model=False)

        # MAX_FRAME is stored within 64 to 16,320
        for port in range(ports):
            addr = regs.port_reg(port, regs.P_MAX_FRAME)
            for value, stored in ((0, 64), (63, 64), (64, 64), (65, 65), (16320, 16320), (16321, 16320),
                                  (0x3FFF, 16320)):
                await env.write(addr, value, model=False)
                seen = await env.read(addr)
                if seen != stored:
                    env.error(f"port {port}: MAX_FRAME written {value} reads {seen}, {stored} expected")
            await env.write(addr, 9216, model=False)

        # byte strobes on a port register and a queue register
        for addr in (regs.port_reg(ports - 1, regs.P_MAC_LO), regs.queue_reg(ports - 1, 7, regs.Q_ECN_SLOPE)):
            await env.write(addr, 0x11223344, model=False)
            await env.axil.write(addr + 2, b"\xAB")
            await env.axil.write(addr, b"\xCD")
            seen = await env.read(addr)
            want = 0x33CD if addr & regs.Q_BASE else 0x11AB33CD
            if seen != want:
                env.error(f"byte writes to 0x{addr:04x}: read 0x{seen:08x}, expected 0x{want:08x}")
            await env.write(addr, 0, model=False)

        # INT_STATUS clears only the bits written with one
        await env.qp_install(QPN)
        await env.send_credit(QPN, 1, 5)
        await ClockCycles(dut.clk, 20)
        for value in (0xFFFFFFFD, 0):
            await env.write(regs.INT_STATUS, value, model=False)
            seen = await env.read(regs.INT_STATUS)
            if seen != 1 << regs.INT_CR_UNDERFLOW:
                env.error(f"INT_STATUS 0x{seen:02x} after writing 0x{value:08x}")
        await env.write(regs.INT_STATUS, 1 << regs.INT_CR_UNDERFLOW)
        if await env.read(regs.INT_STATUS):
            env.error("INT_STATUS still set after its write of one")

        # shadowed registers read back the shadow, before and after COMMIT
        shadowed = [regs.SHARED_POOL, regs.QP_ECN_MIN, regs.QP_ECN_MAX, regs.QP_ECN_SLOPE]
        for port in range(ports):
            shadowed.append(regs.port_reg(port, regs.P_HEADROOM))
            shadowed.append(regs.port_reg(port, regs.P_CARVE))
            for prio in range(8):
                shadowed += [regs.queue_reg(port, prio, offset) for offset in regs.QUEUE_WRITE_MASKS]
        for index, addr in enumerate(shadowed):
            await env.write(addr, (index * 37 + 5) & masks[addr])
        for index, addr in enumerate(shadowed):
            if await env.read(addr) != (index * 37 + 5) & masks[addr]:
                env.error(f"shadowed 0x{addr:04x} does not read back its shadow before COMMIT")
        await env.write(regs.COMMIT, 1)
        for index, addr in enumerate(shadowed):
            if await env.read(addr) != (index * 37 + 5) & masks[addr]:
                env.error(f"shadowed 0x{addr:04x} changed on COMMIT")
        env.check()

    await watchdog(body(), 1500000)


@cocotb.test()
async def register_effects(dut):
    """TICK_DIV, PORT_EN, SLEEP_EN and SLEEP_IDLE seen in the block's behaviour."""
    env = PortsEnv(dut, seed=562)
    ports = env.num_ports

    async def body():
        await env.bring_up(qpns=QPNS[:ports], ports=0)

        # TICK_DIV sets the microsecond of TIME_US
        for divider in (333, 100, 64):
            await env.write(regs.TICK_DIV, divider)
            await ClockCycles(dut.clk, 2 * divider)
            start_cycle = env.cycle
            start = await env.read(regs.TIME_US)
            await ClockCycles(dut.clk, 40 * divider)
            end = await env.read(regs.TIME_US)
            elapsed = env.cycle - start_cycle
            ticks = (end - start) & 0xFFFF
            if abs(ticks - elapsed / divider) > 1.5:
                env.error(f"TICK_DIV {divider}: TIME_US advanced {ticks} in {elapsed} cycles")
        await env.write(regs.TICK_DIV, 100)

        # PORT_EN: a port counts frames only while its bit is set
        for port in range(ports):
            env.queue_frame(packets.udp_sized(200, seed=port), port)
        await env.wait_idle()
        for port in range(ports):
            await env.enable_ports(1 << port)
            for other in range(ports):
                env.queue_frame(packets.udp_sized(300, seed=other), other)
            await env.wait_idle()
        await env.drain()
        for port in range(ports):
            frames = await env.read64(regs.port_stat(port, "RX_FRAMES"))
            if frames != 1:
                env.error(f"port {port}: RX_FRAMES {frames} with its port enabled for one frame")
        await env.enable_ports((1 << ports) - 1)

        # SLEEP_IDLE: banks beyond bank 0 sleep once the buffer has been empty that long
        await env.write(regs.SLEEP_IDLE, 40)
        env.host.pause = True
        for index in range(24):
            env.queue_frame(packets.roce_sized(QPNS[index % ports], 9000, psn=index), index % ports)
        await env.wait_idle()
        busy = await env.read(regs.STATUS)
        env.host.pause = False
        await env.drain()
        emptied = env.cycle
        awake_early = (await env.read(regs.STATUS) >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
        await ClockCycles(dut.clk, 30 * 100 - (env.cycle - emptied))
        awake_before = (await env.read(regs.STATUS) >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
        await ClockCycles(dut.clk, 20 * 100)
        awake_after = (await env.read(regs.STATUS) >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
        env.log.info("STATUS 0x%08x while full; BANK_AWAKE 0x%02x at empty, 0x%02x at 30 us, 0x%02x at 50 us",
                     busy, awake_early, awake_before, awake_after)
        if bin((busy >> regs.STATUS_BANK_LIVE_LSB) & 0xFF).count("1") < 2:
            env.error(f"STATUS 0x{busy:08x}: 24 jumbo frames live in fewer than two banks")
        if awake_before == 1:
            env.error("the banks slept before SLEEP_IDLE had passed")
        if awake_after != 1:
            env.error(f"BANK_AWAKE 0x{awake_after:02x} after SLEEP_IDLE with SLEEP_EN set")

        # SLEEP_EN clear keeps the banks that traffic woke
        await env.write(regs.CTRL, (1 << ports) - 1)
        env.host.pause = True
        for index in range(24):
            env.queue_frame(packets.roce_sized(QPNS[index % ports], 9000, psn=index), index % ports)
        await env.wait_idle()
        env.host.pause = False
        await env.drain()
        await ClockCycles(dut.clk, 60 * 100)
        awake = (await env.read(regs.STATUS) >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
        if awake == 1:
            env.error("banks slept with SLEEP_EN clear")
        await env.write(regs.CTRL, 0x100 | (1 << ports) - 1)

        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 2000000)


@cocotb.test()
async def drop_overrun_counter(dut):
    """DROP_OVERRUN, global and per port, reads zero from reset, ignores writes, and stays zero under line-rate
    headers on every port."""
    env = PortsEnv(dut, seed=563)
    ports = env.num_ports

    async def body():
        await env.bring_up(qpns=QPNS[:ports])
        for addr in [word for counter in overrun_addrs(ports) for word in (counter, counter + 4)]:
            value, resp = await env.read_resp(addr)
            if resp != RESP_OKAY or value:
                env.error(f"DROP_OVERRUN word 0x{addr:04x} after reset: 0x{value:08x}, response {resp}")
            resp = await env.write_resp(addr, 0xFFFFFFFF)
            if resp != RESP_OKAY:
                env.error(f"write to DROP_OVERRUN word 0x{addr:04x}: response {resp}")
        for index in range(600):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], 60, psn=index), port)
        await env.wait_idle()
        for addr in overrun_addrs(ports):
            value, resp = await env.read_resp(addr)
            if resp != RESP_OKAY or value:
                env.error(f"DROP_OVERRUN at 0x{addr:04x}: {value} (response {resp}) after minimum frames at line rate")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1000000)


async def read_latency(env, record):
    dut = env.dut
    started = None
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value) and started is not None:
            record.append(env.cycle - started)
            started = None
        if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            started = env.cycle


async def feed_minimum_frames(env, feeding):
    """Keeps minimum frames queued on every port until told to stop."""
    psn = 0
    while feeding["on"]:
        for port in range(env.num_ports):
            while len(env.queues[port].frames) < 8:
                env.queue_frame(packets.roce_sized(QPNS[port], 60, psn=psn), port)
                psn += 1
        await ClockCycles(env.dut.clk, 16)


@cocotb.test()
async def counter_read_within_16_cycles(dut):
    """Every counter word read while minimum frames count, or are dropped, on every port returns within 16 cycles."""
    env = PortsEnv(dut, seed=564)
    ports = env.num_ports

    async def body():
        await env.bring_up(qpns=QPNS[:ports])
        feeding = {"on": True}
        cocotb.start_soon(feed_minimum_frames(env, feeding))
        await ClockCycles(dut.clk, 200)
        latencies = []
        monitor = cocotb.start_soon(read_latency(env, latencies))
        for addr in counter_addrs(ports):
            if addr in overrun_addrs(ports):
                continue
            await env.read(addr)
            await env.read(addr + 4)
        busy = env.driver.busy() or any(queue.frames for queue in env.queues)
        feeding["on"] = False
        monitor.cancel()
        env.log.info("%d counter reads, longest %d cycles, traffic still running: %s", len(latencies),
                     max(latencies), busy)
        if not busy:
            env.error("the traffic ended before the reads did")
        slow = [latency for latency in latencies if latency > 16]
        if slow:
            env.error(f"{len(slow)} counter reads took more than 16 cycles, longest {max(slow)}")

        # the drop counters read while every frame is dropped, which is the most drop events the MACs can give
        await env.wait_idle()
        await env.drain()
        await env.write(regs.SHARED_POOL, 0)
        for port in range(ports):
            await env.write(regs.queue_reg(port, 0, regs.Q_FLOOR), 0)
        await env.write(regs.COMMIT, 1)
        feeding["on"] = True
        cocotb.start_soon(feed_minimum_frames(env, feeding))
        await ClockCycles(dut.clk, 200)
        latencies.clear()
        monitor = cocotb.start_soon(read_latency(env, latencies))
        for qid in range(8 * ports):
            for reason in regs.DROP_REASONS:
                addr = regs.drop_stat(qid, reason)
                await env.read(addr)
                await env.read(addr + 4)
        for port in range(ports):
            await env.read(regs.drop_stat(8 * port, "POOL"))
        busy = env.driver.busy() or any(queue.frames for queue in env.queues)
        feeding["on"] = False
        monitor.cancel()
        drops = sum(env.model.drop_stats[8 * port]["POOL"] for port in range(ports))
        env.log.info("%d drop counter reads during %d drops, longest %d cycles, traffic still running: %s",
                     len(latencies), drops, max(latencies), busy)
        if not busy:
            env.error("the dropped traffic ended before the reads did")
        slow = [latency for latency in latencies if latency > 16]
        if slow:
            env.error(f"{len(slow)} drop counter reads took more than 16 cycles, longest {max(slow)}")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1500000)


def counter_registers(dut):
    """Counter registers of the statistics block, as its unit test names them."""
    for child in dut:
        stats = getattr(child, "u_stats", None) if hasattr(child, "_sub_handles") else None
        if stats is not None and hasattr(stats, "g_port_counter"):
            return stats
    return None


@cocotb.test()
async def counter_read_across_carry(dut):
    """ADMIT and HOST_PKTS counted across the 32-bit carry while low and high words are read in pairs."""
    env = PortsEnv(dut, seed=565)
    ports = env.num_ports
    start = 0x0000_0002_FFFF_FFF0

    async def body():
        await env.bring_up(qpns=QPNS[:ports])
        stats = counter_registers(dut)
        if stats is None:
            env.error("no statistics block with port counters below the top, so no counter can be preset")
            env.check()
        port = ports - 1
        admit = stats.g_port_counter[port * len(regs.PORT_STATS) + regs.PORT_STATS.index("ADMIT")].u_counter.count_q
        host = stats.g_global_counter[regs.GLOBAL_STATS.index("HOST_PKTS")].u_counter.count_q
        cases = (("ADMIT", regs.port_stat(port, "ADMIT"), admit, env.model.port_stats[port]),
                 ("HOST_PKTS", regs.global_stat("HOST_PKTS"), host, env.model.global_stats))
        psn = 0
        for name, addr, register, stats_dict in cases:
            # preset with the block idle, so that no event meets the write
            await env.drain()
            await ClockCycles(dut.clk, 1)
            register.value = start
            stats_dict[name] = start
            await ClockCycles(dut.clk, 2)
            for _ in range(60):
                env.queue_frame(packets.roce_sized(QPNS[port], 60, psn=psn), port)
                psn += 1
            values = []
            while (env.driver.busy() or env.queues[port].frames or env.pending()) and len(values) < 400:
                low = await env.read(addr)
                high = await env.read(addr + 4)
                values.append((high << 32) | low)
            await ClockCycles(dut.clk, 300)
            low = await env.read(addr)
            high = await env.read(addr + 4)
            values.append((high << 32) | low)
            env.log.info("%s read as %s", name, [hex(value) for value in values[::8]])
            if any(later < earlier for earlier, later in zip(values, values[1:])):
                env.error(f"{name} read out of order across the carry: {[hex(value) for value in values]}")
            if not any(value < 3 << 32 for value in values):
                env.error(f"{name} never read below the carry")
            if values[-1] != start + 60:
                env.error(f"{name} ended at 0x{values[-1]:x}, 0x{start + 60:x} expected")
            if any(not start <= value <= start + 60 for value in values):
                env.error(f"{name} read outside the counted range: {[hex(value) for value in values]}")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1000000)


@cocotb.test()
async def strict_priority_and_zero_quantum(dut):
    """With the host stalled and then released, STRICT_MASK serves its priority first and a quantum of 0 never."""
    env = PortsEnv(dut, seed=566)
    rng = random.Random(566)
    ports = env.num_ports

    async def body():
        await env.bring_up(qpns=QPNS[:ports])
        await env.write(regs.DRR_QUANTUM + 4 * 3, 0)
        await env.write(regs.STRICT_MASK, 1 << 5)
        env.keep_delivered = True
        env.host.pause = True
        # the reset PCP map gives priority p to pcp p
        for index in range(8):
            for prio in (3, 1, 5, 2):
                port = index % ports
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(100, 800), psn=index,
                                                   tags=((packets.TPID_CTAG, prio, 1),)), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)
        env.host.pause = False
        while sum(len(env.expected.get((port, prio), ())) for port in range(ports) for prio in (1, 2, 5)):
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 2000)
        order = [(meta.port, meta.qprio, meta.cells) for meta, _ in env.delivered]
        env.log.info("served (port, priority, cells): %s", order)
        if any(prio == 3 for _, prio, _ in order):
            env.error("priority 3 served with a quantum of 0")

        # every frame was queued before the host ran, so only the packets that hold the 16 cells read
        # ahead, and the two packets that may be dequeued behind them, come before a waiting priority 5
        # packet
        cells = 0
        ahead = 0
        for index, (port, prio, size) in enumerate(order):
            if cells >= 16:
                ahead += 1
                waiting = [item for item in order[index:] if item[1] == 5]
                if prio != 5 and waiting and ahead > DEQUEUE_AHEAD:
                    env.error(f"packet {index} (port {port}, priority {prio}) served while {len(waiting)} strict "
                              f"priority 5 packets wait; (port, priority, cells) in order {order}")
                    break
            cells += size
        await env.write(regs.DRR_QUANTUM + 4 * 3, 2048)
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1000000)


@cocotb.test()
async def qp_command_during_clear(dut):
    """A QP write issued during the QP memory clear waits with BUSY set, and a command written meanwhile is ignored."""
    env = PortsEnv(dut, seed=567)

    async def body():
        await env.reset()
        await ClockCycles(dut.clk, 4)
        data = qp_data(QPN, limit=77)
        await env.write(regs.QP_INDEX, QPN & 0xFFF)
        await env.write(regs.QP_DATA_LO, data & 0xFFFFFFFF)
        await env.write(regs.QP_DATA_HI, data >> 32)
        await env.write(regs.QP_CMD, regs.QP_CMD_WRITE)
        busy = await env.read(regs.QP_CMD)
        status = await env.read(regs.STATUS)
        if status & regs.STATUS_QP_INIT_DONE:
            env.error("QP_INIT_DONE already set, the command did not meet the clear")
        if not busy & regs.QP_CMD_BUSY:
            env.error(f"QP_CMD reads 0x{busy:08x} while its write waits for the clear")
        # a read command while BUSY would overwrite QP_DATA with the entry, generation included
        await env.write(regs.QP_CMD, regs.QP_CMD_READ, model=False)
        await env.wait_init()
        await env.qp_wait()
        low = await env.read(regs.QP_DATA_LO)
        high = await env.read(regs.QP_DATA_HI)
        if (high << 32) | low != data:
            env.error(f"QP_DATA 0x{high:08x}_{low:08x} after a command written while BUSY, 0x{data:016x} written")
        entry = await env.qp_read(QPN & 0xFFF)
        if not entry.valid or entry.limit != 77 or entry.gen != 1:
            env.error(f"entry written during the clear reads {entry}")
        env.model.qps[QPN & 0xFFF] = entry
        await env.check_counters()
        env.check()

    await watchdog(body(), 200000)


@cocotb.test()
async def drr_quantum_share(dut):
    """Two backlogged priorities with quanta of 4,096 and 1,024 bytes share the host about 4 to 1."""
    env = PortsEnv(dut, seed=568)
    ports = env.num_ports

    async def body():
        await env.bring_up(qpns=QPNS[:ports])
        await env.write(regs.DRR_QUANTUM + 4 * 1, 4096)
        await env.write(regs.DRR_QUANTUM + 4 * 2, 1024)
        env.keep_delivered = True
        env.host.pause = True
        for index in range(48 // ports):
            for prio in (1, 2):
                for port in range(ports):
                    env.queue_frame(packets.roce_sized(QPNS[port], 1000, psn=index,
                                                       tags=((packets.TPID_CTAG, prio, 1),)), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)
        env.host.pause = False
        await env.drain()

        # the first packets fill the read-ahead before the host runs, so the share is taken after them
        served = [meta.qprio for meta, _ in env.delivered][4:44]
        share = served.count(1) / max(served.count(2), 1)
        env.log.info("priorities served %s, share %.2f", served, share)
        if not 2.5 <= share <= 6:
            env.error(f"priority 1 to priority 2 share {share:.2f} with quanta of 4,096 and 1,024 bytes")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1000000)
