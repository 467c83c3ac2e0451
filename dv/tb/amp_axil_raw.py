"""AXI4-Lite accesses driven on the s_axil_* ports edge by edge, started at a chosen edge."""

from cocotb.triggers import RisingEdge

# Register cycles an access may take from its first VALID to its response before the driver
# gives up on it (a register access takes about 10; an access answered SLVERR fewer).
RESPONSE_LIMIT = 64
# Register cycles watched after a response for a second, unasked response.
AFTER_RESPONSE = 8
# Write orders: register edges from the call to AWVALID and to WVALID.
ORDERS = {"together": (0, 0), "aw_first": (0, 2), "w_first": (2, 0)}


def _bit(sig) -> int:
    value = sig.value
    return int(value) if value.is_resolvable else 0


class AmpAxilRaw:
    """Drives the AXI4-Lite subordinate port directly on ``reg_clk_i``, for accesses whose
    VALID must rise in a given register cycle (the cocotbext-axi master starts an access at an
    edge of its own choosing). ``take()`` holds the register agent's master off the port
    (its channels in local reset: VALIDs and READYs low); ``give()`` hands the port back with
    every VALID low.

    ``read``/``write`` are called just after a rising edge of ``reg_clk_i``; VALID is driven
    from then (so first sampled at the next edge) and held until its handshake; BREADY and
    RREADY are high. Each returns a dict: ``resp`` (None when no response came within
    RESPONSE_LIMIT register cycles), ``data`` (read), ``responses`` (B or R handshakes seen,
    up to AFTER_RESPONSE cycles after the first) and the edges (counted from the call) of each
    handshake. Handshakes are sampled at each rising edge, before the edge's updates."""

    def __init__(self, dut, master):
        self.dut = dut
        self.master = master
        self.clk = dut.reg_clk_i

    def _channels(self):
        w, r = self.master.write_if, self.master.read_if
        return (w.aw_channel, w.w_channel, w.b_channel, r.ar_channel, r.r_channel)

    def _idle(self):
        d = self.dut
        for sig in (d.s_axil_awvalid, d.s_axil_wvalid, d.s_axil_arvalid):
            sig.value = 0

    def take(self):
        for channel in self._channels():
            channel.assert_reset(True)
        self._idle()
        self.dut.s_axil_bready.value = 1
        self.dut.s_axil_rready.value = 1

    def give(self):
        self._idle()
        for channel in self._channels():
            channel.assert_reset(False)

    @staticmethod
    def _response(out: dict, edge: int, end: int, valid, resp, key: str) -> int:
        """Count a B or R handshake at this edge (READY is high); the first one sets the
        response and its edge and ends the watch AFTER_RESPONSE edges later. Returns the
        edge at which the watch ends."""
        if not _bit(valid):
            return end
        out["responses"] += 1
        if out["resp"] is not None:
            return end
        out["resp"] = int(resp.value)
        out[key] = edge
        return edge + AFTER_RESPONSE

    async def write(self, addr: int, data: int, order: str = "together") -> dict:
        d = self.dut
        aw_at, w_at = ORDERS[order]
        d.s_axil_awaddr.value = addr
        d.s_axil_awprot.value = 0
        d.s_axil_wdata.value = data & 0xFFFFFFFF
        d.s_axil_wstrb.value = 0xF
        d.s_axil_bready.value = 1
        out = {"resp": None, "responses": 0, "aw_edge": None, "w_edge": None, "b_edge": None}
        aw_valid = aw_at == 0
        w_valid = w_at == 0
        d.s_axil_awvalid.value = int(aw_valid)
        d.s_axil_wvalid.value = int(w_valid)
        end = RESPONSE_LIMIT
        edge = 0
        while edge < end:
            await RisingEdge(self.clk)
            edge += 1
            if aw_valid and _bit(d.s_axil_awready):
                aw_valid = False
                out["aw_edge"] = edge
            if w_valid and _bit(d.s_axil_wready):
                w_valid = False
                out["w_edge"] = edge
            end = self._response(out, edge, end, d.s_axil_bvalid, d.s_axil_bresp, "b_edge")
            if edge == aw_at and out["aw_edge"] is None:
                aw_valid = True
            if edge == w_at and out["w_edge"] is None:
                w_valid = True
            d.s_axil_awvalid.value = int(aw_valid)
            d.s_axil_wvalid.value = int(w_valid)
        self._idle()
        return out

    async def read(self, addr: int) -> dict:
        d = self.dut
        d.s_axil_araddr.value = addr
        d.s_axil_arprot.value = 0
        d.s_axil_rready.value = 1
        out = {"resp": None, "data": None, "responses": 0, "ar_edge": None, "r_edge": None}
        ar_valid = True
        d.s_axil_arvalid.value = 1
        end = RESPONSE_LIMIT
        edge = 0
        while edge < end:
            await RisingEdge(self.clk)
            edge += 1
            if ar_valid and _bit(d.s_axil_arready):
                ar_valid = False
                out["ar_edge"] = edge
            if out["resp"] is None and _bit(d.s_axil_rvalid):
                out["data"] = int(d.s_axil_rdata.value)
            end = self._response(out, edge, end, d.s_axil_rvalid, d.s_axil_rresp, "r_edge")
            d.s_axil_arvalid.value = int(ar_valid)
        self._idle()
        return out
