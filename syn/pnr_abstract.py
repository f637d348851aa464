"""Writes the abstract of a finished layout under the name by which a unit uses it as a block."""

import re
import shutil
import sys
from pathlib import Path

import klayout.db


def main():
    results = Path(sys.argv[1])
    module, name = sys.argv[2], sys.argv[3]
    word = re.compile(r"\b" + re.escape(module) + r"\b")

    # LEF AND LIBERTY
    # The module name stands only for the design itself in these files.
    sources = [(f"{module}.lef", f"{name}.lef"), (f"{module}_WC.lib", f"{name}_WC.lib"),
               (f"{module}_BC.lib", f"{name}_BC.lib")]
    for source, target in sources:
        text = (results / source).read_text()
        if not word.search(text):
            print(f"{results / source} does not name {module}")
            return 1
        if name != module:
            (results / target).write_text(word.sub(name, text))

    # GDS
    if name == module:
        shutil.copyfile(results / "6_final.gds", results / f"{name}.gds")
        return 0
    layout = klayout.db.Layout()
    layout.read(str(results / "6_final.gds"))
    cell = layout.cell(module)
    if cell is None:
        print(f"{results / '6_final.gds'} has no cell {module}")
        return 1
    if layout.cell(name) is not None:
        print(f"{results / '6_final.gds'} already has a cell {name}")
        return 1
    cell.name = name
    layout.write(str(results / f"{name}.gds"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
