#!/usr/bin/env python3
# ============================================================================
# check.py : layout sign-off figures of one unit from the flow's metrics
# ============================================================================
import json
import pathlib
import sys

# metric, rule, limit
RULES = [
    ("5_2_route", "detailedroute__route__drc_errors", "==", 0),
    ("5_2_route", "detailedroute__antenna__violating__nets", "==", 0),
    ("6_report", "finish__timing__setup__ws", ">=", 0.0),
    ("6_report", "finish__timing__setup__tns", "==", 0),
    ("6_report", "finish__timing__hold__ws", ">=", 0.0),
    ("6_report", "finish__timing__hold__tns", "==", 0),
    ("6_report", "finish__flow__errors__count", "==", 0),
]

# figures printed without a rule
FIGURES = [
    ("5_2_route", "detailedroute__route__net"),
    ("6_report", "finish__design__instance__count__stdcell"),
    ("6_report", "finish__design__instance__area__stdcell"),
    ("6_report", "finish__design__core__area"),
]


def main():
    folder, top = pathlib.Path(sys.argv[1]), sys.argv[2]
    logs = folder / "flow" / "logs" / "asap7" / top / "base"
    metrics = {}
    for stage in {stage for stage, *_ in RULES + FIGURES}:
        path = logs / f"{stage}.json"
        if not path.exists():
            print(f"pnr {top}: missing {path}")
            return 1
        metrics[stage] = json.loads(path.read_text())

    failed = 0
    for stage, key, rule, limit in RULES:
        value = metrics[stage].get(key)
        if value is None:
            print(f"pnr {top}: FAIL {key} missing")
            failed += 1
            continue
        good = value == limit if rule == "==" else value >= limit
        print(f"pnr {top}: {'pass' if good else 'FAIL'} {key} = {value} (needs {rule} {limit})")
        failed += not good
    for stage, key in FIGURES:
        print(f"pnr {top}: {key} = {metrics[stage].get(key, 'missing')}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
