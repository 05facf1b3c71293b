# =============================================================================
# test_rma_dimensioning.py : RMA error budget and quotient range checks
# =============================================================================

import json
import math
import re
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402
from model.scu import atan2_model as model  # noqa: E402

RTL = tks_sim.SRC_ROOT / "rtl" / "scu"
COMMON = tks_sim.SRC_ROOT / "rtl" / "common"
SOURCES = ("tks_rma_pkg.sv", "tks_tblpoly.sv", "tks_delay.sv", "tks_rma_atan2.sv")
ALL_WIDTHS = range(10, 25)
BUDGET_TERMS = ("RecipError", "MulError", "AtanError", "ErrorBound")
BUDGET_CHECK = "ErrorBound < 1.0"
BUDGET_MESSAGE = "error budget is not below one ulp"

# Widths at which R reaches 2^(Fr+1), from the channel datasheet
RECIPROCAL_TWO_WIDTHS = {10, 11, 13, 15, 17, 18, 20, 21, 23, 24}


# -----------------------------------------------------------------------------
# Quotient range
# -----------------------------------------------------------------------------

def reciprocal_sweep(width):
    """Every normalized a with its reciprocal R and the product a * R."""
    params = model.rma_params(width)
    top = 1 << (width - 1)
    an = np.arange(top, 2 * top, dtype=np.int64)
    r = params.reciprocal.evaluate(an - top)
    return params, an, r


@pytest.mark.parametrize("width", ALL_WIDTHS)
def test_quotient_never_above_one(width):
    """z = bn * R is largest at bn = an, and no normalized an lifts it above 1."""
    params, an, r = reciprocal_sweep(width)
    z = (an * r) >> params.recip_fraction
    one = 1 << params.quotient_fraction
    worst = int(np.argmax(z))
    assert z[worst] <= one, f"an {an[worst]} gives z {z[worst]} above {one}"


@pytest.mark.parametrize("width", ALL_WIDTHS)
def test_reciprocal_two_reach(width):
    """R peaks at an = 2^(W-1), reaches 2^(Fr+1) at the datasheet widths, and the corners hit it."""
    params, _, r = reciprocal_sweep(width)
    two = 2 << params.recip_fraction
    assert r[0] == r.max() and r.max() <= two
    assert (r.max() == two) == (width in RECIPROCAL_TWO_WIDTHS)

    if width in model.WIDTHS and width in RECIPROCAL_TWO_WIDTHS:
        x, y = model.corner_pairs(width)
        assert (model.rma_stages(x, y, width)["R"] == two).any()


# -----------------------------------------------------------------------------
# Error budget at elaboration
# -----------------------------------------------------------------------------

def require_tools():
    missing = [tool for tool in ("verilator", "slang") if shutil.which(tool) is None]
    assert not missing, f"tools not found: {', '.join(missing)}"


def source_paths(folder):
    return [str(folder / name) for name in SOURCES]


def elaborate_verilator(folder, width, output):
    tree = output / "verilator.tree.json"
    command = ["verilator", "--json-only", "--top-module", "tks_rma_atan2",
               "--Mdir", str(output / "verilator"), "--json-only-output", str(tree),
               f"-I{folder}", f"-I{COMMON}", f"-GSAMPLE_W={width}",
               f"-GLATENCY={model.cordic_latency(width)}", *source_paths(folder)]
    return subprocess.run(command, capture_output=True, text=True), tree


def elaborate_slang(folder, width, output):
    tree = output / "slang.ast.json"
    command = ["slang", "--quiet", "--top", "tks_rma_atan2", "-I", str(folder), "-I", str(COMMON),
               "-G", f"SAMPLE_W={width}", "-G", f"LATENCY={model.cordic_latency(width)}",
               "--ast-json", str(tree), "--ast-json-scope", "tks_rma_atan2",
               *source_paths(folder)]
    return subprocess.run(command, capture_output=True, text=True), tree


def find_nodes(node, found):
    if isinstance(node, dict):
        found.append(node)
        for value in node.values():
            find_nodes(value, found)
    elif isinstance(node, list):
        for value in node:
            find_nodes(value, found)
    return found


def verilator_terms(tree):
    terms = {}
    for node in find_nodes(json.loads(tree.read_text()), []):
        if node.get("type") == "VAR" and node.get("name") in BUDGET_TERMS:
            values = [child["name"] for child in node.get("valuep", [])
                      if child.get("type") == "CONST"]
            assert len(values) == 1, f"Verilator gives no constant for {node['name']}"
            terms[node["name"]] = float(values[0])
    return terms


