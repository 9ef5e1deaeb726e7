#!/usr/bin/env python3
# ============================================================================
# unit_params.py : parameters of the units that the top instantiates
# ============================================================================

import argparse
import json
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ast", help="AST dump of the elaborated design (JSON)")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    with open(args.ast) as handle:
        design = json.load(handle)["design"]
    tops = [m for m in design["members"] if m.get("kind") == "Instance"]
    if len(tops) != 1:
        sys.exit(f"error: {len(tops)} top instances in {args.ast}")

    # One line per unit: the module, then each parameter of its port list as -G name=value
    lines = []
    for member in tops[0]["body"]["members"]:
        if member.get("kind") != "Instance" or not isinstance(member.get("body"), dict):
            continue
        body = member["body"]
        values = [f"-G {p['name']}={p['value']}" for p in body["members"]
                  if p.get("kind") == "Parameter" and not p.get("isLocal") and p.get("value") is not None]
        lines.append(" ".join([body["name"]] + values))
    if not lines:
        sys.exit(f"error: no unit instances in {args.ast}")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} unit instances")


if __name__ == "__main__":
    main()
