import argparse
import pathlib
import sys

from .build import Build
from .cases import build_case, load_case
from .generation import StimulusError
from .spur import capture_stream, measure
from .stimulus import Frame, write_counters, write_expected, write_stimulus


def write_vectors(build, case_path, out):
    case = build_case(build, load_case(case_path))
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    header = [f"case {case.name} build {build} level {case.level} seed {case.seed}"]
    write_stimulus(out / "stim.txt", build, case.commands, header)
    overruns = int(case.expected.overrun.sum())
    write_expected(out / "expect.txt", case.expected, header + [f"overruns {overruns}"])
    write_counters(out / "counters.txt", case.expected.counters, header)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description="write stim.txt, expect.txt and counters.txt for one scenario")
    parser.add_argument("--build", required=True, help="M,N")
    parser.add_argument("--case", required=True, help="scenario file")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args(argv)

    build = Build.parse(args.build)
    try:
        case = write_vectors(build, args.case, args.out)
    except StimulusError as error:
        print(f"{args.case}: {error}", file=sys.stderr)
        return 1

    frames = sum(isinstance(command, Frame) for command in case.commands)
    expected = case.expected
    print(f"{case.name} [{build}]: {frames} frames, {int(expected.valid.sum())} valid outputs, "
          f"{int(expected.overrun.sum())} overruns, {int(expected.counters.stuck.any(axis=1).sum())} "
          f"frames with a stuck lane")
    for window in case.measures:
        samples = capture_stream(expected.valid, expected.data, window["first"], window["count"])
        report = measure(samples, build.channels, tone=window.get("tone"))
        print(f"  {window['name']}: {report.summary()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
