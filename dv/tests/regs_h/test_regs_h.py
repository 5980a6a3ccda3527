import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "npl_regs.h"

# addresses as the interface manual gives them
CHECKS = """
#include "npl_regs.h"
_Static_assert(NPL_REG_FIFO_DATA == 0x0020u, "fifo data");
_Static_assert(NPL_REG_CIR_EXP == 0x002Cu, "cir exponent");
_Static_assert(NPL_SFD_TBL_BASE == 0x0C40u, "sfd table");
_Static_assert(NPL_CIR_STS_BASE == 0x5000u, "sts bank");
_Static_assert(NPL_UNIT_CFG_ADDR(NPL_UNIT_FRM, 0) == 0x03C0u, "frame block");
_Static_assert(NPL_UNIT_STAT_ADDR(NPL_UNIT_RRC, 0) == 0x0360u, "rrc status");
_Static_assert(NPL_SESS_ADDR(7, 7) == 0x04FCu, "session table");
_Static_assert(NPL_ID_VALUE == 0x4E504C31u, "id");
_Static_assert(NPL_FIFO_DEPTH == 512u, "fifo depth");
int main(void) { return 0; }
"""


def test_header_is_current(tmp_path):
    fresh = tmp_path / "npl_regs.h"
    subprocess.run(
        [sys.executable, str(ROOT / "scripts" / "gen_regs_h.py"), str(ROOT / "rtl" / "include"), str(fresh)],
        check=True,
    )
    assert HEADER.read_text() == fresh.read_text(), "sw/npl_regs.h is stale: run make regs"


def test_header_compiles(tmp_path):
    source = tmp_path / "check.c"
    source.write_text(CHECKS)
    result = subprocess.run(
        ["gcc", "-std=c11", "-Wall", "-Wextra", "-Werror", "-pedantic", "-I", str(HEADER.parent),
         "-fsyntax-only", str(source)],
        capture_output=True,
        text=True,
    )
    assert result.returncode == 0, result.stderr
