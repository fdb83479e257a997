#!/usr/bin/env python3
"""List the flops of a gate-level run that are still X after reset, by RTL register, and tell why."""

import argparse
import json
import os
import re
import sys

# Yosys names a flop after its register bit and the internal cell it mapped
# from, e.g. \u_fetch.head_reg[1][0]$_SDFFCE_PP0P_
YOSYS_TYPE = re.compile(r"\$_([A-Z0-9]+(?:_[A-Z0-9]+)?)_$")
UNNAMED = re.compile(r"^_\d+_$")
BIT = re.compile(r"^(.*?)(\[\d+\])?$")

# Each step of the reset proof waits this long, with the clock held. It must
# exceed the clock-to-output delay of the flop primitives (cell_udps.py).
PROOF_STEP = "0.2"


def plain_name(text):
    text = text.strip()
    return text[1:] if text.startswith("\\") else text


def split_flop_name(instance):
    """Instance name -> (register path, bit, Yosys cell type), or None for a name Yosys made up."""
    name = plain_name(instance)
    match = YOSYS_TYPE.search(name)
    cell_type = match.group(1) if match else ""
    if match:
        name = name[:match.start()]
    if UNNAMED.match(name) or name.startswith("$"):
        return None
    register, bit = BIT.match(name).groups()
    return register, bit or "", cell_type


def net_register(net):
    """A flop's output net named after a register bit, as Yosys keeps it for unnamed copies."""
    name = plain_name(net)
    if UNNAMED.match(name) or name.startswith("$"):
        return None
    register, bit = BIT.match(name).groups()
    return register, bit or "", ""


# Check code

