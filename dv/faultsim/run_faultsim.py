#!/usr/bin/env python3
"""Stuck-at fault simulation of the compare matrix, voter, sequencer and firewall netlists."""

import argparse
import concurrent.futures
import functools
import hashlib
import heapq
import itertools
import json
import math
import multiprocessing
import os
import random
import resource
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import liberty_cells  # noqa: E402
from kernel import FaultSim  # noqa: E402
from netlist import Netlist, escape_names, ports  # noqa: E402
from units import read_units  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TARGET = 0.99

# Lock-mode workload: test, seed, detection bound in cycles (pair 4, triple 5)
TESTS = [
    ("top_pair_traffic", 1, 4),
    ("top_triple_join", 1, 5),
    ("top_pair_diverge_payload_leader", 1, 4),
    ("top_pair_diverge_valid_checker", 1, 4),
    ("top_triple_outvote_slot1", 1, 5),
    ("top_fw_refuse", 1, 4),
    ("top_triple_join", 3, 5),
]

# Unit, netlist top and its instances: (replay name, instance path below the testbench)
PORT_LISTS = read_units()
UNITS = {name: (unit["module"], unit["instances"]) for name, unit in PORT_LISTS.items()}

CLASSES = [
    "not activated",
    "detected without effect",
    "detected before effect",
    "detected during or after effect",
    "not detected without effect",
    "not detected with effect",
]
GOOD = {"detected without effect", "detected before effect", "detected during or after effect",
        "not detected without effect"}

# A fault replayed in several tests takes the first class of this list that any of its tests
# gives. An effect at the ports ranks above a latent fault.
SEVERITY = ["not detected with effect", "detected during or after effect",
            "not detected without effect", "detected before effect", "detected without effect"]

# Replayed activated faults per unit, and the activating tests each of them runs in
REPLAY_LIMITS = {"compare_matrix": 250, "voter": 250, "sequencer": 250, "firewall": 250,
                 "fw_stage": 250, "error_gate": 250}
TESTS_PER_FAULT = 2
UNIT_ORDER = ["compare_matrix", "fw_stage", "firewall", "sequencer", "error_gate", "voter"]
TRACE_BYTES = 300_000_000

BIT = np.full(256, 255, dtype=np.uint8)
BIT[ord("0")] = 0
BIT[ord("1")] = 1
for unknown in "xXzZ":
    BIT[ord(unknown)] = 16


def log(message):
    print(message, flush=True)


def fail(message):
    print(f"FAULTSIM FAILED: {message}", flush=True)
    sys.exit(1)


# Records

def read_record(path):
    """One recorder file: input bits, output bits and output X flags per cycle, LSB first."""
    lines = Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("# in "):
        fail(f"{path}: no recorder header")
    words = lines[0].split()
    in_width, out_width = int(words[2]), int(words[4])
    fields = [line.split() for line in lines[1:]]
    if any(len(field) != 2 for field in fields):
        fail(f"{path}: a line without exactly two fields")

    def bits(column, width):
        text = [field[column] for field in fields]
        if any(len(value) != width for value in text):
            fail(f"{path}: field widths differ from the header")
        raw = np.frombuffer("".join(text).encode(), dtype=np.uint8).reshape(len(text), width)
        values = BIT[raw]
        if (values == 255).any():
            fail(f"{path}: a character that is not a binary digit")
        unknown = values == 16
        values = np.where(unknown, 0, values)
        return values[:, ::-1].copy(), unknown[:, ::-1].copy()

    inputs, input_x = bits(0, in_width)
    outputs, output_x = bits(1, out_width)
    return {"in": inputs, "in_x": input_x, "out": outputs, "out_x": output_x,
            "in_width": in_width, "out_width": out_width}


def test_words(test, seed):
    plusargs = []
    for line in (ROOT / "dv" / "tests" / "tests.list").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == test:
            if "randinit" in words:
                fail(f"{test} starts from a random state, which a replay cannot repeat")
            plusargs = [word for word in words[1:] if word.startswith("+")]
    return ["--seed", str(seed), f"+TEST={test}", f"+SEED={seed}"] + plusargs


def simulate(args, folder, words, log_name):
    folder.mkdir(parents=True, exist_ok=True)
    command = [args.sim, "-f", "rtl/pdl_frame.f", "-f", "dv/tb.f"] + words
    command += ["--top", "pdl_frame_tb", f"+FS_RECORD={folder}"]
    try:
        with open(folder / log_name, "w") as output:
            result = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return None, "time-out"
    text = (folder / log_name).read_text(errors="replace")
    return result.returncode, text


def map_cache_first(args, function, items):
    """Results of function over items, the first alone so that it builds the simulator's cache."""
    results = [function(items[0])]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results += list(pool.map(function, items[1:]))
    return results


def record_tests(args):
    """Good runs of the workload with every unit boundary and the frame ports recorded."""
    def one(entry):
        test, seed, _ = entry
        folder = args.build / "record" / f"{test}_s{seed}"
        shutil.rmtree(folder, ignore_errors=True)
        code, text = simulate(args, folder, ["-f", "dv/faultsim/record.f"] + test_words(test, seed),
                              "sim.log")
        if code is None:
            return test, "time-out"
        if f"TEST PASSED {test}" not in text or code != 0:
            return test, f"the recording run did not pass (exit code {code}), see {folder}/sim.log"
        return test, None

    for test, problem in map_cache_first(args, one, TESTS):
        if problem:
            fail(f"recording {test}: {problem}")
    log(f"recorded {len(TESTS)} tests")


def probe_path(folder, instance):
    return folder / f"pdl_frame_tb.{instance}.u_fs_probe.txt"


