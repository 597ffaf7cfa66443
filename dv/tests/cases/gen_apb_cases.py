#!/usr/bin/env python3
# =============================================================================
# gen_apb_cases.py : writes the register, kernel and capture readback cases
# =============================================================================
"""Write the top-level cases that exercise the APB port on its own terms.

Usage: gen_apb_cases.py [NAME ...]

Every expected register value is typed here from the register tables of the
interface specification (sections 7.1 to 7.7), not taken from the reference
model, so that the model and the design are both held to the tables. Kernel
and capture words read back are judged by check_top.py from the words
written and the recorded streams. Without a name every case is written next
to this script.
"""

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# =============================================================================
# Register tables
# =============================================================================

# Reset values of the register map. TIMESTAMP counts from reset, and the
# tables give no reset value for TR_STAT0 and TR_STAT1, so those are left out.
RESET_VALUES = {
    "ID":                 0x5444_5631,
    "CTRL":               0x0000_0004,
    "FRAME":              0x0000_0043,
    "TR_CFG":             0x8000_0810,
    "TR_CLIP":            0x0000_4000,
    "LIM_CLIP":           0x0000_7FFF,
    "DPD_SWITCH":         0x0000_1000,
    "SWITCH_TIMEOUT":     0x0008_0000,
    "STATUS":             0x0000_0000,
    "IRQ_MASK":           0x0000_0000,
    "IRQ_STATUS":         0x0000_0000,
    "BUF_STATE":          0x0000_0000,
    "CNT_SYM_IN":         0x0000_0000,
    "CNT_SYM_OUT":        0x0000_0000,
    "CNT_EARLY_LAST":     0x0000_0000,
    "CNT_LATE_BEATS":     0x0000_0000,
    "CNT_BAD_CODE":       0x0000_0000,
    "CNT_UNDERFLOW":      0x0000_0000,
    "CNT_SWITCH":         0x0000_0000,
    "KADDR":              0x0000_0000,
    "KSTATUS":            0x0000_0001,
    "ADAPT_CTRL":         0x0000_0000,
    "ADAPT_STATUS":       0x0000_0000,
    "ADAPT_ROUNDS":       8,
    "ADAPT_ITERS":        1,
    "ADAPT_DAMPING":      0x6000,
    "ADAPT_LAMBDA":       0x0010,
    "ADAPT_EPSILON":      0x0100,
    "PIVOT_MIN":          0x0000_0040,
    "NMSE_MARGIN":        0xA000,
    "CAP_LEN":            16384,
    "CORR_LEN":           4096,
    "COARSE_DELAY":       16,
    "CLIP_LIMIT":         0,
    "KNOT_MIN_COUNT":     16,
    "KNOT_MIN_OCCUPIED":  8,
    "CHECK_REJECT_LIMIT": 2,
    "SETTLE":             0,
    "ERR_LO":             0,
    "ERR_HI":             0,
    "PWR_LO":             0,
    "PWR_HI":             0,
    "ALIGN":              0,
    "GAIN":               0,
    "CAP_STATUS":         0,
    "CAP_ADDR":           0,
}

SLOTS = 24
BANK_WORDS = 97

# DAC cycles of one 1K symbol with guard code 4, eight per input sample
SYMBOL_CYCLES_1K = 8 * (1024 + 128)

# Writable registers: a legal value other than the reset value, with bits
# set outside the defined fields, and the value read back. The adaptation
# registers whose width the tables leave open get values of at most 15 bits.
# A register with one field and a stated range takes no bits outside it,
# because the range applies to the whole written word.
WRITE_BACK = (
    ("FRAME",              0xFFFF_FFA5, 0x0000_0025),
    ("TR_CFG",             0x1234_EC45, 0x1234_0C05),
    ("TR_CLIP",            0xABCD_1234, 0x0000_1234),
    ("LIM_CLIP",           0xFFFF_7000, 0x0000_7000),
    ("SWITCH_TIMEOUT",     0x0012_3456, 0x0012_3456),
    ("IRQ_MASK",           0xFFFF_FFFF, 0xFFFF_FFFF),
    ("KADDR",              0x0000_1234, 0x0000_1234),
    ("SLOT[7]",            0x7FFF_FFC5, 0x0000_0005),
    ("SLOT[23]",           0x0000_003F, 0x0000_003F),
    ("ADAPT_ROUNDS",       3,           3),
    ("ADAPT_ITERS",        2,           2),
    ("ADAPT_DAMPING",      0x4000,      0x4000),
    ("ADAPT_LAMBDA",       0x1234,      0x1234),
    ("ADAPT_EPSILON",      0x0321,      0x0321),
    ("PIVOT_MIN",          0x89AB_CDEF, 0x89AB_CDEF),
    ("NMSE_MARGIN",        0x4321,      0x4321),
    ("CAP_LEN",            256,         256),
    ("CORR_LEN",           64,          64),
    ("COARSE_DELAY",       12,          12),
    ("CLIP_LIMIT",         0x155,       0x155),
    ("KNOT_MIN_COUNT",     0x99,        0x99),
    ("KNOT_MIN_OCCUPIED",  5,           5),
    ("CHECK_REJECT_LIMIT", 3,           3),
    ("SETTLE",             0x1234,      0x1234),
    ("CAP_ADDR",           0x55,        0x55),
)

