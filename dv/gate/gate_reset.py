from __future__ import annotations

import argparse
import os
import re
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl" / "itc_pkg.sv"
CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog"
RAM_MODELS = Path(__file__).resolve().parent / "asap7_ram_models.v"
MODELLED_MACROS = {"fakeram7_128x64", "fakeregfile_128x64"}
PERIOD_NS = 3.0
RESET_CYCLES = 4
IDLE_CYCLES = 16
PASS_LINE = "gate_reset: every control output known"

# fields left out, each with the rule that lets it stay unknown: it travels under a valid or request bit of
# its port, is read only with that bit, and the unit's reset rule does not clear it. A field of an array
# element (lane.smp) is left out in every element.
EXCLUDED = {
    "itc_tx": {
        "tx_ctl_buf": (["index"], "Transmitter, Abort and reset: reset clears req only, "
                       "and the control unit takes the index with req (Control unit, TX_BUF port)"),
    },
    "itc_led": {
        "led_ctl_rd": (["err", "data"], "Listen sequencer, ADE readout: taken with the valid of the answer"),
        "led_acq_phase": (["phase_time", "period_ns"], "Listen sequencer, Abort and reset: reset clears valid only, "
                          "and acquisition reads the phase with valid"),
        "led_ctl_result": (["found_index", "max_index", "max_value", "sweep_start"],
                           "Control unit, Result capture: the listen group takes them on valid"),
    },
    "itc_rxin": {
        "rxin_trk_stream": (["tag", "nco_phase", "nco_turns", "nco_freq", "smp"],
                            "Receive front end, Reset: sample, product and phase registers are not reset, "
                            "because their valid flags are"),
    },
    "itc_sts": {
        "sts_acq_code": (["block", "neg"], "Sequence generator and check, Reset: code valid flags are reset, "
                         "the buffers and counters are not"),
        "sts_tx_code": (["block", "neg"], "Sequence generator and check, Reset: code valid flags are reset, "
                        "the buffers and counters are not"),
        "sts_ctl_result": (["consistent", "fp_offset", "peak_mag", "noise"],
                           "Sequence generator and check, State across operations: data under the result valid flag"),
    },
    "itc_ctl": {
        "ctl_cir_rd": (["bank", "tap", "imag"], "CIR banks and engine, APB port: the address is taken with req"),
        "ctl_led_rd": (["index"], "Listen sequencer, ADE readout: the position index is taken with req"),
    },
    "itc_cir": {
        "cir_acq_tl": (["tag", "sym", "lane"], "CIR banks and engine, Start, abort and reset: "
                       "lane data registers are not reset, the pipeline valid flags are"),
        "cir_fpd_rd": (["data"], "CIR banks and engine, Start, abort and reset: word buffers are not reset, "
                       "the read-port valid flags are"),
        "cir_ctl_rd": (["err", "data"], "CIR banks and engine, APB port: err and data come with the valid answer"),
    },
    "itc_sfd": {
        "sfd_trk_decision": (["sym", "decision"], "Start of frame and timestamp, Decision: "
                             "the symbol number and decision are carried with valid"),
        "sfd_ctl_result": (["cir_short", "timestamp", "marker_sym", "marker", "centre_time", "centre_phase",
                            "centre_freq"],
                           "Start of frame and timestamp, State across operations: result data stages are "
                           "read only with their valid flags"),
    },
    "itc_fpd": {
        "fpd_cir_rd": (["bank", "addr"], "CIR banks and engine, First-path port: bank and address are taken with req"),
        "fpd_unit_result": (["peak_tap", "peak_mag", "noise", "threshold", "fp_tap", "fp_offset", "fp_frac",
                             "fp_val"], "First-path detection, State across operations: data under a valid flag"),
        "fpd_sts_result": (["peak_tap", "peak_mag", "noise", "threshold", "fp_tap", "fp_offset", "fp_frac",
                            "fp_val"], "First-path detection, State across operations: data under a valid flag"),
        "fpd_dem_chan": (["val"], "First-path detection, State across operations: data under a valid flag"),
    },
    "itc_dem": {
        "dem_ctl_byte": (["index", "data"], "Control unit, Result capture: the byte is written on valid"),
        "dem_ctl_result": (["crc_ok", "bytes"], "Control unit, Result capture: the payload group takes them on valid"),
    },
    "itc_trk": {
        "trk_acq_stream": (["tag", "lane.smp"], "Symbol framing and tracking, Reset and restart: sample registers "
                           "are not reset, because their valid flags are"),
        "trk_sfd_sym": (["sym", "start_time", "mu", "rate", "nco_phase", "nco_turns", "nco_freq"],
                        "Symbol framing and tracking, State across operations: record fields are written "
                        "before the record flag of their symbol"),
        "trk_rxin_nco": (["freq"], "Receive front end, Ports: the frequency word is used while valid is high"),
    },
    "itc_acq": {
        "acq_unit_stream": (["tag", "lane.y"], "Correlator and acquisition, Start, abort and reset: "
                            "the delay line and adder-tree registers are not reset"),
    },
}

