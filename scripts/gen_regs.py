#!/usr/bin/env python3
"""Write the register map as rtl/gd_reg_pkg.sv and include/gd_regs.h."""

import argparse
import pathlib

# Global registers: name, offset, reset value, fields (name, lsb, width)
GLOBAL_REGS = [
    ("ID", 0x0000, 0x47444241, []),
    ("VERSION", 0x0004, 0x00010000, []),
    ("CONFIG", 0x0008, None, [("NUM_PORTS", 0, 4), ("NUM_ONUS", 4, 12), ("NUM_ALLOCS", 16, 16)]),
    ("STATUS", 0x000C, 0, [("INIT_DONE", 0, 1)]),
    ("IRQ_STATUS", 0x0010, 0, []),
    ("IRQ_ENABLE", 0x0014, 0, []),
    ("IRQ_GLB", 0x0018, 0, []),
    ("IRQ_GLB_EN", 0x001C, 0, []),
    ("TBL_SEL", 0x0020, 0, [("TABLE", 0, 4), ("PORT", 8, 2), ("INDEX", 16, 10)]),
    ("TBL_CMD", 0x0024, None, []),
    ("TBL_DATA0", 0x0030, 0, []),
    ("TBL_DATA1", 0x0034, 0, []),
    ("TBL_DATA2", 0x0038, 0, []),
    ("TBL_DATA3", 0x003C, 0, []),
    ("HINT_LATE", 0x0040, 0, []),
    ("HINT_FAR", 0x0044, 0, []),
    ("HINT_UNKNOWN", 0x0048, 0, []),
    ("HINT_SIZE", 0x004C, 0, []),
    ("HINT_STALE", 0x0050, 0, []),
    ("HINT_TYPE", 0x0054, 0, []),
    ("WAKE_DROP", 0x0058, 0, []),
    ("WAKE_TYPE", 0x005C, 0, []),
]

# PROFILE1 and PROFILE2 share the fields of PROFILE0
PROFILE_FIELDS = [("GUARD", 0, 8), ("PREAMBLE", 8, 8), ("FEC", 16, 1)]

# Port registers, offsets inside the block of one port
PORT_REGS = [
    ("PORT_CTRL", 0x00, 0, [("RATE", 0, 2), ("CYCLE_LEN", 4, 2)]),
    ("COMMIT", 0x04, 0, [("REQUEST", 0, 1), ("PENDING", 0, 1), ("REFUSED", 1, 1),
                         ("REASON", 4, 4), ("APPLIED", 16, 16)]),
    ("FRAME_NUM", 0x08, 0, [("NUMBER", 0, 16)]),
    ("SNAPSHOT", 0x0C, 0, [("OFFSET", 0, 16)]),
    ("SYNC", 0x10, (8 << 24) | 53125, [("PERIOD", 0, 17), ("TOLERANCE", 24, 4)]),
    ("PROFILE0", 0x14, 0, PROFILE_FIELDS),
    ("PROFILE1", 0x18, 0, []),
    ("PROFILE2", 0x1C, 0, []),
    ("POLL", 0x20, 0x0407, [("INTERVAL", 0, 4), ("SIZE", 8, 8)]),
    ("STALE", 0x24, 6, [("LIMIT", 0, 4)]),
    ("DISCOVERY", 0x28, 0, [("PERIOD", 0, 16), ("WINDOW", 16, 16)]),
    ("REPORT", 0x2C, 0x0404, [("WORDS", 0, 8), ("WINDOW", 8, 8)]),
    ("PORT_STATUS", 0x30, 0, [("SYNC_MISSING", 0, 1), ("SYNC_RELOCK", 1, 1),
                              ("DEADLINE_MISS", 2, 1), ("OVERCOMMIT", 3, 1),
                              ("BURST_SHORTENED", 4, 1), ("COMMIT_REFUSED", 5, 1),
                              ("BAD_TAG", 6, 1), ("BAD_TYPE", 7, 1),
                              ("RANGING_DROPPED", 8, 1), ("WINDOW_SKIPPED", 9, 1),
                              ("EQD_LOST", 10, 1), ("RANGE_REFUSED", 11, 1),
                              ("LOCKED", 16, 1), ("FRAME_PENDING", 17, 1)]),
    ("PERIOD", 0x34, 53125, [("VALUE", 0, 17)]),
    ("MAP_END", 0x38, 0, [("CYCLES", 0, 17)]),
    ("MIN_MARGIN", 0x3C, 0x1FFFF, [("CYCLES", 0, 17)]),
    ("CNT_BAD_TAG", 0x40, 0, []),
    ("CNT_BAD_TYPE", 0x44, 0, []),
    ("CNT_RANGING", 0x48, 0, []),
    ("CNT_MISS", 0x4C, 0, []),
    ("CNT_SYNC_MISS", 0x50, 0, []),
    ("CNT_RELOCK", 0x54, 0, []),
    ("CNT_OVERCOMMIT", 0x58, 0, []),
    ("CNT_SHORTENED", 0x5C, 0, []),
    ("CNT_REFUSED", 0x60, 0, []),
    ("CNT_WIN_OPEN", 0x64, 0, []),
    ("CNT_WIN_MOVED", 0x68, 0, []),
    ("CNT_WIN_SKIP", 0x6C, 0, []),
    ("CNT_EQD_LOST", 0x70, 0, []),
    ("CNT_RANGE_REFUSED", 0x74, 0, []),
    ("PWR_CMD", 0x80, None, [("ONU", 0, 8), ("STATE", 8, 2)]),
    ("PWR_STATE", 0x84, 0, [("ONU", 0, 8), ("STATE", 8, 2), ("AWARE", 10, 1),
                             ("WOKEN", 11, 1), ("CMD_PENDING", 12, 1), ("TIMER", 16, 16)]),
    ("RANGE_CMD", 0x88, None, [("ONU", 0, 8)]),
    ("EQD_FIFO", 0x8C, None, [("EQD", 0, 20), ("ONU", 20, 8), ("VALID", 31, 1)]),
]

