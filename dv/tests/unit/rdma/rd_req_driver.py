"""Driver of one read requester: requests, abort pulses, waits for idle, delays."""

from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_driver

from rd_item import KIND_ABORT, KIND_DELAY, KIND_IDLE, KIND_RANGE, KIND_WAIT_ERR
from unit_clock import cycle


class RdReqDriver(uvm_driver):
    """Requester ``index`` (set before the build phase). A range is offered on req_* until
    taken (its beats are first marked readable in the memory model, so an AR outside every
    requested range is an error); an abort is a one-cycle pulse (a ``held`` one first holds
    the monitor's rsp_ready low until a beat is offered, pulses abort while that beat is held,
    then releases rsp_ready); wait_idle waits for idle_o;
    wait_error waits until the requester's monitor has taken one more error beat than it had
    when the previous wait_error ended (the reaction of a requester whose job failed).
    Every range and abort is written to ``ap`` with the cycle of the clock edge that took it.
    """

    index = 0
    mem = None  # RdAxiMem, set by the environment
    monitor = None  # this requester's RdRspMonitor, set by the environment

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.pins = ConfigDB().get(self, "", "PINS")

    async def run_phase(self):
        i = self.index
        pins = self.pins
        clk = self.dut.clk_i
        errors_seen = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.kind == KIND_RANGE:
                self.mem.allow(item.addr, item.length)
                pins.valid[i] = 1
                pins.addr[i] = item.addr
                pins.length[i] = item.length
                pins.flush()
                while True:
                    await RisingEdge(clk)
                    if pins.bit(self.dut.req_ready_o, i):
                        break
                item.cycle = cycle()
                pins.valid[i] = 0
                pins.addr[i] = 0
                pins.length[i] = 0
                pins.flush()
                self.ap.write(item)
            elif item.kind == KIND_ABORT:
                if item.held:
                    # Two edges for the monitor to take rsp_ready low, then wait for a beat:
                    # with rsp_ready low it stays offered into the abort cycle.
                    self.monitor.hold = True
                    await ClockCycles(clk, 2)
                    while not pins.response(i)[0]:
                        await RisingEdge(clk)
                pins.abort[i] = 1
                pins.flush()
                await RisingEdge(clk)
                item.cycle = cycle()
                pins.abort_cycle[i] = item.cycle
                pins.abort[i] = 0
                pins.flush()
                self.monitor.hold = False
                self.ap.write(item)
            elif item.kind == KIND_IDLE:
                while True:
                    await RisingEdge(clk)
                    if pins.bit(self.dut.idle_o, i):
                        break
            elif item.kind == KIND_WAIT_ERR:
                while self.monitor.err_beats <= errors_seen:
                    await RisingEdge(clk)
                errors_seen += 1
            elif item.kind == KIND_DELAY:
                await ClockCycles(clk, item.cycles)
            self.seq_item_port.item_done()