# Registers with no writable field
READ_ONLY = ("ID", "IRQ_STATUS", "BUF_STATE", "TIMESTAMP", "CNT_SYM_IN", "CNT_SYM_OUT", "CNT_EARLY_LAST",
             "CNT_LATE_BEATS", "CNT_BAD_CODE", "CNT_UNDERFLOW", "CNT_SWITCH", "TR_STAT0", "TR_STAT1",
             "KSTATUS", "ADAPT_STATUS", "ERR_LO", "ERR_HI", "PWR_LO", "PWR_HI", "ALIGN", "GAIN",
             "CAP_STATUS", "CAP_X", "CAP_U", "CAP_Y")

# Words of the map with no register, first and last of each hole
UNMAPPED = (0x034, 0x038, 0x03C, 0x05C, 0x068, 0x07C, 0x08C, 0x0FC, 0x160, 0x1FC, 0x270, 0x3FC,
            0x584, 0x5FC, 0x784, 0x7FC, 0x800, 0xABC, 0xFFC)

# Writes outside a legal range, each with the value read back after it
OUT_OF_RANGE = (
    ("CTRL",               0x0000_0003),
    ("FRAME",              0x0000_0046),
    ("FRAME",              0x0000_0007),
    ("FRAME",              0x0000_0070),
    ("TR_CFG",             0x8000_0800),
    ("TR_CFG",             0x8000_0821),
    ("TR_CFG",             0x8000_083F),
    ("TR_CFG",             0x8000_1110),
    ("TR_CFG",             0x8000_1F10),
    ("ADAPT_ROUNDS",       0),
    ("ADAPT_ROUNDS",       256),
    ("ADAPT_ROUNDS",       0x101),
    ("ADAPT_ROUNDS",       0x8000_0001),
    ("ADAPT_ITERS",        0),
    ("ADAPT_ITERS",        16),
    ("ADAPT_DAMPING",      0x8001),
    ("ADAPT_DAMPING",      0xFFFF_FFFF),
    ("CAP_LEN",            63),
    ("CAP_LEN",            16385),
    ("CORR_LEN",           63),
    ("COARSE_DELAY",       3),
    ("COARSE_DELAY",       65536),
    ("KNOT_MIN_OCCUPIED",  1),
    ("KNOT_MIN_OCCUPIED",  33),
    ("CHECK_REJECT_LIMIT", 0),
    ("CHECK_REJECT_LIMIT", 16),
)

# Values whose bits in the range are legal but with bits set above it
HIGH_BITS = (
    ("ADAPT_ITERS",        0x0001_0001),
    ("ADAPT_DAMPING",      0x0001_0000),
    ("CAP_LEN",            0x0001_0040),
    ("CORR_LEN",           0x0001_0040),
    ("COARSE_DELAY",       0x8000_0010),
    ("KNOT_MIN_OCCUPIED",  0x0000_0102),
    ("CHECK_REJECT_LIMIT", 0x0000_0101),
)

# KADDR over the top of its range, after a legal write that must survive
KADDR_HELD = 0x0000_0F0F
KADDR_OVER = (0x0001_0000, 0xFFFF_FFFF, 0x0001_2345)

