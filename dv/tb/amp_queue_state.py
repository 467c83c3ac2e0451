"""What the driver knows of one queue: its ring, tail and MSI settings."""

from dataclasses import dataclass, field


@dataclass
class AmpQueueState:
    queue: int
    ring_base: int
    ring_log2: int
    msi_addr: int
    msi_data: int
    msi_enable: bool
    tail: int = 0
    posted: int = 0
    waiting: list = field(default_factory=list)  # expectations posted but not yet rung
    rung: list = field(default_factory=list)  # expectations rung, perhaps not yet complete

    @property
    def ring_entries(self) -> int:
        return 1 << self.ring_log2
