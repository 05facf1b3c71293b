# =============================================================================
# ls_check_upset.py : upsets deposited into the checker's own storage
# =============================================================================

import cocotb
from cocotb.handle import Force, Release

from ls_check_bench import value_of
from model.lockstep import checker_model as cm

CODE_MASK = (1 << 39) - 1


def handle(dut, path):
    """Handle of a dotted path below the top, with [i] for array entries."""
    node = dut
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            node = getattr(node, name)[int(index)]
        else:
            node = getattr(node, part)
    return node


def occupancy(dut, path):
    return value_of(handle(dut, path))


def flip(dut, path, *bits):
    """Deposit the entry with the given bits inverted."""
    target = handle(dut, path)
    value = value_of(target)
    for bit in bits:
        value ^= 1 << bit
    target.value = value
    return value


def entry_width(dut, path):
    return len(handle(dut, path))


def find_field(raw, value, width, total, avoid=()):
    """Bit positions where a field of the given width holds value, outside avoid."""
    mask = (1 << width) - 1
    found = []
    for position in range(total - width + 1):
        if (raw >> position) & mask != value:
            continue
        if any(position < end and start < position + width for start, end in avoid):
            continue
        found.append(position)
    return found


class Upset:
    """One upset placed at the falling edge of the first cycle its condition holds.

    path is the storage with {i} for the entry number, valid the occupancy
    vector, select(bench, sample, entry) an extra condition on the entry and
    bits(bench, raw, width) the bits to invert. After it is placed, cycle and
    entry tell where it went."""

    def __init__(self, bench, path, valid, bits, select=None, entries=None, after=0):
        self.bench = bench
        self.path = path
        self.valid = valid
        self.bits = bits
        self.select = select
        self.entries = entries
        self.after = after
        self.cycle = None
        self.entry = None
        self.placed_bits = None
        bench.hooks_sample.append(self._sample)

    def _sample(self, bench, sample):
        if self.cycle is not None or sample.reset or sample.cycle < self.after:
            return
        dut = bench.dut
        occupied = occupancy(dut, self.valid) if self.valid else (1 << 64) - 1
        count = self.entries or occupied.bit_length()
        for entry in range(count):
            if not occupied >> entry & 1:
                continue
            if self.select is not None and not self.select(bench, sample, entry):
                continue
            path = self.path.format(i=entry)
            raw = value_of(handle(dut, path))
            bits = self.bits(bench, raw, entry_width(dut, path))
            if bits is None:
                continue
            flip(dut, path, *bits)
            self.cycle, self.entry, self.placed_bits = sample.cycle, entry, bits
            cocotb.log.info(f"upset in {path} bits {bits} at cycle {sample.cycle}, "
                            f"entry 0x{raw:x}")
            return


def low_bit(bench, raw, width):
    return [0]


def code_data_bit(value, bit=0):
    """bits() that flips a data bit of the code word of value inside the entry."""
    code = cm.secded_encode(value)

    def bits(bench, raw, width):
        places = find_field(raw, code, 39, width)
        if len(places) != 1:
            return None
        return [places[0] + bit]
    return bits


class StuckDiff:
    """One bit of a comparator's diff vector forced to zero, a comparator bit stuck
    at equal. Verilator applies a VPI force only to a signal marked forceable, so
    the build needs a configuration that marks diff forceable."""

    def __init__(self, bench, instance, bit):
        self.path = f"u_compare.{instance}.diff[{bit}]"
        comparator = handle(bench.dut, f"u_compare.{instance}")
        self.target = comparator._id(f"diff[{bit}:{bit}]", extended=False)

    def apply(self):
        self.target.value = Force(0)

    def release(self):
        self.target.value = Release()
