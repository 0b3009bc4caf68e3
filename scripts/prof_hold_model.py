#!/usr/bin/env python3
"""Cycle model of the four-bank final profiles with claims, resets and a data shadow, with two injected faults."""
import random
import sys
from collections import deque

BLOCKS = 32
CLOCKS = 40000
SEEDS = 20


def reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def bank(address, bits):
    return ((address >> (bits - 1)) & 1) << 1 | (address & 1)


def row(address, bits):
    return ((address >> bits) << (bits - 2)) | ((address & ((1 << (bits - 1)) - 1)) >> 1)


class FinalArray:
    def __init__(self, drop_clash=False):
        self.drop_clash = drop_clash
        self.reset()

    def reset(self):
        self.size = [6] * BLOCKS
        self.hold = None
        self.read_reg = None
        self.select_reg = None
        self.select_data = None
        self.cells = {}

    def clock(self, write, read):
        event = {"accesses": {}, "stuck": False, "data": None, "held": False,
                 "read_bank": None, "write_bank": None}

        # data clock
        if self.select_reg is not None:
            event["data"] = (self.select_reg[2], self.select_data)

        # macro access
        read_bank = None
        if self.read_reg is not None:
            read_bank, read_row, _ = self.read_reg
            event["accesses"].setdefault(read_bank, []).append("read")
            self.select_data = self.cells.get((read_bank, read_row))
        event["read_bank"] = read_bank

        # held word
        if self.hold is not None:
            held_bank, held_row, held_data = self.hold
            event["accesses"].setdefault(held_bank, []).append("held")
            self.cells[(held_bank, held_row)] = held_data
            event["stuck"] = held_bank == read_bank

        # new write
        new_hold = None
        if write is not None:
            address, bits, data = write
            self.size[address >> 6] = bits
            write_bank, write_row = bank(address, bits), row(address, bits)
            event["write_bank"] = write_bank
            if write_bank == read_bank:
                if not self.drop_clash:
                    new_hold = (write_bank, write_row, data)
                    event["held"] = True
            else:
                event["accesses"].setdefault(write_bank, []).append("write")
                self.cells[(write_bank, write_row)] = data
        self.hold = new_hold

        # request clock
        self.select_reg = self.read_reg
        if read is not None:
            bits = self.size[read >> 6]
            self.read_reg = (bank(read, bits), row(read, bits), read)
        else:
            self.read_reg = None
        return event


