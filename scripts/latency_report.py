#!/usr/bin/env python3
# =============================================================================
# latency_report.py : worst trip latencies found in the simulation logs
# =============================================================================

import re
import sys
from pathlib import Path

SAFETY = re.compile(r"LATENCY (?P<name>.+?)\s+(?P<cycles>\d+) clk_sys cycles \(limit (?P<limit>\d+)\)")
SAMPLE = re.compile(r"trip latency (?P<name>.+?)\s+(?P<cycles>\d+) clk_sys cycles at W = "
                    r"(?P<width>\d+) \(limit (?P<limit>\d+)\)")


def main(build):
    worst = {}
    logs = list(Path(build).rglob("tb_*.log"))
    if not logs:
        raise SystemExit(f"latency: no simulation logs under {build}")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = SAFETY.search(line) or SAMPLE.search(line)
            if not match:
                continue
            name = match.group("name").strip()
            if "width" in match.groupdict():
                name = f"{name} W={match.group('width')}"
            cycles = int(match.group("cycles"))
            previous = worst.get(name, (0, 0))[0]
            worst[name] = max(cycles, previous), int(match.group("limit"))
    if not worst:
        raise SystemExit("latency: no latency lines found")
    for name, (cycles, limit) in sorted(worst.items()):
        print(f"{name:<44} {cycles:>4} cycles  limit {limit}  {'ok' if cycles <= limit else 'OVER'}")
    over = [name for name, (cycles, limit) in worst.items() if cycles > limit]
    if over:
        raise SystemExit(f"latency: {len(over)} paths over their limit")


if __name__ == "__main__":
    main(sys.argv[1])
