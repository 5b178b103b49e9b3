#!/usr/bin/env python3
"""Rewrite a netlist into UDP instances for a lean four-state Icarus simulation.

Every ASAP7 cell instance becomes one UDP per output, or the UDPs of its flop, placed
straight in the parent module. Icarus then builds no module scope, port nets, specify
paths or timing checks for a cell. The tables are derived from the platform's own cell
models, and the checks step compares each cell with its model exhaustively.
"""
import glob
import itertools
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", re.M | re.S)
GUARDED = re.compile(
    r"^`ifdef (\w+)\n`else\n`define \1\n(primitive\s+(\w+).*?^endprimitive)\n`endif", re.M | re.S)
STATEMENT = re.compile(r"^\s*(\w+)\s*\(([^;]*)\);", re.M)
CELL = re.compile(r"^(\s*)(\w+_ASAP7_75t_R)\s+(\\\S+ |\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
SYMBOL = re.compile(r"\([01x?b]{2}\)|[01x?b*rfpn-]")
LEVELS = "01x"


def model_files(flow_home):
    path = os.path.join(flow_home, "platforms/asap7/verilog/stdcell")
    return sorted(glob.glob(os.path.join(path, "*RVT*.v")))


def evaluate(kind, values):
    """One gate of the models over 0, 1 and x."""
    if kind == "not":
        return {"0": "1", "1": "0"}.get(values[0], "x")
    if kind == "buf":
        return values[0] if values[0] in "01" else "x"
    if kind == "and":
        return "0" if "0" in values else "1" if all(v == "1" for v in values) else "x"
    if kind == "or":
        return "1" if "1" in values else "0" if all(v == "0" for v in values) else "x"
    raise ValueError(f"gate {kind} is not modelled")


def compress(rows):
    """Merge table rows that differ in one column and together cover it, into ? or b."""
    rows = {tuple(frozenset(c) for c in inputs): out for inputs, out in rows}
    changed = True
    while changed:
        changed = False
        for column in range(len(next(iter(rows), ()))):
            groups = {}
            for inputs, out in rows.items():
                rest = inputs[:column] + inputs[column + 1:]
                groups.setdefault((rest, out), []).append(inputs)
            merged = {}
            for (rest, out), members in groups.items():
                union = frozenset().union(*(m[column] for m in members))
                if len(members) > 1 and union in (frozenset("01x"), frozenset("01")):
                    merged[rest[:column] + (union,) + rest[column:]] = out
                    changed = True
                else:
                    for m in members:
                        merged[m] = out
            rows = merged
    symbol = {frozenset("01x"): "?", frozenset("01"): "b"}
    return sorted((" ".join(symbol.get(c, next(iter(c))) for c in inputs), out)
                  for inputs, out in rows.items())


class Udp:
    """A sequential UDP of the models, parsed so that inputs can be inverted or dropped."""

    def __init__(self, text):
        header = re.search(r"primitive\s+(\w+)\s*\(([^)]*)\);", text)
        self.name = header.group(1)
        self.ports = [p.strip() for p in header.group(2).split(",")]
        self.rows = []
        table = text.split("table", 1)[1].split("endtable", 1)[0]
        for line in table.splitlines():
            line = line.split("//", 1)[0].strip().rstrip(";")
            if not line:
                continue
            fields = [f.strip() for f in line.split(":")]
            self.rows.append((SYMBOL.findall(fields[0]), fields[1:]))

    def variant(self, inverted, dropped):
        """The table with the inputs in inverted complemented and those in dropped removed.

        An input may be dropped only when its one use is a row that sets x on any change of
        it, which is how the models treat the timing-check notifier.
        """
        flip = {"0": "1", "1": "0", "r": "f", "f": "r", "p": "n", "n": "p"}
        rows = []
        for inputs, rest in self.rows:
            keep = []
            for index, symbol in enumerate(inputs):
                if index in dropped:
                    continue
                if index in inverted:
                    if symbol.startswith("("):
                        symbol = "(" + "".join(flip.get(c, c) for c in symbol[1:3]) + ")"
                    else:
                        symbol = flip.get(symbol, symbol)
                keep.append(symbol)
            used = [inputs[i] for i in dropped if inputs[i] != "?"]
            if used:
                if used != ["*"] or rest[-1] != "x" or any(s != "?" for i, s in enumerate(inputs)
                                                            if i not in dropped):
                    raise ValueError(f"{self.name}: input {dropped} cannot be dropped")
                continue
            rows.append(" ".join(keep) + " : " + " : ".join(rest) + ";")
        suffix = "".join("n" if i in inverted else "p"
                         for i in range(len(self.ports) - 1) if i not in dropped)
        name = f"{self.name}_{suffix}"
        ports = [self.ports[0]] + [p for i, p in enumerate(self.ports[1:]) if i not in dropped]
        text = (f"primitive {name} ({', '.join(ports)});\n  output {ports[0]};\n"
                f"  reg {ports[0]};\n  input {', '.join(ports[1:])};\n")
        # The netlist cases define KUL_GATE_INIT to start the flops without reset at 0, so
        # that storage never written does not spread X through pessimistic cells
        if self.name == "altos_dff":
            text += f"`ifdef KUL_GATE_INIT\n  initial {ports[0]} = 1'b0;\n`endif\n"
        text += "  table\n"
        text += "".join(f"    {row}\n" for row in rows)
        return name, text + "  endtable\nendprimitive\n"


class Cell:
    """One cell model: its pins, its gates by output net and its UDP instances."""

    def __init__(self, name, ports, body, udps):
        self.name = name
        self.ports = [p.strip() for p in ports.split(",")]
        self.inputs = []
        self.outputs = []
        for kind, names in re.findall(r"^\s*(input|output)\s+([^;]*);", body, re.M):
            pins = [n.strip() for n in names.split(",")]
            (self.inputs if kind == "input" else self.outputs).extend(pins)
        function = body.split("// Function", 1)[1] if "// Function" in body else ""
        function = re.split(r"// Timing|\bspecify\b", function, 1)[0]
        self.gates = {}
        self.udps = []
        for kind, args in STATEMENT.findall(function):
            terms = [a.strip() for a in args.split(",")]
            if kind in ("and", "or", "not", "buf"):
                self.gates[terms[0]] = (kind, terms[1:])
            elif kind in udps:
                self.udps.append((kind, terms[0], terms[1:]))
            else:
                raise ValueError(f"{name}: unknown statement {kind}")
        self.state = [udp[1] for udp in self.udps]

    def pin_of(self, net):
        if net in self.inputs:
            return net
        if net.startswith("delayed_") and net[8:] in self.inputs:
            return net[8:]
        return None

    def support(self, net):
        """Pins and UDP outputs that a net depends on."""
        if self.pin_of(net) or net in self.state:
            return {self.pin_of(net) or net}
        if re.fullmatch(r"1'b[01]", net):
            return set()
        return set().union(*(self.support(a) for a in self.gates[net][1]))

    def order(self, net, nets):
        """The gate outputs below net, each after the nets it reads."""
        if net in self.gates and net not in nets:
            for arg in self.gates[net][1]:
                self.order(arg, nets)
            nets.append(net)
        return nets

    def table(self, net):
        """The inputs of a combinational net and the table rows that give 0 or 1."""
        inputs = [p for p in self.inputs + self.state if p in self.support(net)]
        names = {p: p for p in inputs}
        names.update({f"delayed_{p}": p for p in inputs})
        steps = self.order(net, [])
        rows = []
        for values in itertools.product(LEVELS, repeat=len(inputs)):
            known = {"1'b0": "0", "1'b1": "1"}
            known.update((alias, values[inputs.index(p)]) for alias, p in names.items())
            for gate in steps:
                kind, args = self.gates[gate]
                known[gate] = evaluate(kind, [known[a] for a in args])
            if known[net] != "x":
                rows.append((values, known[net]))
        return inputs, compress(rows)

    def plan(self, udps):
        """The primitives of one instance: (UDP name, output net, inputs), and the tables.

        A combinational net becomes a table of its own. A model UDP takes a pin or its
        complement directly, with the complement folded into a variant of its table, and
        loses the notifier input.
        """
        tables = {}
        steps = []

        def combinational(net, label):
            inputs, rows = self.table(net)
            if not inputs:
                return None, [f"1'b{rows[0][1]}"] if rows else ["1'bx"]
            name = f"{self.name}_{label}"
            text = (f"primitive {name} (out, {', '.join(inputs)});\n  output out;\n"
                    f"  input {', '.join(inputs)};\n  table\n")
            text += "".join(f"    {i} : {o};\n" for i, o in rows)
            tables[name] = text + "  endtable\nendprimitive\n"
            return name, inputs

        for kind, out, args in self.udps:
            inverted, dropped, terms = set(), set(), []
            for index, arg in enumerate(args):
                gate = self.gates.get(arg)
                if arg == "notifier":
                    dropped.add(index)
                elif self.pin_of(arg) or arg in self.state:
                    terms.append(self.pin_of(arg) or arg)
                elif gate and gate[0] == "not" and self.pin_of(gate[1][0]):
                    inverted.add(index)
                    terms.append(self.pin_of(gate[1][0]))
                else:
                    if arg not in [step[1] for step in steps]:
                        name, inputs = combinational(arg, arg)
                        steps.append((name, arg, inputs))
                    terms.append(arg)
            name, text = udps[kind].variant(inverted, dropped)
            tables[name] = text
            steps.append((name, out, terms))
        for out in self.outputs:
            gate = self.gates.get(out)
            if gate and gate[0] == "buf" and gate[1][0] in self.state:
                steps.append(("=", out, [gate[1][0]]))
            else:
                name, inputs = combinational(out, out)
                steps.append((name, out, inputs))
        return steps, tables

    def mapped(self, net, steps):
        """The pin that carries a UDP output in the rewritten form, or the net itself."""
        for name, out, inputs in steps:
            if name == "=" and inputs[0] == net:
                return out
        return net

    def inline(self, instance, pins, fresh, steps):
        """Statements for one instance. pins maps pin to connection, fresh makes net names."""
        nets = dict(pins)
        for name, out, inputs in steps:
            if name == "=":
                nets[inputs[0]] = pins[out]
        lines = []
        for name, out, inputs in steps:
            if out not in nets:
                nets[out] = fresh(out)
                lines.append(f"wire {nets[out]};")
        last = max(i for i, step in enumerate(steps) if step[0] != "=")
        for number, (name, out, inputs) in enumerate(steps):
            if name == "=":
                continue
            if name is None:
                lines.append(f"assign {nets[out]} = {inputs[0]};")
                continue
            label = instance if number == last else fresh(name)
            terms = ", ".join(nets[i] for i in [out] + inputs)
            lines.append(f"{name} {label} ({terms});")
        return lines


def load(flow_home):
    text = "\n".join(open(f).read() for f in model_files(flow_home))
    udps = {}
    for match in GUARDED.finditer(text):
        udps.setdefault(match.group(3), Udp(match.group(2)))
    cells = {}
    for name, ports, body in MODULE.findall(text):
        if name not in cells:
            cells[name] = Cell(name, ports, body, udps)
    plans = {}
    tables = {}
    for cell in cells.values():
        plans[cell.name], cell_tables = cell.plan(udps)
        tables.update(cell_tables)
    return cells, plans, tables


def write_primitives(path, tables):
    with open(path, "w") as out:
        out.write("// Tables of the ASAP7 cells for the rewritten netlist\n")
        for text in tables.values():
            out.write(text + "\n")


def write_wrappers(path, cells, plans):
    """One module per cell, named <cell>_udp, built by the same inline() as the netlist."""
    with open(path, "w") as out:
        for cell in cells.values():
            pins = {p: p for p in cell.inputs + cell.outputs}
            count = [0]

            def fresh(base):
                if base in cell.state:
                    return base
                count[0] += 1
                return f"u_{base}_{count[0]}"

            out.write(f"module {cell.name}_udp ({', '.join(cell.ports)});\n")
            out.write(f"  output {', '.join(cell.outputs)};\n")
            if cell.inputs:
                out.write(f"  input {', '.join(cell.inputs)};\n")
            for line in cell.inline("u_cell", pins, fresh, plans[cell.name]):
                out.write(f"  {line}\n")
            out.write("endmodule\n\n")


def rewrite(source, target, cells, plans):
    """Copy the netlist with every cell instance replaced by its UDPs."""
    count = 0
    counts = {}

    def fresh(base):
        counts[base] = counts.get(base, 0) + 1
        return f"\\gate${base}${counts[base]} "

    with open(source) as lines, open(target, "w") as out:
        block = None
        for line in lines:
            if ATTRIBUTE.match(line):
                continue
            if block is None:
                match = CELL.match(line)
                if match and match.group(2) in cells:
                    block = (match.group(1), match.group(2), match.group(3).strip(), {})
                elif match:
                    sys.exit(f"no model for cell {match.group(2)}")
                else:
                    out.write(line)
                continue
            if line.strip() == ");":
                indent, kind, instance, pins = block
                name = instance + " " if instance.startswith("\\") else instance
                cell = cells[kind]
                pins = {p: c.strip() + " " for p, c in pins.items() if c.strip()}
                for pin in cell.inputs:
                    pins.setdefault(pin, "1'bz")
                for pin in cell.outputs:
                    if pin not in pins:
                        pins[pin] = fresh("open")
                        out.write(f"{indent}wire {pins[pin]};\n")
                for statement in cell.inline(name, pins, fresh, plans[kind]):
                    out.write(f"{indent}{statement}\n")
                block = None
                count += 1
                continue
            match = PIN.match(line)
            if not match:
                sys.exit(f"cannot read the connection {line.strip()!r} of {block[2]}")
            block[3][match.group(1)] = match.group(2)
    print(f"{count} cells rewritten")


def write_checks(path, cells, plans, names):
    """A testbench that compares each cell model with its rewritten form in all four states.

    A combinational cell gets every input vector over 0, 1, x and z. A sequential cell is
    walked one input change at a time, preferring changes not yet taken from the present
    inputs and state, until every change has been taken from every state it reached. That
    set of states is then closed under all changes, so it holds every reachable state.
    Outputs and UDP states are compared after every change.
    """
    with open(path, "w") as out:
        out.write("// Four-state comparison of the ASAP7 cell models with their UDP forms\n")
        out.write("`timescale 1ns / 1ps\n")
        for cell in (cells[n] for n in names):
            inputs = cell.inputs
            ports = [f".{p}({p})" for p in inputs]
            model_ports = ", ".join(ports + [f".{p}({p}_model)" for p in cell.outputs])
            udp_ports = ", ".join(ports + [f".{p}({p}_udp)" for p in cell.outputs])
            compare = [(f"{p}_model", f"{p}_udp") for p in cell.outputs]
            for net in cell.state:
                compare.append((f"u_model.{net}", f"u_udp.{cell.mapped(net, plans[cell.name])}"))
            differs = " || ".join(f"({a} !== {b})" for a, b in compare)
            shown = ", ".join(f"{a}, {b}" for a, b in compare)
            pattern = " ".join("%b/%b" for _ in compare)
            shown_inputs = ", ".join(inputs) or "1'b0"
            name = cell.name
            out.write(f"module check_{name} (output reg done, output integer errors);\n")
            out.write("".join(f"  reg {p};\n" for p in inputs))
            out.write("".join(f"  wire {p}_model, {p}_udp;\n" for p in cell.outputs))
            out.write(f"  {name} u_model ({model_ports});\n")
            out.write(f"  {name}_udp u_udp ({udp_ports});\n")
            out.write(f"  wire differs = {differs};\n")
            out.write("  task report;\n")
            out.write(f"    if (errors < 4) $display(\"  {name} inputs %b: {pattern}\", "
                      f"{{{shown_inputs}}}, {shown});\n")
            out.write("    errors = errors + 1;\n  endtask\n")
            out.write(LEVEL_FUNCTIONS)
            if not cell.state:
                count = 4 ** len(inputs)
                assigns = " ".join(f"{p} = value(vector / {4 ** i} % 4);"
                                   for i, p in enumerate(reversed(inputs)))
                out.write(COMB_CHECK.format(count=count, assigns=assigns, name=name))
            else:
                key_bits = 2 * (len(inputs) + len(cell.state))
                key = " ".join(f"key = key * 4 + code({t});"
                               for t in inputs + [f"u_model.{n}" for n in cell.state])
                cases = "\n".join(f"        {i}: {p} = value((code({p}) + 1 + change % 3) % 4);"
                                  for i, p in enumerate(inputs))
                out.write(SEQ_CHECK.format(keys=1 << key_bits, changes=3 * len(inputs), key=key,
                                           cases=cases, name=name))
            out.write("endmodule\n\n")
        out.write("module tb_cell_check;\n")
        for name in names:
            out.write(f"  wire done_{name};\n  integer errors_{name};\n")
            out.write(f"  check_{name} u_{name} (done_{name}, errors_{name});\n")
        out.write(CHECK_TOP.format(done=" & ".join(f"done_{n}" for n in names),
                                   errors=" + ".join(f"errors_{n}" for n in names),
                                   count=len(names)))


LEVEL_FUNCTIONS = """  function value(input [1:0] code);
    value = code == 0 ? 1'b0 : code == 1 ? 1'b1 : code == 2 ? 1'bx : 1'bz;
  endfunction
  function [1:0] code(input level);
    code = level === 1'b0 ? 0 : level === 1'b1 ? 1 : level === 1'bx ? 2 : 3;
  endfunction
"""

COMB_CHECK = """  integer vector;
  initial begin
    done = 0;
    errors = 0;
    for (vector = 0; vector < {count}; vector = vector + 1) begin
      {assigns}
      #1;
      if (differs) report;
    end
    $display("CELL {name} %0s, %0d input vectors", errors ? "FAIL" : "PASS", {count});
    done = 1;
  end
"""

SEQ_CHECK = """  reg visited[0:{keys} - 1];
  integer next_key[0:{keys} * {changes} - 1];
  integer back_key[0:{keys} - 1], back_change[0:{keys} - 1], queue[0:{keys} - 1];
  integer path[0:{keys} - 1];
  integer key, change, first, step, i, j, head, tail, found, length, expected, states, open;
  integer transitions;
  initial begin
    done = 0;
    errors = 0;
    for (i = 0; i < {keys}; i = i + 1) visited[i] = 0;
    for (i = 0; i < {keys} * {changes}; i = i + 1) next_key[i] = -1;
    length = 0;
    expected = -1;
    open = 1;
    #1;
    key = 0;
    {key}
    for (step = 0; open && step < 10000000; step = step + 1) begin
      visited[key] = 1;

      // A change not yet taken from here, else the first change of the shortest known
      // path to a state that has one
      first = $urandom % {changes};
      change = -1;
      for (j = 0; j < {changes}; j = j + 1)
        if (next_key[key * {changes} + (first + j) % {changes}] < 0 && change < 0)
          change = (first + j) % {changes};
      if (change >= 0) begin
        length = 0;
      end else if (length > 0) begin
        length = length - 1;
        change = path[length];
      end else begin
        for (i = 0; i < {keys}; i = i + 1) back_key[i] = -2;
        back_key[key] = -1;
        queue[0] = key;
        head = 0;
        tail = 1;
        found = -1;
        while (head < tail && found < 0) begin
          i = queue[head];
          head = head + 1;
          for (j = 0; j < {changes}; j = j + 1) begin
            if (found < 0 && next_key[i * {changes} + j] < 0) found = i;
            if (next_key[i * {changes} + j] >= 0 && back_key[next_key[i * {changes} + j]] == -2)
            begin
              back_key[next_key[i * {changes} + j]] = i;
              back_change[next_key[i * {changes} + j]] = j;
              queue[tail] = next_key[i * {changes} + j];
              tail = tail + 1;
            end
          end
        end
        if (found < 0) begin
          open = 0;
        end else begin
          length = 0;
          for (i = found; back_key[i] >= 0; i = back_key[i]) begin
            path[length] = back_change[i];
            length = length + 1;
          end
          length = length - 1;
          change = path[length];
        end
      end

      if (open) begin
        expected = next_key[key * {changes} + change];
        case (change / 3)
{cases}
        endcase
        #1;
        if (differs) report;
        i = key;
        key = 0;
        {key}
        if (expected >= 0 && key != expected) begin
          $display("  {name}: a change led to two different states");
          errors = errors + 1;
        end
        next_key[i * {changes} + change] = key;
      end
    end

    // Closed when no visited state has a change left
    states = 0;
    transitions = 0;
    for (i = 0; i < {keys}; i = i + 1) begin
      states = states + visited[i];
      for (j = 0; j < {changes}; j = j + 1) begin
        transitions = transitions + (next_key[i * {changes} + j] >= 0);
        if (visited[i] && next_key[i * {changes} + j] < 0) open = 1;
      end
    end
    if (open) begin
      $display("  {name}: states with changes not taken are left");
      errors = errors + 1;
    end
    $display("CELL {name} %0s, %0d states, %0d changes, %0d steps", errors ? "FAIL" : "PASS",
             states, transitions, step);
    done = 1;
  end
"""

CHECK_TOP = """  initial begin
    wait ({done});
    if ({errors} == 0) $display("PASS cell check of {count} cells");
    else $display("FAIL cell check, %0d differences", {errors});
    $finish;
  end
endmodule
"""


def write_compare(path, netlist, top, cycles):
    """A testbench that runs a netlist with the cell models beside its rewritten copy.

    The rewritten modules take the suffix _udp. Both start from unknown state, see unknown
    inputs for a few cycles, a reset, and then random inputs, and every output is compared
    in all four states at every falling clock edge.
    """
    text = open(netlist).read()
    header = re.search(r"^module\s+%s\s*\((.*?)\);(.*?)^endmodule" % re.escape(top), text,
                       re.M | re.S)
    ports = re.findall(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\w+)\s*;",
                       header.group(2), re.M)
    inputs = [(n, int(w or 0) + 1) for d, w, n in ports if d == "input"
              and n not in ("clk_i", "rst_ni")]
    outputs = [(n, int(w or 0) + 1) for d, w, n in ports if d == "output"]
    with open(path, "w") as out:
        out.write("// The netlist with the cell models against its UDP form\n")
        out.write("`timescale 1ns / 1ps\nmodule tb_netlist_compare;\n")
        out.write("  reg clk_i = 0;\n  reg rst_ni;\n  integer cycle, errors, changes, unknown;\n")
        for name, width in inputs:
            out.write(f"  reg [{width - 1}:0] {name};\n")
        for name, width in outputs:
            out.write(f"  wire [{width - 1}:0] {name}_model, {name}_udp;\n")
        everything = ", ".join(f"{n}_model" for n, _ in outputs)
        out.write(f"  wire [{sum(w for _, w in outputs) - 1}:0] seen = {{{everything}}};\n")
        out.write(f"  reg [{sum(w for _, w in outputs) - 1}:0] last;\n")
        for suffix in ("model", "udp"):
            module = top if suffix == "model" else f"{top}_udp"
            connections = [".clk_i(clk_i)", ".rst_ni(rst_ni)"]
            connections += [f".{n}({n})" for n, _ in inputs]
            connections += [f".{n}({n}_{suffix})" for n, _ in outputs]
            out.write(f"  {module} u_{suffix} ({', '.join(connections)});\n")
        out.write("  always #1.302 clk_i = ~clk_i;\n")
        randomize = "".join(f"      {n} = {{{(w + 31) // 32}{{$urandom}}}};\n" for n, w in inputs)
        checks = "".join(
            f"      if ({n}_model !== {n}_udp) begin\n"
            f"        if (errors < 10) $display(\"cycle %0d {n}: %b against %b\", cycle, "
            f"{n}_model, {n}_udp);\n        errors = errors + 1;\n      end\n"
            for n, _ in outputs)
        out.write(COMPARE_BODY.format(cycles=cycles, randomize=randomize, checks=checks,
                                      top=top))


