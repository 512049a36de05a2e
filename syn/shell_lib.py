#!/usr/bin/env python3
# =============================================================================
# shell_lib.py
# Port-only Liberty cells from black-box stubs
# =============================================================================
"""Usage: syn/shell_lib.py STUBS.v LIBRARY OUT.lib [MODULE...]

Writes one Liberty cell per module of STUBS.v, or per MODULE given (Yosys write_verilog
-blackboxes), with its ports and no timing arcs. A unit without a timing
model is linked with such a cell, so the top level still times the paths
between the other units and leaves the unit's own ports untimed.
"""
import re
import sys

stubs, library, out = sys.argv[1:4]
wanted = set(sys.argv[4:])
modules = {}
current = None
for line in open(stubs):
    match = re.match(r"\s*module\s+(\w+)", line)
    if match:
        current = modules.setdefault(match.group(1), [])
        continue
    match = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
    if match and current is not None:
        direction, msb, lsb, name = match.groups()
        current.append((name, direction, msb, lsb))

lines = [f"library ({library}) {{", '  time_unit : "1ps";',
         '  capacitive_load_unit (1,fF);', '  voltage_unit : "1v";']
widths = sorted({abs(int(m) - int(l)) + 1 for ports in modules.values()
                 for _, _, m, l in ports if m is not None})
for width in widths:
    lines += [f"  type (bus_{width}) {{", "    base_type : array;",
              "    data_type : bit;", f"    bit_width : {width};",
              f"    bit_from : {width - 1};", "    bit_to : 0;", "  }"]
for module, ports in modules.items():
    if wanted and module not in wanted:
        continue
    lines.append(f"  cell ({module}) {{")
    for name, direction, msb, lsb in ports:
        if msb is None:
            lines.append(f"    pin ({name}) {{ direction : {direction}; }}")
        else:
            width = abs(int(msb) - int(lsb)) + 1
            lines.append(f"    bus ({name}) {{ bus_type : bus_{width}; "
                         f"direction : {direction}; }}")
    lines.append("  }")
lines.append("}")
open(out, "w").write("\n".join(lines) + "\n")
