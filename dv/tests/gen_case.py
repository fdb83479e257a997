#!/usr/bin/env python3
"""Write the memory image, script and expectations of one case into a folder."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "cases"))
sys.path.insert(0, os.path.join(HERE, "..", "ref"))

import abort  # noqa: E402
import cache  # noqa: E402
import control  # noqa: E402
import cover  # noqa: E402
import early_end  # noqa: E402
import gather  # noqa: E402
import interface  # noqa: E402
import lane_reuse  # noqa: E402
import review_admit  # noqa: E402
import review_fetch  # noqa: E402
import spec  # noqa: E402
import update  # noqa: E402

ALL_CASES = {}
for module in (gather, control, abort, cache, update, cover, spec, interface, review_fetch,
               review_admit, early_end, lane_reuse):
    ALL_CASES.update(module.CASES)


def main():
    name, seed, directory = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    if name not in ALL_CASES:
        print("unknown case %s" % name)
        return 2
    ALL_CASES[name](seed).write(directory)
    return 0


if __name__ == "__main__":
    sys.exit(main())