class ModuleFlops:
    """Flops of one netlist module and the code that lists those still X at the end of reset.

    Flops with the same next state are copies, which hold the same value from
    the first clock edge on, so they form one set, checked and tried
    together. A set of a register with a reset in the RTL, or of one not
    found there, gets a trial: its primitive has a TRIAL input that sets it to
    0 and then to 1 while its next state is read. The other sets are only
    listed. Sets are split into words of WORD flops, declared in the generate
    block gate_flop, so that the procedural code refers to few signals of a
    small scope (Icarus compiles a reference to a net of a large module
    slowly).
    """

    WORD = 64

    def __init__(self, module, rtl=None):
        # An escaped netlist name loses its backslash in the $display text,
        # so the map is keyed by the name as printed
        self.module = module.lstrip("\\")
        self.rtl = rtl
        self.sets = {"trial": [], "listed": []}
        self.by_next = {}

    def kind_of(self, instance, q):
        if self.rtl is None:
            return "trial"
        named = split_flop_name(instance) or net_register(q)
        if named is None:
            return "trial"
        reset, _ = self.rtl.reset_of(self.module, named[0])
        return "listed" if reset == "no" else "trial"

    def add(self, instance, cell, q, d):
        """Note a flop and return the net for its TRIAL input, or None if it has none."""
        key = d.strip() if d else None
        if key in self.by_next:
            kind, number = self.by_next[key]
        else:
            kind = self.kind_of(instance, q) if key else "trial"
            number = len(self.sets[kind])
            self.sets[kind].append({"q": q, "d": d, "members": []})
            if key:
                self.by_next[key] = (kind, number)
        self.sets[kind][number]["members"].append({"instance": instance, "cell": cell, "q": q})
        if kind == "listed" or not d:
            return None
        return "gate_flop.trial_%d[%d]" % divmod(number, self.WORD)

    def words(self, kind):
        sets = self.sets[kind]
        return [sets[start:start + self.WORD] for start in range(0, len(sets), self.WORD)]

    def count(self):
        return sum(len(s["members"]) for kind in self.sets.values() for s in kind)

    def check_code(self, scope="GATE_FLOP_SCOPE"):
        lines = ["  if (1) begin : gate_flop"]
        for word, flops in enumerate(self.words("trial")):
            lines += ["    reg [%d:0] trial_%d = {%d{1'bx}};" % (len(flops) - 1, word, len(flops)),
                      "    wire [%d:0] state_%d = {%s};" % (len(flops) - 1, word,
                                                           ", ".join(f["q"] for f in reversed(flops))),
                      "    wire [%d:0] next_%d = {%s};" % (len(flops) - 1, word,
                                                          ", ".join(f["d"] or "1'bz" for f in reversed(flops)))]
        for word, flops in enumerate(self.words("listed")):
            lines.append("    wire [%d:0] listed_%d = {%s};" % (len(flops) - 1, word,
                                                              ", ".join(f["q"] for f in reversed(flops))))
        lines += ["`ifdef %s" % scope,
                  "    integer index;",
                  "    reg next0;",
                  "    reg next1;",
                  "",
                  "    // Each X flop with a trial is set to 0 and then to 1, and its next state read",
                  "    always @(`%s.flop_check) begin" % scope,
                  "      `%s.flop_check_busy = `%s.flop_check_busy + 1;" % (scope, scope),
                  "      while (`%s.flop_check_lock) @(`%s.flop_check_lock);" % (scope, scope),
                  "      `%s.flop_check_lock = 1'b1;" % scope,
                  "      $display(\"gate_flop m %%m %s %d\");" % (self.module, self.count())]
        for word, flops in enumerate(self.words("trial")):
            lines += ["      for (index = 0; index < %d; index = index + 1)" % len(flops),
                      "        if (state_%d[index] === 1'bx) begin" % word,
                      "          trial_%d[index] = 1'b0;" % word,
                      "          #%s next0 = next_%d[index];" % (PROOF_STEP, word),
                      "          trial_%d[index] = 1'b1;" % word,
                      "          #%s next1 = next_%d[index];" % (PROOF_STEP, word),
                      "          trial_%d[index] = 1'bx;" % word,
                      "          #%s $display(\"gate_flop x %%m %s %%0d %%b%%b%%b\", %d + index, next0, next1,"
                      % (PROOF_STEP, self.module, word * self.WORD),
                      "                      state_%d[index]);" % word,
                      "        end"]
        for word, flops in enumerate(self.words("listed")):
            lines.append("      if (^listed_%d === 1'bx) $display(\"gate_flop u %%m %s %d %%b\", listed_%d);"
                         % (word, self.module, word * self.WORD, word))
        lines += ["      #%s `%s.flop_check_lock = 1'b0;" % (PROOF_STEP, scope),
                  "      `%s.flop_check_busy = `%s.flop_check_busy - 1;" % (scope, scope),
                  "    end",
                  "`endif",
                  "  end"]
        return "\n".join(lines) + "\n"

    def map_entry(self):
        """Per kind and set, its flops as [instance, register, bit, Yosys type, cell, where the name came from]."""
        entry = {}
        for kind, sets in self.sets.items():
            entry[kind] = []
            for flop_set in sets:
                names = [split_flop_name(m["instance"]) for m in flop_set["members"]]
                first = next((n for n in names if n is not None), None)
                members = []
                for member, named in zip(flop_set["members"], names):
                    source = "instance"
                    if named is None and first is not None:
                        # A copy Yosys made of a named flop
                        named, source = first, "copy"
                    if named is None:
                        named, source = net_register(member["q"]), "output net"
                    if named is None and flop_set["d"]:
                        named, source = net_register(flop_set["d"]), "next state net"
                    if named is None:
                        named, source = ("?" + plain_name(member["instance"]), "", ""), "none"
                    members.append([plain_name(member["instance"])] + list(named) + [member["cell"], source])
                entry[kind].append(members)
        return entry


