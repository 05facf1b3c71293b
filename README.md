# Tokoroa-SCU

Tokoroa-SCU is a repository of SystemVerilog safety blocks for the drive ASIC
of a traction elevator, on ASAP7. It holds three blocks, each usable alone.

- tks_scu, release 1.0, is a dual-channel elevator safety supervisor. Two
  sin/cos encoders are trimmed and converted to angles by two diverse atan2
  channels, cross-checked and unwrapped into position and speed. A windowed
  watchdog with challenge-response tokens supervises the software, and the
  system and reference clocks measure each other. Any fault de-energizes the
  brake and safety-chain outputs at once, and stage two requests a system
  reset unless software recovers in time.
- tks_lockstep, release 1.0, is a dual-core lockstep checker with rollback
  for the safety microcontroller, described in its own section below.
- tks_foc is the field-oriented current controller of a traction inverter
  with a dead-time-safe three-phase PWM, described in its own section below.

The sections up to Known Issues describe the supervisor, and the build and
test flow common to all blocks.

## Block Diagram

```
              clk_sys domain (333 MHz)                        clk_ref domain (25 MHz)
  enc0 ──► tks_enc_frontend ──► tks_cordic_atan2 ──┐
                                                   ├─► tks_motion ──┐
  enc1 ──► tks_enc_frontend ──► tks_rma_atan2 ─────┘                │
                                                                    ▼
  door, feedback ──► sync ─────────────────────────────────► tks_fault_mgr ──► AND ──► brake_en_o
                                                              ▲      │         ▲      chain_en_o
  APB4 ──► tks_regfile (keys, locks, CRC) ────────────────────┘      │         │
              │                                                      │ summary │ ref enable
              └─► tks_ref_bridge ════════════════► tks_ref_regs      ▼         │
                                                       │      tks_escalation ──┴──► sys_rst_req_o
  tks_clk_meter ◄──── Gray counters ────► tks_clk_meter│        ▲
                                                       └─► tks_wdg ◄─► tks_chal_resp
```

## Features

- Encoder front ends with offset and gain trim, amplitude window, invalid
  count and stale timeout, one sample pair per cycle per encoder.
- Unrolled CORDIC atan2 channel and a diverse reciprocal-multiply-arctangent
  channel, both faithful at SAMPLE_W from 10 to 24, with tables computed and
  error budgets checked below one ulp at elaboration.
- 32-bit multi-turn positions, speed filters, overspeed, door-zone and
  overflow trips, and a ratio cross-check with debounce and ALIGN.
- Windowed watchdog with exact tick timing, challenge-response tokens (zlib
  CRC-32 over an LFSR challenge, a sequence number that wraps at 2^32 and a
  status snapshot).
- Clock meters in both directions with missing-edge detectors, and a backup
  stage-two timer for a stopped reference clock whose timing a system reset
  cannot change.
- Two-stage escalation (SAFE, ARMED, STAGE1, STAGE2, HALTED) with an exact
  stage-two delay, a two-write recovery sequence and faults that latch through
  the system reset.
- APB4 registers with write keys, lock bits and a configuration CRC in both
  banks, rechecked continuously.

The interface, registers and every rule needed for verification are in
doc/interface.rst. The atan2 channels are specified in doc/atan2_cordic.rst
and doc/atan2_rma.rst. The review findings and their tests are in
doc/design_review.rst.

## Build Options

| Parameter     | Default | Range    |
|---------------|---------|----------|
| SAMPLE_W      | 18      | 10 to 24 |
| HAS_DIVERSE   | 1       | 0, 1     |
| HAS_CHAL_RESP | 1       | 0, 1     |
| HAS_ENC1      | 1       | 0, 1     |

## Running

The test command is `make ci`. `.ci/run` installs the Debian packages (make,
git, lcov, ccache) and the Python packages, and calls it. It runs the targets
below in order for every block listed in CI_BLOCKS of the Makefile, and the
coverage target runs the test suite of each block once with coverage on. Each
Verilator configuration is built once and shared by every test that uses it,
and the builds share one compiler cache.

Every target takes the block on the command line (`make lint BLOCK=scu`,
`make synth BLOCK=lockstep`) and runs every block without it. A block whose
file list, tests, proofs or mutant table are missing fails the target. The
latency target exists for the supervisor only, takes it by default and fails
when another block is named.

| Target   | What it runs                                                                 |
|----------|------------------------------------------------------------------------------|
| lint     | verible-verilog-format --verify on the block's RTL and rtl/common, then Verilator -Wall and slang on every shipped build, with the lint.vlt waivers of rtl/common and of the block folder |
| elab     | Yosys read_slang on every shipped build, no latch, loop, undriven or multiply driven net |
| test     | The block's pytest selection (scu: dv/tests/test_*.py except test_ls_*, and dv/unit/atan2, lockstep: dv/tests/test_ls_*.py and dv/unit/lockstep, foc: dv/tests/test_foc_*.py and dv/unit/foc) |
| coverage | The test selection with line and branch coverage from verilator_coverage and lcov, waivers in dv/coverage_waivers.txt anchored to source text, the cover points and, for scu, the random test's event counts |
| latency  | Worst trip latency of each path of the supervisor, read from the simulation logs |
| formal   | SymbiYosys proofs in formal/BLOCK/                                           |
| mutants  | The one-line RTL mutants of dv/mutants/BLOCK.tsv against their tests, and the equivalence proofs of formal/BLOCK/equiv |
| synth    | OpenROAD flow synthesis and static timing of the default build on ASAP7 from syn/BLOCK (not in CI) |
| pnr      | OpenROAD flow layout of the default build on ASAP7 (scu unit by unit, lockstep and foc whole), signoff timing at WC and BC (not in CI) |
| gls      | Gate-level cocotb test of the flat netlist in Icarus from X, held against the same test on the RTL, and for scu the driver flop check (not in CI) |
| model    | scripts/model.sh (not in CI)                                                 |