# Both ends of every legal range, written and read back
RANGE_ENDS = (
    ("TR_CFG",             0x8000_0001),
    ("TR_CFG",             0x8000_1020),
    ("ADAPT_ROUNDS",       1),
    ("ADAPT_ROUNDS",       255),
    ("ADAPT_ITERS",        1),
    ("ADAPT_ITERS",        15),
    ("ADAPT_DAMPING",      0),
    ("ADAPT_DAMPING",      0x8000),
    ("CAP_LEN",            64),
    ("CORR_LEN",           64),
    ("CAP_LEN",            16384),
    ("CORR_LEN",           16384),
    ("COARSE_DELAY",       4),
    ("COARSE_DELAY",       65535),
    ("KNOT_MIN_OCCUPIED",  2),
    ("KNOT_MIN_OCCUPIED",  32),
    ("CHECK_REJECT_LIMIT", 1),
    ("CHECK_REJECT_LIMIT", 15),
    ("SWITCH_TIMEOUT",     0),
)


def identity_word(index):
    """Reset value of bank word i (interface, section 7.7)."""
    if index in (0, 80):
        return 0x10000
    if 16 <= index < 80 and index % 2 == 0:
        return 0x10000
    if index == 96:
        return 0x1F000
    return 0


# =============================================================================
# Operations
# =============================================================================

def read(name, data=None, beat=0, err=0, mask=None):
    entry = {"at_beat": beat, "op": "read", "addr": name if isinstance(name, str) else f"0x{name:03X}",
             "expect_err": err}
    if data is not None:
        entry["data"] = f"0x{data:08X}"
    if mask is not None:
        entry["mask"] = f"0x{mask:08X}"
    return entry


def write(name, data, beat=0, err=0, strb=None):
    entry = {"at_beat": beat, "op": "write", "addr": name if isinstance(name, str) else f"0x{name:03X}",
             "data": f"0x{data:08X}", "expect_err": err}
    if strb is not None:
        entry["strb"] = f"0x{strb:X}"
    return entry


def reset_reads(beat, traffic):
    """Every register, slot and bank word against its reset value.

    With traffic running the buffer states may already have moved and the
    symbol in FILL marks its slot busy, so BUF_STATE and the slot BUSY bits
    are read only when the block is idle.
    """
    ops = [read("STATUS", 0, beat), read("IRQ_STATUS", 0, beat)]
    for name, value in RESET_VALUES.items():
        if name in ("STATUS", "IRQ_STATUS") or (traffic and name == "BUF_STATE"):
            continue
        ops.append(read(name, value, beat))
    busy_mask = 0xBFFF_FFFF if traffic else None
    ops += [read(f"SLOT[{slot}]", 0, beat, mask=busy_mask) for slot in range(SLOTS)]
    for bank in range(2):
        ops += [read(f"BANK{bank}[{index}]", identity_word(index), beat) for index in range(BANK_WORDS)]
    return ops


# =============================================================================
# Cases
# =============================================================================

def reset_values_case():
    """Reset values after power-on and after a reset in mid-traffic with every kind of state changed."""
    busy_beat = 3636 + 10
    reset_beat = 3636 + 1024 + 300
    ops = reset_reads(0, traffic=False)

    # A read leaves the capture and kernel indices one higher
    ops += [read("CAP_X", beat=0), read("CAP_Y", beat=0), read("CAP_ADDR", 1), read("KDATA", beat=0),
            read("KADDR", 1)]

    # Undefined bits are ignored on write and read as zero
    for name, value, back in WRITE_BACK:
        ops += [write(name, value), read(name, back)]
    ops += [write("DPD_SWITCH", 0xFFFF_FFFE), read("DPD_SWITCH", RESET_VALUES["DPD_SWITCH"]),
            write("ADAPT_CTRL", 0x0000_0002), read("ADAPT_CTRL", 0),
            write("STATUS", 0xFFFF_FFFF), read("STATUS", 0)]

    # State that the reset must clear: a kernel slot, both banks and the
    # bank in use, the mode, counters, status, interrupt and capture results
    ops += [
            {"at_beat": 0, "op": "kernel", "slot": 0, "base": 5, "size": 0, "reserved": "random1pct",
             "seed": 3},
            {"at_beat": 0, "op": "bank", "bank": 1, "coef": "random", "spread": 0.05, "expect_err": 0},
            write("CTRL", 0x0000_0015), write("DPD_SWITCH", 1),
            read("SLOT[0]", 0x8000_0005, busy_beat, mask=0xBFFF_FFFF),
            read("DPD_SWITCH", 0x0001_2100, busy_beat),
            write("ADAPT_CTRL", 0x0000_0004, busy_beat),
            {"at_beat": busy_beat, "op": "wait_status", "mask": ["CAPTURE_DONE", "CAPTURE_REJECT"],
             "timeout": 200000, "poll": 50},
            read("CAP_STATUS", 0x0000_0100, busy_beat, mask=0x0000_018F)]
    ops += reset_reads(reset_beat, traffic=True)
    ops += [read("IRQ_STATUS", beat="end")]
    return {
        "description": "Reset value of every register, slot and bank word after power-on, undefined bits "
                       "ignored on write, and the same values after a reset in mid-traffic that follows "
                       "a kernel load, bank writes, a bank switch, frozen mode, symbol errors, a size "
                       "change and an accepted capture",
        "seed": 301,
        "dac_ready_pct": 100,
        "reset_at_beat": reset_beat,
        "run_after_last": 40000,
        "amplifier": {"delay": 24.3, "gain": 0.8, "phase_deg": 25.0, "noise_db": -55.0},
        "symbols": [
            {"size": 0, "guard": 4, "content": "ofdm"},
            {"size": 0, "guard": 4, "kind": "early_last", "length": 500, "content": "ofdm"},
            {"size": 0, "guard": 4, "kind": "bad_size", "length": 64, "content": "random"},
            {"size": 1, "guard": 4, "content": "ofdm"},
            {"size": 0, "guard": 4, "content": "ofdm", "repeat": 4},
        ],
        "apb": ops,
    }


