#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : test case to testbench vector files
# =============================================================================
"""Turn a top-level test case into the files the testbench reads.

Usage: gen_vectors.py CASE.json RUN_DIR [--gate]

Test case (dv/tests/cases/NAME.json)
------------------------------------
``seed``
    Seed of every random choice in the case.
``symbols``
    List of symbols, each with ``size``, ``guard``, ``type`` and ``tr_en``
    (sideband codes), ``kind`` and ``content``, and optionally ``repeat``.
    ``kind`` is ``normal`` (N beats), ``early_last`` (``length`` beats),
    ``late_last`` (N + ``extra`` beats), ``bad_size`` or ``bad_guard``
    (``length`` beats, default 1024, with size code 6 or guard code 7 unless
    the codes given are already invalid). N is taken from ``FRAME`` when
    ``CTRL.SB_OVERRIDE`` is set at the first beat.
    ``content`` is ``"ofdm"``, ``"random"``, ``"ramp"``, ``"tone"`` or
    ``"multitone"``, or an object with ``type`` and its parameters (ofdm:
    ``occupied``, ``rms``, ``qam``, ``spacing`` of the carriers in use and
    ``same`` for the same data in every symbol; random: ``amplitude``; ramp:
    ``start``; tone: ``bin`` and ``rms``, the magnitude of a constant-envelope
    tone; multitone: ``period`` in samples, ``bins``, the tones in cycles per
    period with negative frequencies below zero, and ``rms``, each tone at the
    same amplitude with the phase pi i^2 / M of the i-th of M tones). Any
    content may also take ``peak_at``
    (rotate the symbol circularly so that its largest sample lands on that
    index), ``peak_value`` (replace the largest sample by the given I and Q
    codes) and ``copy_peak_to`` (copy the largest sample to that index too).
    Pacing: ``gap_cycles_mean`` (mean idle cycles before each beat),
    ``"pace": "realtime"`` (one beat per 8 cycles) and ``gap_before`` (extra
    idle cycles before the first beat). Each may also be given at the top of
    the case as the default for every symbol.
``apb``
    List of operations, run in list order by the one APB master. Each starts
    once beat ``at_beat`` is due (a beat index as numbered in beats.txt, or
    ``"end"``) and, if given, once the cycle count reaches ``at_cycle``.
    ``op`` is one of the following.

    * ``write``, ``read``: ``addr`` (number or register name such as
      ``CTRL``, ``SLOT[3]``, ``BANK1[16]``), ``data`` (value to write, or
      the expected read value) and ``expect_err`` (0, 1, null for "decided
      by the checker" or ``"any"`` for unchecked). A ``STATUS`` write may
      give ``data`` as a list of bit names. A write may give ``strb``
      (default 0xF, and any other pattern is refused), and a read ``mask``,
      the bits of ``data`` that are compared.
    * ``bank``: writes all 97 words of bank ``bank`` with ``coef`` set to
      ``"identity"``, ``"random"`` (optional ``spread``) or a list of 97
      words.
    * ``kernel``: a kernel load as under ``kernels``.
    * ``wait_status``: polls ``STATUS`` every ``poll`` cycles (default 200)
      until ``STATUS & mask`` is non-zero, then writes the bits seen to clear
      them. ``mask`` is a number or a list of bit names (``ROUND_DONE``,
      ``CAPTURE_DONE`` and so on). No bit within ``timeout`` cycles (default
      4,000,000) fails the test.
    * ``wait_register``: polls ``addr`` every ``poll`` cycles until the
      value under ``mask`` equals ``value``, with the same ``timeout``. On
      ``STATUS`` the mask and value may be lists of bit names.
    * ``poll_write``: polls like ``wait_register``, keeps reading for
      ``hold`` cycles after the first match (default 0) with every read
      matching, then writes ``write_data`` to ``write_addr`` at once. A read
      that no longer matches fails the test.
    * ``dump_capture``: reads the capture results and memories into
      ``capture_<tag>.txt``.
    * ``dump_banks``: reads both banks, ``DPD_SWITCH``, ``ADAPT_STATUS`` and
      ``CNT_SWITCH`` into ``banks_<tag>.txt``.
    * ``obs_gap``, ``dac_stall``: hold ``i_obs_tvalid`` or ``i_dac_tready``
      low for ``length`` cycles, starting ``delay`` cycles (at least 2) after
      the operation runs. The APB master goes on at once.
    * ``idle``: the APB master waits ``cycles`` cycles.
    * ``amplifier``: changes amplifier settings at once (``saturation``,
      ``smoothness``, ``am_pm_deg``, ``delay``, ``gain``, ``phase_deg``,
      ``noise_db``, ``reference_rms``, ``cubic``), or with ``record`` set to
      a cycle count writes the amplifier output before the observation
      noise into ``amp.txt`` for that many cycles.
    * ``repeat``: runs the operations in ``ops`` ``count`` times. A tag in
      round r gets the suffix ``_r``.

    Reads, writes, bank writes and kernel loads ahead of the first reactive
    or ``at_cycle`` operation are synchronous. The source presents beat k
    only after every synchronous operation due at beat k has completed, so
    they may set fields that symbols sample. Every later operation runs
    while the source streams on, and must leave those fields (``CTRL``
    bits 2 and 3, ``FRAME``, ``TR_CFG``, ``TR_CLIP``, the kernel registers)
    unchanged.
``amplifier``
    Settings of the testbench amplifier: ``saturation``, ``smoothness``
    (or ``knee``), ``am_pm_deg``, ``delay`` (cycles from the DAC to the
    output, with a fraction), ``gain``, ``phase_deg``, ``noise_db``
    (observation noise relative to ``reference_rms``), ``reference_rms``,
    ``seed``, ``cubic`` (when non-zero the compression is u (1 - cubic
    abs(u)^2) with no AM/PM), and ``in_taps`` and ``out_taps`` (three
    [re, im] pairs each).
``observation``
    Observation receiver: ``gap_pct`` (random valid-low cycles in percent),
    ``full_scale`` (the amplifier amplitude that maps to code 32768) and
    ``record`` (write obs.txt).
``kernels``
    Kernel loads, each with ``slot``, ``base`` (units of 1024 samples),
    ``size`` (size code), ``reserved`` (``"random1pct"``, ``"random"`` with
    ``fraction``, or a list of carrier indices), ``seed`` and optionally
    ``occupied`` (the active band of the random choice, default 0.8),
    ``at_beat`` (default 0), ``valid`` (set ``VALID`` after the load, default
    true) and ``expect_err`` (PSLVERR of every ``KDATA`` write, default
    decided from the slots known valid). A load writes ``KADDR``, the N
    samples through ``KDATA``, reads ``KADDR`` back, sets ``BASE`` and
    ``VALID`` in ``SLOT[slot]`` and reads the slot back. The same entry may
    stand in ``apb`` as ``op`` ``kernel``, in file order with the others.
    An ofdm symbol whose slot holds a loaded kernel at its first beat leaves
    that kernel's reserved tones at zero.
``tr``
    TR settings of a symbol, ``passes``, ``reserve``, ``step_gain`` and
    ``clip``, as a default at the top of the case or per symbol. A setting
    that differs from the register is written at the symbol's first beat.
``tr_targets``
    When true, the checker also holds the TR results to the accuracy and
    PAPR targets of the requirements.
``band_figures``
    When true, the checker also measures the interpolator's passband ripple
    and image attenuation at every tone of the DAC stream between the
    markers of the second and the last symbol, which must carry a periodic
    signal with no zero slot between them.
``check_capture_time``
    When true, the checker also holds the end of every capture, as seen by
    the STATUS wait that follows it, to the cycle counts of the adaptation
    specification.
``stop_exit_bound``
    Cycles after each ``STOP`` write within which the ADAPT_STATUS reads
    that follow it must show ``BUSY`` zero.
``banks_unchanged``
    Pairs of ``dump_banks`` tags whose two banks, bank in use and
    ``CNT_SWITCH`` must be equal.
``dac_ready_pct``, ``run_after_last``, ``reset_at_beat``, ``reset_cycles``, ``end_reads``
    DAC ready probability in percent, cycles to run after the last beat, an
    optional reset before that beat (a symbol that it cuts is abandoned and
    the next symbol starts at that beat, and the operations of that beat
    start in the first cycle after the reset), the reset length, and whether
    the standard end-of-run reads of counters and status are appended
    (default true). A reset waits for the APB transfer in flight.
``dac_reset_low``
    Cycles after the end of every reset in which the DAC holds
    ``i_dac_tready`` low. It is also held low in the reset itself. Default 0.
``record_adapt``
    When true, the testbench logs the sequencer's steps and events, every
    capture result and the capture taps and observation words of every
    capture into ``adapt.txt``.

Run folder, written here
------------------------
``beats.txt``
    ``gap tdata_hex8 tlast tuser_hex3`` per beat. ``gap`` is the idle cycles
    before the beat is presented. ``tlast`` is 0 (none), 1 (tlast, closing
    beat), 2 (closing beat N without tlast, drive tlast low) or 3 (tlast that
    ends discarded beats). Drive ``i_in_tlast`` with bit 0 of the field and
    log ``inlast`` for fields 1 and 2.
``apb.txt``
    ``index at_beat at_cycle sync KIND fields``, with at_cycle -1 for none
    and sync 1 for an operation the source waits for. KIND and fields are
    ``W|R addr_hex data_hex8 expect_err strobe_hex`` (expect_err 0, 1 or
    ``-``), ``WAIT mask_hex8 timeout poll``,
    ``WAITREG addr_hex mask_hex8 value_hex8 timeout poll``,
    ``POLLW addr_hex mask_hex8 value_hex8 timeout poll hold waddr_hex wdata_hex8``, ``DUMPCAP tag``,
    ``DUMPBANKS tag``, ``OBSGAP delay length``, ``DACSTALL delay length``,
    ``IDLE cycles 0`` and ``AMP setting value``. Operations with at_beat
    equal to the number of beats run after ``run_after_last`` cycles.
``config.txt``
    ``key value`` lines: seed, dac_ready_pct, run_after_last,
    watchdog_cycles, reset_at_beat (-1 for none), reset_cycles,
    dac_reset_low, record_adapt, and the
    amplifier (``amp_*``, ``obs_noise_db``, ``obs_reference_rms``) and
    observation (``obs_gap_pct``, ``obs_full_scale``, ``record_obs``)
    settings that the case gives.
``expected.json``
    Symbol and APB digest for the checker.

With ``--gate`` the run folder also gets the files of the gate-level bench
(tdv_tb_gate_top.sv), which compares as it runs. They exist only for a case
whose register writes all come before its first beat, with no reactive
operation, no reset in traffic and no TR pass that can meet its deadline.

``gate_dac.txt``
    ``tdata_hex8 marker`` per DAC sample of the model, with the symbols
    drained back to back. Every sample before the first line and after the
    last is zero.
``gate_config.txt``
    ``key value`` lines: ``first_marker`` (line of the first marker in
    gate_dac.txt), ``samples`` (lines in gate_dac.txt), ``reserve`` (TR
    reserve of the first symbol in enabled cycles), ``late_slots`` (slots
    the first symbol may start after its scheduled one), and ``fill_delay``
    and ``tx_latency`` (D_F and L_TX of the architecture specification).
``gate_reads.txt``
    ``value_hex8 mask_hex8`` per apb.txt line, the expected read data under
    the mask. The mask is zero for writes and for reads that only the
    checker can judge.

Run folder, written by the testbench
------------------------------------
``dac.txt``
    ``tdata_hex8 marker cycle`` per DAC transfer, and a line ``reset`` at
    each reset. The line number within a reset segment is the time base
    value of the enabled cycle that wrote the sample into the output buffer.
``obs.txt``
    ``cycle valid tdata_hex8`` for every cycle in which ``o_obs_tready`` is
    high, when the case records the observation stream.
``adapt.txt``
    Sequencer log of a case with ``record_adapt``: ``step``, ``event``,
    ``switch``, ``start``, ``tap`` and ``done`` lines, each with its cycle
    (``tdv_tb_adapt_monitor.sv`` gives the fields).
``events.txt``
    ``inlast <cycle> <transfers>`` per accepted closing beat,
    ``marker <cycle> <transfers>`` per DAC marker transfer,
    ``dac_run <cycle>`` for the cycle that ends with the first rising edge
    with ``i_rst_n`` high after every reset,
    ``apb <cycle> R|W addr_hex data_hex8 pslverr`` per completed transfer
    (data is the read data for reads), ``reset <cycle>`` at each reset,
    ``op <cycle> <index> begin|end`` around every reactive operation (the
    transfers between belong to it), ``status <cycle> <index> <status_hex8>
    <seen_hex8>`` or ``status <cycle> <index> timeout <mask_hex8>`` per
    status wait, ``regwait <cycle> <index> <value_hex8>`` (or ``timeout``)
    per register wait, ``amp <cycle> <setting> <value>`` per amplifier
    change, and ``obs_gap <first_cycle> <length>`` and
    ``dac_stall <first_cycle> <length>`` per scheduled gap or stall, and
    ``irq <cycle> <level>`` per change of ``o_irq`` outside reset.
    The cycle counts clocks from the start and is the same count in every
    file. The transfer count is that of the DAC since the last reset.
``capture_<tag>.txt``
    ``begin <cycle>``, then ``reg NAME value`` for ``CAP_STATUS``,
    ``ALIGN``, ``GAIN``, ``ERR_LO``, ``ERR_HI``, ``PWR_LO``, ``PWR_HI``,
    ``CAP_LEN``, ``CORR_LEN``, ``COARSE_DELAY``, ``CLIP_LIMIT`` and
    ``DPD_SWITCH``, the line ``write CAP_ADDR 00000000 pslverr``, then
    ``row k x u y`` for k from 0 to ``CAP_LEN`` + 71 and ``end <cycle>``.
    x and u are the ``CAP_X`` and ``CAP_U`` words at index k (``-`` from
    ``CAP_LEN`` on) and y the ``CAP_Y`` word, which is y_c(k - 4). A value
    is a hex word or ``err`` for a read with PSLVERR.
``banks_<tag>.txt``
    ``begin <cycle>``, ``reg DPD_SWITCH value``, ``bank b i value`` for the
    97 words of each bank, ``reg DPD_SWITCH_END``, ``reg ADAPT_STATUS`` and
    ``reg CNT_SWITCH`` values, and ``end <cycle>``.

The testbench records and does not judge. check_top.py compares.
"""

