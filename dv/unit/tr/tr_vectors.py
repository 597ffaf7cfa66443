#!/usr/bin/env python3
# =============================================================================
# tr_vectors.py : TR unit test cases and expected results
# =============================================================================
"""Writes the TR unit test cases and their expected results.

Expected symbols and statistics come from tone_reservation() of the reference
model, called one pass at a time so that the early exit follows the rule of
the Datapath Specification, section 2.1 (r = isqrt(P(m)) at or below A). The
model itself stops only at P(m) <= A^2, so the two differ when
A^2 < P(m) < (A + 1)^2, and the specification decides.

Each line of cases.txt holds, in decimal:

  id size base passes clip gain tr_en kernel_valid peak_index peak_power
  mode deadline exp_passes exp_exit exp_before exp_after files

where files names the case whose x, k and e files serve this one.

mode 0 has no deadline pressure, mode 1 sets the deadline that many cycles
after the symbol reaches the reduce pointer, mode 2 sets it that many cycles
before, and mode 3 holds the deadline invalid for that many cycles first. For
mode 1 the expected symbol after every pass count is written, and the pass
count itself is bounded by the testbench.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import tdv_model as model  # noqa: E402

KERNEL_ONE = 1 << model.KERNEL_FRAC
MODE_FREE = 0
MODE_AFTER = 1
MODE_PAST = 2
MODE_LATE_VALID = 3


def power_of(x_i, x_q):
    return x_i.astype(np.int64) ** 2 + x_q.astype(np.int64) ** 2


def spec_tr(x_i, x_q, k_i, k_q, passes, clip, gain):
    """Passes by the specification's exit rule; returns every intermediate."""
    y_i = x_i.astype(np.int64)
    y_q = x_q.astype(np.int64)
    history = [(y_i, y_q)]
    power = power_of(y_i, y_q)
    before = model.isqrt(int(power.max()))
    exit_reason = model.TR_EXIT_COUNT
    run = 0
    while run < passes:
        if model.isqrt(int(power.max())) <= clip:
            exit_reason = model.TR_EXIT_CLEAR
            break
        y_i, y_q, stats = model.tone_reservation(y_i, y_q, k_i, k_q, 1, clip, gain)
        assert stats["passes"] == 1
        run += 1
        history.append((y_i, y_q))
        power = power_of(y_i, y_q)
    after = model.isqrt(int(power.max()))
    return history, run, exit_reason, before, after


def random_symbol(rng, n, rms):
    x_i = np.clip(np.round(rng.normal(0.0, rms, n) * 32768), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(rng.normal(0.0, rms, n) * 32768), -32768, 32767).astype(np.int64)
    return x_i, x_q


def random_kernel(rng, n, spread=0.08):
    index = np.arange(n)
    distance = np.minimum(index, n - index)
    envelope = spread * np.exp(-distance / (n / 64))
    k_i = np.round(rng.normal(0.0, 1.0, n) * envelope * KERNEL_ONE)
    k_q = np.round(rng.normal(0.0, 1.0, n) * envelope * KERNEL_ONE)
    k_i = np.clip(k_i, -32768, 32767).astype(np.int64)
    k_q = np.clip(k_q, -32768, 32767).astype(np.int64)
    k_i[0] = KERNEL_ONE
    k_q[0] = 0
    return k_i, k_q


def delta_kernel(n):
    k_i = np.zeros(n, dtype=np.int64)
    k_q = np.zeros(n, dtype=np.int64)
    k_i[0] = KERNEL_ONE
    return k_i, k_q


