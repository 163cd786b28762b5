#!/usr/bin/env python3
# =============================================================================
# unit_paths.py : combinational paths through each unit of mhj_top
# =============================================================================
import json
import sys
from collections import defaultdict

# Cells that hold state, their data-side ports
FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre", "$ff", "$dlatch", "$adlatch", "$dlatchsr", "$sr"}
SINKS = {"$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$check", "$print", "$assert",
         "$assume", "$cover", "$live", "$fair", "$scopeinfo"}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$_BUF_"}


def bits(sig):
    return [b for b in sig if isinstance(b, int)]


def extend(sig, k, signed):
    if k < len(sig):
        return [sig[k]]
    return [sig[-1]] if signed and sig else []


class Graph:
    def __init__(self):
        self.fwd = defaultdict(list)
        self.state_out = []
        self.state_in = []
        self.hubs = 0

    # Every input to every output, through one node of its own to keep the
    # graph linear in the cell's width
    def join(self, sources, targets):
        self.hubs += 1
        hub = -self.hubs
        self.edge(sources, [hub])
        self.fwd[hub].extend(b for b in targets if isinstance(b, int))

    def edge(self, sources, targets):
        for s in sources:
            if isinstance(s, int):
                self.fwd[s].extend(b for b in targets if isinstance(b, int))

    def reach(self, start):
        seen = set(b for b in start if isinstance(b, int))
        todo = list(seen)
        while todo:
            for n in self.fwd.get(todo.pop(), ()):
                if n not in seen:
                    seen.add(n)
                    todo.append(n)
        return seen

    # Bit-level edges for bitwise cells and multiplexers, all inputs to all
    # outputs for the rest
    def cell(self, cell):
        kind = cell["type"]
        conn = cell["connections"]
        dirs = cell.get("port_directions", {})
        par = cell.get("parameters", {})
        if kind in FLOPS:
            for port, sig in conn.items():
                if port == "Q":
                    self.state_out += bits(sig)
                elif port not in ("CLK", "C"):
                    self.state_in += bits(sig)
            return True
        if kind in SINKS:
            self.state_in += [b for p, s in conn.items() if p != "CLK" for b in bits(s)]
            return True
        if kind in ("$memrd", "$memrd_v2"):
            clocked = int(str(par.get("CLK_ENABLE", "0")), 2) != 0
            self.state_out += bits(conn["DATA"])
            addr = [b for p in ("ADDR", "EN") for b in bits(conn.get(p, []))]
            if clocked:
                self.state_in += addr
            else:
                self.edge(addr, conn["DATA"])
            return True
        if not kind.startswith("$"):
            return False
        y = conn.get("Y")
        if kind in BITWISE and y is not None:
            signed = int(str(par.get("A_SIGNED", "0")), 2) != 0
            for k, out in enumerate(y):
                self.edge(extend(conn["A"], k, signed) + extend(conn.get("B", []), k, signed), [out])
            return True
        if kind == "$mux":
            self.join(conn["S"], y)
            for k, out in enumerate(y):
                self.edge([conn["A"][k], conn["B"][k]], [out])
            return True
        if kind in ("$pmux", "$bmux"):
            width = len(y)
            for k, out in enumerate(y):
                data = [conn["B"][j] for j in range(k, len(conn["B"]), width)] if kind == "$pmux" \
                    else [conn["A"][j] for j in range(k, len(conn["A"]), width)]
                lead = [conn["A"][k]] if kind == "$pmux" else []
                self.edge(lead + data, [out])
            self.join(conn["S"], y)
            return True
        ins = [b for p, s in conn.items() if dirs.get(p) == "input" for b in s]
        outs = [b for p, s in conn.items() if dirs.get(p) == "output" for b in s]
        self.join(ins, outs)
        return True


