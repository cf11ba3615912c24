import cocotb
from cocotb.triggers import ClockCycles

from kpenv import RESP_OKAY, RESP_SLVERR, KpEnv, packets, regs, watchdog

QPN = 0x000E01
UNMAPPED = [0x003C, 0x0080, 0x0FFC, 0x1060, 0x10FC, 0x111C, 0x1200, 0x1400, 0x1440, 0x1800, 0x20F0, 0x20FC,
            0x2100, 0x2190, 0x2450, 0x24FC, 0x3100, 0x4000, 0x8000, 0xFFFC]

# pause reception registers of port 0, with their fields and reset values in KP1
PFC_RX_EN = 0x1040
PFC_RX_RATE = 0x1044
PFC_RX_LIMIT = 0x1048
PFC_RX_PAUSE = 0x104C
PFC_RX_STUCK = 0x1050
PFC_RX_MASKS = {PFC_RX_EN: 0xFF, PFC_RX_RATE: 0x1FFFF, PFC_RX_LIMIT: 0xFFFF}
PFC_RX_RESET = {PFC_RX_EN: 0, PFC_RX_RATE: 76800, PFC_RX_LIMIT: 0, PFC_RX_PAUSE: 0, PFC_RX_STUCK: 0}
# port 0 counters 18 to 29, PFC_RX_FRAMES first and CARVE_MISS last
PFC_RX_COUNTERS = [0x2000 + 8 * index for index in range(18, 30)]
CARVE_USED = regs.port_reg(0, regs.P_CARVE_USED)
READ_ONLY = [regs.ID, regs.STATUS, regs.TIME_US, regs.BUF_USED, regs.CHARGED, regs.SHARED_USED, PFC_RX_PAUSE,
             CARVE_USED]


def reset_table():
    values = regs.reset_values(1)
    values.update(PFC_RX_RESET)
    for addr in PFC_RX_COUNTERS:
        values[addr] = 0
        values[addr + 4] = 0
    return values


