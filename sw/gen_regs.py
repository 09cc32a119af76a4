#!/usr/bin/env python3
"""Write the Heath-RTSA register header from the register table below."""

import argparse
import sys

PREFIX = "HTH"

# Global registers: name, offset, fields (name, low bit, width)
GLOBAL_REGS = [
    ("ID", 0x000, [("ID", 0, 32)]),
    ("VERSION", 0x004, [("MINOR", 0, 16), ("MAJOR", 16, 16)]),
    ("CH_STATE", 0x008, [("ENABLED", 0, 8), ("DRAINING", 8, 8)]),
    ("IRQ_STATUS", 0x00C, [("CH", 0, 8)]),
    ("ADM_USED", 0x010, [("CYCLES", 0, 17)]),
    ("ADM_LIMIT", 0x014, [("CYCLES", 0, 32)]),
    ("ADM_BEATS", 0x018, [("BEATS", 0, 17)]),
]

# COST table, one word per log2(N) from 6 to 13
COST_BASE = 0x020
COST_LOG2N_MIN = 6
COST_LOG2N_MAX = 13
COST_FIELDS = [("TRACE", 0, 15), ("RAW", 16, 15)]

# Event bits, shared by EVENTS and IRQ_EN
EVENT_BITS = [
    ("REC_DONE", 0),
    ("TRIGGER", 1),
    ("CAP_DONE", 2),
    ("FRAME_DROP", 3),
    ("SAMPLE_DROP", 4),
    ("REC_DROP", 5),
    ("CFG_ERR", 6),
    ("AXI_ERR", 7),
    ("ADM_REFUSED", 8),
    ("CAP_SKIPPED", 9),
    ("DISCARD", 10),
    ("HIST_DONE", 11),
    ("HIST_DROP", 12),
    ("HIST_SKIP", 13),
    ("HIST_FREE", 14),
    ("ZOOM_SAT", 15),
]
EVENT_FIELDS = [(name, bit, 1) for name, bit in EVENT_BITS]

FFT_CFG_FIELDS = [("LOG2N", 0, 4), ("RAW", 4, 1), ("WIN_TABLE", 8, 2), ("WIN_BASE", 16, 6)]
HOP_FIELDS = [("HOP", 0, 14)]
DET_CFG_FIELDS = [("LOG2P", 0, 4), ("DETECTOR", 4, 2), ("TRACE_MODE", 8, 3), ("AVG_SHIFT", 12, 4)]
TRIG_CFG_FIELDS = [("ARM", 0, 1)]
PRE_FIELDS = [("PRE", 0, 15)]
POST_FIELDS = [("POST", 0, 16)]
HIST_CFG_FIELDS = [("HIST_EN", 0, 1), ("LOG2R", 4, 4), ("STEP", 8, 4), ("FLOOR", 16, 16)]
HIST_PERIOD_FIELDS = [("PERIOD", 0, 16)]
ZOOM_CFG_FIELDS = [("ZOOM_EN", 0, 1), ("LOG2D", 4, 4), ("GAIN", 8, 3)]
ZOOM_FREQ_FIELDS = [("FREQ", 0, 32)]

