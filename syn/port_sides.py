"""Print, for each sub-module port of a unit, the logic on either side of it in the elaborated RTL.

Each port line gives, per group of bits, what drives or loads the port outside the sub-module
and inside it: a flop directly, or logic of the given depth in RTL cells, down to a flop or a
unit port. The port budgets of syn/constraint.sdc follow from it.
"""

from __future__ import annotations

import argparse
import collections
import json
import subprocess
import sys
import tempfile
from pathlib import Path

SYN_DIR = Path(__file__).resolve().parent
FLOPS = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre", "$dlatch", "$adlatch"}
SCRIPT = """read_slang --keep-hierarchy -D SYNTHESIS --ignore-assertions --top {unit} {files}
hierarchy -top {unit}
proc
opt_expr
opt_dff
opt_clean
write_json {hier}
flatten
opt_clean
write_json {flat}
"""


def unit_files(unit: str) -> list[str]:
    probe = "include $(CONFIG)\nfiles:\n\t@echo $(VERILOG_FILES)\n"
    result = subprocess.run(["make", "-s", "-f", "-", "files", f"CONFIG={SYN_DIR / 'config.mk'}",
                             f"DESIGN_NAME={unit}", "PLATFORM_DIR=unused"],
                            input=probe, capture_output=True, text=True, check=True)
    return result.stdout.split()


def is_flop(cell_type: str) -> bool:
    return cell_type in FLOPS or cell_type.startswith("$mem")


class Netlist:
    def __init__(self, flat: dict):
        self.cells = {}
        self.drivers = {}
        self.loads = collections.defaultdict(list)
        for raw_name, cell in flat["cells"].items():
            name = raw_name.replace("$flatten", "").replace("\\", "")
            self.cells[name] = cell
            for pin, bits in cell["connections"].items():
                output = cell["port_directions"].get(pin) == "output"
                for bit in bits:
                    if isinstance(bit, str):
                        continue
                    if output:
                        self.drivers[bit] = (name, pin)
                    else:
                        self.loads[bit].append((name, pin))
        self.unit_in = self.port_bits(flat, "input")
        self.unit_out = self.port_bits(flat, "output")
        self.nets = flat["netnames"]

    @staticmethod
    def port_bits(module: dict, direction: str) -> set[int]:
        return {bit for port in module["ports"].values() if port["direction"] == direction
                for bit in port["bits"] if not isinstance(bit, str)}

    def fan_in(self, bit: int, prefix: str, inside: bool, seen: dict) -> tuple[int, frozenset]:
        if bit in self.unit_in:
            return 0, frozenset({"unit port"})
        if bit not in self.drivers:
            return 0, frozenset({"undriven"})
        name, _ = self.drivers[bit]
        cell = self.cells[name]
        if is_flop(cell["type"]):
            return 0, frozenset({"flop"})
        if name.startswith(prefix) != inside:
            return 0, frozenset({"boundary"})
        if name not in seen:
            seen[name] = (0, frozenset())
            depth, ends = 0, set()
            for pin, bits in cell["connections"].items():
                if cell["port_directions"].get(pin) == "output":
                    continue
                for source in bits:
                    if not isinstance(source, str):
                        level, found = self.fan_in(source, prefix, inside, seen)
                        depth, ends = max(depth, level), ends | found
            seen[name] = (depth + 1, frozenset(ends))
        return seen[name]

    def fan_out(self, bit: int, prefix: str, inside: bool, seen: dict) -> tuple[int, frozenset]:
        depth, ends = 0, set()
        if bit in self.unit_out:
            ends.add("unit port")
        for name, pin in self.loads.get(bit, []):
            cell = self.cells[name]
            if name.startswith(prefix) != inside:
                ends.add("boundary")
                continue
            if is_flop(cell["type"]):
                ends.add("flop")
                continue
            if name not in seen:
                seen[name] = (0, frozenset())
                level, found = 0, set()
                for out_pin, bits in cell["connections"].items():
                    if cell["port_directions"].get(out_pin) != "output":
                        continue
                    for sink in bits:
                        if not isinstance(sink, str):
                            sub, sub_ends = self.fan_out(sink, prefix, inside, seen)
                            level, found = max(level, sub), found | sub_ends
                seen[name] = (level + 1, frozenset(found))
            level, found = seen[name]
            depth, ends = max(depth, level), ends | found
        return depth, frozenset(ends)


def side(depth: int, ends: frozenset) -> str:
    kinds = "+".join(sorted(ends - {"boundary"})) or "boundary"
    return f"{kinds} directly" if depth == 0 else f"{depth} levels to {kinds}"


def main(arguments: list[str]) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit")
    options = parser.parse_args(arguments)
    with tempfile.TemporaryDirectory() as work:
        hier, flat = Path(work) / "hier.json", Path(work) / "flat.json"
        script = Path(work) / "ports.ys"
        script.write_text(SCRIPT.format(unit=options.unit, files=" ".join(unit_files(options.unit)),
                                        hier=hier, flat=flat))
        subprocess.run(["yosys", "-q", "-s", str(script)], check=True)
        modules = json.loads(hier.read_text())["modules"]
        netlist = Netlist(json.loads(flat.read_text())["modules"][options.unit])

    instances = {}

    def walk(module: str, prefix: str) -> None:
        for name, cell in modules[module]["cells"].items():
            if cell["type"] in modules:
                instances[prefix + name] = cell["type"]
                walk(cell["type"], prefix + name + ".")

    walk(options.unit, "")
    for path, module in instances.items():
        print(f"{path} ({module.split('$')[0]})")
        for port, info in modules[module]["ports"].items():
            if port in ("clk", "gclk", "rst_n"):
                continue
            bits = netlist.nets.get(f"{path}.{port}", {}).get("bits", [])
            groups = collections.Counter()
            outside, inside = {}, {}
            for bit in bits:
                if isinstance(bit, str):
                    groups["constant"] += 1
                elif info["direction"] == "input":
                    far = netlist.fan_in(bit, path + ".", False, outside)
                    near = netlist.fan_out(bit, path + ".", True, inside)
                    groups[f"from {side(*far)}, inside {side(*near)}"] += 1
                else:
                    far = netlist.fan_out(bit, path + ".", False, outside)
                    near = netlist.fan_in(bit, path + ".", True, inside)
                    groups[f"to {side(*far)}, inside from {side(*near)}"] += 1
            for group, count in sorted(groups.items()):
                print(f"  {info['direction']:6} {port:24} {count:5}  {group}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
