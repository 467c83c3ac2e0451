"""Item that programs one queue: ring, MSI, priority class, weight and enable."""

from pyuvm import uvm_sequence_item


class AmpQueueSetup(uvm_sequence_item):
    """Program queue ``queue``: a ring of ``2**ring_log2`` descriptors, MSI address and data
    (``msi`` enables it), ``prio`` class, ``weight`` and ``enable``."""

    def __init__(self, name="queue_setup", queue=0, ring_log2=4, msi=True, prio=0, weight=1,
                 enable=True):
        super().__init__(name)
        self.queue = queue
        self.ring_log2 = ring_log2
        self.msi = msi
        self.prio = prio
        self.weight = weight
        self.enable = enable
