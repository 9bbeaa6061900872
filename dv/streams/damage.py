#!/usr/bin/env python3
"""Damaged streams on a fixed seed."""
import argparse
import random
import sys


def split_nal_units(data):
    """Return (start, end) of every NAL unit payload, start codes excluded."""
    starts = []
    i = 0
    while True:
        i = data.find(b"\x00\x00\x01", i)
        if i < 0:
            break
        starts.append(i + 3)
        i += 3
    units = []
    for k, begin in enumerate(starts):
        end = starts[k + 1] - 3 if k + 1 < len(starts) else len(data)
        while end > begin and data[end - 1] == 0:
            end -= 1
        units.append((begin, end))
    return units


def main():
    parser = argparse.ArgumentParser(description="Flip bits in, drop or truncate slice NAL units.")
    parser.add_argument("input")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--mode", choices=["noise", "drop", "truncate", "mixed"], default="mixed")
    parser.add_argument("--rate", type=float, default=0.2, help="share of slice NAL units damaged")
    parser.add_argument("--drop", type=int, action="append", default=[], metavar="NAL",
                        help="drop this NAL unit and damage nothing at random")
    parser.add_argument("--truncate", action="append", default=[], metavar="NAL:BYTES",
                        help="cut this NAL unit to this many bytes and damage nothing at random")
    parser.add_argument("--flip", action="append", default=[], metavar="NAL:BYTE:BIT",
                        help="flip one bit of this NAL unit and damage nothing at random")
    args = parser.parse_args()
    directed = {}
    for index in args.drop:
        directed[index] = ("drop", 0, 0)
    for item in args.truncate:
        index, cut = (int(v) for v in item.split(":"))
        directed[index] = ("truncate", cut, 0)
    for item in args.flip:
        index, position, bit = (int(v) for v in item.split(":"))
        directed[index] = ("flip", position, bit)

    rng = random.Random(args.seed)
    data = open(args.input, "rb").read()
    out = bytearray()
    report = []
    for index, (begin, end) in enumerate(split_nal_units(data)):
        unit = bytearray(data[begin:end])
        nal_type = unit[0] & 31
        action = "clean"

        # Apply the damage named on the command line
        if directed:
            kind, value, bit = directed.get(index, ("clean", 0, 0))
            if kind == "drop":
                action = "drop"
                unit = None
            elif kind == "truncate":
                unit = unit[:value]
                action = f"truncate {len(unit)}"
            elif kind == "flip":
                unit[value] ^= 1 << bit
                action = "noise 1"

        # Damage slices only, so that the parameter sets stay usable
        elif nal_type in (1, 5) and len(unit) > 8 and rng.random() < args.rate:
            mode = args.mode if args.mode != "mixed" else rng.choice(["noise", "drop", "truncate"])
            if mode == "drop":
                action = "drop"
                unit = None
            elif mode == "truncate":
                cut = rng.randrange(2, len(unit))
                unit = unit[:cut]
                action = f"truncate {cut}"
            else:
                flips = max(1, len(unit) // 200)
                for _ in range(flips):
                    position = rng.randrange(2, len(unit))
                    unit[position] ^= 1 << rng.randrange(8)
                action = f"noise {flips}"
        report.append(f"{index} {nal_type} {end - begin} {action}")
        if unit is not None:
            out += b"\x00\x00\x00\x01" + unit

    # List every NAL unit of the input and what was done to it, so that tests can tell clean slices
    open(args.output, "wb").write(out)
    with open(args.output.rsplit(".", 1)[0] + ".txt", "w") as f:
        f.write("\n".join(report) + "\n")
    damaged = sum(1 for line in report if not line.endswith("clean"))
    print(f"damage: {args.output}, {damaged} of {len(report)} NAL units damaged")
    return 0


if __name__ == "__main__":
    sys.exit(main())
