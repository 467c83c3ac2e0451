"""One descriptor as the block runs it: checks, then compress, decompress or nop, and the
completion record's fields (doc/descriptors.rst). Cycle stamps are left zero."""

from .compress import completion, compress
from .config import get_config
from .inflate import inflate
from .records import ErrCode, Opcode, desc_defaults, is_stateful, validate_desc

STATEFUL_MSG = "stateful jobs: the context record is specified with the copy engine"


def run_job(desc_fields: dict, source: bytes, config="server", queue: int = 0,
            unsupported=None):
    """Run one job on its source bytes (the gather list already resolved).

    Returns ``(output, completion_fields, stats)``; ``stats`` is the compress statistics, or
    for a decompress job the inflate result without its output.
    """
    cfg = get_config(config)
    desc = desc_defaults()
    desc.update(desc_fields)
    err = validate_desc(desc, cfg, unsupported)
    if err:
        return b"", completion(desc, err, queue=queue), {}
    opcode = desc["opcode"]
    if opcode == Opcode.NOP:
        return b"", completion(desc, queue=queue), {}
    if is_stateful(desc):
        raise NotImplementedError(STATEFUL_MSG)
    source = bytes(source)
    if len(source) != desc["src_len"]:
        raise ValueError(f"src_len {desc['src_len']} but {len(source)} source bytes given")
    if opcode == Opcode.COMPRESS:
        return compress(desc, source, cfg, queue)
    result = inflate(source, desc["format"], desc["dst_cap"])
    cmpl = completion(desc, result["err_code"], consumed=result["consumed"],
                      produced=result["produced"], checksum=result["checksum"],
                      err_bit_offset=result["err_bit_offset"], queue=queue)
    stats = {k: v for k, v in result.items() if k != "output"}
    return result["output"], cmpl, stats


__all__ = ["run_job", "ErrCode"]