# RTL

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def statement_end(text, position):
    """End of the statement that starts at position (a begin-end block, if-else chain, case or simple)."""
    match = re.compile(r"\s*").match(text, position)
    position = match.end()
    word = re.compile(r"\w+").match(text, position)
    word = word.group(0) if word else ""
    if word in ("begin", "case", "casez", "casex", "fork"):
        closing = {"begin": "end", "case": "endcase", "casez": "endcase", "casex": "endcase", "fork": "join"}[word]
        depth = 0
        for token in re.finditer(r"\b(begin|end|case|casez|casex|endcase|fork|join)\b", text[position:]):
            name = token.group(1)
            if name in ("begin", "case", "casez", "casex", "fork"):
                depth += 1
            else:
                depth -= 1
            if depth == 0:
                assert name == closing or closing == "endcase"
                return position + token.end()
        return len(text)
    if word in ("if", "for", "while"):
        head_end = balanced(text, text.index("(", position))
        end = statement_end(text, head_end)
        if word == "if":
            following = re.compile(r"\s*else\b").match(text, end)
            if following:
                end = statement_end(text, following.end())
        return end
    return text.index(";", position) + 1


def balanced(text, opening):
    depth = 0
    for position in range(opening, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position + 1
    return len(text)


class Rtl:
    """Modules, instances and register resets of the RTL files."""

    def __init__(self, folder):
        self.text = {}
        self.file = {}
        for base, _, names in os.walk(folder):
            for name in sorted(names):
                if not name.endswith(".v"):
                    continue
                path = os.path.join(base, name)
                with open(path) as f:
                    text = strip_comments(f.read())
                for match in re.finditer(r"\bmodule\s+(\w+)", text):
                    end = text.find("endmodule", match.end())
                    self.text[match.group(1)] = text[match.end():end if end >= 0 else len(text)]
                    self.file[match.group(1)] = os.path.relpath(path, os.path.dirname(folder.rstrip("/")))
        self.instances = {}
        self.blocks = {}
        self.resets = {}

    def instances_of(self, module):
        if module not in self.instances:
            found = {}
            text = self.text.get(module, "")
            for match in re.finditer(r"\b(\w+)\s+(#\s*\()?", text):
                if match.group(1) not in self.text:
                    continue
                position = match.end()
                if match.group(2):
                    position = balanced(text, match.end() - 1)
                name = re.compile(r"\s*(\w+)\s*(\[[^\]]*\]\s*)?\(").match(text, position)
                if name:
                    ports = text[name.end() - 1:balanced(text, name.end() - 1)]
                    found[name.group(1)] = (match.group(1), text[match.end():position], ports)
            self.instances[module] = found
        return self.instances[module]

    def always_blocks(self, module):
        if module not in self.blocks:
            text = self.text.get(module, "")
            blocks = []
            for match in re.finditer(r"\balways\s*@\s*\(", text):
                start = balanced(text, match.end() - 1)
                blocks.append(text[match.start():statement_end(text, start)])
            self.blocks[module] = blocks
        return self.blocks[module]

    def owner(self, module, register):
        """Module that holds a register path, the register's own name and the parameters of its instance."""
        parts = register.split(".")
        parameters = ""
        for part in parts[:-1]:
            child = self.instances_of(module).get(re.sub(r"\[\d+\]$", "", part))
            if child is not None:
                module, parameters, _ = child
        return module, re.sub(r"(\[\d+\])+$", "", parts[-1]), parameters

    def parameter(self, module, parameters, name):
        """Value of a parameter set at the instance or by default, if it is a plain number."""
        match = re.search(r"\.%s\s*\(\s*([^()]*?)\s*\)" % name, parameters)
        if match is None:
            match = re.search(r"\bparameter\s+(?:integer\s+)?%s\s*=\s*([^,;)]*?)\s*[,;)]" % name, self.text[module])
        literal = re.fullmatch(r"(?:\d*'([bdh]))?([0-9a-fA-F_]+)", match.group(1)) if match else None
        if literal is None:
            return None
        return int(literal.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16, None: 10}[literal.group(1)])

    def reset_of(self, module, register, fed=False):
        """("yes" | "no" | "unknown", note) for a register of a netlist module, from its always blocks.

        With fed, register names the net that feeds a flop Yosys left unnamed,
        and the registers assigned straight from that net decide.
        """
        key = (module, re.sub(r"\[\d+\]", "[]", register), fed)
        if key not in self.resets:
            self.resets[key] = self.find_reset(module, register, fed)
        return self.resets[key]

    def find_reset(self, module, register, fed):
        # A parameterized copy, or a module kept in a hierarchical netlist
        # under its own name with a suffix after $ that names its place
        module = re.sub(r"^\$paramod.*?\\", "", module).lstrip("\\").split("$")[0]
        if module not in self.text:
            return "unknown", "no RTL module %s" % module
        owner, name, parameters = self.owner(module, register)
        if fed:
            return self.fed_reset(owner, name, parameters)
        for attempt in range(3):
            verdict = self.reset_in_blocks(owner, name, parameters)
            if verdict is not None:
                return verdict[0], "%s in %s" % (verdict[1], self.file[owner])
            # Yosys may name the flop after a wire the register drives
            alias = re.search(r"\bassign\s+%s\s*=\s*(\w+)\s*;" % re.escape(name), self.text[owner])
            if alias is None:
                break
            name = alias.group(1)
        return "unknown", "%s not assigned in an always block of %s" % (name, owner)

    def fed_reset(self, module, net, parameters):
        """Reset of the registers assigned straight from a net, in its module or in instances it reaches."""
        places = [(module, net, parameters)]
        for child, child_parameters, ports in self.instances_of(module).values():
            for port in re.findall(r"\.(\w+)\s*\(\s*%s\s*\)" % re.escape(net), ports):
                places.append((child, port, child_parameters))
        verdicts = {}
        for place, name, place_parameters in places:
            source = re.compile(r"\b(\w+)\s*(?:\[[^\]]*\])?\s*<=\s*%s\s*;" % re.escape(name))
            for register in {m.group(1) for b in self.always_blocks(place) for m in source.finditer(b)}:
                verdict = self.reset_in_blocks(place, register, place_parameters)
                if verdict is not None:
                    verdicts["%s.%s" % (place, register)] = verdict[0]
        if len(set(verdicts.values())) != 1:
            return "unknown", "registers fed by %s: %s" % (net, ", ".join(sorted(verdicts)) or "none found")
        reset = list(verdicts.values())[0]
        return reset, "unnamed, loaded like %s" % ", ".join(sorted(verdicts))

    def reset_in_blocks(self, module, name, parameters):
        assigned = re.compile(r"\b%s\s*(\[[^;]*?\])?\s*<=" % re.escape(name))
        found = False
        for block in self.always_blocks(module):
            if not assigned.search(block):
                continue
            found = True
            for match in re.finditer(r"\bif\s*\(", block):
                head_end = balanced(block, match.end() - 1)
                condition = block[match.end():head_end - 1]
                if not re.search(r"(!|~)\s*rst_n\b", condition):
                    continue
                branch = block[head_end:statement_end(block, head_end)]
                if not assigned.search(branch):
                    continue
                # A reset gated by a parameter counts where the instance sets it
                gate = re.search(r"\b([A-Z][A-Z0-9_]*)\s*&&", condition)
                if gate:
                    value = self.parameter(module, parameters, gate.group(1))
                    if value is None:
                        return "unknown", "%s reset with %s, whose value is not a number" % (name, gate.group(1))
                    if value == 0:
                        return "no", "%s reset only with %s set" % (name, gate.group(1))
                return "yes", "%s reset" % name
        if found:
            return "no", "%s has no reset" % name
        return None