import json
import os
import sys

import numpy as np

import check_top
import tdv_model as model

# =============================================================================
# Constants
# =============================================================================

GUARD_NUMERATOR = (2, 8, 16, 19, 32, 38, 64)
REALTIME_GAP = 7
DEFAULT_BAD_LENGTH = 1024

END_READS = (
    "TIMESTAMP",
    "STATUS",
    "CNT_SYM_IN",
    "CNT_SYM_OUT",
    "CNT_EARLY_LAST",
    "CNT_LATE_BEATS",
    "CNT_BAD_CODE",
    "CNT_UNDERFLOW",
    "CNT_SWITCH",
    "DPD_SWITCH",
    "CTRL",
)

TR_END_READS = (
    "TR_STAT0",
    "TR_STAT1",
    "KSTATUS",
)

CTRL_TR_EN = 1 << 2
CTRL_SB_OVERRIDE = 1 << 3
SLOT_VALID = 1 << 31
SLOT_BASE_MASK = 0x3F
STORE_SAMPLES = 1 << 16
KERNEL_UNIT = 1024

# Reads between a VALID write and the read that checks it, long enough for a
# full kernel write queue to drain while TR holds the store.
SLOT_SETTLE_READS = 48

# Sort keys of generated operations within a beat
KERNEL_ORDER_BASE = -(1 << 20)
TR_ORDER_BASE = 1 << 30
REPEAT_ORDER_STEP = 1e-4

