"""The exception that carries an inflate error code and its bit offset."""


class InflateError(Exception):
    """An inflate error: ``code`` (doc/descriptors.rst) at bit ``offset`` of the source."""

    def __init__(self, code: int, offset: int, detail: str = ""):
        super().__init__(f"error 0x{int(code):02x} at bit {offset}: {detail}")
        self.code = int(code)
        self.offset = offset
        self.detail = detail
