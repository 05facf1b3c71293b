# =============================================================================
# scu_seq.py : configure, lock, arm, kick and recover sequences
# =============================================================================

import os
import re
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.scu import regs_model as model  # noqa: E402
from safety_apb import ApbDriver, EdgeCounter, resolve  # noqa: E402
from tb_env import REG, Tb  # noqa: E402

CRC_POLL_LIMIT = 64

# Window used unless a test sets its own: wide open, so ordinary traffic needs no kick
QUIET_REFERENCE = {
    "PRESCALE": 255,
    "WDG_OPEN": 0,
    "WDG_CLOSE": model.WDG_CLOSE_MAX,
    "ESC_DELAY": 4,
    "RST_PULSE": 2,
}


def build_options():
    """Build options from the build folder name (top_w18_d1_c1_e1) around the run."""
    names = [os.environ.get("TKS_TOP_BUILD", "")]
    names += [Path.cwd().name] + [parent.name for parent in Path.cwd().parents]
    for name in names:
        match = re.fullmatch(r"top_w(\d+)_d(\d)_c(\d)_e(\d)", name)
        if match:
            width, diverse, chal, enc1 = (int(group) for group in match.groups())
            return model.BuildOptions(width, diverse, chal, enc1)
    raise RuntimeError(f"cannot tell the build options from {Path.cwd()}")


def pins_high(dut):
    return resolve(dut.brake_en_o) == 3 and resolve(dut.chain_en_o) == 3


class AccessError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Session
# -----------------------------------------------------------------------------

