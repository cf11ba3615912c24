import random

import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv, check_interrupt, find_cells, flip, pointer_rows
from kpenv import packets, regs, watchdog

QPNS = (0x000E11, 0x000E12, 0x000E13, 0x000E14)
FILLER_PRIO = 7
WORD_BITS = 72
ROWS = 2048


def victim_payload(port, length):
    return bytes(((port * 37 + i * 13) ^ (i >> 6)) & 0xFF for i in range(length))


async def stalled_bring_up(env):
    await env.bring_up(qpns=QPNS[:env.num_ports], global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO},
                       port_regs={regs.P_CFG: FILLER_PRIO << 1})
    env.keep_delivered = True
    env.host.pause = True
    env.credit_hold = True

    # a strict-priority filler holds the host output stage, so the victims stay in the buffer
    env.queue_frame(packets.udp_sized(9000, seed=3), 0)
    await env.wait_idle()
    await ClockCycles(env.dut.clk, 100)


@cocotb.test()
async def data_bank_single_and_double_errors(dut):
    """Single-bit errors in stored cells are corrected and counted; a double-bit error flags the last beat."""
    env = PortsEnv(dut, seed=551)
    rng = random.Random(551)

    async def body():
        await stalled_bring_up(env)
        victims = []
        for port in range(env.num_ports):
            frame = packets.roce(QPNS[port], psn=port, payload=victim_payload(port, 1500))
            victims.append(env.queue_frame(frame, port))
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)

        corrected = 0
        for port, record in enumerate(victims):
            if not record.outcome.forwarded:
                env.error(f"port {port}: the model does not forward the victim")
                continue
            data = record.outcome.data
            # whole cells past the headers, which no rewrite can touch
            cells = [data[64 * index:64 * index + 64] for index in range(2, len(data) // 64)]
            found = find_cells(dut, cells)
            env.log.info("port %d: %d of %d cells found in the data banks", port, len(found), len(cells))
            if len(found) != len(cells):
                env.error(f"port {port}: {len(found)} of {len(cells)} victim cells found in the data banks")
                continue
            picks = rng.sample(sorted(found), 3 if port else 4)
            for pick in picks[:3]:
                bank, row = found[pick]
                word = rng.randrange(8)
                flip(dut.u_buf.g_bank[bank].u_ram.mem[row], [WORD_BITS * word + rng.randrange(WORD_BITS)])
                corrected += 1
            if port == 0:
                # two bits of one code word: delivered with the flag, that word's data undefined
                bank, row = found[picks[3]]
                word = rng.randrange(8)
                bits = rng.sample(range(64), 2)
                flip(dut.u_buf.g_bank[bank].u_ram.mem[row], [WORD_BITS * word + bit for bit in bits])
                cell = picks[3] + 2
                env.loose[id(record.outcome)] = (64 * cell + 8 * word, 64 * cell + 8 * word + 8)
                record.outcome.meta.ecc = True
                env.model.global_stats["ECC_UNCORRECTABLE"] += 1
                env.model.int_status |= 1 << regs.INT_ECC_UNCORRECTABLE
        env.model.global_stats["ECC_CORRECTED"] += corrected

        await env.drain()
        for meta, _data in env.delivered:
            if meta.ecc and meta.port != 0:
                env.error(f"port {meta.port}: packet PSN {meta.psn} flagged with an uncorrectable error")
        corrected_seen = await env.read64(regs.global_stat("ECC_CORRECTED"))
        env.log.info("ECC_CORRECTED %d, %d cells with one flipped bit", corrected_seen, corrected)
        await check_interrupt(env, regs.INT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE")
        env.model.int_status = 0
        await env.finish_ports(qpns=QPNS[:env.num_ports])

    await watchdog(body(), 1000000)


async def parity_case(dut, seed, kind, refill):
    env = PortsEnv(dut, seed=seed)
    rng = random.Random(seed)

    async def body():
        await stalled_bring_up(env)
        if refill:
            # more cells than the buffer holds go round the free lists, so that allocation reads them back
            env.host.pause = False
            env.credit_hold = False
            for index in range(120 // env.num_ports):
                for port in range(env.num_ports):
                    env.queue_frame(packets.roce_sized(QPNS[port], 9000, psn=index), port)
            await env.wait_idle()
            await env.drain()
            env.host.pause = True
            env.queue_frame(packets.udp_sized(9000, seed=4), 0)
            await env.wait_idle()
        # many packets a queue, so that dequeues read descriptors that no register holds
        for port in range(env.num_ports):
            for index in range(12):
                env.queue_frame(packets.roce_sized(QPNS[port], 2000, psn=100 + index), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)
        status = await env.read(regs.INT_STATUS)
        if status >> regs.INT_PARITY_FATAL & 1:
            env.error(f"PARITY_FATAL set before any error was injected: INT_STATUS 0x{status:02x}")

        # the top bit of every word of every bank, so that whatever word is read next fails; the top bit is
        # taken because a flipped pointer bit would send the block to a wrong cell, which the testbench's
        # cell checkers stop on before the interrupt can be seen
        flipped = {}
        for bank in range(8):
            try:
                mem = pointer_rows(dut, kind, bank)
                mem[0].value
            except (AttributeError, IndexError, KeyError):
                break
            for row in range(ROWS):
                try:
                    top = len(mem[row]) - 1
                    flipped[(bank, row)] = (flip(mem[row], [top]), top)
                except (AttributeError, IndexError, KeyError):
                    break
        env.log.info("%s memory: %d words flipped", kind, len(flipped))
        if not flipped:
            env.error(f"no {kind} memory word could be written")

        # the block's behaviour after a fatal error is undefined until reset, so the scoreboard stops here
        checked = len(env.errors)
        if refill:
            # allocation reads the free lists while the stalled host returns no cell
            for index in range(8):
                for port in range(env.num_ports):
                    env.queue_frame(packets.roce_sized(QPNS[port], 1000, psn=200 + index), port)
            await env.wait_idle()
        env.host.pause = False
        for _ in range(400):
            await ClockCycles(dut.clk, 20)
            if int(dut.irq.value):
                break
        for text in env.errors[checked:]:
            env.log.info("after the fatal error: %s", text)
        env.errors[checked:] = []
        status = await env.read(regs.INT_STATUS)
        if not status >> regs.INT_PARITY_FATAL & 1:
            env.error(f"{kind} parity error: INT_STATUS 0x{status:02x}, PARITY_FATAL expected")

        # words still holding the error are mended, so that the write of one is not undone by a new read
        mended = 0
        for (bank, row), (value, top) in flipped.items():
            mem = pointer_rows(dut, kind, bank)
            if int(mem[row].value) == value:
                flip(mem[row], [top])
                mended += 1
        env.log.info("%d %s words mended", mended, kind)
        await ClockCycles(dut.clk, 100)
        await check_interrupt(env, regs.INT_PARITY_FATAL, "PARITY_FATAL")
        for text in env.errors[checked:]:
            env.log.info("after the fatal error: %s", text)
        env.port_up = False
        await env.wait_idle()

        # reset brings the block back
        await env.bring_up(qpns=QPNS[:env.num_ports])
        env.host.pause = False
        env.credit_hold = False
        if await env.read(regs.INT_STATUS):
            env.error("INT_STATUS not cleared by reset")
        for index in range(6):
            for port in range(env.num_ports):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 3000), psn=index), port)
        await env.finish_ports(qpns=QPNS[:env.num_ports])

    await watchdog(body(), 1500000)


@cocotb.test()
async def link_memory_parity_is_fatal(dut):
    """A parity error in a cell link word raises PARITY_FATAL on irq; reset restores the block."""
    await parity_case(dut, 552, "link", refill=False)


@cocotb.test()
async def free_list_parity_is_fatal(dut):
    """A parity error in a free-list word, read by allocation after the cells went round once."""
    await parity_case(dut, 553, "free", refill=True)


@cocotb.test()
async def descriptor_memory_parity_is_fatal(dut):
    """A parity error in a packet descriptor word raises PARITY_FATAL when the packet is dequeued."""
    await parity_case(dut, 554, "descriptor", refill=False)
