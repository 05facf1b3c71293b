# =============================================================================
# test_dport.py : builds and runs the data port unit testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402

SOURCES = ["rtl/lockstep/tks_ls_pkg.sv", "rtl/lockstep/tks_ls_dport.sv"]

# Every flop and port starts random, so the assertions are switched on only
# once the reset has been seen. The wrapper is written into the build folder.
WRAPPER = """
module tks_ls_dport_unit
  import tks_ls_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH     = 12,
    parameter int unsigned MAX_OUTSTANDING = 4,
    parameter int unsigned MEM_WINDOWS     = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             hold_i,
    input  logic                             flag_i,
    input  logic                             flush_i,
    input  mem_window_t [MEM_WINDOWS-1:0]    mem_windows_i,
    input  data_req_t                        lead_data_i,
    output logic                             lead_data_ready_o,
    output rsp_t                             lead_data_rsp_o,
    input  logic                             data_equal_i,
    input  logic                             retire_equal_i,
    input  retire_t                          retire_i,
    output logic                             sys_data_req_valid_o,
    input  logic                             sys_data_req_ready_i,
    output logic        [AddrW-1:0]          sys_data_req_addr_o,
    output logic                             sys_data_req_write_o,
    output logic        [BeW-1:0]            sys_data_req_be_o,
    output logic        [DataW-1:0]          sys_data_req_wdata_o,
    input  logic                             sys_data_rsp_valid_i,
    input  logic        [DataW-1:0]          sys_data_rsp_rdata_i,
    input  logic                             sys_data_rsp_error_i,
    output logic                             idle_o,
    output logic                             stray_o,
    output logic                             parity_error_o,
    output logic                             fatal_queue_o,
    output logic                             fatal_device_read_o,
    output logic                             bus_error_o,
    output logic        [AddrW-1:0]          bus_error_addr_o
);
  tks_ls_dport #(
      .QUEUE_DEPTH    (QUEUE_DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .MEM_WINDOWS    (MEM_WINDOWS)
  ) u_dport (.*);

  initial $assertoff;
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      $asserton;
    end
  end
endmodule
"""


def wrapper_source():
    path = tks_sim.BUILD_ROOT / "lockstep_dport_unit.sv"
    path.parent.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != WRAPPER:
        path.write_text(WRAPPER)
    return str(path)

# QUEUE_DEPTH, MAX_OUTSTANDING and MEM_WINDOWS of each build, with the skew
# the testbench gives the compare results. The corners are the shipped ones.
BUILDS = {
    "default": (12, 4, 4, 2),
    "small": (4, 1, 1, 1),
    "large": (16, 8, 8, 4),
}

SEEDS = [1, 2, 3]


def run_build(build, monkeypatch, testcase=None, seed=1, cycles=None):
    queue_depth, max_outstanding, mem_windows, skew = BUILDS[build]
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    monkeypatch.setenv("TKS_DPORT_QUEUE_DEPTH", str(queue_depth))
    monkeypatch.setenv("TKS_DPORT_MAX_OUTSTANDING", str(max_outstanding))
    monkeypatch.setenv("TKS_DPORT_MEM_WINDOWS", str(mem_windows))
    monkeypatch.setenv("TKS_DPORT_SKEW", str(skew))
    monkeypatch.setenv("TKS_DPORT_SEED", str(seed))
    if cycles is not None:
        monkeypatch.setenv("TKS_DPORT_CYCLES", str(cycles))
    test_dir = tks_sim.BUILD_ROOT / f"lockstep_dport_{build}" / f"run_{testcase or 'all'}_{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    tks_sim.run(
        toplevel="tks_ls_dport_unit",
        sources=[str(tks_sim.SRC_ROOT / source) for source in SOURCES] + [wrapper_source()],
        test_module="tb_dport",
        build_name=f"lockstep_dport_{build}",
        parameters={
            "QUEUE_DEPTH": queue_depth,
            "MAX_OUTSTANDING": max_outstanding,
            "MEM_WINDOWS": mem_windows,
        },
        testcase=testcase,
        seed=seed,
        test_dir=test_dir,
    )


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_dport_unit(build, monkeypatch):
    run_build(build, monkeypatch)


@pytest.mark.parametrize("seed", SEEDS[1:])
@pytest.mark.parametrize("build", sorted(BUILDS))
def test_dport_random_seeds(build, seed, monkeypatch):
    run_build(build, monkeypatch, testcase="test_random_traffic", seed=seed)
