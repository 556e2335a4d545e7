#!/usr/bin/env python3
"""Replay a node allocator trace (dv/top/tb_alloc_trace.sv) under placement rules.

Each pool is a binary buddy pool built like gbl_node_alloc_pool: the aligned
blocks of its units below the last one, zone by zone, free lists in last-in
first-out order, exact-size blocks with their tails given back as aligned pieces, and the
result pool's reserve. A request is placed when the design's sequencer starts
it and a freed piece goes back when the sequencer takes it, so a rule that
places blocks as the design does hands out the same bases (column "same"). A
request that finds no block waits while its pool has blocks in limbo, as in
the design, and is refused otherwise. The trace after a refusal is the one the
design produced, so figures of a rule that refuses where the design did not
are approximate. A request that the design refused and the rule places is
given back at once, so held figures stay those of the design's trace.
"""

import argparse
import collections
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
STRIDE = 6


def build_pools(build):
    text = open(os.path.join(ROOT, "rtl/cfg", build, "gbl_cfg_pkg.sv")).read()
    rows = [int(v) for v in re.search(r"NodeRows\[Levels\]\s*=\s*'\{([^}]*)\}", text)
            .group(1).replace("\n", " ").split(",")]
    words = int(re.search(r"ResultWords\s*=\s*(\d+)", text).group(1))
    return [2 * r for r in rows[1:]] + [words]


def order_of(units):
    return max(0, (units - 1).bit_length())