def access_errors_case():
    """PSLVERR cases of the interface specification, section 6.2, each followed by reads that show no change."""
    ops = []

    # Unmapped and misaligned addresses
    for addr in UNMAPPED:
        ops += [read(addr, err=1), write(addr, 0xFFFF_FFFF, err=1)]
    for name, base in (("CTRL", 0x004), ("STATUS", 0x020), ("KADDR", 0x080), ("SLOT[0]", 0x100),
                       ("CAP_ADDR", 0x260), ("BANK1[0]", 0x600)):
        for offset in (1, 2, 3):
            ops += [read(base + offset, err=1), write(base + offset, 0x0000_0001, err=1)]
    ops += [read("CTRL", RESET_VALUES["CTRL"]), read("STATUS", 0), read("KADDR", 0), read("SLOT[0]", 0),
            read("CAP_ADDR", 0), read("BANK1[0]", identity_word(0))]
    ops += [write(0x085, 0x0000_4000, err=1), read("KADDR", 0), read("STATUS", 0)]

    # Strobes other than all four lanes
    for name, value in (("CTRL", 0x0000_0011), ("IRQ_MASK", 0xFFFF_FFFF), ("SWITCH_TIMEOUT", 0x0000_0100),
                        ("KADDR", 0x0000_0400), ("CAP_ADDR", 0x0000_0010), ("BANK1[5]", 0x0000_1234),
                        ("SLOT[3]", 0x0000_0002)):
        for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
            ops.append(write(name, value, err=1, strb=strb))
    ops += [read("CTRL", RESET_VALUES["CTRL"]), read("IRQ_MASK", 0), read("SWITCH_TIMEOUT", 0x0008_0000),
            read("KADDR", 0), read("CAP_ADDR", 0), read("BANK1[5]", identity_word(5)), read("SLOT[3]", 0)]
    ops += [write("DPD_SWITCH", 1, err=1, strb=0x1), read("DPD_SWITCH", RESET_VALUES["DPD_SWITCH"]),
            write("ADAPT_CTRL", 0x4, err=1, strb=0x3), read("CAP_STATUS", 0),
            write("KDATA", 0x0000_4000, err=1, strb=0x3), read("KADDR", 0), read("STATUS", 0)]

    # Registers with no writable field
    for name in READ_ONLY:
        ops.append(write(name, 0x0000_0005, err=1))
    ops += [read(name, RESET_VALUES[name]) for name in READ_ONLY if name in RESET_VALUES]

    # Values outside a legal range, then both ends of each range
    for name, value in OUT_OF_RANGE + HIGH_BITS:
        ops += [write(name, value, err=1), read(name, RESET_VALUES[name])]
    ops.append(write("KADDR", KADDR_HELD))
    for value in KADDR_OVER:
        ops += [write("KADDR", value, err=1), read("KADDR", KADDR_HELD)]
    ops += [write("KADDR", 0x0000_FFFF), read("KADDR", 0x0000_FFFF), write("KADDR", 0), read("KADDR", 0)]
    for name, value in RANGE_ENDS:
        ops += [write(name, value), read(name, value)]
    ops += [write("CTRL", 0x0000_0006), read("CTRL", 0x0000_0006), write("CTRL", 0x0000_0004),
            read("CTRL", 0x0000_0004), write("SWITCH_TIMEOUT", 0x0008_0000)]

    # CORR_LEN is checked against CAP_LEN when it is written, not later
    ops += [write("CAP_LEN", 1000), write("CORR_LEN", 1000), write("CORR_LEN", 1001, err=1),
            read("CORR_LEN", 1000), write("CAP_LEN", 500), read("CAP_LEN", 500), read("CORR_LEN", 1000),
            write("CORR_LEN", 999, err=1), write("CORR_LEN", 500), read("CORR_LEN", 500),
            write("CAP_LEN", 16384), write("CORR_LEN", 4096)]

    # START only in adaptive mode, and the command register reads zero
    ops += [write("ADAPT_CTRL", 0x1, err=1), write("ADAPT_CTRL", 0x3, err=1), read("ADAPT_STATUS", 0),
            write("CTRL", 0x0000_0005), write("ADAPT_CTRL", 0x1, err=1), read("ADAPT_CTRL", 0),
            write("CTRL", 0x0000_0004), write("TR_CFG", RESET_VALUES["TR_CFG"])]

    # Read-only fields of a writable register are ignored on write
    ops += [write("SLOT[2]", 0x4000_0001), read("SLOT[2]", 0x0000_0001), write("SLOT[2]", 0),
            write("DPD_SWITCH", 0x0003_3130), read("DPD_SWITCH", RESET_VALUES["DPD_SWITCH"])]

    # Sticky status, cleared only by a one, and the interrupt status under
    # the mask, once the early tlast and the invalid code have been seen
    beat = 500 + 64 + 600
    ops += [read("STATUS", 0x0000_0005, beat), write("IRQ_MASK", 0x0000_0004, beat),
            read("IRQ_STATUS", 0x0000_0004, beat), write("STATUS", 0x0000_0004, beat, err=1, strb=0x2),
            read("STATUS", 0x0000_0005, beat), write("STATUS", 0x0000_0001, beat),
            read("STATUS", 0x0000_0004, beat), write("STATUS", 0x0000_0000, beat),
            read("STATUS", 0x0000_0004, beat), write("IRQ_MASK", 0x0000_0001, beat),
            read("IRQ_STATUS", 0, beat), write("IRQ_MASK", 0xFFFF_FFFF, beat),
            read("IRQ_STATUS", 0x0000_0004, beat), write("IRQ_MASK", 0x0000_0000, beat),
            read("IRQ_STATUS", 0, beat)]
    ops += [read("IRQ_STATUS", beat="end")]
    return {
        "description": "Every PSLVERR case of the register interface that needs no traffic: unmapped and "
                       "misaligned addresses, partial strobes, writes to read-only registers, values "
                       "outside and at the ends of each range, CORR_LEN against CAP_LEN, START outside "
                       "adaptive mode, each followed by reads that show no state changed, then W1C "
                       "status clearing and IRQ_STATUS under the mask during traffic",
        "seed": 302,
        "dac_ready_pct": 100,
        "run_after_last": 40000,
        "symbols": [
            {"size": 0, "guard": 4, "kind": "early_last", "length": 500, "content": "ofdm"},
            {"size": 0, "guard": 7, "kind": "bad_guard", "length": 64, "content": "random"},
            {"size": 0, "guard": 4, "content": "ofdm", "repeat": 2},
        ],
        "apb": ops,
    }


