#!/usr/bin/env python3
"""Joins the gatesyn netlists that the eqcheck unit jobs proved into one netlist for layout,
or names the box of one module in a reference's box file."""
import argparse
import gzip
import hashlib
import json
import re
import sys
from pathlib import Path

COMMENT = re.compile(r"^//\s*(\S+):\s*(\S+)\s*(?:#\((.*)\))?\s*$")
PARAMETER = re.compile(r"\.(\w+)\((.*?)\)(?:,\s*|$)")
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[\s*-?\d+\s*:\s*-?\d+\s*\])?\s*(.*)$")
STATEMENT_START = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0",
            "supply1", "tri", "parameter", "localparam"}
# What the status of a job vouches for, in the order of eqv.mk
INPUTS = ("job.yaml", "in/net.v", "in/ref.v", "in/ref.v.boxes")
CELL = re.compile(rb"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)", re.M)


class StitchError(Exception):
    pass


# BOXES FILE
def read_boxes(path):
    """box name -> (module, {parameter: value}), and box name -> ports"""
    text = Path(path).read_text()
    names = {}
    for line in text.splitlines():
        match = COMMENT.match(line)
        if match:
            box, module, parameters = match.groups()
            values = dict(PARAMETER.findall(parameters)) if parameters else {}
            names[box] = (module, values)
    ports = {name: body for name, body in modules(text).items()}
    for box in ports:
        names.setdefault(box, (box, {}))
    return names, {name: port_list(body) for name, body in ports.items()}


# NETLISTS
def modules(text):
    """module name -> its text, from module to endmodule"""
    found = {}
    starts = list(MODULE.finditer(text))
    for index, match in enumerate(starts):
        end = text.find("endmodule", match.end())
        if end < 0:
            raise StitchError(f"module {match.group(1)} has no endmodule")
        name = match.group(1)
        if name in found:
            raise StitchError(f"module {name} is defined twice in one file")
        found[name] = text[match.start():end + len("endmodule")]
        if index + 1 < len(starts) and starts[index + 1].start() < end:
            raise StitchError(f"module {name} holds another module")
    return found


def port_list(body):
    """(name, direction, range) of each port, in the order of the header"""
    header = body[:body.index(";")]
    order = [name.strip() for name in header[header.index("(") + 1:header.rindex(")")].split(",")
             if name.strip()]
    kinds = {}
    for statement in body.split(";"):
        match = DECLARATION.match(statement.strip())
        if not match:
            continue
        direction, width, names = match.groups()
        for name in names.split(","):
            kinds[name.strip()] = (direction, re.sub(r"\s+", "", width or ""))
    missing = [name for name in order if name not in kinds]
    if missing:
        raise StitchError(f"ports without a direction: {', '.join(missing[:5])}")
    return [(name, *kinds[name]) for name in order]


def instances(body):
    """cell type -> instance names"""
    cells = {}
    for statement in body.split(";"):
        match = STATEMENT_START.match(statement)
        if match and match.group(1) not in KEYWORDS:
            cells.setdefault(match.group(1), []).append(match.group(2))
    return cells


def library_cells(paths):
    names = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rb") as text:
            names.update(name.decode() for name in CELL.findall(text.read()))
    return names


# JOBS
class Job:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.name = self.folder.name
        self.check_status()
        settings = {}
        for line in (self.folder / "job.yaml").read_text().splitlines():
            key, _, value = line.partition(":")
            settings[key.strip()] = value.strip().strip("'")
        self.golden_top = settings.get("verilog_design1_top")
        self.top = settings.get("verilog_design2_top")
        if not self.top or not self.golden_top:
            raise StitchError(f"{self.name}: job.yaml names no tops")
        self.text = (self.folder / "in" / "net.v").read_text()
        self.modules = modules(self.text)
        if list(self.modules) != [self.top]:
            raise StitchError(f"{self.name}: net.v defines {sorted(self.modules)}, not {self.top} alone")
        self.ports = port_list(self.modules[self.top])
        self.cells = instances(self.modules[self.top])
        self.parameters = {}
        box_file = self.folder / "box.txt"
        if box_file.is_file():
            words = box_file.read_text().split("\n")
            words = [word for word in words if word]
            if not words or words[0] != self.top:
                raise StitchError(f"{self.name}: box.txt does not name {self.top}")
            for flag, value in zip(words[1::2], words[2::2]):
                if flag != "-G" or "=" not in value:
                    raise StitchError(f"{self.name}: unread line of box.txt: {flag} {value}")
                key, _, setting = value.partition("=")
                self.parameters[key] = setting
        boxes = self.folder / "in" / "ref.v.boxes"
        self.boxes, self.box_ports = read_boxes(boxes) if boxes.is_file() else ({}, {})

    def check_status(self):
        status = self.folder / "status"
        if not status.is_file():
            raise StitchError(f"{self.name}: not proved (no status)")
        lines = [line for line in status.read_text().split("\n") if line.strip()]
        words = lines[0].split() if lines else []
        if words[:2] != ["exit", "0"]:
            raise StitchError(f"{self.name}: not proved ({' '.join(words)})")
        digest = hashlib.sha256()
        for name in INPUTS:
            digest.update((self.folder / name).read_bytes())
        if len(lines) < 2 or lines[1].split() != ["inputs", digest.hexdigest()]:
            raise StitchError(f"{self.name}: the proof was of other inputs than {', '.join(INPUTS)}")
        if len(lines) > 2:
            raise StitchError(f"{self.name}: unread status line {lines[2].strip()}")
        try:
            report = json.loads((self.folder / "report.json").read_text())
        except (OSError, ValueError):
            raise StitchError(f"{self.name}: no report of its proof")
        if (report.get("mode") or {}).get("control_rule") is not True:
            raise StitchError(f"{self.name}: proved without the control rule")


