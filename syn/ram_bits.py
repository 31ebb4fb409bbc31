#!/usr/bin/env python3
# =============================================================================
# ram_bits.py : RAM wrapper bits against their macro bits
# =============================================================================
import json
import sys

WRAPPERS = ("fzo_ram_sp", "fzo_ram_1r1w")


def value(parameters, name):
    text = str(parameters[name].get("value", ""))
    if "'d" not in text:
        raise ValueError(f"parameter {name} reads {text!r}, not a number")
    return int(text.split("'d")[1])


def main():
    design = json.load(sys.stdin)

    # Bodies shared by identical instances appear once, named by address
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[node["addr"]] = node
            for child in node.values():
                collect(child)
        elif isinstance(node, list):
            for child in node:
                collect(child)

    collect(design)

    rams = []

    def walk(node, path):
        if isinstance(node, list):
            for child in node:
                walk(child, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")

        if kind == "Instance" and node.get("body") is not None:
            body = node["body"]
            if isinstance(body, str):
                body = bodies[int(body.split()[0])]
            here = path + [node["name"]]
            if body.get("name") in WRAPPERS:
                rams.append((".".join(here), body))
            else:
                walk(body.get("members", []), here)
            return

        if kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                name = node.get("name", "")
                walk(node.get("members", []), path + ([name] if name else []))
            return

        if kind == "GenerateBlockArray":
            name = node.get("name", "")
            for child in node.get("members", []):
                if isinstance(child, dict) and child.get("kind") == "GenerateBlock":
                    if not child.get("isUninstantiated"):
                        index = child.get("constructIndex", 0)
                        walk(child.get("members", []), path + [f"{name}[{index}]"])
            return

        for child in node.values():
            if isinstance(child, (dict, list)):
                walk(child, path)

    walk(design, [])

    # Only instances whose macro branch is elaborated
    total_used = total_macros = total_bits = 0
    for path, body in rams:
        members = body.get("members", [])
        macro = [m for m in members
                 if m.get("kind") == "GenerateBlock" and m.get("name") == "g_macro"
                 and not m.get("isUninstantiated")]
        if not macro:
            continue
        p = {m["name"]: m for m in members if m.get("kind") == "Parameter"}
        p = {name: value(p, name) for name in
             ("DEPTH", "WIDTH", "TILES_DEEP", "TILES_WIDE", "MACRO_DEPTH", "MACRO_WIDTH")}
        used = p["DEPTH"] * p["WIDTH"]
        tiles = p["TILES_DEEP"] * p["TILES_WIDE"]
        bits = tiles * p["MACRO_DEPTH"] * p["MACRO_WIDTH"]
        total_used += used
        total_macros += tiles
        total_bits += bits
        print(f"{path} {body['name']} {p['DEPTH']}x{p['WIDTH']} "
              f"{tiles}x{p['MACRO_DEPTH']}x{p['MACRO_WIDTH']} {round(100 * used / bits)}%")

    print(f"total {total_macros} macros {total_used} used {total_bits} available")


if __name__ == "__main__":
    main()
