"""Quarter-wave sine table as a Verilog module, shared by the table generators of rtl/."""

import math


def sine_module(name, header, phase_bits, amp_bits):
    """Text of module NAME: cos_out and sin_out of a PHASE_BITS-bit phase, AMP_BITS wide."""
    index_bits = phase_bits - 2
    peak = (1 << (amp_bits - 1)) - 1
    lines = [
        header,
        f"module {name} (",
        f"    input  wire [{phase_bits - 1}:0] phase,",
        f"    output reg  [{amp_bits - 1}:0] cos_out,",
        f"    output reg  [{amp_bits - 1}:0] sin_out",
        ");",
        "",
        f"  localparam INDEX_W = {index_bits};",
        f"  localparam AMP_W = {amp_bits};",
        "",
        "  wire [1:0] sin_quadrant = phase[INDEX_W+1:INDEX_W];",
        "  wire [1:0] cos_quadrant = sin_quadrant + 2'd1;",
        "  wire [INDEX_W-1:0] index = phase[INDEX_W-1:0];",
        "  reg [AMP_W-2:0] sin_mag;",
        "  reg [AMP_W-2:0] cos_mag;",
        "",
        "  function [AMP_W-2:0] quarter_sine;",
        "    input [INDEX_W-1:0] position;",
        "    begin",
        "      case (position)",
    ]

    # half-step offsets keep the quarter symmetric under ~index
    for k in range(1 << index_bits):
        value = round(peak * math.sin(2 * math.pi * (k + 0.5) / (1 << phase_bits)))
        lines.append(f"        {index_bits}'d{k}: quarter_sine = {amp_bits - 1}'d{value};")

    lines += [
        f"        default: quarter_sine = {amp_bits - 1}'d0;",
        "      endcase",
        "    end",
        "  endfunction",
        "",
        "  // odd quadrants run the quarter backwards",
        "  always @(*) begin",
        "    sin_mag = quarter_sine(sin_quadrant[0] ? ~index : index);",
        "    cos_mag = quarter_sine(cos_quadrant[0] ? ~index : index);",
        "    sin_out = sin_quadrant[1] ? -{1'b0, sin_mag} : {1'b0, sin_mag};",
        "    cos_out = cos_quadrant[1] ? -{1'b0, cos_mag} : {1'b0, cos_mag};",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"
