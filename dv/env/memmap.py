"""Placement of rings and buffers in the test memory: rings in a low region with their required
alignment, data buffers above it with a chosen or random byte misalignment and a guard gap, so
that the end-of-test memory compare catches any write outside the expected areas."""

RING_BASE = 0x1000
DATA_BASE = 0x40000
GUARD = 64


class MemMap:
    def __init__(self, size, rng):
        self.size = size
        self.rng = rng
        self.ring_ptr = RING_BASE
        self.data_ptr = DATA_BASE
        self.regions = []  # (lo, hi, name) for reports

    def ring(self, nbytes, align, name):
        base = (self.ring_ptr + align - 1) // align * align
        if base + nbytes > DATA_BASE:
            raise RuntimeError("ring region full")
        self.ring_ptr = base + nbytes + GUARD
        self.regions.append((base, base + nbytes, name))
        return base

    def data(self, nbytes, name, misalign=None, align=64):
        """A buffer of nbytes at (64-byte boundary + misalign); misalign None: random 0..63."""
        off = self.rng.randrange(align) if misalign is None else misalign
        base = (self.data_ptr + align - 1) // align * align + off
        if base + nbytes + GUARD > self.size:
            raise RuntimeError("data region full")
        self.data_ptr = base + nbytes + GUARD
        self.regions.append((base, base + nbytes, name))
        return base

    def name_of(self, addr):
        for lo, hi, name in self.regions:
            if lo <= addr < hi:
                return f"{name}+0x{addr - lo:x}"
        return "outside every allocated area"