STATUS_BITS = {
    "IN_EARLY_LAST": 0, "IN_LATE_LAST": 1, "IN_BAD_CODE": 2, "UNDERFLOW": 3,
    "SIZE_CHANGE": 4, "SWITCH_DONE": 5, "SWITCH_TIMEOUT": 6, "KERNEL_INVALID": 7,
    "TR_DEADLINE": 8, "KERNEL_REFUSED": 9, "CAPTURE_DONE": 16, "CAPTURE_REJECT": 17,
    "KNOT_REJECT": 18, "SOLVER_REJECT": 19, "ROUND_DONE": 20, "ROLLBACK": 21,
    "ADAPT_DONE": 22, "CHECK_FAILED": 23, "ADAPT_TIMEOUT": 24,
}

# Reactive operations and their apb.txt keywords
REACTIVE_OPS = {
    "wait_status": "WAIT",
    "wait_register": "WAITREG",
    "poll_write": "POLLW",
    "dump_capture": "DUMPCAP",
    "dump_banks": "DUMPBANKS",
    "obs_gap": "OBSGAP",
    "dac_stall": "DACSTALL",
    "idle": "IDLE",
    "amplifier": "AMP",
}
AMPLIFIER_LIVE = ("saturation", "smoothness", "knee", "am_pm_deg", "delay", "gain", "phase_deg",
                  "noise_db", "reference_rms", "cubic", "record")
WAIT_TIMEOUT = 4_000_000
WAIT_POLL = 200
SCHEDULE_DELAY_MIN = 2

# Cycles of one dump, used for the watchdog (full capture, five cycles a read)
DUMP_CAPTURE_CYCLES = 5 * (3 * 16384 + 72) + 200
DUMP_BANKS_CYCLES = 4 * 200

# Amplifier and observation settings and their config keys
AMPLIFIER_KEYS = {
    "saturation": "amp_saturation",
    "smoothness": "amp_smoothness",
    "knee": "amp_smoothness",
    "am_pm_deg": "amp_am_pm_deg",
    "delay": "amp_delay",
    "gain": "amp_gain",
    "phase_deg": "amp_phase_deg",
    "noise_db": "obs_noise_db",
    "reference_rms": "obs_reference_rms",
    "seed": "amp_seed",
    "cubic": "amp_cubic",
    "in_taps": "amp_in_taps",
    "out_taps": "amp_out_taps",
}
OBSERVATION_KEYS = {
    "gap_pct": "obs_gap_pct",
    "full_scale": "obs_full_scale",
    "record": "record_obs",
}

# Fields sampled by symbols, which a write must not change once the
# operations no longer hold the stream
SYMBOL_FIELDS = {"CTRL": CTRL_TR_EN | CTRL_SB_OVERRIDE, "FRAME": 0x77, "TR_CFG": 0xFFFF1F3F,
                 "TR_CLIP": 0xFFFF}


def status_mask(value):
    """STATUS mask from a number or a list of bit names."""
    if isinstance(value, (list, tuple)):
        return sum(1 << STATUS_BITS[name.upper()] for name in value)
    if isinstance(value, str) and value.upper() in STATUS_BITS:
        return 1 << STATUS_BITS[value.upper()]
    return parse_int(value)


def register_value(addr, value):
    """A number, or on STATUS a list of bit names."""
    if model.register_name(addr) == "STATUS" and isinstance(value, list):
        return status_mask(value)
    return parse_int(value)


def fft_points(size_code):
    return 1024 << size_code


def guard_points(size_code, guard_code):
    return (fft_points(size_code) * GUARD_NUMERATOR[guard_code]) >> 8


def code_valid(size_code, guard_code):
    return size_code <= 5 and guard_code <= 6


def parse_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


# =============================================================================
# APB operations
# =============================================================================

def expand_apb(case, rng, kernels):
    """Normalize the case's operations into single transfers and reactive steps.

    Kernel loads are appended to ``kernels`` as they are found.
    """
    operations = []
    for index, entry in enumerate(case.get("kernels", [])):
        at_beat = int(entry.get("at_beat", 0))
        operations.extend(_kernel_ops(entry, at_beat, KERNEL_ORDER_BASE + index, kernels))
    for order, entry in enumerate(case.get("apb", [])):
        operations.extend(_expand_entry(entry, order, rng, kernels, None, ""))
    return operations


