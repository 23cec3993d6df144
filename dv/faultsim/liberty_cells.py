"""Kyupy cell library built at run time from the logic functions of Liberty files."""

import gzip
import re

from kyupy.techlib import TechLib

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)\s*\{")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?([^\s\")]+)\"?\s*\)\s*\{")
FLOP = re.compile(r"^\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!()*+^&|'])")


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def read_cells(path):
    """Cells of one Liberty file: pin directions, output functions and the ff group."""
    cells = {}
    cell = None
    pin = None
    group = None
    depth = 0
    cell_depth = pin_depth = group_depth = -1
    for line in read_text(path).splitlines():
        if match := CELL.match(line):
            cell = {"name": match[1], "pins": {}, "ff": None}
            cells[match[1]] = cell
            cell_depth = depth
        elif cell is not None and (match := PIN.match(line)) and depth == cell_depth + 1:
            pin = {"direction": None, "function": None}
            cell["pins"][match[1]] = pin
            pin_depth = depth
        elif cell is not None and (match := FLOP.match(line)) and depth == cell_depth + 1:
            group = {"state": match[1], "inverse": match[2]}
            cell["ff"] = group
            group_depth = depth
        elif (match := ATTRIBUTE.match(line)):
            name, value = match[1], match[2].strip()
            if pin is not None and depth == pin_depth + 1 and name in ("direction", "function"):
                pin[name] = value
            elif group is not None and depth == group_depth + 1:
                group[name] = value
        depth += line.count("{") - line.count("}")
        if pin is not None and depth <= pin_depth:
            pin = None
        if group is not None and depth <= group_depth:
            group = None
        if cell is not None and depth <= cell_depth:
            cell = None
    return cells


class Builder:
    """Writes a Liberty expression as Kyupy bench primitives."""

    def __init__(self, names):
        self.names = names
        self.lines = []
        self.count = 0

    def temporary(self, kind, operands):
        self.count += 1
        name = f"t{self.count}"
        self.lines.append(f"{name}={kind}({','.join(operands)})")
        return name

    def expression(self, text):
        tokens = TOKEN.findall(text)
        if "".join(tokens) != re.sub(r"\s+", "", text):
            raise ValueError(f"cannot read the function '{text}'")
        self.tokens = tokens
        self.position = 0
        result = self.parse_or()
        if self.position != len(tokens):
            raise ValueError(f"cannot read the function '{text}'")
        return result

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def parse_or(self):
        operands = [self.parse_xor()]
        while self.peek() in ("+", "|"):
            self.position += 1
            operands.append(self.parse_xor())
        return self.reduce("OR2", operands)

    def parse_xor(self):
        operands = [self.parse_and()]
        while self.peek() == "^":
            self.position += 1
            operands.append(self.parse_and())
        return self.reduce("XOR2", operands)

    def parse_and(self):
        operands = [self.parse_unary()]
        while self.peek() is not None and self.peek() not in ("+", "|", "^", ")"):
            if self.peek() in ("*", "&"):
                self.position += 1
            operands.append(self.parse_unary())
        return self.reduce("AND2", operands)

    def parse_unary(self):
        token = self.peek()
        self.position += 1
        if token == "!":
            return self.temporary("INV1", [self.parse_unary()])
        if token == "(":
            result = self.parse_or()
            if self.peek() != ")":
                raise ValueError("unbalanced parentheses")
            self.position += 1
            return self.postfix(result)
        if token in ("0", "1"):
            return self.temporary(f"__const{token}__", [])
        if token in self.names:
            return self.postfix(token)
        raise ValueError(f"unknown name '{token}'")

    def postfix(self, operand):
        while self.peek() == "'":
            self.position += 1
            operand = self.temporary("INV1", [operand])
        return operand

    def reduce(self, kind, operands):
        while len(operands) > 1:
            operands = [self.temporary(kind, operands[index:index + 2]) if index + 1 < len(operands)
                        else operands[index] for index in range(0, len(operands), 2)]
        return operands[0]


def cell_bench(cell, clocks):
    """One cell as bench text, or None for a cell without a logic function."""
    inputs = [name for name, pin in cell["pins"].items() if pin["direction"] == "input"]
    outputs = [name for name, pin in cell["pins"].items()
               if pin["direction"] == "output" and pin["function"]]
    if not outputs:
        return None
    names = set(inputs)
    builder = Builder(names)

    # A flop keeps its state in a Kyupy DFF. Preset and clear act at the next clock edge,
    # which is how Kyupy's own libraries take asynchronous set and reset.
    flop = cell["ff"]
    if flop is not None:
        clock = flop.get("clocked_on", "")
        if clock not in names:
            return None
        clocks.add((cell["name"], clock))
        state = builder.expression(flop["next_state"])
        if flop.get("clear"):
            keep = builder.temporary("INV1", [builder.expression(flop["clear"])])
            state = builder.temporary("AND2", [state, keep])
        if flop.get("preset"):
            state = builder.temporary("OR2", [state, builder.expression(flop["preset"])])
        builder.lines.append(f"s0=DFF({state},{clock})")
        builder.names = names | {flop["state"], flop["inverse"]}
        builder.lines.append(f"{flop['state']}=BUF1(s0)")
        functions = " ".join(cell["pins"][output]["function"] for output in outputs)
        if re.search(rf"\b{flop['inverse']}\b", functions):
            builder.lines.append(f"{flop['inverse']}=INV1(s0)")

    body = []
    for output in outputs:
        result = builder.expression(cell["pins"][output]["function"])
        body.append(f"{output}=BUF1({result})")
    return (f"{cell['name']} input({','.join(inputs)}) output({','.join(outputs)}) "
            + " ".join(builder.lines + body) + " ;")


def load_library(paths, used=None):
    """Kyupy TechLib of the cells in the Liberty files (only those in used, if given).
    Returns the library and the set of (cell, clock pin) pairs of its flops."""
    entries = []
    clocks = set()
    for path in paths:
        for name, cell in read_cells(path).items():
            if used is not None and name not in used:
                continue
            text = cell_bench(cell, clocks)
            if text is not None:
                entries.append(text)
    return TechLib("\n".join(entries) + "\n"), clocks