# Channel registers, offsets within a channel block
CHANNEL_REGS = [
    ("CTRL", 0x00, [("ENABLE", 0, 1), ("COMMIT", 1, 1), ("RESTART", 2, 1)]),
    ("STATUS", 0x04, [("ENABLED", 0, 1), ("DRAINING", 1, 1), ("COMMIT_PENDING", 2, 1),
                      ("ARMED", 3, 1), ("FIRED", 4, 1), ("CAPTURE_ACTIVE", 5, 1),
                      ("HIST_BUSY", 6, 1)]),
    ("EVENTS", 0x08, EVENT_FIELDS),
    ("IRQ_EN", 0x0C, EVENT_FIELDS),
    ("FS_PART", 0x10, [("BASE", 0, 6), ("COUNT", 8, 7)]),
    ("TR_PART", 0x14, [("BASE", 0, 13), ("SIZE", 16, 14)]),
    ("RING_BASE", 0x18, [("ADDR", 0, 32)]),
    ("RING_CFG", 0x1C, [("SLOT_LOG2", 0, 5), ("SLOT_COUNT", 16, 16)]),
    ("CAP_BASE", 0x20, [("ADDR", 0, 32)]),
    ("CAP_SIZE", 0x24, [("BYTES", 0, 32)]),
    ("RESERVE", 0x28, [("FRAMES", 0, 11)]),
    ("PERIOD", 0x2C, [("CYCLES", 0, 20)]),
    ("QUANTUM", 0x30, [("CYCLES", 0, 16)]),
    ("HIST_PART", 0x34, [("BASE", 0, 5), ("COUNT", 8, 6)]),
    ("HIST_RING_BASE", 0x38, [("ADDR", 0, 32)]),
    ("HIST_RING_CFG", 0x3C, [("SLOT_LOG2", 0, 5), ("SLOT_COUNT", 16, 16)]),
    ("FFT_CFG", 0x40, FFT_CFG_FIELDS),
    ("HOP", 0x44, HOP_FIELDS),
    ("DET_CFG", 0x48, DET_CFG_FIELDS),
    ("TRIG_CFG", 0x4C, TRIG_CFG_FIELDS),
    ("PRE", 0x50, PRE_FIELDS),
    ("POST", 0x54, POST_FIELDS),
    ("HIST_CFG", 0x58, HIST_CFG_FIELDS),
    ("HIST_PERIOD", 0x5C, HIST_PERIOD_FIELDS),
    ("ZOOM_CFG", 0x60, ZOOM_CFG_FIELDS),
    ("ZOOM_FREQ", 0x64, ZOOM_FREQ_FIELDS),
    ("FFT_CFG_COMMITTED", 0x80, FFT_CFG_FIELDS),
    ("HOP_COMMITTED", 0x84, HOP_FIELDS),
    ("DET_CFG_COMMITTED", 0x88, DET_CFG_FIELDS),
    ("TRIG_CFG_COMMITTED", 0x8C, TRIG_CFG_FIELDS),
    ("PRE_COMMITTED", 0x90, PRE_FIELDS),
    ("POST_COMMITTED", 0x94, POST_FIELDS),
    ("HIST_CFG_COMMITTED", 0x98, HIST_CFG_FIELDS),
    ("HIST_PERIOD_COMMITTED", 0x9C, HIST_PERIOD_FIELDS),
    ("HIST_SKIPS", 0xA0, []),
    ("ZOOM_CFG_COMMITTED", 0xA8, ZOOM_CFG_FIELDS),
    ("ZOOM_FREQ_COMMITTED", 0xAC, ZOOM_FREQ_FIELDS),
    ("ZOOM_SATS", 0xB0, []),
    ("ZOOM_STATUS", 0xB4, [("RESTARTS", 0, 8)]),
    ("DISCARDS", 0xC0, []),
    ("SAMPLE_DROPS", 0xC4, []),
    ("FRAME_DROPS", 0xC8, []),
    ("RECORD_DROPS", 0xCC, []),
    ("AXI_ERRORS", 0xD0, []),
    ("RECORDS", 0xD4, []),
    ("TRIGGERS", 0xD8, []),
    ("FRAMES", 0xDC, []),
    ("PROD_IDX", 0xE0, [("IDX", 0, 16)]),
    ("CONS_IDX", 0xE4, [("IDX", 0, 16)]),
    ("CAPTURES", 0xE8, []),
    ("CAP_SKIPS", 0xEC, []),
    ("HIST_PROD_IDX", 0xF0, [("IDX", 0, 16)]),
    ("HIST_CONS_IDX", 0xF4, [("IDX", 0, 16)]),
    ("HIST_RECORDS", 0xF8, []),
    ("HIST_DROPS", 0xFC, []),
]

# Address map
CHANNEL_BASE = 0x1000
CHANNEL_STRIDE = 0x100
NUM_CHANNELS = 8
TABLE_BASE = 0x4000
TABLE_STRIDE = 0x1000
NUM_TABLES = 4
TABLE_ENTRIES = 2048
MASK_BASE = 0x8000
MASK_POINTS = 8192

# Field values named by the specification
VALUES = [
    ("ID_VALUE", 0x48525441),
    ("VERSION_VALUE", 0x00010000),
    ("ADM_LIMIT_VALUE", 117964),
    ("ADM_BEATS_LIMIT_VALUE", 58982),
    ("LOG2N_MIN_VALUE", 6),
    ("LOG2N_MAX_VALUE", 13),
    ("LOG2P_MAX_VALUE", 12),
    ("DETECTOR_PEAK", 0),
    ("DETECTOR_SAMPLE", 1),
    ("DETECTOR_AVERAGE", 2),
    ("TRACE_MODE_CLEAR", 0),
    ("TRACE_MODE_EXP", 1),
    ("TRACE_MODE_BLOCK", 2),
    ("TRACE_MODE_MAX", 3),
    ("TRACE_MODE_MIN", 4),
    ("HIST_LOG2R_MIN_VALUE", 4),
    ("HIST_LOG2R_MAX_VALUE", 8),
    ("HIST_LOG2P_MAX_VALUE", 10),
    ("HIST_GRANULES", 32),
    ("HIST_GRANULE_CELLS", 2048),
    ("HIST_RECORD_KIND", 4),
    ("LOG2D_MAX_VALUE", 8),
]


