"""Register addresses and fields from the generated register dictionary (ampregs.py)."""

import ampregs


class AmpRegMap:
    """Looks up registers of ``ampregs.REGS`` by path and index.

    ``addr("QM.QUEUE[n].QTAIL", 3)`` gives queue 3's QTAIL; a short name (the part after the
    last dot, e.g. "QTAIL") is accepted where it is unique.
    """

    def __init__(self):
        self.regs = ampregs.REGS
        self.enums = ampregs.ENUMS
        self._short = {}
        for path in self.regs:
            short = path.split(".")[-1]
            self._short.setdefault(short, []).append(path)

    def path(self, name: str) -> str:
        if name in self.regs:
            return name
        paths = self._short.get(name, [])
        if len(paths) != 1:
            raise KeyError(f"register {name} not found or not unique: {paths}")
        return paths[0]

    def reg(self, name: str) -> dict:
        return self.regs[self.path(name)]

    def addr(self, name: str, *index) -> int:
        reg = self.reg(name)
        dims = reg["dims"]
        if len(index) != len(dims):
            raise ValueError(f"{name} takes {len(dims)} indices, got {len(index)}")
        addr = reg["offset"]
        for i, (count, stride) in zip(index, dims):
            if not 0 <= i < count:
                raise IndexError(f"{name}[{i}] out of range {count}")
            addr += i * stride
        return addr

    def field(self, name: str, field: str, value: int) -> int:
        """Value of one field in a register value."""
        f = self.reg(name)["fields"][field]
        return (value >> f["lsb"]) & ((1 << f["width"]) - 1)

    def pack(self, name: str, **fields) -> int:
        """A register value with the named fields set (others zero)."""
        reg_fields = self.reg(name)["fields"]
        value = 0
        for key, val in fields.items():
            f = reg_fields[key]
            if val >> f["width"]:
                raise ValueError(f"{name}.{key} = {val} does not fit {f['width']} bits")
            value |= int(val) << f["lsb"]
        return value

    def instances(self):
        """Every register instance: (path, index tuple, address)."""
        for path, reg in self.regs.items():
            dims = reg["dims"]
            if not dims:
                yield path, (), reg["offset"]
            elif len(dims) == 1:
                for i in range(dims[0][0]):
                    yield path, (i,), reg["offset"] + i * dims[0][1]
            else:
                raise NotImplementedError("registers with more than one dimension")
