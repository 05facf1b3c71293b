# =============================================================================
# tb_gls_foc.py : foc gate-level run through both modes and a trip
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, Timer
from cocotbext.apb import ApbBus, ApbMaster

from foc_env import CAUSES, CLEAR_KEY, HALF_PS, RUN_STATE, FocEnv
from gls_watch import OutputWatch, write_summary
from tb_foc_budget import next_trigger
from tb_foc_modes import MODES, ModeBench
from tb_foc_regs import software_trip, wait_state

SEED = 0x0F0C
TRIGGERS_PER_MODE = 5
SETTLE_CYCLES = 200
FINAL_REGISTERS = ("STATUS", "TRIP", "EVENTS", "COUNT_UPDATES", "COUNT_LATE", "COUNT_DROPPED")

# Outputs that must be known from the end of reset on
CONTROL_OUTPUTS = ("pwm_high_o", "pwm_low_o", "adc_trig_o", "irq_o", "state_o", "pready_o",
                   "pslverr_o")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class GateLevelEnv(FocEnv):
    """FocEnv with rst_ni low from time zero and the APB inputs idle."""

    async def start(self, reset_cycles=4):
        # Every netlist flop starts from X and the resets are asynchronous,
        # so rst_ni is driven low before any other input or clock edge.
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                     "pprot_i"):
            getattr(dut, name).value = 0
        self._idle_inputs()
        bus = ApbBus(
            dut, None,
            signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                     "pwdata": "pwdata_i", "pready": "pready_o", "prdata": "prdata_o"},
            optional_signals={"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i"},
        )
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=4000)
        self.apb.disable_logging()
        self.apb.log.setLevel("WARNING")

        await Timer(HALF_PS, unit="ps")
        self._start_clock()
        await Timer(1, unit="ps")
        self.gates.start()
        self.state.start()
        self.irq.start()
        self.adc.start()
        if reset_cycles > 1:
            await ClockCycles(dut.clk_i, reset_cycles - 1)
        await self.release_reset()


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_gate_level_modes_and_trip(dut):
    """DUTY and then CURRENT updates answered by the ADC, a software trip and its clear."""
    env = GateLevelEnv(dut, seed=SEED)
    watch = OutputWatch(dut, CONTROL_OUTPUTS)
    await env.start()
    watch.check_known()

    # Updates in DUTY mode, then in CURRENT mode
    bench = ModeBench(env)
    await bench.start("DUTY")
    checker = bench.checker
    checked = {mode: 0 for mode in MODES}
    done = 0
    for section, mode in enumerate(("DUTY", "CURRENT")):
        for step in range(TRIGGERS_PER_MODE):
            trigger = await next_trigger(env)
            sets = bench.answered()
            while done < len(sets) and sets[done].cycle < trigger:
                result, effective = bench.expected(sets[done])
                done += 1
            if done:
                label = f"{mode} update {done - 1}"
                checker.check(effective == MODES[mode], f"{label}: model mode {effective}")
                await bench.check_results(result, label)
                await bench.check_compares(result, label)
                checked[mode] += 1
            if section == 0 and step == TRIGGERS_PER_MODE - 2:
                control = bench.log.at("CTRL", env.cycle + 200)
                control = (control & ~0x6) | (MODES["CURRENT"] << 1)
                await bench.log.write_at("CTRL", control, trigger + 300)
    checker.check(checked["DUTY"] > 0 and checked["CURRENT"] > 0,
                  f"updates checked per mode: {checked}")

    # Software trip and its clear, after the last set has been taken
    await env.wait_cycles(SETTLE_CYCLES)
    await software_trip(env)
    await wait_state(env, RUN_STATE["TRIPPED"], 4)
    causes, first = await env.trip_cause()
    software = CAUSES["SOFTWARE"]
    checker.check(causes == 1 << software and first == software,
                  f"TRIP causes {causes:#x}, first {first} after a software trip")
    checker.check(int(dut.pwm_high_o.value) == 0 and int(dut.pwm_low_o.value) == 0,
                  "a gate is on while TRIPPED in safe state OFF")
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await wait_state(env, RUN_STATE["STOPPED"], 4)
    registers = {name: await env.read_reg(name) for name in FINAL_REGISTERS}
    checker.check(registers["TRIP"] == 0, f"TRIP {registers['TRIP']:#x} after the clear")
    checker.check(registers["COUNT_DROPPED"] == 0 and registers["COUNT_LATE"] == 0,
                  f"sets dropped or late: {registers}")
    await env.wait_cycles(4)
    checker.done()

    watch.stop()
    summary = write_summary(watch, {
        "seed": SEED,
        "updates_checked": checked,
        "triggers": list(env.adc.triggers),
        "sets": [[driven.cycle, driven.kind] for driven in env.adc.sets],
        "accesses": [[str(access.register), int(access.write), access.data, int(access.error),
                      access.cycle] for access in env.accesses],
        "registers": registers,
    })
    dut._log.info("gate-level run: %d cycles, %d after reset, %d edges checked with every "
                  "control output known, updates checked %s, one software trip cleared",
                  summary["cycles"], summary["cycles_after_reset"], watch.checks, checked)
