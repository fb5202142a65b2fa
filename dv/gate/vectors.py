#!/usr/bin/env python3
import argparse
import sys

EVENT_PERIOD = 36
LANE_WORD_DIGITS = 16
OUT_WORD_DIGITS = 32
BEAT_TRAILER = 3
OUT_USER = {"H": 1, "K": 2, "R": 3}


def fail(message):
    print(f"FAIL vectors: {message}")
    sys.exit(1)


def read_stimulus(path):
    writes = []
    slots = []
    frames = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#") or words[0] in ("T", "U"):
                continue
            where = f"{path}:{number}"
            if words[0] == "C":
                if slots or len(words) != 3:
                    fail(f"{where}: bad C line")
                writes.append((int(words[1], 16), int(words[2], 16)))
            elif words[0] == "E":
                slot = int(words[1])
                if len(words) != 2 or (slots and slot <= slots[-1]):
                    fail(f"{where}: bad E line")
                slots.append(slot)
            elif words[0] == "L":
                if not slots or len(words) < 3:
                    fail(f"{where}: bad L line")
                beats = []
                for word in words[3:]:
                    if word == "-":
                        beats.append(None)
                        continue
                    inverted = word.endswith("!")
                    digits = word.rstrip("!")
                    if len(digits) != LANE_WORD_DIGITS:
                        fail(f"{where}: bad beat {word}")
                    data = int(digits, 16)
                    last = ((data >> 62) == BEAT_TRAILER) != inverted
                    beats.append((data, last))
                frames.append((slots[-1], int(words[1]), int(words[2]), beats))
            else:
                fail(f"{where}: unknown line kind {words[0]}")
    return writes, frames


def schedule(frames, lanes):
    # Slot k starts 36 k cycles after the first slot, a frame starts skew
    # cycles after its slot, and never before the lane's previous frame ends.
    free = [0] * lanes
    beats = []
    for slot, lane, skew, words in frames:
        if lane >= lanes:
            fail(f"lane {lane} outside the {lanes} lanes of this size")
        at = max(EVENT_PERIOD * slot + skew, free[lane])
        for word in words:
            if word is not None:
                beats.append((lane, at, word[0], word[1]))
            at += 1
        free[lane] = at
    return sorted(beats, key=lambda beat: (beat[0], beat[1]))


def read_expected(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2 or words[0] not in OUT_USER or len(words[1]) != OUT_WORD_DIGITS:
                fail(f"{path}:{number}: not a beat line")
            beats.append((OUT_USER[words[0]], words[0] == "R", int(words[1], 16)))
    return beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stimulus")
    parser.add_argument("expected")
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--out", required=True, help="prefix of the bench files")
    args = parser.parse_args()

    writes, frames = read_stimulus(args.stimulus)
    beats = schedule(frames, args.lanes)
    expected = read_expected(args.expected)

    # One record a line for $fscanf in the bench.
    with open(f"{args.out}.writes", "w") as handle:
        for address, data in writes:
            handle.write(f"{address:x} {data:08x}\n")
    with open(f"{args.out}.beats", "w") as handle:
        for lane, at, data, last in beats:
            handle.write(f"{lane} {at} {int(last)} {data:016x}\n")
    with open(f"{args.out}.expected", "w") as handle:
        for user, last, data in expected:
            handle.write(f"{user} {int(last)} {data:032x}\n")
    print(f"{len(writes)} writes, {len(beats)} lane beats, {len(expected)} expected beats")


if __name__ == "__main__":
    main()
