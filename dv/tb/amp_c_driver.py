"""The C driver of sw/ as a client of the simulated block: its shared library, loaded with
ctypes, runs in a cocotb bridge thread; its platform hooks (struct amp_cde_bus) reach the
register agent and the host memory of the testbench."""

import ctypes
import os
import subprocess
from pathlib import Path

from cocotb.task import bridge, resume
from amp_clocks import CoreCycles

REPO = Path(__file__).resolve().parents[2]
SW_DIR = REPO / "sw"
SW_SOURCES = ("amp_cde.c",)
# The driver's warning rule (no target-specific flags such as -march).
C_FLAGS = ("-std=c11", "-Wall", "-Wextra", "-Werror", "-O2", "-fPIC", "-shared")

u8, u16, u32, u64 = ctypes.c_uint8, ctypes.c_uint16, ctypes.c_uint32, ctypes.c_uint64


def build_library(out_dir: Path) -> Path:
    """Compile sw/ into ``out_dir``/libamp_cde.so with the driver's warning rule; a warning
    fails the build."""
    out_dir.mkdir(parents=True, exist_ok=True)
    lib = out_dir / "libamp_cde.so"
    cc = os.environ.get("CC", "cc")
    cmd = [cc, *C_FLAGS, "-I", str(SW_DIR), "-o", str(lib)]
    cmd += [str(SW_DIR / name) for name in SW_SOURCES]
    done = subprocess.run(cmd, capture_output=True, text=True)
    if done.returncode:
        raise AssertionError(f"{' '.join(cmd)} failed:\n{done.stdout}{done.stderr}")
    return lib


class Desc(ctypes.Structure):
    _fields_ = [("opcode", u8), ("format", u8), ("level", u8), ("huff", u8), ("lanes", u8),
                ("flags", u8), ("prime_len", u16), ("src_addr", u64), ("src_len", u32),
                ("dst_cap", u32), ("dst_addr", u64), ("cmpl_addr", u64), ("ctx_addr", u64),
                ("job_id", u32), ("gather_count", u16), ("reserved", u8 * 10)]


class Cmpl(ctypes.Structure):
    _fields_ = [("status", u8), ("err_code", u8), ("queue", u8), ("flags", u8),
                ("job_id", u32), ("consumed", u32), ("produced", u32), ("checksum", u32),
                ("err_bit_offset", u32), ("start_stamp", u32), ("end_stamp", u32)]


class GatherEntry(ctypes.Structure):
    _fields_ = [("addr", u64), ("len", u32), ("reserved", u32)]


REG_READ = ctypes.CFUNCTYPE(ctypes.c_int, ctypes.c_void_p, u32, ctypes.POINTER(u32))
REG_WRITE = ctypes.CFUNCTYPE(ctypes.c_int, ctypes.c_void_p, u32, u32)
MEM_READ = ctypes.CFUNCTYPE(None, ctypes.c_void_p, u64, ctypes.c_void_p, ctypes.c_size_t)
MEM_WRITE = ctypes.CFUNCTYPE(None, ctypes.c_void_p, u64, ctypes.c_void_p, ctypes.c_size_t)
WAIT = ctypes.CFUNCTYPE(None, ctypes.c_void_p, u32)


class Bus(ctypes.Structure):
    _fields_ = [("ctx", ctypes.c_void_p), ("reg_read", REG_READ), ("reg_write", REG_WRITE),
                ("mem_read", MEM_READ), ("mem_write", MEM_WRITE), ("wait", WAIT)]


class Dev(ctypes.Structure):
    _fields_ = [("bus", ctypes.POINTER(Bus)), ("num_queues", u32), ("num_counters", u32),
                ("num_cmp_lanes", u32), ("num_inf_lanes", u32)]


class Ring(ctypes.Structure):
    _fields_ = [("bus_addr", u64), ("queue", u32), ("log2_entries", u32), ("tail", u32)]


