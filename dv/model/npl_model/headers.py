import pathlib
import re

INCLUDE_DIR = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "include"

_LITERAL = re.compile(r"(\d+)?'([sS]?)([bodhBODH])([0-9a-fA-F_xXzZ?]+)")
_LOCALPARAM = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", re.S)


def _to_python(expr):
    def literal(match):
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        return str(int(match.group(4).replace("_", ""), base))

    expr = _LITERAL.sub(literal, expr)
    return expr.replace("/", "//")


def load(names=("npl_defs.vh", "npl_regs.vh", "npl_rec.vh"), include_dir=INCLUDE_DIR):
    """Evaluate the scalar localparams of the include files into a dict."""
    values = {}
    for name in names:
        text = (pathlib.Path(include_dir) / name).read_text()
        text = re.sub(r"//[^\n]*", "", text)
        for match in _LOCALPARAM.finditer(text):
            expr = _to_python(match.group(2).strip())
            if "{" in expr:
                continue
            try:
                values[match.group(1)] = eval(expr, {"__builtins__": {}}, dict(values))
            except Exception:
                continue
    return values


class Defs:
    """Attribute access to the include-file constants (NPL_ prefix optional)."""

    def __init__(self, names=("npl_defs.vh", "npl_regs.vh", "npl_rec.vh"), include_dir=INCLUDE_DIR):
        self._values = load(names, include_dir)

    def __getattr__(self, name):
        values = self.__dict__["_values"]
        if name in values:
            return values[name]
        if "NPL_" + name in values:
            return values["NPL_" + name]
        raise AttributeError(name)

    def __contains__(self, name):
        return name in self._values or "NPL_" + name in self._values


DEFS = Defs()
