#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import lst_check  # noqa: E402
import lst_core  # noqa: E402
import lst_model  # noqa: E402


# The model's minimal build at the sizes of CFG_NETLIST in lst_pkg. Only the
# CONFIG and CONFIG_COPIES reads see the bins, lanes, ways and copies, so a
# value that differs from the netlist fails the case there.
def netlist_build():
    build = dict(lst_core.BUILDS["minimal"])
    build.update(bins=64, lanes=2, ways=1, copies=(1, 1, 1, 1, 1, 1))
    return build


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check"))
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args(argv)
    build = netlist_build()
    if args.mode == "gen":
        lst_model.gen(args.case, args.outdir, build)
        return 0
    failed = lst_model.case_report(args.case, args.outdir, build)
    status = lst_check.check(args.case, args.outdir, build, {})
    return 1 if failed else status


if __name__ == "__main__":
    sys.exit(main())
