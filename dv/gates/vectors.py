#!/usr/bin/env python3
"""Writes a scenario's vectors for a build with fewer lanes than the shipped 32."""
import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from sco_model.build import Build  # noqa: E402
from sco_model.vectors import write_vectors  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--build", required=True, help="channels,code width")
    parser.add_argument("--case", required=True, help="scenario file")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    channels, width = (int(part) for part in args.build.split(","))
    build = Build(channels=channels, code_width=width, lanes=args.lanes)
    case = write_vectors(build, args.case, args.out)
    print(f"{case.name} [{args.lanes} lanes, {build.channels} channels, {build.code_width} bits]: "
          f"{int(case.expected.valid.sum())} valid outputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
