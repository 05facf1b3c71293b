# =============================================================================
# tb_dport.py : unit testbench of the lockstep data port
# =============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_PS = 3000
MASK32 = 0xFFFF_FFFF

QUEUE_DEPTH = int(os.environ.get("TKS_DPORT_QUEUE_DEPTH", "12"))
MAX_OUTSTANDING = int(os.environ.get("TKS_DPORT_MAX_OUTSTANDING", "4"))
MEM_WINDOWS = int(os.environ.get("TKS_DPORT_MEM_WINDOWS", "4"))
RANDOM_SKEW = int(os.environ.get("TKS_DPORT_SKEW", "2"))
RANDOM_CYCLES = int(os.environ.get("TKS_DPORT_CYCLES", "20000"))

# -----------------------------------------------------------------------------
# Address map of the tests
# -----------------------------------------------------------------------------

# Window 0 covers 256 bytes at MEMORY_BASE and window 1 one word at
# SINGLE_WORD. The windows above are disabled but would cover the device
# words, so a classifier that ignores ENABLE sends device reads out early.
MEMORY_BASE = 0x1000_0000
SINGLE_WORD = 0x2000_0000
DEVICE_BASE = 0x4000_0000

MEMORY_WORDS = [MEMORY_BASE + 4 * k for k in range(4)]
DEVICE_WORDS = [DEVICE_BASE, DEVICE_BASE + 4, MEMORY_BASE + 0x1000]
if MEM_WINDOWS > 1:
    MEMORY_WORDS.append(SINGLE_WORD)
else:
    DEVICE_WORDS.append(SINGLE_WORD)


def window_config():
    windows = [(1, MEMORY_BASE >> 2, 0x3FFF_FFC0), (1, SINGLE_WORD >> 2, 0x3FFF_FFFF)]
    windows += [(0, DEVICE_BASE >> 2, 0x3FFF_FF00)] * 6
    value = 0
    for index, (enable, base, mask) in enumerate(windows[:MEM_WINDOWS]):
        value |= ((enable << 60) | (base << 30) | mask) << (61 * index)
    return value


def is_memory(addr):
    return addr in MEMORY_WORDS


