"""The check of a Zstandard job that this build answers UNSUPPORTED at a compressed block."""

from tc_inf_unsupported import take_back


def check_zstd_unsupported(env, job, answer: dict) -> bool:
    """A format-3 job that met a compressed block (``Block_Type`` 2), which this build does
    not decode (doc/units/zstd_decoder.rst, "Not built yet"): the record must be status 1,
    UNSUPPORTED, at the block header's offset (``answer["at"]``, a byte offset, also
    ``consumed``), with the content of the raw and RLE blocks before it written
    (``answer["content"]``, also ``produced``) and the checksum of the last frame whose blocks
    all came before it (``answer["checksum"]``). The scoreboards' complaints about the record
    fields and the output are taken back once this holds; a mismatch here is a scoreboard
    error. Returns whether the answer was UNSUPPORTED (checked)."""
    exp = job.expect
    rec = exp.observed
    if rec is None or rec["err_code"] != 0x0A:
        return False
    name = exp.describe()
    content = answer["content"]
    want = {"status": 1, "err_bit_offset": 8 * answer["at"], "consumed": answer["at"],
            "produced": len(content), "checksum": answer["checksum"]}
    problems = [f"{key} {rec[key]} (want {value})" for key, value in want.items()
                if rec[key] != value]
    got = bytes(env.host.read(exp.dst_addr, min(rec["produced"], exp.dst_cap)))
    if got != content:
        problems.append(f"{len(got)} bytes written that are not the {len(content)} bytes of "
                        f"the raw and RLE blocks before the compressed block")
    take_back(env, name)
    for text in problems:
        env.cmpl_sb.error(f"{name}: UNSUPPORTED answer at a compressed block: {text}")
    return True
