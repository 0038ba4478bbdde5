#!/usr/bin/env python3
"""Join the design of a unit synthesized with black boxes and the design of one such box."""

import json
import sys


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: synth_join.py SHELL_JSON PART_JSON OUTPUT_JSON")
    with open(sys.argv[1]) as source:
        shell = json.load(source)
    with open(sys.argv[2]) as source:
        part = json.load(source)

    # the part's own top becomes an ordinary module of the joined design
    for module in part["modules"].values():
        module.get("attributes", {}).pop("top", None)
    shell["modules"].update(part["modules"])
    with open(sys.argv[3], "w") as output:
        json.dump(shell, output)


if __name__ == "__main__":
    main()
