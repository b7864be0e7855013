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
    if case.level == "core":
        with open(out / "events.txt", "w") as events:
            for text in header:
                events.write(f"# {text}\n")
            for line in case.core.event_lines():
                events.write(line + "\n")
    else:
        write_counters(out / "counters.txt", case.expected.counters, header)
    return case


def core_report(case, limit=None):
    failed = False
    for record in case.core.windows:
        verdict = "valid" if record.verdict.valid else f"reason {record.verdict.reason:02x}"
        event = record.outcome.event
        text = (f"  window {record.period.index}: decision {record.period.decision}, {verdict}, "
                f"metric {record.metric}, row {event.row}")
        if record.spur is not None:
            text += f", {record.spur.summary()}"
            if limit is not None and record.spur.worst[2] > limit:
                text += f" above {limit} dBFS"
                failed = True
        print(text)
    return failed


def main(argv=None):
    parser = argparse.ArgumentParser(description="write stim.txt, expect.txt and counters.txt for one scenario")
    parser.add_argument("--build", required=True, help="M,N")
    parser.add_argument("--case", required=True, help="scenario file")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--at", default=None, choices=["top"],
                        help="run a core scenario at sco_top through the APB")
    args = parser.parse_args(argv)

    if args.at == "top":
        from . import core_top
        build = Build.parse(args.build)
        try:
            case = core_top.write_top_vectors(build, args.case, args.out)
        except StimulusError as error:
            print(f"{args.case}: {error}", file=sys.stderr)
            return 1
        frames = sum(isinstance(command, Frame) for command in case.commands)
        print(f"{case.name} [{build}] at top: {frames} frames, {len(case.accesses)} APB accesses, "
              f"{len(case.core.windows)} decision points")
        return 1 if core_report(case, case.spur_limit) else 0

    if "scenario" in load_case(args.case):
        from . import regs_vectors
        return regs_vectors.main(["--build", args.build, "--case", args.case, "--out", args.out])
    if load_case(args.case).get("level") == "solver":
        from . import solver_vectors
        return solver_vectors.main(["--build", args.build, "--case", args.case, "--out", args.out])

    build = Build.parse(args.build)
    try:
        case = write_vectors(build, args.case, args.out)
    except StimulusError as error:
        print(f"{args.case}: {error}", file=sys.stderr)
        return 1

    frames = sum(isinstance(command, Frame) for command in case.commands)
    expected = case.expected
    if case.level == "core":
        print(f"{case.name} [{build}]: {frames} frames, {int(expected.valid.sum())} valid outputs, "
              f"{int(expected.overrun.sum())} overruns, {len(case.core.windows)} decision points")
        return 1 if core_report(case, case.spur_limit) else 0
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