def _expand_entry(entry, order, rng, kernels, inherited_beat, suffix):
    at_cycle = entry.get("at_cycle")
    default_beat = 0 if at_cycle is not None else "end"
    at_beat = entry.get("at_beat", default_beat if inherited_beat is None else inherited_beat)
    at_beat = at_beat if at_beat == "end" else int(at_beat)
    op = entry["op"].lower()
    if op == "repeat":
        operations = []
        step = 0
        for round_index in range(int(entry.get("count", 1))):
            for inner in entry["ops"]:
                step += 1
                operations.extend(_expand_entry(inner, order + step * REPEAT_ORDER_STEP, rng, kernels,
                                                at_beat, f"{suffix}_{round_index}"))
        return operations
    if op == "bank":
        return _bank_writes(entry, at_beat, rng, order)
    if op == "kernel":
        return _kernel_ops(entry, at_beat, order, kernels)
    if op == "amplifier":
        operations = []
        for step, (key, value) in enumerate(sorted(entry.items())):
            if key in ("op", "at_beat", "at_cycle"):
                continue
            if key not in AMPLIFIER_LIVE:
                raise ValueError(f"amplifier setting {key} cannot change in mid-run")
            operations.append({
                "at_beat": at_beat, "at_cycle": None if at_cycle is None else int(at_cycle),
                "kind": op, "write": None, "addr": None, "data": None, "expect_err": None,
                "order": order + step * REPEAT_ORDER_STEP, "key": key, "value": float(value),
            })
        return operations
    if op in REACTIVE_OPS:
        operation = {
            "at_beat": at_beat,
            "at_cycle": None if at_cycle is None else int(at_cycle),
            "kind": op,
            "write": None,
            "addr": None,
            "data": None,
            "expect_err": None,
            "order": order,
        }
        if op == "wait_status":
            operation["mask"] = status_mask(entry["mask"])
            operation["timeout"] = int(entry.get("timeout", WAIT_TIMEOUT))
            operation["poll"] = int(entry.get("poll", WAIT_POLL))
        elif op in ("wait_register", "poll_write"):
            addr = entry["addr"]
            operation["addr"] = model.register_address(addr) if isinstance(addr, str) else parse_int(addr)
            operation["mask"] = register_value(operation["addr"], entry.get("mask", 0xFFFFFFFF))
            operation["value"] = register_value(operation["addr"], entry["value"])
            operation["timeout"] = int(entry.get("timeout", WAIT_TIMEOUT))
            operation["poll"] = int(entry.get("poll", WAIT_POLL))
            if op == "poll_write":
                target = entry["write_addr"]
                operation["hold"] = int(entry.get("hold", 0))
                operation["write_addr"] = (model.register_address(target) if isinstance(target, str)
                                           else parse_int(target))
                operation["write_data"] = parse_int(entry["write_data"]) & 0xFFFFFFFF
                target_name = model.register_name(operation["write_addr"]) or ""
                if target_name in SYMBOL_FIELDS or target_name in ("KADDR", "KDATA") or \
                        target_name.startswith(("SLOT[", "BANK")):
                    raise ValueError(f"poll_write cannot write {target_name}, which the checker "
                                     f"models from plain writes")
        elif op in ("dump_capture", "dump_banks"):
            operation["tag"] = str(entry.get("tag", "dump")) + suffix
        elif op in ("obs_gap", "dac_stall"):
            operation["delay"] = max(SCHEDULE_DELAY_MIN, int(entry.get("delay", SCHEDULE_DELAY_MIN)))
            operation["length"] = int(entry.get("length", 1))
        else:
            operation["cycles"] = int(entry["cycles"])
        return [operation]
    addr = entry["addr"]
    addr = model.register_address(addr) if isinstance(addr, str) and not addr[:1].isdigit() else parse_int(addr)
    data = entry.get("data")
    expect_err = entry.get("expect_err")
    if op == "write" and model.register_name(addr) == "STATUS" and isinstance(data, (list, str)):
        data = status_mask(data)
    operation = {
        "at_beat": at_beat,
        "at_cycle": None if at_cycle is None else int(at_cycle),
        "kind": op,
        "write": op == "write",
        "addr": addr,
        "data": None if data is None else parse_int(data) & 0xFFFFFFFF,
        "expect_err": "any" if expect_err == "any" else None if expect_err is None else bool(expect_err),
        "order": order,
    }

    # Any strobe pattern but all four lanes is refused
    if op == "write" and "strb" in entry:
        operation["strb"] = parse_int(entry["strb"]) & 0xF
        if operation["strb"] != 0xF and operation["expect_err"] is None:
            operation["expect_err"] = True
    if op == "read" and "mask" in entry:
        operation["read_mask"] = parse_int(entry["mask"]) & 0xFFFFFFFF
    return [operation]


def _bank_writes(entry, at_beat, rng, order):
    coef = entry.get("coef", "identity")
    if coef == "identity":
        words = model.DpdBank.identity().to_words()
    elif coef == "random":
        spread = float(entry.get("spread", 0.1))
        words = model.DpdBank.random(rng, tap_spread=spread, knot_spread=spread).to_words()
    else:
        words = [parse_int(word) for word in coef]
    base = model.BANK_WINDOW_BASE + model.BANK_WINDOW_STRIDE * int(entry["bank"])
    expect_err = entry.get("expect_err")
    return [{
        "at_beat": at_beat,
        "write": True,
        "addr": base + 4 * index,
        "data": word,
        "expect_err": None if expect_err is None else bool(expect_err),
        "order": order,
    } for index, word in enumerate(words)]


def kernel_tones(entry):
    """Reserved tones of a kernel entry."""
    n = fft_points(int(entry["size"]))
    reserved = entry.get("reserved", "random1pct")
    if isinstance(reserved, str):
        fraction = 0.01 if reserved == "random1pct" else float(entry.get("fraction", 0.01))
        if reserved not in ("random1pct", "random"):
            raise ValueError(f"unknown reserved set {reserved}")
        rng = np.random.default_rng(int(entry.get("seed", 1)))
        carriers = model.ofdm_carriers(n, float(entry.get("occupied", 0.8)))
        return [int(tone) for tone in model.reserved_tones(rng, carriers, fraction)]
    return sorted(int(tone) % n for tone in reserved)


def _kernel_ops(entry, at_beat, order, kernels):
    slot = int(entry["slot"])
    base = int(entry["base"])
    size = int(entry["size"])
    if not 0 <= slot < model.NUM_SLOTS or slot % 6 != size:
        raise ValueError(f"kernel of size code {size} cannot serve slot {slot}")
    if not 0 <= base <= SLOT_BASE_MASK:
        raise ValueError("kernel base outside 0 to 63")
    n = fft_points(size)
    tones = kernel_tones(entry)
    kernel_id = len(kernels)
    kernels.append({"id": kernel_id, "slot": slot, "base": base, "size": size, "reserved": tones})
    codes_i, codes_q = model.tr_kernel(n, tones)
    expect_err = entry.get("expect_err")

    def op(write, name, data=None, err=False, **extra):
        operation = {
            "at_beat": at_beat,
            "write": write,
            "addr": model.register_address(name),
            "data": data,
            "expect_err": err,
            "order": order,
        }
        operation.update(extra)
        return operation

    operations = [op(True, "KADDR", base * KERNEL_UNIT)]
    for index in range(n):
        err = None if expect_err is None else bool(expect_err)
        operations.append(op(True, "KDATA", model.pack_sample(codes_i[index], codes_q[index]), err,
                             kernel=kernel_id, sample=index))
    operations.append(op(False, "KADDR", None, kernel_readback=True))
    if entry.get("valid", True):
        operations.append(op(True, f"SLOT[{slot}]", base | SLOT_VALID, None))
        operations.extend(op(False, "KSTATUS") for _ in range(SLOT_SETTLE_READS))
        operations.append(op(False, f"SLOT[{slot}]", base | SLOT_VALID))
    return operations


def _operation_key(operation):
    at_beat = operation["at_beat"]
    return (float("inf") if at_beat == "end" else int(at_beat), operation["order"])


# =============================================================================
# Symbol content
# =============================================================================

def content_occupied(spec):
    """Occupied fraction of ofdm content, None for other content."""
    if isinstance(spec, str):
        return 0.8 if spec == "ofdm" else None
    if "type" not in spec and len(spec) == 1:
        kind, params = next(iter(spec.items()))
        spec = dict(params or {}, type=kind)
    if spec.get("type", "ofdm") != "ofdm":
        return None
    return float(spec.get("occupied", 0.8))


def multitone(length, period, bins, rms):
    """Equal tones at whole cycles per period, with low-crest phases, as codes."""
    count = len(bins)
    if not count:
        raise ValueError("a multitone has at least one tone")
    index = np.arange(period)
    phases = np.pi * np.arange(count) ** 2 / count
    wave = np.zeros(period, dtype=np.complex128)
    for tone, phase in zip(bins, phases):
        wave += np.exp(1j * (2.0 * np.pi * int(tone) * index / period + phase))
    wave *= rms / np.sqrt(np.mean(np.abs(wave) ** 2)) * (1 << model.SAMPLE_FRAC)
    wave = np.resize(wave, length)
    codes_i = model.sat(np.round(wave.real).astype(np.int64), model.SAMPLE_W)
    codes_q = model.sat(np.round(wave.imag).astype(np.int64), model.SAMPLE_W)
    return codes_i, codes_q


