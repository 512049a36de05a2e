#!/usr/bin/env python3
# =============================================================================
# gate_tb.py
# Reset testbench for one unit netlist
# =============================================================================
"""Usage: syn/gate_tb.py NETLIST UNIT TESTBENCH

Reads the ports of module UNIT in NETLIST and writes a testbench that holds
every input at 0, clocks the unit with rst_n low and then high, and reports
each control output that is not 0 or 1 after reset. Exits 1 when the module
is missing.
"""

import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 32

# Last words of an output name that mark it as control (fill_done, but not
# fill_done_trk), and endings of bus signal names (m_axi_awvalid)
CONTROL_WORDS = {
    "ack", "admit", "busy", "credit", "done", "empty", "err", "error",
    "full", "grant", "idle", "interrupt", "irq", "ok", "req", "request",
}
CONTROL_ENDINGS = ("valid", "ready", "slverr")

# Flags of a channel's payload, which mean nothing while the channel's valid
# is low (m_fill_err and m_fill_sector_valid beside m_fill_valid)
PAYLOAD_FIELDS = ("_err", "_error", "_sector_valid")

# Control outputs left out of the check, by unit, with the reason
EXCEPTIONS = {}

PORT_DECL = re.compile(
    r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?\s*"
    r"(\\\S+|[A-Za-z_][\w$]*)\s*;")


def read_ports(path, unit):
    """Direction, width and name of each port of module unit."""
    ports = []
    inside = False
    header = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
    with open(path) as netlist:
        for line in netlist:
            match = header.match(line)
            if match:
                inside = match.group(1).lstrip("\\") == unit
                continue
            if not inside:
                continue
            if line.lstrip().startswith("endmodule"):
                break
            match = PORT_DECL.match(line)
            if match:
                direction, _, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, width, name))
    return ports


def plain_name(name):
    # A bit of a split bus port (m_maint_valid_3_ or m_maint_valid[3]) takes
    # the bus name
    plain = re.sub(r"[^a-z0-9_]", "_", name.lstrip("\\").lower())
    return re.sub(r"_+\d+_*$", "", plain)


def is_control(name):
    word = plain_name(name).split("_")[-1]
    return word in CONTROL_WORDS or word.endswith(CONTROL_ENDINGS)


def payload_channel(name, outputs):
    """The valid output that qualifies a payload flag, or None."""
    plain = plain_name(name)
    for field in PAYLOAD_FIELDS:
        channel = plain[:-len(field)] + "_valid" if plain.endswith(field) else None
        if channel and channel != plain and channel in outputs:
            return channel
    return None


def port_ref(name):
    # An escaped identifier ends at white space
    return name + " " if name.startswith("\\") else name


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, unit, testbench = sys.argv[1:]
    ports = read_ports(netlist, unit)
    if not ports:
        print(f"gate_tb: no module {unit} with ports in {netlist}")
        return 1
    names = [name for _, _, name in ports]
    inputs = [name for direction, _, name in ports if direction == "input"]
    # A glue netlist keeps rst_n only where its own cells use it
    for name in ("clk", "rst_n"):
        if name not in inputs:
            print(f"gate_tb: {unit} has no input {name}")

    excepted = dict(EXCEPTIONS.get(unit, {}))
    outputs = {plain_name(name) for direction, _, name in ports if direction == "output"}
    for direction, _, name in ports:
        channel = payload_channel(name, outputs) if direction == "output" else None
        if channel and is_control(name):
            excepted[name] = f"payload flag, read only with {channel}"
    lines = ["`timescale 1ns / 1ps", "", "module thb_gate_reset_tb;", ""]
    lines += [f"  localparam RESET_CYCLES = {RESET_CYCLES};",
              f"  localparam CHECK_CYCLES = {CHECK_CYCLES};", "",
              "  reg     clk = 1'b0;", "  reg     rst_n = 1'b0;",
              "  integer cycle;", "  integer unknown = 0;"]
    connections = []
    checks = []
    control = 0
    for index, (direction, width, name) in enumerate(ports):
        if name in ("clk", "rst_n"):
            connections.append(f"      .{port_ref(name)}({name})")
            continue
        signal = f"port_{index}"
        if direction == "input":
            lines.append(f"  reg     [{width - 1}:0] {signal} = {width}'d0;")
        else:
            lines.append(f"  wire    [{width - 1}:0] {signal};")
            if direction == "output" and is_control(name) and name not in excepted:
                control += 1
                lines.append(f"  reg     seen_{index} = 1'b0;")
                label = name.lstrip("\\")
                checks += [
                    f"      if (^{signal} === 1'bx && !seen_{index}) begin",
                    f"        $display(\"GATE_UNKNOWN {label} cycle %0d value %b\", cycle, {signal});",
                    f"        seen_{index} = 1'b1;",
                    "        unknown = unknown + 1;",
                    "      end"]
        connections.append(f"      .{port_ref(name)}({signal})")
    output_count = sum(1 for direction, _, _ in ports if direction == "output")

    lines += ["", "  always #1 clk = ~clk;", "", f"  {port_ref(unit)} u_dut ("]
    lines.append(",\n".join(connections))
    lines += ["  );", "",
              "  // Inputs idle and the reset held, then released between edges",
              "  initial begin",
              "    repeat (RESET_CYCLES) @(posedge clk);",
              "    @(negedge clk) rst_n = 1'b1;",
              "    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    lines += checks
    lines += ["    end",
              f"    $display(\"GATE_RESULT outputs {output_count} control {control} cycles %0d unknown %0d\","
              " CHECK_CYCLES, unknown);",
              "    $finish;", "  end", "", "endmodule", ""]
    with open(testbench, "w") as out:
        out.write("\n".join(lines))
    for direction, _, name in ports:
        if direction == "output" and is_control(name) and name not in excepted:
            print(f"gate_tb: {unit} control output {name.lstrip(chr(92))}")
    for name, reason in excepted.items():
        print(f"gate_tb: {unit} {name.lstrip(chr(92))} left out: {reason}")
    if len(set(names)) != len(names):
        print(f"gate_tb: {unit} repeats a port name")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
