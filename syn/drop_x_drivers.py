#!/usr/bin/env python3
"""Drop the x drivers of a kept hierarchy."""

import json
import sys


LIBRARY_ATTRIBUTES = {"blackbox", "whitebox", "liberty_cell"}


def is_all_x(bits):
    return bool(bits) and all(bit == "x" for bit in bits)


def module_order(modules):
    # Order children before parents
    order = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        state[name] = "done"
        for cell in modules[name]["cells"].values():
            if cell["type"] in modules:
                visit(cell["type"])
        order.append(name)

    for name in modules:
        visit(name)
    return order


def output_ports(module):
    return [
        name
        for name, port in module["ports"].items()
        if port["direction"] in ("output", "inout")
    ]


def main():
    if len(sys.argv) != 3:
        print("usage: drop_x_drivers.py IN.json OUT.json", file=sys.stderr)
        return 2
    with open(sys.argv[1]) as handle:
        design = json.load(handle)

    # Keep only the design modules, the liberty cells stay in Yosys
    modules = {
        name: module
        for name, module in design["modules"].items()
        if not LIBRARY_ATTRIBUTES & module.get("attributes", {}).keys()
    }
    next_bit = 1 + max(
        (
            bit
            for module in modules.values()
            for net in module["netnames"].values()
            for bit in net["bits"]
            if isinstance(bit, int)
        ),
        default=1,
    )
    undriven_ports = {}
    removed = 0
    cut = 0
    tied = 0

    # A module that drives some elements of an interface signal gets the whole signal as an
    # output, the other elements tied to x, so the parent net has one real driver and several
    # x drivers. Work bottom up: remove the x buffers, cut the instance bits that the child
    # leaves undriven, and tie what is still undriven to 0, as setundef would do with the x.
    for name in module_order(modules):
        module = modules[name]
        cells = module["cells"]

        # Remove the x buffers
        for cell_name in [
            cell_name
            for cell_name, cell in cells.items()
            if cell["type"] == "$buf" and is_all_x(cell["connections"]["A"])
        ]:
            del cells[cell_name]
            removed += 1

        # Cut instance outputs that the child leaves undriven
        for cell in cells.values():
            for port, positions in undriven_ports.get(cell["type"], {}).items():
                bits = cell["connections"][port]
                for position in positions:
                    bits[position] = next_bit
                    next_bit += 1
                    cut += 1

        # Collect the driven bits
        driven = set()
        for port in module["ports"].values():
            if port["direction"] in ("input", "inout"):
                driven.update(bit for bit in port["bits"] if isinstance(bit, int))
        for cell_name, cell in cells.items():
            directions = cell.get("port_directions")
            if directions is None:
                raise SystemExit(f"drop_x_drivers: {name}.{cell_name} has no port directions")
            for port, bits in cell["connections"].items():
                if directions[port] in ("output", "inout"):
                    driven.update(bit for bit in bits if isinstance(bit, int))

        # Record output port bits left undriven for the parents
        undriven = {}
        for port in output_ports(module):
            positions = [
                position
                for position, bit in enumerate(module["ports"][port]["bits"])
                if isinstance(bit, int) and bit not in driven
            ]
            if positions:
                undriven[port] = positions
        undriven_ports[name] = undriven

        # Tie every used but undriven bit to 0
        used = set()
        for port in output_ports(module):
            used.update(bit for bit in module["ports"][port]["bits"] if isinstance(bit, int))
        for cell in cells.values():
            for port, bits in cell["connections"].items():
                if cell["port_directions"][port] == "input":
                    used.update(bit for bit in bits if isinstance(bit, int))
        floating = used - driven
        tied += len(floating)

        def tie(bits):
            return ["0" if bit in floating else bit for bit in bits]

        if floating:
            for port in module["ports"].values():
                port["bits"] = tie(port["bits"])
            for cell in cells.values():
                for port in cell["connections"]:
                    cell["connections"][port] = tie(cell["connections"][port])
            for net in module["netnames"].values():
                net["bits"] = tie(net["bits"])

    design["modules"] = modules
    with open(sys.argv[2], "w") as handle:
        json.dump(design, handle)
    print(
        f"drop_x_drivers: {len(modules)} modules, {removed} x buffers removed, "
        f"{cut} instance bits cut, {tied} bits tied to 0"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