def content_samples(spec, seed, index, n_points, n_beats, reserved=None):
    """Samples for the beats of one symbol."""
    if isinstance(spec, str):
        spec = {"type": spec}
    elif "type" not in spec and len(spec) == 1:
        kind, params = next(iter(spec.items()))
        spec = dict(params or {}, type=kind)
    rng = np.random.default_rng([seed, index])
    length = max(n_points, n_beats)
    kind = spec.get("type", "ofdm")
    if kind == "ofdm":
        # A spacing of S uses every S-th carrier, so the symbol repeats every
        # N / S samples, and with S = N / G the guard continues the waveform.
        # Symbols marked same also carry the same data, so the whole stream is
        # periodic and has no step at a symbol boundary.
        spacing = int(spec.get("spacing", 1))
        if spacing < 1 or n_points % spacing or (spacing > 1 and reserved is not None):
            raise ValueError(f"ofdm spacing {spacing} for N {n_points} or with reserved tones")
        if spec.get("same", False):
            rng = np.random.default_rng([seed])
        codes_i, codes_q, _ = model.ofdm_symbol(
            rng, n_points // spacing, float(spec.get("occupied", 0.8)),
            float(spec.get("rms", 0.25)), int(spec.get("qam", 64)), reserved)
        codes_i = np.tile(codes_i, spacing)
        codes_q = np.tile(codes_q, spacing)
        if length > n_points:
            tail_i, tail_q = model.random_symbol(rng, length - n_points, 0.25)
            codes_i = np.concatenate([codes_i, tail_i])
            codes_q = np.concatenate([codes_q, tail_q])
    elif kind == "random":
        codes_i, codes_q = model.random_symbol(rng, length, float(spec.get("amplitude", 1.0)))
    elif kind == "ramp":
        codes_i, codes_q = model.ramp_symbol(length, int(spec.get("start", 0)))
    elif kind == "tone":
        # Constant envelope at one FFT bin
        phase = 2.0 * np.pi * int(spec.get("bin", 1)) * np.arange(length) / n_points
        scale = float(spec.get("rms", 0.25)) * (1 << model.SAMPLE_FRAC)
        codes_i = np.clip(np.round(scale * np.cos(phase)), -32768, 32767).astype(np.int64)
        codes_q = np.clip(np.round(scale * np.sin(phase)), -32768, 32767).astype(np.int64)
    elif kind == "multitone":
        period = int(spec.get("period", n_points))
        if period < 1 or n_points % period:
            raise ValueError(f"multitone period {period} does not divide N {n_points}")
        codes_i, codes_q = multitone(length, period, spec["bins"], float(spec.get("rms", 0.25)))
    else:
        raise ValueError(f"unknown content {kind}")

    # Peak placement
    if "peak_at" in spec or "copy_peak_to" in spec or "peak_value" in spec:
        power = codes_i[:n_points] ** 2 + codes_q[:n_points] ** 2
        peak = int(np.argmax(power))
        if "peak_at" in spec:
            shift = int(spec["peak_at"]) - peak
            codes_i[:n_points] = np.roll(codes_i[:n_points], shift)
            codes_q[:n_points] = np.roll(codes_q[:n_points], shift)
            peak = int(spec["peak_at"]) % n_points
        if "peak_value" in spec:
            codes_i[peak], codes_q[peak] = (int(value) for value in spec["peak_value"])
        if "copy_peak_to" in spec:
            target = int(spec["copy_peak_to"]) % n_points
            codes_i[target], codes_q[target] = codes_i[peak], codes_q[peak]
    return codes_i[:n_beats], codes_q[:n_beats]


# =============================================================================
# Generation
# =============================================================================

