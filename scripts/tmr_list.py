#!/usr/bin/env python3
# ============================================================================
# tmr_list.py : triplicated register instances of the elaborated RTL
# ============================================================================

import argparse
import json
import sys


def walk(node, path, module, found):
    kind = node.get("kind")

    if kind == "Instance":
        body = node["body"]
        if not isinstance(body, dict):
            sys.exit(f"error: {'.'.join(path + [node['name']])}: body not expanded")
        here = path + [node["name"]]
        if body["name"] == module:
            params = {m["name"]: m.get("value") for m in body["members"] if m.get("kind") == "Parameter"}
            found.append((".".join(here[1:]), int(params["WIDTH"])))
            return
        for member in body["members"]:
            walk(member, here, module, found)

    elif kind == "InstanceArray":
        for element in node.get("elements", []):
            walk(element, path, module, found)

    elif kind == "GenerateBlock":
        if node.get("isUninstantiated"):
            return
        for member in node.get("members", []):
            walk(member, path + [node["name"]], module, found)

    elif kind == "GenerateBlockArray":
        for block in node.get("members", []):
            if block.get("isUninstantiated"):
                continue
            label = f"{node['name']}[{block.get('constructIndex')}]"
            for member in block.get("members", []):
                walk(member, path + [label], module, found)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ast", help="AST dump of the elaborated design (JSON)")
    parser.add_argument("--module", default="brn_tmr_reg")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    with open(args.ast) as handle:
        design = json.load(handle)["design"]
    tops = [m for m in design["members"] if m.get("kind") == "Instance"]
    if len(tops) != 1:
        sys.exit(f"error: {len(tops)} top instances in {args.ast}")

    found = []
    walk(tops[0], [], args.module, found)
    if not found:
        sys.exit(f"error: no instance of {args.module} in {args.ast}")

    with open(args.output, "w") as handle:
        handle.write("instance\twidth\n")
        for name, width in found:
            handle.write(f"{name}\t{width}\n")
    print(f"{len(found)} instances of {args.module}, {sum(w for _, w in found)} bits")


if __name__ == "__main__":
    main()