def kernel_readback_case():
    """KDATA reads after queued writes, with and without TR sweeps holding the kernel store."""
    words = [((0x0100 * index + 0x1357 * (index % 3)) & 0xFFFF) | (((0x7F00 - 0x0101 * index) & 0xFFFF) << 16)
             for index in range(48)]

    # Idle store: each word read straight after its write, then the run again
    ops = [write("KADDR", 0x8000)]
    for index, word in enumerate(words[:16]):
        ops += [write("KDATA", word), write("KADDR", 0x8000 + index), read("KDATA"), read("KADDR")]
    ops += [write("KADDR", 0x8000)] + [read("KDATA") for _ in range(16)] + [read("KADDR", 0x8010)]

    # Sixteen writes queued back to back across the end of the store, read
    # at once in the same order
    ops.append(write("KADDR", 0xFFF8))
    ops += [write("KDATA", word) for word in words[16:32]]
    ops += [read("KADDR", 0x0008), write("KADDR", 0xFFF8)] + [read("KDATA") for _ in range(16)]
    ops += [read("KADDR", 0x0008), read("KSTATUS", 1)]

    # The same while the first symbol's TR passes hold the store, then
    # words of the kernel in use and of the first run
    beat = 8192 + 100
    ops.append(write("KADDR", 0x4000, beat))
    ops += [write("KDATA", word, beat) for word in words[32:48]]
    ops += [write("KADDR", 0x4000, beat)] + [read("KDATA", beat=beat) for _ in range(16)]
    ops += [read("KADDR", 0x4010, beat), write("KADDR", 0x2005, beat)]
    ops += [read("KDATA", beat=beat) for _ in range(3)] + [read("KADDR", 0x2008, beat)]
    ops += [write("KADDR", 0x8000, beat)] + [read("KDATA", beat=beat) for _ in range(16)]
    ops += [read("BUF_STATE", 0x0000_0003, beat, mask=0x0000_0007)]
    return {
        "description": "KDATA reads return the word at KADDR after every queued write and advance KADDR, "
                       "on an idle kernel store, straight after a burst of queued writes that wraps the "
                       "store, and while the TR passes of an 8K symbol hold the store",
        "seed": 303,
        "dac_ready_pct": 100,
        "run_after_last": 250000,
        "kernels": [{"slot": 3, "base": 8, "size": 3, "reserved": "random1pct", "seed": 5}],
        "tr": {"passes": 32},
        "symbols": [{"size": 3, "guard": 4, "content": "ofdm", "tr_en": 1, "repeat": 3}],
        "apb": ops,
    }


