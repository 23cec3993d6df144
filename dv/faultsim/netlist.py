"""A unit's netlist in Kyupy, with its stuck-at fault sites and port bit maps."""

import re
from dataclasses import dataclass

import numpy as np
from kyupy import verilog

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)
CELL_KIND = re.compile(r"\b(\w+_ASAP7_75t_\w+)\b")
ESCAPED = re.compile(r"(\\\S+\s)")
DOLLAR_NAME = re.compile(r"(?<![\w$])([A-Za-z_][\w$]*\$[\w$]*)")


def escape_names(text):
    """Kyupy reads no '$' in plain names, so such names are written as escaped names."""
    parts = ESCAPED.split(text)
    for index in range(0, len(parts), 2):
        parts[index] = DOLLAR_NAME.sub(lambda match: f"\\{match[1]} ", parts[index])
    return "".join(parts)


@dataclass
class Site:
    kind: str        # net or pin
    cell: str        # driving cell (net) or reading cell (pin), or the port
    pin: str
    net: str
    line: object     # Kyupy line, kept as an object because resolving cells renumbers lines
    merged: str = "" # the pin folded into a fanout-free net


def ports(text):
    """Ports in declaration order: (direction, name, width)."""
    found = []
    for direction, high, low, name in PORT.findall(text):
        width = int(high) - int(low) + 1 if high else 1
        found.append((direction, name, width))
    return found


class Netlist:
    def __init__(self, path, library_loader, clock="clk_i"):
        text = escape_names(open(path).read())
        self.ports = ports(text)
        used = set(CELL_KIND.findall(text))
        self.library, self.flop_clocks = library_loader(used)
        circuit = verilog.parse(text, tlib=self.library, branchforks=True)
        self.cells = sum(1 for node in circuit.nodes if node.kind in self.library.cells)
        self.sites, self.uncollapsed = self.find_sites(circuit, clock)
        circuit.resolve_tlib_cells(self.library)
        self.remove_dead_logic(circuit)
        self.circuit = circuit
        self.clock = clock

    @staticmethod
    def remove_dead_logic(circuit):
        """Kyupy schedules a fork only once every branch of it is scheduled, so logic that reaches
        no output (such as the unused half of a full adder) would leave a shared fork, and the
        live logic behind it, unscheduled. We remove such logic first."""
        keep = set(circuit.io_nodes)
        for node in list(circuit.nodes):
            if node.circuit is None or node in keep:
                continue
            if not any(line is not None for line in node.outs):
                circuit.remove_dangling_nodes(node, keep=keep)

    def pin_name(self, node, position, output):
        if node.kind in self.library.cells:
            return self.library.pin_name(node.kind, position, output)
        return node.name

    def find_sites(self, circuit, clock):
        """Stem of every net and every reading pin. A pin that is the only reader of its net
        has the same faults as the net and is folded into it."""
        nets = []
        pins = []
        for line in circuit.lines:
            driver, reader = line.driver, line.reader
            if reader.kind != "__fork__":
                pins.append(line)
            elif driver.kind != "__fork__":
                nets.append(line)

        def readers(fork):
            found = []
            for out in fork.outs:
                if out is None:
                    continue
                if out.reader.kind == "__fork__":
                    found += readers(out.reader)
                else:
                    found.append(out)
            return found

        sites = []
        folded = set()
        for line in nets:
            fork = line.reader
            driver = line.driver
            if driver.kind in ("input", "output"):
                cell, pin = "port", driver.name
            else:
                cell, pin = driver.name, self.pin_name(driver, line.driver_pin, True)
            site = Site("net", cell, pin, fork.name, line)
            pin_lines = readers(fork)
            if len(pin_lines) == 1:
                reader_line = pin_lines[0]
                folded.add(reader_line)
                site.merged = self.describe_pin(reader_line)
            sites.append(site)
        for line in pins:
            if line in folded:
                continue
            node = line.reader
            net = line.driver.name.split("~")[0]
            if node.kind == "output":
                sites.append(Site("pin", "port", node.name, net, line))
            else:
                sites.append(Site("pin", node.name, self.pin_name(node, line.reader_pin, False),
                                  net, line))
        uncollapsed = 2 * (len(nets) + len(pins))
        return sites, uncollapsed

    def describe_pin(self, line):
        node = line.reader
        if node.kind == "output":
            return f"port {node.name}"
        return f"{node.name}/{self.pin_name(node, line.reader_pin, False)}"

    def bit_map(self, direction, order):
        """Kyupy I/O positions of the direction and, for each, its bit in the recorder's
        concatenation of the ports in order (first port most significant)."""
        widths = {name: width for _, name, width in self.ports}
        offsets = {}
        position = sum(widths[name] for name in order)
        for name in order:
            position -= widths[name]
            offsets[name] = position
        positions = []
        bits = []
        for index, node in enumerate(self.circuit.io_nodes):
            is_input = len(node.ins) == 0
            if is_input != (direction == "input"):
                continue
            match = re.match(r"^(\w+)(?:\[(\d+)\])?$", node.name)
            name, bit = match[1], int(match[2] or 0)
            if name not in offsets:
                continue
            positions.append(index)
            bits.append(offsets[name] + bit)
        return np.array(positions, dtype=np.int64), np.array(bits, dtype=np.int64)