def write_hex(path, values_i, values_q):
    with open(path, "w") as handle:
        for i, q in zip(values_i, values_q):
            handle.write("%08x\n" % (((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)))


class Writer:
    def __init__(self, out_dir):
        self.out_dir = out_dir
        self.lines = []
        self.next_base = 0

    def base_for(self, size, base=None):
        slots = 1 << size
        if base is None:
            base = self.next_base
        self.next_base = (base + slots) % 64
        return base

    def add(self, size, x_i, x_q, k_i, k_q, passes, clip, gain, tr_en=1, kernel_valid=1,
            mode=MODE_FREE, deadline=0, base=None, expect_exit=None, expect_passes=None,
            files=None):
        case_id = len(self.lines)
        n = 1024 << size
        assert len(x_i) == n and len(k_i) == n
        base = self.base_for(size, base)
        power = power_of(x_i, x_q)
        peak_index = int(np.argmax(power))
        peak_power = int(power[peak_index])
        wanted = tr_en and kernel_valid
        history, run, exit_reason, before, after = spec_tr(
            x_i, x_q, k_i, k_q, passes if wanted else 0, clip, gain)
        if not wanted:
            exit_reason = model.TR_EXIT_SKIPPED
        if mode == MODE_PAST:
            run, exit_reason, after = 0, model.TR_EXIT_DEADLINE, before
            history = history[:1]
        if expect_exit is not None:
            assert exit_reason == expect_exit, (case_id, exit_reason, expect_exit)
        if expect_passes is not None:
            assert run == expect_passes, (case_id, run, expect_passes)

        if files is None:
            write_hex(os.path.join(self.out_dir, "x_%d.hex" % case_id), x_i, x_q)
            write_hex(os.path.join(self.out_dir, "k_%d.hex" % case_id), k_i, k_q)
            done = enumerate(history) if mode == MODE_AFTER else [(run, history[-1])]
            for j, (y_i, y_q) in done:
                write_hex(os.path.join(self.out_dir, "e_%d_%d.hex" % (case_id, j)), y_i, y_q)
        if mode == MODE_AFTER:
            # The pass count depends on time, so the peaks are checked against
            # the symbol that the testbench finds.
            after = -1
            exit_reason = model.TR_EXIT_DEADLINE
        self.lines.append(" ".join(str(v) for v in (
            case_id, size, base, passes, clip, gain, int(tr_en), int(kernel_valid), peak_index,
            peak_power, mode, deadline, run, exit_reason, before, after,
            case_id if files is None else files)))
        return case_id

    def close(self):
        with open(os.path.join(self.out_dir, "cases.txt"), "w") as handle:
            handle.write("%d\n" % len(self.lines))
            for line in self.lines:
                handle.write(line + "\n")


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    writer = Writer(out_dir)

    def peak_root(x_i, x_q):
        return model.isqrt(int(power_of(x_i, x_q).max()))

    # Random symbols at 1K and 2K
    for size in (0, 0, 0, 1, 1):
        n = 1024 << size
        x_i, x_q = random_symbol(rng, n, 0.12)
        k_i, k_q = random_kernel(rng, n)
        root = peak_root(x_i, x_q)
        clip = int(root * rng.uniform(0.45, 0.8))
        gain = int(rng.integers(0x2000, 0x10000))
        passes = int(rng.integers(1, 33))
        writer.add(size, x_i, x_q, k_i, k_q, passes, clip, gain)

    # 32 passes at 1K with the default gain, for the pass time
    x_i, x_q = random_symbol(rng, 1024, 0.12)
    k_i, k_q = random_kernel(rng, 1024)
    writer.add(0, x_i, x_q, k_i, k_q, 32, 1, 0x8000, expect_exit=model.TR_EXIT_COUNT,
               expect_passes=32)

    # One 8K symbol
    x_i, x_q = random_symbol(rng, 8192, 0.12)
    k_i, k_q = random_kernel(rng, 8192)
    writer.add(3, x_i, x_q, k_i, k_q, 16, int(peak_root(x_i, x_q) * 0.6), 0x8000)

    # Peaks at the circular wrap, N - 1 and 0
    for where in (1023, 0):
        x_i, x_q = random_symbol(rng, 1024, 0.08)
        x_i[where], x_q[where] = 26000, -17000
        k_i, k_q = random_kernel(rng, 1024, spread=0.2)
        writer.add(0, x_i, x_q, k_i, k_q, 6, 9000, 0xC000)

    # Ties: a delta kernel touches only the peak, so equal samples stay equal
    x_i, x_q = random_symbol(rng, 1024, 0.05)
    x_i[500], x_q[500] = 30000, 0
    for index in (83, 88, 92, 640, 700, 1023):
        x_i[index], x_q[index] = 20000, -15000
    x_i[701], x_q[701] = 15000, 20000
    k_i, k_q = delta_kernel(1024)
    writer.add(0, x_i, x_q, k_i, k_q, 3, 12000, 0x6000, expect_exit=model.TR_EXIT_COUNT)

    # Early exit after one pass, and at once with P(m) just above A^2
    x_i, x_q = random_symbol(rng, 1024, 0.05)
    x_i[300], x_q[300] = 28000, 9000
    k_i, k_q = delta_kernel(1024)
    writer.add(0, x_i, x_q, k_i, k_q, 20, 16000, 0x8000, expect_exit=model.TR_EXIT_CLEAR,
               expect_passes=1)
    x_i, x_q = random_symbol(rng, 1024, 0.1)
    x_i[10], x_q[10] = 20001, 3
    root = peak_root(x_i, x_q)
    assert root * root < 20001 * 20001 + 9
    k_i, k_q = random_kernel(rng, 1024)
    writer.add(0, x_i, x_q, k_i, k_q, 5, root, 0x8000, expect_exit=model.TR_EXIT_CLEAR,
               expect_passes=0)

    # Saturation: full-scale samples, a large kernel and the largest gain
    x_i, x_q = random_symbol(rng, 1024, 0.3)
    k_i, k_q = random_kernel(rng, 1024, spread=1.5)
    writer.add(0, x_i, x_q, k_i, k_q, 4, 4000, 0xFFFF)

    # Deadline: time for a few passes, then one already passed
    x_i, x_q = random_symbol(rng, 1024, 0.12)
    k_i, k_q = random_kernel(rng, 1024)
    shared = writer.add(0, x_i, x_q, k_i, k_q, 32, 1, 0x8000, mode=MODE_AFTER, deadline=700)
    shared_vectors = (x_i, x_q, k_i, k_q)
    x_i, x_q = random_symbol(rng, 1024, 0.12)
    k_i, k_q = random_kernel(rng, 1024)
    writer.add(0, x_i, x_q, k_i, k_q, 8, 1, 0x8000, mode=MODE_PAST, deadline=100)

    # Skipped symbols, TR off and kernel slot not valid
    x_i, x_q = random_symbol(rng, 1024, 0.12)
    k_i, k_q = random_kernel(rng, 1024)
    writer.add(0, x_i, x_q, k_i, k_q, 8, 100, 0x8000, tr_en=0)
    x_i, x_q = random_symbol(rng, 2048, 0.12)
    k_i, k_q = random_kernel(rng, 2048)
    writer.add(1, x_i, x_q, k_i, k_q, 8, 100, 0x8000, kernel_valid=0)

    # Deadline valid late, and a 2K kernel wrapping the top of the store
    x_i, x_q = random_symbol(rng, 1024, 0.12)
    k_i, k_q = random_kernel(rng, 1024)
    writer.add(0, x_i, x_q, k_i, k_q, 3, 1, 0x8000, mode=MODE_LATE_VALID, deadline=200)
    x_i, x_q = random_symbol(rng, 2048, 0.12)
    k_i, k_q = random_kernel(rng, 2048)
    writer.add(1, x_i, x_q, k_i, k_q, 5, int(peak_root(x_i, x_q) * 0.5), 0x9000, base=63)

    # One 32K symbol, for the pass time
    x_i, x_q = random_symbol(rng, 32768, 0.12)
    k_i, k_q = random_kernel(rng, 32768)
    writer.add(5, x_i, x_q, k_i, k_q, 3, 1, 0x8000, expect_passes=3)

    # Deadline over one whole pass period, so that some decision falls on the
    # last cycle that still lets the symbol be ready in time
    for deadline in range(400, 520):
        writer.add(0, *shared_vectors, 32, 1, 0x8000, mode=MODE_AFTER, deadline=deadline,
                   files=shared)

    writer.close()


if __name__ == "__main__":
    main()