def capture_read_adapt_case():
    """Host reads of the capture memories while an adaptation round and its check run."""
    indices = [(13 * step) % 64 for step in range(16)]
    body = []
    for index in indices:
        body += [{"op": "write", "addr": "CAP_ADDR", "data": index, "expect_err": 0},
                 {"op": "read", "addr": "CAP_X"}, {"op": "read", "addr": "CAP_U"},
                 {"op": "read", "addr": "CAP_Y"}, {"op": "read", "addr": "CAP_ADDR"},
                 {"op": "read", "addr": "CAP_STATUS"}]
    body.append({"op": "idle", "cycles": 300})
    beat = 4096
    ops = [write("CAP_LEN", 64), write("CORR_LEN", 64), write("COARSE_DELAY", 12),
           write("KNOT_MIN_COUNT", 4), write("KNOT_MIN_OCCUPIED", 4), write("NMSE_MARGIN", 0xFFFF),
           write("ADAPT_ROUNDS", 1), write("CTRL", 0x0000_0006),
           {"at_beat": beat, "op": "dump_banks", "tag": "start"},
           write("ADAPT_CTRL", 0x0000_0001, beat),
           {"at_beat": beat, "op": "repeat", "count": 800, "ops": body},
           {"at_beat": beat, "op": "wait_status", "mask": ["ADAPT_DONE"], "timeout": 2000000, "poll": 200},
           {"at_beat": beat, "op": "dump_banks", "tag": "end"},
           {"at_beat": beat, "op": "dump_capture", "tag": "end"}]
    return {
        "description": "CAP_X, CAP_U, CAP_Y and CAP_ADDR read in bursts of 16 indices every 600 cycles "
                       "through a round and its final check at 64 pairs, each read either refused while "
                       "the memories are busy, with CAP_ADDR left alone, or answered with the words of "
                       "the last capture, then the final capture dumped and checked",
        "seed": 304,
        "run_after_last": 40000,
        "amplifier": {"delay": 20.3, "gain": 0.8, "phase_deg": 25.0, "noise_db": -55.0, "saturation": 0.9},
        "observation": {"record": True},
        "symbols": [{"size": 0, "guard": 6, "content": "ofdm", "repeat": 60}],
        "apb": ops,
    }


def coef_word(value):
    """A bank coefficient, 18-bit signed with 16 fraction bits."""
    return round(value * (1 << 16)) & 0x3_FFFF


