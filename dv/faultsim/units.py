"""The fault-simulated units and their ports as listed in units.txt."""

from pathlib import Path

UNITS_FILE = Path(__file__).resolve().parent / "units.txt"


def read_units(path=UNITS_FILE):
    """Unit name: {"module", "instances" [(label, path)], "inputs", "outputs"}, in file order."""
    units = {}
    current = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if words[0] == "unit" and len(words) == 3:
            current = units.setdefault(words[1], {"module": words[2], "instances": [],
                                                  "inputs": [], "outputs": []})
        elif current is None:
            raise ValueError(f"{path}:{number}: a line before the first unit")
        elif words[0] == "instance" and len(words) == 3:
            current["instances"].append((words[1], words[2]))
        elif words[0] == "in":
            current["inputs"] += words[1:]
        elif words[0] == "out":
            current["outputs"] += words[1:]
        else:
            raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
    for name, unit in units.items():
        if not unit["instances"] or not unit["outputs"] or unit["inputs"][:1] != ["rst_ni"]:
            raise ValueError(f"{path}: unit {name} needs an instance, outputs and rst_ni first")
    return units