PORT_BASE = 0x0100
PORT_STRIDE = 0x0100

# Table entries: table name, fields (name, word, lsb, width)
TABLES = [
    ("SLA", 0, [("ALLOC_ID", 0, 0, 14), ("ONU", 0, 16, 8), ("VALID", 0, 24, 1),
                ("ELIG", 0, 25, 2), ("EST_MODE", 0, 27, 1), ("TIMING", 0, 28, 2),
                ("FIXED", 1, 0, 18), ("WEIGHT", 1, 24, 8), ("ASSURED", 2, 0, 18),
                ("MAXIMUM", 3, 0, 18)]),
    ("ONU", 1, [("VALID", 0, 0, 1), ("PROFILE", 0, 1, 2), ("CALENDAR", 0, 3, 1),
                ("REPORT_ALLOC", 0, 8, 10),
                ("DOZE_FRAMES", 1, 0, 16), ("SLEEP_FRAMES", 1, 16, 16),
                ("AWARE_FRAMES", 2, 0, 16)]),
    ("CAL", 2, [("ALLOC", 0, 0, 10), ("VALID", 0, 16, 1), ("INTERVAL", 0, 24, 3),
                ("FIXED_SIZE", 1, 0, 16), ("PHASE", 1, 16, 4), ("DEFAULT_SIZE", 2, 0, 16),
                ("MAX_SIZE", 2, 16, 16)]),
]

# Named values
CONSTANTS = [
    ("TBL_CMD_READ", 1),
    ("TBL_CMD_WRITE", 2),
    ("IRQ_PORT_STRIDE", 8),
    ("IRQ_DEADLINE_MISS", 0),
    ("IRQ_SYNC", 1),
    ("IRQ_OVERCOMMIT", 2),
    ("IRQ_BURST_SHORTENED", 3),
    ("IRQ_COMMIT_DONE", 4),
    ("IRQ_COMMIT_REFUSED", 5),
    ("IRQ_RECORD_DROPPED", 6),
    ("IRQ_EQD_READY", 7),
    ("IRQ_GLB_EVENTS", 8),
    ("IRQ_GLB_HINT_LATE", 0),
    ("IRQ_GLB_HINT_FAR", 1),
    ("IRQ_GLB_HINT_UNKNOWN", 2),
    ("IRQ_GLB_HINT_SIZE", 3),
    ("IRQ_GLB_HINT_TYPE", 4),
    ("IRQ_GLB_HINT_STALE", 5),
    ("IRQ_GLB_WAKE_DROP", 6),
    ("IRQ_GLB_WAKE_TYPE", 7),
    ("REFUSE_REGION_FIT", 1),
    ("REFUSE_FIXED_JITTER", 2),
    ("REFUSE_WINDOW_OPEN", 3),
]


def camel(name):
    """PORT_CTRL to PortCtrl."""
    return "".join(part.capitalize() for part in name.lower().split("_"))


