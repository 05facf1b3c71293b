# =============================================================================
# tks_sim.py : Verilator build and run helper for cocotb tests
# =============================================================================

import fcntl
import hashlib
import os
import shutil
import subprocess
import sys
from importlib import metadata
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "scripts"))

import filelist  # noqa: E402

# Mutation runs point this at a patched copy of the sources
SRC_ROOT = Path(os.environ.get("TKS_SRC_ROOT", REPO))
BUILD_ROOT = Path(os.environ.get("TKS_BUILD", REPO / "build"))

# C++ optimization of the model and of the Verilator runtime. The model is
# not built at -O0, which compiles faster but simulates over three times slower.
OPT_MODEL = os.environ.get("TKS_OPT_MODEL", "-O1")
OPT_RUNTIME = "-Os"


def read_filelist(name):
    """Sources of a file list, named relative to the repository, with -f lists followed."""
    sources, _ = filelist.read(name, SRC_ROOT)
    return [str(SRC_ROOT / source) for source in sources]


def read_incdirs(name):
    """Include folders of a file list and of the lists it names."""
    _, incdirs = filelist.read(name, SRC_ROOT)
    return [str(SRC_ROOT / folder) for folder in incdirs]


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

def fingerprint(toplevel, sources, includes, parameters, build_args):
    """Hash of everything a build depends on, kept in build.ok."""
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                             check=True).stdout
    for item in (version, metadata.version("cocotb"), toplevel, OPT_MODEL, OPT_RUNTIME, *build_args,
                 *(f"{name}={value}" for name, value in sorted(parameters.items()))):
        digest.update(item.encode() + b"\0")
    files = [Path(source) for source in sources]
    for folder in includes:
        files += sorted(path for path in Path(folder).iterdir() if path.is_file())
    for path in files:
        digest.update(str(path).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def build(runner, toplevel, sources, parameters, build_args, build_dir, includes=()):
    """Verilate and compile unless build.ok holds the same fingerprint."""
    includes = list(dict.fromkeys([str(SRC_ROOT / "rtl" / "common"), *includes]))
    stamp = fingerprint(toplevel, sources, includes, parameters, build_args)
    done = build_dir / "build.ok"
    if done.exists() and done.read_text() == stamp and (build_dir / toplevel).exists():
        done.touch()
        return

    # The runner's make call takes variables from MAKEFLAGS and the object
    # cache from the environment, so both are set for the build only.
    saved = {name: os.environ.get(name) for name in ("MAKEFLAGS", "OBJCACHE", "CCACHE_DIR")}
    os.environ["MAKEFLAGS"] = f"OPT_FAST={OPT_MODEL} OPT_SLOW=-O0 OPT_GLOBAL={OPT_RUNTIME}"
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(BUILD_ROOT / "ccache"))
    done.unlink(missing_ok=True)
    try:
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=build_dir,
            timescale=("1ps", "1ps"),
        )
    finally:
        for name, value in saved.items():
            if value is None:
                os.environ.pop(name, None)
            else:
                os.environ[name] = value
    done.write_text(stamp)


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

def run(toplevel, sources, test_module, build_name, parameters=None,
        testcase=None, seed=12345, test_dir=None, extra_args=(), includes=()):
    """Build once per build_name and run the cocotb module; fail on any failed test."""
    parameters = parameters or {}
    build_dir = BUILD_ROOT / build_name
    coverage = os.environ.get("TKS_COVERAGE") == "1"
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Werror-USERERROR",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
        *extra_args,
    ]
    # Toggle points are left out because no report reads them, and they
    # double the size of the model.
    if coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    runner = get_runner("verilator")
    build_dir.mkdir(parents=True, exist_ok=True)

    # Parallel test processes share one build per configuration
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        build(runner, toplevel, sources, parameters, build_args, build_dir, includes)

    # The language is named because a runner that skipped its build cannot
    # infer it from the sources.
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        parameters=parameters,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=test_dir or build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed & 0x7fffffff or 1}"],
        extra_env={"PYTHONPATH": os.pathsep.join(
            [str(REPO / "dv"), str(REPO / "dv" / "tests"), os.environ.get("PYTHONPATH", "")])},
        results_xml=str(Path(test_dir or build_dir) / f"results_{test_module}.xml"),
        log_file=str(Path(test_dir or build_dir) / f"{test_module}.log"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"
