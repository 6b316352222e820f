#!/usr/bin/env python3
# =============================================================================
# unit_paths.py : worst distinct register paths from OpenSTA JSON
# =============================================================================
import json
import re
import sys
from collections import Counter

PICO = 1e12


def base_name(name):
    name = name.replace("\\", "")
    name = re.sub(r"\[\d+\]", "", name)
    name = re.sub(r"/[A-Za-z_]+$", "", name)
    name = re.sub(r"\$_[A-Z0-9_]+_?$", "", name)
    name = re.sub(r"\$\w+\$[\w.]+\$\d+$", "", name)
    name = re.sub(r"_reg$", "", name)
    return name


def net_names(points):
    seen = []
    for point in points:
        net = point.get("net")
        if not net or net.startswith("_") or "$" in net:
            continue
        net = base_name(net)
        if net not in seen:
            seen.append(net)
    return seen


def main():
    source, count = sys.argv[1], int(sys.argv[2])
    # OpenSTA escapes brackets of hierarchical names, which JSON does not allow
    text = re.sub(r"(?<!\\)\\([\[\]])", r"\1", open(source).read())
    start = text.find("{")
    checks = json.loads(text[start:]).get("checks", []) if start >= 0 else []

    # Worst path per start and end register group
    groups = {}
    for check in checks:
        path = check["source_path"]
        key = (base_name(check["startpoint"]), base_name(check["endpoint"]))
        slack = check["slack"] * PICO
        if key in groups and groups[key]["slack"] <= slack:
            continue
        cells = [p["cell"] for p in path[1:-1] if p["pin"].split("/")[-1] in ("Y", "CON", "SN", "QN")]
        groups[key] = {
            "slack": slack,
            "start": key[0],
            "end": key[1],
            "arrival": path[-1]["arrival"] * PICO,
            "levels": len(cells),
            "cells": Counter(re.sub(r"x[\dp]+f?_ASAP7.*", "", c) for c in cells),
            "nets": net_names(path),
        }

    ranked = sorted(groups.values(), key=lambda g: g["slack"])
    print(f"paths {len(checks)} groups {len(groups)}")
    for rank, group in enumerate(ranked[:count], 1):
        top = ", ".join(f"{n} {c}" for c, n in group["cells"].most_common(6))
        print(f"{rank:2d} slack {group['slack']:8.1f} arrival {group['arrival']:7.1f} levels {group['levels']:3d}")
        print(f"   from {group['start']}")
        print(f"   to   {group['end']}")
        print(f"   cells {top}")
        print(f"   nets  {' > '.join(group['nets'][:14])}")


if __name__ == "__main__":
    main()