class Scu:
    """Top-level session: harness, exact APB driver and register model."""

    def __init__(self, dut, options=None, ref_period_ps=None, ref_phase_ps=700):
        self.dut = dut
        self.options = options or build_options()
        kwargs = {"ref_phase_ps": ref_phase_ps}
        if ref_period_ps:
            kwargs["ref_period_ps"] = ref_period_ps
        self.tb = Tb(dut, **kwargs)
        self.regs = model.RegisterModel(REG, self.options)
        self.offsets = self.regs.offsets
        self.ref_edges = None
        self.apb = None
        self.loopback = None

    # Power-on
    async def power_on(self):
        """Both resets from power-on, then feedback loopback and edge counting."""
        await self.tb.reset()
        self.ref_edges = EdgeCounter(self.dut.clk_ref_i)
        self.apb = ApbDriver(self.dut, self.ref_edges)
        self.start_loopback()
        self.regs.reset_system()
        self.regs.reset_reference()
        await RisingEdge(self.dut.clk_sys_i)

    def start_loopback(self):
        """Drive each readback input from its pin, as a healthy driver does."""
        if self.loopback is None:
            dut = self.dut
            self.loopback = [cocotb.start_soon(self._follow(dut.brake_en_o, dut.brake_fb_i)),
                             cocotb.start_soon(self._follow(dut.chain_en_o, dut.chain_fb_i))]

    def stop_loopback(self):
        for task in self.loopback or []:
            task.cancel()
        self.loopback = None

    async def _follow(self, pin, readback):
        while True:
            readback.value = resolve(pin)
            await pin.value_change

    # Register access by name
    def offset(self, name):
        return self.offsets[name]

    async def read(self, name, expect_error=False):
        result = await self.apb.read(self.offset(name))
        if result.error != expect_error:
            raise AccessError(f"read {name}: PSLVERR {int(result.error)}, "
                              f"expected {int(expect_error)}")
        return result.data

    async def write(self, name, value, expect_error=False):
        """Write by name, with the unlock first when the register is protected."""
        reg = self.regs.by_offset[self.offset(name)]
        if reg.protected:
            await self.write_raw("KEY", REG["UNLOCK_KEY"])
        return await self.write_raw(name, value, expect_error)

    async def write_raw(self, name, value, expect_error=False):
        offset = self.offset(name)
        predicted = self.regs.write(offset, value)
        result = await self.apb.write(offset, value)
        if result.error != expect_error:
            raise AccessError(f"write {name} = 0x{value & 0xFFFFFFFF:08x}: PSLVERR "
                              f"{int(result.error)}, expected {int(expect_error)}")
        if name not in ("SWTRIP", "KICK", "ARM", "RECOVER") and predicted.error != result.error:
            raise AccessError(f"write {name}: model predicts PSLVERR {int(predicted.error)}")
        return result

    async def check_write(self, name, value, strobe=0xF, unlock=None):
        """Write with the unlock the register needs and compare PSLVERR with the model."""
        reg = self.regs.by_offset[self.offset(name)]
        if reg.protected if unlock is None else unlock:
            await self.write_raw("KEY", REG["UNLOCK_KEY"])
        offset = self.offset(name)
        predicted = self.regs.write(offset, value, strobe)
        result = await self.apb.write(offset, value, strobe)
        if result.error != predicted.error:
            raise AccessError(f"write {name} = 0x{value & 0xFFFFFFFF:08x} strobe {strobe:x}: "
                              f"PSLVERR {int(result.error)}, model {int(predicted.error)}")
        return result

    async def check_read(self, name):
        """Read and compare with the model where the value is static."""
        offset = self.offset(name)
        predicted = self.regs.read(offset)
        result = await self.apb.read(offset)
        if result.error != predicted.error:
            raise AccessError(f"read {name}: PSLVERR {int(result.error)}, model "
                              f"{int(predicted.error)}")
        if predicted.data is not None and result.data != predicted.data:
            raise AccessError(f"read {name}: 0x{result.data:08x}, model 0x{predicted.data:08x}")
        return result.data

    # Configuration
    async def configure(self, system=None, reference=None):
        """Program configuration words by name; unnamed words keep reset values."""
        for name, value in (system or {}).items():
            await self.write(name, value)

        # write the window edge that keeps WDG_OPEN <= WDG_CLOSE at every step
        reference = dict(reference or {})
        if "WDG_OPEN" in reference and "WDG_CLOSE" in reference:
            close_first = reference["WDG_CLOSE"] >= self.regs.value("WDG_OPEN")
            first, second = ("WDG_CLOSE", "WDG_OPEN") if close_first else ("WDG_OPEN", "WDG_CLOSE")
            reference = {first: reference.pop(first), second: reference.pop(second), **reference}
        for name, value in reference.items():
            await self.write(name, value)

    async def lock_system(self):
        await self.write("CRC_REF", self.regs.system_crc())
        await self.write("LOCK", 0xF)

    async def lock_reference(self):
        """Lock the reference bank and return the clk_ref edge that starts the watchdog."""
        await self.write("REF_CRC_REF", self.regs.reference_crc())
        result = await self.write("REF_LOCK", 0xF)
        return result.perform_edge

    async def wait_crc_good(self):
        good = REG["CRC_STATUS_GOOD"] | REG["CRC_STATUS_VALID"]
        for name in ("CRC_STATUS", "REF_CRC_STATUS"):
            for _ in range(CRC_POLL_LIMIT):
                if (await self.read(name)) & good == good:
                    break
            else:
                raise AssertionError(f"{name} never read VALID and GOOD")
        value = await self.read("CRC_VALUE")
        assert value == self.regs.system_crc(), \
            f"CRC_VALUE 0x{value:08x}, zlib 0x{self.regs.system_crc():08x}"
        value = await self.read("REF_CRC_VALUE")
        assert value == self.regs.reference_crc(), \
            f"REF_CRC_VALUE 0x{value:08x}, zlib 0x{self.regs.reference_crc():08x}"

    async def wait_crc_valid(self):
        valid = REG["CRC_STATUS_VALID"]
        for name in ("CRC_STATUS", "REF_CRC_STATUS"):
            for _ in range(CRC_POLL_LIMIT):
                if (await self.read(name)) & valid:
                    break
            else:
                raise AssertionError(f"{name} never read VALID")

    async def enable_encoders(self):
        mask = 0x3 if self.options.has_enc1 else 0x1
        await self.write("ENC_CTRL", mask)
        return mask

    async def preset_positions(self, pos_a=0, pos_b=0):
        await self.write("PRESET_A", pos_a)
        command = REG["MOTION_CMD_PRESET_A"]
        if self.options.has_channel_b:
            await self.write("PRESET_B", pos_b)
            command |= REG["MOTION_CMD_PRESET_B"]
        await self.write("MOTION_CMD", command)

    async def lock_all(self):
        """Lock both banks, wait for both CRC passes and clear both records.

        The records are cleared because each clock meter sees a missing edge while the
        other domain is held in reset, so power-on leaves a cause behind."""
        await self.lock_system()
        start = await self.lock_reference()
        await self.wait_crc_good()
        await self.clear_causes()
        return start

    # Arming and commands
    async def arm(self, expect_error=False):
        await self.write("KEY", REG["UNLOCK_KEY"])
        offset = self.offset("ARM")
        result = await self.apb.write(offset, REG["ARM_KEY"])
        if result.error != expect_error:
            raise AccessError(f"ARM PSLVERR {int(result.error)}, expected {int(expect_error)}; "
                              + await self.describe())
        return result

    async def describe(self):
        """Status words for a failure message."""
        words = []
        for name in ("STATUS", "ESC_STATUS", "CAUSE", "REF_CAUSE", "CRC_STATUS",
                     "REF_CRC_STATUS", "ERR"):
            result = await self.apb.read(self.offset(name))
            words.append(f"{name} 0x{result.data:x}" + (" (refused)" if result.error else ""))
        return ", ".join(words)

    async def energize(self):
        await self.write("CMD", REG["CMD_BRAKE"] | REG["CMD_CHAIN"])

    async def wait_pins_high(self, cycles=16):
        for _ in range(cycles):
            if pins_high(self.dut):
                return
            await RisingEdge(self.dut.clk_sys_i)
        raise AssertionError("pins did not energize after ARM and CMD")

    async def escalation_state(self):
        return (await self.read("ESC_STATUS")) & 0x7

    async def bring_up(self, system=None, reference=None, energize=True, preset=True,
                       settle_cycles=0):
        """Configure, lock with CRC, preset, ARM and energize. Returns the watchdog start edge.

        With settle_cycles the records are cleared again after that wait, for monitor
        limits that can trip on the first partial interval."""
        reference = dict(QUIET_REFERENCE, **(reference or {}))
        system = dict(system or {})
        system.setdefault("ENC_CTRL", 0x3 if self.options.has_enc1 else 0x1)
        await self.configure(system, reference)
        start = await self.lock_all()
        if settle_cycles:
            await self.sys_cycles(settle_cycles)
            await self.clear_causes()
        if preset:
            await self.preset_positions()
        await self.arm()
        if energize:
            await self.energize()
            await self.wait_pins_high()
        return start

    # Kicks
    async def current_token(self):
        """Token of the current window from CHALLENGE, SEQUENCE and SNAPSHOT."""
        if not self.options.has_chal_resp:
            return REG["FIXED_KICK_KEY"]
        challenge = await self.read("CHALLENGE")
        sequence = await self.read("SEQUENCE")
        snapshot = await self.read("SNAPSHOT")
        return model.token(challenge, sequence, snapshot)

    async def kick(self, expect_error=False):
        value = await self.current_token()
        return await self.write_raw("KICK", value, expect_error=expect_error)

    # Recovery
    async def clear_causes(self):
        for name in ("CAUSE", "REF_CAUSE"):
            await self.write_raw(name, 0xFFFFFFFF)

    async def recover(self, expect_error=False):
        """Clear both records and run the two-write recovery sequence."""
        await self.clear_causes()
        await self.write_raw("RECOVER", REG["RECOVER_KEY1"])
        return await self.write_raw("RECOVER", REG["RECOVER_KEY2"], expect_error=expect_error)

    # Resets
    async def system_reset(self, hold_cycles=4):
        """Pulse rst_sys_ni alone and return in the first cycle out of reset."""
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.rst_sys_ni.value = 0
        await ClockCycles(dut.clk_sys_i, hold_cycles)
        dut.rst_sys_ni.value = 1
        await ClockCycles(dut.clk_sys_i, 2)
        self.regs.reset_system()

    async def reference_reset(self, hold_cycles=4):
        """Pulse rst_ref_ni alone and wait until the system side sees it end."""
        dut = self.dut
        dut.rst_ref_ni.value = 0
        await ClockCycles(dut.clk_ref_i, hold_cycles)
        dut.rst_ref_ni.value = 1
        await self.wait_reference_out_of_reset()

    async def wait_reference_out_of_reset(self):
        """Wait two clk_ref cycles, then until STATUS.REF_RESET reads zero."""
        dut = self.dut
        await ClockCycles(dut.clk_ref_i, 2)
        self.regs.reset_reference()
        for _ in range(64):
            await RisingEdge(dut.clk_sys_i)
            status = (await self.apb.read(self.offset("STATUS"))).data
            if not status & REG["STATUS_REF_RESET"]:
                return
        raise AssertionError("STATUS.REF_RESET stuck after the reference reset")

    async def power_cycle(self):
        """Both resets together, without restarting the clocks."""
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.rst_sys_ni.value = 0
        dut.rst_ref_ni.value = 0
        await ClockCycles(dut.clk_ref_i, 4)
        dut.rst_ref_ni.value = 1
        await ClockCycles(dut.clk_ref_i, 3)
        await ClockCycles(dut.clk_sys_i, 4)
        dut.rst_sys_ni.value = 1
        await ClockCycles(dut.clk_sys_i, 4)
        self.regs.reset_system()
        self.regs.reset_reference()

    def quiet_apb_master(self):
        """Stop the idle cocotbext-apb loop, which wakes Python on every clk_sys edge."""
        task = getattr(self.tb.apb, "_run_coroutine_obj", None)
        if task is not None and not task.done():
            task.cancel()

    # Waiting
    async def sys_cycles(self, count):
        await ClockCycles(self.dut.clk_sys_i, count)

    async def ref_cycles(self, count):
        await ClockCycles(self.dut.clk_ref_i, count)

    async def wait_ps(self, time_ps):
        await Timer(time_ps, unit="ps")
