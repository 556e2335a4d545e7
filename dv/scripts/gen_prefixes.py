#!/usr/bin/env python3
"""Generate internet-like prefix tables for the measurement tests."""

import argparse
import os
import random
import sys

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join("dv", "tests", "cases")

# Length shares in percent
V4_SHARES = {
    8: 0.02, 9: 0.02, 10: 0.05, 11: 0.1, 12: 0.25, 13: 0.45, 14: 0.8, 15: 0.9,
    16: 1.5, 17: 0.9, 18: 1.5, 19: 2.7, 20: 4.0, 21: 4.8, 22: 10.0, 23: 9.4,
    24: 58.41, 25: 0.3, 26: 0.35, 27: 0.3, 28: 0.3, 29: 0.35, 30: 0.5, 31: 0.1,
    32: 2.0,
}
V6_SHARES = {
    32: 11.0, 33: 0.6, 34: 0.6, 35: 0.4, 36: 2.5, 37: 0.3, 38: 0.5, 39: 0.3,
    40: 5.0, 41: 0.3, 42: 0.7, 43: 0.3, 44: 5.5, 45: 0.4, 46: 1.2, 47: 2.5,
    48: 50.5, 49: 0.3, 50: 0.3, 51: 0.2, 52: 1.0, 53: 0.2, 54: 0.2, 55: 0.2,
    56: 4.0, 57: 0.2, 58: 0.2, 59: 0.2, 60: 1.0, 61: 0.2, 62: 0.3, 63: 0.3,
    64: 8.6,
}

# Clustering: chance that a prefix opens a new block instead of joining one
V4_NEW_16 = 1 / 8
V4_NEW_20 = 1 / 3
V4_COVER = 0.5
V6_NEW_32 = 1 / 10
V6_NEW_40 = 1 / 3
HOST_NEW_64 = 1 / 4

# VRFs: four busy ones, the rest a tail falling off as 1 / rank
BUSY_VRFS = {0: 40.0, 1: 15.0, 2: 10.0, 3: 5.0}
TAIL_SHARE = 30.0

# Forwarding index: next hops 1 to 64, underlay groups 1 to 8, overlay
# groups 1 and 2, and a few drop and trap routes
FWD_NEXTHOP = 0
FWD_UNDERLAY = 1
FWD_OVERLAY = 2
FWD_SPECIAL = 3

# The committed tables: file, seed, arguments
STANDARD = (
    ("prefixes_small.txt", 101,
     ["--vrfs", "64", "--v4", "16384", "--v6", "4096", "--host", "2048",
      "--extra", "4096", "--extra-out", "prefixes_small_extra.txt"]),
    ("prefixes_large_v4.txt", 201, ["--vrfs", "1024", "--v4", "262144"]),
    ("prefixes_large_v6.txt", 202, ["--vrfs", "1024", "--v6", "65536", "--host", "16384"]),
)


class Picker:
    """Weighted choice by a cumulative table."""

    def __init__(self, weights):
        self.keys = list(weights)
        self.bounds = []
        total = 0.0
        for key in self.keys:
            total += weights[key]
            self.bounds.append(total)
        self.total = total

    def pick(self, rng):
        point = rng.random() * self.total
        low, high = 0, len(self.bounds) - 1
        while low < high:
            middle = (low + high) // 2
            if self.bounds[middle] <= point:
                low = middle + 1
            else:
                high = middle
        return self.keys[low]


def vrf_weights(vrfs):
    weights = {vrf: share for vrf, share in BUSY_VRFS.items() if vrf < vrfs}
    tail = [vrf for vrf in range(vrfs) if vrf not in weights]
    harmonic = sum(1.0 / rank for rank in range(1, len(tail) + 1))
    for rank, vrf in enumerate(tail, start=1):
        weights[vrf] = TAIL_SHARE / harmonic / rank
    return weights


