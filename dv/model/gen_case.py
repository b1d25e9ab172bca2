#!/usr/bin/env python3
"""Write the images of one top-level test case: gen_case.py <case> <folder> [--seed N] [--engines N].

The files follow the shared test-case image format (dram_init.txt, dram_expect.txt,
apb.txt, meta.txt), with these additions for the performance cases (perf_*):

  PRINT <offset> <label>       apb.txt: read a register and print "METRIC <label> <value>"
                               in decimal. PSLVERR or an unknown bit is an error.
  PRINT64 <lo offset> <label>  apb.txt: read a 64-bit counter, LO and then HI, and print it
                               as one METRIC line.
  perf.txt                     "<label> <value>" lines of figures from the model, such as
                               the MAC count of a measured window, for dv/top/perf_check.py.
"""

import argparse
import sys

import cases
import fnp_model as fm
import perf_cases  # noqa: F401, registers the perf_ cases
import preload_cases  # noqa: F401, registers the preload_ cases and their aborts
import tiling_cases  # noqa: F401, registers the tiling_ cases
import signoff_cases  # noqa: F401, registers the abort_ and counters_ cases
import soak_cases  # noqa: F401, registers the soak and soak_vector cases
import timing_cases  # noqa: F401, registers the cases placed on a chosen cycle
import vector_cases  # noqa: F401, registers the vector_ cases
import vector_mix_cases  # noqa: F401, registers perf_vector_mix


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", nargs="?")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--engines", type=int, default=fm.NUM_ENGINES,
                        help="NUM_ENGINES of the build the case is for")
    parser.add_argument("--list", action="store_true", help="print the case names")
    args = parser.parse_args()
    if args.list:
        for name in cases.CASES:
            print(name)
        return 0
    if args.case not in cases.CASES or not args.folder:
        parser.error("expected a case name and a folder, see --list")
    if args.engines not in (2, 4, 8, 16, 32):
        parser.error("NUM_ENGINES is a power of two from 2 to 32")
    fm.BUILD_ENGINES = args.engines
    session = cases.CASES[args.case](args.seed)
    session.model.check_build()
    session.write_files(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
