import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import DrivenEnv, packets, random_pause, regs, watchdog
from kpmac import wire_record

# 25 Gb/s is 9.375 bytes on the wire in one 3 ns cycle
WIRE_BYTES_PER_CYCLE = 9.375
PORTS = 4
QPNS = (0x000101, 0x000102, 0x010103, 0x000104, 0x000105, 0x020106)

# per-port tables: a PCP map, a DSCP map of eight words, TRUST_DSCP and DEFAULT_PRIO
PCP_MAPS = (0xFAC688, 0x053977, 0x688FAC, 0x000000)
TRUST_DSCP = (0, 1, 0, 1)
DEFAULT_PRIO = (0, 2, 5, 7)


def dscp_word(port, k):
    value = 0
    for i in range(8):
        value |= ((k + i + 3 * port) & 7) << (3 * i)
    return value


def random_frame(rng, port, index):
    wire_len = rng.choice([rng.randint(64, 200), rng.randint(64, 1600), rng.randint(1600, 9216), 9216, 64])
    length = wire_len - 4
    tags = []
    for _ in range(rng.choice([0, 0, 1, 1, 2])):
        tags.append((rng.choice([0x8100, 0x88A8]), rng.randint(0, 7), rng.randint(1, 4000)))
    if rng.random() < 0.7:
        minimum = len(packets.roce(QPNS[0], tags=tags, ipv=6)) + 4
        length = max(length, minimum)
        return packets.roce_sized(rng.choice(QPNS), length, psn=index, ipv=rng.choice([4, 6]), tags=tags,
                                  dscp=rng.randint(0, 63))
    if rng.random() < 0.5:
        minimum = len(packets.udp_ip(tags=tags)) + 4
        return packets.udp_sized(max(length, minimum), tags=tags, dscp=rng.randint(0, 63), seed=index)
    return packets.raw_l2(length, seed=index + port)


async def bring_up(env):
    await env.reset()
    await env.wait_init()
    await env.write(regs.SHARED_POOL, 14000)
    for port in range(PORTS):
        cfg = TRUST_DSCP[port] | (DEFAULT_PRIO[port] << 1)
        await env.write(regs.port_reg(port, regs.P_CFG), cfg)
        await env.write(regs.port_reg(port, regs.P_PCP_MAP), PCP_MAPS[port])
        for k in range(8):
            await env.write(regs.port_reg(port, regs.P_DSCP_MAP + 4 * k), dscp_word(port, k))
        for prio in range(8):
            await env.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
            await env.write(regs.queue_reg(port, prio, regs.Q_FLOOR), 32)
    await env.write(regs.COMMIT, 1)
    for qpn in QPNS:
        await env.qp_install(qpn)
    await env.enable_ports(0xF)


def make_env(dut, seed):
    env = DrivenEnv(dut, seed=seed, num_ports=PORTS, mac_w=128, wire_bytes_per_cycle=WIRE_BYTES_PER_CYCLE)
    queues = env.mac_queues
    for port in range(PORTS):
        env.driver.gap[port] = (lambda r=random.Random(seed * 10 + port): r.choice([0, 0, 0, r.randint(1, 40),
                                                                                   r.randint(40, 2000)]))
    return env, queues


async def wait_sent(env, queues, limit=0):
    while sum(len(queue.frames) for queue in queues) > limit or env.pending() > 60:
        await ClockCycles(env.dut.clk, 64)


def check_ports(env):
    for port in range(PORTS):
        records = env.driver.ports[port].sent
        forwarded = sum(1 for record in records if record.outcome is not None and record.outcome.forwarded)
        env.log.info("port %d: %d frames sent, %d forwarded", port, len(records), forwarded)
        if not forwarded:
            env.error(f"port {port} forwarded nothing")
        unseen = [record for record in records if record.outcome is None]
        if unseen:
            env.error(f"port {port}: {len(unseen)} frames never reached the model")


@cocotb.test()
async def four_ports_merged(dut):
    """Four ports at random gaps and lengths, per-port tables, random host backpressure."""
    env, queues = make_env(dut, 601)
    rng = random.Random(601)
    env.keep_delivered = True

    async def body():
        await bring_up(env)
        env.host.set_pause_generator(random_pause(rng, 0.5))
        for index in range(240):
            port = index % PORTS
            queues[port].frames.append(wire_record(packets.with_fcs(random_frame(rng, port, index)), port))
            if index % 40 == 39:
                await wait_sent(env, queues, 40)
        await wait_sent(env, queues)
        await env.drain_driven()
        check_ports(env)
        ports_seen = {meta.port for meta, _ in env.delivered}
        if ports_seen != set(range(PORTS)):
            env.error(f"host packets came from ports {sorted(ports_seen)}")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 4000000)


@cocotb.test()
async def port_disabled_mid_frame(dut):
    """Port 2 is disabled in the middle of a jumbo frame while the others run, then enabled again."""
    env, queues = make_env(dut, 602)
    rng = random.Random(602)
    victim = 2
    beat_seen = {}

    def listener(port, record, beat):
        if getattr(record, "label", None) == "victim" and beat == 40:
            beat_seen["cycle"] = env.cycle

    env.driver.beat_listeners.append(listener)

    async def body():
        await bring_up(env)
        env.host.set_pause_generator(random_pause(rng, 0.4))
        for index in range(40):
            port = index % PORTS
            queues[port].frames.append(wire_record(packets.with_fcs(random_frame(rng, port, index)), port))
        await wait_sent(env, queues)

        # the victim frame, with the other ports busy
        victim_frame = packets.roce_sized(QPNS[0], 9000, psn=777)
        victim_record = wire_record(packets.with_fcs(victim_frame), victim, label="victim", aborted=True)
        queues[victim].frames.append(victim_record)
        for index in range(40, 100):
            port = rng.choice([0, 1, 3])
            queues[port].frames.append(wire_record(packets.with_fcs(random_frame(rng, port, index)), port))
        while "cycle" not in beat_seen:
            await RisingEdge(dut.clk)
        await env.enable_ports(0xF & ~(1 << victim))
        written = env.cycle
        while victim_record.end_cycle is None:
            await RisingEdge(dut.clk)
        env.log.info("victim frame from cycle %d to %d, disable written at cycle %d", victim_record.start_cycle,
                     victim_record.end_cycle, written)
        if written >= victim_record.end_cycle:
            env.error("the disable did not land inside the victim frame")

        # a frame on the disabled port is discarded without a count
        queues[victim].frames.append(wire_record(packets.with_fcs(packets.udp_sized(300)), victim))
        while queues[victim].frames or env.driver.ports[victim].frame is not None:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 50)
        await env.enable_ports(0xF)

        for index in range(100, 180):
            port = index % PORTS
            queues[port].frames.append(wire_record(packets.with_fcs(random_frame(rng, port, index)), port))
            if index % 40 == 39:
                await wait_sent(env, queues, 40)
        await wait_sent(env, queues)
        await env.drain_driven()
        check_ports(env)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 4000000)