The shipped builds of the supervisor are SAMPLE_W = 18 with every combination
of the three options, and SAMPLE_W = 10, 16 and 24 with every option present.
The shipped builds of the lockstep checker set SKEW, NSTATE and QUEUE_DEPTH to
2, 64 and 12 (the default), 1, 32 and 4, and 4, 64 and 12, with every other
parameter at its default. The shipped builds of the current controller are
ADC_W = 12 (the default), 10 and 16. The tools (Verilator 5.052, slang, Verible, Yosys
with read_slang, SymbiYosys, eqy, Icarus Verilog 13, the OpenROAD flow
scripts) come with the machine image. The Python packages are listed in
dv/requirements.txt. After an RTL edit, `scripts/mutants.py relocate` brings
the line column of every mutant table up to date.

The synthesis, layout and gate-level targets work in BUILD/syn, BUILD/pnr
and BUILD/gls, one folder per block (build/pnr/foc in a clone run with the
defaults), and each ends with a summary.txt there. A layout summary names the
routed layout of every run (results/asap7/NICKNAME/base/6_final.gds, beside
6_final.odb). Without BLOCK, `make synth` and `make pnr` take every block in
turn, go on after a block fails, and fail at the end if any block did.

`make pnr` fails a block unless every run of it meets the release rules of
the requirements: a routed layout, every net routed, no router DRC
violation, no negative setup or hold slack of any clock or port-to-port path
at WC and BC, every clock at its specified period (clk_sys and clk_i at
3,000 ps, clk_ref at 40,000 ps), no check_setup issue, and a separate minimum
and maximum delay on every data input and output, read back from the
constraints that the timing engine holds, for both transitions and with
the minimum below the maximum. A specified clock with no timed setup path
fails as well. `make synth` applies the same clock, constraint and port delay
checks and fails on negative setup slack at WC or hold slack at BC. That every
timing exception carries its reason is not checked by a script. Each one in
syn/ has a comment that gives it.