class Pool:
    """One buddy pool under a placement rule."""

    def __init__(self, units, is_result, rule):
        self.units = units
        self.usable = units - 1
        self.bits = (units - 1).bit_length()
        self.is_result = is_result
        self.rule = rule
        self.exact_max = rule.get("exact", 32)
        self.zones = 1 if is_result else rule.get("zones", 1)
        self.zone_shift = max(0, self.bits - (self.zones - 1).bit_length())
        self.lists = collections.defaultdict(list)  # (zone, order) -> bases, head last
        self.free_at = {}  # base -> order of a free block
        self.allocated = 0
        self.peak = 0
        self.largest = STRIDE if is_result else STRIDE + 1
        self.largest = min(self.largest, self.usable.bit_length() - 1)
        # Zones of the design: each a share of the usable units rounded to the
        # nearest block of the largest request, merges kept inside a zone, and
        # one zone where a share is smaller than that block. Otherwise zones
        # by the top address bits.
        self.quarters = rule.get("quarters", False)
        if self.quarters and self.usable // self.zones < 1 << self.largest:
            self.zones = 1
        align = 1 << self.largest
        self.starts = [(self.usable * z // self.zones + align // 2) // align * align
                       for z in range(self.zones)] + [self.usable]
        self.starts[0] = 0
        if self.quarters:
            for z in range(self.zones):
                base, end = self.starts[z], self.starts[z + 1]
                while base < end:
                    order = 0
                    while base % (2 << order) == 0 and base + (2 << order) <= end:
                        order += 1
                    self.push(base, order)
                    base += 1 << order
        else:
            base = 0
            for order in range(self.bits, -1, -1):
                if self.usable >> order & 1:
                    self.push(base, order)
                    base += 1 << order

    def zone(self, base):
        if self.quarters:
            return sum(1 for start in self.starts[1:self.zones] if base >= start)
        return base >> self.zone_shift if self.zones > 1 else 0

    def push(self, base, order):
        self.lists[(self.zone(base), order)].append(base)
        self.free_at[base] = order

    def unlink(self, base, order):
        self.lists[(self.zone(base), order)].remove(base)
        del self.free_at[base]

    def rounded(self, units):
        if units > self.exact_max:
            return 1 << order_of(units)
        return units

    def listed(self, order):
        return [z for z in range(self.zones) if self.lists[(z, order)]]

    def pick(self, order, units):
        """List (zone, order) to take a block of at least the order from, or None."""
        large = units > self.rule.get("large_above", 32)
        mode = self.rule.get("mode", "lifo")
        orders = [k for k in range(order, self.bits + 1) if self.listed(k)]
        if not orders:
            return None
        if mode in ("lifo", "addr", "fifo"):
            k = orders[0]
            zones = self.listed(k)
            return (zones[-1] if large and self.rule.get("ends") else zones[0], k)
        # Zones first: small from the lowest zone, large from the highest
        zone_order = range(self.zones - 1, -1, -1) if large else range(self.zones)
        for z in zone_order:
            for k in orders:
                if self.lists[(z, k)]:
                    return (z, k)
        return None

    def take(self, key, large):
        bases = self.lists[key]
        mode = self.rule.get("mode", "lifo")
        if mode == "addr":
            base = max(bases) if large and self.rule.get("ends") else min(bases)
        elif mode == "fifo":
            base = bases[0]
        else:
            base = bases[-1]
        self.unlink(base, key[1])
        return base

    def alloc(self, units, reserve):
        units = self.rounded(units)
        order = order_of(units)
        if units == 0 or order > self.largest:
            return None
        key = self.pick(order, units)
        if key is None:
            return None
        # The reserve holds the last block of the largest order only while
        # nothing larger is free, because a split of a larger block leaves one
        if self.is_result and not reserve and key[1] == self.largest:
            if sum(1 for k in self.free_at.values() if k >= self.largest) == 1:
                return None
        large = units > self.rule.get("large_above", 32)
        base = self.take(key, large)
        k = key[1]
        while k > order:
            k -= 1
            self.push(base + (1 << k), k)
        tail = (1 << order) - units
        piece_base = base + units
        for bit in range(order + 1):
            if tail >> bit & 1:
                self.push(piece_base, bit)
                piece_base += 1 << bit
        self.allocated += units
        self.peak = max(self.peak, self.allocated)
        return base

    def free(self, base, units):
        units = self.rounded(units)
        self.allocated -= units
        for bit in range(units.bit_length() - 1, -1, -1):
            if units >> bit & 1:
                self.free_piece(base, bit)
                base += 1 << bit

    def free_piece(self, base, order):
        while True:
            buddy = base ^ (1 << order)
            if (buddy | ((1 << order) - 1)) >= self.usable or self.free_at.get(buddy) != order:
                break
            merged = base & ~(1 << order)
            if self.quarters and self.zone(merged) != self.zone(merged + (2 << order) - 1):
                break
            self.unlink(buddy, order)
            base &= ~(1 << order)
            order += 1
        self.push(base, order)

    def free_units(self):
        return sum(1 << k for k in self.free_at.values())

    def largest_free(self):
        return max(self.free_at.values(), default=-1)


def replay_pool(path, units, is_result, rule):
    """Replay one pool's trace; returns the pool and its counts."""
    pool = Pool(units, is_result, rule)
    counts = collections.Counter()
    current = None  # request in the design's slot: [raw, held, reserve, replay base]
    waiting = []
    design_live = {}  # design base -> request
    freeing = None  # block whose pieces the design is taking: [request, design base, whole]
    limbo = 0

    def place(request):
        base = pool.alloc(request[0], request[2])
        if base is not None:
            request[3] = base
        return base is not None

    def settle():
        nonlocal waiting
        still = []
        for request in waiting:
            if place(request):
                continue
            if limbo or freeing:
                still.append(request)
            else:
                counts["refused"] += 1
                request[3] = "refused"
        waiting = still

    with open(path) as handle:
        for line in handle:
            fields = line.split()
            kind = fields[0]
            if kind == "R":
                current = [int(fields[2]), int(fields[3]), int(fields[4]), None]
                counts["requests"] += 1
            elif kind in ("S", "X"):
                if current is None or current[3] is not None or current in waiting:
                    continue
                if kind == "X":
                    counts["design_refused"] += 1
                if place(current):
                    # The design's trace goes on without this block, so it is
                    # given back at once. Had the add gone through, it would
                    # hold the block and free its array's old one instead.
                    if kind == "X":
                        pool.free(current[3], current[0])
                    continue
                if kind == "S" and (limbo or freeing):
                    waiting.append(current)
                else:
                    counts["refused"] += 1
                    current[3] = "refused"
            elif kind == "G":
                base = int(fields[2])
                design_live[base] = current
                counts["same"] += current[3] == base
            elif kind == "B":
                request = design_live.pop(int(fields[2]), None)
                if request is None:
                    counts["unmatched"] += 1
                    continue
                freeing = [request, int(fields[2]), False]
            elif kind == "Q":
                if freeing is None:
                    continue
                request, design_base, whole = freeing
                base, order = int(fields[2]), int(fields[3])
                held = pool.rounded(request[0])
                if isinstance(request[3], int):
                    if held == request[1]:
                        pool.free_piece(request[3] + base - design_base, order)
                        pool.allocated -= 1 << order
                    elif not whole:
                        pool.free(request[3], request[0])
                        freeing[2] = True
                elif request in waiting:
                    waiting.remove(request)
                if base + (1 << order) >= design_base + request[1]:
                    freeing = None
                settle()
            elif kind == "L":
                limbo = int(fields[2])
                settle()
    counts["refused"] += len(waiting)
    return pool, counts


def replay(trace, build, rule, scale=1.0, above=False):
    sizes = build_pools(build)
    if above:
        sizes = [units + units // 8 for units in sizes[:-1]] + sizes[-1:]
    sizes = [max(4, int(units * scale)) for units in sizes[:-1]] + sizes[-1:]
    pools = []
    totals = collections.Counter()
    for index, units in enumerate(sizes):
        pool, counts = replay_pool(f"{trace}.pool{index}", units, index == len(sizes) - 1, rule)
        pools.append((pool, counts))
        totals.update(counts)
    return pools, totals


# Placement rules: exact sizes up to "exact" units (32 by default), lists
# taken last in first out, by lowest address ("addr", with "ends" the largest
# address for large requests) or oldest first ("fifo"), and "zones" zones per
# node pool where small requests take the lowest zone with a block and large
# ones the highest, by the top address bits or, with "quarters", by the
# design's bounds. "ends2" is two zones searched by order first.
RULES = {
    "exact32": {"zones": 1},
    "exact16": {"exact": 16},
    "exact8": {"exact": 8},
    "exact4": {"exact": 4},
    "pow2": {"exact": 0},
    "exact64": {"exact": 64},
    "fifo": {"mode": "fifo"},
    "addr": {"mode": "addr"},
    "addr_ends": {"mode": "addr", "ends": True},
    "ends2": {"zones": 2, "ends": True},
    "zones2": {"mode": "zones", "zones": 2},
    "zones4": {"mode": "zones", "zones": 4},
    "zones4_quarters": {"mode": "zones", "zones": 4, "quarters": True},
    "zones8": {"mode": "zones", "zones": 8},
    "zones2_exact16": {"mode": "zones", "zones": 2, "exact": 16},
    "zones4_exact16": {"mode": "zones", "zones": 4, "exact": 16},
    "zones8_exact16": {"mode": "zones", "zones": 8, "exact": 16},
    "zones4_small8": {"mode": "zones", "zones": 4, "large_above": 8},
    "zones4_small16": {"mode": "zones", "zones": 4, "large_above": 16},
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace", help="trace name, without its .pool<N> ending")
    parser.add_argument("--build", default="large", choices=["large", "small"])
    parser.add_argument("--rules", default=",".join(RULES))
    parser.add_argument("--log", help="the run's log, for bits per prefix from its BITS line")
    parser.add_argument("--scale", type=float, default=1.0,
                        help="node pools cut to this share of their units, to compare margins")
    parser.add_argument("--above", action="store_true",
                        help="node pools one eighth over their bank's depth, before --scale")
    options = parser.parse_args()
    prefixes = unit_bits = word_bits = 0
    if options.log:
        text = open(options.log, errors="replace").read()
        found = re.search(r"BITS \w+ build: \d+ IPv4 prefixes loaded of (\d+).*?half rows x (\d+)"
                          r" bits.*?words x (\d+) bits", text)
        if not found:
            sys.exit(f"{options.log}: no BITS line")
        prefixes, unit_bits, word_bits = (int(v) for v in found.groups())
    print(f"{'rule':<16} {'refused':>8} {'design':>7} {'same':>7} {'peak node':>10} "
          f"{'held node':>10} {'held result':>11} {'bits':>6}  notes")
    for name in options.rules.split(","):
        pools, totals = replay(options.trace, options.build, RULES[name], options.scale,
                               options.above)
        node = sum(p.allocated for p, _ in pools[:-1])
        peak = sum(p.peak for p, _ in pools[:-1])
        result = pools[-1][0].allocated
        bits = ""
        # Bits per prefix divide the units held by every prefix of the load,
        # placed or not, so that rules that refuse different adds compare
        if prefixes:
            bits = f"{(node * unit_bits + result * word_bits) / prefixes:.1f}"
        notes = []
        fullest = max(range(len(pools) - 1), key=lambda i: pools[i][0].peak / pools[i][0].usable)
        notes.append(f"peak {100.0 * pools[fullest][0].peak / pools[fullest][0].usable:.0f} % "
                     f"in pool {fullest}")
        for index, (p, counts) in enumerate(pools):
            if counts["refused"]:
                notes.append(f"pool {index} {counts['refused']} refused at "
                             f"{100.0 * p.allocated / p.usable:.0f} % held")
        if totals["unmatched"]:
            notes.append(f"{totals['unmatched']} frees unmatched")
        print(f"{name:<16} {totals['refused']:>8} {totals['design_refused']:>7} "
              f"{totals['same']:>7} {peak:>10} "
              f"{node:>10} {result:>11} {bits:>6}  {'; '.join(notes)}")


if __name__ == "__main__":
    main()
