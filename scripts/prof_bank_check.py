#!/usr/bin/env python3
"""Work the four-bank map of the final profiles through every profile size.

Prints, for the bit-reversed write order and the natural read order, whether
accesses of consecutive clocks change bank, the largest number of words that
wait in the write buffer and the longest wait, both by an exhaustive search
over every bank sequence without a repeat and by simulation of the real
sequences, and whether live profiles of different sizes share a location.
The search is repeated with writes that may repeat a bank, where the bound
must fail, to show that the search can find a fault.
Exits 1 if any check fails.
"""
import random
import sys

ADDRESS_BITS = 11
SIZES = (6, 8, 9)
BANKS = 4
SEED = 1
RANDOM_RUNS = 100


def reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def bank(address, bits):
    return ((address >> (bits - 1)) & 1) << 1 | (address & 1)


def row(address, bits):
    high = address >> bits
    low = (address & ((1 << (bits - 1)) - 1)) >> 1
    return (high << (bits - 2)) | low


def write_banks(bits):
    return [bank(reverse(beat, bits), bits) for beat in range(1 << bits)]


def read_banks(bits):
    return [bank(word, bits) for word in range(1 << bits)]


def no_repeat(sequence):
    return all(first != second for first, second in zip(sequence, sequence[1:]))


def order_checks():
    failures = 0
    for first in SIZES:
        for second in SIZES:
            for name, banks in (("write", write_banks), ("read", read_banks)):
                joined = banks(first) + banks(second)
                passed = no_repeat(joined)
                failures += not passed
                print(f"{name} order, size {1 << first} then {1 << second}: "
                      f"{'no repeat' if passed else 'REPEATED BANK'}")
    return failures


def step(waiting, read_bank, arrival_bank):
    """One clock: every bank that is not read writes its oldest word."""
    queue = [(word_bank, age + 1) for word_bank, age in waiting]
    if arrival_bank is not None:
        queue.append((arrival_bank, 0))
    kept = []
    written = set()
    longest = 0
    for word_bank, age in queue:
        if word_bank != read_bank and word_bank not in written:
            written.add(word_bank)
            longest = max(longest, age)
        else:
            kept.append((word_bank, age))
    return tuple(kept), longest


def exhaustive(writes_repeat=False):
    """Reads and writes take any bank, or none, but never one bank twice in a row."""
    choices = [None] + list(range(BANKS))
    start = (None, None, ())
    seen = {start}
    frontier = [start]
    most_words = 0
    longest = 0
    while frontier:
        following = []
        for last_read, last_write, waiting in frontier:
            for read_bank in choices:
                if read_bank is not None and read_bank == last_read:
                    continue
                for arrival_bank in choices:
                    if (not writes_repeat and arrival_bank is not None
                            and arrival_bank == last_write):
                        continue
                    kept, wait = step(waiting, read_bank, arrival_bank)
                    most_words = max(most_words, len(kept))
                    longest = max(longest, wait)
                    if len(kept) > 4:
                        return len(kept), longest, len(seen)
                    state = (read_bank, arrival_bank, kept)
                    if state not in seen:
                        seen.add(state)
                        following.append(state)
        frontier = following
    return most_words, longest, len(seen)


def simulate(writer_sizes, reader_sizes, reader_start, rng):
    """Back-to-back jobs against passes with the detector's gap, optional random gaps."""
    writes = []
    for bits in writer_sizes:
        for bank_index in write_banks(bits):
            if rng is not None:
                writes.extend([None] * (rng.random() < 0.2))
            writes.append(bank_index)
    reads = [None] * reader_start
    for bits in reader_sizes:
        reads.extend(read_banks(bits))
        reads.extend([None] * (2 + (rng.randrange(4) if rng is not None else 0)))
    length = max(len(writes), len(reads)) + 4
    writes.extend([None] * (length - len(writes)))
    reads.extend([None] * (length - len(reads)))
    waiting = ()
    most_words = 0
    longest = 0
    waited = 0
    for read_bank, arrival_bank in zip(reads, writes):
        kept, wait = step(waiting, read_bank, arrival_bank)
        waited += any(age == 0 for _, age in kept)
        most_words = max(most_words, len(kept))
        longest = max(longest, wait)
        waiting = kept
    return most_words, longest, waited


def simulation_checks():
    failures = 0
    rng = random.Random(SEED)
    for writer in SIZES:
        for reader in SIZES:
            most_words = longest = waited = 0
            span = 1 << max(writer, reader)
            for reader_start in range(span + 4):
                words, wait, count = simulate((writer,) * 4, (reader,) * 4, reader_start, None)
                most_words = max(most_words, words)
                longest = max(longest, wait)
                waited = max(waited, count)
            for _ in range(RANDOM_RUNS):
                writer_sizes = [rng.choice((writer, reader)) for _ in range(4)]
                reader_sizes = [rng.choice((writer, reader)) for _ in range(4)]
                words, wait, _ = simulate(writer_sizes, reader_sizes, rng.randrange(2 * span), rng)
                most_words = max(most_words, words)
                longest = max(longest, wait)
            passed = most_words <= 1 and longest <= 1
            failures += not passed
            print(f"writer size {1 << writer}, reader size {1 << reader}: "
                  f"at most {most_words} word waiting, longest wait {longest} clock, "
                  f"up to {waited} words waited in one run "
                  f"{'ok' if passed else 'FAILED'}")
    return failures


def locations(base, bits):
    return {(bank(address, bits), row(address, bits))
            for address in range(base, base + (1 << bits))}


def map_checks():
    failures = 0
    for bits in SIZES:
        places = {(bank(address, bits), row(address, bits))
                  for address in range(1 << ADDRESS_BITS)}
        passed = len(places) == 1 << ADDRESS_BITS and all(
            place_row < (1 << (ADDRESS_BITS - 2)) for _, place_row in places)
        failures += not passed
        print(f"size {1 << bits}: four banks of 512 rows, one word a location "
              f"{'ok' if passed else 'FAILED'}")
    for small in SIZES:
        for large in SIZES:
            if small >= large:
                continue
            clashes = 0
            for large_base in range(0, 1 << ADDRESS_BITS, 1 << large):
                taken = locations(large_base, large)
                for small_base in range(0, 1 << ADDRESS_BITS, 1 << small):
                    if large_base <= small_base < large_base + (1 << large):
                        continue
                    clashes += bool(taken & locations(small_base, small))
            failures += clashes != 0
            print(f"live profiles of sizes {1 << small} and {1 << large}: "
                  f"{clashes} shared locations {'ok' if clashes == 0 else 'FAILED'}")
    return failures


def main():
    failures = order_checks()
    most_words, longest, states = exhaustive()
    passed = most_words <= 1 and longest <= 1
    failures += not passed
    print(f"any sequences without a repeated bank ({states} states): at most {most_words} "
          f"word waiting, longest wait {longest} clock {'ok' if passed else 'FAILED'}")
    most_words, _, _ = exhaustive(writes_repeat=True)
    passed = most_words > 1
    failures += not passed
    print(f"writes that may repeat a bank: {most_words} words held before the search stops "
          f"{'ok, the bound needs the write order' if passed else 'FAILED, the search is blind'}")
    failures += simulation_checks()
    failures += map_checks()
    print(f"{failures} checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