class Generator:

    def __init__(self, case, name):
        self.case = case
        self.name = name
        self.seed = int(case.get("seed", 1))
        self.rng = np.random.default_rng(self.seed)
        self.kernels = []
        self.operations = expand_apb(case, self.rng, self.kernels)
        self.reset_line = case.get("reset_at_beat")
        self.reset_line = -1 if self.reset_line is None else int(self.reset_line)
        self.beats = []
        self.symbols = []
        self.epoch = 0
        self.operations.sort(key=_operation_key)
        self.next_operation = 0
        self.registers = self._reset_registers()
        self.tr_writes = 0
        self.store_owner = np.full(STORE_SAMPLES, -1, dtype=np.int64)
        self._reset_kernel_state()

    @staticmethod
    def _reset_registers():
        return {name: model.REGISTERS[name][2] for name in ("CTRL", "FRAME", "TR_CFG", "TR_CLIP")}

    # Kernel store and slots, as far as the case decides them
    def _reset_kernel_state(self):
        self.slot_base = [0] * model.NUM_SLOTS
        self.slot_valid = [False] * model.NUM_SLOTS
        self.kernel_addr = 0

    def _slot_range(self, slot):
        start = self.slot_base[slot] * KERNEL_UNIT
        return start, fft_points(slot % 6)

    def _address_locked(self, address):
        for slot in range(model.NUM_SLOTS):
            if not self.slot_valid[slot]:
                continue
            start, length = self._slot_range(slot)
            if (address - start) % STORE_SAMPLES < length:
                return True
        return False

    def _kernel_write(self, operation, name):
        if name == "KADDR":
            if not operation["write"]:
                if operation.get("kernel_readback"):
                    operation["data"] = self.kernel_addr
                return
            if not operation["expect_err"] and not model.static_write_error(operation["addr"], operation["data"]):
                self.kernel_addr = operation["data"] & 0xFFFF
            return
        if name == "KDATA":
            # A partial strobe is refused before the slot check and sets no status
            if operation.get("strb", 0xF) != 0xF:
                return
            if not operation["write"]:
                if not operation["expect_err"] and not operation["addr"] & 3:
                    self.kernel_addr = (self.kernel_addr + 1) % STORE_SAMPLES
                return
            if operation["expect_err"] is None:
                operation["expect_err"] = self._address_locked(self.kernel_addr)
            if operation["expect_err"]:
                operation["kernel_refused"] = True
                return
            self.store_owner[self.kernel_addr] = operation.get("kernel", -2)
            self.kernel_addr = (self.kernel_addr + 1) % STORE_SAMPLES
            return
        if not operation["write"]:
            return
        slot = int(name[5:-1])
        base = operation["data"] & SLOT_BASE_MASK
        if operation["expect_err"] is None:
            operation["expect_err"] = self.slot_valid[slot] and base != self.slot_base[slot]
        if operation["expect_err"]:
            return
        self.slot_base[slot] = base
        self.slot_valid[slot] = bool(operation["data"] & SLOT_VALID)

    def _slot_kernel(self, slot):
        """Kernel entry whose samples fill the slot's range, or None."""
        start, length = self._slot_range(slot)
        owners = np.unique(self.store_owner[(start + np.arange(length)) % STORE_SAMPLES])
        if len(owners) != 1 or owners[0] < 0:
            return None
        kernel = self.kernels[int(owners[0])]
        if kernel["size"] != slot % 6 or kernel["base"] != self.slot_base[slot]:
            return None
        return kernel

    # Register state seen by symbol fields
    def _apply_operations(self, upto, inclusive):
        while self.next_operation < len(self.operations):
            operation = self.operations[self.next_operation]
            at_beat = operation["at_beat"]
            if at_beat == "end" or at_beat > upto or (at_beat == upto and not inclusive):
                return
            self._apply_write(operation)
            self.next_operation += 1

    def _apply_write(self, operation):
        if operation.get("kind") in REACTIVE_OPS:
            return
        name = model.register_name(operation["addr"]) or ""
        if name in ("KADDR", "KDATA") or name.startswith("SLOT["):
            self._kernel_write(operation, name)
            return
        if not operation["write"]:
            return
        if name not in self.registers:
            return
        if operation["expect_err"] or model.static_write_error(operation["addr"], operation["data"]):
            return
        mask = model.REGISTERS[name][3]
        self.registers[name] = operation["data"] & mask

    def _advance(self, line):
        """Bring the register state to the moment beat line is presented."""
        if line == self.reset_line:
            self._apply_operations(line, inclusive=False)
            self.registers = self._reset_registers()
            self._reset_kernel_state()
            self.epoch += 1
        self._apply_operations(line, inclusive=True)

    def _gap(self, spec):
        pace = spec.get("pace", self.case.get("pace"))
        if pace == "realtime":
            return REALTIME_GAP
        mean = float(spec.get("gap_cycles_mean", self.case.get("gap_cycles_mean", 0)))
        if mean <= 0:
            return 0
        return int(self.rng.geometric(1.0 / (mean + 1.0)) - 1)

    def run(self):
        entries = []
        for spec in self.case["symbols"]:
            entries.extend([spec] * int(spec.get("repeat", 1)))

        for spec in entries:
            self._symbol(spec, len(self.symbols))

        # A reset after the last beat
        total = len(self.beats)
        if self.reset_line > total:
            raise ValueError("reset_at_beat lies past the last beat")
        if self.reset_line == total:
            self._advance(total)
        for operation in self.operations:
            if operation["at_beat"] == "end" or operation["at_beat"] >= total:
                operation["at_beat"] = total
        self._apply_operations(total, inclusive=True)

        if self.case.get("end_reads", True):
            names = END_READS + (TR_END_READS if self.kernels else ())
            for name in names:
                self.operations.append({
                    "at_beat": total,
                    "write": False,
                    "addr": model.register_address(name),
                    "data": None,
                    "expect_err": False,
                    "order": len(self.operations),
                })
        self.operations.sort(key=lambda operation: (operation["at_beat"], operation["order"]))
        self._mark_sync()

    def _mark_sync(self):
        """Mark the operations that hold the stream until they complete.

        Once a reactive or cycle-timed operation is reached, every later
        operation runs at a time the generator cannot know, so it must leave
        the fields that symbols sample as they are.
        """
        held = True
        registers = self._reset_registers()
        cap_len = model.REGISTERS["CAP_LEN"][2]
        reset_seen = self.reset_line < 0
        for index, operation in enumerate(self.operations):
            operation["index"] = index
            if operation.get("kind") in REACTIVE_OPS or operation.get("at_cycle") is not None:
                held = False
            operation["sync"] = held
            if not reset_seen and operation["at_beat"] >= self.reset_line:
                reset_seen = True
                cap_len = model.REGISTERS["CAP_LEN"][2]
            if not operation["write"]:
                continue
            name = model.register_name(operation["addr"]) or ""

            # CORR_LEN is checked against CAP_LEN when it is written
            if name == "CAP_LEN" and operation["expect_err"] is not True and \
                    not model.static_write_error(operation["addr"], operation["data"]):
                cap_len = operation["data"]
            elif name == "CORR_LEN" and operation["expect_err"] is None:
                operation["expect_err"] = model.static_write_error(operation["addr"], operation["data"], cap_len)
            if name in SYMBOL_FIELDS:
                mask = SYMBOL_FIELDS[name]
                if not held and operation["expect_err"] is not True and \
                        (operation["data"] ^ registers[name]) & mask:
                    raise ValueError(f"{name} write at beat {operation['at_beat']} changes fields that "
                                     f"symbols sample, after a reactive operation")
                if operation["expect_err"] is not True and \
                        not model.static_write_error(operation["addr"], operation["data"]):
                    registers[name] = operation["data"] & model.REGISTERS[name][3]
            elif not held and (name in ("KADDR", "KDATA") or name.startswith("SLOT[")):
                raise ValueError(f"{name} write at beat {operation['at_beat']} after a reactive operation")

    def _tr_settings(self, spec, first):
        """Write the symbol's TR settings where they differ from the registers."""
        settings = dict(self.case.get("tr", {}))
        settings.update(spec.get("tr", {}))
        if not settings:
            return
        config = self.registers["TR_CFG"]
        passes = int(settings.get("passes", config & 0x3F))
        reserve = int(settings.get("reserve", (config >> 8) & 0x1F))
        step_gain = parse_int(settings.get("step_gain", config >> 16))
        clip = parse_int(settings.get("clip", self.registers["TR_CLIP"]))
        wanted = {"TR_CFG": passes | (reserve << 8) | (step_gain << 16), "TR_CLIP": clip}
        for name, value in wanted.items():
            if value == self.registers[name]:
                continue
            operation = {
                "at_beat": first,
                "write": True,
                "addr": model.register_address(name),
                "data": value,
                "expect_err": None,
                "order": TR_ORDER_BASE + self.tr_writes,
            }
            self.tr_writes += 1
            self.operations.insert(self.next_operation, operation)
            self._apply_write(operation)
            self.next_operation += 1

    def _symbol(self, spec, index):
        first = len(self.beats)
        self._advance(first)
        self._tr_settings(spec, first)

        # Sideband and effective codes
        kind = spec.get("kind", "normal")
        size_code = int(spec.get("size", 0))
        guard_code = int(spec.get("guard", 4))
        if kind == "bad_size" and size_code <= 5:
            size_code = 6
        if kind == "bad_guard" and guard_code <= 6:
            guard_code = 7
        sym_type = int(spec.get("type", 0))
        tr_en = int(spec.get("tr_en", 0))
        tuser = size_code | (guard_code << 3) | (sym_type << 6) | (tr_en << 8)

        ctrl = self.registers["CTRL"]
        override = bool(ctrl & CTRL_SB_OVERRIDE)
        if override:
            frame = self.registers["FRAME"]
            eff_size, eff_guard = frame & 7, (frame >> 4) & 7
        else:
            eff_size, eff_guard = size_code, guard_code
        valid = code_valid(eff_size, eff_guard)
        n_points = fft_points(eff_size) if valid else 0
        g_points = guard_points(eff_size, eff_guard) if valid else 0

        # Beat count
        if kind in ("normal",):
            n_beats = n_points if valid else DEFAULT_BAD_LENGTH
        elif kind == "early_last":
            n_beats = int(spec["length"])
        elif kind == "late_last":
            n_beats = (n_points if valid else DEFAULT_BAD_LENGTH) + int(spec.get("extra", 1))
        elif kind in ("bad_size", "bad_guard"):
            n_beats = int(spec.get("length", DEFAULT_BAD_LENGTH))
        else:
            raise ValueError(f"unknown kind {kind}")
        if n_beats < 1:
            raise ValueError("a symbol has at least one beat")

        # Reset inside the symbol abandons it
        abandoned = first < self.reset_line < first + n_beats
        if abandoned:
            n_beats = self.reset_line - first

        # Kernel slot as latched at the first beat
        slot = 6 * sym_type + eff_size if valid else None
        kernel_valid = slot is not None and self.slot_valid[slot]
        kernel = self._slot_kernel(slot) if kernel_valid else None
        tr_wanted = bool(tr_en and (ctrl & CTRL_TR_EN))

        content_points = n_points if valid else max(1024, n_beats)
        codes_i, codes_q = content_samples(spec.get("content", "ofdm"), self.seed, index,
                                           content_points, n_beats,
                                           kernel["reserved"] if kernel else None)

        # Closing beat
        closing = None
        early = late = False
        if not abandoned:
            if not valid:
                closing = n_beats - 1
            elif n_beats < n_points:
                closing, early = n_beats - 1, True
            elif n_beats == n_points:
                closing = n_beats - 1
            else:
                closing, late = n_points - 1, True

        noise = self.case.get("tuser_noise", True)
        gap_before = int(spec.get("gap_before", self.case.get("gap_before", 0)))
        for beat in range(n_beats):
            if beat > 0:
                self._advance(first + beat)
            gap = self._gap(spec) + (gap_before if beat == 0 else 0)
            last = not abandoned and beat == n_beats - 1
            if beat == closing:
                tlast = 1 if last else 2
            elif last:
                tlast = 3
            else:
                tlast = 0
            user = tuser if beat == 0 or not noise else int(self.rng.integers(0, 512))
            word = model.pack_sample(codes_i[beat], codes_q[beat])
            self.beats.append((gap, word, tlast, user))

        self.symbols.append({
            "index": index,
            "epoch": self.epoch,
            "first_line": first,
            "n_beats": n_beats,
            "closing_line": None if closing is None else first + closing,
            "size_code": size_code,
            "guard_code": guard_code,
            "type": sym_type,
            "tr_en": tr_en,
            "override": override,
            "eff_size": eff_size,
            "eff_guard": eff_guard,
            "valid": valid and not abandoned,
            "bad_code": not valid and not abandoned,
            "abandoned": abandoned,
            "n_points": n_points,
            "g_points": g_points,
            "early_last": early,
            "late_last": late,
            "late_beats": max(0, n_beats - n_points) if valid and not abandoned else 0,
            "tr_wanted": tr_wanted,
            "reserve": (self.registers["TR_CFG"] >> 8) & 0x1F,
            "slot": slot,
            "kernel_valid": kernel_valid,
            "kernel_id": kernel["id"] if kernel else None,
            "tr_run": bool(valid and not abandoned and tr_wanted and kernel_valid),
            "tr_passes": self.registers["TR_CFG"] & 0x3F,
            "tr_step_gain": self.registers["TR_CFG"] >> 16,
            "tr_clip": self.registers["TR_CLIP"],
            "occupied": content_occupied(spec.get("content", "ofdm")),
        })

    # Output files
    def watchdog(self):
        cycles = sum(gap + 1 for gap, _, _, _ in self.beats)
        for symbol in self.symbols:
            if symbol["valid"]:
                cycles += 16 * (symbol["n_points"] + symbol["g_points"])
        cycles += 12 * len(self.operations)
        for operation in self.operations:
            kind = operation.get("kind")
            if kind in ("wait_status", "wait_register", "poll_write"):
                cycles += operation["timeout"] + operation.get("hold", 0)
            elif kind == "dump_capture":
                cycles += DUMP_CAPTURE_CYCLES
            elif kind == "dump_banks":
                cycles += DUMP_BANKS_CYCLES
            elif kind == "idle":
                cycles += operation["cycles"]
            elif operation.get("at_cycle") is not None:
                cycles = max(cycles, operation["at_cycle"])
        cycles += int(self.case.get("run_after_last", 10000))
        ready = max(5, int(self.case.get("dac_ready_pct", 100))) / 100.0
        return int(cycles / ready * 1.5) + 200000

    def write(self, run_dir):
        os.makedirs(run_dir, exist_ok=True)
        with open(os.path.join(run_dir, "beats.txt"), "w") as handle:
            for gap, word, tlast, user in self.beats:
                handle.write(f"{gap} {word:08x} {tlast} {user:03x}\n")

        with open(os.path.join(run_dir, "apb.txt"), "w") as handle:
            for operation in self.operations:
                handle.write(apb_line(operation) + "\n")

        config = {
            "seed": self.seed,
            "dac_ready_pct": int(self.case.get("dac_ready_pct", 100)),
            "run_after_last": int(self.case.get("run_after_last", 10000)),
            "watchdog_cycles": self.watchdog(),
            "reset_at_beat": self.reset_line,
        }
        if "reset_cycles" in self.case:
            config["reset_cycles"] = int(self.case["reset_cycles"])
        if "dac_reset_low" in self.case:
            config["dac_reset_low"] = int(self.case["dac_reset_low"])
        if self.case.get("record_adapt"):
            config["record_adapt"] = 1
        config.update(analog_settings(self.case))
        with open(os.path.join(run_dir, "config.txt"), "w") as handle:
            for key, value in config.items():
                handle.write(f"{key} {value}\n")

        expected = {
            "name": self.name,
            "config": config,
            "lines": len(self.beats),
            "symbols": self.symbols,
            "kernels": self.kernels,
            "tr_targets": bool(self.case.get("tr_targets", False)),
            "band_figures": bool(self.case.get("band_figures", False)),
            "check_capture_time": bool(self.case.get("check_capture_time", False)),
            "stop_exit_bound": self.case.get("stop_exit_bound"),
            "banks_unchanged": self.case.get("banks_unchanged", []),
            "observation": self.case.get("observation", {}),
            "amplifier": self.case.get("amplifier", {}),
            "apb": self.operations,
        }
        with open(os.path.join(run_dir, "expected.json"), "w") as handle:
            json.dump(expected, handle, indent=1)


