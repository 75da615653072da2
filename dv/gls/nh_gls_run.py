#!/usr/bin/env python3
"""Build the gate-level smallcell in Icarus and run one cocotb test on it.

    nh_gls_run.py --build DIR --netlist NETLIST --wrapper WRAPPER.v
                  --cells "CELL MODELS" [--models "RAM MODELS"]
                  [--init random|x] [--test test_gls_job] [--seed N]

Sources: the port adapter (nh_gls_wrap.py), the macro models, the netlist
and the ASAP7 cell models, with nh_gls_smallcell as the top level. With
--init random (the default) the platform's sequential cell models (the
_SEQ_ file) are replaced by the flop model of dv/gls, started from random
state (+gls_random_init), as the RTL runs start; with --init x the
platform's models are used and every flop starts X. RAM contents start X
in both. The test module is looked up in dv/gls, then dv/tests; the
environment in dv/env. Exits non-zero unless the test module's tests ran
and all passed.
"""

import argparse
import sys
import time
from pathlib import Path

GLS_DIR = Path(__file__).resolve().parent
DV_DIR = GLS_DIR.parent
ROOT = DV_DIR.parent
TOPLEVEL = "nh_gls_smallcell"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--wrapper", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--models", default=" ".join(
        str(GLS_DIR / m) for m in ("fakeram7_256x32.v", "fakeregfile_128x64.v")))
    parser.add_argument("--init", choices=("random", "x"), default="random")
    parser.add_argument("--test", default="test_gls_job")
    parser.add_argument("--seed", type=int, default=0x6C5)
    args = parser.parse_args()

    import cocotb_tools.runner as cr

    cells = args.cells.split()
    if not cells:
        sys.exit("nh_gls_run: no cell models (is FLOW_HOME set?)")
    plusargs = []
    if args.init == "random":
        cells = [c for c in cells if "_SEQ_" not in Path(c).name]
        cells.append(str(GLS_DIR / "DFFHQx4_ASAP7_75t_R.v"))
        cells.append(str(GLS_DIR / "DLLx1_ASAP7_75t_R.v"))
        plusargs.append("+gls_random_init")
    sources = [args.wrapper] + args.models.split() + [args.netlist] + cells
    build_dir = args.build.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = cr.get_runner("icarus")
    start = time.time()
    runner.build(
        sources=sources,
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        timescale=("1ps", "1ps"),
        always=True,
        log_file=build_dir / "build.log",
    )
    built = time.time()
    print(f"nh_gls_run: built in {built - start:.0f} s", flush=True)

    # The runner passes this process's sys.path to the simulator as
    # PYTHONPATH: the test module, the top-level tests and the environment.
    sys.path[0:0] = [str(GLS_DIR), str(DV_DIR / "tests"), str(DV_DIR)]
    results = runner.test(
        test_module=args.test,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir / args.test,
        results_xml=str(build_dir / args.test / "results.xml"),
        seed=args.seed,
        plusargs=plusargs,
        extra_env={
            "NH_CONFIG": "smallcell",
            "NH_ROOT": str(ROOT),
            "PYTHONHASHSEED": "0",
            "PYTHONWARNINGS": "ignore::DeprecationWarning",
        },
        timescale=("1ps", "1ps"),
        log_file=build_dir / args.test / "sim.log",
    )
    tests, failed = cr.get_results(results)
    print(f"nh_gls_run: {args.test} (initial state {args.init}): {tests} tests, {failed} failed, "
          f"simulation {time.time() - built:.0f} s; log {build_dir / args.test / 'sim.log'}")
    if tests == 0 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
