# =============================================================================
# conftest.py : pytest collection of the atan2 unit tests
# =============================================================================

# The cocotb module runs inside the simulator, started by test_run_atan2.
collect_ignore = ["test_atan2_unit.py"]
