"""The C driver sw/nh_npu.c compiles cleanly as C99 with all warnings as errors."""

import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def test_driver_compiles(tmp_path):
    gcc = shutil.which("gcc")
    assert gcc, "gcc not found: the driver check cannot run"
    result = subprocess.run(
        [gcc, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-c",
         str(ROOT / "sw" / "nh_npu.c"), "-I", str(ROOT / "sw"),
         "-o", str(tmp_path / "nh_npu.o")],
        capture_output=True, text=True, check=False)
    assert result.returncode == 0, result.stderr