@cocotb.test()
async def register_map(dut):
    """Reset values, read-only and write-one-to-clear behaviour, shadowing, SLVERR and the 64-bit counters."""
    env = KpEnv(dut, seed=141)

    async def body():
        await env.reset()
        await env.wait_init()

        # reset values
        for addr, value in sorted(reset_table().items()):
            seen = await env.read(addr)
            if seen != value:
                env.error(f"reset value at 0x{addr:04x}: read 0x{seen:08x}, table 0x{value:08x}")
        status = await env.read(regs.STATUS)
        if not status & regs.STATUS_QP_INIT_DONE or status & regs.STATUS_Q_STOPPED:
            env.error(f"STATUS 0x{status:08x} after the QP clear")

        # unmapped addresses
        for addr in UNMAPPED:
            value, resp = await env.read_resp(addr)
            if resp != RESP_SLVERR or value != 0:
                env.error(f"read of unmapped 0x{addr:04x}: data 0x{value:08x} response {resp}")
            resp = await env.write_resp(addr, 0xFFFFFFFF)
            if resp != RESP_SLVERR:
                env.error(f"write to unmapped 0x{addr:04x}: response {resp}")

        # read-only registers ignore writes with OKAY
        for addr in READ_ONLY + [regs.port_stat(0, "RX_FRAMES"), regs.global_stat("HOST_PKTS")] + PFC_RX_COUNTERS:
            before = await env.read(addr)
            resp = await env.write_resp(addr, 0x5A5A5A5A)
            after = await env.read(addr)
            if resp != RESP_OKAY:
                env.error(f"write to read-only 0x{addr:04x}: response {resp}")
            if addr not in (regs.TIME_US, regs.STATUS) and after != before:
                env.error(f"write to read-only 0x{addr:04x} changed it from 0x{before:08x} to 0x{after:08x}")
        value = await env.read(regs.COMMIT)
        if value:
            env.error(f"COMMIT reads 0x{value:08x}")

        # every writable field, then back to the reset value
        masks = dict(regs.WRITE_MASKS)
        masks[regs.INT_ENABLE] = 0x7F
        masks.update(PFC_RX_MASKS)
        for prio in range(8):
            masks[regs.DRR_QUANTUM + 4 * prio] = 0xFFFF
        for offset, mask in regs.PORT_WRITE_MASKS.items():
            masks[regs.port_reg(0, offset)] = mask
        for k in range(8):
            masks[regs.port_reg(0, regs.P_DSCP_MAP + 4 * k)] = 0xFFFFFF
        for prio in range(8):
            for offset, mask in regs.QUEUE_WRITE_MASKS.items():
                masks[regs.queue_reg(0, prio, offset)] = mask
        reset = reset_table()
        for addr, mask in sorted(masks.items()):
            if addr == regs.CTRL:
                continue
            await env.write(addr, 0xFFFFFFFF, model=False)
            seen = await env.read(addr)
            if addr == regs.port_reg(0, regs.P_MAX_FRAME):
                # the specification stores the largest value as 16,320
                mask = 16320
            if seen != mask:
                env.error(f"0x{addr:04x} after writing ones: 0x{seen:08x}, fields 0x{mask:08x}")
            await env.write(addr, reset[addr], model=False)

        # a written 0 of PFC_RX_RATE reads 1, and PFC_RX_STUCK reads 0 after ones with no pause
        for value, stored in ((0, 1), (3, 3), (0, 1)):
            await env.write(PFC_RX_RATE, value, model=False)
            seen = await env.read(PFC_RX_RATE)
            if seen != stored:
                env.error(f"PFC_RX_RATE written {value} reads {seen}, {stored} expected")
        await env.write(PFC_RX_RATE, reset[PFC_RX_RATE], model=False)
        resp = await env.write_resp(PFC_RX_STUCK, 0xFFFFFFFF)
        seen = await env.read(PFC_RX_STUCK)
        if resp != RESP_OKAY or seen:
            env.error(f"PFC_RX_STUCK after a write of ones: response {resp}, reads 0x{seen:08x}")

        # byte strobes
        addr = regs.port_reg(0, regs.P_MAC_LO)
        await env.write(addr, 0x11223344, model=False)
        await env.axil.write(addr + 2, b"\xAB")
        seen = await env.read(addr)
        if seen != 0x11AB3344:
            env.error(f"byte write to MAC_LO: read 0x{seen:08x}, expected 0x11ab3344")
        await env.write(addr, 0, model=False)

        # interrupt status is write one to clear, irq follows the enables
        await env.qp_install(QPN)
        await env.send_credit(QPN, 1, 5)
        await ClockCycles(dut.clk, 20)
        status = await env.read(regs.INT_STATUS)
        if status != 1 << regs.INT_CR_UNDERFLOW:
            env.error(f"INT_STATUS 0x{status:02x} after a credit underflow")
        if int(dut.irq.value):
            env.error("irq high with no cause enabled")
        await env.write(regs.INT_ENABLE, 1 << regs.INT_CR_UNDERFLOW)
        await ClockCycles(dut.clk, 3)
        if not int(dut.irq.value):
            env.error("irq low with an enabled cause")
        await env.write(regs.INT_STATUS, 1 << regs.INT_CR_UNDERFLOW)
        await ClockCycles(dut.clk, 3)
        if int(dut.irq.value) or await env.read(regs.INT_STATUS):
            env.error("INT_STATUS or irq still set after the write of one")

        # a shadowed pool is active only after COMMIT
        await env.write(regs.SHARED_POOL, 4000)
        if await env.read(regs.SHARED_POOL) != 4000:
            env.error("SHARED_POOL does not read back its shadow")
        await env.send(packets.udp_sized(100))
        await env.enable()
        records = [await env.send(packets.roce_sized(QPN, 500, psn=psn)) for psn in range(3)]
        await env.wait_mac()
        if any(record.outcome.admitted for record in records):
            env.error("the model admits a frame into an uncommitted pool")
        # the specification bounds no latency from a frame's last beat to its decision, so the commit waits
        await ClockCycles(dut.clk, 64)
        await env.write(regs.COMMIT, 1)
        for psn in range(3, 8):
            await env.send(packets.roce_sized(QPN, 500, psn=psn))

        # 64-bit counters: the high word comes from the holding register of the last low read
        await env.drain()
        low = await env.read(regs.port_stat(0, "RX_FRAMES"))
        high = await env.read(regs.port_stat(0, "RX_FRAMES") + 4)
        other_high = await env.read(regs.port_stat(0, "ADMIT") + 4)
        if (high << 32 | low) != env.model.port_stats[0]["RX_FRAMES"] or high or other_high:
            env.error(f"RX_FRAMES read as 0x{high:08x}_{low:08x}, other high word 0x{other_high:08x}")
        await env.finish(qpns=[QPN])

    await watchdog(body(), 400000)