def masked(addr, length, width):
    if length == 0:
        return 0
    return addr & (((1 << length) - 1) << (width - length))


def random_fwd(rng):
    choice = rng.random()
    if choice < 0.55:
        return (FWD_NEXTHOP << 16) | rng.randint(1, 64)
    if choice < 0.80:
        return (FWD_UNDERLAY << 16) | rng.randint(1, 8)
    if choice < 0.92:
        return (FWD_OVERLAY << 16) | rng.randint(1, 2)
    # Bit 15 traps, clear drops; bits 14:8 stay zero
    return (FWD_SPECIAL << 16) | (rng.randint(0, 1) << 15) | rng.randint(0, 255)


class Table:
    """Prefixes of one table, grown block by block."""

    def __init__(self, rng, vrfs):
        self.rng = rng
        self.vrf_picker = Picker(vrf_weights(vrfs))
        self.v4_picker = Picker(V4_SHARES)
        self.v6_picker = Picker(V6_SHARES)
        self.seen = set()
        # Per VRF: populated blocks and the blocks below each
        self.v4_16 = {}
        self.v4_20 = {}
        self.v6_32 = {}
        self.v6_40 = {}
        self.host_64 = {}

    def v4_unicast_16(self):
        while True:
            block = self.rng.getrandbits(16)
            if 1 <= block >> 8 <= 223 and block >> 8 not in (10, 127):
                return block

    def v4_block_16(self, vrf):
        blocks = self.v4_16.setdefault(vrf, [])
        if not blocks or self.rng.random() < V4_NEW_16:
            block = self.v4_unicast_16()
            if block not in self.v4_20.setdefault(vrf, {}):
                blocks.append(block)
                self.v4_20[vrf][block] = []
            return block
        return self.rng.choice(blocks)

    def v4_block_20(self, vrf, block16):
        blocks = self.v4_20[vrf][block16]
        if not blocks or self.rng.random() < V4_NEW_20:
            block = (block16 << 4) | self.rng.getrandbits(4)
            if block not in blocks:
                blocks.append(block)
            return block
        return self.rng.choice(blocks)

    def v4_addr(self, vrf, length):
        rng = self.rng
        if length <= 16:
            # Covering prefixes of populated /16s, or a block of their own
            blocks = self.v4_16.get(vrf)
            if blocks and rng.random() < V4_COVER:
                return masked(rng.choice(blocks) << 16, length, 32)
            return masked(self.v4_unicast_16() << 16 | rng.getrandbits(16), length, 32)
        block16 = self.v4_block_16(vrf)
        if length <= 20:
            return masked(block16 << 16 | rng.getrandbits(16), length, 32)
        block20 = self.v4_block_20(vrf, block16)
        return masked(block20 << 12 | rng.getrandbits(12), length, 32)

    def v6_block_32(self, vrf):
        blocks = self.v6_32.setdefault(vrf, [])
        if not blocks or self.rng.random() < V6_NEW_32:
            # Global unicast, 2000::/3
            block = (0b001 << 29) | self.rng.getrandbits(29)
            if block not in self.v6_40.setdefault(vrf, {}):
                blocks.append(block)
                self.v6_40[vrf][block] = []
            return block
        return self.rng.choice(blocks)

    def v6_block_40(self, vrf, block32):
        blocks = self.v6_40[vrf][block32]
        if not blocks or self.rng.random() < V6_NEW_40:
            block = (block32 << 8) | self.rng.getrandbits(8)
            if block not in blocks:
                blocks.append(block)
            return block
        return self.rng.choice(blocks)

    def v6_addr(self, vrf, length):
        rng = self.rng
        block32 = self.v6_block_32(vrf)
        if length <= 40:
            return masked(block32 << 96 | rng.getrandbits(96), length, 128)
        block40 = self.v6_block_40(vrf, block32)
        return masked(block40 << 88 | rng.getrandbits(88), length, 128)

    def host_addr(self, vrf):
        rng = self.rng
        subnets = self.host_64.setdefault(vrf, [])
        if not subnets or rng.random() < HOST_NEW_64:
            block40 = self.v6_block_40(vrf, self.v6_block_32(vrf))
            subnets.append(block40 << 24 | rng.getrandbits(24))
        return rng.choice(subnets) << 64 | rng.getrandbits(64)

    def one(self, kind):
        """A new prefix of kind v4, v6 or host, never one made before."""
        family = 0 if kind == "v4" else 1
        if kind == "v4":
            length = self.v4_picker.pick(self.rng)
        elif kind == "v6":
            length = self.v6_picker.pick(self.rng)
        else:
            length = 128
        # The length is kept through retries, so that duplicates do not skew the shares
        while True:
            vrf = self.vrf_picker.pick(self.rng)
            for _ in range(64):
                if kind == "v4":
                    addr = self.v4_addr(vrf, length)
                elif kind == "v6":
                    addr = self.v6_addr(vrf, length)
                else:
                    addr = self.host_addr(vrf)
                key = (vrf, family, length, addr)
                if key not in self.seen:
                    self.seen.add(key)
                    return (vrf, family, length, addr, random_fwd(self.rng))

    def many(self, counts):
        kinds = []
        for kind, count in counts:
            kinds += [kind] * count
        self.rng.shuffle(kinds)
        return [self.one(kind) for kind in kinds]


