#!/usr/bin/env python3
# =============================================================================
# glue.py
# Ports of a glue netlist pruned to glue logic
# =============================================================================
"""Usage: syn/glue.py IN.json OUT.json MODULE

Reads a Yosys JSON netlist whose unit instances were turned into ports (expose
-evert, then splitnets -ports, so every port is one bit) and drops the ports
that touch no glue cell: an output driven by a constant or straight by an
input (a net from port to unit, unit to unit or unit to port) or that
repeats another output's net, and then every input that drives nothing. The clock port is kept. Instance paths in the new
port names have their dots replaced, so that no tool reads them as hierarchy.
Prints the counts.
"""
import json
import re
import sys

source, target, module_name = sys.argv[1:4]
design = json.load(open(source))
module = design["modules"][module_name]
ports = module["ports"]

input_bits = {port["bits"][0] for name, port in ports.items()
              if port["direction"] == "input"}

# Outputs with no glue cell behind them, and every output after the first
# on one net, which carries the same signal to the same output delay
dropped_outputs = []
output_bits = set()
for name, port in ports.items():
    if port["direction"] != "output":
        continue
    bit = port["bits"][0]
    if isinstance(bit, str) or bit in input_bits or bit in output_bits:
        dropped_outputs.append(name)
    output_bits.add(bit)
for name in dropped_outputs:
    del ports[name]

# Inputs that drive neither a cell nor a remaining output
used = set()
for cell in module["cells"].values():
    for bits in cell["connections"].values():
        used.update(bit for bit in bits if not isinstance(bit, str))
for port in ports.values():
    if port["direction"] == "output":
        used.add(port["bits"][0])
dropped_inputs = [name for name, port in ports.items()
                  if port["direction"] == "input" and name != "clk"
                  and port["bits"][0] not in used]
for name in dropped_inputs:
    del ports[name]

# Plain names for the ports made from unit pins
names = module["netnames"]
for name in list(ports):
    plain = re.sub(r"[^A-Za-z0-9_]", "_", name)
    if plain == name:
        continue
    if plain in ports or plain in names:
        sys.exit(f"glue.py: port name {plain} taken")
    ports[plain] = ports.pop(name)
    if name in names:
        names[plain] = names.pop(name)

json.dump(design, open(target, "w"))
kept_inputs = sum(1 for port in ports.values() if port["direction"] == "input")
print(f"THB_GLUE_PORTS inputs {kept_inputs} outputs {len(ports) - kept_inputs} "
      f"dropped_inputs {len(dropped_inputs)} dropped_outputs {len(dropped_outputs)}")
