#!/usr/bin/env python3
"""Sum the detection accuracy lines of the seed logs of make accuracy."""
import glob
import os
import re
import sys

folder, seeds = sys.argv[1], int(sys.argv[2])
matched = total = model = 0
failed = []
logs = sorted(glob.glob(os.path.join(folder, "seed*.log")))
for path in logs:
    text = open(path, errors="replace").read()
    found = re.search(r"^detection accuracy: (\d+) of (\d+) targets matched, [\d.]+ % \(model (\d+)\)", text, re.M)
    status = re.search(r"^seed \d+ exit (\d+)$", text, re.M)
    # a seed that failed another check still counts its targets, and the run fails
    if not status or status.group(1) != "0":
        failed.append(os.path.basename(path))
    if not found:
        continue
    matched += int(found.group(1))
    total += int(found.group(2))
    model += int(found.group(3))
rate = 100.0 * matched / total if total else 0.0
print("detection accuracy: %d of %d targets matched, %.2f %% (model %d), %d seeds" % (matched, total, rate, model, len(logs)))
if failed:
    print("accuracy: seeds that failed a check: " + ", ".join(failed))
figure = total >= 500 and rate >= 99.0
print("accuracy: figure %s (at least 500 targets and 99 %%)" % ("met" if figure else "not met"))
sys.exit(0 if figure and not failed and len(logs) == seeds else 1)