def apb_line(operation):
    """One apb.txt line: index at_beat at_cycle sync KIND fields."""
    at_cycle = operation.get("at_cycle")
    head = (f"{operation['index']} {operation['at_beat']} {-1 if at_cycle is None else at_cycle} "
            f"{int(operation['sync'])}")
    kind = operation.get("kind")
    if kind in REACTIVE_OPS:
        keyword = REACTIVE_OPS[kind]
        if kind == "wait_status":
            fields = f"{operation['mask']:08x} {operation['timeout']} {operation['poll']}"
        elif kind == "wait_register":
            fields = (f"{operation['addr']:03x} {operation['mask']:08x} {operation['value']:08x} "
                      f"{operation['timeout']} {operation['poll']}")
        elif kind == "poll_write":
            fields = (f"{operation['addr']:03x} {operation['mask']:08x} {operation['value']:08x} "
                      f"{operation['timeout']} {operation['poll']} {operation['hold']} "
                      f"{operation['write_addr']:03x} {operation['write_data']:08x}")
        elif kind in ("dump_capture", "dump_banks"):
            fields = operation["tag"]
        elif kind in ("obs_gap", "dac_stall"):
            fields = f"{operation['delay']} {operation['length']}"
        elif kind == "amplifier":
            fields = f"{operation['key']} {operation['value']:.9g}"
        else:
            fields = f"{operation['cycles']} 0"
        return f"{head} {keyword} {fields}"
    data = operation["data"] if operation["data"] is not None else 0
    err = operation["expect_err"]
    if err is None and operation["write"]:
        err = model.static_write_error(operation["addr"], data)
    name = model.register_name(operation["addr"] & ~3) or ""
    if err == "any" or (err is None and not operation["write"] and name in ("CAP_X", "CAP_U", "CAP_Y")):
        err_text = "-"
    else:
        err_text = str(int(bool(err)))
    letter = "W" if operation["write"] else "R"
    strobe = operation.get("strb", 0xF)
    return f"{head} {letter} {operation['addr']:03x} {data:08x} {err_text} {strobe:x}"


def analog_settings(case):
    """Config lines of the amplifier and the observation receiver."""
    config = {}
    for section, keys in (("amplifier", AMPLIFIER_KEYS), ("observation", OBSERVATION_KEYS)):
        for key, value in case.get(section, {}).items():
            if key not in keys:
                raise ValueError(f"unknown {section} setting {key}")
            if key.endswith("taps"):
                if len(value) != 3:
                    raise ValueError(f"{section} {key} needs three complex taps")
                value = ",".join(f"{float(part):.9g}" for tap in value for part in tap)
            elif isinstance(value, bool):
                value = int(value)
            config[keys[key]] = value
    return config


