# =============================================================================
# tb_gls_scu.py : supervisor gate-level arm, trip and recovery test
# =============================================================================

import json

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly
from cocotb.utils import get_sim_time

import encoder_stim as stim
from gls_watch import SUMMARY
from model.scu import regs_model as model
from model.scu import sample_model as sm
from safety_probe import LATENCY_RESULTS, LatencyProbe, PinWatch, report_latency
from scu_seq import pins_high
from tb_env import REG
from tb_sample import SampleBench, open_window, pair

# Outputs that must be known from the end of reset on
KNOWN_OUTPUTS = ("brake_en_o", "chain_en_o", "nmi_o", "sys_rst_req_o", "pready_o", "pslverr_o",
                 "enc0_ready_o", "enc1_ready_o")
# Outputs that are low at every clk_sys edge once rst_sys_ni has fallen
DRIVER_OUTPUTS = ("brake_en_o", "chain_en_o")

# Short escalation and a wide-open window, so that no kick is due during the run.
# ESC_DELAY still leaves room for a recovery in stage one, which takes about
# 25 reference cycles of bridged writes.
REFERENCE = {
    "PRESCALE": 0,
    "WDG_OPEN": 0,
    "WDG_CLOSE": model.WDG_CLOSE_MAX,
    "ESC_DELAY": 64,
    "RST_PULSE": 2,
}
ZONE_HALF = 1000
PINS_ENERGIZED = 0xFF
SPEED = 150.0
SAMPLES = 48

# Trip budgets in clk_sys cycles, from the latency table of the specification
DOOR_BUDGET = 6
SYSTEM_WRITE_BUDGET = 4
SAMPLE_BUDGET = 45


# -----------------------------------------------------------------------------
# Unknown output watch
# -----------------------------------------------------------------------------

class KnownOutputs:
    """Checks the outputs for X and Z at every clk_sys edge once reset is over."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = [(name, getattr(dut, name)) for name in KNOWN_OUTPUTS]
        self.strict = False
        self.edges = 0
        self.checks = 0
        self.last_unknown = {}
        self.unknown = []
        self.energized_in_reset = []
        self.reset_seen = False
        self.start_edge = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.dut.clk_sys_i
        while True:
            await clock.value_change
            await ReadOnly()
            if clock.value == 1:
                self.edges += 1
            # rst_sys_ni clears the driver registers without a clock
            if self.dut.rst_sys_ni.value == 0:
                self.reset_seen = True
            for name, handle in self.handles:
                value = handle.value
                if self.reset_seen and not self.strict and name in DRIVER_OUTPUTS \
                        and str(value) != "00":
                    self.energized_in_reset.append((get_sim_time("ps"), name, str(value)))
                if value.is_resolvable:
                    continue
                self.last_unknown[name] = get_sim_time("ps")
                if self.strict:
                    self.unknown.append((get_sim_time("ps"), name, str(value)))
            if self.strict:
                self.checks += 1
                if self.unknown:
                    time, name, value = self.unknown[0]
                    raise AssertionError(f"{name} reads {value} at {time} ps, after reset")

    def leave_reset(self):
        """Start the strict check; every output must already be known."""
        assert not self.energized_in_reset, \
            f"driver outputs not low during reset, first {self.energized_in_reset[0]}"
        still_unknown = [name for name, handle in self.handles if not handle.value.is_resolvable]
        assert not still_unknown, f"unknown after reset: {', '.join(still_unknown)}"
        self.strict = True
        self.start_edge = self.edges

    def stop(self):
        self.task.cancel()
        assert not self.unknown, f"{len(self.unknown)} unknown output samples, first " \
            f"{self.unknown[0]}"


# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------

async def escalation_state(scu):
    return (await scu.read("ESC_STATUS")) & 0x7


async def wait_state(scu, state, limit=32):
    for _ in range(limit):
        current = await escalation_state(scu)
        if current == state:
            return
    raise AssertionError(f"escalation state {model.STATE_NAMES.get(current, current)}, "
                         f"expected {model.STATE_NAMES[state]}")


async def arm(bench):
    """ARM from SAFE with both records clear."""
    scu = bench.scu
    await bench.clear_records()
    await scu.arm()
    assert await escalation_state(scu) == model.ARMED, "ARM accepted but state is not ARMED"


async def rearm(bench):
    """ARM again after a recovery; CMD still holds both drivers on."""
    await arm(bench)
    await bench.scu.wait_pins_high(64)


async def recover(bench):
    """Both records cleared, the two RECOVER writes, NMI acknowledged."""
    scu = bench.scu
    await bench.clear_causes()
    await scu.recover()
    assert await escalation_state(scu) == model.SAFE, "recovery did not return to SAFE"
    await scu.write_raw("NMI", 1)
    await scu.sys_cycles(4)
    assert int(bench.dut.nmi_o.value) == 0, "nmi_o still high after the NMI write"


async def check_stage_one(bench, software=0):
    """STAGE1, NMI, and a system record of the model's causes plus any software trip."""
    scu = bench.scu
    await wait_state(scu, model.STAGE1)
    await scu.sys_cycles(8)
    assert int(bench.dut.nmi_o.value) == 1, "nmi_o low in stage one"
    record = await scu.read("CAUSE")
    expected = bench.model.causes | software
    assert record == expected, f"CAUSE 0x{record:04x}, expected 0x{expected:04x}"


