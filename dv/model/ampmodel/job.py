"""One descriptor as the block runs it: checks, then compress, decompress or nop, and the
completion record's fields (doc/descriptors.rst). Cycle stamps are left zero."""

from .compress import completion, compress
from .config import get_config
from .context import StreamState, stateful_job
from .inflate import inflate
from .lz4 import lz4_decompress
from .records import FLAG_GATHER, ErrCode, Format, Opcode, desc_defaults, is_stateful
from .records import stateful_position, validate_desc
from .zstd import zstd_decompress


def run_job(desc_fields: dict, source: bytes, config="server", queue: int = 0,
            unsupported=None, stream: StreamState = None):
    """Run one job on its source bytes (the gather list already resolved).

    Returns ``(output, completion_fields, stats)``; ``stats`` is the compress statistics, or
    for a decompress job the inflate result without its output. A stateful decompress job
    (first, middle or last) needs ``stream``, the model's state of its stream, which the job
    advances; a middle or last job on a stream that is not open completes with CTX_INVALID.
    A format-3 decompress job runs the Zstandard frame decoder (zstd.py), a format-4 job the
    LZ4 block decoder (lz4.py), which takes the gather flag for its history limit.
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
    source = bytes(source)
    if len(source) != desc["src_len"]:
        raise ValueError(f"src_len {desc['src_len']} but {len(source)} source bytes given")
    if opcode == Opcode.COMPRESS:
        return compress(desc, source, cfg, queue)
    if is_stateful(desc):
        if stream is None:
            raise ValueError("a stateful job needs the model's state of its stream")
        position = stateful_position(desc["flags"])
        if position == "first":
            stream.start(desc["format"], queue)
        elif not stream.open or stream.fmt != desc["format"] or stream.queue != queue:
            return b"", completion(desc, ErrCode.CTX_INVALID, queue=queue), {}
        result = stateful_job(stream, source, position == "last", desc["dst_cap"])
    elif desc["format"] == Format.ZSTD:
        result = zstd_decompress(source, desc["dst_cap"])
    elif desc["format"] == Format.LZ4:
        result = lz4_decompress(source, desc["dst_cap"], bool(desc["flags"] & FLAG_GATHER))
    else:
        result = inflate(source, desc["format"], desc["dst_cap"])
    cmpl = completion(desc, result["err_code"], consumed=result["consumed"],
                      produced=result["produced"], checksum=result["checksum"],
                      err_bit_offset=result["err_bit_offset"], queue=queue)
    stats = {k: v for k, v in result.items() if k != "output"}
    return result["output"], cmpl, stats


__all__ = ["run_job", "ErrCode", "StreamState"]