PARAM = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
VECTOR = re.compile(r"typedef\s+logic\s+(?:signed\s+)?\[([^\]]+)\]\s*(\w+)\s*;")
ENUM = re.compile(r"typedef\s+enum\s+logic\s+\[([^\]]+)\]\s*\{[^}]*\}\s*(\w+)\s*;")
ARRAY = re.compile(r"typedef\s+(\w+)\s+\[([^\]]+)\]\s*(\w+)\s*;")
STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;")
MEMBER = re.compile(r"^\s*(\w+)\s+(?:signed\s+)?(?:\[([^\]]+)\]\s*)?(\w+)\s*;", re.MULTILINE)
RTL_PORT = re.compile(r"^\s*(input|output)\s+(\w+)\s*(?:signed\s*)?(?:\[([^\]]+)\]\s*)?(\w+)\s*,?\s*$", re.MULTILINE)
NETLIST_PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\?\S+?)\s*;", re.MULTILINE)


@dataclass
class Kind:
    width: int
    fields: list[tuple[str, "Kind"]] = field(default_factory=list)
    element: "Kind | None" = None
    count: int = 0


class Package:
    def __init__(self, path: Path):
        self.params: dict[str, int] = {}
        self.kinds: dict[str, Kind] = {"logic": Kind(1)}
        text = re.sub(r"//.*", "", path.read_text())
        for name, value in PARAM.findall(text):
            self.params[name] = self.value(value)
        for statement in re.findall(r"typedef[^;{]*(?:\{[^}]*\})?[^;]*;", text):
            if match := STRUCT.fullmatch(statement):
                members = [(member, self.member(kind, dims)) for kind, dims, member in MEMBER.findall(match[1])]
                self.kinds[match[2]] = Kind(sum(kind.width for _, kind in members), members)
            elif match := ENUM.fullmatch(statement):
                self.kinds[match[2]] = Kind(self.span(match[1]))
            elif match := VECTOR.fullmatch(statement):
                self.kinds[match[2]] = Kind(self.span(match[1]))
            elif match := ARRAY.fullmatch(statement):
                self.kinds[match[3]] = self.member(match[1], match[2])
            else:
                sys.exit(f"gate_reset: unparsed typedef in {path}: {statement}")

    def value(self, expression: str) -> int:
        try:
            if not re.fullmatch(r"[\w\s+\-*/()]+", expression):
                raise NameError(expression)
            return int(eval(expression, {"__builtins__": {}}, dict(self.params)))
        except NameError:
            sys.exit(f"gate_reset: unparsed expression {expression.strip()}, only package constants are known")

    def span(self, dims: str) -> int:
        msb, lsb = (self.value(part) for part in dims.split(":"))
        return abs(msb - lsb) + 1

    def member(self, kind_name: str, dims: str | None) -> Kind:
        if kind_name not in self.kinds:
            sys.exit(f"gate_reset: unknown type {kind_name} in {PACKAGE}")
        kind = self.kinds[kind_name]
        if not dims:
            return kind
        count = self.span(dims)
        if kind_name == "logic":
            return Kind(count)
        return Kind(kind.width * count, element=kind, count=count)


