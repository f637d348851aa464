"""Gives each block instance of a layout netlist the name of the block laid out at its
parameters, and drops the parameters, which the flow's netlist reader refuses."""

import re
import sys
from pathlib import Path


def literal_value(text):
    """Returns the integer of a Verilog number such as 2, -1, 32'sh00000002 or 4'b0101."""
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(?:\d+)?'(s?)([bodhBODH])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()]
        value = int(match.group(3), base)
        size = re.match(r"\d+", text)
        if match.group(1) and size and value >= 1 << (int(size.group()) - 1):
            value -= 1 << int(size.group())
        return value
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


def block_name(entry):
    """Returns the module, the full parameter set and the layout name of a block entry."""
    module, _, params = entry.partition(":")
    values = default_parameters(module)
    tag = module
    for pair in filter(None, params.split(",")):
        name, _, value = pair.partition("=")
        if name not in values:
            raise ValueError(f"{entry}: {module} has no parameter {name}")
        values[name] = literal_value(value)
        tag += f".{name}-{value}"
    return module, values, tag.replace(".", "_").replace("-", "_")


def main():
    netlist = Path(sys.argv[1])
    blocks = [block_name(entry) for entry in sys.argv[2:]]
    modules = sorted({module for module, _, _ in blocks})
    text = netlist.read_text()
    problems = []

    def rename(match):
        module, instance = match.group(2), match.group(4)
        values = default_parameters(module)
        for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3) or ""):
            values[name] = literal_value(value)
        names = [name for block, block_values, name in blocks
                 if block == module and block_values == values]
        if not names:
            problems.append(f"{instance}: no block of {module} was laid out with " +
                            " ".join(f"{key}={value}" for key, value in sorted(values.items())))
            return match.group(0)
        return f"{match.group(1)}{names[0]} {instance} ("

    pattern = re.compile(r"^(\s*)(" + "|".join(map(re.escape, modules)) +
                         r")\s*(?:#\((.*?)\))?\s*(\S+)\s*\(", re.M)
    text = pattern.sub(rename, text)
    if problems:
        print("\n".join(problems))
        return 1
    netlist.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
