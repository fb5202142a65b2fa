#!/usr/bin/env bash
set -euo pipefail
dir=$1
python3 model/toysim.py --events 20 --seed 73 --muons 10 --noise 100 --out "$dir/clean.hex"

# Every zero field of every lane beat filled with random bits, and every CRC
# taken again over the beats as sent. The model must give the same beats as
# for the clean stimulus, because the zero fields are not checked.
python3 - "$dir/clean.hex" "$dir/stim.hex" <<'PYTHON'
import sys

import numpy as np

sys.path.insert(0, "model")
import mtf_formats as fmt
import stim as stimfile

ZERO_FIELDS = {fmt.BEAT_HEADER: (36, 22), fmt.BEAT_STUB: (32, 30), fmt.BEAT_TRAILER: (22, 40)}

rng = np.random.default_rng(74)
stim = stimfile.read_stim(sys.argv[1])
for event in stim.events:
    for frame in event.frames.values():
        sent = []
        for position, (beat, tlast) in enumerate(frame.tokens):
            if beat is None:
                continue
            kind = fmt.beat_type(beat)
            lsb, width = ZERO_FIELDS[kind]
            if fmt.field(beat, lsb, width) != 0:
                raise SystemExit("lane_reserved_bits: a zero field of the clean stimulus is set")
            junk = int(rng.integers(1, 1 << width, dtype=np.uint64))
            if kind == fmt.BEAT_TRAILER:
                crc = fmt.crc16_beats_fast(sent)
                beat = (beat & ~fmt.mask(fmt.CRC_W)) | crc
            beat |= junk << lsb
            sent.append(beat)
            frame.tokens[position] = (beat, tlast)
stimfile.write_stim(sys.argv[2], stim)
PYTHON
python3 model/mtf_model.py "$dir/clean.hex" --out "$dir/clean.exp"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
if ! cmp -s "$dir/clean.exp" "$dir/stim.exp"; then
  echo "lane_reserved_bits: the model output changes with the zero fields" >&2
  exit 1
fi
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