_PROTOS = {
    "amp_cde_init": [ctypes.POINTER(Dev), ctypes.POINTER(Bus)],
    "amp_cde_reg_read": [ctypes.POINTER(Dev), u32, ctypes.POINTER(u32)],
    "amp_cde_reg_write": [ctypes.POINTER(Dev), u32, u32],
    "amp_cde_queue_init": [ctypes.POINTER(Dev), ctypes.POINTER(Ring), u32, u64, u32, u32, u32],
    "amp_cde_queue_msi": [ctypes.POINTER(Dev), u32, u64, u32, ctypes.c_int],
    "amp_cde_desc_nop": [ctypes.POINTER(Desc), u64, u32],
    "amp_cde_desc_compress": [ctypes.POINTER(Desc), ctypes.c_int, ctypes.c_int, ctypes.c_int,
                              u32, u32, u64, u32, u64, u32, u64, u32],
    "amp_cde_desc_decompress": [ctypes.POINTER(Desc), ctypes.c_int, u64, u32, u64, u32, u64,
                                u32],
    "amp_cde_desc_gather": [ctypes.POINTER(Dev), ctypes.POINTER(Desc), u64,
                            ctypes.POINTER(GatherEntry), u32],
    "amp_cde_desc_stream": [ctypes.POINTER(Desc), ctypes.c_int, u64],
    "amp_cde_desc_irq": [ctypes.POINTER(Desc)],
    "amp_cde_post": [ctypes.POINTER(Dev), ctypes.POINTER(Ring), ctypes.POINTER(Desc)],
    "amp_cde_doorbell": [ctypes.POINTER(Dev), ctypes.POINTER(Ring)],
    "amp_cde_wait": [ctypes.POINTER(Dev), u64, ctypes.POINTER(Cmpl), u32, u32],
    "amp_cde_queue_check": [ctypes.POINTER(Dev), ctypes.POINTER(Ring)],
    "amp_cde_perf_select": [ctypes.POINTER(Dev), u32, u32, u32, u32],
    "amp_cde_perf_ctrl": [ctypes.POINTER(Dev), u32],
    "amp_cde_perf_read": [ctypes.POINTER(Dev), u32, ctypes.POINTER(u64)],
    "amp_cde_trace_ring": [ctypes.POINTER(Dev), u64, u32],
    "amp_cde_trace_trigger": [ctypes.POINTER(Dev), u32, u32],
    "amp_cde_trace_ctrl": [ctypes.POINTER(Dev), u32],
    "amp_cde_trace_read": [ctypes.POINTER(Dev), u32, ctypes.POINTER(u64)],
    "amp_cde_dbg_halt": [ctypes.POINTER(Dev), u32],
    "amp_cde_dbg_step": [ctypes.POINTER(Dev)],
    "amp_cde_dbg_wait_halted": [ctypes.POINTER(Dev), ctypes.POINTER(u32), u32, u32],
    "amp_cde_dbg_win_read": [ctypes.POINTER(Dev), u32, u32, u32, ctypes.POINTER(u32), u32],
}
_VOID = ("amp_cde_desc_nop", "amp_cde_desc_compress", "amp_cde_desc_decompress",
         "amp_cde_desc_irq")


class AmpCDriver:
    """The loaded driver and its hooks. Call ``run(fn)`` from a cocotb task: ``fn(self)``
    runs in a bridge thread, where ``call(name, *args)`` calls a driver function and fails on
    a return other than AMP_CDE_OK (``check=False`` returns it instead). Register accesses
    from the driver go through ``regs`` (AmpRegAgent) in the scheduler; memory accesses go to
    ``host`` directly (the simulation does not run while the thread runs); ``wait`` lets
    core cycles pass. ``on_reg_write(offset, value, issue_cycle, done_cycle)`` sees every
    register write the driver makes; ``accesses`` logs (kind, offset, value, resp)."""

    def __init__(self, lib_path, regs, host, clock, cycle):
        self.lib = ctypes.CDLL(str(lib_path))
        for name, args in _PROTOS.items():
            fn = getattr(self.lib, name)
            fn.argtypes = args
            fn.restype = None if name in _VOID else ctypes.c_int
        self.regs = regs
        self.host = host
        # Jobs posted by the driver are not known to the environment's host-memory guard.
        host.foreign_jobs = True
        self.clock = clock
        self.cycle = cycle
        self.on_reg_write = None
        self.accesses = []
        self.faults = []
        self._hooks = (REG_READ(self._reg_read), REG_WRITE(self._reg_write),
                       MEM_READ(self._mem_read), MEM_WRITE(self._mem_write), WAIT(self._wait))
        self.bus = Bus(None, *self._hooks)
        self.dev = Dev()

    # Hooks (bridge thread) -----------------------------------------------------------------
    def _reg_read(self, _ctx, offset, value):
        try:
            data, resp = resume(self.regs.read_addr)(int(offset))
            value[0] = data
            self.accesses.append(("read", int(offset), data, resp))
            return 1 if resp else 0
        except BaseException as exc:  # a fault in a hook is reported by call()
            self.faults.append(f"reg_read 0x{offset:x}: {exc!r}")
            return 1

    def _reg_write(self, _ctx, offset, value):
        try:
            issue = self.cycle()
            resp = resume(self.regs.write_addr)(int(offset), int(value))
            self.accesses.append(("write", int(offset), int(value), resp))
            if self.on_reg_write is not None:
                self.on_reg_write(int(offset), int(value), issue, self.cycle())
            return 1 if resp else 0
        except BaseException as exc:
            self.faults.append(f"reg_write 0x{offset:x}: {exc!r}")
            return 1

    def _mem_read(self, _ctx, addr, dst, length):
        try:
            ctypes.memmove(dst, bytes(self.host.read(int(addr), int(length))), int(length))
        except BaseException as exc:
            self.faults.append(f"mem_read 0x{addr:x}: {exc!r}")

    def _mem_write(self, _ctx, addr, src, length):
        try:
            self.host.write(int(addr), ctypes.string_at(src, int(length)))
        except BaseException as exc:
            self.faults.append(f"mem_write 0x{addr:x}: {exc!r}")

    def _wait(self, _ctx, cycles):
        try:
            resume(self._cycles)(max(1, int(cycles)))
        except BaseException as exc:
            self.faults.append(f"wait: {exc!r}")

    async def _cycles(self, n):
        await CoreCycles(self.clock, n)

    # Calls (bridge thread) -----------------------------------------------------------------
    def call(self, name, *args, check=True):
        rc = getattr(self.lib, name)(*args)
        if self.faults:
            raise AssertionError(f"{name}: the platform hooks failed: {self.faults}")
        if check and rc:
            raise AssertionError(f"{name} returned {rc}")
        return rc

    async def run(self, fn):
        """Run ``fn(self)`` in a bridge thread; returns its result."""
        return await bridge(fn)(self)