# JOIN
def join(jobs, macros, cells, out):
    notes = []
    defined = {}
    for job in jobs:
        if job.top in defined:
            raise StitchError(f"module {job.top} is defined by {defined[job.top].name} and {job.name}")
        if job.top in cells:
            raise StitchError(f"{job.name}: module {job.top} has the name of a library cell")
        defined[job.top] = job

    used = {}
    renames = {}
    for job in jobs:
        for cell, names in job.cells.items():
            if cell in cells:
                continue
            if cell not in job.boxes:
                raise StitchError(f"{job.name}: {cell} ({names[0]}) is neither a cell nor a box")
            module, parameters = job.boxes[cell]
            if module in macros:
                macro_name, macro_ports = macros[module]
                if job.box_ports[cell] != macro_ports:
                    raise StitchError(f"{job.name}: box {cell} and macro {macro_name} differ at their ports")
                renames.setdefault(job.name, {})[cell] = macro_name
                values = ", ".join(f".{key}({value})" for key, value in parameters.items())
                notes.append(f"{job.name}: {', '.join(names)} -> macro {macro_name} ({module} #({values}))")
                continue
            unit = defined.get(cell)
            if unit is None:
                raise StitchError(f"{job.name}: no job proved box {cell} ({module})")
            if unit.golden_top != module or unit.parameters != parameters:
                raise StitchError(f"{job.name}: box {cell} is {module} {parameters}, "
                                  f"but {unit.name} proved {unit.golden_top} {unit.parameters}")
            if job.box_ports[cell] != unit.ports:
                raise StitchError(f"{job.name}: box {cell} and the top of {unit.name} differ at their ports")
            used.setdefault(cell, []).extend(f"{job.name}.{name}" for name in names)
            notes.append(f"{job.name}: {', '.join(names)} -> {unit.name}")

    roots = [job for job in jobs if job.top not in used]
    if len(roots) != 1:
        raise StitchError(f"not one root: {', '.join(job.name for job in roots) or 'none'}")

    parts = []
    for job in jobs:
        text = job.text
        for box, macro_name in renames.get(job.name, {}).items():
            text, count = re.subn(rf"^(\s*){re.escape(box)}(\s)", rf"\g<1>{macro_name}\g<2>", text,
                                  flags=re.M)
            if count != len(job.cells[box]):
                raise StitchError(f"{job.name}: renamed {count} of {len(job.cells[box])} instances of {box}")
        parts.append(text if text.endswith("\n") else text + "\n")
    Path(out).write_text("".join(parts))
    notes.append(f"root {roots[0].top} from {roots[0].name}; {len(jobs)} modules")
    return notes


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    box = commands.add_parser("box")
    box.add_argument("boxes")
    box.add_argument("module")
    joined = commands.add_parser("join")
    joined.add_argument("-o", "--out", required=True)
    joined.add_argument("--lib", action="append", default=[])
    joined.add_argument("--macro", action="append", default=[])
    joined.add_argument("jobs", nargs="+")
    arguments = parser.parse_args()

    try:
        if arguments.command == "box":
            names, _ = read_boxes(arguments.boxes)
            found = [(box, parameters) for box, (module, parameters) in names.items()
                     if module == arguments.module]
            if len(found) != 1:
                raise StitchError(f"{len(found)} boxes of {arguments.module} in {arguments.boxes}")
            box, parameters = found[0]
            # The make rules pass these words through the shell unquoted
            if any(char.isspace() for value in parameters.values() for char in value):
                raise StitchError(f"a parameter of {box} holds a space")
            print(box)
            for key, value in parameters.items():
                print("-G")
                print(f"{key}={value}")
            return 0

        macros = {}
        for item in arguments.macro:
            module, _, netlist = item.partition("=")
            tops = modules(Path(netlist).read_text())
            if module not in tops:
                raise StitchError(f"{netlist} does not define {module}")
            macros[module] = (module, port_list(tops[module]))
        jobs = [Job(folder) for folder in arguments.jobs]
        for note in join(jobs, macros, library_cells(arguments.lib), arguments.out):
            print(f"stitch: {note}")
        return 0
    except (StitchError, OSError, ValueError) as error:
        print(f"stitch: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
