"""Accuracy of opah_shaper against SciPy's float64 sosfilt: for each case with a <case>.ref from the
reference model, the largest |out_data - sosfilt| of the block's own outputs (<case>.out, written by
the top-level bench) on the samples where the target applies (not clamped), printed beside the
specification's worst-case bound (internal bound of the .ref + 0.5 LSB output rounding). Fails above
the requirement (2 LSB), also where that bound is above 2 LSB; above the bound itself; when a .ref
gives no bound; and when no case gives a figure.

A case named in --known-missed is a known missed target (README known issues): above 2 LSB it is
reported as a known issue and does not fail, but it fails at or under 2 LSB (the known issue is gone
and the case must leave the list), above the bound, without a .ref, or when it is not a case given.
The summary's largest error leaves such cases out and names them after it.

usage: accuracy.py --vectors DIR --outputs DIR [--known-missed "CASE ..."] CASE...
"""

import argparse
import pathlib
import re
import sys

REQUIREMENT_LSB = 2.0
OUTPUT_ROUNDING_LSB = 0.5
# float64 sosfilt against an exact integer cascade: slack for the reference's own rounding.
FLOAT_SLACK_LSB = 1e-6
BOUND_PATTERN = re.compile(r"error_bound\s+([0-9.eE+-]+)\s+LSB")


class AccuracyError(Exception):
    pass


def read_ref(path):
    bound = None
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text.startswith("#"):
                match = BOUND_PATTERN.search(text)
                if match:
                    bound = float(match.group(1))
                continue
            fields = text.split()
            if len(fields) != 2 or fields[1] not in ("0", "1"):
                raise AccuracyError(f"{path}:{number}: expected '<sosfilt value> <0|1>'")
            rows.append((float(fields[0]), fields[1] == "1"))
    return bound, rows


def read_out(path):
    values = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            try:
                values.append(int(line))
            except ValueError as error:
                raise AccuracyError(f"{path}:{number}: not an integer sample") from error
    return values


def check_case(name, vectors, outputs):
    """Returns (largest error, samples compared, samples excluded, internal bound)."""
    bound, rows = read_ref(vectors / f"{name}.ref")
    out_path = outputs / f"{name}.out"
    if not out_path.is_file():
        raise AccuracyError(f"{out_path} missing: the bench did not run")
    values = read_out(out_path)
    if len(values) != len(rows):
        raise AccuracyError(f"{len(values)} block outputs for {len(rows)} reference samples")
    errors = [abs(value - reference) for value, (reference, applies) in zip(values, rows) if applies]
    if not errors:
        raise AccuracyError("no sample where the target applies")
    if bound is None:
        raise AccuracyError("the .ref gives no error_bound: the specification's bound is unknown")
    return max(errors), len(errors), len(rows) - len(errors), bound


def main():
    parser = argparse.ArgumentParser(description="block output against float64 sosfilt")
    parser.add_argument("--vectors", required=True, type=pathlib.Path)
    parser.add_argument("--outputs", required=True, type=pathlib.Path)
    parser.add_argument("--known-missed", default="",
                        help="space-separated cases whose 2 LSB target is a known missed target")
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args()
    known_missed = args.known_missed.split()
    failed = False
    worst = None
    measured = 0
    missed_figures = []
    for name in known_missed:
        if name not in args.cases:
            print(f"FAIL accuracy {name}: listed as a known missed target but not a case given")
            failed = True
    for name in args.cases:
        known = name in known_missed
        if not (args.vectors / f"{name}.ref").is_file():
            if known:
                print(f"FAIL accuracy {name}: listed as a known missed target but has no .ref")
                failed = True
                continue
            print(f"accuracy {name}: no .ref (not a single stable set), not measured")
            continue
        try:
            error, compared, excluded, bound = check_case(name, args.vectors, args.outputs)
        except (AccuracyError, OSError) as problem:
            print(f"FAIL accuracy {name}: {problem}")
            failed = True
            continue
        spec_limit = bound + OUTPUT_ROUNDING_LSB
        bound_text = (f"spec bound {spec_limit:.4f} LSB ({bound:.4f} internal + "
                      f"{OUTPUT_ROUNDING_LSB} output rounding)")
        if spec_limit > REQUIREMENT_LSB:
            # A worst case, not a measurement: the requirement still judges the measured error.
            bound_text += (f", above {REQUIREMENT_LSB} LSB: the bound does not guarantee the "
                           f"requirement for this filter, the measured error is judged against it")
        verdict = "ok"
        if known:
            # The bound still holds; only the requirement's verdict is the known issue's.
            if error > spec_limit + FLOAT_SLACK_LSB:
                verdict = "FAIL above the specification's bound"
            elif error > REQUIREMENT_LSB:
                verdict = "known missed target"
            else:
                verdict = ("FAIL within the requirement, listed as a known missed target: the "
                           "known issue is gone, the case must leave the list")
        elif error > REQUIREMENT_LSB:
            verdict = f"FAIL above the requirement {REQUIREMENT_LSB} LSB"
        elif error > spec_limit + FLOAT_SLACK_LSB:
            verdict = "FAIL above the specification's bound"
        failed |= verdict.startswith("FAIL")
        print(f"accuracy {name}: largest |error| {error:.4f} LSB over {compared} samples "
              f"({excluded} clamped, excluded); {bound_text}; requirement <= "
              f"{REQUIREMENT_LSB} LSB: {verdict}")
        if known:
            missed_figures.append(f"{name} {error:.4f} LSB")
            if verdict == "known missed target":
                print(f"KNOWN ISSUE top/{name}: largest error {error:.4f} LSB against sosfilt, "
                      f"above the {REQUIREMENT_LSB:g} LSB requirement (README known issues)")
            continue
        measured += 1
        worst = error if worst is None else max(worst, error)
    if measured == 0:
        print("FAIL accuracy: no case with a .ref outside the known missed list, accuracy not "
              "measured")
        return 1
    known_text = ""
    if missed_figures:
        known_text = (f"; known missed, not counted: {', '.join(missed_figures)} "
                      f"(README known issues)")
    print(f"ACCURACY largest |error| {worst:.4f} LSB over {measured} cases, requirement <= "
          f"{REQUIREMENT_LSB} LSB{known_text}{' (FAILED)' if failed else ''}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