# -----------------------------------------------------------------------------
# Unit: input-to-output pairs, inputs that reach state, outputs fed by state
# -----------------------------------------------------------------------------
def unit_summary(path, name):
    design = json.load(open(path))
    module = design["modules"].get(name)
    if module is None:
        sys.exit(f"{path}: no module {name}")
    graph = Graph()
    for cname, cell in module["cells"].items():
        if not graph.cell(cell):
            sys.exit(f"{name}: cell {cname} of type {cell['type']} is not flattened")
    ports = module["ports"]
    del design
    inputs = {p: bits(v["bits"]) for p, v in ports.items() if v["direction"] == "input"}
    outputs = {p: set(bits(v["bits"])) for p, v in ports.items() if v["direction"] == "output"}
    state_in = set(graph.state_in)
    from_state = graph.reach(graph.state_out)
    pairs = []
    to_state = []
    for port, pbits in sorted(inputs.items()):
        if port in ("i_clk", "i_rst_n"):
            continue
        cone = graph.reach(pbits)
        pairs += [(port, out) for out, obits in sorted(outputs.items()) if cone & obits]
        if cone & state_in:
            to_state.append(port)
    fed = [out for out, obits in sorted(outputs.items()) if obits & from_state]
    widths = {p: len(v["bits"]) for p, v in ports.items()}
    return {"pairs": pairs, "to_state": to_state, "from_state": fed, "widths": widths}


# -----------------------------------------------------------------------------
# Top: which through-paths join a register of one unit to a register of a third
# -----------------------------------------------------------------------------
def top_paths(top_path, summaries):
    design = json.load(open(top_path))
    top = design["modules"]["mhj_top"]
    graph = Graph()
    units = {}
    for cname, cell in top["cells"].items():
        if graph.cell(cell):
            continue
        units[cname] = cell
    errors = 0
    for inst, cell in units.items():
        summary = summaries[cell["type"]]
        for port, sig in cell["connections"].items():
            if summary["widths"].get(port) != len(sig):
                print(f"error: {inst}.{port} is {len(sig)} bits at the top, "
                      f"{summary['widths'].get(port)} in the unit run")
                errors += 1
        for i, o in summary["pairs"]:
            graph.join(cell["connections"][i], cell["connections"][o])
    if errors:
        sys.exit(1)

    # Register ends at unit ports, top flip-flops and the top's own pins
    starts = defaultdict(list)
    ends = defaultdict(list)
    for inst, cell in units.items():
        summary = summaries[cell["type"]]
        for o in summary["from_state"]:
            for b in bits(cell["connections"][o]):
                starts[b].append((inst, o))
        for i in summary["to_state"]:
            for b in bits(cell["connections"][i]):
                ends[b].append((inst, i))
    for b in graph.state_out:
        starts[b].append(("(top)", "register"))
    for b in graph.state_in:
        ends[b].append(("(top)", "register"))
    for p, v in top["ports"].items():
        side = starts if v["direction"] == "input" else ends
        for b in bits(v["bits"]):
            side[b].append(("(pin)", p))
    back = Graph()
    for s, targets in graph.fwd.items():
        for t in targets:
            back.fwd[t].append(s)

    breaks = 0
    for inst, cell in sorted(units.items()):
        for i, o in summaries[cell["type"]]["pairs"]:
            before = {u for b in back.reach(cell["connections"][i]) for u in starts.get(b, ())}
            after = {u for b in graph.reach(cell["connections"][o]) for u in ends.get(b, ())}
            before = {u for u in before if u[0] != inst}
            after = {u for u in after if u[0] != inst}
            first = {u[0] for u in before if u[0] != "(pin)"}
            last = {u[0] for u in after if u[0] != "(pin)"}
            third = any(a != c for a in first for c in last)
            tag = "BREAKS RULE" if third else ("loop" if first and first == last else "open")
            breaks += third
            fmt = lambda s: ", ".join(f"{a}.{b}" for a, b in sorted(s)) or "-"
            print(f"  {tag:11s} {inst}: {i} -> {o}")
            print(f"              from {fmt(before)}")
            print(f"              to   {fmt(after)}")
    print(f"through-paths joining registers of two other units: {breaks}")


def main():
    top_json = sys.argv[1]
    summaries = {}
    for arg in sys.argv[2:]:
        name, path = arg.split("=", 1)
        summary = unit_summary(path, name)
        summaries[name] = summary
        print(f"{name}: {len(summary['pairs'])} input-to-output paths")
        for i, o in summary["pairs"]:
            print(f"  {i} -> {o}")
    print("through-paths in mhj_top:")
    top_paths(top_json, summaries)


if __name__ == "__main__":
    main()
