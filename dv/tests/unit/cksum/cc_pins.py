"""Signals of amp_cksum_comb (doc/units/checksum.rst, "Checksum combine")."""


class CcPins:
    """Named access to the ports of the combine unit, the bench's top level."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk_i
        self.rst_n = dut.rst_ni
        self.clear = dut.clear_i
        self.req_valid = dut.req_valid_i
        self.req_ready = dut.req_ready_o
        self.req_crc_a = dut.req_crc_a_i
        self.req_adler_a = dut.req_adler_a_i
        self.req_crc_b = dut.req_crc_b_i
        self.req_adler_b = dut.req_adler_b_i
        self.req_len_b = dut.req_len_b_i
        self.res_valid = dut.res_valid_o
        self.res_ready = dut.res_ready_i
        self.res_crc = dut.res_crc_o
        self.res_adler = dut.res_adler_o

    def idle_inputs(self):
        self.clear.value = 0
        self.req_valid.value = 0
        self.res_ready.value = 0
        for sig in (self.req_crc_a, self.req_adler_a, self.req_crc_b, self.req_adler_b,
                    self.req_len_b):
            sig.value = 0

    def drive_request(self, item):
        self.req_valid.value = 1
        self.req_crc_a.value = item.crc_a
        self.req_adler_a.value = item.adler_a
        self.req_crc_b.value = item.crc_b
        self.req_adler_b.value = item.adler_b
        self.req_len_b.value = item.len_b
