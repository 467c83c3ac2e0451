"""Record of one requester's requests and aborts, in the order the driver sent them."""

from pyuvm import uvm_subscriber


class RdReqLog(uvm_subscriber):
    """Keeps every RdItem written by the requester's driver in ``items``."""

    def build_phase(self):
        self.items = []

    def write(self, item):
        self.items.append(item)
