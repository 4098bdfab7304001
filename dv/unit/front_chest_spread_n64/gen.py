#!/usr/bin/env python3
"""The frames of tb_front_chest_spread with two paths N/64 samples apart in every interval.

N/64 is the delay spread that the front-end specification supports in every valid allocation.
"""

import importlib.util
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
_spec = importlib.util.spec_from_file_location("spread_gen", HERE.parent / "front_chest_spread" / "gen.py")
spread = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(spread)


def main():
    spread.write(sys.argv[1], spread.every_length)


if __name__ == "__main__":
    main()
