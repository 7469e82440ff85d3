#!/usr/bin/env python3
# ============================================================================
# check_params.py : unit parameters against their instances in the top
# ============================================================================

import argparse
import json
import sys


def bodies(node, found):
    if isinstance(node, dict):
        body = node.get("body")
        if node.get("kind") == "Instance" and isinstance(body, dict):
            found[f'{body["addr"]} {body["name"]}'] = body
        for value in node.values():
            bodies(value, found)
    elif isinstance(node, list):
        for value in node:
            bodies(value, found)


def instances(members, path, found, result):
    for member in members:
        kind = member.get("kind")
        if kind == "Instance":
            body = member["body"]
            if isinstance(body, str):
                body = found[body]
            name = f"{path}{member['name']}"
            result.append((name, body))
            instances(body.get("members", []), f"{name}.", found, result)
        elif kind in ("GenerateBlockArray", "InstanceArray"):
            blocks = [block for block in member["members"] if block.get("kind") in ("GenerateBlock", "Instance")]
            for index, block in enumerate(blocks):
                label = f"{path}{member['name']}[{index}]"
                if block.get("kind") == "Instance":
                    instances([dict(block, name="")], label, found, result)
                else:
                    instances(block.get("members", []), f"{label}.", found, result)
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            instances(member.get("members", []), f"{path}{member['name']}.", found, result)


def parameters(body):
    return {member["name"]: member["value"] for member in body["members"]
            if member.get("kind") == "Parameter" and not member.get("isLocal")}


def top_body(dump):
    with open(dump) as file:
        design = json.load(file)["design"]
    found = {}
    bodies(design, found)
    tops = [member for member in design["members"] if member.get("kind") == "Instance"]
    return tops[0]["body"], found


def plain(value):
    return value.split("'d")[-1] if value else "nothing"


def shown(values):
    return " ".join(f"{name}={plain(value)}" for name, value in values.items())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--unit", nargs=3, action="append", required=True, metavar=("NAME", "TOP", "DUMP"))
    args = parser.parse_args()

    design, found = top_body(args.design)
    placed = []
    instances(design["members"], "", found, placed)

    failures = 0
    for name, top, dump in args.unit:
        alone = parameters(top_body(dump)[0])
        copies = [(path, parameters(body)) for path, body in placed if body["name"] == top]
        problems = []
        if not copies:
            problems.append(f"no instance of {top} in {design['name']}")
        for path, values in copies:
            for parameter in sorted(set(values) | set(alone)):
                if parameter.endswith("_INDEX"):
                    continue
                if values.get(parameter) != alone.get(parameter):
                    problems.append(f"{path} takes {parameter}={plain(values.get(parameter))}, "
                                    f"the unit is built with {plain(alone.get(parameter))}")
        same = [path for path, values in copies if values == alone]
        if copies and not same and not problems:
            problems.append(f"no instance takes the unit's index ({shown(alone)})")

        if problems:
            failures += 1
            for problem in problems:
                print(f"FAIL   {args.build} {name} ({top}): {problem}")
        else:
            print(f"PASS   {args.build} {name} ({top}) {shown(alone)}, as {same[0]} "
                  f"({len(copies)} in {design['name']})")

    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