def run(seed, sizes, pause=0.05, preparation=(3, 40), reset_rate=0.0,
        repeat_rate=0.0, drop_clash=False):
    rng = random.Random(seed)
    array = FinalArray(drop_clash)
    shadow = {}
    failures = []
    claims = [None] * BLOCKS
    occasions = iter(sizes)
    bits = None
    jobs_left = 0
    job_index = 0
    beat = None
    base = 0
    profile = 0
    next_profile = 0
    gap = 0
    announced = deque()
    reader = None
    reader_wait = 0
    expected = {}
    last_read_bank = None
    last_write_bank = None
    held_bank = None
    counts = {"held": 0, "resets": 0, "resets_holding": 0, "profiles": 0}

    for clock in range(CLOCKS):
        # reset
        if reset_rate and rng.random() < reset_rate:
            counts["resets"] += 1
            counts["resets_holding"] += array.hold is not None
            array.reset()
            claims = [None] * BLOCKS
            announced.clear()
            reader = None
            beat = None
            jobs_left = 0
            expected.clear()
            last_read_bank = last_write_bank = held_bank = None
            continue

        # writer
        write = None
        if beat is None and gap == 0:
            if jobs_left == 0:
                bits = next(occasions, None)
                jobs_left = 2 * (2048 >> bits) if bits else 0
                job_index = 0
            if jobs_left:
                slot_base = (job_index % (2048 >> bits)) << bits
                blocks = range(slot_base >> 6, (slot_base >> 6) + max(1, (1 << bits) >> 6))
                if all(claims[block] is None for block in blocks):
                    for block in blocks:
                        claims[block] = next_profile
                    base, profile, beat = slot_base, next_profile, 0
                    next_profile += 1
                    jobs_left -= 1
                    job_index += 1
        elif gap:
            gap -= 1
        if beat is not None and not (beat and rng.random() < pause):
            address = base + reverse(beat, bits)
            data = rng.getrandbits(32)
            write = (address, bits, data)
            shadow[address] = data
            beat += 1
            if beat == 1 << bits:
                announced.append((clock + 5, base, bits, profile))
                beat = None
                gap = rng.choice((0, 0, 0, rng.randrange(1, 20)))

        # reader
        read = None
        if reader is None and announced and announced[0][0] <= clock:
            if reader_wait == 0:
                reader_wait = rng.randrange(*preparation)
            reader_wait -= 1
            if reader_wait == 0:
                _, read_base, read_bits, read_profile = announced.popleft()
                reader = [read_base, read_bits, 0, read_profile]
        elif reader is not None:
            read_base, read_bits, word, read_profile = reader
            if repeat_rate and word and rng.random() < repeat_rate:
                read = read_base + word - 1
            else:
                read = read_base + word
                reader[2] += 1
                if reader[2] == 1 << read_bits:
                    claims = [None if owner == read_profile else owner for owner in claims]
                    reader = None
                    counts["profiles"] += 1
        if read is not None:
            expected[clock + 2] = (read, shadow.get(read))

        event = array.clock(write, read)
        counts["held"] += event["held"]

        # bank rules
        if event["read_bank"] is not None and event["read_bank"] == last_read_bank:
            failures.append((clock, "read bank repeated"))
        if event["write_bank"] is not None and event["write_bank"] == last_write_bank:
            failures.append((clock, "write bank repeated"))
        if held_bank is not None and event["read_bank"] == held_bank:
            failures.append((clock, "held bank read"))
        for bank_index, accesses in event["accesses"].items():
            if len(accesses) > 1:
                failures.append((clock, "bank accessed twice"))
        if event["stuck"]:
            failures.append((clock, "held word stuck"))
        last_read_bank = event["read_bank"]
        last_write_bank = event["write_bank"]
        held_bank = array.hold[0] if array.hold else None

        # data
        if clock in expected:
            address, value = expected.pop(clock)
            if event["data"] != (address, value):
                failures.append((clock, "wrong data"))
    return failures, counts


def main():
    failed = 0
    cases = (
        ("one size, 64 words", dict(sizes=[6] * 6)),
        ("one size, 256 words", dict(sizes=[8] * 4)),
        ("one size, 512 words", dict(sizes=[9] * 4)),
        ("size change every occasion", dict(sizes=[6, 9, 8, 6, 8, 9, 6, 6, 9])),
        ("slow reader, size changes", dict(sizes=[9, 6, 8, 6, 9], preparation=(50, 400))),
        ("resets in traffic", dict(sizes=[6, 9, 8, 6, 8, 9] * 3, reset_rate=0.002)),
    )
    for name, options in cases:
        failures = []
        totals = {}
        for seed in range(SEEDS):
            found, counts = run(seed, **options)
            failures += found
            for key, value in counts.items():
                totals[key] = totals.get(key, 0) + value
        failed += bool(failures)
        print(f"{name}: {totals}, {len(failures)} failures {'ok' if not failures else failures[:3]}")

    # injected faults, each must be seen
    for name, options in (
        ("reader repeats an address", dict(sizes=[6, 8, 9] * 3, repeat_rate=0.3)),
        ("clashing write dropped", dict(sizes=[6, 8, 9] * 3, drop_clash=True)),
    ):
        kinds = set()
        for seed in range(5):
            found, _ = run(seed, **options)
            kinds.update(kind for _, kind in found)
        failed += not kinds
        print(f"fault, {name}: seen by {sorted(kinds) if kinds else 'nothing, FAILED'}")
    print(f"{failed} checks failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