def hexval(value):
    return f"0x{value:08X}u"


def field_lines(reg_prefix, fields):
    lines = []
    for name, low, width in fields:
        mask = ((1 << width) - 1) << low
        lines.append(f"#define {reg_prefix}_{name}_SHIFT {low}u")
        lines.append(f"#define {reg_prefix}_{name}_MASK {hexval(mask)}")
    return lines


def check_table():
    """Refuse overlapping fields and duplicate offsets before writing anything."""
    for group in (GLOBAL_REGS, CHANNEL_REGS):
        offsets = [offset for _, offset, _ in group]
        if len(offsets) != len(set(offsets)):
            raise ValueError("duplicate register offset")
        for name, _, fields in group:
            used = 0
            for field, low, width in fields:
                mask = ((1 << width) - 1) << low
                if mask >> 32:
                    raise ValueError(f"{name}.{field} runs past bit 31")
                if used & mask:
                    raise ValueError(f"{name}.{field} overlaps another field")
                used |= mask


def render():
    out = [
        "/* Heath-RTSA register map */",
        "/* Generated by sw/gen_regs.py from its register table. Do not edit. */",
        "",
        "#ifndef HTH_RTSA_REGS_H",
        "#define HTH_RTSA_REGS_H",
        "",
        "/* Address map */",
        f"#define {PREFIX}_NUM_CHANNELS {NUM_CHANNELS}u",
        f"#define {PREFIX}_CH_BASE(ch) ({hexval(CHANNEL_BASE)} + {hexval(CHANNEL_STRIDE)} * (unsigned)(ch))",
        f"#define {PREFIX}_NUM_TABLES {NUM_TABLES}u",
        f"#define {PREFIX}_TABLE_ENTRIES {TABLE_ENTRIES}u",
        f"#define {PREFIX}_TABLE_BASE(t) ({hexval(TABLE_BASE)} + {hexval(TABLE_STRIDE)} * (unsigned)(t))",
        f"#define {PREFIX}_TABLE_WORD(t, i) ({PREFIX}_TABLE_BASE(t) + 4u * (unsigned)(i))",
        f"#define {PREFIX}_MASK_BASE {hexval(MASK_BASE)}",
        f"#define {PREFIX}_MASK_POINTS {MASK_POINTS}u",
        f"#define {PREFIX}_MASK_WORD(i) ({PREFIX}_MASK_BASE + 4u * (unsigned)(i))",
        f"#define {PREFIX}_PAIR_LOW_SHIFT 0u",
        f"#define {PREFIX}_PAIR_LOW_MASK 0x0000FFFFu",
        f"#define {PREFIX}_PAIR_HIGH_SHIFT 16u",
        f"#define {PREFIX}_PAIR_HIGH_MASK 0xFFFF0000u",
        "",
        "/* Global registers */",
    ]
    for name, offset, fields in GLOBAL_REGS:
        out.append(f"#define {PREFIX}_{name} {hexval(offset)}")
        out.extend(field_lines(f"{PREFIX}_{name}", fields))
    out.append(f"#define {PREFIX}_COST_LOG2N_MIN {COST_LOG2N_MIN}u")
    out.append(f"#define {PREFIX}_COST_LOG2N_MAX {COST_LOG2N_MAX}u")
    out.append(f"#define {PREFIX}_COST(log2n) ({hexval(COST_BASE)} + 4u * ((unsigned)(log2n) - "
               f"{COST_LOG2N_MIN}u))")
    out.extend(field_lines(f"{PREFIX}_COST", COST_FIELDS))
    out.append("")
    out.append("/* Channel registers, offsets within a channel block */")
    for name, offset, fields in CHANNEL_REGS:
        out.append(f"#define {PREFIX}_CH_{name} {hexval(offset)}")
        out.extend(field_lines(f"{PREFIX}_CH_{name}", fields))
    out.append(f"#define {PREFIX}_CH_REG(ch, reg) ({PREFIX}_CH_BASE(ch) + {PREFIX}_CH_##reg)")
    out.append("")
    out.append("/* Field values */")
    for name, value in VALUES:
        out.append(f"#define {PREFIX}_{name} {value}u")
    out.append("")
    out.append("#endif /* HTH_RTSA_REGS_H */")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", default="sw/hth_rtsa_regs.h")
    parser.add_argument("--check", action="store_true",
                        help="compare with the existing header instead of writing it")
    args = parser.parse_args()
    check_table()
    text = render()
    if args.check:
        with open(args.output, encoding="ascii") as handle:
            if handle.read() != text:
                print(f"{args.output} differs from the generator's output", file=sys.stderr)
                return 1
        print(f"{args.output} matches the generator")
        return 0
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    print(f"wrote {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
