"""The exceptions that carry a decompress error code and where in the source it lies."""


class InflateError(Exception):
    """An inflate error: ``code`` (doc/descriptors.rst) at bit ``offset`` of the source."""

    def __init__(self, code: int, offset: int, detail: str = ""):
        super().__init__(f"error 0x{int(code):02x} at bit {offset}: {detail}")
        self.code = int(code)
        self.offset = offset
        self.detail = detail


class FieldError(Exception):
    """An error of the Zstandard or LZ4 decoder at byte ``at`` of the source (the record's
    offset is ``8 * at``, the field's first byte)."""

    def __init__(self, code: int, at: int, detail: str = ""):
        super().__init__(detail)
        self.code = int(code)
        self.at = at
        self.detail = detail