def excluded_bits(kind: Kind, path: list[str], low: int = 0) -> list[int]:
    if kind.element is not None:
        return [bit for index in range(kind.count)
                for bit in excluded_bits(kind.element, path, low + index * kind.element.width)]
    if not path:
        return list(range(low, low + kind.width))
    position = low + kind.width
    for name, member in kind.fields:
        position -= member.width
        if name == path[0]:
            return excluded_bits(member, path[1:], position)
    sys.exit(f"gate_reset: no field {'.'.join(path)} in the port type")


def rtl_port_kinds(unit: str, package: Package) -> dict[str, Kind]:
    source = ROOT / "rtl" / f"{unit}.sv"
    if not source.is_file():
        sys.exit(f"gate_reset: missing {source}")
    text = re.sub(r"//.*", "", source.read_text())
    header = text[text.index(f"module {unit}"):]
    header = header[:header.index(");")]
    kinds = {}
    for _, kind_name, dims, name in RTL_PORT.findall(header):
        kinds[name] = package.member(kind_name, dims)
    return kinds


def netlist_ports(netlist: Path, unit: str) -> list[tuple[str, int, str]]:
    text = netlist.read_text()
    start = re.search(rf"^module\s+{re.escape(unit)}\b", text, re.MULTILINE)
    if not start:
        sys.exit(f"gate_reset: no module {unit} in {netlist}")
    body = text[start.start():text.index("endmodule", start.start())]
    ports = []
    for direction, msb, lsb, name in NETLIST_PORT.findall(body):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, width, name))
    names = {name for _, _, name in ports}
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"gate_reset: {unit} has no clk or rst_n port in {netlist}")
    return ports


def control_masks(unit: str, ports: list[tuple[str, int, str]]) -> dict[str, int]:
    kinds = rtl_port_kinds(unit, Package(PACKAGE))
    unused = set(EXCLUDED.get(unit, {})) - {name for direction, _, name in ports if direction == "output"}
    if unused:
        sys.exit(f"gate_reset: excluded fields name ports that {unit} lacks: {', '.join(sorted(unused))}")
    masks = {}
    for direction, width, name in ports:
        if direction != "output":
            continue
        if name not in kinds:
            sys.exit(f"gate_reset: output {name} of the netlist is not a port of the {unit} RTL")
        if kinds[name].width != width:
            sys.exit(f"gate_reset: {name} is {width} bits in the netlist and {kinds[name].width} in the RTL")
        mask = (1 << width) - 1
        for path in EXCLUDED.get(unit, {}).get(name, ([], ""))[0]:
            for bit in excluded_bits(kinds[name], path.split(".")):
                mask &= ~(1 << bit)
        masks[name] = mask
    return masks