def port_paths(folder):
    return {name: folder / f"pdl_frame_tb.u_frame.u_fs_{name}.txt"
            for name in ("port_req", "core_rsp", "sm_pins")}


# Netlists in Kyupy

class Unit:
    def __init__(self, args, name):
        self.name = name
        self.module, self.instances = UNITS[name]
        path = args.build / "netlist" / f"{self.module}.v"
        if not path.exists():
            fail(f"no netlist {path}")
        libraries = (args.build / "netlist" / "liberty.txt").read_text().split()
        self.netlist = Netlist(path, lambda used: liberty_cells.load_library(libraries, used))
        inputs = [port for direction, port, _ in self.netlist.ports
                  if direction == "input" and port != "clk_i"]
        outputs = [port for direction, port, _ in self.netlist.ports if direction == "output"]
        # The recorder and the replay take their port order from units.txt
        listed = PORT_LISTS[name]
        if inputs != listed["inputs"] or outputs != listed["outputs"]:
            raise GoodMachineError(
                f"{name}: the ports of {path.name} differ from units.txt (inputs "
                f"{' '.join(inputs)}; outputs {' '.join(outputs)})")
        self.in_width = sum(width for _, port, width in self.netlist.ports if port in inputs)
        self.out_width = sum(width for _, port, width in self.netlist.ports if port in outputs)
        self.pi_pos, self.pi_bits = self.netlist.bit_map("input", inputs)
        self.po_pos, self.po_bits = self.netlist.bit_map("output", outputs)
        self.reset_bit = self.in_width - 1

        # Sites without a simulated line (clock pins, unread outputs) carry no fault
        self.simulators = {}
        probe = self.simulator(64)
        self.sites = []
        self.excluded = []
        for site in self.netlist.sites:
            if site.line.circuit is not None and probe.c_locs[site.line.index] >= 0:
                self.sites.append(site)
            else:
                self.excluded.append(site)
        driven = probe.c_locs[probe.ppo_offset + self.po_pos] >= 0
        self.undriven = [self.netlist.circuit.io_nodes[pos].name for pos in self.po_pos[~driven]]
        self.faults = [(unit_instance, index, value) for unit_instance in range(len(self.instances))
                       for index in range(len(self.sites)) for value in (0, 1)]

    def simulator(self, slots):
        """Kyupy's schedule takes seconds to build for the larger units, so it is kept."""
        slots = max(64, (slots + 63) // 64 * 64)
        if slots not in self.simulators:
            self.simulators[slots] = FaultSim(self.netlist.circuit, slots)
        return self.simulators[slots]

    def describe(self, fault):
        instance, index, value = fault
        site = self.sites[index]
        label = self.instances[instance][0]
        where = f"net {site.net} ({site.cell}/{site.pin})" if site.kind == "net" \
            else f"pin {site.cell}/{site.pin} (net {site.net})"
        return label, where, f"stuck-at-{value}"


def run_unit(unit, record, faults, traces=False, slots=4096):
    """Simulates the faults on one record. Returns the first cycle at which each fault changes
    a unit output (-1 for none), and with traces the output bits per cycle for each fault."""
    inputs, outputs, output_x = record["in"], record["out"], record["out_x"]
    cycles = len(inputs)
    reset = inputs[:, unit.reset_bit] == 0
    if not reset.any():
        fail(f"{unit.name}: the record shows no reset")
    start = int(np.argmax(reset))
    expected_all = outputs[:, unit.po_bits]
    unknown_all = output_x[:, unit.po_bits]
    stimulus = inputs[:, unit.pi_bits]
    first = np.full(len(faults), -1, dtype=np.int64)
    trace_list = [None] * len(faults) if traces else None
    per_batch = slots - 1
    for begin in range(0, max(1, len(faults)), per_batch):
        batch = faults[begin:begin + per_batch]
        sim = unit.simulator(len(batch) + 1)
        sim.set_faults([(unit.sites[index].line.index, value) for _, index, value in batch])
        sim.s[...] = 0
        sim.c[...] = 0
        nbytes = sim.s.shape[-1]
        deviated = np.full(sim.sims, -1, dtype=np.int64)
        captured = np.zeros((cycles, len(unit.po_pos), nbytes), dtype=np.uint8) if traces else None
        for cycle in range(start, cycles):
            sim.s[0, unit.pi_pos, 0, :] = (stimulus[cycle] * 255)[:, None]
            sim.s_to_c()
            sim.c_prop()
            sim.c_to_s()
            if reset[cycle]:
                sim.s_ppo_to_ppi()
                sim.s_to_c()
                sim.c_prop()
                sim.c_to_s()
            values = sim.s[1, unit.po_pos, 0, :]
            if traces:
                captured[cycle] = values
            sim.s_ppo_to_ppi()
            known = ~unknown_all[cycle]
            difference = (values ^ (expected_all[cycle] * 255)[:, None])[known]
            if difference.size:
                bits = np.unpackbits(np.bitwise_or.reduce(difference, axis=0), bitorder="little")
                if bits[0]:
                    row = int(np.argmax(difference[:, 0] & 1 != 0))
                    name = unit.netlist.circuit.io_nodes[unit.po_pos[known][row]].name
                    raise GoodMachineError(f"{unit.name}: the fault-free netlist differs from the "
                                           f"RTL at cycle {cycle}, output {name}")
                # The ports show nothing while rst_ni is low, so a deviation counts from the
                # first cycle out of reset.
                if not reset[cycle]:
                    new = (bits[:sim.sims] == 1) & (deviated < 0)
                    deviated[new] = cycle
            if not traces and batch and (deviated[1:len(batch) + 1] >= 0).all():
                break
        first[begin:begin + len(batch)] = deviated[1:len(batch) + 1]
        if traces:
            for slot in range(1, len(batch) + 1):
                trace_list[begin + slot - 1] = (captured[:, :, slot // 8] >> (slot % 8)) & 1
    return first, trace_list, start


class GoodMachineError(Exception):
    pass


# Replay into the frame

def faulty_vectors(unit, record, trace, first):
    """Hex lines of the unit's outputs from the first deviating cycle on, in the recorder's
    order. Outputs the netlist does not drive keep their recorded values."""
    outputs = record["out"][first:].copy()
    outputs[:, unit.po_bits] = trace[first:]
    return hex_lines(outputs, record["out_width"])


def hex_lines(outputs, width):
    digits = (width + 3) // 4
    padded = np.zeros((len(outputs), digits * 4), dtype=np.uint8)
    padded[:, :outputs.shape[1]] = outputs
    nibbles = np.packbits(padded[:, ::-1].reshape(len(outputs), digits, 4), axis=2,
                          bitorder="big")[:, :, 0] >> 4
    table = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    text = table[nibbles].tobytes().decode()
    return [text[row * digits:(row + 1) * digits] for row in range(len(outputs))]


def read_ports(folder):
    paths = port_paths(folder)
    for path in paths.values():
        if not path.exists():
            return None
    return {name: read_record(path) for name, path in paths.items()}


def lock_code_bad(pair, phase_pair):
    return pair != phase_pair and pair != (1 - phase_pair[0], 1 - phase_pair[1])


def classify(golden, faulty, first, bound, ended_early):
    """Effect and detection at the frame ports from the first deviating cycle on."""
    cycles = min(len(golden["sm_pins"]["out"]), len(faulty["sm_pins"]["out"]))
    ports = 4
    effect = None
    detection = None

    def pin(record, cycle, group):
        # sm_pins: {phase[1:0], lock[3:0][1:0], integrity[3:0][1:0], availability[3:0][1:0]}
        bits = record["sm_pins"]["out"][cycle]
        base = {"availability": 0, "integrity": 8, "lock": 16}[group]
        return [(int(bits[base + 2 * port + 1]), int(bits[base + 2 * port])) for port in range(ports)]

    def phase(record, cycle):
        bits = record["sm_pins"]["out"][cycle]
        return int(bits[25]), int(bits[24])

    for cycle in range(first, cycles):
        if effect is None:
            reached = []
            for name, label in (("port_req", "AXI request at port"),
                                ("core_rsp", "AXI response to core")):
                good = golden[name]["out"][cycle]
                bad = faulty[name]["out"][cycle]
                width = len(good) // ports
                for port in range(ports):
                    if not np.array_equal(good[port * width:(port + 1) * width],
                                          bad[port * width:(port + 1) * width]):
                        reached.append(f"{label} {port}")
            good_lock, bad_lock = pin(golden, cycle, "lock"), pin(faulty, cycle, "lock")
            reached += [f"lock pins port {port}" for port in range(ports)
                        if good_lock[port] != bad_lock[port]]
            good_phase, bad_phase = phase(golden, cycle), phase(faulty, cycle)
            for group in ("integrity", "availability"):
                good_pair, bad_pair = pin(golden, cycle, group), pin(faulty, cycle, group)
                reached += [f"{group} error lost port {port}" for port in range(ports)
                            if good_pair[port] != good_phase and bad_pair[port] == bad_phase]
            if reached:
                effect = (cycle, reached)
        if detection is None:
            good_phase, bad_phase = phase(golden, cycle), phase(faulty, cycle)
            for group in ("integrity", "availability"):
                good_pair, bad_pair = pin(golden, cycle, group), pin(faulty, cycle, group)
                for port in range(ports):
                    if bad_pair[port] != bad_phase and good_pair[port] == good_phase:
                        detection = (cycle, f"{group} port {port}")
                        break
                if detection:
                    break
        # The lock rails come from the two table copies, so a lock pair that is neither the
        # phase pair (free) nor its inverse (locked) is an error the safety manager decodes.
        if detection is None:
            good_pair, bad_pair = pin(golden, cycle, "lock"), pin(faulty, cycle, "lock")
            for port in range(ports):
                if lock_code_bad(bad_pair[port], phase(faulty, cycle)) and \
                        not lock_code_bad(good_pair[port], phase(golden, cycle)):
                    detection = (cycle, f"lock port {port}")
                    break
        if effect is not None and detection is not None:
            break
    if effect is None and ended_early:
        effect = (cycles, ["testbench stopped the run"])

    in_time = detection is not None and detection[0] - first <= bound
    if in_time:
        if effect is None:
            kind = "detected without effect"
        elif detection[0] < effect[0]:
            kind = "detected before effect"
        else:
            kind = "detected during or after effect"
    else:
        kind = "not detected without effect" if effect is None else "not detected with effect"
    return kind, effect, detection


@functools.lru_cache(maxsize=64)
def good_inputs(path):
    return read_record(path)["in"]


def replay_one(args, job):
    folder = job["folder"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    replay_file = Path(job["file"])
    words = ["-f", "dv/faultsim/replay.f"] + test_words(job["test"], job["seed"])
    words += [f"+FS_REPLAY={replay_file}", f"+FS_UNIT={job['unit']}",
              f"+FS_RECORD_ONLY=pdl_frame_tb.{job['instance']}.u_fs_probe"]
    started = time.monotonic()
    code, text = simulate(args, folder, words, "sim.log")
    if code is None:
        return job, None, "time-out"
    if "FS_REPLAY" not in text:
        return job, None, "the replay file was not read"
    ports = read_ports(folder)
    if ports is None:
        return job, None, "no port record"
    horizon = None
    unit_record = probe_path(folder, job["instance"])
    if unit_record.exists():
        seen = read_record(unit_record)["in"]
        good = good_inputs(job["record"])
        rows = min(len(seen), len(good))
        differ = np.flatnonzero((seen[:rows] != good[:rows]).any(axis=1))
        horizon = int(differ[0]) if len(differ) else None
    for path in folder.glob("*u_fs_probe.txt"):
        path.unlink()
    return job, {"ports": ports, "horizon": horizon, "seconds": time.monotonic() - started,
                 "passed": f"TEST PASSED {job['test']}" in text}, None




def first_difference(golden, seen):
    """The first cycle and port at which two port records differ, or None."""
    cycles = max(len(golden["sm_pins"]["out"]), len(seen["sm_pins"]["out"]))
    for cycle in range(cycles):
        for name in ("port_req", "core_rsp", "sm_pins"):
            good, bad = golden[name], seen[name]
            if cycle >= len(good["out"]) or cycle >= len(bad["out"]):
                return cycle, f"{name}: the record of the {'good' if cycle >= len(good['out']) else 'replayed'} run ends"
            differ = np.flatnonzero((good["out"][cycle] != bad["out"][cycle])
                                    | (good["out_x"][cycle] != bad["out_x"][cycle]))
            if len(differ):
                bit = int(differ[0])
                if name == "sm_pins":
                    group = ["availability", "integrity", "lock", "phase"][min(3, bit // 8)]
                    where = f"{group} pins, bit {bit}"
                else:
                    width = len(good["out"][cycle]) // 4
                    where = f"port {bit // width}, bit {bit % width}"
                return cycle, f"{name} {where}"
    return None


def null_replay_check(args, names, golden_ports):
    """Replays every unit instance's own good outputs in every test, from the first cycle out of
    reset, so the forced unit must leave the frame's ports and the unit's inputs as they were
    in the good run. A replay that is not exact in this case cannot be trusted with a fault."""
    folder = args.build / "null_replay"
    shutil.rmtree(folder, ignore_errors=True)
    jobs = []
    for name in names:
        for label, instance in UNITS[name][1]:
            for test, seed, bound in TESTS:
                path = probe_path(args.build / "record" / f"{test}_s{seed}", instance)
                if not path.exists():
                    fail(f"no record of {label} in {test}")
                record = read_record(path)
                reset = record["in"][:, record["in_width"] - 1] == 0
                if not reset.any():
                    fail(f"{label} in {test}: the record shows no reset")
                start = int(np.argmax(reset))
                out_of_reset = np.flatnonzero(~reset[start:])
                if not len(out_of_reset):
                    fail(f"{label} in {test}: the record never leaves reset")
                first = start + int(out_of_reset[0])
                replay_file = folder / "input" / f"{label}_{test}_s{seed}.txt"
                replay_file.parent.mkdir(parents=True, exist_ok=True)
                lines = hex_lines(record["out"][first:], record["out_width"])
                replay_file.write_text(f"{first} {record['out_width']}\n" + "\n".join(lines)
                                       + "\n")
                jobs.append({"unit": label, "instance": instance, "test": test, "seed": seed,
                             "first": first, "file": str(replay_file), "record": str(path),
                             "folder": folder / f"{label}_{test}_s{seed}"})

    def one(job):
        _, replay, problem = replay_one(args, job)
        if problem:
            return job, problem
        found = first_difference(golden_ports[(job["test"], job["seed"])], replay["ports"])
        if found:
            return job, f"the port record differs from the good run at cycle {found[0]}, {found[1]}"
        if replay["horizon"] is not None:
            return job, f"the unit's inputs differ from the good run at cycle {replay['horizon']}"
        return job, None

    problems = map_cache_first(args, one, jobs)
    for job, problem in problems:
        if problem:
            log(f"null replay of {job['unit']} in {job['test']} seed {job['seed']} from cycle "
                f"{job['first']}: "
                f"{problem} ({job['folder']})")
    failed = [job for job, problem in problems if problem]
    if failed:
        fail(f"{len(failed)} of {len(jobs)} null replays do not reproduce the good run")
    log(f"null replays: all {len(jobs)} reproduce the good run's ports and unit inputs")


def wilson(successes, count, z=1.96):
    if count == 0:
        return 0.0, 1.0
    p = successes / count
    centre = (p + z * z / (2 * count)) / (1 + z * z / count)
    half = z * math.sqrt(p * (1 - p) / count + z * z / (4 * count * count)) / (1 + z * z / count)
    return max(0.0, centre - half), min(1.0, centre + half)


# Work of the unit processes. A process keeps the units it has built, because Kyupy takes
# seconds to read and schedule the larger ones.

UNIT_CACHE = {}


def load_unit(build, name, fault_limit, seed, sites=""):
    """The unit, its simulated faults (a sample beyond fault_limit) and the random state after
    that draw, which the replay draw goes on from. With sites, only the faults whose
    description matches that expression are simulated."""
    key = (str(build), name, fault_limit, seed, sites)
    if key not in UNIT_CACHE:
        unit = Unit(argparse.Namespace(build=build), name)
        rng = random.Random(f"{seed}:{name}")
        faults = unit.faults
        if sites:
            faults = [fault for fault in faults
                      if re.search(sites, " ".join(unit.describe(fault)))]
        sampled = len(faults) > fault_limit
        if sampled:
            faults = sorted(rng.sample(faults, fault_limit))
        UNIT_CACHE[key] = (unit, faults, sampled, rng.getstate())
    return UNIT_CACHE[key]


def load_record(build, unit, column, instance_index):
    test, seed_number, _ = TESTS[column]
    label, instance = unit.instances[instance_index]
    path = probe_path(build / "record" / f"{test}_s{seed_number}", instance)
    record = read_record(path)
    if record["in_width"] != unit.in_width or record["out_width"] != unit.out_width:
        raise GoodMachineError(f"{label} in {test}: record widths {record['in_width']}/"
                               f"{record['out_width']} against netlist {unit.in_width}/"
                               f"{unit.out_width}")
    return record, path


def activation_task(build, name, column, fault_limit, seed, sites):
    """Good-machine check and first deviation of every simulated fault in one test."""
    started = time.process_time()
    unit, faults, sampled, state = load_unit(build, name, fault_limit, seed, sites)
    test = TESTS[column][0]
    first = np.full(len(faults), -1, dtype=np.int64)
    notes = []
    for instance_index, (label, _) in enumerate(unit.instances):
        rows = [row for row, fault in enumerate(faults) if fault[0] == instance_index]
        try:
            record, _ = load_record(build, unit, column, instance_index)
            run_unit(unit, record, [], slots=64)
            tick = time.monotonic()
            if rows:
                first[rows], _, _ = run_unit(unit, record, [faults[row] for row in rows])
        except GoodMachineError as error:
            return {"error": f"good-machine check on {test}: {error}"}
        notes.append(f"{label} {test}: {int((first[rows] >= 0).sum())} of {len(rows)} faults "
                     f"change a unit output ({time.monotonic() - tick:.0f} s)")
    return {"name": name, "column": column, "first": first, "notes": notes, "state": state,
            "seconds": time.process_time() - started, "cells": unit.netlist.cells,
            "instances": len(unit.instances),
            "uncollapsed": unit.netlist.uncollapsed * len(unit.instances),
            "collapsed": len(unit.faults), "excluded": len(unit.excluded) * len(unit.instances),
            "sites": len(unit.sites), "simulated": len(faults), "sampled": sampled,
            "undriven": unit.undriven}


def trace_task(build, name, column, rows, starts, fault_limit, seed, sites):
    """Replay files of the given faults in one test: the unit's faulty outputs from each fault's
    first deviation in that test to the end of the record."""
    started = time.process_time()
    unit, faults, _, _ = load_unit(build, name, fault_limit, seed, sites)
    test, seed_number, bound = TESTS[column]
    folder = build / "replay_input" / name
    folder.mkdir(parents=True, exist_ok=True)
    jobs = []
    by_instance = {}
    for row, start in zip(rows, starts):
        by_instance.setdefault(faults[row][0], []).append((row, start))
    for instance_index, entries in sorted(by_instance.items()):
        label, instance = unit.instances[instance_index]
        try:
            record, path = load_record(build, unit, column, instance_index)
        except GoodMachineError as error:
            return {"error": str(error)}
        # Every fault's trace is a full copy of the outputs, so the batch is as large as about
        # 300 MB of traces allows, and written out before the next one is simulated.
        size = TRACE_BYTES // max(1, len(record["out"]) * unit.out_width)
        size = max(63, min(4095, (size + 1) // 64 * 64 - 1))
        for begin in range(0, len(entries), size):
            batch = entries[begin:begin + size]
            _, traces, _ = run_unit(unit, record, [faults[row] for row, _ in batch],
                                    traces=True, slots=len(batch) + 1)
            for (row, start), trace in zip(batch, traces):
                lines = faulty_vectors(unit, record, trace, start)
                text = f"{start} {record['out_width']}\n" + "\n".join(lines) + "\n"
                key = hashlib.sha1((f"{label} {test} {seed_number} " + text).encode()).hexdigest()
                replay_file = folder / f"{key}.txt"
                replay_file.write_text(text)
                jobs.append({"unit": label, "instance": instance, "test": test, "column": column,
                             "seed": seed_number, "bound": bound, "first": start, "row": row,
                             "unit_name": name, "key": key, "file": str(replay_file),
                             "record": str(path), "fault": unit.describe(faults[row])})
            del traces
    return {"name": name, "column": column, "jobs": jobs, "seconds": time.process_time() - started}


def parse_limits(text, names):
    """A replay limit for every unit, or unit=limit pairs over the defaults."""
    limits = dict(REPLAY_LIMITS)
    if text:
        if "=" not in text:
            return {name: int(text) for name in names}
        for pair in text.split(","):
            name, value = pair.split("=")
            if name not in UNITS:
                fail(f"no unit {name} in --replay-limit")
            limits[name] = int(value)
    return limits


def pick_replays(name, first, state, limit, tests_per_fault, seed):
    """The sampled activated faults of a unit and, for each, the tests it is replayed in: the
    first test that activates it and further activating tests drawn at random."""
    rng = random.Random()
    rng.setstate(state)
    active = [row for row in range(len(first)) if (first[row] >= 0).any()]
    sampled = len(active) > limit
    picked = sorted(rng.sample(active, limit)) if sampled else active
    test_rng = random.Random(f"{seed}:{name}:tests")
    plan = {}
    for row in picked:
        columns = [int(column) for column in np.flatnonzero(first[row] >= 0)]
        more = test_rng.sample(columns[1:], min(tests_per_fault - 1, len(columns) - 1))
        plan[row] = [columns[0]] + sorted(more)
    return active, sampled, plan


def worst(outcomes):
    return min(outcomes, key=lambda outcome: SEVERITY.index(outcome["class"]))


def check_ports(args, names):
    """The netlists' ports against units.txt, and the recorder and force list against it."""
    generator = subprocess.run([sys.executable, str(Path(__file__).resolve().parent / "gen_sv.py"),
                                "--check"], capture_output=True, text=True)
    if generator.returncode != 0:
        fail(generator.stdout.strip() or generator.stderr.strip())
    for name in names:
        path = args.build / "netlist" / f"{UNITS[name][0]}.v"
        if not path.exists():
            fail(f"no netlist {path}")
        found = ports(escape_names(path.read_text()))
        inputs = [port for direction, port, _ in found if direction == "input" and port != "clk_i"]
        outputs = [port for direction, port, _ in found if direction == "output"]
        listed = PORT_LISTS[name]
        if inputs != listed["inputs"] or outputs != listed["outputs"]:
            fail(f"{name}: the ports of {path.name} differ from units.txt (inputs "
                 f"{' '.join(inputs)}; outputs {' '.join(outputs)})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default=str(ROOT / "tools" / "sim.sh"))
    parser.add_argument("--build", default=str(ROOT / "build" / "faultsim"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--fault-limit", type=int, default=4095,
                        help="collapsed faults simulated per unit, a random sample beyond it")
    parser.add_argument("--replay-limit", default="",
                        help="activated faults replayed per unit, sampled beyond it: one number "
                             "for every unit or unit=number pairs over the defaults")
    parser.add_argument("--tests-per-fault", type=int, default=TESTS_PER_FAULT,
                        help="activating tests each replayed fault runs in at most")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--skip-tests", default="",
                        help="workload tests left out of this run, separated by commas")
    parser.add_argument("--sites", default="",
                        help="simulate only the faults whose description (instance, site and "
                             "polarity, as the escapes print them) matches this expression")
    parser.add_argument("--null-replay-only", action="store_true",
                        help="stop after the recordings and the null replays")
    args = parser.parse_args()
    args.build = Path(args.build).resolve()
    args.sim = str(Path(args.sim).resolve()) if "/" in args.sim else args.sim
    names = args.units.split(",")
    for name in names:
        if name not in UNITS:
            fail(f"no unit {name}")
    limits = parse_limits(args.replay_limit, names)
    # The unit processes are forked from here, so they see the shortened workload as well
    skipped = [test for test in args.skip_tests.split(",") if test]
    for test in skipped:
        if test not in [entry[0] for entry in TESTS]:
            fail(f"no workload test {test}")
        log(f"LEFT OUT of the workload: {test}")
    TESTS[:] = [entry for entry in TESTS if entry[0] not in skipped]
    if args.tests_per_fault < 1:
        fail("--tests-per-fault must be 1 or more")
    started = time.monotonic()

    check_ports(args, names)
    record_tests(args)
    timing = {"recording": time.monotonic() - started}
    golden_ports = {}
    for test, seed, _ in TESTS:
        golden_ports[(test, seed)] = read_ports(args.build / "record" / f"{test}_s{seed}")
        if golden_ports[(test, seed)] is None:
            fail(f"no port record of {test} seed {seed}")
    null_replay_check(args, names, golden_ports)
    timing["null_replay"] = time.monotonic() - started - timing["recording"]
    log(f"time: recording {timing['recording']:.0f} s, null replays {timing['null_replay']:.0f} s")
    if args.null_replay_only:
        return
    shutil.rmtree(args.build / "replay_input", ignore_errors=True)
    shutil.rmtree(args.build / "replay", ignore_errors=True)
    (args.build / "replays.jsonl").unlink(missing_ok=True)

    # Every step runs in a thread of one pool of --jobs threads, so no more than --jobs
    # simulations or Kyupy processes run at a time. Kyupy work goes on in the process pool.
    processes = concurrent.futures.ProcessPoolExecutor(
        args.jobs, mp_context=multiprocessing.get_context("fork"))
    threads = concurrent.futures.ThreadPoolExecutor(args.jobs)

    def in_process(function, *words):
        return processes.submit(function, *words).result()

    def stop(message):
        threads.shutdown(wait=False, cancel_futures=True)
        processes.shutdown(wait=False, cancel_futures=True)
        fail(message)

    # Work waits in a queue ordered by step and, for replays, by round: every fault's first
    # test comes before any fault's second, so a run cut short still holds a random sample of
    # whole first rounds. Only --jobs pieces are handed to the pool at a time.
    queue = []
    order = itertools.count()
    pending = {}

    def enqueue(priority, tag, function, *words):
        heapq.heappush(queue, (priority, next(order), tag, function, words))

    def dispatch():
        while queue and len(pending) < args.jobs:
            _, _, tag, function, words = heapq.heappop(queue)
            pending[threads.submit(function, *words)] = tag

    # Larger units first, so their activation is not left to the end
    for name in sorted(names, key=lambda name: UNIT_ORDER.index(name)):
        for column in range(len(TESTS)):
            enqueue((0,), ("activation", name, column), in_process, activation_task, args.build,
                    name, column, args.fault_limit, args.seed, args.sites)
    dispatch()

    activation = {name: {} for name in names}
    results = {}
    plans = {}
    replay_jobs = []
    distinct = {}
    outcomes = {}
    seconds = {"activation": {name: 0.0 for name in names}, "traces": {name: 0.0 for name in names}}
    replay_seconds = []
    last_kyupy = None

    draw = random.Random(f"{args.seed}:order")
    while pending:
        done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            kind, name, detail = pending.pop(future)
            try:
                result = future.result()
            except BaseException as error:
                stop(f"{kind} of {name}: {error!r}")
            if kind in ("activation", "traces") and "error" in result:
                stop(f"{name}: {result['error']}")

            if kind == "activation":
                activation[name][detail] = result
                seconds["activation"][name] += result["seconds"]
                for note in result["notes"]:
                    log(note)
                if len(activation[name]) < len(TESTS):
                    continue
                parts = [activation[name][column] for column in range(len(TESTS))]
                first = np.stack([part["first"] for part in parts], axis=1)
                active, replay_sampled, plan = pick_replays(
                    name, first, parts[0]["state"], limits[name], args.tests_per_fault,
                    args.seed)
                info = parts[0]
                results[name] = {key: info[key] for key in (
                    "cells", "instances", "uncollapsed", "collapsed", "excluded", "simulated",
                    "sampled")}
                results[name].update({"activated": len(active),
                                      "not_activated": info["simulated"] - len(active),
                                      "replay_sampled": replay_sampled})
                plans[name] = plan
                log(f"{name}: {info['cells']} cells, {info['sites']} fault sites per instance, "
                    f"{info['uncollapsed']} faults before collapsing, {info['excluded']} sites "
                    f"without a simulated line, {len(active)} of {info['simulated']} simulated "
                    f"faults activated, {len(plan)} replayed in "
                    f"{sum(len(columns) for columns in plan.values())} runs")
                if info["undriven"]:
                    log(f"{name}: outputs not driven in the netlist: "
                        f"{', '.join(info['undriven'][:8])}")
                np.savez(args.build / f"activation_{name}.npz", first=first)
                for column in range(len(TESTS)):
                    rows = [row for row, columns in sorted(plan.items()) if column in columns]
                    if rows:
                        starts = [int(first[row, column]) for row in rows]
                        enqueue((1,), ("traces", name, column), in_process, trace_task,
                                args.build, name, column, rows, starts, args.fault_limit,
                                args.seed, args.sites)

            elif kind == "traces":
                seconds["traces"][name] += result["seconds"]
                last_kyupy = time.monotonic() - started
                for job in result["jobs"]:
                    replay_jobs.append(job)
                    if job["key"] in distinct:
                        continue
                    job["folder"] = args.build / "replay" / f"{len(distinct):05d}"
                    distinct[job["key"]] = job
                    rounds = plans[name][job["row"]]
                    enqueue((2, rounds.index(job["column"]), draw.random()),
                            ("replay", name, job["key"]), replay_one, args, job)

            else:
                job, replay, problem = result
                if problem:
                    stop(f"replay of {job['unit']} in {job['test']} from cycle {job['first']}: "
                         f"{problem} ({job['folder']})")
                golden = golden_ports[(job["test"], job["seed"])]
                ended_early = len(replay["ports"]["sm_pins"]["out"]) < \
                    len(golden["sm_pins"]["out"])
                kind_of, effect, detection = classify(golden, replay["ports"], job["first"],
                                                      job["bound"], ended_early)
                outcomes[job["key"]] = {"class": kind_of, "effect": effect,
                                        "detection": detection, "horizon": replay["horizon"]}
                # One line per replay as it ends, so a run that is stopped can still be read
                with open(args.build / "replays.jsonl", "a") as stream:
                    stream.write(json.dumps({
                        "unit_name": name, "unit": job["fault"][0], "site": job["fault"][1],
                        "polarity": job["fault"][2], "test": job["test"],
                        "round": plans[name][job["row"]].index(job["column"]),
                        "first_deviation": job["first"], "class": kind_of, "effect": effect,
                        "detection": detection, "inputs_changed": replay["horizon"]}) + "\n")
                if kind_of == "not detected with effect":
                    label, where, polarity = job["fault"]
                    log(f"escape in {job['test']}: {label} {where} {polarity}, first deviation "
                        f"{job['first']}, effect {effect[0]} at {', '.join(effect[1][:3])}")
                replay_seconds.append(replay["seconds"])
                if len(outcomes) % 100 == 0:
                    log(f"replayed {len(outcomes)} distinct output streams "
                        f"({time.monotonic() - started:.0f} s)")
        dispatch()
    threads.shutdown()
    simulator_cpu = resource.getrusage(resource.RUSAGE_CHILDREN)
    timing["simulator_cpu"] = simulator_cpu.ru_utime + simulator_cpu.ru_stime
    processes.shutdown()
    timing["kyupy_done"] = last_kyupy
    timing["activation_cpu"] = seconds["activation"]
    timing["traces_cpu"] = seconds["traces"]
    timing["replays"] = len(distinct)
    timing["replay_seconds"] = sum(replay_seconds)
    log(f"replayed {len(distinct)} distinct output streams for {len(replay_jobs)} fault and test "
        f"pairs")

    # Each fault takes the worst class of its tests
    per_fault = {}
    for job in replay_jobs:
        outcome = dict(outcomes[job["key"]], test=job["test"], first=job["first"],
                       column=job["column"])
        per_fault.setdefault((job["unit_name"], job["row"]), (job, []))[1].append(outcome)

    report = {"tests": [{"test": test, "seed": seed, "bound": bound} for test, seed, bound in TESTS],
              "skipped_tests": [test for test in args.skip_tests.split(",") if test],
              "seed": args.seed, "fault_limit": args.fault_limit, "replay_limits": limits,
              "tests_per_fault": args.tests_per_fault, "severity": SEVERITY, "units": {},
              "escapes": [], "faults": []}
    lines = []
    total_good = total_replayed = 0
    any_sample = False
    for name in names:
        result = results[name]
        counts = {kind: 0 for kind in CLASSES}
        counts["not activated"] = result["not_activated"]
        horizons = []
        several = differ = later = 0
        for row in sorted(plans[name]):
            job, tried = per_fault[(name, row)]
            tried.sort(key=lambda outcome: outcome["column"])
            chosen = worst(tried)
            counts[chosen["class"]] += 1
            several += len(tried) > 1
            differ += len({outcome["class"] for outcome in tried}) > 1
            later += chosen["class"] not in GOOD and tried[0]["class"] in GOOD
            for outcome in tried:
                if outcome["horizon"] is not None:
                    horizons.append(outcome["horizon"] - outcome["first"])
            label, where, polarity = job["fault"]
            report["faults"].append({
                "unit": label, "site": where, "polarity": polarity, "class": chosen["class"],
                "worst_test": chosen["test"],
                "tests": [{"test": outcome["test"], "first_deviation": outcome["first"],
                           "class": outcome["class"], "effect": outcome["effect"],
                           "detection": outcome["detection"],
                           "inputs_changed": outcome["horizon"]} for outcome in tried]})
            if chosen["class"] == "not detected with effect":
                report["escapes"].append({
                    "unit": label, "site": where, "polarity": polarity, "test": chosen["test"],
                    "first_deviation": chosen["first"], "effect": chosen["effect"][0],
                    "reached": chosen["effect"][1], "detection": chosen["detection"],
                    "escaped_in": [outcome["test"] for outcome in tried
                                   if outcome["class"] == "not detected with effect"],
                    "tests": len(tried)})
        replayed = sum(counts[kind] for kind in CLASSES[1:])
        good = sum(counts[kind] for kind in GOOD)
        sampled = result["sampled"] or result["replay_sampled"]
        any_sample = any_sample or sampled
        low, high = wilson(good, replayed)
        total_good += good
        total_replayed += replayed
        report["units"][name] = dict(result)
        report["units"][name].update({
            "replay_limit": limits[name], "replayed": replayed, "classes": counts, "good": good,
            "figure": good / replayed if replayed else None, "interval": [low, high],
            "replayed_in_several_tests": several, "classes_differ_between_tests": differ,
            "missed_in_first_test_only": later,
            "inputs_unchanged_cycles_min": min(horizons) if horizons else None,
            "replays_with_input_change": len(horizons)})
        lines.append(f"{name}: " + ", ".join(f"{kind} {counts[kind]}" for kind in CLASSES))
        lines.append(f"{name}: {several} of {replayed} faults replayed in more than one test, "
                     f"{differ} with classes that differ between tests, {later} escaping only in "
                     f"a test after the first; the unit's inputs changed in {len(horizons)} "
                     f"replays")
        if replayed:
            lines.append(f"{name}: {100 * good / replayed:.1f} percent of {replayed} replayed "
                         f"activated faults detected in time or without effect"
                         + (f" (sample, 95 percent interval {100 * low:.1f} to {100 * high:.1f})"
                            if sampled else ""))
    report["seconds"] = time.monotonic() - started
    timing["total"] = report["seconds"]
    report["timing"] = timing
    report["replay_seconds_mean"] = sum(replay_seconds) / max(1, len(replay_seconds))
    log("")
    for line in lines:
        log(line)
    log("")
    log("Faults not detected but with an effect, by unit and site:")
    for escape in sorted(report["escapes"], key=lambda escape: (escape["unit"], escape["site"],
                                                                escape["polarity"])):
        detection = escape["detection"]
        log(f"  {escape['unit']}: {escape['site']} {escape['polarity']}, first unit deviation "
            f"cycle {escape['first_deviation']} in {escape['test']}, effect cycle "
            f"{escape['effect']} at {', '.join(escape['reached'][:3])}"
            + (f", detected cycle {detection[0]} ({detection[1]})" if detection else
               ", not detected")
            + f", escaped in {len(escape['escaped_in'])} of {escape['tests']} tests")
    log("")
    log(f"time: recording {timing['recording']:.0f} s, Kyupy done at {last_kyupy or 0:.0f} s "
        f"(activation " + ", ".join(f"{name} {value:.0f}" for name, value in
                                    seconds["activation"].items())
        + " s of CPU; replay files " + ", ".join(f"{name} {value:.0f}" for name, value in
                                                  seconds["traces"].items())
        + f" s), {len(replay_seconds)} replays of {report['replay_seconds_mean']:.1f} s on "
        f"average, simulator CPU {timing['simulator_cpu']:.0f} s, {report['seconds']:.0f} s in "
        f"all on {args.jobs} jobs")
    if total_replayed == 0:
        fail("no activated fault was replayed")
    figure = total_good / total_replayed
    low, high = wilson(total_good, total_replayed)
    report["total"] = {"good": total_good, "replayed": total_replayed, "figure": figure,
                       "interval": [low, high]}
    (args.build / "report.json").write_text(json.dumps(report, indent=1))
    log(f"\ntotal: {100 * figure:.1f} percent of {total_replayed} replayed activated faults"
        + (f" (95 percent interval {100 * low:.1f} to {100 * high:.1f})" if any_sample else "")
        + f", target {100 * TARGET:.0f}, {report['seconds'] / 60:.0f} minutes")
    missed = [name for name in names if report["units"][name]["figure"] is None
              or report["units"][name]["figure"] < TARGET]
    if figure < TARGET or missed:
        log(f"FAULTSIM TARGET MISSED in {', '.join(missed) or 'the pooled figure'}")
        sys.exit(1)
    log("FAULTSIM TARGET MET")


if __name__ == "__main__":
    main()
