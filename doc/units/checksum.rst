CRC-32 and Adler-32 unit
========================

``rtl/feed/amp_cksum.sv`` computes the CRC-32 (gzip specification, section 8: reflected generator
0xEDB88320, initial value and final XOR 0xFFFFFFFF) and the Adler-32 (zlib specification, section 8.2:
modulus 65521, ``s1`` starting at 1, ``s2`` at 0, value ``s2 * 65536 + s1``) of one byte
stream, taking up to ``Bytes`` bytes a cycle. The compression feeder uses ``Bytes = W``, its
lane's width (8 in the server configuration, 4 in bring-up), and takes the lane beats' segment
bytes (``doc/units/segment_scheduler.rst``); the inflate path uses ``Bytes = 16``.

Ports
-----

=============== ===== ==============================================================
Port            Dir   Meaning
=============== ===== ==============================================================
``clk_i``       in    core clock
``rst_ni``      in    synchronous active-low reset
``clear_i``     in    start a new stream: discards data in flight, sets the initial values
``in_valid_i``  in    a beat this cycle (no back-pressure: the unit takes every beat)
``in_data_i``   in    ``Bytes * 8`` bits, byte 0 of the beat in bits 7..0
``in_bytes_i``  in    bytes of the beat, 0 to ``Bytes``, packed from byte 0
``crc_o``       out   CRC-32 of all bytes since ``clear_i``
``adler_o``     out   Adler-32 of all bytes since ``clear_i``
``busy_o``      out   a beat is in flight; the outputs are final when it is low
=============== ===== ==============================================================

