"""Shared requester-side pins of tb_rdma: the flat vectors indexed by requester are written
whole, from one shadow copy, so that per-requester drivers never overwrite each other."""

from pyuvm import ConfigDB


class RdPins:
    """Shadow values of req_valid_i, req_addr_i, req_len_i, rsp_ready_i and abort_i, and
    getters of one requester's slice of the response outputs."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.n = cfg.num_rd_requesters
        self.dw = cfg.axi_data_w
        self.db = self.dw // 8
        self.aw = cfg.axi_addr_w
        self.lw = 32
        self.bw = (self.db).bit_length()
        self.valid = [0] * self.n
        self.addr = [0] * self.n
        self.length = [0] * self.n
        self.ready = [0] * self.n
        self.abort = [0] * self.n
        self.abort_cycle = [None] * self.n  # clock edge of each requester's last abort

    @staticmethod
    def get():
        return ConfigDB().get(None, "", "PINS")

    def _pack(self, values, width):
        out = 0
        for i, v in enumerate(values):
            out |= (v & ((1 << width) - 1)) << (i * width)
        return out

    def flush(self):
        dut = self.dut
        dut.req_valid_i.value = self._pack(self.valid, 1)
        dut.req_addr_i.value = self._pack(self.addr, self.aw)
        dut.req_len_i.value = self._pack(self.length, self.lw)
        dut.rsp_ready_i.value = self._pack(self.ready, 1)
        dut.abort_i.value = self._pack(self.abort, 1)

    def bit(self, handle, i):
        return (int(handle.value) >> i) & 1

    def response(self, i):
        """(valid, data, bytes, last, err) of requester ``i`` as sampled now."""
        dut = self.dut
        valid = self.bit(dut.rsp_valid_o, i)
        data = (int(dut.rsp_data_o.value) >> (i * self.dw)) & ((1 << self.dw) - 1)
        nbytes = (int(dut.rsp_bytes_o.value) >> (i * self.bw)) & ((1 << self.bw) - 1)
        last = self.bit(dut.rsp_last_o, i)
        err = (int(dut.rsp_err_o.value) >> (2 * i)) & 3
        return valid, data, nbytes, last, err