A layout run holds a lock for its block, so a second `make pnr` of the same
block refuses to start while the first one or its flow jobs are alive. Every
call writes summary.txt into the build folder when it ends, also when it
fails or is stopped, and a new full run keeps the earlier run folder whole
(BUILD/pnr/BLOCK.previous) instead of deleting it. `make pnr SIGNOFF=1` redoes
only the signoff timing and checks of runs whose flow has finished.
NUM_CORES sets the cores of a layout run (default: all of the machine's), and
PNR_UNIT_JOBS lays out that many units of the supervisor side by side,
sharing those cores, before its top (default: one unit per two cores and per
7 GiB of memory, which gives three on a machine of 8 cores and 24 GiB). The
detailed routing of the supervisor's top peaked at 17 GB, so a layout run
should have the machine's memory to itself. `make clean` deletes the layouts
with the rest of BUILD.

The synthesis and layout summaries (scripts/flow_report.py) read the flow's
JSON metrics, Yosys `stat -json` and the metrics that the timing scripts
write through OpenROAD. The coverage summary (scripts/coverage_report.py)
reads the lcov tracefiles. A missing report or section fails either one.

.ci/run passed for both blocks in a clean clone with an empty HOME in 3,388 s
(56 minutes) on two cores (taskset, with JOBS = 2), while a layout run and
other jobs used the remaining cores of the machine. That is above the half
hour that CI aims at. The time of each target and block in that run is given
below in seconds. The package installation took 11 s. Lint and elab check both
blocks in one call, so their split comes from one further call per block on
the same two cores.

| Target   | scu   | lockstep | foc  |
|----------|-------|----------|------|
| lint     | 133   | 7        | 3    |
| elab     | 15    | 8        | 1    |
| coverage | 1,457 | 286      | 343  |
| latency  | 0.3   | none     | none |
| formal   | 158   | 116      | 148  |
| mutants  | 851   | 307      | 284  |
| Total    | 2,614 | 724      | 779  |

The foc column was measured later, on the current foc RTL, in a clean clone
with an empty HOME on two cores (taskset, JOBS = 2) with the rest of the
machine idle, by one make call per target. The block's share is 779 s, about
13 minutes, so CI on two cores now takes about 69 minutes in all. The same
calls took 988 s while .ci/run ran on the other six cores. .ci/run with all
three blocks passed in a clean clone with an empty HOME in 1,915 s on six
cores (taskset). After the system reset and PRDATA changes of the supervisor
it passed again in 2,426 s on four cores (taskset, JOBS = 4), while a layout
run used the other four.

## Measured Results

The accuracy of both channels was measured by `make test` (dv/tests/test_model_accuracy.py
and dv/unit/atan2). Every RTL output matched the model bit for bit.

| Channel | Pairs                                  | Misses | Worst error |
|---------|----------------------------------------|--------|-------------|
| CORDIC  | all 2^20 pairs at W = 10               | 0      | 0.70 ulp    |
| RMA     | all 2^20 pairs at W = 10               | 0      | 0.71 ulp    |
| CORDIC  | 20,000 random pairs at W = 10, 16, 18, 24 | 0   | 0.69 ulp    |
| RMA     | 20,000 random pairs at W = 10, 16, 18, 24 | 0   | 0.73 ulp    |

The error budget of the reciprocal-multiply-arctangent channel is computed at
elaboration for every SAMPLE_W from 10 to 24 and is at most 0.881 ulp (W = 18
and 21), with Verilator and slang in agreement. `make test` reads it back at
every width (dv/unit/atan2/test_rma_dimensioning.py), which also sweeps every
normalized input to show that the quotient never exceeds 1.

The trip latencies below were measured at SAMPLE_W = 24 by `make test` and
summed up by `make latency`. The limit is 48 clk_sys cycles.

| Path                                   | Cycles |
|----------------------------------------|--------|
| Amplitude fault sample to pins         | 6      |
| Stale timeout to pins                  | 5      |
| Overspeed sample to pins, either way   | 37     |
| Position overflow sample to pins       | 34     |
| Disagreement sample to pins            | 38     |
| door_open_i to pins                    | 3      |
| Software trip write to pins            | 1      |
| Readback mismatch to pins, SETTLE = 4  | 8      |
| Wrong, repeated or out-of-order KICK   | 40     |
| Late kick edge to pins                 | 1      |
| System configuration upset             | 11     |
| Reference configuration upset          | 27     |
| clk_ref stopped, REFCLK_MISS = 16      | 21     |
| clk_sys stopped                        | 38     |

The watchdog accepts kicks exactly on the open and close ticks and refuses
them one tick outside, at PRESCALE 0, 255 and a random value and for windows
of 16 and 2^20 ticks. The stage-two delay and the reset pulse are exact to
the reference cycle. Both encoders sustain one sample pair per cycle for
10,000 cycles. The sequence number runs through 0xFFFFFFFF to 0 with valid,
repeated and out-of-order tokens on both sides. A system reset in any phase of
the backup timer leaves exactly one backup pulse of the programmed length at
the programmed time. Channel results in flight and NOT_READY follow their
rules at both arrival orders, and nmi_o matches the model at every clk_sys
edge around a reference reset in five orders of events. rst_sys_ni pulses from
the 1 ns minimum up, between edges, across one edge and while clk_sys pauses,
in pairs that meet a reset under way, and with a stage entry or a reference
reset inside them, keep brake_en_o and chain_en_o low at every edge until the
next ARM, with the system domain in reset exactly at the edges that the
datasheet gives. PRDATA is zero in every idle, setup, wait and write cycle and
in refused reads. These were measured by `make test`. The constrained-random test runs six fixed seeds (five at
SAMPLE_W = 18, one at 24) of 600 steps each, and every one of its 59 event
kinds occurred in each run. Outside CI it ran once on each of the
exploration seeds 1001 to 1020 at SAMPLE_W = 18 and 2001 to 2020 at
SAMPLE_W = 24, and 38 of these 40 runs passed.

`make coverage` measured 98.9 % of the RTL lines and 93.8 % of its branches
after the waivers (lcov counts each branch once per instance and build), and
hit all 7 cover points. Every proof in formal/scu/ passes under `make formal`
(watchdog, escalation, token rules with the sequence wrap, and the bridge in
prove mode, the speed filter state at SAMPLE_W = 24). `make mutants` killed 23
of the 30 mutants with their tests, 5 were proved equivalent and 2 are waived
with their reasons in the table.

## Layout

The default build passes 40,000 cells, so `make pnr BLOCK=scu` lays it out
unit by unit with the stock OpenROAD flow, from syn/scu/config.mk. The CORDIC
channel, the reciprocal-multiply-arctangent channel, the motion unit, one
encoder front end (both instances are the same module) and the register file
are each laid out alone, with the parameters that the default top passes and
the unit constraints of syn/scu/unit.sdc (clk_sys at 3,000 ps, every port at
30 % of the period maximum and 5 % minimum). The rest of the top is laid out
with syn/scu/constraint.sdc through the flow's own hierarchical support
(BLOCKS), with the two channels, the motion unit and the encoder front end as
macros. The register file cannot be a macro, because its encoder configuration
output is an unpacked array, so it is laid out a second time among the top's
own cells.

The runs below were measured on the current RTL by one `make pnr BLOCK=scu`
from an empty build folder (signoff timing after detailed routing, worst
clk_sys slack in ps, cells without fill and tap cells, the top's area with its
macros). It laid out the five units side by side on one core each
(PNR_UNIT_JOBS = 5, NUM_CORES = 5) and then the top, in 10,222 s on an
eight-core machine shared with the layouts of the other two blocks. The signoff
timing and checks were then redone on its results by `make pnr BLOCK=scu
SIGNOFF=1` with the current layout script, which adds the clock period,
check_setup and port delay checks, and every run passed them. Every net is
routed and the router reports no DRC violation. In the top run clk_ref has
+2566.8 ps of setup slack at WC and +21.5 ps of hold slack at BC. The
rst_sys_ni checks of the top run give +754.9 ps (WC) and +888.8 ps (BC) of
slack for the fall against the 1 ns minimum low time, and the rise reaches the
reset request flop 25.4 ps (WC) and 13.2 ps (BC) before the first synchronizer
stage.

| Block            | Cells  | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Unrouted |
|------------------|--------|------------|----------|----------|---------|---------|-----|----------|
| tks_cordic_atan2 | 12,475 | 1,720.5    | +1648.9  | +1901.1  | +37.5   | +26.2   | 0   | 0        |
| tks_rma_atan2    | 9,851  | 1,365.4    | +1475.1  | +1903.9  | +37.8   | +20.2   | 0   | 0        |
| tks_motion       | 15,558 | 1,977.4    | +564.0   | +906.7   | +30.1   | +23.9   | 0   | 0        |
| tks_enc_frontend | 9,076  | 1,133.7    | +512.8   | +884.1   | +29.5   | +25.0   | 0   | 0        |
| tks_regfile      | 10,185 | 1,265.9    | +670.4   | +949.9   | +30.2   | +36.2   | 0   | 0        |
| Top with macros  | 20,101 | 21,973.5   | +45.7    | +340.8   | +32.7   | +21.5   | 0   | 0        |

Technology mapping takes the clock period of the SDC files (3,000 ps) as its
delay target in every run. Each unit writes one timing model per corner, and
the library name of each model carries the corner (tks_motion_WC and
tks_motion_BC), so that no two libraries share a name. The top run read the
SS standard cell libraries and the four unit models ending in _WC.lib at WC,
and the FF libraries and the four models ending in _BC.lib at BC. The summary
of `make pnr` lists the Liberty files of each corner for every run, and the
run fails if OpenROAD reports a library read twice under one name.

On the current RTL, `make synth BLOCK=scu` synthesizes the default build
hierarchically to 80,546 cells, and the flat synthesis of `make gls BLOCK=scu`
gives 64,828 cells. Before placement the worst clk_sys setup slack at the slow
corner is +146.5 ps (hierarchical) and +241.4 ps (flat), both on the path from
psel_i and penable_i to prdata_o through the access decode and the bridge's
ready and error decision, the worst hold slack is +30.8 ps at the fast corner,
and clk_ref has more than 2.8 ns of setup slack. Recovery, removal and the data
pins fed only by a reset synchronizer are left to the placed design. No clock
edge constrains rst_sys_ni, because every flop it clears holds its reset value
from its fall until the system domain has left reset. Its fall must instead
reach the D pins of those six flops, through the set arc of the reset request
flop, within the 1 ns minimum low time, and its rise must reach the request
flop no later than the first synchronizer stage. `make synth` and the top run
of `make pnr` time both separately (syn/scu/reset_pin.tcl). Before placement
the fall has +587.1 ps of slack at WC and +840.1 ps at BC, and the rise reaches
the request flop 20.6 ps (WC) and 10.8 ps (BC) before the first stage.

`make gls BLOCK=scu` synthesizes the default build flat and runs one cocotb
test on the netlist in Icarus Verilog with the platform's cell models, every
flop starting from X. The test arms the block, runs both encoders, trips on a
door opened outside the zone, a software trip (through stage two and HALTED)
and an amplitude fault, and recovers each time, with causes and positions
checked against the model. The same test then runs on the RTL in Verilator,
and the target fails unless the trip latencies and the stage-two timing of the
two runs are equal. The results below were measured on the current RTL, and
the whole target took 739 s.

| Item (`make gls BLOCK=scu`)                               | Result            |
|-----------------------------------------------------------|-------------------|
| Cycles run (after reset)                                  | 3,956 (3,859)     |
| clk_sys edges checked for unknown outputs, unknown found  | 7,718, none       |
| Door, software trip and amplitude latencies (cycles)      | 3, 1, 6 in both runs |
| Stage-two delay and reset pulse                           | equal in both runs |
| Separate flops behind the four driver pins                | 4                 |

The outputs checked are brake_en_o, chain_en_o, nmi_o, sys_rst_req_o,
pready_o, pslverr_o, enc0_ready_o and enc1_ready_o. The flow's static timing
engine checks the four driver flops on the netlist.

## Known Issues

- The default build synthesizes to 80,546 cells (hierarchical) and 64,828
  (flat), against an expected 30,000 to 45,000. The motion unit, the
  two front ends and the CORDIC channel account for most of it, and their
  sizing has not been revisited.
- Exploration seeds 1007 (SAMPLE_W = 18) and 2015 (SAMPLE_W = 24) of the
  constrained-random test run to the end without a divergence, but neither
  produces every event kind (1007 makes no ERR clear access, 2015 no encoder
  slip), so both runs fail their event check.
- Outside the sample path (software trip, readback, clock stop, resets and
  APB writes) the constrained-random test does not know to the cycle when a
  system level changes. Its model then keeps the stage entry in a window of up
  to ten clk_ref edges, and NOT_READY open where the ready level falls inside
  it, until reads of ESC_STATUS, ESC_TIMER and REF_CAUSE decide them.
- The speed filter proof runs at SAMPLE_W = 24 only, to keep it within the CI
  time. Widths 10 and 18 were proved once outside CI.
- The challenge-response proof reaches the sequence wrap through induction
  only. A bounded check started at the wrap did not finish, and the wrap
  cover job shows the wrap is reachable but checks no assertion.
- At W = 12, 14, 16, 19 and 22 the top bit of the reciprocal in the diverse
  channel is never set. Its width was kept, because narrowing it would change
  the multiplier split and the latency.
- The gate-level run is zero-delay, without SDF or timing checks, on the
  synthesized netlist of one build and one seed. It applies no short or paired
  rst_sys_ni pulses, which only the RTL tests do.
- The system reset relies on two conditions outside simulation. rst_sys_ni
  must stay low for the 1 ns minimum low time, because a shorter pulse that
  ends just before a clk_sys edge can reload the drivers for one cycle, and a
  rise near the edge that begins the last cycle of a reset can leave the reset
  request metastable for that cycle. The fall and rise paths are timed, but
  the request flop's resolution within one cycle is a synchronizer assumption,
  as for any two-flop synchronizer.
- The APB hold flop, which refuses an access phase held up after PREADY, is
  cleared by the system reset. A requester that keeps PENABLE high through a
  system reset of the block alone therefore completes its transfer a second
  time in the first cycle after the reset. The datasheet requires no such
  requester, and no test applies one.
- The unit port budget of syn/scu/unit.sdc was 40 % of the period at first. The
  encoder front end (-102 ps, configuration to loss_o) and the motion unit
  (-49 ps, disagree_o) missed it, and the budget was set to 30 %, where both
  met timing. The paths between the units are timed only in the top run.
- The register file cannot be a macro, because its encoder configuration
  output is an unpacked array, so the top lays it out again among its own
  cells.
- The layout check of every block counts a signal net as routed when it
  carries any wire, so a net left partly routed passes unless the router
  reports it as a violation. The check does not trace each net's
  connectivity.

## Lockstep Checker

tks_lockstep is a dual-core lockstep checker with rollback for the safety
microcontroller. It is usable without the supervisor and shares only the
primitives of rtl/common with it. The lead core talks to the system buses
through the checker, and the trail core runs SKEW cycles behind on the same
inputs. Every output of the trail core is compared with the lead core's output
of SKEW cycles earlier. Writes and reads with side effects are held until both
cores agree on them, and a difference rolls both cores back to a checkpoint
kept in a SECDED-protected shadow state. Its datasheet is the "Lockstep
Checker" part of doc/interface.rst.

### Block Diagram

```
                              clk_i domain (333 MHz)
  lead core ──► tks_ls_inject ──┬──► tks_ls_fetch ────────────────────────────► system fetch bus
                                ├──► tks_ls_dport (stage, queue, commit,
                                │     release, in-order responses) ──────────► system data bus
                                └──► tks_ls_skew ──┐
                                                   ▼
  trail core ─► tks_ls_inject ─────────► tks_ls_compare (two comparators per group,
                                          self-test) ──┬──► tks_ls_checkpoint
                                                       │     (staging, shadow state, SECDED)
  responses, irq_i, aux_i ──► lead core, and           ▼
      through tks_ls_skew to the trail core       tks_ls_recovery ──► flush, restore, restart,
                                                    (steps, retry,     fatal_o
  APB4 ──► tks_ls_regs ◄────────────────────────    fatal causes)
                │
                └──► irq_o
```

### Features

- Trail core SKEW cycles (1 to 4) behind the lead, with every lead input
  delayed for it and every lead output delayed for the comparators.
- Four compared groups (fetch request, data request, retire beat, aux
  outputs), two comparators per group built as separate instances, one of
  them on inverted data, with an agreement check and a walking self-test of
  every compared bit while the cores run.
- Data port with a two-entry request stage, memory windows, a queue of writes
  and device reads released only after both cores agree, in-order responses
  with posted writes and a read-response buffer.
- Checkpoint of compared instructions in a shadow state of NSTATE x 39 bits,
  restored with single-error correction, and a rollback sequence with a retry
  policy, a drain time-out and eight fatal causes.
- Parity on every register of the checker's own path to the system and the
  cores, SECDED where it feeds the shadow state.
- One-shot fault injection at the checker input, APB4 registers with a lock
  bit, and a register header (sw/tks_lockstep_regs.h).

### Parameters

The parameters of tks_lockstep are listed below. The shipped builds are the
default and the SKEW-NSTATE-QUEUE_DEPTH corners 1-32-4 and 4-64-12.

| Parameter       | Default | Range       |
|-----------------|---------|-------------|
| SKEW            | 2       | 1 to 4      |
| NSTATE          | 64      | 32, 64      |
| QUEUE_DEPTH     | 12      | 4 to 16     |
| MAX_BEATS       | 4       | 1 to 8      |
| MEM_WINDOWS     | 4       | 1 to 8      |
| MAX_OUTSTANDING | 4       | 1 to 8      |
| IRQ_W           | 16      | 1 to 32     |
| AUX_IN_W        | 8       | 1 to 32     |
| AUX_OUT_W       | 8       | 1 to 32     |
| STATE_RESET     | zeros   | NSTATE x 32 bits, equal to the cores' reset state |

### Verification

The testbench drives two Python models of a small core of the project's own
(dv/model/lockstep: instruction set, golden executor, pipelined cycle model
that follows the core contract, program generator) from the checker's core
ports, with random backpressure and response delays on both system buses and
nonzero STATE_RESET values. The oracle of every faulted run is the fault-free
run of the same program: the writes and device reads on the system data bus
are the same, in the same order, and the final architectural state of both
cores is the same. A transaction-level model of the checker
(dv/model/lockstep/checker_model.py) predicts the registers, rollbacks, fatal
causes and counters. Both were written from the datasheet. The data port has a
testbench of its own with a model of the ordering rules, and so does the
compare unit.

The top-level tests cover fault-free and constrained-random runs on every
shipped build, transient flips in every group of either core by the testbench
and by INJECT, the seven findings of the plan review (doc/design_review.rst),
every ordering rule and every row of the datasheet's table of requests that
meet, permanent faults, rollback disabled, faults during a device read, upsets
deposited in every protected store, the self-test passing and failing on a
stuck comparator bit, drain time-outs, a second fault in each recovery step,
resets alone, in mid-traffic, in each recovery step and with an access on
every port in the first cycle after, and answers that the system still owes on
either bus after a reset of the checker alone.

### Measured Results

The budgets below were measured by `make test` (dv/tests/tb_ls_budget.py,
which prints each figure as a BUDGET line) on the three shipped builds. The
rollback figure is the longest seen, from the flag to the lead core's restart
with nothing outstanding.

| Item                              | 1-32-4 | 2-64-12 | 4-64-12 | Target                          |
|-----------------------------------|--------|---------|---------|---------------------------------|
| Fetch latency added (cycles)      | 0      | 0       | 0       | 0                               |
| Memory read latency added         | 1      | 1       | 1       | 1, plus one per posted answer owed ahead |
| Fetch and data request stalls     | 0      | 0       | 0       | one of each per cycle           |
| Back-to-back write stalls         | n/a    | 0       | 0       | none at SKEW 4, QUEUE_DEPTH 12  |
| Detection (cycles)                | 2      | 3       | 5       | SKEW + 2 (3, 4, 6)              |
| Rollback (cycles)                 | 38     | 70      | 71      | NSTATE + MAX_BEATS + SKEW + 16 (53, 86, 88) |

The two Murphi models of the data port pass under `make model` (outside CI):
the message-level model in 2,511 states (below 1 s) and the pipeline model in
939,325 states (43 to 51 s on two threads). `make coverage BLOCK=lockstep`
measured 100 % of the lockstep RTL lines (898) and branches (3,115) after the
waivers in dv/coverage_waivers.txt, and hit all 29 reachable cover points. The
cover point of a read and a write of one address in one cycle of the RAM
wrapper is left out of that count, because the checkpoint reads the shadow
state only in RESTORE, when nothing writes it (asserted). `make
mutants BLOCK=lockstep` killed 25 of the 30 mutants of dv/mutants/lockstep.tsv
with their tests, 3 were proved equivalent and 2 are waived with their
reasons. `make formal BLOCK=lockstep` proves, without a depth bound, the skew
lines exact at SKEW 1 and 4, the recovery step order and rollback bound at
NSTATE 32 and SKEW 1, and the data port's rules at QUEUE_DEPTH 4,
MAX_OUTSTANDING 2 and four word addresses: no write issued before both of its
compares or after a flag, every committed write issued across a rollback,
nothing lost, duplicated or reordered, presented requests held unchanged, and
answers in request order. Those data port proofs reduce data to tag bits and
start from reset only.

`make synth BLOCK=lockstep` synthesizes the default build hierarchically to
34,405 cells and 5,695 flops, against the plan's estimate of about 5,000 flops.
Before placement the worst setup slack is +576 ps at the slow corner and
+898 ps at the fast one, both from sys_data_rsp_valid_i to the next system
data request, and the worst hold slack is +67 ps and +31 ps. The eight
comparators stay separate modules in the netlist.

### Layout

Below 40,000 cells the checker is laid out whole. `make pnr BLOCK=lockstep`
takes the default build through the stock OpenROAD flow from
syn/lockstep/config.mk and syn/lockstep/constraint.sdc, with clk_i at
3,000 ps and separate minimum and maximum delays on every port. Hold is
repaired to a margin of 20 ps at clock tree synthesis and after global
routing. The figures below were measured on the current RTL by one run of the
target from an empty build folder, with no step resumed by hand and
NUM_CORES = 3 on an eight-core machine shared with the layouts of the other
blocks (signoff timing after detailed routing, worst clk_i slack in ps, cells
without fill and tap cells). Its signoff timing and checks were then redone by
`make pnr BLOCK=lockstep SIGNOFF=1` with the current layout script, which adds
the clock period, check_setup and port delay checks, and the run passed them.

| Run (`make pnr BLOCK=lockstep`) | Cells  | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Unrouted |
|---------------------------------|--------|------------|----------|----------|---------|---------|-----|----------|
| tks_lockstep, whole             | 36,458 | 5,129.1    | +344.9   | +797.4   | +60.2   | +28.1   | 0   | 0        |

The run took 7,731 s (2 h 9 min), of which detailed routing took 1 h 43 min
and a peak of 11.3 GB. That includes 23 minutes in which the detailed routing
was held stopped, so that the routing of the supervisor's top had the memory.
Clock tree synthesis added 2,318 hold buffers for the margin, and detailed
routing reached zero violations after four iterations. The SS libraries are
read at WC and the FF libraries at BC.

### Gate-Level Run

`make gls BLOCK=lockstep` synthesizes the default build flat (34,102 cells,
with the eight comparators kept as modules) and runs one cocotb test on the
netlist in Icarus Verilog with the platform's cell models, every flop starting
from X. The test runs the directed program dv/tests/cases/lockstep/smoke.s with
backpressure and response delays on both buses. After the last device read of
the program it arms INJECT on a retire beat of the trail core, and the checker
rolls back once. The system data bus events and the final state of both cores
are checked against the golden executor, and the counters, CAUSE and
MISMATCH_GROUP against the one rollback. The same test then runs on the RTL in
Verilator, and the target fails unless the netlist run matches it in every
cycle after reset (the control outputs, and every payload while its valid is
high), in the bus events, in the recovery steps and in eight registers read at
the end. The results below were measured by one run of the target, which took
207 s.

| Item (`make gls BLOCK=lockstep`)                            | Result        |
|-------------------------------------------------------------|---------------|
| Cycles run (after reset)                                    | 379 (373)     |
| clk_i edges checked for unknown control outputs, unknown found | 747, none  |
| Rollbacks, system data bus events                           | 1, 17         |
| Cycles after reset that differ from the RTL run             | 0 of 373      |

The control outputs checked are the fetch and data request readies, the
response valids, flush, restore valid and restart of both cores,
sys_fetch_req_valid_o, sys_data_req_valid_o, fatal_o, irq_o, pready_o and
pslverr_o. All of them were known from the first clock edge in reset.

### Known Issues

- A memory read that waits while a committed write takes the system data bus
  first adds 2 cycles beyond the answers owed ahead of it, against the read
  latency target of 1. The queue head goes first by the ordering rules, so the
  target does not hold in that case. The budget test lists it as a known issue.
- Two lockstep mutants are waived: one in a simulation-only collision check of
  the RAM wrapper, one whose out-of-range index Verilator masks, so that no
  simulation can see it.
- The flop count (5,695) exceeds the plan's estimate of about 5,000.
- The gate-level run is zero-delay, without SDF or timing checks, on the flat
  netlist of the default build and one program.

## FOC Current Controller

tks_foc is the field-oriented current controller of a traction inverter with
a dead-time-safe three-phase PWM. It is usable without the other blocks and
shares only the primitives of rtl/common with them. Once per update it takes a
set of ADC samples with the rotor angle and speed, transforms the currents
into the rotor frame, runs a PI controller with decoupling and conditional
integration on each axis, limits the voltage vector to what the DC link can
deliver, rotates it back with the angle advanced for the control delay and
turns it into three compare values by min-max space-vector modulation. A
center-aligned carrier loads the compare set at its update points, and a
dead-band unit per leg drives the gates. Its datasheet is the "FOC Current
Controller" part of doc/interface.rst.

### Block Diagram

```
                                 clk_i domain (333 MHz)
  adc_*_i, pos_*_i ──► tks_foc_sense ──token──► tks_foc_loop ◄──► tks_foc_rotate
       ▲               (trim, checks,           (Clarke, shared    (iterative CORDIC,
       │                time-out)                multiplier,        Park and inverse
       │                   │ causes              tks_foc_pi: PI,    Park passes)
       │                   │                     limit, root)
  adc_trig_o               ▼                        │
       ▲             tks_foc_trip ◄── trip_ni       ▼
       │             (latch, filter,        tks_foc_modulator (reciprocal,
       │              cut flop) ──┐          min-max, minimum pulse)
       │                 │ safe   │                 │ pending set
  tks_foc_pwm ◄──────────┼────────┼─────────────────┘
  (carrier, update       ▼        ▼
   points, run state) ─► tks_foc_deadband x 3 ──► AND cells ──► pwm_high_o, pwm_low_o
  APB4 ──► tks_foc_regs ──► configuration, irq_o
```

### Features

- Offset trim, two- or three-phase current reconstruction, over-current,
  phase-sum and DC-link checks on every set that arrives while running,
  dropped ones included, and a sample time-out counted from the oldest
  unanswered trigger.
- Clarke and Park with 1/K of the rotator folded into the constants, PI on d
  and q with decoupling feed-forward and conditional integration, 40-bit
  integrators that keep the whole of Ki x error, a voltage limit with d
  priority and a one-bit-per-cycle square root, and an angle advance scaled by
  the cycles per update.
- One iterative CORDIC rotator of 20 micro-rotations, one per cycle, that
  takes one vector at a time and serves both passes of an update.
- Min-max modulation normalized by a DC-link reciprocal from a seed table and
  two Newton steps, compare values clamped and held to the minimum pulse.
- Center-aligned carrier with valley and optional peak updates, compare sets
  loaded whole with the PERIOD, DOUBLE and trigger delay they were computed
  for, and exactly one ADC trigger after every update point.
- Dead time on every hand-over of every leg, also into and out of the safe
  states OFF, ASC_LOW and ASC_HIGH, and a hardware trip input that cuts all six
  gates without a clock edge.
- APB4 registers with lock, stopped-only fields, keyed trip clear and software
  trip, sticky events, saturating counters, and a register header
  (sw/tks_foc_regs.h).

### Parameters

The block has one parameter. The shipped builds are ADC_W = 12 (the default),
10 and 16.

| Parameter | Default | Range    |
|-----------|---------|----------|
| ADC_W     | 12      | 10 to 16 |

### Verification

The transaction-level model (dv/model/foc/update_model.py) computes each
update bit for bit from the datasheet's formats, and a cycle model
(dv/model/foc/cycle_model.py) predicts the carrier, update points, compare
loading, dead time, safe states, trips and triggers cycle by cycle. Both were
written from the datasheet. NumPy in double precision is the independent
reference of the accuracy figures. A closed-loop test connects the RTL to a
NumPy model of a permanent-magnet synchronous motor through the gate pins,
measuring each leg's on time per period, and compares the currents with a
double-precision controller driving the same motor.

The top-level tests check every update against the model in CURRENT, VOLTAGE
and DUTY modes, the gates against the cycle model, every trip cause in every
safe state, trip_ni pulses of 1 to TRIP_FILTER + 4 cycles at random carrier
phases and with the clock stopped, an ADC that stops answering, over-current
in dropped sets, PERIOD and DOUBLE changed while running, PERIOD, DOUBLE and
TRIG_DELAY raised and lowered while running with one trigger checked at every
update point, duty 0, PERIOD and values around MIN_PULSE across update points,
the register rules, every mode change, the rows of the datasheet's table of
requests that meet, and resets in mid-update, during a dead time and during an
active short circuit with an access on every port in the first cycle after.
The rotator and the dead-band unit have testbenches of their own.

### Measured Results

The accuracy was measured by `make test` (dv/unit/foc/test_foc_model_accuracy.py)
on 20,000 random operating points at each shipped ADC_W, against NumPy in
double precision. The RTL matched the model on every update of the top-level
update test, and the iterative rotator matched it on 20,000 vectors sent back
to back (one every 19 cycles, each result 20 cycles after its vector), on
8,000 vectors with random gaps, after 2,000 flushes and on 570 corner vectors
(dv/unit/foc/test_foc_rotate.py).

| ADC_W | id, iq worst error (LSB of 18 bits) | Compare values in VOLTAGE mode, worst error (counts) | Misses |
|-------|--------------------------------------|------------------------------------------------------|--------|
| 12    | 0.544                                | 1.20                                                 | 0      |
| 10    | 0.554                                | 1.19                                                 | 0      |
| 16    | 0.549                                | 1.30                                                 | 0      |

The budgets below were measured by `make test` (dv/tests/tb_foc_budget.py,
which prints each figure as a BUDGET line) at ADC_W = 12, with DEADTIME 12 and
TRIP_FILTER 1, 4 and 16.

| Item                                             | Measured              | Budget                 |
|--------------------------------------------------|-----------------------|------------------------|
| Update latency, sample set to complete set       | 93 cycles             | 128                    |
| Update rate at PERIOD 256 with DOUBLE            | 62 of 62 update points | every point           |
| Digital trip, over-current set to gates off      | 3 cycles              | 4                      |
| HARDWARE latched after trip_ni falls             | TRIP_FILTER + 2       | TRIP_FILTER + 3        |
| Gates with the clock stopped                     | off at once           | off                    |
| Dead time on an uncut hand-over                  | exactly 12            | DEADTIME               |

These figures were measured again on the iterative rotator and the split loop,
and none of them moved. The closed-loop test (dv/tests/tb_foc_motor.py, `make
test`) ran 2,241 updates over 8.1 electrical turns. The currents stayed within
0.00065 pu of the double-precision reference, the steps of the q and d
currents overshot by at most 0.0012 pu, recovery after voltage-limit
saturation and the DC-link steps by at most 0.0162 pu, and PERIOD and DOUBLE
changed while running moved the current by at most 0.006 pu (bounds 0.01 and
0.02 pu).

`make coverage BLOCK=foc` measured 94.6 % of the block's RTL lines (1,112 of
1,175) and 94.2 % of its branches (2,831 of 3,004) with no waiver, and hit all
20 cover points. `make formal BLOCK=foc` proves, without a depth bound, that
the dead-band unit never turns both gates on and keeps at least DEADTIME
cycles with both off before every turn-on for any request sequence (DEADTIME
of 12 bits by k-induction, and of 4 bits by pdr), that a latched trip holds
the safe state until a successful clear and that the gate cut is released only
under its rule, and that the PWM unit changes its active compare set only at
update points, as a whole and with its PERIOD and DOUBLE, with every reference
stretch not ended by a trip at least MIN_PULSE long, and that its trigger
delay always lies below its PERIOD with exactly one trigger for every update
point that stays RUNNING through its half-period (PERIOD of 4 bits, pending
sets assumed to obey the minimum-pulse rule and to keep their trigger delay
below their PERIOD). `make mutants BLOCK=foc` killed
21 of the 30 mutants of dv/mutants/foc.tsv with their tests, 7 were proved
equivalent by the proofs of formal/foc/equiv and 2 are waived with their
reasons in the table.