COMPARE_BODY = """  initial begin
    errors = 0;
    changes = 0;
    unknown = 0;
    rst_ni = 1'bx;
    for (cycle = 0; cycle < {cycles}; cycle = cycle + 1) begin
      @(negedge clk_i);
{checks}
      // Output activity, so that a run where nothing moves does not pass unnoticed
      if (cycle > 12) begin
        changes = changes + (seen !== last);
        unknown = unknown + (^seen === 1'bx);
      end
      last = seen;

      // Unknown inputs first, then a reset of four cycles, then random inputs
      if (cycle == 4) rst_ni = 1'b0;
      if (cycle == 8) rst_ni = 1'b1;
      if (cycle >= 4) begin
{randomize}      end
    end
    $display("outputs changed in %0d cycles and were partly unknown in %0d", changes, unknown);
    if (errors == 0 && changes > 0) $display("PASS netlist compare of {top}, {cycles} cycles");
    else $display("FAIL netlist compare of {top}, %0d differences, outputs changed in %0d cycles",
                  errors, changes);
    $finish;
  end
endmodule
"""


def rename_modules(source, target):
    """Copy a netlist with _udp added to the name of every module it defines."""
    text = open(source).read()
    names = set(re.findall(r"^module\s+(\w+)", text, re.M))
    pattern = re.compile(r"^(module\s+|\s+)(%s)(?=[\s(])" % "|".join(map(re.escape, names)), re.M)
    open(target, "w").write(pattern.sub(lambda m: m.group(1) + m.group(2) + "_udp", text))


def main():
    flow_home = os.environ.get("FLOW_HOME", "")
    cells, plans, tables = load(flow_home)
    if not cells:
        sys.exit(f"no ASAP7 cell models under {flow_home}")
    command = sys.argv[1]
    if command == "primitives":
        write_primitives(sys.argv[2], tables)
    elif command == "wrappers":
        write_wrappers(sys.argv[2], cells, plans)
    elif command == "rewrite":
        rewrite(sys.argv[2], sys.argv[3], cells, plans)
    elif command == "checks":
        write_checks(sys.argv[2], cells, plans, sys.argv[3:] or list(cells))
    elif command == "compare":
        write_compare(sys.argv[2], sys.argv[3], sys.argv[4], int(sys.argv[5]))
    elif command == "rename":
        rename_modules(sys.argv[2], sys.argv[3])
    elif command == "list":
        for cell in cells.values():
            kind = "seq" if cell.udps else "comb"
            print(cell.name, kind, " ".join(cell.inputs), "/", " ".join(cell.outputs),
                  "/", " ".join(cell.state))
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main()
