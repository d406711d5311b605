#!/usr/bin/env python3
"""Write a Liberty cell that stands for a synthesized block at its ports.

Each port bit gets one constant arc from the clock, taken from its worst setup slack
under syn/ldb.sdc: an input gets the setup time that its paths into the block need,
an output the delay after the clock edge at which it settles. Port bits without a
timed path get no arc.
"""

import argparse
import re
from collections import defaultdict

PORT_SHARE = 0.2
INPUT_CAPACITANCE = 1.0
OUTPUT_SLEW = 20.0


def read_ports(path):
    ports = []
    with open(path) as text:
        for line in text:
            name, direction, slack = line.split()
            try:
                value = float(slack)
            except ValueError:
                value = None
            if value is not None and abs(value) > 1e20:
                value = None
            ports.append((name, direction, value))
    return ports


def arcs(direction, slack, period):
    if slack is None:
        return ""
    budget = (1 - PORT_SHARE) * period - slack
    if direction == "input":
        return (
            "      timing() {\n"
            "        related_pin : \"clk\";\n"
            "        timing_type : setup_rising;\n"
            f"        rise_constraint(scalar) {{ values(\"{budget:.1f}\"); }}\n"
            f"        fall_constraint(scalar) {{ values(\"{budget:.1f}\"); }}\n"
            "      }\n"
        )
    return (
        "      timing() {\n"
        "        related_pin : \"clk\";\n"
        "        timing_type : rising_edge;\n"
        f"        cell_rise(scalar) {{ values(\"{budget:.1f}\"); }}\n"
        f"        cell_fall(scalar) {{ values(\"{budget:.1f}\"); }}\n"
        f"        rise_transition(scalar) {{ values(\"{OUTPUT_SLEW:.1f}\"); }}\n"
        f"        fall_transition(scalar) {{ values(\"{OUTPUT_SLEW:.1f}\"); }}\n"
        "      }\n"
    )


def pin(name, direction, slack, period):
    text = f"    pin(\"{name}\") {{\n      direction : {direction};\n"
    if direction == "input":
        text += f"      capacitance : {INPUT_CAPACITANCE};\n"
    return text + arcs(direction, slack, period) + "    }\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cell", required=True)
    parser.add_argument("--ports", required=True)
    parser.add_argument("--area", type=float, required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    buses = defaultdict(list)
    singles = []
    for name, direction, slack in read_ports(args.ports):
        match = re.fullmatch(r"(.+)\[(\d+)\]", name)
        if match:
            buses[match.group(1)].append((int(match.group(2)), direction, slack))
        else:
            singles.append((name, direction, slack))

    out = [f"library ({args.cell}) {{\n",
           "  delay_model : table_lookup;\n",
           "  time_unit : \"1ps\";\n",
           "  capacitive_load_unit (1,fF);\n",
           "  voltage_unit : \"1V\";\n",
           "  current_unit : \"1mA\";\n",
           "  leakage_power_unit : \"1pW\";\n",
           "  pulling_resistance_unit : \"1kohm\";\n",
           "  nom_voltage : 0.63;\n",
           "  nom_temperature : 100.0;\n",
           "  nom_process : 1.0;\n"]
    for bus, bits in sorted(buses.items()):
        indexes = [index for index, _, _ in bits]
        out.append(f"  type (\"{bus}\") {{\n    base_type : array;\n    data_type : bit;\n"
                   f"    bit_width : {len(bits)};\n    bit_from : {max(indexes)};\n"
                   f"    bit_to : {min(indexes)};\n    downto : true;\n  }}\n")
    out.append(f"  cell ({args.cell}) {{\n    area : {args.area};\n")
    for name, direction, slack in singles:
        if name == "clk":
            out.append("    pin(\"clk\") {\n      direction : input;\n      clock : true;\n"
                       f"      capacitance : {INPUT_CAPACITANCE};\n    }}\n")
        else:
            out.append(pin(name, direction, slack, args.period))
    for bus, bits in sorted(buses.items()):
        direction = bits[0][1]
        out.append(f"    bus(\"{bus}\") {{\n      bus_type : \"{bus}\";\n      direction : {direction};\n")
        for index, bit_direction, slack in sorted(bits, reverse=True):
            out.append(pin(f"{bus}[{index}]", bit_direction, slack, args.period).replace("\n    ", "\n      ", 0))
        out.append("    }\n")
    out.append("  }\n}\n")
    with open(args.out, "w") as model:
        model.write("".join(out))


if __name__ == "__main__":
    main()
