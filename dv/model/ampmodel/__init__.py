"""Transaction-level reference model of Amphora-CDE.

The model is the executable form of doc/compressed_output.rst and doc/descriptors.rst:
descriptors and completion records (records), segment split (segment), match search and
selection (tokenizer), token blocks and the tail rule of multi-segment jobs (blocks), block
encoding and framing (deflate_enc), dynamic codes, block costs, the auto choice and the table
builder's result beats (huffman), compress jobs (compress), inflate with error codes and bit
offsets (inflate), checksums (checksum), Zstandard frame decompression for format-3 jobs
(zstd, with its entropy decoders in zstd_fse) and LZ4 block decompression for format-4 jobs
(lz4).
"""

from .compress import compress
from .config import BRINGUP, CONFIGS, SERVER, get_config
from .inflate import inflate
from .lz4 import lz4_decompress
from .records import ErrCode, Format, Huff, Level, Opcode
from .zstd import zstd_decompress

__all__ = ["compress", "inflate", "get_config", "SERVER", "BRINGUP", "CONFIGS", "ErrCode",
           "Format", "Huff", "Level", "Opcode", "lz4_decompress", "zstd_decompress"]