async def check_window(scu, sequence, challenge):
    observed = (await scu.read("SEQUENCE"), await scu.read("CHALLENGE"))
    assert observed == (sequence, challenge), \
        f"SEQUENCE, CHALLENGE 0x{observed[0]:x}, 0x{observed[1]:08x}, " \
        f"expected 0x{sequence:x}, 0x{challenge:08x}"


def still_samples(bench, angle, count, radius=stim.DEFAULT_RADIUS):
    return stim.vectors(np.full(count, float(angle)), bench.width, radius=radius)


def streams(bench, sin, cos):
    return {0: (sin, cos), 1: (sin, cos)}


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_gate_level_arm_trip_recover(dut):
    outputs = KnownOutputs(dut)
    bench = SampleBench(dut)
    await bench.start()
    scu = bench.scu
    scu.quiet_apb_master()
    outputs.leave_reset()
    summary = {"reset_known_ps": dict(outputs.last_unknown)}

    # identity, and a protected write without the key
    for name in ("ID", "HWCFG", "REF_ID"):
        await scu.check_read(name)
    await scu.check_write("CMD", 1, unlock=False)
    assert await scu.read("ERR") == REG["ERR_KEY_ERR"], "KEY_ERR not set"
    await scu.write_raw("ERR", REG["ERR_KEY_ERR"])
    await scu.check_read("CMD")

    # configure, preset, lock and arm
    await bench.configure(pair(open_window(amp_min=0x4000, invalid_limit=4)),
                          sm.MotionConfig(xc_tol=64, zone_half=ZONE_HALF))
    sin, cos = still_samples(bench, 0.0, 8)
    await bench.play(streams(bench, sin, cos))
    await bench.preset(0, 0)
    await scu.configure(reference=REFERENCE)
    await scu.lock_all()
    await arm(bench)
    await scu.energize()
    await scu.wait_pins_high()
    bench.model.advance(bench.cycle)
    await bench.check("armed at standstill")
    assert await scu.read("PIN_STATUS") == PINS_ENERGIZED, "PIN_STATUS with the pins energized"

    # one valid kick in the first window
    first = model.lfsr_next(1)
    await check_window(scu, 1, first)
    result = await scu.kick()
    assert not result.error, "valid kick refused"
    await check_window(scu, 2, model.lfsr_next(first))

    # both encoders turning, with equal gaps
    speeds = stim.constant(SAMPLES, SPEED)
    sin, cos = stim.rotation(bench.width, speeds)
    gaps = stim.random_gaps(SAMPLES, 0.3, 3, seed=7)
    await bench.play(streams(bench, sin, cos), gaps={0: gaps, 1: gaps})
    await bench.check("both encoders turning")
    assert pins_high(dut), "pins dropped while turning"
    position = bench.model.channels[0].position
    assert abs(position) > ZONE_HALF, f"position {position} still inside the door zone"
    angle = stim.track(speeds)[-1]

    # trip on the door contact outside the zone, recover in stage one
    bench.watch_pins()
    edge = await bench.set_door(True)
    low = await bench.wait_pins_low()
    assert bench.model.causes == sm.DOOR_ZONE, "model saw no door-zone condition alone"
    report_latency("door open outside the zone", low - edge, DOOR_BUDGET)
    await check_stage_one(bench)
    await bench.check("door-zone trip")
    await bench.set_door(False)
    await scu.sys_cycles(4)
    await recover(bench)
    await rearm(bench)

    # software trip, left to run into stage two and HALTED. The testbench does
    # not act on sys_rst_req_o, so the system domain stays up throughout.
    watch = PinWatch(dut)
    probe = LatencyProbe(dut)
    result = await scu.write_raw("SWTRIP", 1)
    await probe.wait()
    report_latency("software trip", probe.latency(result.access_time), SYSTEM_WRITE_BUDGET)
    await check_stage_one(bench, REG["CAUSE_SW_TRIP"])
    assert await scu.read("PIN_STATUS") == 0, "PIN_STATUS after the software trip"
    timer = await scu.apb.read(scu.offset("ESC_TIMER"))
    assert not timer.error and timer.data > 0, "ESC_TIMER not running in stage one"
    entry = timer.perform_edge - 1 - timer.data
    delay = model.stage_two_offset(REFERENCE["PRESCALE"], REFERENCE["ESC_DELAY"])
    pulse = model.reset_pulse_cycles(REFERENCE["PRESCALE"], REFERENCE["RST_PULSE"])
    edges = scu.ref_edges
    await edges.wait_for(entry + delay + pulse + 3)
    rises, falls = watch.request.rises(), watch.request.falls()
    watch.stop()
    assert len(rises) == 1 and len(falls) == 1, f"sys_rst_req_o rose {rises}, fell {falls}"
    rise_edge, fall_edge = edges.index_at(rises[0]), edges.index_at(falls[0])
    assert edges.time_of(rise_edge) == rises[0], "sys_rst_req_o rose between clk_ref edges"
    assert rise_edge - entry == delay, f"stage two {rise_edge - entry} ref cycles after entry, " \
        f"expected {delay}"
    assert fall_edge - rise_edge == pulse, f"reset request {fall_edge - rise_edge} ref cycles, " \
        f"expected {pulse}"
    assert await escalation_state(scu) == model.HALTED, "not HALTED after the reset pulse"
    summary["stage_two"] = {"delay": rise_edge - entry, "pulse": fall_edge - rise_edge}
    await recover(bench)
    await rearm(bench)

    # amplitude fault on encoder 0 at standstill, recover in stage one
    good = still_samples(bench, angle, 16)
    weak = still_samples(bench, angle, 8, radius=0.2)
    sin0 = np.concatenate([good[0], weak[0]])
    cos0 = np.concatenate([good[1], weak[1]])
    sin1, cos1 = still_samples(bench, angle, len(sin0))
    bench.watch_pins()
    before = len(bench.model.events)
    await bench.play({0: (sin0, cos0), 1: (sin1, cos1)})
    event = bench.model.first_event(sm.ENC0_AMP)
    assert event is not None, "model saw no amplitude condition"
    assert all(not bits & ~sm.ENC0_AMP for cycle, bits in bench.model.events[before:]
               if cycle <= event), "another cause came first in the model"
    assert bench.low_edge is not None, "pins still energized after the amplitude fault"
    report_latency("amplitude fault sample", bench.low_edge - event, SAMPLE_BUDGET)
    await check_stage_one(bench)
    await bench.check("amplitude trip")

    sin, cos = still_samples(bench, angle, 8)
    await bench.play(streams(bench, sin, cos))
    await bench.preset(0, 0)
    await recover(bench)
    await rearm(bench)
    await bench.check("recovered")

    # a second valid kick after the trips
    result = await scu.kick()
    assert not result.error, "valid kick refused after recovery"
    assert pins_high(dut) and await escalation_state(scu) == model.ARMED

    outputs.stop()
    summary.update({
        "cycles": outputs.edges,
        "cycles_after_reset": outputs.edges - outputs.start_edge,
        "clk_ref_cycles": edges.count,
        "checked_edges": outputs.checks,
        "unknown_after_reset": len(outputs.unknown),
        "sim_time_ps": get_sim_time("ps"),
        "latency": {name: cycles for name, cycles, _ in LATENCY_RESULTS},
    })
    with open(SUMMARY, "w") as record:
        json.dump(summary, record, indent=2)
    dut._log.info("gate-level run: %s", summary)