def capture_least_error_case(per_length=32):
    """Software captures of three lengths with the amplifier delay swept across a sample."""
    # Each capture starts on its own cycle, so the captured samples do not
    # depend on how long the alignment before it took
    beat = 2048
    h_in_1 = complex(-0.0625, 0.0625)
    h_out_1 = complex(-0.0625, 0.0625)
    ops = [{"at_beat": 0, "op": "bank", "bank": 1, "coef": "identity", "expect_err": 0},
           write("BANK1[2]", coef_word(h_in_1.real)), write("BANK1[3]", coef_word(h_in_1.imag)),
           write("BANK1[82]", coef_word(h_out_1.real)), write("BANK1[83]", coef_word(h_out_1.imag)),
           write("CTRL", 0x0000_0001), write("DPD_SWITCH", 0x0000_0001), write("COARSE_DELAY", 4)]
    cycle = 30000
    groups = (
        # pairs, CORR_LEN, cycles apart, first delay
        (64,  64,  6000,  9.0 + 0.17 / per_length),
        (256, 128, 13000, 9.0 + 0.41 / per_length),
        (512, 111, 22000, 9.5 + 0.73 / per_length),
    )
    for cap_len, corr_len, spacing, first_delay in groups:
        ops += [write("CAP_LEN", cap_len, beat), write("CORR_LEN", corr_len, beat)]
        for step in range(per_length):
            delay = first_delay + step / per_length
            ops += [{"at_beat": beat, "at_cycle": cycle, "op": "amplifier", "delay": round(delay, 6)},
                    {"at_beat": beat, "op": "idle", "cycles": 64},
                    write("ADAPT_CTRL", 0x0000_0004, beat),
                    {"at_beat": beat, "op": "wait_status", "mask": ["CAPTURE_DONE", "CAPTURE_REJECT"],
                     "timeout": 100000, "poll": 50},
                    {"at_beat": beat, "op": "dump_capture", "tag": f"p{cap_len}_{step:02d}"}]
            cycle += spacing
    symbols = cycle // SYMBOL_CYCLES_1K + 4
    return {
        "description": "Software captures in frozen mode of a bank near identity with second taps of "
                       "1/16 in each part, on 1K QPSK symbols over 27/32 of the carriers at 0.15 rms, "
                       f"{per_length} each of 64 pairs with CORR_LEN 64, 256 with 128 and 512 with 111, "
                       "the amplifier delay stepped across one sample between captures, each capture "
                       "read back and its fractional delay held to the delay of least error",
        "seed": 305,
        "run_after_last": 20000,
        "amplifier": {"delay": 9.0, "gain": 0.8, "phase_deg": 25.0, "noise_db": -55.0,
                      "reference_rms": 0.12},
        "observation": {"record": True},
        "symbols": [{"size": 0, "guard": 4, "content": {"type": "ofdm", "occupied": 0.84375, "rms": 0.15,
                                                         "qam": 4}, "repeat": symbols}],
        "apb": ops,
    }


CASES = {
    "capture_least_error": capture_least_error_case,
    "reg_reset_values": reset_values_case,
    "reg_access_errors": access_errors_case,
    "reg_kernel_readback": kernel_readback_case,
    "capture_read_adapt": capture_read_adapt_case,
}


def item_text(item, indent):
    """One operation or symbol a line, with the operations of a repeat below it."""
    if "ops" not in item:
        return " " * indent + json.dumps(item, separators=(", ", ": "))
    head = {key: value for key, value in item.items() if key != "ops"}
    inner = ",\n".join(item_text(op, indent + 2) for op in item["ops"])
    text = json.dumps(head, separators=(", ", ": "))[:-1]
    return f'{" " * indent}{text}, "ops": [\n{inner}\n{" " * indent}]}}'


def case_text(case):
    lines = []
    for key, value in case.items():
        if isinstance(value, list):
            items = ",\n".join(item_text(item, 4) for item in value)
            lines.append(f'  "{key}": [\n{items}\n  ]')
        else:
            lines.append(f'  "{key}": {json.dumps(value, separators=(", ", ": "))}')
    return "{\n" + ",\n".join(lines) + "\n}\n"


def main(argv):
    names = argv[1:] or list(CASES)
    for name in names:
        if name not in CASES:
            print(f"unknown case {name}, expected one of {', '.join(CASES)}", file=sys.stderr)
            return 2
        path = HERE / f"{name}.json"
        case = CASES[name]()
        case["description"] += f". Written by {Path(__file__).name}"
        text = case_text(case)
        if json.loads(text) != case:
            raise ValueError(f"{name}: case text does not read back")
        path.write_text(text)
        print(f"wrote {path.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
