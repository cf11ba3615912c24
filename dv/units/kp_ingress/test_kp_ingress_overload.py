"""Four ports over the line rate: a full accumulator ends a frame with an abort cell, never a broken one."""

import cocotb

from ingress_bench import CERR_ABORT, IngressBench, frame_bytes

CELL_PREFIX = 16


def frames_of(cells):
    """Cells of one port grouped into frames."""
    frames, current = [], []
    for cell in cells:
        current.append(cell)
        if cell.last:
            frames.append(current)
            current = []
    assert not current, "a frame without its last cell"
    return frames


@cocotb.test()
async def overload_aborts_frames(dut):
    """Short frames at one beat per cycle on every port, far above the line rate."""
    bench = IngressBench(dut, 31)
    await bench.start(port_en=0)
    for port in range(bench.num_ports):
        bench.send(port, frame_bytes(bench.rng, 70))
    await bench.drain()
    bench.set_port_en((1 << bench.num_ports) - 1)
    sent = {}
    for port in range(bench.num_ports):
        sent[port] = [frame_bytes(bench.rng, bench.rng.choice((65, 66, 80, 129, 130))) for _ in range(300)]
        for frame in sent[port]:
            bench.send(port, frame)
    await bench.drain(limit=100_000)
    aborted = whole = 0
    for port in range(bench.num_ports):
        index = 0
        for cells in frames_of(bench.take_cells(port)):
            assert cells[0].first and all(not cell.first for cell in cells[1:])
            data = b"".join(cell.data for cell in cells)
            while index < len(sent[port]) and not sent[port][index].startswith(data[:CELL_PREFIX]):
                index += 1
            assert index < len(sent[port]), f"port {port}: a frame that was not sent, or out of order"
            if cells[-1].err & CERR_ABORT:
                assert sent[port][index].startswith(data), f"port {port}: an aborted frame with wrong bytes"
                assert len(data) < len(sent[port][index])
                aborted += 1
            else:
                assert data == sent[port][index] and cells[-1].err == 0, f"port {port}: a whole frame changed"
                whole += 1
            index += 1
    assert aborted > 0 and whole > 0, f"{aborted} aborted and {whole} whole frames"