def line(route):
    vrf, family, length, addr, fwd = route
    width = 32 if family else 8
    return "%d %d %d %0*x %05x\n" % (vrf, family, length, width, addr, fwd)


def header(seed, arguments):
    return ("# Generated by dv/scripts/gen_prefixes.py with seed %d and arguments %s;"
            " do not edit\n" % (seed, " ".join(arguments)))


def write(path, seed, arguments, routes):
    with open(path, "w") as handle:
        handle.write(header(seed, arguments))
        handle.write("# vrf family length address forwarding-index\n")
        for route in routes:
            handle.write(line(route))


def generate(seed, arguments, out_dir):
    parser = argparse.ArgumentParser(prog="gen_prefixes.py")
    parser.add_argument("--vrfs", type=int, required=True)
    parser.add_argument("--v4", type=int, default=0)
    parser.add_argument("--v6", type=int, default=0)
    parser.add_argument("--host", type=int, default=0)
    parser.add_argument("--extra", type=int, default=0,
                        help="more prefixes of the same mix and blocks, for update traces")
    parser.add_argument("--extra-out")
    parser.add_argument("--out", required=True)
    options = parser.parse_args(arguments)
    table = Table(random.Random(seed), options.vrfs)
    total = options.v4 + options.v6 + options.host
    counts = [("v4", options.v4), ("v6", options.v6), ("host", options.host)]
    routes = table.many(counts)
    write(os.path.join(out_dir, options.out), seed, arguments, routes)
    if options.extra:
        # Same shares as the table, so the trace adds what the table holds
        extra = [("v4", options.extra * options.v4 // total),
                 ("v6", options.extra * options.v6 // total)]
        extra.append(("host", options.extra - extra[0][1] - extra[1][1]))
        write(os.path.join(out_dir, options.extra_out), seed, arguments, table.many(extra))
    return routes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, help="one table with these arguments; else every "
                        "committed table")
    parser.add_argument("--out-dir", default=os.path.join(REPO, CASES))
    parser.add_argument("--only", help="committed table to regenerate, by file name")
    options, rest = parser.parse_known_args()
    if options.seed is not None:
        generate(options.seed, rest, options.out_dir)
        return 0
    for name, seed, arguments in STANDARD:
        if options.only and options.only != name:
            continue
        generate(seed, arguments + ["--out", name], options.out_dir)
        print("wrote %s" % os.path.join(options.out_dir, name))
    return 0


if __name__ == "__main__":
    sys.exit(main())