def testbench(unit: str, ports: list[tuple[str, int, str]], masks: dict[str, int], unknown_inputs: bool) -> str:
    lines = ["`timescale 1ns/10ps", "module gate_reset_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b1;"]
    inputs = [(width, name) for direction, width, name in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    start = "{{{}{{1'bx}}}}" if unknown_inputs else "{}'d0"
    for direction, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {start.format(width)}" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    lines += [f"  {unit} dut (\n{connections}\n  );", "",
              f"  always #{PERIOD_NS / 2} clk = ~clk;", "",
              "  integer unknown = 0;", "",
              "  task check(input [8*16-1:0] when);", "    begin"]
    for direction, width, name in ports:
        if direction == "output":
            lines.append(f"      if (^({name} & {width}'h{masks[name]:x}) === 1'bx) begin")
            lines.append(f"        $display(\"unknown %0s: {name} = %b\", when, {name});")
            lines.append("        unknown = unknown + 1;")
            lines.append("      end")
            if masks[name] != (1 << width) - 1:
                lines.append(f"      else if (^{name} === 1'bx)")
                lines.append(f"        $display(\"left-out bits unknown %0s: {name} = %b\", when, {name});")
    lines += ["    end", "  endtask", "",
              "  initial begin",
              f"    #{PERIOD_NS / 6} rst_n = 1'b0;",
              f"    #{PERIOD_NS / 6} check(\"in reset\");",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              f"    #{PERIOD_NS / 4} rst_n = 1'b1;"]
    if unknown_inputs:
        lines += [f"    {name} = {width}'d0;" for width, name in inputs]
    lines += ["    @(posedge clk);",
              f"    #{PERIOD_NS / 4} check(\"after reset\");",
              f"    repeat ({IDLE_CYCLES}) @(posedge clk);",
              f"    #{PERIOD_NS / 4} check(\"idle\");",
              f"    if (unknown == 0) $display(\"{PASS_LINE}\");",
              "    else $display(\"gate_reset: %0d outputs with unknown control bits\", unknown);",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def timed(step: str, command: list[str], log: Path, limit: float) -> tuple[int, str]:
    begin = time.monotonic()
    with log.open("w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT)
        timer = threading.Timer(limit, process.kill)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    elapsed = time.monotonic() - begin
    process.returncode = os.waitstatus_to_exitcode(status)
    print(f"gate_reset: {step} {elapsed:.1f} s, peak memory {usage.ru_maxrss / 1024:.0f} MB")
    if elapsed >= limit:
        sys.exit(f"gate_reset: {step} stopped after the limit of {limit:.0f} s")
    return process.returncode, log.read_text()


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("unit")
    parser.add_argument("build", type=Path)
    parser.add_argument("--limit", type=float, default=3600.0, help="seconds allowed for each of compile and run")
    parser.add_argument("--inputs", choices=("zero", "unknown"), default="zero",
                        help="inputs held at zero, or unknown until the reset release and zero after it")
    options = parser.parse_args()
    if not options.netlist.is_file():
        sys.exit(f"gate_reset: missing netlist {options.netlist}")
    options.build.mkdir(parents=True, exist_ok=True)
    print(f"gate_reset: {options.unit} from {options.netlist}, inputs {options.inputs} in reset")

    ports = netlist_ports(options.netlist, options.unit)
    masks = control_masks(options.unit, ports)
    for name, (paths, reason) in sorted(EXCLUDED.get(options.unit, {}).items()):
        print(f"gate_reset: left out {name}.{{{', '.join(paths)}}} ({reason})")
    bench = options.build / "gate_reset_tb.v"
    bench.write_text(testbench(options.unit, ports, masks, options.inputs == "unknown"))

    macros = set(re.findall(r"^\s*(fake\w+)\s", options.netlist.read_text(), re.MULTILINE))
    unknown_macros = sorted(macros - MODELLED_MACROS)
    if unknown_macros:
        sys.exit(f"gate_reset: no simulation model of {', '.join(unknown_macros)}")
    cells = sorted((CELL_DIR / "stdcell").glob("*RVT*.v")) + [CELL_DIR / "stdcell" / "empty.v"]
    binary = options.build / "gate_reset.vvp"
    status, log = timed("iverilog", ["iverilog", "-g2012", "-o", str(binary), "-s", "gate_reset_tb", str(bench),
                                     str(options.netlist)] + [str(path) for path in cells + [RAM_MODELS]],
                        options.build / "iverilog.log", options.limit)
    if status != 0:
        print(log, end="")
        sys.exit(f"gate_reset: iverilog failed on {options.netlist}")
    status, log = timed("vvp", ["vvp", "-n", str(binary)], options.build / "vvp.log", options.limit)
    print(log, end="")
    if status != 0:
        sys.exit(f"gate_reset: vvp failed with status {status}")
    return 0 if PASS_LINE in log.splitlines() else 1


if __name__ == "__main__":
    sys.exit(main())
