#!/usr/bin/env python3
# Port budgets between units

import argparse
import re
import sys
from pathlib import Path

# Allowance for the wires and port buffers that layout adds to each side of a unit boundary
WIRE_PS = 100.0
LAMBDA_MAX = 3.0
SEARCH_STEPS = 40
TIGHT_PS = 1.0

# Nets whose receiving port has another name than the sending one
# The top gathers every error event into one bus of akg_regs and joins the two
# initialization flags with an AND gate, which no unit's layout holds.
ERROR_SUFFIXES = ("err_valid", "err_code", "err_addr")
INIT_SENDERS = ("tp_init_done", "dt_init_done")


class BudgetError(Exception):
    pass


def progress(message):
    print(f"port budgets: {message}", flush=True)


def read_sdc_settings(path):
    text = path.read_text()
    settings = {}
    match = re.search(r"set clk_period \[expr \{1\.0e6 / ([0-9.]+)\}\]", text)
    if not match:
        raise BudgetError(f"{path}: no clk_period in MHz")
    settings["period"] = 1.0e6 / float(match.group(1))
    for name in ("input_max", "output_max"):
        match = re.search(rf"set {name} \[expr \{{([0-9.]+) \* \$clk_period\}}\]", text)
        if not match:
            raise BudgetError(f"{path}: no share for {name}")
        settings[name] = float(match.group(1)) * settings["period"]
    return settings


def read_top_ports(path):
    text = path.read_text()
    header = text[text.index("module akg_slc"):text.index(");")]
    ports = set(re.findall(r"^\s*(?:input|output)\s+wire\s+(?:\[[^]]*\]\s*)?(\w+)", header, re.M))
    if not ports:
        raise BudgetError(f"{path}: no ports of akg_slc")
    return ports


