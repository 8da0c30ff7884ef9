#!/usr/bin/env python3
"""Print the cocotb tests of a test module, in file order, less those named.

usage: tests.py MODULE_FILE [LEFT_OUT,...]

A test is an async function with a decorator that calls cocotb.test or a
local function that returns one (such as ing_test).
"""

import ast
import sys
from pathlib import Path


def decorators(tree):
    """Local functions whose body calls cocotb.test, which make tests too."""
    names = set()
    for node in tree.body:
        if isinstance(node, ast.FunctionDef):
            if any("cocotb.test" in ast.unparse(call) for call in ast.walk(node)
                   if isinstance(call, ast.Call)):
                names.add(node.name)
    return names


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: tests.py MODULE_FILE [LEFT_OUT,...]")
    tree = ast.parse(Path(sys.argv[1]).read_text())
    left_out = set(sys.argv[2].split(",")) if len(sys.argv) == 3 else set()
    makers = decorators(tree)
    for node in tree.body:
        if not isinstance(node, ast.AsyncFunctionDef) or node.name in left_out:
            continue
        for decorator in node.decorator_list:
            text = ast.unparse(decorator)
            if text.startswith("cocotb.test") or text.split("(")[0] in makers:
                print(node.name)
                break


if __name__ == "__main__":
    main()
