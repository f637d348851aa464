"""Drops the parameters of block instances from a layout netlist, after checking them against
the defaults at which the blocks were laid out."""

import re
import sys
from pathlib import Path


def literal_value(text):
    """Returns the integer of a Verilog number such as 2, 32'sh00000002 or 4'b0101."""
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(?:\d+)?'s?([bodhBODH])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1).lower()]
        return int(match.group(2), base)
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    raise ValueError(f"parameter value {text} is not a plain number")


def default_parameters(module):
    source = Path("rtl") / f"{module}.v"
    text = source.read_text()
    header = re.search(r"module\s+" + module + r"\s*#\s*\((.*?)\)\s*\(", text, re.S)
    if header is None:
        return {}
    return {name: literal_value(value) for name, value in
            re.findall(r"parameter\s+(\w+)\s*=\s*([^,\s/]+)", header.group(1))}


def main():
    netlist = Path(sys.argv[1])
    blocks = sys.argv[2:]
    text = netlist.read_text()
    defaults = {block: default_parameters(block) for block in blocks}
    problems = []

    def strip(match):
        block = match.group(2)
        for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3)):
            if defaults[block].get(name) != literal_value(value):
                problems.append(f"{match.group(4)}: {block} has {name} = {value}, "
                                f"the block was laid out with {defaults[block].get(name)}")
        return f"{match.group(1)}{block} {match.group(4)} ("

    pattern = re.compile(r"^(\s*)(" + "|".join(map(re.escape, blocks)) +
                         r")\s*#\((.*?)\)\s*(\S+)\s*\(", re.M)
    text = pattern.sub(strip, text)
    if problems:
        print("\n".join(problems))
        return 1
    netlist.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