# Report

def read_log(path):
    """X flops as (instance path, module, kind, set) -> (next state for Q=0, for Q=1, state after the trial).

    Also returns the modules whose check ran.
    """
    unknown = {}
    checked = set()
    with open(path, errors="replace") as f:
        for text in f:
            fields = text.split()
            if len(fields) < 5 or fields[0] != "gate_flop":
                continue
            path = re.sub(r"\.gate_flop$", "", fields[2])
            if fields[1] == "m" and len(fields) == 5:
                checked.add(fields[3])
            elif fields[1] == "x" and len(fields) == 6 and len(fields[5]) == 3:
                unknown[(path, fields[3], "trial", int(fields[4]))] = tuple(fields[5].lower())
            elif fields[1] == "u" and len(fields) == 6:
                for index, state in enumerate(reversed(fields[5].lower())):
                    if state in "xz":
                        unknown[(path, fields[3], "listed", int(fields[4]) + index)] = ("z", "z", "x")
    return unknown, checked


def classify(reset, next0, next1):
    """Class of one X flop and whether it fails the check, from its next states in reset."""
    if reset == "no":
        return "no reset", False
    if next0 in "01" and next0 == next1:
        return "folded reset (next state %s for Q=0 and Q=1)" % next0, False
    if reset == "unknown":
        return "not classified (register not found in the RTL)", True
    if next0 == "z":
        return "not tried", True
    if next0 in "01" and next1 in "01":
        return "missing reset (next state %s for Q=0, %s for Q=1)" % (next0, next1), True
    # An X from another flop or an input, or pessimism over several flops
    return "not classified (next state %s for Q=0, %s for Q=1)" % (next0, next1), True


