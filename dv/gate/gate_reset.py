"""Run a unit netlist from unknown state through reset in Icarus and check that its outputs are known."""

from __future__ import annotations

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog"
RAM_MODELS = Path(__file__).resolve().parent / "asap7_ram_models.v"
MODELLED_MACROS = {"fakeram7_128x64", "fakeregfile_128x64"}
PERIOD_NS = 3.0
RESET_CYCLES = 4
IDLE_CYCLES = 16

# outputs whose control bits are only the top few (a valid or request bit and its flags), and whose
# lower fields are data read only under them, so they may stay unknown after reset
CONTROL_TOP_BITS = {
    "itc_tx": {"tx_ctl_buf": 1},
    "itc_led": {"led_acq_phase": 1, "led_ctl_result": 2},
    "itc_rxin": {"rxin_trk_stream": 2},
}

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\?\S+?)\s*;", re.MULTILINE)


def module_ports(netlist: Path, unit: str) -> list[tuple[str, int, str]]:
    text = netlist.read_text()
    start = re.search(rf"^module\s+{re.escape(unit)}\b", text, re.MULTILINE)
    if not start:
        sys.exit(f"gate_reset: no module {unit} in {netlist}")
    body = text[start.start():text.index("endmodule", start.start())]
    ports = []
    for direction, msb, lsb, name in PORT.findall(body):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, width, name))
    if not any(name == "clk" for _, _, name in ports) or not any(name == "rst_n" for _, _, name in ports):
        sys.exit(f"gate_reset: {unit} has no clk or rst_n port in {netlist}")
    return ports


def control_mask(unit: str, name: str, width: int) -> str:
    mask = (1 << width) - 1
    if name in CONTROL_TOP_BITS.get(unit, {}):
        data_bits = width - CONTROL_TOP_BITS[unit][name]
        mask &= ~((1 << data_bits) - 1)
    return f"{width}'h{mask:x}"


def testbench(unit: str, ports: list[tuple[str, int, str]]) -> str:
    lines = ["`timescale 1ns/10ps", "module gate_reset_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for direction, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    lines += [f"  {unit} dut (\n{connections}\n  );", "",
              f"  always #{PERIOD_NS / 2} clk = ~clk;", "",
              "  integer unknown = 0;", "",
              "  task check(input [8*16-1:0] when);", "    begin"]
    for direction, width, name in ports:
        if direction == "output":
            mask = control_mask(unit, name, width)
            lines.append(f"      if (^({name} & {mask}) === 1'bx) begin")
            lines.append(f"        $display(\"unknown %0s: {name} = %b\", when, {name});")
            lines.append("        unknown = unknown + 1;")
            lines.append("      end")
    lines += ["    end", "  endtask", "",
              "  initial begin",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              f"    #{PERIOD_NS / 4} rst_n = 1'b1;",
              "    @(posedge clk);",
              f"    #{PERIOD_NS / 4} check(\"after reset\");",
              f"    repeat ({IDLE_CYCLES}) @(posedge clk);",
              f"    #{PERIOD_NS / 4} check(\"idle\");",
              "    if (unknown == 0) $display(\"gate_reset: every control output known\");",
              "    else $display(\"gate_reset: %0d outputs with unknown control bits\", unknown);",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("unit")
    parser.add_argument("build", type=Path)
    options = parser.parse_args()
    if not options.netlist.is_file():
        sys.exit(f"gate_reset: missing netlist {options.netlist}")
    options.build.mkdir(parents=True, exist_ok=True)
    bench = options.build / "gate_reset_tb.v"
    bench.write_text(testbench(options.unit, module_ports(options.netlist, options.unit)))

    cells = sorted((CELL_DIR / "stdcell").glob("*RVT*.v")) + [CELL_DIR / "stdcell" / "empty.v"]
    macros = set(re.findall(r"^\s*(fake\w+)\s", options.netlist.read_text(), re.MULTILINE))
    unknown_macros = sorted(macros - MODELLED_MACROS)
    if unknown_macros:
        sys.exit(f"gate_reset: no simulation model of {', '.join(unknown_macros)}")
    binary = options.build / "gate_reset.vvp"
    compile_run = subprocess.run(["iverilog", "-g2012", "-o", str(binary), "-s", "gate_reset_tb", str(bench),
                                  str(options.netlist)] + [str(path) for path in cells + [RAM_MODELS]],
                                 capture_output=True, text=True)
    if compile_run.returncode != 0:
        print(compile_run.stdout + compile_run.stderr, end="")
        sys.exit(f"gate_reset: iverilog failed on {options.netlist}")
    result = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True, check=True)
    print(result.stdout, end="")
    return 0 if "gate_reset: every control output known" in result.stdout else 1


if __name__ == "__main__":
    sys.exit(main())
