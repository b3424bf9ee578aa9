"""Parameter points of the RAM wrapper testbench and the harness that holds them."""

import json
import pathlib
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases" / "ram_points.json"
KINDS = ("1r1w", "1rw")

# Mapping thresholds of doc/implementation.rst (flow configuration)
MACRO_MIN_BITS = 4096
SMALL_MACRO_DEPTH = 64
SMALL_MACRO_BITS = 1024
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


def design_points(size):
    """Elaborate afa_top at one size with slang and list its wrapper parameters."""
    build = ROOT / "build"
    build.mkdir(exist_ok=True)
    with tempfile.NamedTemporaryFile(dir=build, prefix="ram_sizes_", suffix=".json") as handle:
        ast = pathlib.Path(handle.name)
    command = ["slang", "--quiet", "--top", "afa_top", "-f", str(ROOT / "rtl" / "afa_top.f"),
               "-G", f"SZ=afa_pkg::SIZE_{size}", "--ast-json", str(ast)]
    subprocess.run(command, check=True, cwd=ROOT)
    tree = json.loads(ast.read_text())
    ast.unlink()

    # Collect each distinct body, later instances of the same body give only its address
    found = set()
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, list):
            stack.extend(node)
            continue
        if not isinstance(node, dict):
            continue
        body = node.get("body")
        if node.get("kind") == "Instance" and isinstance(body, dict) \
                and body.get("name") in ("afa_ram_1r1w", "afa_ram_1rw"):
            values = {member["name"]: member.get("value") for member in body["members"]
                      if member.get("kind") == "Parameter"}
            depth = int(values["DEPTH"].split("'d")[-1])
            width = int(values["WIDTH"].split("'d")[-1])
            found.add((body["name"][len("afa_ram_"):], depth, width))
            continue
        stack.extend(node.values())
    return sorted(found)


def all_points():
    """Listed points first, then every wrapper size of the design at both sizes."""
    points = []
    seen = {}
    for entry in json.loads(CASES.read_text())["points"]:
        key = (entry["kind"], entry["depth"], entry["width"])
        seen[key] = dict(entry, origin=["listed"])
        points.append(seen[key])
    for size in ("SMALL", "FULL"):
        for key in design_points(size):
            if key not in seen:
                seen[key] = {"kind": key[0], "depth": key[1], "width": key[2], "origin": []}
                points.append(seen[key])
            seen[key]["origin"].append(size)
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
            lines += [
                f"  afa_ram_1r1w #(.DEPTH({depth}), .WIDTH({width})) u_point_{index} (",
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
