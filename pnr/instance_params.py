#!/usr/bin/env python3
# =============================================================================
# instance_params.py : parameters one instance of mhj_top receives
# =============================================================================
"""Write a slang command file of -G overrides for one instance of mhj_top.

The values are read from slang's elaborated AST, so a unit or submodule laid
out alone gets exactly what its parent gives it.
"""
import json
import subprocess
import sys
import tempfile


def parameters(node):
    body = node.get("body", {})
    for member in body.get("members", []):
        if member.get("kind") != "Parameter" or member.get("isLocal"):
            continue
        if not member.get("isPort"):
            continue
        value = member["value"]
        kind = member.get("type", "").split(" ", 1)[-1]
        # Values of named types are cast, because slang takes an override of an
        # enum parameter only from its own type.
        if "::" in kind:
            value = f"{kind}'({value})"
        yield member["name"], value


def main():
    root, build, path, output = sys.argv[1:5]
    with tempfile.NamedTemporaryFile(suffix=".json") as dump:
        subprocess.run(
            ["slang", "-q", "-f", f"{root}/rtl/mhj.f", "--top", "mhj_top",
             "-G", f"BUILD={build}", "--ignore-unknown-modules", "--disable-instance-caching",
             "--ast-json", dump.name, "--ast-json-scope", f"mhj_top.{path}"],
            cwd=root, check=True)
        tree = json.load(open(dump.name))
    if tree.get("kind") != "Instance":
        sys.exit(f"mhj_top.{path} is not an instance")
    with open(output, "w") as file:
        for name, value in parameters(tree):
            file.write(f'-G "{name}={value}"\n')


if __name__ == "__main__":
    main()
