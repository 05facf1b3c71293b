# =============================================================================
# tb_ls_mutants.py : lockstep checks added for surviving mutants
# =============================================================================

import cocotb

from ls_check_bench import reference, start_bench
from ls_check_script import pad as script_pad, read, write
from model.lockstep import checker_model as cm
from model.lockstep.core import DATA_BASE

WIDE = {"fetch_depth": 8, "data_depth": 4, "rob_depth": 12}
LEAD = 0
FLIP_BIT = 33   # write data bit 1


def pad(count, index=24):
    return script_pad(count, index, 0x700)


def check_state(bench, ops):
    expected = reference(bench, ops)
    if bench.sys_events != expected.events:
        bench.error(f"system events {bench.sys_events}, fault-free {expected.events}")
    for core in (bench.lead, bench.trail):
        if core.arch != expected.state:
            bench.error(f"{core.name} final state differs from the fault-free run")
    bench.check()


class RequestLog:
    """First valid cycle and taken cycle of every lead data request."""

    def __init__(self, bench):
        self.requests = []
        self.open = None
        bench.hooks_sample.append(self.sample)

    def sample(self, bench, sample):
        out, core_in = sample.lead_out, sample.lead_in
        if not out.data_req_valid or sample.reset:
            self.open = None
            return
        if self.open is None:
            self.open = {"addr": out.data_req_addr, "write": out.data_req_write,
                         "first": sample.cycle, "taken": None}
            self.requests.append(self.open)
        if core_in.data_req_ready:
            self.open["taken"] = sample.cycle
            self.open = None

    def find(self, addr):
        return next((request for request in self.requests if request["addr"] == addr), None)


# -----------------------------------------------------------------------------
# INJECT on the request right after a taken one
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_inject_request_after_taken_request(dut):
    """INJECT armed while a data request waits flips the next request, presented back to back.

    Two memory reads held by a stalled system bus fill the request stage, so
    the write W1 waits. INJECT is armed during the wait, which W1 keeps
    unflipped because a flip starts only at the first valid cycle. W2 follows
    W1 in the next cycle and is the first request presented while armed, so
    its difference must be flagged SKEW + 1 cycles after its first cycle."""
    first_write = DATA_BASE + 0x48
    second_write = DATA_BASE + 0x4C
    ops = (pad(30) + [read(DATA_BASE + 0x40, 20), read(DATA_BASE + 0x44, 21),
                      write(first_write, 0x1111), write(second_write, 0x2222)] + pad(20))
    stall = {"on": True}
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                              data_ready=lambda cycle: int(not stall["on"]))
    log = RequestLog(bench)
    await bench.until(bench.running, 400, "restart")

    def first_write_waits():
        sample = bench.samples[-1]
        out = sample.lead_out
        return (out.data_req_valid and out.data_req_addr == first_write
                and not sample.lead_in.data_req_ready)

    await bench.until(first_write_waits, 600, "W1 waiting for the request stage")
    bench.expect_groups = 1 << cm.DATA
    await bench.write_checked(cm.INJECT, 1 | LEAD << 1 | cm.DATA << 2 | FLIP_BIT << 8)
    if not first_write_waits():
        bench.error("W1 was taken before INJECT was armed")
    stall["on"] = False

    await bench.until(lambda: bench.rollbacks, 600, "rollback by INJECT")
    bench.model.inject_applied()
    flag = bench.rollbacks[0].flush - 1
    first, second = log.find(first_write), log.find(second_write)
    if first is None or second is None or first["taken"] is None:
        bench.error(f"writes not seen at the lead port: W1 {first}, W2 {second}")
    elif second["first"] != first["taken"] + 1:
        bench.error(f"W2 first presented at {second['first']}, not right after W1 was taken "
                    f"at {first['taken']}")
    else:
        expected = second["first"] + bench.config.skew + 1
        cocotb.log.info(f"W1 taken {first['taken']}, W2 first {second['first']}, flag {flag}")
        if flag != expected:
            bench.error(f"flag in cycle {flag}, the flip of W2 (first cycle {second['first']}) "
                        f"is flagged in {expected}")
    await bench.read_checked(cm.MISMATCH_GROUP)
    await bench.until(lambda: bench.done(), 6000, "script end")
    await bench.cycles(20)
    await bench.read_checked(cm.INJECT)
    await bench.read_checked(cm.COUNT_ROLLBACK)
    check_state(bench, ops)
