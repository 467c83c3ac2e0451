"""The reset epoch of a builder test, shared by drivers, monitors and the scoreboard."""


class HbEpoch:
    """``gen`` counts the resets a test has applied under traffic. Requests carry the epoch
    they were made for; a driver drops requests of an earlier epoch, a monitor stamps each
    result with the epoch it completed in, and the scoreboard compares only results of the
    current epoch, against requests of the same epoch, with lane models that start anew in
    each epoch (the builder's bit positions restart at reset)."""

    def __init__(self):
        self.gen = 0
