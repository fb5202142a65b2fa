from dataclasses import dataclass, field

import mtf_formats as fmt


# RECORDS
@dataclass
class LaneFrame:
    lane: int
    skew: int
    tokens: list            # (beat, tlast) per cycle, beat None for an idle cycle


@dataclass
class StimEvent:
    slot: int
    frames: dict = field(default_factory=dict)     # lane -> LaneFrame
    truths: list = field(default_factory=list)     # one dict per T line
    stub_truth: dict = field(default_factory=dict)  # particle id -> [(lane, stub index)]


@dataclass
class Stim:
    writes: list = field(default_factory=list)     # (addr, data)
    events: list = field(default_factory=list)


@dataclass
class LaneBeat:
    cycle: int
    beat: int
    tlast: bool
    event: int              # index into Stim.events
    stub_index: int         # position among the stub beats of its L line, else -1


def default_tlast(beat):
    return fmt.beat_type(beat) == fmt.BEAT_TRAILER


def make_tokens(beats, inverted=()):
    """Tokens of a frame sent without gaps; inverted lists beat positions whose tlast flips."""
    return [(beat, default_tlast(beat) ^ (index in inverted)) for index, beat in enumerate(beats)]


# READER
def _parse_value(text):
    for convert in (int, float):
        try:
            return convert(text)
        except ValueError:
            pass
    return text


def read_stim(path):
    stim = Stim()
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            kind = words[0]
            where = f"{path}:{number}"
            if kind == "C":
                if current is not None or len(words) != 3:
                    raise ValueError(f"{where}: C line after an event or malformed")
                stim.writes.append((int(words[1], 16), int(words[2], 16)))
            elif kind == "E":
                slot = int(words[1])
                if stim.events and slot <= stim.events[-1].slot:
                    raise ValueError(f"{where}: slots must increase")
                current = StimEvent(slot)
                stim.events.append(current)
            elif kind == "L":
                if current is None:
                    raise ValueError(f"{where}: L line before the first E line")
                lane, skew = int(words[1]), int(words[2])
                if not 0 <= lane < fmt.N_LANE or skew < 0 or lane in current.frames:
                    raise ValueError(f"{where}: bad or repeated lane")
                tokens = []
                for token in words[3:]:
                    if token == "-":
                        tokens.append((None, False))
                        continue
                    flip = token.endswith("!")
                    digits = token.rstrip("!")
                    if len(digits) != 16:
                        raise ValueError(f"{where}: beat {token} is not 16 hex digits")
                    beat = int(digits, 16)
                    tokens.append((beat, default_tlast(beat) ^ flip))
                current.frames[lane] = LaneFrame(lane, skew, tokens)
            elif kind == "T":
                if current is None or int(words[1]) != current.slot:
                    raise ValueError(f"{where}: T line outside its event")
                current.truths.append({key: _parse_value(value) for key, value in
                                       (item.split("=", 1) for item in words[2:])})
            elif kind == "U":
                if current is None or int(words[1]) != current.slot:
                    raise ValueError(f"{where}: U line outside its event")
                refs = [tuple(int(part) for part in item.split(":")) for item in words[3:]]
                current.stub_truth[int(words[2])] = refs
            else:
                raise ValueError(f"{where}: unknown line kind {kind}")
    return stim


# WRITER
def write_stim(path, stim):
    with open(path, "w") as handle:
        for addr, data in stim.writes:
            handle.write(f"C {addr:x} {data:08x}\n")
        for event in stim.events:
            handle.write(f"E {event.slot}\n")
            for lane in sorted(event.frames):
                frame = event.frames[lane]
                words = []
                for beat, tlast in frame.tokens:
                    if beat is None:
                        words.append("-")
                    else:
                        words.append(f"{beat:016x}" + ("!" if tlast != default_tlast(beat) else ""))
                handle.write(f"L {lane} {frame.skew} {' '.join(words)}\n")
            for truth in event.truths:
                items = " ".join(f"{key}={_format_value(value)}" for key, value in truth.items())
                handle.write(f"T {event.slot} {items}\n")
            for particle, refs in event.stub_truth.items():
                items = " ".join(f"{lane}:{index}" for lane, index in refs)
                handle.write(f"U {event.slot} {particle} {items}\n")


def _format_value(value):
    if isinstance(value, float):
        return f"{value:.9g}"
    return str(value)


# LANE TIMING
def lane_beats(stim):
    """Beats of every lane with their cycles, counted from the first slot.

    A lane sends one token per cycle. A frame whose start comes before the
    end of the lane's previous frame starts right after it.
    """
    lanes = [[] for _ in range(fmt.N_LANE)]
    free = [0] * fmt.N_LANE
    for index, event in enumerate(stim.events):
        for lane, frame in event.frames.items():
            cycle = max(fmt.EVENT_PERIOD * event.slot + frame.skew, free[lane])
            stub_index = 0
            for beat, tlast in frame.tokens:
                if beat is not None:
                    is_stub = fmt.beat_type(beat) == fmt.BEAT_STUB
                    lanes[lane].append(LaneBeat(cycle, beat, tlast, index,
                                                stub_index if is_stub else -1))
                    stub_index += is_stub
                cycle += 1
            free[lane] = cycle
    return lanes


# BEATS FILES
def read_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2 or words[0] not in fmt.OUT_KIND or len(words[1]) != 32:
                raise ValueError(f"{path}:{number}: not a beat line")
            beats.append((words[0], int(words[1], 16)))
    return beats


def write_beats(path, beats):
    with open(path, "w") as handle:
        for kind, beat in beats:
            handle.write(f"{kind} {beat:032x}\n")