def read_paths(path):
    unit = None
    data = {"in": {}, "out": {}, "reg_out": {}, "reg_in": {}, "comb": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if words[0] == "unit" and len(words) == 2:
                unit = words[1]
            elif words[0] == "port" and len(words) == 4 and words[1] in ("in", "out"):
                data[words[1]][words[2]] = int(words[3])
            elif words[0] == "reg" and len(words) == 4 and words[1] in ("in", "out"):
                data["reg_" + words[1]][words[2]] = float(words[3])
            elif words[0] == "comb" and len(words) == 4:
                data["comb"][(words[1], words[2])] = float(words[3])
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise BudgetError(f"{path}:{number}: unparsed line '{line}'")
    if unit is None:
        raise BudgetError(f"{path}: no unit line")
    return unit, data


class Nets:
    """Nets between units, named by their receiving port."""

    def __init__(self, units, top_ports):
        self.units = units
        self.top_ports = top_ports
        self.senders = {}
        self.receivers = {}
        self.open_outputs = []
        inputs_by_name = {}
        for unit, data in units.items():
            for name in data["in"]:
                if name not in top_ports:
                    inputs_by_name.setdefault(name, []).append(unit)
        for unit, data in units.items():
            for name in data["out"]:
                if name in top_ports:
                    continue
                net = self.net_of_output(name, inputs_by_name)
                if net is None:
                    self.open_outputs.append((unit, name))
                    continue
                self.senders.setdefault(net, []).append((unit, name))
        for name, receiving in inputs_by_name.items():
            if name not in self.senders:
                raise BudgetError(f"input {name} of {', '.join(receiving)} has no sending unit")
            self.receivers[name] = [(unit, name) for unit in receiving]

    @staticmethod
    def net_of_output(name, inputs_by_name):
        if name in inputs_by_name:
            return name
        for suffix in ERROR_SUFFIXES:
            if name.endswith("_" + suffix) and suffix in inputs_by_name:
                return suffix
        if name in INIT_SENDERS and "init_done" in inputs_by_name:
            return "init_done"
        return None

    def net_of(self, unit, port, direction):
        if port in self.top_ports:
            return None
        if direction == "in":
            return port
        return self.net_of_output(port, self.receivers)


class Budget:
    def __init__(self, nets, settings):
        self.nets = nets
        self.period = settings["period"]
        self.external_in = settings["input_max"]
        self.external_out = self.period - settings["output_max"]
        self.fixed = {}
        self.lambda_of = {}
        self.comb_in = {}
        self.comb_out = {}
        for unit, data in nets.units.items():
            for (port_in, port_out), delay in data["comb"].items():
                self.comb_in.setdefault((unit, port_out), []).append((port_in, delay))
                self.comb_out.setdefault((unit, port_in), []).append((port_out, delay))

    def earliest(self, net, scale, memo, stack=()):
        if net in self.fixed:
            return self.fixed[net]
        if net in memo:
            return memo[net]
        if net in stack:
            raise BudgetError(f"combinational loop through {' '.join(stack + (net,))}")
        time = 0.0
        for unit, port in self.nets.senders[net]:
            arrival = self.nets.units[unit]["reg_out"].get(port)
            if arrival is not None:
                time = max(time, scale * (arrival + WIRE_PS))
            for port_in, delay in self.comb_in.get((unit, port), []):
                source = self.nets.net_of(unit, port_in, "in")
                start = self.external_in if source is None else self.earliest(source, scale, memo, stack + (net,))
                time = max(time, start + scale * (delay + WIRE_PS))
        memo[net] = time
        return time

    def latest(self, net, scale, memo, stack=()):
        if net in self.fixed:
            return self.fixed[net]
        if net in memo:
            return memo[net]
        if net in stack:
            raise BudgetError(f"combinational loop through {' '.join(stack + (net,))}")
        time = self.period
        for unit, port in self.nets.receivers[net]:
            allowed = self.nets.units[unit]["reg_in"].get(port)
            if allowed is not None:
                time = min(time, self.period - scale * (self.period - allowed + WIRE_PS))
            for port_out, delay in self.comb_out.get((unit, port), []):
                if port_out in self.nets.top_ports:
                    end = self.external_out
                else:
                    target = self.nets.net_of(unit, port_out, "out")
                    if target is None:
                        continue
                    end = self.latest(target, scale, memo, stack + (net,))
                time = min(time, end - scale * (delay + WIRE_PS))
        memo[net] = time
        return time

    def windows(self, scale):
        early, late = {}, {}
        free = [net for net in self.nets.senders if net not in self.fixed]
        return {net: (self.earliest(net, scale, early), self.latest(net, scale, late)) for net in free}

    def feasible(self, scale):
        return all(first <= last for first, last in self.windows(scale).values())

    # Give every free net the largest common scale of its delays, fix the nets that it
    # makes tight, and go on with the rest
    def solve(self):
        while len(self.fixed) < len(self.nets.senders):
            low, high = 0.0, LAMBDA_MAX
            if self.feasible(high):
                low = high
            else:
                for _ in range(SEARCH_STEPS):
                    middle = (low + high) / 2
                    if self.feasible(middle):
                        low = middle
                    else:
                        high = middle
            windows = self.windows(low)
            tight = [net for net, (first, last) in windows.items() if last - first <= TIGHT_PS]
            if low >= LAMBDA_MAX or not tight:
                tight = list(windows)
            for net in tight:
                first, last = windows[net]
                self.fixed[net] = (first + last) / 2
                self.lambda_of[net] = low

    def share(self, net):
        return min(max(round(self.fixed[net] / self.period, 3), 0.001), 0.999)


def write_sdc(path, nets, budget):
    lines = [
        "# Akagera-SLC port budgets between units",
        "",
        "# Generated by syn/port_budgets.py from the port paths of each unit's synthesized",
        "# netlist (make pnr-budgets). Do not edit: run the target again after an RTL change.",
        "# Each line gives the share of the period after the edge at which the receiving",
        "# inputs take the net, and its sending outputs are due at the same time.",
        "",
    ]
    for net in sorted(nets.senders):
        outputs = sorted({port for _, port in nets.senders[net]})
        inputs = sorted({port for _, port in nets.receivers[net]})
        lines.append(f"port_budget {budget.share(net):.3f} {{{' '.join(outputs)}}} {{{' '.join(inputs)}}}")
    path.write_text("\n".join(lines) + "\n")


def report(nets, budget):
    period = budget.period
    print(f"{'net':<22} {'from':<16} {'to':<24} {'share':>6} {'scale':>6}")
    for net in sorted(nets.senders, key=lambda name: (budget.lambda_of[name], name)):
        senders = ",".join(sorted({unit[4:] for unit, _ in nets.senders[net]}))
        receivers = ",".join(sorted({unit[4:] for unit, _ in nets.receivers[net]}))
        print(f"{net:<22} {senders:<16} {receivers:<24} {budget.share(net) * 100:>5.1f}% "
              f"{budget.lambda_of[net]:>6.2f}")
    for unit, port in sorted(nets.open_outputs):
        progress(f"{unit} output {port} drives no unit and keeps the slice's output budget")
    worst = min(budget.lambda_of.values())
    progress(f"{len(nets.senders)} nets, period {period:.1f} ps, wire allowance {WIRE_PS:.0f} ps a side, "
             f"smallest scale {worst:.2f}")
    return worst


def main():
    parser = argparse.ArgumentParser(description="Split the period between the units at each net")
    parser.add_argument("--sdc", type=Path, required=True, help="the slice's constraints")
    parser.add_argument("--top", type=Path, required=True, help="the slice's top module source")
    parser.add_argument("--out", type=Path, required=True, help="budget file to write")
    parser.add_argument("paths", type=Path, nargs="+", help="port path files of every unit")
    args = parser.parse_args()
    try:
        settings = read_sdc_settings(args.sdc)
        top_ports = read_top_ports(args.top)
        units = {}
        for path in args.paths:
            unit, data = read_paths(path)
            units[unit] = data
        progress(f"read the port paths of {len(units)} units")
        nets = Nets(units, top_ports)
        budget = Budget(nets, settings)
        budget.solve()
        worst = report(nets, budget)
        write_sdc(args.out, nets, budget)
        progress(f"wrote {args.out}")
    except (BudgetError, OSError, ValueError) as error:
        progress(f"FAIL: {error}")
        return 1
    if worst < 1.0:
        progress("FAIL: some net cannot meet its paths' delays with the wire allowance")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
