import random

import cocotb
from cocotbext.axi import AxiProt

from kpcov import CovEnv
from kpenv import RESP_OKAY, regs, watchdog

LARGEST_FRAME = 16320
PROTS = (AxiProt(0), AxiProt(3), AxiProt(5), AxiProt(7))


def targets(num_ports):
    """Read-write registers whose value changes nothing while no frame arrives."""
    addrs = [regs.CNP_INTERVAL, regs.SLEEP_IDLE, regs.STRICT_MASK, regs.SHARED_POOL, regs.QP_ECN_MIN,
             regs.QP_ECN_MAX, regs.QP_ECN_SLOPE, regs.QP_INDEX, regs.QP_DATA_LO, regs.QP_DATA_HI]
    addrs += [regs.DRR_QUANTUM + 4 * prio for prio in range(8)]
    for port in range(num_ports):
        for offset in (regs.P_MAX_FRAME, regs.P_MAC_LO, regs.P_MAC_HI, regs.P_PCP_MAP, regs.P_PAUSE_QUANTA,
                       regs.P_REFRESH, regs.P_HEADROOM, regs.P_DSCP_MAP + 12):
            addrs.append(regs.port_reg(port, offset))
        for prio in (0, 5):
            for offset in (regs.Q_FLOOR, regs.Q_ALPHA, regs.Q_XOFF, regs.Q_XON, regs.Q_ECN_SLOPE):
                addrs.append(regs.queue_reg(port, prio, offset))
    return addrs


@cocotb.test()
async def byte_strobes_and_protection(dut):
    """Writes of one to four bytes merge into the register; the protection bits change nothing."""
    env = CovEnv(dut, seed=891)
    rng = random.Random(891)

    async def body():
        await env.reset()
        await env.wait_init()
        max_frames = {regs.port_reg(port, regs.P_MAX_FRAME) for port in range(env.num_ports)}
        for _ in range(3):
            for addr in targets(env.num_ports):
                first = rng.randint(0, 3)
                count = rng.randint(1, 4 - first)
                data = bytes(rng.randint(0, 255) for _ in range(count))
                if addr in max_frames and rng.random() < 0.5:
                    data = b"\xff" * count
                old = env.model.regs[addr]
                strobes = sum(0xFF << (8 * (first + index)) for index in range(count))
                new = int.from_bytes(bytes(first) + data, "little")
                merged = (old & ~strobes) | (new & strobes)
                resp = await env.axil.write(addr + first, data, prot=rng.choice(PROTS))
                if int(resp.resp) != RESP_OKAY:
                    env.error(f"write of {count} bytes at 0x{addr + first:04x}: response {resp.resp}")
                env.model.write(addr, merged)
                expected = env.model.regs[addr]
                if addr in max_frames and not 64 <= expected <= LARGEST_FRAME:
                    env.error(f"the model stores MAX_FRAME {expected}")
                resp = await env.axil.read(addr, 4, prot=rng.choice(PROTS))
                seen = int.from_bytes(resp.data, "little")
                if seen != expected:
                    env.error(f"0x{addr:04x}: bytes {data.hex()} at byte {first} over 0x{old:x} read 0x{seen:x}, "
                              f"0x{expected:x} expected")
        env.check()

    await watchdog(body(), 300000)
