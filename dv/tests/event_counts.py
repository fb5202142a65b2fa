#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import case_stim  # noqa: E402
import mtf_calendar  # noqa: E402
import stim as stimfile  # noqa: E402


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="The model's LIST_FULL_CNT, FIT_DROP_CNT and KF_SAT of each released event.")
    parser.add_argument("stim", help="stimulus file")
    args = parser.parse_args(argv)
    try:
        results = case_stim.model_events(stimfile.read_stim(args.stim))
    except mtf_calendar.PhaseError as problem:
        raise SystemExit(f"event_counts: {problem}, and the stimulus does not give the phase")

    # KF_SAT follows every started fit, selected or not
    for index, (ev, _, fits, flags) in enumerate(results):
        saturated = any(fields["sat"] for fields in fits)
        print(f"EVENT {index} LIST_FULL_CNT {ev.list_full_count} "
              f"FIT_DROP_CNT {flags['fit_drop']} KF_SAT {int(saturated)}")


if __name__ == "__main__":
    main()