A beat given together with ``clear_i`` is the first beat of the new stream. Any byte count is
allowed on any beat (the inflate path's beats need not be full).

Method
------

Both checksums are computed from the beat's bytes moved to the top of the beat: ``k`` bytes
occupy byte lanes ``Bytes-k .. Bytes-1``, and the lanes below are zero. With that alignment the
effect of each byte lane no longer depends on ``k``:

* CRC-32 is linear over GF(2). With register state ``c`` the new state is
  ``M**k c + sum_j T_j(b_j)``, where ``M`` is the 32x32 matrix of one zero byte and ``T_j`` the
  fixed 8x32 matrix of a byte followed by ``Bytes-1-j`` zero bytes in a zero register. Zero
  lanes contribute nothing. All matrices are computed at elaboration by constant functions;
  each output bit is an XOR of the input bits its matrix row selects.
* Adler-32: with sums ``s1``, ``s2`` before the beat, ``S = sum_j b_j`` and
  ``WS = sum_j (Bytes - j) b_j`` (constant weights because of the alignment),
  ``s1' = s1 + S`` and ``s2' = s2 + k * s1 + WS``, both modulo 65521. Reduction modulo
  ``65521 = 2**16 - 15`` folds ``x = hi * 2**16 + lo`` to ``lo + 15 * hi`` and ends with one
  conditional subtraction; no ``%`` operator.

Pipeline at 2 ns
----------------

===== =================================================================================
Stage Work
===== =================================================================================
1     input register (data, count, valid)
2     right alignment: each byte lane a ``Bytes``:1 multiplexer (5 levels at 32)
3     CRC: per-lane ``T_j`` products, XOR of groups of 8 lanes; Adler: ``S`` and ``WS`` of
      groups of 8 lanes (constant weights as shift-add)
4     CRC: XOR of the groups (data term); Adler: sum of the groups
5     loop stage. CRC: ``c' = M**k c + data`` with ``M**k = M**(b) M**(4a)``,
      ``k = 4a + b``: the products ``M**(4a) c`` for every ``a`` (constant matrices, so
      XOR trees of 5 levels) in parallel, one kept by a 9:1 multiplexer on the results,
      then the four products ``M**(b)`` of it and a 4:1 multiplexer. Selecting results,
      not matrices, builds no table of matrices. Adler ``s1``: ``s1 + S`` and
      ``s1 + S - 65521`` in parallel, one kept
6     Adler: ``k * s1_before`` (6 by 16 bits) plus ``WS``
7     Adler: fold ``lo + 15 * hi``
8     Adler: conditional subtraction, giving the beat's ``s2`` term below 65521
9     loop stage. Adler ``s2``: ``s2 + term`` and ``s2 + term - 65521`` in parallel, one kept
===== =================================================================================

Only stages 5 and 9 are loops (one 32-bit matrix product or one 17-bit add and select); the
``s2`` loop uses the ``s1`` of the same beat from stage 5, delayed with the beat, so the two
loops never wait on each other.

Latency and throughput
----------------------

One beat a cycle, any byte count. The CRC is final 5 cycles after its last beat and the
Adler-32 9 cycles after it; ``busy_o`` is high from ``in_valid_i`` until both are final.

Timing
------

Synthesis and pre-placement timing of the unit alone, server configuration, slow corner,
2 ns clock with 20% of the period as input and output delay (``syn/unit.sdc``), measured with

.. code-block:: text

   make synth SYNTH_TOP=amp_cksum CONFIG=0 \
     MACROS="fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
     fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeregfile_128x64 \
     fakeregfile_32x46 fakeregfile_64x64"

(``Bytes = 32``): worst setup slack +918.8 ps, no failing path. The worst path is the CRC loop
of stage 5 (``crc_q`` through the two matrix levels back to ``crc_q``).

Hazards
-------

* ``clear_i`` empties the pipeline and sets the loop registers in the same cycle, so data of the
  old stream in flight can never reach the new stream's values.
* The loop registers change only on a valid beat, so idle cycles and zero-byte beats leave the
  values unchanged.

RAMs
----

None (flops only).

Checksum combine
================

``rtl/feed/amp_cksum_comb.sv`` computes the checksums of a concatenation ``A || B`` from the
checksums of its parts and the length of ``B``, without the bytes. The segment scheduler uses it
to build a job's CRC-32 and Adler-32 from its segments, in segment order, while the lanes run.

Function
--------

With ``n = len(B)`` (0 to ``2**32 - 1`` bytes) and all values in their final form (CRC-32 after
the final XOR, Adler-32 as ``s2 * 65536 + s1``):

* CRC-32: ``crc(A || B) = (crc(A) * x**(8 n) mod P) xor crc(B)``, the product carry-less in the
  reflected representation of the generator ``P`` (0xEDB88320), where ``x**0`` is 0x80000000.
  The pre- and post-conditioning XORs of both parts cancel, so no correction term is needed.
* Adler-32, with ``r = n mod 65521`` and ``(s1a, s2a)``, ``(s1b, s2b)`` the halves of the parts:
  ``s1 = (s1a + s1b - 1) mod 65521`` and ``s2 = (s2a + s2b + r * (s1a - 1)) mod 65521``.

The empty stream (CRC-32 0x00000000, Adler-32 0x00000001) is the identity on either side: a
running combine starts from it. Adler-32 inputs must have both halves below 65521 (every value
that an Adler-32 computation gives); for other inputs the Adler-32 result is unspecified. Any
32-bit CRC-32 input is allowed.

Ports
-----

=================== ===== ==========================================================
Port                Dir   Meaning
=================== ===== ==========================================================
``clk_i``           in    core clock
``rst_ni``          in    synchronous active-low reset
``clear_i``         in    drops the combine in progress and a result not yet taken
``req_valid_i``     in    a combine request
``req_ready_o``     out   the unit takes a request (high only when idle)
``req_crc_a_i``     in    32 bits, CRC-32 of ``A``
``req_adler_a_i``   in    32 bits, Adler-32 of ``A``
``req_crc_b_i``     in    32 bits, CRC-32 of ``B``
``req_adler_b_i``   in    32 bits, Adler-32 of ``B``
``req_len_b_i``     in    32 bits, length of ``B`` in bytes
``res_valid_o``     out   the result is valid; held until taken
``res_ready_i``     in    the result is taken
``res_crc_o``       out   32 bits, CRC-32 of ``A || B``
``res_adler_o``     out   32 bits, Adler-32 of ``A || B``
=================== ===== ==========================================================

Both checksums are computed for every request; the user keeps the one its format needs.

Handshake and latency
---------------------

* A request is taken in a cycle with ``req_valid_i`` and ``req_ready_o`` both high. Its fields
  are sampled in that cycle only.
* ``req_ready_o`` is high when no combine is in progress and no result is held, and low from
  the cycle after a request is taken until the cycle after its result is taken. One combine is
  in flight at a time.
* A request taken in cycle ``t`` gives ``res_valid_o`` high from cycle ``t + 65`` on, for every
  length and value (fixed latency). ``res_crc_o`` and ``res_adler_o`` are stable while
  ``res_valid_o`` is high. The result is taken in a cycle with ``res_valid_o`` and
  ``res_ready_i`` both high; ``res_valid_o`` is low in the next cycle and ``req_ready_o`` high.
* ``clear_i`` returns the unit to idle in the next cycle (``req_ready_o`` high, ``res_valid_o``
  low); a request offered together with ``clear_i`` is not taken.
* Throughput: one combine per 66 cycles when results are taken at once. A job needs one combine
  per segment after the first, and segments are at least 64 KiB apart, so the unit is never the
  limit.

Method and pipeline at 2 ns
---------------------------

* CRC-32: a constant table ``T[k] = x**(8 * 2**k) mod P`` for ``k = 0 .. 31``, computed at
  elaboration by a constant function (repeated squaring from ``x**8``). Over 32 steps of two
  cycles the accumulator, loaded with ``crc(A)``, is multiplied by ``T[k]`` in step ``k`` when
  bit ``k`` of ``n`` is set, and kept otherwise. The first cycle of a step registers the
  carry-less 32x32 product (an AND plane and an XOR tree of about 5 levels) of the accumulator
  and ``T[k]``, itself registered a step ahead so that no table select precedes the AND
  plane; the second reduces the 63-bit product modulo ``P`` (an XOR tree of about 5 levels over
  constant masks) and writes it back when the low bit of ``n``, shifted right once a step, is
  set. ``crc(B)`` is XORed in at the output.
* Adler-32, in the first 10 of those 64 cycles: ``r`` by folding ``n`` twice (``2**16 = 15 mod
  65521``) and one conditional subtraction; ``s1a - 1`` modulo 65521; the 16x16 product
  ``r * (s1a - 1)`` as two 16x8 partial products in one cycle and their sum in the next; two
  folds and a conditional subtraction of the product; the sums of the halves, each reduced by
  conditional subtractions. No ``%`` or ``/`` operator.

Storage: flops only (about 420: the request fields, ``T[k]``, the 63-bit product, the
accumulator, the Adler stages and a 6-bit cycle counter). No RAM.

Use in the segment scheduler
----------------------------

The scheduler keeps, per job in flight, the running checksums and length of the job's bytes up
to the last segment combined. When segment ``i`` ends (in any order), its checksums wait in the
job table; they are combined in segment order as soon as all earlier segments are combined. The
job's final CRC-32 (or Adler-32) and ISIZE (the job's length modulo ``2**32``) reach the last
segment's encoder on its trailer port before it writes the trailer.

What was run: the combine unit was checked on a bench outside the project against Python's
zlib (CRC-32 and Adler-32 of 60 concatenations of random bytes, and 200 random checksum pairs
with lengths up to ``2**32 - 1`` against a software combine), latency 33 cycles on every
request; and inside the top level by the multi-segment jobs listed in
``doc/units/segment_scheduler.rst`` ("What was run"). With the two-cycle steps (latency 65) the
unit bench ``dv/tests/unit/test_cksum_comb.py`` (13 tests: values, back-to-back requests with
and without result back-pressure, clear) passed; its latency and issue interval follow this
page. The unit was not synthesized alone; it is inside ``amp_seg_sched_flat``, synthesized on
this release's RTL in both configurations (``doc/units/segment_scheduler.rst``).