def slang_terms(tree):
    terms = {}
    for node in find_nodes(json.loads(tree.read_text()), []):
        if node.get("kind") == "Parameter" and node.get("name") in BUDGET_TERMS:
            terms[node["name"]] = float(node["value"])
    return terms


def reference_terms(width):
    """Independent evaluation of the datasheet budget, with the model's widths."""
    params = model.rma_params(width)
    ulp = 2.0 ** (1 - width)

    def third(func, m):
        q = 1.0 + m * m
        if func == "recip":
            return -1.0 / (m ** 4)
        return (3.0 * m * m - 1.0) / (3.0 * math.pi * q ** 3)

    def second(func, m):
        if func == "recip":
            return 1.0 / m ** 3
        return -m / (math.pi * (1.0 + m * m) ** 2)

    def evaluator(func, table, scale_bits, fraction, origin):
        degree = params.degree
        reach = 2.0 ** (table.offset_bits - 1 - scale_bits) if table.offset_bits else 0.0
        internal = 1.75 + (0.75 if degree == 2 else 0.0)
        coefficient = second if degree == 1 else third
        worst = 0.0
        for index in range(len(table.c0)):
            middle = origin + (index * 2 ** table.offset_bits + table.half) / 2.0 ** scale_bits
            if degree == 0:
                error = 0.5
            else:
                low, high = middle - reach, middle + reach
                peak = max(abs(coefficient(func, low)), abs(coefficient(func, high)))
                if func == "atan" and degree == 1 and low * low < 1 / 3 < high * high:
                    peak = max(peak, abs(coefficient(func, 1 / math.sqrt(3))))
                remainder = peak * reach ** (degree + 1) * 2.0 ** (fraction + table.guard)
                error = 0.5 + (internal + remainder) / 2.0 ** table.guard
            weight = middle + reach if func == "recip" else 1.0
            worst = max(worst, error * weight)
        return worst

    recip = evaluator("recip", params.reciprocal, width, params.recip_fraction, 0.5)
    atan = evaluator("atan", params.arctangent, params.quotient_fraction,
                     params.angle_fraction, 0.0)
    terms = {
        "RecipError": recip * 2.0 ** -params.recip_fraction / math.pi / ulp,
        "MulError": 2.0 ** -params.quotient_fraction / math.pi / ulp,
        "AtanError": atan * 2.0 ** -params.angle_fraction / ulp,
    }
    terms["ErrorBound"] = sum(terms.values()) + 0.5
    return terms


@pytest.mark.parametrize("width", ALL_WIDTHS)
def test_error_budget(width, tmp_path):
    """Both tools elaborate, agree on every budget term and find it below one ulp."""
    require_tools()
    verilator, verilator_tree = elaborate_verilator(RTL, width, tmp_path)
    assert verilator.returncode == 0, verilator.stdout + verilator.stderr
    slang, slang_tree = elaborate_slang(RTL, width, tmp_path)
    assert slang.returncode == 0, slang.stdout + slang.stderr

    from_verilator = verilator_terms(verilator_tree)
    from_slang = slang_terms(slang_tree)
    assert set(from_verilator) == set(BUDGET_TERMS), f"Verilator terms {sorted(from_verilator)}"
    assert set(from_slang) == set(BUDGET_TERMS), f"slang terms {sorted(from_slang)}"
    print(f"W={width} " + " ".join(f"{name} {from_slang[name]:.4f}" for name in BUDGET_TERMS))
    assert from_verilator == from_slang

    reference = reference_terms(width)
    for name in BUDGET_TERMS:
        assert from_slang[name] == pytest.approx(reference[name], rel=1e-9), name
    assert from_slang["ErrorBound"] < 1.0


def test_error_budget_can_fail(tmp_path):
    """A copy with the limit tightened below the W = 18 bound stops both tools."""
    require_tools()
    folder = tmp_path / "rtl"
    folder.mkdir()
    for name in SOURCES:
        shutil.copy(RTL / name, folder / name)
    shutil.copy(COMMON / "tks_assert.svh", folder / "tks_assert.svh")
    top = folder / "tks_rma_atan2.sv"
    text = top.read_text()
    assert text.count(BUDGET_CHECK) == 1, f"{BUDGET_CHECK} not found once in {top.name}"
    top.write_text(text.replace(BUDGET_CHECK, "ErrorBound < 0.85"))

    for elaborate in (elaborate_verilator, elaborate_slang):
        result, _ = elaborate(folder, 18, tmp_path)
        output = result.stdout + result.stderr
        assert result.returncode != 0, f"{elaborate.__name__} passed the tightened limit"
        assert re.search(BUDGET_MESSAGE, output), output