# =============================================================================
# Gate-level stream
# =============================================================================

# Zero slots ahead of the first symbol and after the last, enough for the
# half-band histories to fill and the limiter and DPD to drain
GATE_LEAD_SLOTS = 16
GATE_TAIL_SLOTS = model.INTERP_REACH + 16

# A symbol with a TR reserve under this many enabled cycles may miss its
# first slot, as the checker allows
GATE_SHORT_RESERVE = 256


def gate_refusal(generator):
    """Why the case has no gate-level stream, or None."""
    if generator.reset_line >= 0:
        return "a reset in traffic"
    first_beat = min((symbol["first_line"] for symbol in generator.symbols), default=0)
    for operation in generator.operations:
        if operation.get("kind") in REACTIVE_OPS or operation.get("at_cycle") is not None:
            return f"operation {operation['index']} is reactive"
        if operation["write"] and operation["at_beat"] > first_beat:
            return f"write {operation['index']} comes after the first beat"
        if operation["write"] and operation["expect_err"] == "any":
            return f"write {operation['index']} has no PSLVERR expectation"
    for symbol in generator.symbols:
        if not symbol["valid"] or symbol["early_last"] or symbol["late_last"]:
            return f"symbol {symbol['index']} is not a plain symbol"
        if symbol.get("tr_run"):
            n, g = symbol["n_points"], symbol["g_points"]
            need = symbol["tr_passes"] * (n // 16 + check_top.TR_PASS_OVERHEAD) + check_top.TR_START_MARGIN
            if need > symbol["reserve"] * (n + g) // 2:
                return f"symbol {symbol['index']} can reach its TR deadline"
            if symbol.get("kernel_id") is None:
                return f"symbol {symbol['index']} runs TR without a complete kernel"
    return None


def gate_controls(generator):
    """Registers of the run, bank versions and the bank in use after the first marker."""
    registers = {name: model.REGISTERS[name][2] for name in ("CTRL", "LIM_CLIP")}
    contents = [model.DpdBank.identity(), model.DpdBank.identity()]
    banks = [model.DpdBank.identity(), model.DpdBank.identity()]
    active = 0
    for operation in generator.operations:
        if not operation["write"]:
            continue
        data = operation["data"]
        error = operation["expect_err"]
        if error is None:
            error = model.static_write_error(operation["addr"], data)
        if error:
            continue
        name = model.register_name(operation["addr"]) or ""
        if name.startswith("BANK"):
            contents[int(name[4])].write_word(int(name[6:-1]), data)
        elif name == "DPD_SWITCH" and data & 1:
            banks.append(contents[1 - active].copy())
            active = 1 - active
        elif name in registers:
            registers[name] = data & model.REGISTERS[name][3]
    return registers, banks, active


def gate_stream(generator):
    """Expected DAC words and markers, and the index of the first marker."""
    symbols = generator.symbols
    total = GATE_LEAD_SLOTS + sum(s["n_points"] + s["g_points"] for s in symbols) + GATE_TAIL_SLOTS
    slot_i = np.zeros(total, dtype=np.int64)
    slot_q = np.zeros(total, dtype=np.int64)
    slot_marker = np.zeros(total, dtype=bool)
    start = GATE_LEAD_SLOTS
    for symbol in symbols:
        n, g = symbol["n_points"], symbol["g_points"]
        body_i = np.zeros(n, dtype=np.int64)
        body_q = np.zeros(n, dtype=np.int64)
        for beat in range(min(n, symbol["n_beats"])):
            body_i[beat], body_q[beat] = model.unpack_sample(generator.beats[symbol["first_line"] + beat][1])
        if symbol.get("tr_run"):
            reserved = generator.kernels[symbol["kernel_id"]]["reserved"]
            kernel_i, kernel_q = model.tr_kernel(n, reserved)
            body_i, body_q, _ = model.tone_reservation(body_i, body_q, kernel_i, kernel_q, symbol["tr_passes"],
                                                       symbol["tr_clip"], symbol["tr_step_gain"])
        slot_i[start:start + n + g] = np.concatenate([body_i[n - g:], body_i])
        slot_q[start:start + n + g] = np.concatenate([body_q[n - g:], body_q])
        slot_marker[start] = True
        start += n + g

    # Controls change at the first marker and hold after it
    registers, banks, active = gate_controls(generator)
    mode = registers["CTRL"] & 3
    if mode == 2:
        raise ValueError("the gate-level stream takes no adaptive mode")
    y_i, y_q, marker = model.interp_marked(slot_i, slot_q, slot_marker)
    count = len(symbols)
    clip = model.per_marker(marker, [registers["LIM_CLIP"]] * count, model.REGISTERS["LIM_CLIP"][2])
    lim_bypass = model.per_marker(marker, [bool(registers["CTRL"] >> 4 & 1)] * count, False)
    version = len(banks) - 1 if len(banks) > 2 else active
    bank_sel = model.per_marker(marker, [version] * count, 0)
    dpd_bypass = model.per_marker(marker, [mode == 0] * count, True)
    l_i, l_q = model.limiter(y_i, y_q, clip, lim_bypass)
    u_i, u_q = model.dpd(l_i, l_q, bank_sel, dpd_bypass, banks)
    words = [model.pack_sample(int(i), int(q)) for i, q in zip(u_i, u_q)]
    return words, marker, int(np.nonzero(marker)[0][0])


def write_gate_files(generator, run_dir):
    refusal = gate_refusal(generator)
    if refusal is not None:
        raise ValueError(f"no gate-level stream: {refusal}")
    words, marker, first = gate_stream(generator)
    with open(os.path.join(run_dir, "gate_dac.txt"), "w") as handle:
        for word, flag in zip(words, marker):
            handle.write(f"{word:08x} {int(flag)}\n")

    constants = check_top.timing_constants()
    if constants["D_F"] is None or constants["L_TX"] is None:
        raise ValueError("no gate-level stream: D_F or L_TX missing from the specification")

    symbol = generator.symbols[0]
    reserve = symbol["reserve"] * (symbol["n_points"] + symbol["g_points"]) // 2
    with open(os.path.join(run_dir, "gate_config.txt"), "w") as handle:
        handle.write(f"first_marker {first}\n")
        handle.write(f"samples {len(words)}\n")
        handle.write(f"reserve {reserve}\n")
        handle.write(f"late_slots {int(reserve < GATE_SHORT_RESERVE)}\n")
        handle.write(f"fill_delay {constants['D_F']}\n")
        handle.write(f"tx_latency {constants['L_TX']}\n")

    with open(os.path.join(run_dir, "gate_reads.txt"), "w") as handle:
        for operation in generator.operations:
            known = not operation["write"] and operation["data"] is not None
            value = operation["data"] if known else 0
            handle.write(f"{value:08x} {0xFFFFFFFF if known else 0:08x}\n")


def main(argv):
    gate = "--gate" in argv[3:]
    if len(argv) != 3 + int(gate):
        print("usage: gen_vectors.py CASE.json RUN_DIR [--gate]", file=sys.stderr)
        return 2
    with open(argv[1]) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(argv[1]))[0]
    generator = Generator(case, name)
    generator.run()
    generator.write(argv[2])
    if gate:
        write_gate_files(generator, argv[2])
    valid = sum(1 for symbol in generator.symbols if symbol["valid"])
    print(f"{name}: {len(generator.beats)} beats, {len(generator.symbols)} symbols "
          f"({valid} valid), {len(generator.operations)} APB transfers")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
