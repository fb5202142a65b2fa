import math
import os
import re
import subprocess
import sys
import tempfile

LIBRARIES = {
    "fast": "sg13g2_stdcell_fast_1p32V_m40C.lib",
    "slow": "sg13g2_stdcell_slow_1p08V_125C.lib",
}
BUFFERS = ["sg13g2_buf_4", "sg13g2_buf_8", "sg13g2_buf_16"]
CLOCK_WIRE_RES = 2.48603e-3  # kohm/um, platform setRC.tcl
CLOCK_WIRE_CAP = 1.44812e-4  # pF/um
LADDER = 10

# The clock port is not placed before the place step, so the distance is
# taken from the middle of its pin region on the left edge.
REACH_SCRIPT = """read_db {database}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set port_y [expr {{{port_y} * $dbu}}]
foreach inst [$block getInsts] {{
  if {{![[$inst getMaster] isBlock]}} continue
  foreach iterm [$inst getITerms] {{
    set net [$iterm getNet]
    if {{$net == "NULL" || [$net getName] != "clk"}} continue
    set box [$iterm getBBox]
    set x [expr {{([$box xMin] + [$box xMax]) / 2.0 / $dbu}}]
    set y [expr {{abs(([$box yMin] + [$box yMax]) / 2.0 - $port_y) / $dbu}}]
    puts "SINK [$inst getName]/[[$iterm getMTerm] getName] [expr {{$x + $y}}]"
  }}
}}
"""

STA_SCRIPT = """read_liberty {library}
read_verilog chain.v
link_design chain
read_spef chain.spef
create_clock -name clk -period 20
set_input_delay 0 -clock clk [get_ports in]
set_input_transition 0.05 [get_ports in]
set_output_delay 0 -clock clk [get_ports out]
set_load 0.002 [get_ports out]
report_checks -from [get_ports in] -to [get_ports out] -path_delay max -digits 3
"""


def write_chain(folder, buffer, segments, length):
    lines = ["module chain (in, out);", "input in;", "output out;"]
    lines += [f"wire n{index};" for index in range(segments + 2)]
    lines.append("assign n0 = in;")
    for index in range(segments + 1):
        lines.append(f"{buffer} b{index} (.A(n{index}), .X(n{index + 1}));")
    lines.append(f"assign out = n{segments + 1};")
    lines.append("endmodule")
    with open(os.path.join(folder, "chain.v"), "w") as out:
        out.write("\n".join(lines) + "\n")

    # WIRES
    piece = length / segments / LADDER
    spef = ['*SPEF "IEEE 1481-1998"', '*DESIGN "chain"', '*DATE ""', '*VENDOR ""',
            '*PROGRAM ""', '*VERSION ""', '*DESIGN_FLOW ""', "*DIVIDER /",
            "*DELIMITER :", "*BUS_DELIMITER [ ]", "*T_UNIT 1 NS", "*C_UNIT 1 PF",
            "*R_UNIT 1 KOHM", "*L_UNIT 1 HENRY", ""]
    for index in range(1, segments + 1):
        nodes = [f"b{index - 1}:X"] + [f"n{index}:{step}" for step in range(1, LADDER)]
        nodes.append(f"b{index}:A")
        spef += [f"*D_NET n{index} {CLOCK_WIRE_CAP * piece * LADDER:.6f}", "*CONN",
                 f"*I b{index - 1}:X O", f"*I b{index}:A I", "*CAP"]
        spef += [f"{step} {node} {CLOCK_WIRE_CAP * piece:.6f}"
                 for step, node in enumerate(nodes[1:], 1)]
        spef.append("*RES")
        spef += [f"{step + 1} {nodes[step]} {nodes[step + 1]} {CLOCK_WIRE_RES * piece:.6f}"
                 for step in range(LADDER)]
        spef += ["*END", ""]
    with open(os.path.join(folder, "chain.spef"), "w") as out:
        out.write("\n".join(spef) + "\n")


def arrival(library, buffer, segments, length):
    with tempfile.TemporaryDirectory() as folder:
        write_chain(folder, buffer, segments, length)
        with open(os.path.join(folder, "run.tcl"), "w") as out:
            out.write(STA_SCRIPT.format(library=library))
        result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", "run.tcl"],
                                cwd=folder, capture_output=True, text=True)
    found = re.search(r"^\s*([0-9.]+)\s+data arrival time", result.stdout, re.M)
    if result.returncode != 0 or not found or "Error" in result.stdout + result.stderr:
        sys.exit(f"FAIL clock_reach: no arrival for {buffer}, {segments} segments\n"
                 + result.stdout[-2000:] + result.stderr[-2000:])
    return float(found.group(1))


def farthest_sink(database, pins):
    with open(pins) as source:
        region = re.search(r"-pin_names \{clk\} -region left:([0-9]+)-([0-9]+)", source.read())
    if not region:
        sys.exit(f"FAIL clock_reach: no clock pin region in {pins}")
    port_y = (int(region.group(1)) + int(region.group(2))) / 2
    with tempfile.TemporaryDirectory() as folder:
        script = os.path.join(folder, "reach.tcl")
        with open(script, "w") as out:
            out.write(REACH_SCRIPT.format(database=os.path.abspath(database), port_y=port_y))
        result = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", script],
                                capture_output=True, text=True)
    sinks = re.findall(r"^SINK (\S+) ([0-9.]+)$", result.stdout, re.M)
    if result.returncode != 0 or not sinks:
        sys.exit(f"FAIL clock_reach: no macro clock pin in {database}\n"
                 + result.stdout[-2000:] + result.stderr[-2000:])
    name, length = max(sinks, key=lambda sink: float(sink[1]))
    print(f"{len(sinks)} macro clock pins, farthest {name} at {float(length):.0f} um "
          f"from the clock port (y {port_y:.0f} um on the left edge)")
    return float(length)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: clock_reach.py <floorplan odb> <pin constraint tcl>")
    for database in sys.argv[1:]:
        if not os.path.isfile(database):
            sys.exit(f"FAIL clock_reach: {database} missing")
    length = farthest_sink(sys.argv[1], sys.argv[2])
    root = os.environ.get("PDK_ROOT", "")
    folder = os.path.join(root, "ihp-sg13g2", "libs.ref", "sg13g2_stdcell", "lib")
    for corner, name in LIBRARIES.items():
        library = os.path.join(folder, name)
        if not os.path.isfile(library):
            sys.exit(f"FAIL clock_reach: {library} missing")

        # One buffer per segment, from one segment per 1,500 um to one per 100 um
        best = None
        for buffer in BUFFERS:
            for segments in range(max(1, math.ceil(length / 1500)), math.ceil(length / 100) + 1):
                delay = arrival(library, buffer, segments, length)
                if best is None or delay < best[0]:
                    best = (delay, buffer, segments)
        delay, buffer, segments = best
        print(f"{corner}: {delay:.3f} ns over {length:.0f} um, {segments} segments "
              f"of {length / segments:.0f} um driven by {buffer}")


if __name__ == "__main__":
    main()
