#!/usr/bin/env python3
"""Print the parameters that a unit gives one of its sub-module instances."""

import argparse
import json
import re
import subprocess
import sys
import tempfile


def plain_value(text):
    """Sized literals as plain integers, because the flow passes them through a quoted shell line."""
    match = re.fullmatch(r"(\d+)'(s?)([bodh])([0-9a-fA-F_xXzZ]+)", text)
    if not match:
        return text
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    if signed and value >= 1 << (int(width) - 1):
        value -= 1 << int(width)
    return str(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--incdir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--scope", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("params", nargs="*")
    args = parser.parse_args()

    overrides = []
    for key, value in zip(args.params[0::2], args.params[1::2]):
        overrides += ["-G", f"{key}={value}"]

    # slang elaborates the whole unit, but dumps only the one instance
    with tempfile.NamedTemporaryFile(suffix=".json") as dump:
        command = ["slang", "--quiet", f"-I{args.incdir}", "-f", args.filelist,
                   "--top", args.top, *overrides,
                   "--ast-json", dump.name, "--ast-json-scope", args.scope]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"slang failed on {args.top}:\n{result.stderr}")
        with open(dump.name) as handle:
            text = handle.read()

    if not text.strip():
        sys.exit(f"no instance {args.scope} in {args.top}")
    instance = json.loads(text)
    body = instance.get("body", {})
    if not isinstance(body, dict):
        sys.exit(f"slang dumps {args.scope} as a reference to an identical instance; name the first one")
    # A context wrapper (syn/context) takes the parameters of the module it wraps.
    wrapped = args.module.removesuffix("_context")
    if instance.get("kind") != "Instance" or body.get("name") != wrapped:
        sys.exit(f"{args.scope} is not an instance of {wrapped}")

    pairs = []
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and not member.get("isLocal"):
            pairs.append(f"{member['name']} {plain_value(member['value'])}")
    print(" ".join(pairs))


if __name__ == "__main__":
    main()
