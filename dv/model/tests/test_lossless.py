from kpmodel import packets, regs
from kpmodel.lossless import StagedModel

PRIO = 3
XOFF = 20
XON = 10


def lossless_model():
    model = StagedModel(1)
    model.write(regs.SHARED_POOL, 1000)
    model.write(regs.DRR_QUANTUM + 4 * PRIO, 2048)
    model.write(regs.port_reg(0, regs.P_CFG), (1 << (8 + PRIO)) | (PRIO << 1))
    model.write(regs.port_reg(0, regs.P_HEADROOM), 200)
    model.write(regs.queue_reg(0, PRIO, regs.Q_XOFF), XOFF)
    model.write(regs.queue_reg(0, PRIO, regs.Q_XON), XON)
    model.write(regs.COMMIT, 1)
    model.write(regs.CTRL, 0x101)
    return model


def arrive(model, cycle, cells, earliest, deadline):
    model.cycle = cycle
    outcome = model.receive(0, packets.with_fcs(packets.udp_sized(64 * cells - 4)), cycle=cycle)
    assert outcome.forwarded and outcome.meta.aprio == PRIO and outcome.meta.cells == cells
    model.admission_window(model.last_charge, earliest, deadline)
    return outcome


def settle(model, cycle):
    model.cycle = cycle
    model.settle_charges(cycle)


def test_charge_waits_for_window():
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    assert model.queues[PRIO].xoff
    settle(model, 29)
    assert not model.known_xoff(0, PRIO) and model.certain[PRIO].occupancy == 0
    settle(model, 30)
    assert model.known_xoff(0, PRIO) and model.xoff_since(0, PRIO) == 30


def test_exit_while_frame_waits():
    # the queue leaves XOFF before the late frame is charged, so that frame goes to the shared pool
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    settle(model, 30)
    arrive(model, 40, 10, 48, 70)
    assert model.queues[PRIO].hdrm_used == 10
    model.cycle = 50
    model.frame_readable(0, PRIO, PRIO, 25)
    assert model.queues[PRIO].xoff and model.queues[PRIO].occupancy == 19
    assert not model.known_xoff(0, PRIO)
    settle(model, 70)
    certain = model.certain[PRIO]
    assert not model.known_xoff(0, PRIO)
    assert (certain.occupancy, certain.hdrm_used) == (19, 0)


def test_headroom_when_xoff_covers_window():
    model = lossless_model()
    arrive(model, 0, 25, 8, 30)
    settle(model, 30)
    arrive(model, 40, 10, 48, 70)
    settle(model, 70)
    certain = model.certain[PRIO]
    assert model.known_xoff(0, PRIO)
    assert (certain.occupancy, certain.hdrm_used) == (35, 10)
    model.cycle = 80
    model.frame_readable(0, PRIO, PRIO, 25)
    assert model.known_xoff(0, PRIO) and certain.hdrm_used == 0


def test_release_before_charge():
    model = lossless_model()
    arrive(model, 0, 2, 4, 30)
    model.cycle = 5
    model.frame_readable(0, PRIO, PRIO, 2)
    assert model.queues[PRIO].occupancy == 0
    settle(model, 30)
    assert model.certain[PRIO].occupancy == 0 and model.debt[PRIO] == 0
