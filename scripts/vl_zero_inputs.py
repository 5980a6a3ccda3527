#!/usr/bin/env python3
"""Write a module, bound into TOP, that clears TOP's inputs at time 0 on Verilator.

  vl_zero_inputs.py TOP OUTPUT SOURCE...

Verilator draws every variable of a model at random under +verilator+rand+reset+2,
the top's inputs too, whereas the other simulator starts them at zero and draws only
the state of the design. The inputs are cleared before the first evaluation and
before cocotb applies its first writes, so a test still sets every input it drives.
"""

import re
import sys
from pathlib import Path

INPUT = re.compile(r"^\s*input\s+(?:wire\s+|logic\s+|reg\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*[,;]?\s*(//.*)?$")


def inputs(top, sources):
    for source in sources:
        path = Path(source)
        if not path.is_file():
            continue
        lines = path.read_text().splitlines()
        for number, line in enumerate(lines):
            if re.match(rf"^\s*module\s+{top}\b", line):
                names = []
                inside = False
                for text in lines[number:]:
                    if re.match(r"^\s*(function|task)\b", text):
                        inside = True
                    elif re.match(r"^\s*(endfunction|endtask)\b", text):
                        inside = False
                    match = INPUT.match(text)
                    if match and not inside:
                        names.append(match.group(1))
                    if re.match(r"^\s*endmodule\b", text):
                        return names
                return names
    raise SystemExit(f"module {top} not found")


def main(argv):
    top, output, sources = argv[1], argv[2], argv[3:]
    clears = "".join(f'    $c("__builtin_memset(&vlSymsp->TOP.{name}, 0, sizeof(vlSymsp->TOP.{name}));");\n'
                     for name in inputs(top, sources))
    # A declaration's initializer runs before every initial block, so a clock generator
    # that waits on an input never reads the input's random start value.
    clear = f"  function automatic bit clear_inputs();\n{clears}    return 1'b1;\n  endfunction\n\n" \
            "  bit cleared = clear_inputs();\n\n"
    # Verilator takes the sampled values before time 0 from the random start state, which
    # the simulator takes as zero for the inputs, so the checks wait for the first nanosecond
    # and skip the clock edge at time 0.
    hold = "  initial begin\n    $assertoff;\n    #1 $asserton;\n  end\n"
    Path(output).write_text(f"module npl_vl_zero_inputs;\n{clear}{hold}endmodule\n\n"
                            f"bind {top} npl_vl_zero_inputs u_vl_zero_inputs ();\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
