#!/usr/bin/env python3
"""Write a copy of a testbench wrapper that instantiates unit netlists.

usage: bench.py BENCH OUTDIR MODULE[:NAME=VALUE,...]@NETLIST...

A netlist keeps no parameters, so the parameter list of every instance of a
named module is removed. Where a module is named more than once, the
parameters that differ between its netlists pick the netlist, whose module is
renamed after them (cs_ing with PORT=0 becomes cs_ing_PORT0). The instance
takes the new name from its own parameter text, which may be a macro
argument. The copy and the renamed netlists are written to OUTDIR, and the
files to compile are printed, the copy last.
"""

import re
import sys
from pathlib import Path


def fail(message):
    print(f"bench: {message}", file=sys.stderr)
    sys.exit(1)


def parse_spec(spec):
    head, _, netlist = spec.rpartition("@")
    module, _, settings = head.partition(":")
    params = {}
    for setting in filter(None, settings.split(",")):
        name, _, value = setting.partition("=")
        params[name] = value
    return module, params, Path(netlist)


def closing(text, start):
    """Index just past the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    fail("unbalanced parameter list")


def instance_params(text):
    """Parameter assignments of one #( ... ) list, line continuations removed."""
    body = text.replace("\\\n", " ")
    return {name: value.strip() for name, value in re.findall(r"\.(\w+)\s*\(([^()]*)\)", body)}


def new_name(module, varying, params):
    parts = []
    for name in varying:
        value = params.get(name)
        if value is None:
            fail(f"an instance of {module} does not set {name}")
        # a macro argument is pasted in, a number is written out
        parts.append(f"{name}{value}" if re.fullmatch(r"\d+", value) else f"{name}``{value}")
    return "_".join([module] + parts)


def main():
    if len(sys.argv) < 4:
        fail(__doc__.strip().splitlines()[2])
    bench = Path(sys.argv[1])
    outdir = Path(sys.argv[2])
    specs = [parse_spec(spec) for spec in sys.argv[3:]]
    outdir.mkdir(parents=True, exist_ok=True)

    by_module = {}
    for module, params, netlist in specs:
        by_module.setdefault(module, []).append((params, netlist))

    # parameters that tell the netlists of one module apart
    varying = {}
    for module, entries in by_module.items():
        names = sorted({name for params, _ in entries for name in params})
        varying[module] = [name for name in names
                           if len({params.get(name) for params, _ in entries}) > 1]

    text = bench.read_text()
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, by_module)) + r")(\s*)#(\s*)\(")
    out = []
    position = 0
    for match in pattern.finditer(text):
        if match.start() < position:
            continue
        module = match.group(1)
        end = closing(text, match.end() - 1)
        params = instance_params(text[match.end() - 1:end])
        out.append(text[position:match.start()])
        out.append(new_name(module, varying[module], params) if varying[module] else module)
        position = end
    out.append(text[position:])
    copy = outdir / bench.name
    copy.write_text("".join(out))

    files = []
    for module, entries in by_module.items():
        for params, netlist in entries:
            if not netlist.is_file():
                fail(f"{netlist} is missing")
            if not varying[module]:
                files.append(netlist)
                continue
            name = "_".join([module] + [f"{key}{params[key]}" for key in varying[module]])
            renamed = outdir / f"{name}.v"
            source = netlist.read_text()
            source, count = re.subn(rf"^module {module}\(", f"module {name}(", source, flags=re.M)
            if count != 1:
                fail(f"{netlist} does not hold module {module} once")
            renamed.write_text(source)
            files.append(renamed)
    for path in files + [copy]:
        print(path)


if __name__ == "__main__":
    main()
