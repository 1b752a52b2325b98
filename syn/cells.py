#!/usr/bin/env python3
# ============================================================================
# cells.py : mapped cell count per unit
# ============================================================================
"""Counts the library cells below each unit instance of the top level."""

import json
import sys
from collections import defaultdict
from functools import lru_cache

TOP = "mvp_pcu"


def main() -> int:
    with open(sys.argv[1], encoding="utf-8") as handle:
        modules = json.load(handle)["modules"]
    design = {
        name
        for name, body in modules.items()
        if not int(body.get("attributes", {}).get("blackbox", "0"), 2)
    }
    if TOP not in design:
        print(f"cells-fail: no module {TOP}")
        return 1

    @lru_cache(maxsize=None)
    def leaf_count(module: str) -> int:
        total = 0
        for cell in modules[module]["cells"].values():
            kind = cell["type"]
            total += leaf_count(kind) if kind in design else 1
        return total

    # Units by module name, without the elaboration suffix
    instances = defaultdict(int)
    counts = defaultdict(int)
    glue = 0
    for cell in modules[TOP]["cells"].values():
        kind = cell["type"]
        if kind in design:
            unit = kind.split("$")[0]
            instances[unit] += 1
            counts[unit] += leaf_count(kind)
        else:
            glue += 1
    total = leaf_count(TOP)
    if not counts:
        print(f"cells-fail: no unit instance below {TOP}, the hierarchy was flattened")
        return 1

    print(f"cells: {'unit':<20} {'instances':>9} {'each':>9} {'total':>9}")
    for unit in sorted(counts):
        each = counts[unit] // instances[unit]
        print(f"cells: {unit:<20} {instances[unit]:>9} {each:>9} {counts[unit]:>9}")
    print(f"cells: {'mvp_pcu (own)':<20} {1:>9} {'-':>9} {glue:>9}")
    print(f"cells: {'mvp_pcu (total)':<20} {'-':>9} {'-':>9} {total:>9}")
    print("cells-pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
