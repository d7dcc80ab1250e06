#!/usr/bin/env python3
"""Choose the function columns of the 4 KiB leaf-cache set hash (FuncSpread in bsp_xlat_pkg).

A set is the XOR of the page number folded SetW bits at a time and one column per set function
bit. A column set is kept only if functions whose pages lie at the same address, or a power of
two apart, get distinct sets, for leaves and for table pointers alike. Among the kept ones, the
script prints the one that overflows the fewest ways over a family of layouts of 64 functions
with six pages each (other regular strides and random 2 MiB regions), and then the one with the
fewest regular layouts that overflow at all.
"""
import collections
import itertools
import random

PAGE_W = 27
REGION_W = 18
WAYS = 8


def fold(value, set_w):
    folded = 0
    while value:
        folded ^= value & ((1 << set_w) - 1)
        value >>= set_w
    return folded


def rank(columns, set_w):
    rows = list(columns)
    found = 0
    for bit in range(set_w):
        pivots = [row for row in rows if row >> bit & 1]
        if not pivots:
            continue
        pivot = pivots[0]
        rows.remove(pivot)
        rows = [row ^ pivot if row >> bit & 1 else row for row in rows]
        found += 1
    return found


def distinct_at_every_stride(columns, set_w, func_w):
    for width in (PAGE_W, REGION_W):
        for shift in range(width + 1):
            shifted = [fold((1 << (i + shift)) & ((1 << width) - 1), set_w) for i in range(func_w)]
            if rank([c ^ s for c, s in zip(columns, shifted)], set_w) < func_w:
                return False
    return True


def spread(columns, func):
    value = 0
    for i, column in enumerate(columns):
        if func >> i & 1:
            value ^= column
    return value


def layouts():
    family = {}
    strides = {1 << k for k in range(PAGE_W)}
    strides |= {(1 << a) + (1 << b) for a in range(14) for b in range(a + 1, 16)}
    strides |= {(1 << a) - (1 << b) for a in range(2, 16) for b in range(a - 1)}
    strides |= set(range(3, 80, 2))
    for stride in sorted(strides):
        family[f"stride {stride}"] = lambda f, s=stride: [0x12000 + f * s + i for i in range(6)]
    for draw in range(30):
        placer = random.Random(100 + draw)
        regions = [placer.randrange(1 << 18) for _ in range(64)]
        family[f"random {draw}"] = lambda f, r=regions: [(r[f] << 9) + i for i in range(6)]
    return family


def overflow(columns, set_w, family):
    total = 0
    regular = 0
    for name, pages_of in family.items():
        count = collections.Counter()
        for func in range(64):
            regions = set()
            for page in pages_of(func):
                page &= (1 << PAGE_W) - 1
                count[fold(page, set_w) ^ spread(columns, func)] += 1
                regions.add(page >> 9)
            for region in regions:
                count[fold(region, set_w) ^ spread(columns, func) ^ (1 << (set_w - 1))] += 1
        excess = sum(max(0, n - WAYS) for n in count.values())
        total += excess
        if excess and not name.startswith("random"):
            regular += 1
    return total, regular


def main():
    small = next(c for c in itertools.product(range(8), repeat=2)
                 if distinct_at_every_stride(list(c), 3, 2))
    print("reduced size (3 set bits, 2 function bits):", list(small))

    draws = random.Random(1)
    kept = []
    for _ in range(3000000):
        columns = [draws.randrange(128) for _ in range(6)]
        if distinct_at_every_stride(columns, 7, 6):
            kept.append(columns)
        if len(kept) >= 150:
            break
    print(f"full size: {len(kept)} column sets kept, scoring")
    family = layouts()
    best = min(kept, key=lambda c: (overflow(c, 7, family), c))
    total, regular = overflow(best, 7, family)
    print("full size (7 set bits, 6 function bits):", best)
    print(f"{total} ways over in all, {regular} regular layouts overflow")


if __name__ == "__main__":
    main()
