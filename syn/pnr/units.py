#!/usr/bin/env python3
import json
import os
import subprocess
import sys
import tempfile

root, table = sys.argv[1:3]


def find(node, kind):
    if isinstance(node, dict):
        if node.get("kind") == kind:
            yield node
        for value in node.values():
            yield from find(value, kind)
    elif isinstance(node, list):
        for value in node:
            yield from find(value, kind)


def instances(node, bodies, path, parent=""):
    if isinstance(node, dict):
        kind = node.get("kind")
        if kind == "Instance":
            # A body shared by equal instances is given once and then by address
            body = node["body"]
            if not isinstance(body, dict):
                body = bodies[int(body.split()[0])]
            name = path + node["name"]
            yield name, parent, body, node["connections"]
            yield from instances(body["members"], bodies, name + ".", name)
            return
        if kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                yield from instances(node["members"], bodies, path, parent)
            return
        if kind == "GenerateBlockArray":
            return
        for value in node.values():
            yield from instances(value, bodies, path, parent)
    elif isinstance(node, list):
        for value in node:
            yield from instances(value, bodies, path, parent)


def units(file_list, coherent):
    sources = [os.path.join(root, line.strip()) for line in open(os.path.join(root, "rtl", file_list))
               if line.strip() and not line.startswith("+")]
    with tempfile.TemporaryDirectory() as folder:
        dump = os.path.join(folder, "ast.json")
        subprocess.run(["slang", "-q", "-I", os.path.join(root, "rtl"), "--top", "gsl_top",
                        "-G", "LAYOUT=1", "-G", f"COHERENT={coherent}", *sources,
                        "--ast-json", dump, "--ast-json-scope", "gsl_top"], check=True)
        top = json.load(open(dump))
    bodies = {body["addr"]: body for body in find(top, "InstanceBody")}
    ports = {}
    for name, parent, body, connections in instances(top["body"]["members"], bodies, ""):
        params = [f"{member['name']} {member['value']}" for member in body["members"]
                  if member.get("kind") == "Parameter" and not member["isLocal"]]
        ports[name] = {"In": {}, "Out": {}}
        for member in body["members"]:
            if member.get("kind") == "Port" and member["direction"] in ports[name]:
                ports[name][member["direction"]][int(member["internalSymbol"].split()[0])] = member["name"]
        outer = ports.get(parent, {"In": {}, "Out": {}})
        feeds = [connection["port"]["name"] for connection in connections
                 if connection["port"]["direction"] == "In"
                 and symbol(connection.get("expr"), True) in outer["In"]]
        drives = [outer["Out"][symbol(connection.get("expr"), False)] for connection in connections
                  if connection["port"]["direction"] == "Out"
                  and symbol(connection.get("expr"), False) in outer["Out"]]
        yield name, body["name"], params, feeds, drives


def symbol(expr, selects):
    # The net of a port connection, whole or, for an input, a part of it
    if expr and expr["kind"] == "Assignment":
        expr = expr["left"]
    while selects and expr and expr["kind"] in ("ElementSelect", "RangeSelect"):
        expr = expr["value"]
    if expr and expr["kind"] == "NamedValue":
        return int(expr["symbol"].split()[0])
    return None


# Every instance of the memory build by its path (u_xfr_tx.u_row0), and the
# coherent build's own units. Instances inside generate loops are left out.
# The feeds of an instance are its inputs taken straight from an input of its
# parent, and its drives the outputs of its parent that it drives whole.
lines = []
memory = list(units("gsl_mem.f", 0))
names = {unit[0] for unit in memory}
coherent = [unit for unit in units("gsl_coh.f", 1) if unit[0] not in names and "." not in unit[0]]
for name, module, params, feeds, drives in memory + coherent:
    lines.append(f"gsl_module_{name} := {module}")
    lines.append(f"gsl_params_{name} := {' '.join(params)}")
    lines.append(f"gsl_feeds_{name} := {' '.join(feeds)}")
    lines.append(f"gsl_drives_{name} := {' '.join(drives)}")

# Written whole, because units laid out side by side read it at any time
handle, path = tempfile.mkstemp(dir=os.path.dirname(os.path.abspath(table)))
with os.fdopen(handle, "w") as file:
    file.write("\n".join(lines) + "\n")
os.replace(path, table)
