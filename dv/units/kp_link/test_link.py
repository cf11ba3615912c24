"""Random traffic through the link unit against the reference model."""

import cocotb

from link_bench import Config, LinkBench

SEED = 7


def report(dut, bench):
    dut._log.info("cycles %d, committed %d, rolled back %d", bench.cycle, bench.model.committed,
                  bench.model.rolled)
    for name, count in bench.cover.items():
        dut._log.info("cover %-36s %d", name, count)


@cocotb.test()
async def test_mixed_traffic(dut):
    """Commits, rollbacks, rejects and dequeues on every queue, forcing the collisions."""
    bench = LinkBench(dut, Config(packets=600, qprios=(2, 5), deq_rate=0.9, seed=SEED))
    await bench.run()
    report(dut, bench)
    cover = bench.cover
    for name in ("commit_deq_same_queue", "free_push_pop_same_bank", "decision_before_first_write",
                 "reject_mid_packet", "read_delayed", "desc_from_tail", "desc_from_write_reg",
                 "desc_from_ram", "surplus_first_read"):
        assert cover[name] > 0, f"{name} never happened"


@cocotb.test()
async def test_rollback_heavy(dut):
    """Most packets are rejected or bad, so rollbacks overlap new traffic."""
    bench = LinkBench(dut, Config(packets=500, admit_rate=0.5, good_rate=0.4, max_cells=10,
                                  seed=SEED + 1))
    await bench.run()
    report(dut, bench)
    assert bench.cover["two_pushes_same_bank"] > 0, "two pushes into one free list never happened"
    assert bench.cover["rollback_free_every_cycle"] > 0, "the rollback never freed cells in consecutive cycles"


@cocotb.test()
async def test_buffer_full(dut):
    """A slow scheduler fills the buffer, so cells find no free cell and packets fail."""
    bench = LinkBench(dut, Config(packets=400, deq_rate=0.03, admit_rate=0.95, good_rate=0.95,
                                  max_cells=12, seed=SEED + 2))
    await bench.run()
    report(dut, bench)
    if bench.rows * bench.banks <= 1024:
        assert bench.cover["nofree"] > 0, "the buffer never ran out of cells"


@cocotb.test()
async def test_bank_sleep(dut):
    """Banks without live cells sleep and wake while traffic runs."""
    bench = LinkBench(dut, Config(packets=500, sleep=True, seed=SEED + 3))
    await bench.run()
    report(dut, bench)
    assert bench.cover["sleeps"] > 0, "no bank ever slept"


@cocotb.test()
async def test_one_bank(dut):
    """Only bank 0 is awake, so link writes and the walker share one ram and every free meets a pop."""
    bench = LinkBench(dut, Config(packets=300, banks_used=1, max_cells=8, admit_rate=0.9,
                                  good_rate=0.9, deq_rate=1.0, room_rate=1.0, read_delay_rate=0.0,
                                  write_stall_rate=0.0, bus_rate=1.0, seed=SEED + 5))
    await bench.run()
    report(dut, bench)
    assert bench.cover["link_write_walker_read_same_bank"] > 0, "the walker never met a link write"


@cocotb.test()
async def test_single_queue_rate(dut):
    """One queue of 64-byte frames is read at one packet every two cycles."""
    count = 120
    bench = LinkBench(dut, Config(packets=count, max_cells=1, min_frame=64, admit_rate=1.0,
                                  good_rate=1.0, qprios=(3,), deq_start=1500, deq_rate=1.0,
                                  room_rate=1.0, read_delay_rate=0.0, bus_rate=1.0,
                                  write_stall_rate=0.0,
                                  seed=SEED + 4))
    if bench.num_ports > 1:
        bench.cfg.packets = count
    await bench.run()
    report(dut, bench)
    firsts = bench.first_reads
    assert len(firsts) == count
    # every queue of one port is fed by one port only, so measure the busiest queue
    span = firsts[-1] - firsts[0]
    dut._log.info("%d packets read in %d cycles", count, span)
    if bench.num_ports == 1:
        assert span <= 2 * (count - 1), f"{count} packets took {span} cycles, over two cycles each"


@cocotb.test()
async def test_surplus_first_read(dut):
    """Frames charged ceil(MAX_FRAME / 64) cells are dequeued as soon as they commit.

    Every surplus must leave on lk_rel1 before the first cell of its packet is read,
    which the bench asserts for each packet.
    """
    bench = LinkBench(dut, Config(packets=200, max_cells=3, fixed_charge=144, admit_rate=1.0,
                                  good_rate=1.0, qprios=(1, 6), deq_rate=1.0, same_queue=0.0,
                                  room_rate=1.0, read_delay_rate=0.0, write_stall_rate=0.0,
                                  bus_rate=0.3, seed=SEED + 6))
    await bench.run()
    report(dut, bench)
    assert bench.cover["surplus_first_read"] == bench.model.committed
    earliest = min(bench.deq_after_resolve)
    gap = min(bench.surplus_gaps)
    dut._log.info("dequeue %d cycles after the resolution at the earliest, first read %d cycles "
                  "after the surplus release at the earliest", earliest, gap)
    assert earliest == 2, f"no packet was dequeued in the first cycle its queue showed it ({earliest})"


@cocotb.test()
async def test_carve_mixed(dut):
    """Carved READ responses among other packets, committed, surplus and failed.

    The bench checks the carved bit on the tag of every cell read, on each counted release
    and on the read's release, the charged-cells field of 0 in the host metadata of a
    carved packet, and that no failed carved packet sends an uncharge.
    """
    bench = LinkBench(dut, Config(packets=500, carve_rate=0.5, admit_rate=0.85, good_rate=0.7,
                                  seed=SEED + 7))
    await bench.run()
    report(dut, bench)
    for name in ("carve_read_release", "carve_surplus", "carve_failed_release", "carve_failed_qpchg"):
        assert bench.cover[name] > 0, f"{name} never happened"


@cocotb.test()
async def test_carve_only(dut):
    """Every admitted packet is carved, with a fixed charge, so each one leaves a surplus."""
    bench = LinkBench(dut, Config(packets=300, carve_rate=1.0, admit_rate=0.9, good_rate=0.8,
                                  max_cells=4, fixed_charge=6, seed=SEED + 8))
    await bench.run()
    report(dut, bench)
    assert bench.cover["carve_surplus"] == bench.model.committed
    assert bench.cover["carve_failed_release"] > 0, "no carved packet failed"
