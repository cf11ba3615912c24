from cocotb.triggers import FallingEdge

# control outputs that must be known in every cycle after reset
CONTROL_OUTPUTS = (
    "mac_rx_tready",
    "pfc_req",
    "pfc_tvalid",
    "pfc_tlast",
    "host_tvalid",
    "host_tlast",
    "cr_tready",
    "cnp_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "qacceptn",
    "qdeny",
    "qactive",
    "irq",
    "tx_pause",
)


class OutputWatch:
    """Records every cycle in which a control output holds an X or a Z."""

    def __init__(self, env):
        self.env = env
        self.handles = [(name, getattr(env.dut, name)) for name in CONTROL_OUTPUTS]
        self.cycles = 0
        self.first_cycle = None
        self.unknown = {}

    async def run(self):
        env = self.env
        dut = env.dut
        while True:
            # sampled half a cycle after the rising edge, once the outputs settle
            await FallingEdge(dut.clk)
            if env.in_reset:
                continue
            if self.first_cycle is None:
                self.first_cycle = env.cycle
            self.cycles += 1
            if self.cycles % 2000 == 0:
                env.log.info("%d cycles after reset", self.cycles)
            for name, handle in self.handles:
                value = handle.value
                if not value.is_resolvable:
                    since = env.cycle - env.reset_cycle
                    if name not in self.unknown:
                        env.error(f"{name} is {value} at cycle {env.cycle}, {since} cycles after reset")
                        self.unknown[name] = [since, since, 0]
                    self.unknown[name][1] = since
                    self.unknown[name][2] += 1

    def report(self):
        self.env.log.info("%d control outputs sampled in %d cycles from cycle %s after reset", len(self.handles),
                          self.cycles, self.first_cycle)
        for name, (first, last, count) in self.unknown.items():
            self.env.error(f"{name} is unknown in {count} cycles, from {first} to {last} cycles after reset")
        if self.cycles == 0:
            self.env.error("the control outputs were never sampled after reset")
