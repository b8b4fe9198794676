#!/usr/bin/env python3
# ============================================================================
# rate_sweep.py : replay-rate summary over page placements
# ============================================================================

import collections
import math
import pathlib
import re
import sys

LIMIT_PER_MILLE = 50
RATE_LINE       = re.compile(r"^prog \S+: (\d+) replays in (\d+) committed loads, ")
COUNTER_LINE    = re.compile(r"^counter: (replays, unresolved store|replays removed by the check)\s+(\d+)")


def read_run(log):
    """Replays, committed loads and counters of a run that finished, or the reason it did not."""
    status = log.with_suffix(".exit")
    if not log.exists() or not status.exists():
        return None, "did not finish"
    rate = None
    counters = {}
    passed = False
    for line in log.read_text(errors="replace").splitlines():
        match = RATE_LINE.match(line)
        if match:
            rate = (int(match.group(1)), int(match.group(2)))
        match = COUNTER_LINE.match(line)
        if match:
            counters[match.group(1)] = int(match.group(2))
        passed = passed or line.startswith("PASS prog_rate")
    if rate is None or rate[1] == 0:
        return None, "printed no rate"
    if status.read_text().strip() != "0" or not passed:
        return None, "failed a check"
    return (rate, counters), ""


def main():
    groups = collections.defaultdict(list)
    problems = []
    over = 0

    for name in sys.argv[1:]:
        path = pathlib.Path(name)
        run_id = path.name[:-len(".log")]
        fields = run_id.split(".")
        run, problem = read_run(path)
        if run is None:
            problems.append(f"{run_id} {problem} ({path})")
            continue
        (replays, loads), counters = run
        per_mille = replays * 1000 / loads
        over += per_mille > LIMIT_PER_MILLE
        groups[(fields[2], fields[0])].append((per_mille, run_id, counters))

    def cut(value):
        return f"{math.floor(value * 10) / 10:.1f}"

    print(f"{'Program':<20}{'Rule':<11}{'Runs':>5}{'Mean':>8}{'Worst':>8}  Worst run (unresolved, saved)")
    for (program, rule), runs in sorted(groups.items()):
        mean = sum(r[0] for r in runs) / len(runs)
        worst = max(runs)
        split = f"{worst[2].get('replays, unresolved store', '-')}, " \
                f"{worst[2].get('replays removed by the check', '-')}"
        print(f"{program:<20}{rule:<11}{len(runs):>5}{cut(mean):>8}{cut(worst[0]):>8}  {worst[1]} ({split})")

    for problem in problems:
        print(f"rate sweep: {problem}")
    total = sum(len(runs) for runs in groups.values())
    print(f"rate sweep: {total} runs with a rate, {over} above {LIMIT_PER_MILLE} per thousand, "
          f"{len(problems)} failed")
    return 1 if problems or over else 0


if __name__ == "__main__":
    sys.exit(main())
