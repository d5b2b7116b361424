"""Consistency of the C register header with the package, the register RTL and the interface guide."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "hd_regs.h"
PACKAGE = ROOT / "rtl" / "hd_pkg.sv"
GUIDE = ROOT / "doc" / "interface.rst"
REGS_RTL = sorted((ROOT / "rtl").glob("hd_regs*.sv"))
BUILD = ROOT / "build" / "regs_header"

REG_AT_BODY = "((base) + HD_REG_STRIDE * (index))"

# Field tables that serve several registers, keyed by the registers in their heading
SHARED_PREFIX = {
    ("IRQ_STATUS", "IRQ_ENABLE"): "IRQ",
    ("STEP_WHITEN", "STEP_CMA", "STEP_SAG", "STEP_DD", "STEP_TRACK"): "STEP",
    ("ACQ_CENTER0", "ACQ_CENTER1"): "ACQ_CENTER",
    ("ACQ_STEP_GEAR0", "ACQ_STEP_GEAR1"): "ACQ_STEP_GEAR",
}

# Registers whose reset value differs between the builds
BUILD_DEPENDENT = ("BUILD", "EQ_CTRL", "ACQ_CENTER0", "ACQ_CENTER1")


def log(message):
    print(f"[header] {message}", flush=True)


# Parsers

def parse_number(text):
    """Return the value of a SystemVerilog or C literal, or None."""
    text = text.strip()
    sized = re.fullmatch(r"\d+'([hdb])([0-9A-Fa-f_]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(1)]
        return int(sized.group(2).replace("_", ""), base)
    plain = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)[uU]?", text)
    if plain:
        return int(plain.group(1), 0)
    return None


def parse_header():
    """Return {name: value} of the header; fail on any line that is not understood."""
    defines = {}
    problems = []
    in_comment = False
    lines = HEADER.read_text().splitlines()
    guard = None
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if in_comment:
            in_comment = "*/" not in line
            continue
        if not line:
            continue
        if line.startswith("/*"):
            in_comment = "*/" not in line
            continue
        match = re.fullmatch(r"#ifndef (\w+)", line)
        if match and guard is None:
            guard = match.group(1)
            continue
        if line == f"#define {guard}" or re.fullmatch(rf"#endif\s*/\*\s*{guard}\s*\*/", line or ""):
            continue
        match = re.fullmatch(r"#define HD_REG_AT\(base, index\)\s+(.+)", line)
        if match:
            if match.group(1).strip() != REG_AT_BODY:
                problems.append(f"line {number}: unexpected HD_REG_AT body {match.group(1)!r}")
            defines["HD_REG_AT"] = REG_AT_BODY
            continue
        match = re.fullmatch(r"#define (HD_\w+)\s+(\S+)", line)
        if match:
            value = parse_number(match.group(2))
            if value is None or not match.group(2).endswith("u"):
                problems.append(f"line {number}: cannot parse value of {match.group(1)}")
            elif match.group(1) in defines:
                problems.append(f"line {number}: {match.group(1)} defined twice")
            else:
                defines[match.group(1)] = value
            continue
        problems.append(f"line {number}: cannot parse {raw!r}")
    if guard != "HD_REGS_H":
        problems.append(f"include guard is {guard!r}, expected HD_REGS_H")
    return defines, problems


def parse_package():
    """Return ({name: value} of numeric localparams, {name: raw text} of the others)."""
    text = re.sub(r"//[^\n]*", "", PACKAGE.read_text())
    numeric = {}
    other = {}
    pattern = r"localparam\s+(?:logic\s*\[[^\]]*\]|int|bit|order_t)\s+(\w+)\s*=\s*([^;]+);"
    for name, value in re.findall(pattern, text):
        parsed = parse_number(value)
        if parsed is None:
            other[name] = value.strip()
        else:
            numeric[name] = parsed
    return numeric, other


def parse_rtl_fields():
    """Return {name: lsb} of the field position localparams of the register RTL."""
    fields = {}
    for path in REGS_RTL:
        for name, value in re.findall(r"localparam\s+int\s+(\w+_(?:LSB|STRIDE))\s*=\s*(\d+)\s*;",
                                      path.read_text()):
            fields[name] = int(value)
    return fields


def simple_tables(lines):
    """Yield (heading, section text, rows) for every simple table of an RST document."""
    heading = None
    section_start = 0
    index = 0
    border = re.compile(r"^=+( +=+)+\s*$")
    while index < len(lines):
        line = lines[index]
        if (index + 1 < len(lines) and line.strip() and re.fullmatch(r"[-~=]{3,}", lines[index + 1].strip())
                and len(lines[index + 1].strip()) >= len(line.strip()) and not border.match(line)):
            heading = line.strip()
            section_start = index
            index += 2
            continue
        if border.match(line):
            spans = [(m.start(), m.end()) for m in re.finditer(r"=+", line)]
            borders = [index]
            cursor = index + 1
            while cursor < len(lines) and len(borders) < 3:
                if border.match(lines[cursor]):
                    borders.append(cursor)
                cursor += 1
            rows = []
            for body in lines[borders[1] + 1:borders[2]]:
                cells = []
                for column, (start, end) in enumerate(spans):
                    stop = len(body) if column == len(spans) - 1 else spans[column + 1][0]
                    cells.append(body[start:stop].strip())
                if not any(cells):
                    continue
                if cells[0] == "" and rows:
                    for column, cell in enumerate(cells):
                        if cell:
                            rows[-1][column] = (rows[-1][column] + " " + cell).strip()
                else:
                    rows.append(cells)
            header = [lines[borders[0] + 1][start:].split("  ")[0].strip() for start, _ in spans]
            section = "\n".join(lines[section_start:borders[2]])
            yield heading, header, section, rows
            index = borders[2] + 1
            continue
        index += 1


def parse_guide():
    """Return (summary rows, field tables, section texts) of the interface guide."""
    lines = GUIDE.read_text().splitlines()
    summary = None
    fields = []
    for heading, header, section, rows in simple_tables(lines):
        if header[:2] == ["Offset", "Register"]:
            summary = rows
        elif header[:2] == ["Bits", "Field"]:
            fields.append((heading, section, rows))
    return summary, fields, lines


def field_prefix(heading):
    """Return (header prefix, [(register, offset or None)]) of a field table heading."""
    names = tuple(re.findall(r"\b([A-Z][A-Z0-9_]*[A-Z0-9])\b", heading))
    offsets = dict(re.findall(r"\b([A-Z][A-Z0-9_]*[A-Z0-9]) \((0x[0-9A-F]+)[ )+]", heading))
    span = re.search(r"\((0x[0-9A-F]+) to (0x[0-9A-F]+)\)", heading)
    registers = [(name, offsets.get(name)) for name in names]
    if span:
        registers[0] = (names[0], span.group(1))
        registers[-1] = (names[-1], span.group(2))
    if len(names) == 1:
        return names[0], registers
    if names in SHARED_PREFIX:
        return SHARED_PREFIX[names], registers
    raise AssertionError(f"cannot map the field table heading {heading!r} to header names")


def bit_range(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise AssertionError(f"cannot parse bit range {text!r}")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) is not None else high
    return low, high - low + 1


# Fixtures

@pytest.fixture(scope="module")
def header():
    log(f"parsing {HEADER.relative_to(ROOT)}")
    defines, problems = parse_header()
    assert not problems, "header lines not understood:\n" + "\n".join(problems)
    log(f"{len(defines)} definitions")
    return defines


@pytest.fixture(scope="module")
def package():
    log(f"parsing {PACKAGE.relative_to(ROOT)}")
    numeric, other = parse_package()
    assert numeric, "no localparam found in the package"
    return numeric, other


@pytest.fixture(scope="module")
def guide():
    log(f"parsing {GUIDE.relative_to(ROOT)}")
    summary, fields, lines = parse_guide()
    assert summary, "register map table not found in the guide"
    assert fields, "no field table found in the guide"
    log(f"{len(summary)} register map rows, {len(fields)} field tables")
    return summary, fields, lines


# Tests

def test_header_parses():
    defines, problems = parse_header()
    for problem in problems:
        log(problem)
    assert not problems
    assert defines


def test_offsets_match_package(header, package):
    numeric, _ = package
    offsets = {name[4:]: value for name, value in numeric.items() if name.startswith("REG_")}
    assert len(offsets) > 50, "too few register offsets parsed from the package"
    log(f"checking {len(offsets)} register offsets")
    for name, value in offsets.items():
        assert f"HD_REG_{name}" in header, f"HD_REG_{name} missing from the header"
        assert header[f"HD_REG_{name}"] == value, f"offset of {name}"
    extra = [n for n in header if n.startswith("HD_REG_") and n[7:] not in offsets
             and n not in ("HD_REG_AT", "HD_REG_STRIDE")]
    assert not extra, f"header offsets unknown to the package: {extra}"
    assert header["HD_REG_STRIDE"] == 4


def test_identity_and_sizes(header, package):
    numeric, other = package
    log("checking ID, sizes and reset length")
    assert header["HD_ID_VALUE"] == numeric["ID_VALUE"]
    assert header["HD_NSAT"] == numeric["NSAT"]
    assert header["HD_NIRQ"] == numeric["NIRQ"]
    assert header["HD_SRST_CYCLES"] == numeric["SRST_CYCLES"]
    match = re.fullmatch(r"BUILD_SMALL \? (\d+) : (\d+)", other.get("NTAPS", ""))
    assert match, f"cannot parse NTAPS {other.get('NTAPS')!r}"
    assert header["HD_NTAPS_SMALL"] == int(match.group(1))
    assert header["HD_NTAPS_LARGE"] == int(match.group(2))


def test_bits_match_package(header, package):
    numeric, _ = package
    groups = [("CTRL_", "HD_CTRL_", "_LSB"), ("IRQ_", "HD_IRQ_", "_LSB"),
              ("SAT_", "HD_SAT_", ""), ("OVF_", "HD_OVF_", ""), ("ORDER_", "HD_ORDER_", "")]
    for prefix, header_prefix, suffix in groups:
        names = [n for n in numeric if n.startswith(prefix) and n != "ORDER_W"]
        assert names, f"no {prefix}* constants in the package"
        log(f"checking {len(names)} {prefix}* constants")
        for name in names:
            header_name = header_prefix + name[len(prefix):] + suffix
            assert header_name in header, f"{header_name} missing from the header"
            assert header[header_name] == numeric[name], f"{header_name} differs from {name}"
            mask = header_name[:-4] + "_MASK" if suffix else None
            if mask:
                assert header[mask] == 1 << numeric[name], f"{mask}"
    for path in ("HH", "HV", "VH", "VV"):
        assert header[f"HD_PATH_{path}"] == numeric[f"SAT_TAP_{path}"] - numeric["SAT_TAP_HH"]


def test_masks_are_contiguous(header):
    masks = [n for n in header if n.endswith("_MASK") and not n.startswith("HD_REG_")]
    log(f"checking {len(masks)} masks against their LSB")
    for name in masks:
        mask = header[name]
        lsb_name = name[:-5] + "_LSB"
        assert lsb_name in header, f"{lsb_name} missing for {name}"
        lsb = header[lsb_name]
        assert mask != 0 and (mask >> lsb) & 1, f"{name} does not start at {lsb_name}"
        shifted = mask >> lsb
        assert shifted & (shifted + 1) == 0, f"{name} is not contiguous"
    orphans = [n for n in header if n.endswith("_LSB") and n[:-4] + "_MASK" not in header]
    assert not orphans, f"LSB without mask: {orphans}"


def test_fields_match_guide(header, guide):
    _, fields, _ = guide
    checked = set()
    for heading, _, rows in fields:
        prefix, _ = field_prefix(heading)
        for row in rows:
            low, width = bit_range(row[0])
            name = f"HD_{prefix}_{row[1]}"
            assert f"{name}_LSB" in header, f"{name}_LSB missing (field table {heading!r})"
            assert header[f"{name}_LSB"] == low, f"{name}_LSB"
            assert header[f"{name}_MASK"] == ((1 << width) - 1) << low, f"{name}_MASK"
            checked.add(f"{name}_LSB")
    log(f"checked {len(checked)} fields against the guide")
    unexplained = [n for n in header if n.endswith("_LSB") and n not in checked
                   and not n.startswith("HD_CTRL_")]
    assert not unexplained, f"header fields without a field table in the guide: {unexplained}"


def test_fields_match_rtl(header):
    fields = parse_rtl_fields()
    assert len(fields) > 40, "too few field positions parsed from the register RTL"
    log(f"checking {len(fields)} field positions of the register RTL")
    for name, value in fields.items():
        assert f"HD_{name}" in header, f"HD_{name} missing from the header"
        assert header[f"HD_{name}"] == value, f"HD_{name} differs from the RTL"


def test_offsets_match_guide(header, guide):
    summary, fields, _ = guide
    seen = set()
    for row in summary:
        offset = int(row[0], 16)
        match = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\[(\w)\])?", row[1])
        assert match, f"cannot parse register {row[1]!r}"
        name, index = match.groups()
        base = header.get(f"HD_REG_{name}")
        assert base is not None, f"HD_REG_{name} missing"
        if index is not None and index.isdigit():
            assert base + 4 * int(index) == offset, f"offset of {row[1]}"
        else:
            assert base == offset, f"offset of {row[1]}"
        seen.add(name)
    for heading, _, _ in fields:
        _, registers = field_prefix(heading)
        for name, offset in registers:
            if offset:
                assert header[f"HD_REG_{name}"] == int(offset, 16), f"heading offset of {name}"
    missing = [n for n in header if n.startswith("HD_REG_") and n[7:] not in seen
               and n not in ("HD_REG_AT", "HD_REG_STRIDE")]
    assert not missing, f"registers missing from the register map table: {missing}"
    log(f"checked {len(summary)} register map rows")


def test_resets_match_guide(header, guide):
    summary, fields, lines = guide
    sections = {}
    for heading, section, _ in fields:
        for name, _ in field_prefix(heading)[1]:
            sections[name] = section
    used = set()
    for row in summary:
        reset = row[4]
        if reset == "--":
            continue
        value = int(reset, 16)
        match = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\[(\w)\])?", row[1])
        name, index = match.groups()
        if name == "ID":
            key = "HD_ID_VALUE"
        elif name in BUILD_DEPENDENT:
            key = f"HD_{name}_RESET_LARGE"
            small = f"HD_{name}_RESET_SMALL"
            assert f"0x{header[small]:08X}" in sections[name], f"{small} not stated in the guide"
            used.add(small)
        elif index is not None and index.isdigit():
            key = f"HD_{name}_RESET_{index}"
        else:
            key = f"HD_{name}_RESET"
        assert key in header, f"{key} missing from the header"
        assert header[key] == value, f"{key} differs from the guide"
        used.add(key)
    unused = [n for n in header if "_RESET" in n and n not in used]
    assert not unused, f"header reset values not in the guide: {unused}"
    log(f"checked {len(used)} reset values")


def test_header_compiles(header):
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler found"
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / "header_check.c"
    source.write_text(
        '#include <stdio.h>\n#include "hd_regs.h"\n'
        "int main(void) {\n"
        '  printf("%x %x %x\\n", HD_REG_AT(HD_REG_SAT_COUNT, HD_OVF_OUT_V),\n'
        "         HD_REG_AT(HD_REG_LLR_SCALE, HD_ORDER_4096), HD_ID_VALUE);\n"
        "  return 0;\n}\n")
    binary = BUILD / "header_check"
    log(f"compiling with {compiler} -std=c99 -pedantic")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                    "-I", str(HEADER.parent), str(source), "-o", str(binary)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.split()
    assert [int(v, 16) for v in output] == [
        header["HD_REG_SAT_COUNT"] + 4 * header["HD_OVF_OUT_V"],
        header["HD_REG_LLR_SCALE"] + 4 * header["HD_ORDER_4096"],
        header["HD_ID_VALUE"]]
