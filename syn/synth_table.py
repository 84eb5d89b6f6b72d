#!/usr/bin/env python3
"""Size and setup slack table of make synth."""
import argparse
import sys
from pathlib import Path

RECEIVER = "mgo_rx_core"
QUAD = "mgo_ofdmrx"
NUM_RX = 4


def fail(reason):
    print(f"ERROR: {reason}")
    sys.exit(1)


def read_sizes(path):
    """Cells, flops and macros per unit, named by the unit's instance in the receiver."""
    sizes = {}
    for line in path.read_text().splitlines()[1:]:
        fields = line.split()
        if len(fields) != 4:
            fail(f"{path.name}: line not understood: {line}")
        module, numbers = fields[0], tuple(int(v) for v in fields[1:])
        if module == RECEIVER:
            unit = "receiver"
        elif module == QUAD:
            unit = "quad"
        elif "." in module:
            unit = module.rsplit(".", 1)[1]
        else:
            fail(f"{path.name}: module {module} is no unit")
        if unit in sizes:
            fail(f"{path.name}: unit {unit} listed twice")
        sizes[unit] = numbers
    return sizes


def read_slacks(path):
    slacks, ports = {}, {}
    for line in path.read_text().splitlines()[1:]:
        fields = line.split()
        if len(fields) == 5:
            slacks[(fields[1], fields[0])] = (float(fields[2]), int(fields[3]))
        elif len(fields) == 3 and fields[0] in ("inputs", "outputs"):
            ports[fields[0]] = float(fields[2])
        else:
            fail(f"{path.name}: line not understood: {line}")
    if set(ports) != {"inputs", "outputs"}:
        fail(f"{path.name}: no slack from the inputs or to the outputs")
    return slacks, ports


def number(value):
    return f"{value:,}"


def slack_text(value):
    return f"{value:.2f}".replace("-", "\u2212")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synth_dir", type=Path)
    parser.add_argument("top")
    parser.add_argument("period_ps", type=int)
    args = parser.parse_args()
    sizes = read_sizes(args.synth_dir / "units.txt")
    slacks, ports = read_slacks(args.synth_dir / "units_timing.txt")
    quad = args.top == QUAD
    receivers = [f"rx{i}" for i in range(NUM_RX)] if quad else ["-"]

    def worst(places):
        entries = [slacks[p] for p in places if p in slacks]
        if not entries:
            return "", ""
        slack = min(s for s, _ in entries)
        return slack_text(slack), number(sum(f for _, f in entries))

    def per_receiver(unit):
        texts = [slack_text(slacks[(rx, unit)][0]) if (rx, unit) in slacks else "" for rx in receivers]
        return " / ".join(texts)

    # Units of the receiver, then its own cells, then the totals
    units = sorted(u for u in sizes if u not in ("receiver", "quad")) + ["receiver"]
    slack_heading = "Worst setup slack, rx0 / rx1 / rx2 / rx3 (ns)" if quad else "Worst setup slack (ns)"
    heading = ["Unit", "Cells", "Flops", "Macros", slack_heading,
               "Failing endpoints, all receivers" if quad else "Failing endpoints"]
    rows = []
    for unit in units:
        name = "Receiver's own cells (clock gates, selects)" if unit == "receiver" else f"`{unit}`"
        rows.append([name] + [number(v) for v in sizes[unit]]
                    + [per_receiver(unit), worst([(rx, unit) for rx in receivers])[1]])
    total = [sum(sizes[u][k] for u in units) for k in range(3)]
    receiver_places = [p for p in slacks if p[1] not in ("ports", "quad")]
    rows.append(["One receiver" if quad else "Receiver"] + [number(v) for v in total]
                + [" / ".join(worst([p for p in receiver_places if p[0] == rx])[0] for rx in receivers),
                   worst(receiver_places)[1]])
    if quad:
        if "quad" not in sizes:
            fail("units.txt has no row for the quad's own logic")
        rows.append(["Quad's own logic (reset synchronizer, APB select)"] + [number(v) for v in sizes["quad"]]
                    + list(worst([("-", "quad")])))
        rows.append(["Quad"] + [number(NUM_RX * total[k] + sizes["quad"][k]) for k in range(3)]
                    + list(worst(list(slacks))))
    rows.append(["Paths from input ports", "", "", "", slack_text(ports["inputs"]), ""])
    rows.append(["Paths to output ports", "", "", "", slack_text(ports["outputs"]), ""])

    lines = [f"Measured with `make synth` (SYNTH_TOP={args.top}) at {args.period_ps / 1000:g} ns, slow corner, "
             "before layout. Target: no negative setup slack at 80 MHz.", "",
             "| " + " | ".join(heading) + " |", "|" + "---|" * len(heading)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    out = args.synth_dir / "summary.md"
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