`make synth BLOCK=foc` synthesizes the default build hierarchically to 36,174
cells and 3,598 flops, below the budget of 40,000 cells. Before placement the
worst setup slack is +650.8 ps at WC and +798.1 ps at BC and the worst hold
slack +70.4 ps and +32.3 ps. The path from trip_ni through the cut flop's
clear pin to the gate pins is timed, with +691.1 ps of setup slack against its
one-period budget. The cells of each unit are listed below.

| Unit                                              | Cells  |
|---------------------------------------------------|--------|
| tks_foc_loop (sequencer, copy, front steps)       | 5,281  |
| tks_foc_mul (shared multiplier)                   | 4,481  |
| tks_foc_pi (PI, voltage limit, integrators)       | 5,356  |
| tks_foc_isqrt (square root)                       | 655    |
| tks_foc_modulator                                 | 9,147  |
| tks_foc_regs                                      | 4,512  |
| tks_foc_rotate                                    | 3,240  |
| tks_foc_sense                                     | 1,714  |
| tks_foc_pwm                                       | 986    |
| tks_foc_deadband, three instances                 | 534    |
| tks_foc_trip with its synchronizers and AND cells | 266    |
| Top level                                         | 2      |
| Total                                             | 36,174 |

The first synthesis, with a rotator pipelined over 20 stages that took one
vector per cycle, gave 49,009 cells, of which the rotator held 16,502. An
update sends the rotator only two vectors, so it is now iterative, with one
micro-rotation per cycle, the same results and the same 20-cycle latency.

