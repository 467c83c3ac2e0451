"""The check of a decompress job that answered UNSUPPORTED where the model inflates it."""

import zlib

# Record fields that an UNSUPPORTED answer changes; the scoreboards' complaints about them are
# taken back once the answer is checked here.
UNSUPPORTED_FIELDS = ("status", "err_code", "consumed", "produced", "checksum",
                      "err_bit_offset")


def check_unsupported(env, job, fmt: str):
    """A job on a stream with a dynamic Huffman block that completed UNSUPPORTED: the record
    must say so in full (status 1, offset 0, nothing consumed), the bytes written must be the
    start of the model's output (those of the blocks before the dynamic one), and the checksum
    must be that of those bytes. The scoreboards' errors about the fields above and about the
    output are then taken back; every other check (order, stamps, writes outside the buffer)
    stands. A problem found here is a scoreboard error."""
    exp = job.expect
    rec = exp.observed
    name = exp.describe()
    model_out = exp.output or b""
    problems = []
    if rec["status"] != 1 or rec["err_bit_offset"] != 0 or rec["consumed"] != 0:
        problems.append(f"status {rec['status']}, offset {rec['err_bit_offset']}, consumed "
                        f"{rec['consumed']} (want 1, 0, 0)")
    produced = rec["produced"]
    got = bytes(env.host.read(exp.dst_addr, min(produced, exp.dst_cap)))
    if produced > len(model_out) or got != model_out[:produced]:
        problems.append(f"{produced} bytes written that are not the start of the model's "
                        f"{len(model_out)}")
    want = zlib.adler32(got) if fmt == "zlib" else zlib.crc32(got)
    if rec["checksum"] != want:
        problems.append(f"checksum 0x{rec['checksum']:08x}, of the bytes written 0x{want:08x}")
    take_back(env, name)
    for text in problems:
        env.cmpl_sb.error(f"{name}: UNSUPPORTED answer: {text}")


def take_back(env, name: str):
    """Removes the scoreboards' errors about job ``name``'s output and the record fields that
    an UNSUPPORTED answer changes (UNSUPPORTED_FIELDS), once the answer has been checked."""
    for sb in (env.cmpl_sb, env.data_sb):
        sb.errors[:] = [t for t in sb.errors if not (
            t.startswith(f"{name}: output of ")
            or any(t.startswith(f"{name}: completion {k} = ") for k in UNSUPPORTED_FIELDS))]