def render_sv():
    out = [
        "// Gerygone-DBA register map, generated by scripts/gen_regs.py",
        "",
        "package gd_reg_pkg;",
        "",
        "  // The map names every register and field, and the RTL reads only some of them",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  // Global register offsets",
    ]
    for name, offset, _, _ in GLOBAL_REGS:
        out.append(f"  localparam logic [15:0] Reg{camel(name)} = 16'h{offset:04X};")
    out += [
        "",
        "  // Port register blocks",
        f"  localparam logic [15:0] PortBase = 16'h{PORT_BASE:04X};",
        f"  localparam logic [15:0] PortStride = 16'h{PORT_STRIDE:04X};",
        "",
        "  // Port register offsets inside a block",
    ]
    for name, offset, _, _ in PORT_REGS:
        out.append(f"  localparam logic [7:0] Off{camel(name)} = 8'h{offset:02X};")
    out += ["", "  // Reset values"]
    for name, _, reset, _ in GLOBAL_REGS + PORT_REGS:
        if reset is not None and reset != 0:
            out.append(f"  localparam logic [31:0] Reset{camel(name)} = 32'h{reset:08X};")
    out += ["", "  // Register fields as least significant bit and width"]
    seen = set()
    for name, _, _, fields in GLOBAL_REGS + PORT_REGS:
        for field, lsb, width in fields:
            base = f"{camel(name)}{camel(field)}"
            if base in seen:
                continue
            seen.add(base)
            out.append(f"  localparam int unsigned {base}Lsb = {lsb};")
            out.append(f"  localparam int unsigned {base}W = {width};")
    out += ["", "  // Table numbers and entry fields as word, least significant bit and width"]
    for table, number, fields in TABLES:
        out.append(f"  localparam logic [3:0] Tbl{camel(table)} = 4'd{number};")
        for field, word, lsb, width in fields:
            base = f"{camel(table)}{camel(field)}"
            out.append(f"  localparam int unsigned {base}Word = {word};")
            out.append(f"  localparam int unsigned {base}Lsb = {lsb};")
            out.append(f"  localparam int unsigned {base}W = {width};")
    out += ["", "  // Commands, interrupt events and refusal reasons"]
    for name, value in CONSTANTS:
        out.append(f"  localparam int unsigned {camel(name)} = {value};")
    out += ["", "  /* verilator lint_on UNUSEDPARAM */", "", "endpackage", ""]
    return "\n".join(out)


def mask(lsb, width):
    return ((1 << width) - 1) << lsb


def render_c():
    out = [
        "/* Gerygone-DBA register map, generated by scripts/gen_regs.py */",
        "",
        "#ifndef GD_REGS_H",
        "#define GD_REGS_H",
        "",
        "/* Global register offsets */",
    ]
    for name, offset, _, _ in GLOBAL_REGS:
        out.append(f"#define GD_{name} 0x{offset:04X}u")
    out += [
        "",
        "/* Port register blocks */",
        f"#define GD_PORT_BASE(p) (0x{PORT_BASE:04X}u + 0x{PORT_STRIDE:04X}u * (unsigned)(p))",
        "",
        "/* Port register offsets inside a block */",
    ]
    for name, offset, _, _ in PORT_REGS:
        out.append(f"#define GD_{name} 0x{offset:02X}u")
    out += ["", "/* Reset values */"]
    for name, _, reset, _ in GLOBAL_REGS + PORT_REGS:
        if reset is not None:
            out.append(f"#define GD_{name}_RESET 0x{reset:08X}u")
    out += ["", "/* Register fields */"]
    seen = set()
    for name, _, _, fields in GLOBAL_REGS + PORT_REGS:
        for field, lsb, width in fields:
            base = f"GD_{name}_{field}"
            if base in seen:
                continue
            seen.add(base)
            out.append(f"#define {base}_SHIFT {lsb}u")
            out.append(f"#define {base}_MASK 0x{mask(lsb, width):08X}u")
    out += ["", "/* Table numbers and entry fields */"]
    for table, number, fields in TABLES:
        out.append(f"#define GD_TBL_{table} {number}u")
        for field, word, lsb, width in fields:
            base = f"GD_{table}_W{word}_{field}"
            out.append(f"#define {base}_SHIFT {lsb}u")
            out.append(f"#define {base}_MASK 0x{mask(lsb, width):08X}u")
    out += ["", "/* Commands, interrupt events and refusal reasons */"]
    for name, value in CONSTANTS:
        out.append(f"#define GD_{name} {value}u")
    out += [
        "#define GD_IRQ_BIT(p, e) (1u << (GD_IRQ_PORT_STRIDE * (unsigned)(p) + (unsigned)(e)))",
        "",
        "#endif",
        "",
    ]
    return "\n".join(out)


def check_layout():
    """Fail on overlapping fields or offsets."""
    for regs in (GLOBAL_REGS, PORT_REGS):
        offsets = [offset for _, offset, _, _ in regs]
        assert len(offsets) == len(set(offsets)), "duplicate offset"
    for table, _, fields in TABLES:
        used = {}
        for field, word, lsb, width in fields:
            bits = mask(lsb, width)
            assert not used.get(word, 0) & bits, f"{table}.{field} overlaps"
            used[word] = used.get(word, 0) | bits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = pathlib.Path(__file__).resolve().parent.parent
    parser.add_argument("--root", type=pathlib.Path, default=root)
    args = parser.parse_args()
    check_layout()
    sv_path = args.root / "rtl" / "gd_reg_pkg.sv"
    c_path = args.root / "include" / "gd_regs.h"
    sv_path.write_text(render_sv())
    print(f"gen_regs: wrote {sv_path.name}")
    c_path.write_text(render_c())
    print(f"gen_regs: wrote {c_path.name}")


if __name__ == "__main__":
    main()
