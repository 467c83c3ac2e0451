"""Item that rings the doorbells of several queues back to back."""

from pyuvm import uvm_sequence_item


class AmpDoorbell(uvm_sequence_item):
    """Write each queue's current tail to its QTAIL, in the order given."""

    def __init__(self, name="doorbell", queues=()):
        super().__init__(name)
        self.queues = list(queues)
