#!/usr/bin/env python3
"""Top-level tests with one module as a gate netlist: gate_smoke.py <build-dir> <module> <netlist> [test...]"""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(os.environ.get("SF_ROOT", Path(__file__).resolve().parent.parent))
CELL_LIBS = ("AO", "INVBUF", "OA", "SIMPLE", "SEQ")
PARAMETER = re.compile(r"\bparameter\s+(?:[\w:\[\]$() -]+?\s+)?([A-Za-z_]\w*)\s*=")


def cell_models(build):
    """Verilator and Icarus both take the cells as Yosys writes them from the Liberty functions."""
    models = build / "asap7_cells.v"
    if models.is_file():
        return models
    platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7"
    script = []
    for name in CELL_LIBS:
        found = sorted((platform / "lib" / "NLDM").glob(f"asap7sc7p5t_{name}_RVT_TT_nldm_*.lib*"))
        if not found:
            sys.exit(f"no TT Liberty file for {name}")
        liberty = build / f"{name}.lib"
        with open(liberty, "wb") as out:
            if found[0].suffix == ".gz":
                subprocess.run(["zcat", str(found[0])], stdout=out, check=True)
            else:
                out.write(found[0].read_bytes())
        script.append(f"read_liberty -ignore_miss_func {liberty}")
    script.append(f"write_verilog -noattr {models}")
    subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True)
    return models


def module_file(rtl, module):
    for path in sorted(rtl.rglob("*.sv")):
        if re.search(rf"^module\s+{module}\b", path.read_text(), re.MULTILINE):
            return path
    sys.exit(f"no RTL file holds module {module}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("module")
    parser.add_argument("netlist")
    parser.add_argument("tests", nargs="*", default=["test_smoke"])
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # A copy of the tree in which the module's RTL file holds the netlist. The netlist keeps the
    # RTL's parameter names, with no effect, so the instance above it elaborates unchanged.
    shadow = build / "root"
    if shadow.exists():
        shutil.rmtree(shadow)
    shadow.mkdir()
    for entry in ROOT.iterdir():
        if entry.name not in ("rtl", "build", ".git"):
            (shadow / entry.name).symlink_to(entry)
    shutil.copytree(ROOT / "rtl", shadow / "rtl")
    target = module_file(shadow / "rtl", args.module)
    text = target.read_text()
    header = text[text.index(f"module {args.module}"):]
    header = header[: header.index(");")]
    names = list(dict.fromkeys(PARAMETER.findall(header)))
    netlist = Path(args.netlist).read_text()
    declared = ", ".join(f"parameter {name} = 0" for name in names)
    if names:
        netlist, found = re.subn(rf"^module {args.module}\s*\(", f"module {args.module} #({declared}) (",
                                 netlist, count=1, flags=re.MULTILINE)
        if found != 1:
            sys.exit(f"no module {args.module} in {args.netlist}")
    target.write_text(netlist)

    platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7"
    extra = [cell_models(build), platform / "verilog" / "stdcell" / "empty.v"]
    extra += sorted((ROOT / "syn" / "models").glob("*.v"))
    with open(shadow / "rtl" / "sf_top.f", "a") as files:
        files.write("".join(f"{path}\n" for path in extra))

    env = dict(os.environ, SF_ROOT=str(shadow))
    result = subprocess.run(["bash", str(ROOT / "dv" / "run_tests.sh"), str(build / "tb"), *args.tests],
                            env=env)
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