`make gls BLOCK=foc` synthesizes the default build flat (32,268 cells) and runs
one cocotb test on the netlist in Icarus Verilog with the platform's cell
models, every flop starting from X. The test runs five updates in DUTY mode and
five in CURRENT mode, each checked against the model, then a software trip and
its clear. pwm_high_o, pwm_low_o, adc_trig_o, irq_o, state_o, pready_o and
pslverr_o were known at every one of 85,090 clock edges after reset, and
already from the first edge in reset. The output trace, every APB access (120),
the triggers (10) and the sample sets (10) matched the RTL run of the same
test. The whole target took 990 s.

### Layout

`make pnr BLOCK=foc` lays the default build out whole with the stock
OpenROAD flow, from syn/foc/config.mk and syn/foc/constraint.sdc, at 333 MHz
with the WC and BC corners and separate minimum and maximum delays on every
port. trip_ni is timed to the gate pins as a pin-to-pin path through the clear
pin of the cut flop, and the target checks that every stage's SDC keeps the
clear arcs enabled and the trip exceptions.

The figures below were measured on the current RTL by one run of the target
from an empty build folder, with no step resumed by hand and NUM_CORES = 4 on
an eight-core machine shared with the layout of the lockstep checker (signoff
timing after detailed routing, worst clk_i slack in ps, cells without fill and
tap cells). Every net is routed and the router reports no DRC violation.

