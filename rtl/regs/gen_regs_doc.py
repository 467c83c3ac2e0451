"""Generate the register header, IP-XACT, tables and Python register dictionary from the map.

Usage: gen_regs_doc.py rtl/regs/amp_cde_regs.rdl   (run from the repository root: make regs)
Writes sw/amp_cde_regs.h (peakrdl-cheader), rtl/regs/amp_cde_regs.xml (IP-XACT 1685-2014,
peakrdl-ipxact), doc/registers_map.rst and dv/model/ampregs.py.
"""
import pprint
import sys
from pathlib import Path

from peakrdl_cheader.c_standards import CStandard
from peakrdl_cheader.exporter import CHeaderExporter
from peakrdl_ipxact import IPXACTExporter, Standard
from systemrdl import RDLCompiler
from systemrdl.node import AddressableNode, AddrmapNode, FieldNode, RegNode
from systemrdl.rdltypes import OnWriteType

BANNER = "Generated from rtl/regs/amp_cde_regs.rdl by rtl/regs/gen_regs_doc.py (make regs)."


def text(node):
    return " ".join((node.get_property("desc") or "").split())


def access(f: FieldNode):
    if f.get_property("onwrite") == OnWriteType.woclr:
        return "W1C"
    if f.get_property("singlepulse"):
        return "W1P"
    return {(1, 1): "RW", (1, 0): "RO", (0, 1): "WO"}[(f.is_sw_readable, f.is_sw_writable)]


def dims(node):
    """(count, stride) of every array level from the top down."""
    out = []
    while isinstance(node, AddressableNode):
        if node.is_array:
            out.insert(0, (node.array_dimensions[0], node.array_stride))
        node = node.parent
    return out


def reg_dict(reg: RegNode):
    fields = {f.inst_name: {"lsb": f.lsb, "width": f.width, "access": access(f),
                            "reset": f.get_property("reset") or 0} for f in reg.fields()}
    acc = sorted({v["access"] for v in fields.values()})
    return {"offset": reg.raw_absolute_address, "dims": dims(reg),
            "reset": sum(v["reset"] << v["lsb"] for v in fields.values()),
            "access": "RO" if acc == ["RO"] else "/".join(a for a in acc if a != "RO"),
            "fields": fields}


def rst_region(amap: AddrmapNode, regs):
    base = amap.raw_absolute_address
    title = f"{amap.get_property('name')} (``{amap.inst_name}``, 0x{base:04X})"
    lines = [title, "~" * len(title), "", text(amap), "", ".. list-table::",
             "   :header-rows: 1", "   :widths: 10 22 8 8 12 40", "",
             "   * - Offset", "     - Register / field", "     - Bits", "     - Access",
             "     - Reset", "     - Description"]
    for reg in (r for r in amap.descendants(unroll=False) if isinstance(r, RegNode)):
        d = regs[reg.get_path(array_suffix="[{index:d}]", empty_array_suffix="[n]")]
        where = " + ".join([f"0x{d['offset']:04X}"] + [f"{s:#x}*n" for _, s in d["dims"]])
        name = reg.get_rel_path(amap, empty_array_suffix="[n]")
        lines += [f"   * - {where}", f"     - **{name}**",
                  "     - 31:0", f"     - {d['access']}", f"     - 0x{d['reset']:08X}",
                  f"     - {text(reg)}"]
        for f in reg.fields():
            enum = f.get_property("encode")
            codes = [f"{m.name} = {m.value}: {' '.join((m.rdl_desc or '').split())}"
                     for m in (enum or [])]
            desc = " ".join([text(f)] + codes).strip()
            lines += ["   * -", f"     - {f.inst_name}", f"     - {f.msb}:{f.lsb}",
                      f"     - {access(f)}", f"     - {f.get_property('reset') or 0:#x}",
                      f"     - {desc or '-'}"]
    return lines + [""]


def main(rdl):
    root = Path(__file__).resolve().parents[2]
    rdlc = RDLCompiler()
    rdlc.compile_file(rdl)
    top = rdlc.elaborate("amp_cde_regs").top
    regs = {r.get_path(array_suffix="[{index:d}]", empty_array_suffix="[n]"): reg_dict(r)
            for r in top.descendants(unroll=False) if isinstance(r, RegNode)}
    hdr = root / "sw" / "amp_cde_regs.h"
    CHeaderExporter().export(top, str(hdr), std=CStandard.gnu11)
    enums = {}
    for f in top.descendants(unroll=False):
        if isinstance(f, FieldNode) and f.get_property("encode"):
            enums[f.get_property("encode").type_name] = {m.name: m.value
                                                       for m in f.get_property("encode")}
    # peakrdl-cheader writes no enum encodings: add them ahead of the closing guard.
    defs = "".join(f"#define {e.upper()}__{n} {v:#x}\n" for e, ms in enums.items()
                   for n, v in ms.items())
    head, tail = hdr.read_text().rsplit("\n#ifdef __cplusplus", 1)
    hdr.write_text(f"// {BANNER} Do not edit.\n{head}\n// Field encodings\n{defs}"
                   f"\n#ifdef __cplusplus{tail}")
    xml = root / "rtl" / "regs" / "amp_cde_regs.xml"
    IPXACTExporter(vendor="amphora", library="cde", version="1.0",
                   standard=Standard.IEEE_1685_2014).export(top, str(xml),
                                                            component_name="amp_cde_regs")
    decl, body_xml = xml.read_text().split("\n", 1)
    xml.write_text(f"{decl}\n<!-- {BANNER} Do not edit. -->\n{body_xml}")
    rst = [f".. {BANNER} Do not edit.", ""]
    for amap in top.children():
        rst += rst_region(amap, regs)
    (root / "doc" / "registers_map.rst").write_text("\n".join(rst))
    body = pprint.pformat({k.removeprefix("amp_cde_regs."): v for k, v in regs.items()},
                          width=99, sort_dicts=False)
    (root / "dv" / "model" / "ampregs.py").write_text(
        f'"""Register map as data.\n\n{BANNER} Do not edit.\n\n'
        "REGS: path -> offset of element 0, dims [(count, stride)] outermost first, reset,\n"
        'access, fields (lsb, width, access, reset). ENUMS: encodings of enumerated fields."""\n\n'
        f"REGS = {body}\n\nENUMS = {pprint.pformat(enums, width=99, sort_dicts=False)}\n")


if __name__ == "__main__":
    main(sys.argv[1])