def merge(old, data, be):
    for lane in range(4):
        if (be >> lane) & 1:
            old = (old & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
    return old & MASK32


# -----------------------------------------------------------------------------
# Requests and packed ports
# -----------------------------------------------------------------------------

class Request:
    """One data request of the lead core and what the model knows of it."""

    def __init__(self, ident, write, addr, be, wdata):
        self.ident = ident
        self.write = write
        self.addr = addr
        self.be = be
        self.wdata = wdata if write else 0
        self.memory = is_memory(addr)
        self.queued = write or not self.memory
        self.taken = None
        self.request_equal = False
        self.retire_equal = False
        self.presented = None
        self.accepted = None
        self.dropped = False
        self.expect = None
        self.rsp_cycle = None
        self.rsp_data = 0
        self.rsp_error = 0

    @property
    def payload(self):
        return (self.addr, self.write, self.be, self.wdata)

    @property
    def committed(self):
        return self.write and self.request_equal and self.retire_equal

    @property
    def kind(self):
        return ("M" if self.memory else "D") + ("W" if self.write else "R")

    def __repr__(self):
        return f"{self.kind}#{self.ident}@{self.addr:#x}"


def pack_request(request):
    if request is None:
        return 0
    return ((1 << 69) | (request.write << 68) | (request.be << 64) | (request.wdata << 32)
            | request.addr)


def pack_retire(access, last, next_pc):
    return (1 << 73) | (access << 72) | (last << 71) | (next_pc << 32)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

class Bench:
    """Drives the data port like the rest of the checker and a system bus,
    and checks every cycle against the ordering rules."""

    def __init__(self, dut, seed, skew=RANDOM_SKEW):
        self.dut = dut
        self.rng = random.Random(seed)
        self.skew = skew
        self.now = 0
        self.errors = []
        self.log = dut._log

        # Stimulus knobs, changed by the directed tests
        self.request_rate = 0.5
        self.write_rate = 0.5
        self.memory_rate = 0.7
        self.ready_rate = 0.7
        self.response_delay = (1, 4)
        self.slow_response_rate = 0.05
        self.error_rate = 0.02
        self.flag_rate = 0.0
        self.retire_noise_rate = 0.3
        self.retire_lazy_rate = 0.5
        self.script = deque()
        self.delay_script = deque()
        self.flag_cycles = set()
        self.reset_after_fatal = 20
        self.generate = True
        self.deposits = deque()

        # Recovery steps as seen by the data port
        self.step = "START"
        self.step_cycles = 0

        # Lead core
        self.next_ident = 0
        self.pending = None
        self.retire_queue = deque()

        # Compare results in flight, by delivery cycle
        self.request_pulses = {}
        self.retire_pulses = {}

        # Ordering model
        self.queue = []
        self.reads = []
        self.owed = deque()
        self.released = []
        self.presented = None
        self.outstanding = deque()
        self.taken_log = []

        # System and program-order images
        self.memory = {}
        self.device = {}
        self.order_memory = {}
        self.order_device = {}

        # Observations
        self.stats = {name: 0 for name in (
            "taken", "answers", "writes_issued", "memory_reads", "device_reads", "flushes",
            "fatal_device_read", "bus_errors", "dropped", "orphans", "rbuf_waits", "resets")}
        self.answer_cycles = []
        self.taken_cycles = []

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def fail(self, message):
        text = f"cycle {self.now}: {message}"
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def expect(self, condition, message):
        if not condition:
            self.fail(message)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def new_request(self):
        if self.script:
            write, addr, be, wdata = self.script.popleft()
        else:
            write = self.rng.random() < self.write_rate
            words = MEMORY_WORDS if self.rng.random() < self.memory_rate else DEVICE_WORDS
            addr = self.rng.choice(words)
            be = self.rng.choice([0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC])
            wdata = self.rng.getrandbits(32)
        request = Request(self.next_ident, int(write), addr, be, wdata)
        self.next_ident += 1
        return request

    def signals(self):
        flag = self.step != "RUN"
        flush = self.step in ("FLUSH", "START", "FATAL")
        return int(flag), int(flag), int(flush)

    def drive(self):
        dut = self.dut
        while self.deposits:
            self.deposits.popleft()()
        if self.step == "RUN" and (self.now in self.flag_cycles
                                   or self.rng.random() < self.flag_rate):
            self.step = "FLAG"
            self.step_cycles = 0
        flag, hold, flush = self.signals()
        self.flag, self.hold, self.flush = flag, hold, flush

        # Lead core request, held until taken
        core_running = self.step in ("RUN", "FLAG", "RESTART")
        if self.pending is None and core_running:
            if self.script or (self.generate and self.rng.random() < self.request_rate):
                self.pending = self.new_request()
        dut.lead_data_i.value = pack_request(self.pending)

        # Compare results of the trail core, cancelled by the flag
        request = self.request_pulses.pop(self.now, None)
        dut.data_equal_i.value = int(request is not None and not flag)
        self.request_pulse = request if not flag else None

        retire = self.retire_pulses.pop(self.now, None)
        if retire is None and not flag and self.rng.random() < self.retire_noise_rate:
            # Beats that are not the access-flagged last beat must not count
            access, last = self.rng.choice([(0, 1), (0, 0), (1, 0)])
            dut.retire_equal_i.value = 1
            dut.retire_i.value = pack_retire(access, last, self.rng.getrandbits(32))
            self.retire_pulse = None
        elif retire is not None and not flag:
            dut.retire_equal_i.value = 1
            dut.retire_i.value = pack_retire(1, 1, retire.ident)
            self.retire_pulse = retire
        else:
            dut.retire_equal_i.value = 0
            dut.retire_i.value = 0
            self.retire_pulse = None

        # Lead retire beats, compared SKEW + 1 cycles later
        if self.retire_queue and self.step in ("RUN", "FLAG"):
            request, deadline = self.retire_queue[0]
            if self.now >= deadline or self.rng.random() > self.retire_lazy_rate:
                self.retire_queue.popleft()
                self.retire_pulses[self.now + self.skew + 1] = request

        # System bus
        ready = self.rng.random() < self.ready_rate
        dut.sys_data_req_ready_i.value = int(ready)
        self.sys_ready = int(ready)

        self.response = None
        if self.outstanding and self.outstanding[0][1] <= self.now:
            self.response = self.outstanding[0][0]
        if self.response is not None:
            dut.sys_data_rsp_valid_i.value = 1
            dut.sys_data_rsp_rdata_i.value = self.response.rsp_data
            dut.sys_data_rsp_error_i.value = self.response.rsp_error
        else:
            dut.sys_data_rsp_valid_i.value = 0
            dut.sys_data_rsp_rdata_i.value = self.rng.getrandbits(32)
            dut.sys_data_rsp_error_i.value = self.rng.getrandbits(1)

        dut.flag_i.value = flag
        dut.hold_i.value = hold
        dut.flush_i.value = flush

    # -------------------------------------------------------------------------
    # Model update and checks, once the outputs have settled
    # -------------------------------------------------------------------------

    def sample(self):
        dut = self.dut
        ready = int(dut.lead_data_ready_o.value)
        sys_valid = int(dut.sys_data_req_valid_o.value)
        rsp = int(dut.lead_data_rsp_o.value)
        rsp_valid = (rsp >> 33) & 1
        rsp_error = (rsp >> 32) & 1
        rsp_data = rsp & MASK32

        # Compare results delivered this cycle
        if self.request_pulse is not None:
            self.request_pulse.request_equal = True
        if self.retire_pulse is not None:
            self.retire_pulse.retire_equal = True
            if self.retire_pulse in self.released:
                self.released.remove(self.retire_pulse)

        # Fatal DEVICE_READ in the flag cycle exactly
        expected_fatal = self.step == "FLAG" and self.step_cycles == 0 and any(
            not request.retire_equal for request in self.released)
        fatal = int(dut.fatal_device_read_o.value)
        self.expect(fatal == int(expected_fatal),
                    f"fatal_device_read_o {fatal}, expected {int(expected_fatal)}")
        self.fatal_now = fatal

        # Core request
        self.expect(not (self.hold and ready), "request ready high under hold")
        if self.pending is not None and ready:
            self.take(self.pending)
            self.pending = None

        # System request
        self.system_request(sys_valid)

        # System response
        if self.response is not None:
            self.system_response(self.response)
        else:
            self.expect(int(dut.bus_error_o.value) == 0, "bus_error_o without a write error")

        # Response to the core
        if rsp_valid:
            self.core_response(rsp_data, rsp_error)

        # Unit errors never raised without an upset
        self.parity_error = int(dut.parity_error_o.value)
        self.fatal_queue = int(dut.fatal_queue_o.value)
        if not self.upsets_expected:
            self.expect(self.parity_error == 0, "parity_error_o without an upset")
            self.expect(self.fatal_queue == 0, "fatal_queue_o without an upset")

        # Idle in the drain
        self.idle = int(dut.idle_o.value)
        if self.step == "DRAIN" and self.idle:
            left = [request for request in self.queue if request.committed]
            self.expect(not left, f"idle with committed writes left {left}")
            self.expect(self.presented is None, "idle with a request presented")
            self.expect(not self.outstanding, "idle with responses outstanding")

        if self.flush:
            self.apply_flush()

    def take(self, request):
        request.taken = self.now
        self.stats["taken"] += 1
        self.taken_cycles.append(self.now)
        self.taken_log.append(request)
        self.owed.append(request)
        if request.queued:
            self.queue.append(request)
        else:
            self.reads.append(request)

        # Program-order value of a read, and program-order effect of a write
        word = request.addr
        if request.write and request.memory:
            self.order_memory[word] = merge(self.order_memory.get(word, 0), request.wdata,
                                            request.be)
        elif request.write:
            self.order_device[word] = merge(self.order_device.get(word, 0), request.wdata,
                                            request.be)
        elif request.memory:
            request.expect = self.order_memory.get(word, 0)
        else:
            request.expect = self.order_device.get(word, 0)
            self.order_device[word] = (request.expect + 1) & MASK32

        # The trail copy is taken SKEW cycles later unless hold blocks it
        self.request_pulses[self.now + self.skew + 1] = request

    def identify(self, payload):
        candidates = []
        if self.queue:
            candidates.append(self.queue[0])
        if self.reads:
            candidates.append(self.reads[0])
        for request in candidates:
            if request.payload == payload:
                return request
        return None

    def system_request(self, sys_valid):
        dut = self.dut
        if not sys_valid:
            self.expect(self.presented is None,
                        f"system request {self.presented} withdrawn before accepted")
            self.presented = None
            return

        payload = (int(dut.sys_data_req_addr_o.value), int(dut.sys_data_req_write_o.value),
                   int(dut.sys_data_req_be_o.value), int(dut.sys_data_req_wdata_o.value))
        if self.presented is not None:
            request = self.presented
            self.expect(request.payload == payload,
                        f"system request changed while waiting: {payload} for {request}")
        else:
            request = self.identify(payload)
            if request is None:
                self.fail(f"system request {payload} is no head of the queue or reads")
                return
            self.check_release(request)
            request.presented = self.now
            if request.queued and not request.write:
                self.released.append(request)
        # A response in the same cycle frees its slot
        awaiting = len(self.outstanding) - (self.response is not None)
        self.expect(awaiting < MAX_OUTSTANDING or not self.sys_ready,
                    "more than MAX_OUTSTANDING system requests awaiting a response")

        if self.sys_ready:
            self.accept(request)
            self.presented = None
        else:
            self.presented = request

    def check_release(self, request):
        self.expect(not request.dropped, f"{request} issued after its flush")
        self.expect(self.step != "FATAL", f"{request} issued in FATAL")
        if request.write:
            self.expect(request.request_equal, f"{request} issued before its request compared")
            self.expect(request.retire_equal, f"{request} issued before its retire compared")
        elif request.queued:
            self.expect(request.request_equal, f"{request} released before its request compared")
            self.expect(self.queue and self.queue[0] is request,
                        f"{request} released before older queue entries were issued")
            self.expect(not self.flag, f"{request} released under a flag")
        else:
            for older in self.queue:
                if older.ident > request.ident:
                    break
                self.expect(older.write, f"{request} passed the queued device read {older}")
                self.expect(older.addr != request.addr,
                            f"{request} passed the queued write {older} to its word")

    def accept(self, request):
        request.accepted = self.now
        if request.queued:
            self.queue.remove(request)
        else:
            self.reads.remove(request)

        word = request.addr
        if request.write:
            self.stats["writes_issued"] += 1
            image = self.memory if request.memory else self.device
            image[word] = merge(image.get(word, 0), request.wdata, request.be)
            request.rsp_data = self.rng.getrandbits(32)
        elif request.memory:
            self.stats["memory_reads"] += 1
            request.rsp_data = self.memory.get(word, 0)
        else:
            self.stats["device_reads"] += 1
            request.rsp_data = self.device.get(word, 0)
            self.device[word] = (request.rsp_data + 1) & MASK32
        request.rsp_error = int(self.rng.random() < self.error_rate)

        if self.delay_script:
            delay = self.delay_script.popleft()
        elif self.rng.random() < self.slow_response_rate:
            delay = self.rng.randint(5, 30)
        else:
            delay = self.rng.randint(*self.response_delay)
        due = max(self.now + delay, self.outstanding[-1][1] + 1 if self.outstanding else 0)
        self.outstanding.append((request, due))

    def system_response(self, request):
        dut = self.dut
        self.outstanding.popleft()
        request.rsp_cycle = self.now
        bus_error = int(dut.bus_error_o.value)
        if request.write:
            self.expect(bus_error == request.rsp_error,
                        f"bus_error_o {bus_error} for {request} answered with error "
                        f"{request.rsp_error}")
            if bus_error:
                self.stats["bus_errors"] += 1
                address = int(dut.bus_error_addr_o.value)
                self.expect(address == request.addr,
                            f"bus_error_addr_o {address:#x}, expected {request.addr:#x}")
        else:
            self.expect(bus_error == 0, f"bus_error_o on the read {request}")

    def core_response(self, data, error):
        self.expect(not self.flush, "response to the core in the flush cycle")
        if not self.owed:
            self.fail("response to the core with none owed")
            return
        request = self.owed.popleft()
        self.stats["answers"] += 1
        self.answer_cycles.append((request, self.now))
        if request.write:
            self.expect(data == 0 and error == 0,
                        f"write answer {data:#x}/{error} for {request}")
            self.expect(self.now >= request.taken + 2, f"{request} answered before it was queued")
        else:
            if request.rsp_cycle is None:
                self.fail(f"{request} answered before the system answered it")
                return
            if request.rsp_cycle < self.now:
                self.stats["rbuf_waits"] += 1
            self.expect(data == request.rsp_data and error == request.rsp_error,
                        f"{request} answered {data:#x}/{error}, system gave "
                        f"{request.rsp_data:#x}/{request.rsp_error}")
            self.expect(data == request.expect,
                        f"{request} read {data:#x}, program order gives {request.expect:#x}")

        # The instruction retires within two cycles of its answer
        deadline = self.now + self.rng.randint(0, 2)
        if self.retire_queue:
            deadline = max(deadline, self.retire_queue[-1][1] + 1)
        self.retire_queue.append((request, min(deadline, self.now + 2)))

    def apply_flush(self):
        self.stats["flushes"] += 1
        survivors = []
        for request in self.queue:
            if request.committed or request is self.presented:
                survivors.append(request)
            else:
                request.dropped = True
                self.stats["dropped"] += 1
        self.queue = survivors
        for request in self.reads:
            if request is not self.presented:
                request.dropped = True
                self.stats["dropped"] += 1
        self.reads = [request for request in self.reads if request is self.presented]
        if self.presented is not None and not self.presented.write:
            self.stats["orphans"] += 1
        self.owed.clear()
        self.retire_queue.clear()
        self.request_pulses.clear()
        self.retire_pulses.clear()
        if self.pending is not None:
            self.pending = None
        self.rebuild_order_images()

    def rebuild_order_images(self):
        self.order_memory = dict(self.memory)
        self.order_device = dict(self.device)
        for request in self.queue:
            image = self.order_memory if request.memory else self.order_device
            if request.write:
                image[request.addr] = merge(image.get(request.addr, 0), request.wdata,
                                            request.be)
            elif not request.memory:
                image[request.addr] = (image.get(request.addr, 0) + 1) & MASK32

    # -------------------------------------------------------------------------
    # Recovery steps
    # -------------------------------------------------------------------------

    def advance(self):
        step = self.step
        nxt = step
        if self.fatal_queue and step != "FATAL":
            nxt = "FATAL"
        elif step == "START":
            if self.step_cycles >= 3:
                nxt = "RESTART"
        elif step == "RUN":
            pass
        elif step == "FLAG":
            nxt = "FATAL" if self.fatal_now else "FLUSH"
            if self.fatal_now:
                self.stats["fatal_device_read"] += 1
        elif step == "FLUSH":
            nxt = "DRAIN"
        elif step == "DRAIN":
            if self.idle:
                nxt = "RESTORE"
            elif self.step_cycles > 3000:
                self.fail("drain never became idle")
                nxt = "RESTORE"
        elif step == "RESTORE":
            if self.step_cycles >= 4:
                nxt = "RESTART"
        elif step == "RESTART":
            if self.step_cycles >= self.skew:
                nxt = "RUN"
        if nxt != step:
            self.step = nxt
            self.step_cycles = 0
        else:
            self.step_cycles += 1

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.lead_data_i.value = 0
        dut.data_equal_i.value = 0
        dut.retire_equal_i.value = 0
        dut.retire_i.value = 0
        dut.sys_data_req_ready_i.value = 0
        dut.sys_data_rsp_valid_i.value = 0
        dut.sys_data_rsp_rdata_i.value = 0
        dut.sys_data_rsp_error_i.value = 0
        dut.hold_i.value = 1
        dut.flag_i.value = 1
        dut.flush_i.value = 1
        dut.mem_windows_i.value = window_config()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
            self.now += 1
        self.expect(int(dut.sys_data_req_valid_o.value) == 0, "system request valid in reset")
        self.expect(int(dut.lead_data_ready_o.value) == 0, "request ready in reset")
        dut.rst_ni.value = 1

        # The system is reset with the checker, and everything queued is lost
        for request in self.queue + self.reads + list(self.owed):
            request.dropped = True
        self.queue, self.reads = [], []
        self.owed.clear()
        self.outstanding.clear()
        self.released.clear()
        self.presented = None
        self.pending = None
        self.retire_queue.clear()
        self.request_pulses.clear()
        self.retire_pulses.clear()
        self.rebuild_order_images()
        self.step = "START"
        self.step_cycles = 0

    async def cycle(self):
        await RisingEdge(self.dut.clk_i)
        self.now += 1
        self.drive()
        await ReadOnly()
        self.sample()
        self.advance()
        if self.step == "FATAL" and self.step_cycles > self.reset_after_fatal \
                and self.presented is None:
            await RisingEdge(self.dut.clk_i)
            self.now += 1
            self.stats["resets"] += 1
            await self.reset()

    async def start(self):
        self.upsets_expected = False
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PS, unit="ps").start(start_high=False))
        await self.reset()
        while self.step != "RUN":
            await self.cycle()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def settle(self, limit=5000):
        """Stop new requests and wait until every answer and write is done."""
        self.generate = False
        self.flag_rate = 0.0
        for _ in range(limit):
            if self.step == "RUN" and self.pending is None and not self.script \
                    and not self.owed and not self.retire_queue and not self.retire_pulses \
                    and not self.queue and not self.reads and not self.outstanding \
                    and self.presented is None:
                break
            await self.cycle()
        else:
            self.fail(f"not settled: queue {self.queue} reads {self.reads} owed "
                      f"{list(self.owed)} outstanding {len(self.outstanding)}")
        await self.run(3)
        self.expect(self.idle == 1, "idle_o low once settled")

    def finish(self):
        self.log.info("statistics: %s", self.stats)
        for request in self.taken_log:
            if request.write and request.accepted is None and not request.dropped:
                self.fail(f"{request} taken and never issued")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_random_traffic(dut):
    """Random requests, compares, backpressure, errors and flags."""
    bench = Bench(dut, seed=int(os.environ.get("TKS_DPORT_SEED", "1")))
    bench.flag_rate = 1 / 250
    await bench.start()
    for _ in range(RANDOM_CYCLES // 250):
        bench.ready_rate = bench.rng.choice([0.15, 0.7, 0.7, 1.0])
        bench.request_rate = bench.rng.choice([0.3, 0.5, 0.9])
        await bench.run(250)
    await bench.settle()
    bench.finish()
    stats = bench.stats
    assert stats["flushes"] > 0 and stats["writes_issued"] > 0 and stats["device_reads"] > 0
    assert stats["rbuf_waits"] > 0 and stats["bus_errors"] > 0 and stats["dropped"] > 0


@cocotb.test()
async def test_flag_in_request_cycle(dut):
    """A store and a device read presented in the flag cycle and the cycle after."""
    bench = Bench(dut, seed=11)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.error_rate = 0.0
    await bench.start()
    for offset in range(14):
        bench.script.extend([(1, MEMORY_WORDS[0], 0xF, 0x1111_0000 + offset),
                             (0, DEVICE_WORDS[0], 0xF, 0),
                             (1, MEMORY_WORDS[1], 0xF, 0x2222_0000 + offset)])
        await bench.run(1 + offset)
        bench.flag_cycles.add(bench.now + 1)
        await bench.run(1)
        bench.expect(bench.pending is None or bench.pending.taken is None,
                     "request taken in the flag cycle")
        await bench.settle()
    bench.finish()


@cocotb.test()
async def test_flush_with_bus_stalled(dut):
    """Flush while the system holds ready low: the presented request stays."""
    bench = Bench(dut, seed=12)
    bench.generate = False
    bench.error_rate = 0.0
    await bench.start()
    for kind in range(3):
        write = kind == 0
        addr = MEMORY_WORDS[2] if kind < 2 else DEVICE_WORDS[1]
        bench.script.append((int(write), addr, 0xF, 0x5555_0000 + kind))
        bench.ready_rate = 0.0
        await bench.run(12 if write else 4)
        bench.flag_cycles.add(bench.now + 1)
        await bench.run(8)
        bench.ready_rate = 0.5
        await bench.settle()
    bench.finish()
    assert bench.stats["orphans"] > 0


@cocotb.test()
async def test_read_latency(dut):
    """A memory read answers two cycles after it is taken when the memory answers
    in one, so the stage adds exactly one cycle, also for reads one per cycle."""
    bench = Bench(dut, seed=13)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.response_delay = (1, 1)
    bench.slow_response_rate = 0.0
    bench.error_rate = 0.0
    bench.retire_noise_rate = 0.0
    await bench.start()
    for k in range(8):
        bench.script.append((0, MEMORY_WORDS[k % 4], 0xF, 0))
        await bench.settle()
    isolated = {cycle - request.taken for request, cycle in bench.answer_cycles}
    assert isolated == {2}, f"isolated read latencies {isolated}"

    bench.answer_cycles.clear()
    bench.taken_cycles.clear()
    bench.script.extend([(0, MEMORY_WORDS[k % 4], 0xF, 0) for k in range(16)])
    await bench.settle()
    bench.finish()
    latencies = {cycle - request.taken for request, cycle in bench.answer_cycles}
    assert latencies == {2}, f"back-to-back read latencies {latencies}"
    takes = bench.taken_cycles
    gaps = {later - earlier for earlier, later in zip(takes, takes[1:])}
    assert gaps == {1}, f"reads not taken one per cycle: gaps {gaps}"


@cocotb.test()
async def test_posted_answers_ahead(dut):
    """Read R1 owed, write W2 posted, read R3, with R1 and R3 answered back to back,
    and a read waiting behind two posted answers."""
    bench = Bench(dut, seed=14)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.error_rate = 0.0
    bench.slow_response_rate = 0.0
    await bench.start()

    bench.script.extend([(0, MEMORY_WORDS[0], 0xF, 0), (1, MEMORY_WORDS[1], 0xF, 0xA5A5_0001),
                         (0, MEMORY_WORDS[2], 0xF, 0)])
    bench.delay_script.extend([4, 1])
    await bench.settle()
    cycles = [cycle for _, cycle in bench.answer_cycles[-3:]]
    assert cycles[1] == cycles[0] + 1 and cycles[2] == cycles[1] + 1, f"answers {cycles}"

    bench.script.extend([(0, MEMORY_WORDS[0], 0xF, 0), (1, MEMORY_WORDS[1], 0xF, 2),
                         (1, MEMORY_WORDS[2], 0xF, 3), (0, MEMORY_WORDS[3], 0xF, 0)])
    bench.delay_script.extend([6, 1])
    await bench.settle()
    answers = bench.answer_cycles[-4:]
    first = answers[0][1]
    assert [cycle - first for _, cycle in answers] == [0, 1, 2, 3], f"answers {answers}"
    bench.finish()


@cocotb.test()
async def test_reads_behind_posted_answers(dut):
    """A slow read, more posted writes than MAX_OUTSTANDING, then a stream of
    fast reads whose data must wait in the buffer behind the posted answers."""
    bench = Bench(dut, seed=18)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.error_rate = 0.0
    bench.slow_response_rate = 0.0
    bench.response_delay = (1, 1)
    await bench.start()
    for _ in range(3):
        bench.script.append((0, MEMORY_WORDS[0], 0xF, 0))
        bench.script.extend([(1, MEMORY_WORDS[1 + k % 2], 0xF, k)
                             for k in range(MAX_OUTSTANDING + 3)])
        bench.script.extend([(0, MEMORY_WORDS[3], 0xF, 0) for _ in range(2 * MAX_OUTSTANDING + 2)])
        bench.delay_script.append(12)
        await bench.settle()
    bench.finish()
    assert bench.stats["rbuf_waits"] >= MAX_OUTSTANDING, bench.stats


@cocotb.test()
async def test_back_to_back_writes(dut):
    """Writes every cycle at SKEW 4 with a system taking one request per cycle."""
    bench = Bench(dut, seed=15, skew=4)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.response_delay = (1, 1)
    bench.slow_response_rate = 0.0
    bench.error_rate = 0.0
    bench.retire_lazy_rate = 1.0
    bench.retire_noise_rate = 0.0
    await bench.start()
    bench.script.extend([(1, MEMORY_WORDS[k % 4], 0xF, k) for k in range(200)])
    await bench.settle()
    bench.finish()
    takes = bench.taken_cycles
    gaps = [later - earlier for earlier, later in zip(takes, takes[1:])]
    if QUEUE_DEPTH >= 12:
        assert set(gaps) == {1}, f"writes stalled: gaps {sorted(set(gaps))}"


@cocotb.test()
async def test_fatal_device_read(dut):
    """A flag between the release of a device read and the compare of its retire."""
    bench = Bench(dut, seed=16)
    bench.generate = False
    bench.ready_rate = 1.0
    bench.error_rate = 0.0
    bench.reset_after_fatal = 5
    await bench.start()
    bench.script.append((0, DEVICE_WORDS[0], 0xF, 0))
    bench.delay_script.append(6)
    for _ in range(40):
        await bench.cycle()
        if bench.released and bench.step == "RUN":
            bench.flag_cycles.add(bench.now + 1)
            break
    await bench.run(40)
    bench.finish()
    assert bench.stats["fatal_device_read"] == 1 and bench.stats["resets"] == 1


@cocotb.test()
async def test_bus_error_on_write(dut):
    """Errors on released writes are reported with their address."""
    bench = Bench(dut, seed=17)
    bench.error_rate = 0.3
    bench.write_rate = 0.8
    await bench.start()
    await bench.run(600)
    await bench.settle()
    bench.finish()
    assert bench.stats["bus_errors"] > 0


# -----------------------------------------------------------------------------
# Upsets in the checker's own storage
# -----------------------------------------------------------------------------

def flip(handle, bit):
    """Deposit one flipped bit, applied right after the next clock edge. A
    negative bit counts from the top, so -1 is the parity bit of an entry."""
    def apply():
        place = bit % len(handle)
        handle.value = int(handle.value) ^ (1 << place)
    return apply


async def wait_for(bench, condition, limit=200):
    for _ in range(limit):
        if condition():
            return True
        await bench.cycle()
    return False


async def expect_pulse(bench, name, limit=3):
    for _ in range(limit):
        await bench.cycle()
        if getattr(bench, name):
            return True
    return False


def upset_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    bench.generate = False
    bench.error_rate = 0.0
    bench.retire_noise_rate = 0.0
    bench.slow_response_rate = 0.0
    return bench


@cocotb.test()
async def test_upset_in_stage(dut):
    """A flipped bit in a waiting stage entry rolls back and is never issued."""
    bench = upset_bench(dut, 21)
    await bench.start()
    bench.upsets_expected = True
    bench.ready_rate = 0.0
    bench.script.extend([(0, MEMORY_WORDS[0], 0xF, 0), (0, MEMORY_WORDS[1], 0xF, 0)])
    assert await wait_for(bench, lambda: int(dut.u_dport.stage_valid.value) == 3), "stage not full"
    victim = bench.taken_log[-1]
    bench.deposits.append(flip(dut.u_dport.stage_q[1], 5))
    await bench.cycle()
    bench.ready_rate = 1.0
    assert await expect_pulse(bench, "parity_error", limit=6), "no parity error from the stage"
    bench.flag_cycles.add(bench.now + 1)
    await bench.run(4)
    await bench.settle()
    bench.finish()
    assert victim.presented is None, "failing stage entry issued"


async def upset_queue(dut, committed):
    bench = upset_bench(dut, 22 + committed)
    await bench.start()
    bench.upsets_expected = True
    bench.ready_rate = 0.0
    bench.retire_lazy_rate = 1.0
    bench.skew = 4
    if committed:
        # A younger read holds the bus, so the committed write waits unissued
        bench.script.extend([(1, MEMORY_WORDS[0], 0xF, 0x1234_5678),
                             (0, MEMORY_WORDS[1], 0xF, 0)])
        found = await wait_for(bench, lambda: int(dut.u_dport.queue_committed.value) & 1)
    else:
        bench.script.extend([(1, MEMORY_WORDS[0], 0xF, 0x1234_5678)])
        found = await wait_for(bench, lambda: int(dut.u_dport.queue_valid.value) & 1)
    assert found, "no queue entry"
    victim = bench.taken_log[0 if committed else -1]
    bench.deposits.append(flip(dut.u_dport.queue_q[0], 40))
    name = "fatal_queue" if committed else "parity_error"
    assert await expect_pulse(bench, name), f"no {name} pulse"
    return bench, victim


@cocotb.test()
async def test_upset_in_queue_uncommitted(dut):
    """A flipped bit in an uncommitted queue entry rolls back."""
    bench, victim = await upset_queue(dut, committed=False)
    bench.flag_cycles.add(bench.now + 1)
    bench.ready_rate = 1.0
    await bench.run(4)
    await bench.settle()
    bench.finish()
    assert victim.dropped and victim.presented is None, "failing queue entry kept"


@cocotb.test()
async def test_upset_in_queue_committed(dut):
    """A flipped bit in a committed queue entry is fatal and the write is not issued."""
    bench, victim = await upset_queue(dut, committed=True)
    bench.ready_rate = 1.0
    await bench.run(20)
    assert victim.presented is None, "failing committed write issued"
    assert not bench.errors, bench.errors[0]


@cocotb.test()
async def test_upset_in_presented_write(dut):
    """A committed write waiting on the bus keeps it, with its payload unchanged,
    after an upset of its stored copy and in FATAL."""
    bench = upset_bench(dut, 25)
    await bench.start()
    bench.upsets_expected = True
    bench.ready_rate = 0.0
    bench.reset_after_fatal = 1000
    bench.script.append((1, MEMORY_WORDS[0], 0xF, 0x1234_5678))
    presented = await wait_for(bench, lambda: bench.presented is not None)
    assert presented, "write never presented"
    victim = bench.presented
    bench.deposits.append(flip(dut.u_dport.queue_q[0], 3))
    assert await expect_pulse(bench, "fatal_queue"), "no fatal_queue pulse"
    await bench.run(10)
    assert bench.step == "FATAL" and bench.presented is victim, "presented write withdrawn"
    bench.ready_rate = 1.0
    await bench.run(10)
    assert victim.accepted is not None, "presented write never accepted"
    assert not bench.errors, bench.errors[0]


@cocotb.test()
async def test_upset_in_read_buffer(dut):
    """A flipped bit in a buffered read response rolls back and is not delivered."""
    bench = upset_bench(dut, 24)
    await bench.start()
    bench.upsets_expected = True
    bench.ready_rate = 1.0
    bench.script.extend([(0, MEMORY_WORDS[0], 0xF, 0), (1, MEMORY_WORDS[1], 0xF, 7),
                         (1, MEMORY_WORDS[2], 0xF, 8), (1, MEMORY_WORDS[3], 0xF, 9),
                         (0, MEMORY_WORDS[0], 0xF, 0)])
    bench.delay_script.extend([8, 1])
    buffered = await wait_for(bench, lambda: int(dut.u_dport.rbuf_valid.value) & 1)
    assert buffered, "no buffered response"
    victim = bench.taken_log[4]
    bench.deposits.append(flip(dut.u_dport.rbuf_q[0], 3))
    assert await expect_pulse(bench, "parity_error"), "no parity error from the buffer"
    bench.flag_cycles.add(bench.now + 1)
    await bench.run(4)
    await bench.settle()
    bench.finish()
    assert all(request is not victim for request, _ in bench.answer_cycles), \
        "failing read response delivered"