| Run (`make pnr BLOCK=foc`) | Cells  | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Unrouted |
|----------------------------|--------|------------|----------|----------|---------|---------|-----|----------|
| tks_foc, whole             | 35,908 | 4,762.0    | +301.7   | +770.0   | +58.8   | +25.4   | 0   | 0        |

The trip path from trip_ni to pwm_high_o and pwm_low_o has +620.5 ps of setup
slack at WC and +406.6 ps of hold slack at BC, and every stage's SDC kept the
clear arcs and the trip exceptions. The run took 4,984 s, of which detailed
routing took 58 minutes at a peak of 11.1 GB. That includes 11 minutes in
which the detailed routing was held stopped, so that the routing of the
lockstep checker had the memory. Clock tree synthesis added 350 hold buffers,
and detailed routing reached zero violations after four iterations.

### Known Issues

- The path from the sample checks through the trip unit's clear condition to
  pslverr_o is combinational within one cycle. It is timed, and the worst path
  into pslverr_o has +650.8 ps of setup slack at WC before placement.
- A TRIG_DELAY lowered while running brings one trigger closer to the one
  before it, and a trigger that meets a pending conversion trips
  SAMPLE_TIMEOUT. The block cannot know the ADC's conversion time, so the
  datasheet leaves the size of each step to software.
- Two mutants are waived (rows 21 and 26 of dv/mutants/foc.tsv). An induction
  proof of row 21 did not finish in ten minutes, and row 26 spans the
  multiplier schedule of a whole update.
- The gate-level test waits about 33,000 cycles for the first valley at the
  reset PERIOD, so it is slow (about 16 minutes).
- The block is not released yet, although its layout and its gate-level run
  now pass on the current RTL.
