"""Parameter points of the RAM wrapper testbench and the harness that holds them."""

import json
import pathlib
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases" / "ram_points.json"
KINDS = ("1r1w", "1rw")
COLLISIONS = ("NONE", "WRITE_FIRST", "DISCARD")

# Mapping thresholds of doc/implementation.rst (flow configuration)
MACRO_MIN_BITS = 4096
SMALL_MACRO_DEPTH = 64
SMALL_MACRO_BITS = 1024
SPLIT_DEPTH = 2048
MACROS = {
    "fakeregfile_128x64": (128, 64),
    "fakeram7_256x32": (256, 32),
    "fakeram7_256x256": (256, 256),
    "fakeram7_2048x39": (2048, 39),
}


def address_width(depth):
    return max(1, (depth - 1).bit_length())


def mapping(kind, depth, width):
    """Return (macro, rows, columns) that synthesis should build, or ("flops", 1, 1)."""
    bits = depth * width
    if bits <= MACRO_MIN_BITS and not (depth >= SMALL_MACRO_DEPTH and bits >= SMALL_MACRO_BITS):
        return ("flops", 1, 1)
    if kind == "1r1w":
        macro = "fakeregfile_128x64"
    elif depth >= 2048 and (width <= 64 or depth % 2048 == 0):
        macro = "fakeram7_2048x39"
    elif width > 64:
        macro = "fakeram7_256x256"
    else:
        macro = "fakeram7_256x32"
    macro_depth, macro_width = MACROS[macro]
    return (macro, -(-depth // macro_depth), -(-width // macro_width))


def split(kind, depth, width):
    """Return the depths of the two parts of a split wide 1RW array, or None."""
    bits = depth * width
    if kind != "1rw" or width <= 64 or depth <= SPLIT_DEPTH or depth % SPLIT_DEPTH == 0:
        return None
    if bits <= MACRO_MIN_BITS and not (depth >= SMALL_MACRO_DEPTH and bits >= SMALL_MACRO_BITS):
        return None
    low = (depth // SPLIT_DEPTH) * SPLIT_DEPTH
    return low, depth - low


def expected_macros(kind, depth, width):
    """Return {macro: count} that synthesis should build, empty for flops."""
    parts = split(kind, depth, width)
    if parts:
        counts = {}
        for part in parts:
            for macro, count in expected_macros(kind, part, width).items():
                counts[macro] = counts.get(macro, 0) + count
        return counts
    macro, rows, columns = mapping(kind, depth, width)
    return {} if macro == "flops" else {macro: rows * columns}


def elaborate(arguments):
    """Run slang on arguments and return its AST as JSON."""
    build = ROOT / "build"
    build.mkdir(exist_ok=True)
    with tempfile.NamedTemporaryFile(dir=build, prefix="ram_ast_", suffix=".json") as handle:
        ast = pathlib.Path(handle.name)
    subprocess.run(["slang", "--quiet"] + arguments + ["--ast-json", str(ast)], check=True,
                   cwd=ROOT)
    tree = json.loads(ast.read_text())
    ast.unlink()
    return tree


def instances(tree, repeat=True):
    """Yield (path, module, parameters) for every instance in the AST.

    Without repeat, an instance whose body repeats an earlier one is given but not entered.
    """

    # Later instances of an identical body give only the address of the first
    bodies = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, list):
            stack.extend(node)
        elif isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            stack.extend(node.values())

    stack = [(tree, "")]
    while stack:
        node, path = stack.pop()
        if isinstance(node, list):
            stack.extend((item, path) for item in node)
            continue
        if not isinstance(node, dict):
            continue
        if node.get("kind") == "Instance":
            body = node["body"]
            entered = isinstance(body, dict) or repeat
            if not isinstance(body, dict):
                address, name = str(body).split()
                body = bodies[address]
                assert body["name"] == name, f"body {address} is {body['name']}, not {name}"
            values = {member["name"]: member.get("value") for member in body["members"]
                      if member.get("kind") == "Parameter"}
            path = f"{path}.{node['name']}"
            yield path, body["name"], values
            if entered:
                stack.append((body["members"], path))
            continue
        if node.get("kind") in ("GenerateBlock", "GenerateBlockArray") and node.get("name"):
            path = f"{path}.{node['name']}"
        stack.extend((value, path) for value in node.values())


def parameter(value):
    return int(value.split("'d")[-1])


def design_points(size):
    """Elaborate afa_top at one size and list its wrapper parameters."""
    tree = elaborate(["--top", "afa_top", "-f", str(ROOT / "rtl" / "afa_top.f"),
                      "-G", f"SZ=afa_pkg::SIZE_{size}"])
    found = set()
    for _, module, values in instances(tree, repeat=False):
        if module in ("afa_ram_1r1w", "afa_ram_1rw"):
            collision = values.get("COLLISION", '"NONE"').strip('"')
            found.add((module[len("afa_ram_"):], parameter(values["DEPTH"]),
                       parameter(values["WIDTH"]), collision))
    return sorted(found)


def macro_counts(harness_file, wrappers, macro_models):
    """Elaborate a harness with SYNTHESIS and count the macros under each point."""
    tree = elaborate(["-DSYNTHESIS", "--top", "afa_ram_tb", str(harness_file)]
                     + [str(path) for path in list(wrappers) + list(macro_models)])
    counts = {}
    for path, module, _ in instances(tree):
        if module in MACROS:
            point = int(path.split(".u_point_")[1].split(".")[0])
            counts.setdefault(point, {}).setdefault(module, 0)
            counts[point][module] += 1
    return counts


def all_points():
    """Listed points first, then every wrapper size of the design at each build size."""
    points = []
    seen = {}
    for entry in json.loads(CASES.read_text())["points"]:
        entry = dict(entry, collision=entry.get("collision", "NONE"), origin=["listed"])
        key = (entry["kind"], entry["depth"], entry["width"], entry["collision"])
        seen[key] = entry
        points.append(seen[key])
    for size in ("SMALL", "LAYOUT", "FULL"):
        for key in design_points(size):
            if key not in seen:
                seen[key] = {"kind": key[0], "depth": key[1], "width": key[2],
                             "collision": key[3], "origin": []}
                points.append(seen[key])
            seen[key]["origin"].append(size)
    for point in points:
        assert point["collision"] in COLLISIONS, f"unknown collision rule in {point}"
    for point in points:
        point["mapping"] = list(mapping(point["kind"], point["depth"], point["width"]))
    return points


def harness(points):
    """SystemVerilog of a harness with one wrapper per point, selected by the point input."""
    address_max = max(address_width(point["depth"]) for point in points)
    width_max = max(point["width"] for point in points)
    lines = [
        "// RAM wrapper harness, written by dv/unit/lib/ram_points.py",
        "",
        "module afa_ram_tb (",
        "    input  logic clk,",
        "    input  logic [15:0] point,",
        "    input  logic read,",
        "    input  logic write,",
        "    input  logic enable,",
        f"    input  logic [{address_max - 1}:0] raddr,",
        f"    input  logic [{address_max - 1}:0] waddr,",
        f"    input  logic [{address_max - 1}:0] addr,",
        f"    input  logic [{width_max - 1}:0] wdata,",
        f"    output logic [{width_max - 1}:0] rdata",
        ");",
        "",
    ]
    for index, point in enumerate(points):
        depth, width = point["depth"], point["width"]
        top = address_width(depth) - 1
        selected = f"(point == 16'd{index})"
        lines += [f"  logic [{width - 1}:0] rdata_{index};", ""]
        if point["kind"] == "1r1w":
            rule = point["collision"]
            lines += [
                f"  afa_ram_1r1w #(.DEPTH({depth}), .WIDTH({width}), .COLLISION(\"{rule}\"))"
                f" u_point_{index} (",
                "      .clk  (clk),",
                f"      .read (read && {selected}),",
                f"      .raddr(raddr[{top}:0]),",
                f"      .rdata(rdata_{index}),",
                f"      .write(write && {selected}),",
                f"      .waddr(waddr[{top}:0]),",
                f"      .wdata(wdata[{width - 1}:0])",
                "  );",
                "",
            ]
        else:
            lines += [
                f"  afa_ram_1rw #(.DEPTH({depth}), .WIDTH({width})) u_point_{index} (",
                "      .clk   (clk),",
                f"      .enable(enable && {selected}),",
                "      .write (write),",
                f"      .addr  (addr[{top}:0]),",
                f"      .wdata (wdata[{width - 1}:0]),",
                f"      .rdata (rdata_{index})",
                "  );",
                "",
            ]
    lines += ["  always_comb begin", "    rdata = '0;", "    case (point)"]
    for index in range(len(points)):
        lines.append(f"      16'd{index}: rdata = {width_max}'(rdata_{index});")
    lines += ["      default: rdata = '0;", "    endcase", "  end", "", "endmodule", ""]
    return "\n".join(lines)