def bit_list(bits):
    """Bits as short text: [3], [7][0], or a count."""
    if len(bits) > 12:
        return "%d bits" % len(bits)
    return ", ".join(bit or "(1 bit)" for bit in bits)


def report(args):
    with open(args.map) as f:
        modules = json.load(f)
    rtl = Rtl(args.rtl)
    unknown, checked = read_log(args.log)
    rows = {}
    failures = 0
    flop_lines = []
    for (path, module, kind, number), (next0, next1, restored) in sorted(unknown.items()):
        for instance, register, bit, _, cell, source in modules[module][kind][number]:
            reset, note = rtl.reset_of(module, register, source == "next state net")
            verdict, failed = classify(reset, next0, next1)
            if restored != "x":
                verdict, failed = "left at %s after its trial, so later results are void" % restored, True
            failures += failed
            flop_lines.append("%s.%s %s x %s" % (path, instance, cell, verdict))

            # Rows are per register, with the words of an array among its bits
            base = re.sub(r"(\[\d+\])+$", "", register)
            row = rows.setdefault((path, module, base, reset, verdict.split(" (")[0], failed),
                                  {"bits": [], "note": note})
            row["bits"].append(register[len(base):] + bit)

    with open(args.list, "w") as f:
        f.write("\n".join(flop_lines) + ("\n" if flop_lines else ""))

    # Table: failures first, then the folded resets, then registers without one
    order = sorted(rows.items(), key=lambda item: (not item[0][5], item[0][3] == "no", item[0][0], item[0][2]))
    header = ["Unit", "Instance", "Register", "X bits", "RTL reset", "Class", "Found"]
    table = [header]
    for (path, module, register, reset, kind, failed), row in order:
        table.append([module, path, register, bit_list(row["bits"]), reset, kind, row["note"]])
    widths = [max(len(r[k]) for r in table) for k in range(len(header))]
    lines = ["  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() for r in table]
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")

    total = len(flop_lines)
    no_reset = sum(len(r["bits"]) for k, r in rows.items() if k[3] == "no")
    folded = sum(len(r["bits"]) for k, r in rows.items() if k[3] != "no" and not k[5])
    print("\n".join(lines[:args.show + 1]))
    if len(lines) > args.show + 1:
        print("(%d more rows in %s)" % (len(lines) - args.show - 1, args.out))
    print("X flops after reset: %d, of which %d have no reset in the RTL, %d are folded resets and %d fail"
          % (total, no_reset, folded, failures))
    print("every X flop by name in %s" % args.list)
    missing = sorted(set(modules) - checked)
    if missing:
        print("FAIL: flops of %s not checked" % ", ".join(missing))
        return 1
    if failures:
        print("FAIL: %d X flops have a reset in the RTL, or none found there, and are not folded resets" % failures)
        return 1
    print("PASS: every flop still X after reset has no reset in the RTL or is a folded reset")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("map", help="flop map that cell_udps.py wrote")
    parser.add_argument("log", help="log of the reset check")
    parser.add_argument("--rtl", required=True, help="RTL folder")
    parser.add_argument("--out", required=True, help="file for the table")
    parser.add_argument("--list", required=True, help="file for every X flop by name")
    parser.add_argument("--show", type=int, default=60, help="table rows to print")
    return report(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
