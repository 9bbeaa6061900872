#!/usr/bin/env python3
# Liberty timing model of a part from its port figures (syn/part_timing.tcl)
import argparse
import re
import sys

HEADER = """library ({library}) {{
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  pulling_resistance_unit : "1kohm";
  leakage_power_unit : "1pW";
  capacitive_load_unit (1, ff);
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_upper_threshold_pct_fall : 90;
  nom_process : 1.0;
  nom_temperature : 25.0;
  nom_voltage : 0.7;
"""

# Slew of every model output and load of every model input, both nominal
OUTPUT_SLEW = 20.0
INPUT_CAP = 1.0


def scalar(name, value):
    return f'{name} (scalar) {{ values ("{value:.1f}"); }}'


def check_group(kind, value):
    return [
        "      timing () {",
        '        related_pin : "clk";',
        f"        timing_type : {kind}_rising;",
        f"        {scalar('rise_constraint', value)}",
        f"        {scalar('fall_constraint', value)}",
        "      }",
    ]


def delay_group(related, kind, value):
    lines = [
        "      timing () {",
        f'        related_pin : "{related}";',
        f"        timing_type : {kind};",
    ]
    if kind == "combinational":
        lines.append("        timing_sense : non_unate;")
    lines += [
        f"        {scalar('cell_rise', value)}",
        f"        {scalar('cell_fall', value)}",
        f"        {scalar('rise_transition', OUTPUT_SLEW)}",
        f"        {scalar('fall_transition', OUTPUT_SLEW)}",
        "      }",
    ]
    return lines


def number(text):
    return None if text == "-" else float(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", required=True)
    parser.add_argument("--corner", choices=("WC", "BC"), required=True)
    parser.add_argument("ports")
    parser.add_argument("output")
    args = parser.parse_args()
    late = args.corner == "WC"

    # Read the bits and group them into buses by name
    bits = []
    with open(args.ports) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                bits.append(fields)
    if not bits:
        print(f"port_model: no port figures in {args.ports}")
        return 1
    buses = {}
    for fields in bits:
        match = re.fullmatch(r"(.*)\[(\d+)\]", fields[1])
        if match:
            buses.setdefault(match.group(1), []).append(int(match.group(2)))

    # Write one pin group per bit, inside a bus group where the port is a bus
    def pin_lines(fields):
        direction, name = fields[0], fields[1]
        lines = [f'    pin ("{name}") {{', f"      direction : {direction};"]
        if direction == "input":
            lines.append(f"      capacitance : {INPUT_CAP:.1f};")
            setup, hold = number(fields[2]), number(fields[3])
            if setup is not None:
                lines += check_group("setup", setup)
            if hold is not None:
                lines += check_group("hold", hold)
        else:
            clocked = number(fields[2] if late else fields[3])
            if clocked is not None:
                lines += delay_group("clk", "rising_edge", clocked)
            through = number(fields[4] if late else fields[5])
            if through is not None:
                for source in fields[6].split(","):
                    lines += delay_group(source, "combinational", through)
        lines.append("    }")
        return lines

    out = [HEADER.format(library=f"{args.part}_{args.corner}")]
    for bus, indices in sorted(buses.items()):
        out += [
            f'  type ("{bus}") {{',
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {max(indices) - min(indices) + 1};",
            f"    bit_from : {max(indices)};",
            f"    bit_to : {min(indices)};",
            "  }",
        ]
    out += [f'  cell ("{args.part}") {{', "    is_macro_cell : true;",
            '    pin ("clk") {', "      direction : input;", "      clock : true;",
            f"      capacitance : {INPUT_CAP:.1f};", "    }"]
    done = set()
    for fields in bits:
        match = re.fullmatch(r"(.*)\[(\d+)\]", fields[1])
        if not match:
            out += pin_lines(fields)
            continue
        bus = match.group(1)
        if bus in done:
            continue
        done.add(bus)
        members = [other for other in bits if re.fullmatch(re.escape(bus) + r"\[\d+\]", other[1])]
        out += [f'    bus ("{bus}") {{', f'      bus_type : "{bus}";',
                f"      direction : {fields[0]};"]
        for member in members:
            out += ["  " + line for line in pin_lines(member)]
        out.append("    }")
    out += ["  }", "}"]
    with open(args.output, "w") as handle:
        handle.write("\n".join(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
