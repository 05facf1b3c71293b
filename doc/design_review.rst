===========================
Tokoroa-SCU Design Review
===========================

.. sectnum::

Plan Review
===========

The architecture plan was reviewed before design work by reviewers who had
no part in it. They worked concrete cases through the plan and reported only
faults they could show. The plan was then fixed. The table below keeps each
finding with the fix and the test or run that covers it. Test names refer to
the cocotb tests in dv/tests/tb_safety.py and dv/tests/tb_sample.py, the
pytest items in dv/tests/test_model_accuracy.py and dv/unit/atan2, and the
SymbiYosys jobs in formal/scu/.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
1  ARMED, software sets and at once clears the     High     No cause is cleared while the escalation is  test_trip_then_clear_while_armed, formal job
   software trip. No clk_ref edge sees the short            ARMED as seen in its domain                  tks_escalation (a cause latched in ARMED
   summary and the pins re-energize                                                                      reaches STAGE1)
2  A system reset alone while ARMED leaves the     High     The system-ready level crosses to the        test_system_reset_while_armed_then_command
   bank unlocked with default limits, and a                 reference side, ARM needs it, and its fall
   command write re-energizes the pins                      in ARMED is a cause. The pin registers also
                                                            need it (see the review of the changes, case 13)
3  Speed filter on an integer state has a dead     High     State with 16 fraction bits and an exact     test_speed_filter_limit_k0_forward,
   band of up to 2^k - 1 ulp per sample, so                 update form (refined by case 1 below)        test_speed_filter_limit_k0_reverse,
   overspeed never trips at k = 4                                                                        test_speed_filter_limit_k15_forward,
                                                                                                         test_speed_filter_limit_k15_reverse
4  Motor and governor angles compared modulo one   High     Positions compared through a programmed      test_ratio_creep_and_align,
   turn diverge within millimetres                          ratio and offset, ALIGN at standstill        test_injected_disagreement_trips (default and
                                                                                                         HAS_ENC1 = 0), test_same_encoder_random_pairs
5  A CRC pass straddling the last configuration    Medium   Any write to a covered word, the reference   test_configure_lock_arm_back_to_back,
   write completes with an old word after lock              or the lock restarts the pass, and only a    test_latency_system_config_upset,
   and latches a false CRC cause                            pass started after it counts                 test_latency_reference_config_upset
6  Encoder 0 stops at speed and the unwrap folds   High     Referenced flag lost on stale, amplitude     test_stale_gap_then_resume
   2.5 turns into half a turn, so the door zone             fault, disable and reset; unreferenced
   is judged on a position 5 m wrong                        counts as outside the door zone and blocks
                                                            ARM; preset allowed when not ARMED
7  A short system reset between serving a          High     Tagged toggle bridge, at most once,          test_system_reset_in_each_bridge_phase,
   request and its acknowledge lets the next                refusal until back in step, sticky late      test_reference_clock_stopped_in_each_bridge_phase,
   access complete with the old response                    completion, reads without side effects       test_system_reset_around_kick_in_stage_two
8  Normalization, negation of -2^(W-1) and the     High     Two integer guard bits on x/y. In the        test_atan2_unit (directed corners, both
   CORDIC gain overflow one guard bit, and the              diverse channel r carries an integer bit     channels, every width), test_corners,
   diverse channel reaches r = 2 and z = 1                  and its tables cover the closed intervals.   test_top_level_corners,
                                                            z never exceeds 1, so it is not saturated    test_quotient_never_above_one,
                                                            (Review of the Landed RTL, case 3)           test_reciprocal_two_reach
9  Clock loss reaches the pins in about 93 and 61  High     Missing-edge detector in each direction      test_latency_reference_clock_stopped,
   cycles through the windowed meters                                                                    test_latency_system_clock_stopped
10 A configuration upset is found only after a     High     Latency counted from port or injected        test_latency_system_config_upset,
   full scan, and a wrong token takes 54 to 68              events, four words per cycle in the system   test_latency_reference_config_upset,
   cycles                                                   bank, one-cycle CRC in the reference bank,   test_latency_wrong_token,
                                                            live causes in the reference enable          test_latency_repeated_token,
                                                                                                         test_latency_out_of_order_token,
                                                                                                         test_latency_late_kick
11 The CORDIC error sum with W - 1 iterations is   Medium   Recurrence over the built iteration count,   test_exhaustive_w10, test_random, elaboration
   1.22 to 1.43 ulp                                         elaboration-time bound check, W + 1          check in tks_cordic_atan2
                                                            iterations
12 A free-running prescaler makes the stage-two    Medium   Watchdog prescaler restarts at each window,  test_stage_two_delay_prescale_0,
   delay vary by one tick                                   escalation prescaler restarts at STAGE1      test_stage_two_delay_prescale_255,
                                                            entry                                        test_stage_two_delay_prescale_random
== =============================================== ======== ============================================ ==============================================

Second Review
=============

A second reading of the plan against the requirements found the cases below.
Each held for the plan as it was written.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
1  With k = 15 and a step of -1 on every fourth    High     The filter state keeps k more fraction bits: test_slow_speed_k15_reverse,
   sample the plan's filter returns to zero and             u' = u - (u >>> k) + step * 2^16 and         test_slow_speed_k15_forward
   overspeed is missed, while the other                     v = u >>> k
   direction reads twice the speed
2  The door zone is locked while ARMED, so the     High     ZONE_CENTER is a keyed runtime register      test_zone_center_moves_between_landings,
   doors can open at one landing only                       outside the lock and the CRC, writable only  test_zone_center_complement_upset
                                                            while the doors are closed, stored with its
                                                            complement
3  ALIGN changes a locked, CRC-covered offset, so  High     ALIGN_ADJ is a runtime register outside the  test_align_while_armed_then_upset
   the next CRC pass trips at a normal stop                 lock and the CRC, with its complement
4  An asynchronous system reset can corrupt the    High     The internal system reset is asserted from   test_system_reset_around_kick_in_stage_two
   surviving fault record and a bridged access              a clk_sys flop, and the bridge request and
   being captured                                           payload are reset only by the reference
                                                            reset
5  Stage two never happens when clk_ref stops,     High     Backup stage-two timer on clk_sys, reset     test_backup_reset_pulse_on_reference_clock_loss,
   and a stop in STAGE2 holds the reset request             only by the reference reset, which also      test_reference_clock_stop_in_stage_two
   high for good                                            gates the reference request at the pin
6  Invalid samples restart the stale timer, so     High     The stale count restarts only on a valid     test_invalid_samples_do_not_restart_stale
   the position slips a whole turn unnoticed                sample
== =============================================== ======== ============================================ ==============================================

Review of the Changes
=====================

The changes above were reviewed in the same way, by a reviewer who read only
the requirements, the plan, the earlier findings and the datasheet. Case 13
was found by a top-level test and is kept here with the others.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
1  clk_sys stops at speed and resumes after the    High     A latched system clock cause takes the       test_latency_system_clock_stopped; the reset
   reset request, so the stale counters saw no              position reference away; the synchronous     stretch is covered by no test yet
   gap and the unwrap folds the movement, while a           reset is stretched by a flop set from
   reset pulse without clk_sys is lost                      rst_sys_ni until clk_sys runs
2  A short clk_ref pause starts the backup timer,  High     The reference request is ignored only while  test_reference_clock_pause_cancels_backup
   which then gates the reference request until             the clock condition is present, the timer
   power-on                                                 is cancelled if the condition clears, and
                                                            it restarts on the next loss
3  The backup timer depends on the system-side     Medium   Meter, Gray counter and synchronizers on     test_backup_timer_survives_system_reset,
   meter and limits that a system reset clears              the reference reset, limits copied at the    test_system_reset_keeps_clock_meters
                                                            start of the timer
4  After a reference reset the bridge refuses      Medium   The system-side meter restarts with the      test_reference_reset_alone_mid_traffic,
   longer than stated                                       reference reset and starts judging at the    test_reference_access_refused_in_reference_reset
                                                            first advance of the reference counter
5  Accesses ended early by a bad clock or a        Medium   ERR.LATE and ERR.TIMEOUT outcomes stated     test_reference_clock_stopped_in_each_bridge_phase,
   reference reset have no defined ERR.LATE                 for each case                                test_system_reset_in_each_bridge_phase
6  A LOCK rewrite while ARMED restarts the CRC     Medium   A lock write that sets no new bit has no     test_lock_rewrite_while_armed_keeps_pins
   pass, so the system-ready level and the pins             effect
   drop for nine cycles
7  The acknowledge synchronizer reset is not       Low      It is on the reference reset only            test_system_reset_in_each_bridge_phase
   stated
8  The same-encoder claim was stated on the true   Low      Stated on each channel's own step, with      test_same_encoder_random_pairs
   step instead of each channel's step                      equal presets
9  The speed filter is a single-cycle 56-bit loop  Low      The state is kept in carry-save form with a  formal job tks_motion_track, make synth
                                                            pending carry every 16 bits
10 ALIGN does not zero the difference when         Low      ALIGN is refused on a saturated difference   test_align_refused_on_saturated_difference
   XC_DIFF saturates or ALIGN_ADJ wraps                     or an overflowing sum
11 The reference-clock-stopped budget does not     Low      Budget stated as REFCLK_MISS + 8, usable     test_latency_reference_clock_stopped
   follow REFCLK_MISS                                       range 15 to 40 stated
12 A REF_LOCK rewrite could restart the watchdog   Low      Only the change of the WDG bit from 0 to 1   formal job tks_wdg
   window                                                   starts a window
13 After a system reset alone while ARMED the      High     The pin registers also need the              test_system_reset_while_armed_then_command
   synchronized armed level is still high for a             system-ready level
   few reference cycles, and a command write
   re-energizes the pins
== =============================================== ======== ============================================ ==============================================

Review of the Landed RTL
========================

The RTL and tests of the complete block were read against the datasheet. The
findings, their fixes and the tests that cover them are listed below.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
1  After 2^32 window starts the sequence number    High     The first-window state is a flag of its      test_sequence_wrap, formal job tks_chal_resp
   is zero again and was taken as "no window                own. SEQUENCE counts modulo 2^32 and the     (prove mode, every counter value),
   yet". No kick is valid in that window and the            window with sequence 0 is an ordinary        formal job tks_chal_resp_wrap (cover)
   next has no previous token (about 8 days at              window
   PRESCALE 255 with 16-tick windows)
2  A system reset while clk_ref is stopped         High     The meter and the backup timer read copies   test_system_reset_never_delays_backup_reset
   returns the meter limits to their defaults,              of the monitor limits that hold from a
   drops the missing-edge condition for a few               system reset until the MON lock is set
   cycles and restarts the backup timer with                again
   BACKUP_DELAY = 2^32 - 1
3  The diverse channel has no elaboration-time     Medium   Budget split as in the reference article     test_error_budget (every W from 10 to 24),
   error bound, and its quotient saturation can             and asserted below one ulp at elaboration.   test_quotient_never_above_one,
   never be reached                                         A sweep of every normalized a shows z <= 1,  test_reciprocal_two_reach
                                                            so the saturation was removed and the bound
                                                            is asserted
4  The stretch of a rst_sys_ni pulse while         Medium   None in the RTL. The test found the exit     test_reset_stretch_while_clock_stopped
   clk_sys is stopped is covered by no test                 edge and NMI after a stage entry while
                                                            clk_sys was stopped unstated, and both are
                                                            now in the datasheet
5  The top-level tests are directed, with random   Medium   Constrained-random test on fixed seeds with  test_random (tb_random), event counts among
   phases and values only                                   the model as the only source of expected     the cover points of make coverage
                                                            values
6  CI takes about 27 minutes on eight cores and    Low      Each Verilator configuration is built once   .ci/run timed on eight cores and on two
   would not fit two cores                                  and shared, and the compile cost is cut      (README)
7  Coverage figures come from a hand-written       Low      verilator_coverage and lcov give the         make coverage
   parser, its waivers are tied to line numbers,            figures, waivers are anchored to source
   and assertion labels follow two schemes                  text, one label scheme
8  tks_pkg.sv and tks_scu.sv were not Verible-     Low      Both reformatted. make lint checks the       make lint
   formatted                                                format of every RTL file
9  The monitor copies in the fault manager         Low      Both take their reset values from one        make lint, make elab,
   repeated the reset values of the monitor                 constant of the package                      test_register_reset_values,
   registers, and nothing kept the two equal                                                             test_system_reset_never_delays_backup_reset
10 Whether channel results in flight when an       Low      Stated to the cycle. Angles that reach the   test_result_before_amplitude_condition,
   amplitude or stale condition drops a position            motion unit before the condition are         test_result_with_amplitude_condition,
   reference still update XC_DIFF and raise                 checked, later ones are not. The model       test_result_before_stale_condition,
   DISAGREE was unstated, and the random test               predicts XC_DIFF and DISAGREE exactly        test_result_with_stale_condition (W = 18 and
   accepted either outcome                                                                               24), test_random
11 What the reference side records when the fault  Low      Stated for one edge and one edge apart, with test_not_ready_with_fault_at_one_edge,
   summary and the fall of the system-ready level           the 3 ns crossing window. The model keeps    test_not_ready_after_fault_one_edge_later,
   arrive at one clk_ref edge was unstated, and             both outcomes only inside that window        test_random
   the random test accepted NOT_READY either way
12 With seed 204 the random test stops after a     Medium   The test passes the level change to the      test_random seed 204 (now in CI),
   reference reset in mid-traffic while ARMED,              model before the reset. A fall of the        test_nmi_reference_reset_after_nmi,
   nmi_o reading 1 against 0 in the model. The              synchronized armed level without a rise of   test_nmi_reference_reset_with_entry_in_flight,
   test gave the model the samples accepted before          the stage level, which only the reference    test_nmi_reference_reset_before_entry,
   the reset but not the stage entry their                  reset causes, also raises NMI, as the        test_nmi_reference_reset_while_armed,
   disagreement had caused, and the RTL was right.          datasheet now states                         test_nmi_reference_reset_after_clear
   The datasheet left open an entry cut off by the
   reset before its stage level crossed, which
   raised no NMI
13 Exploration seeds 1015, 2001, 2005, 2006 and    Low      The test passes the level change before      test_random on the 40 exploration seeds
   2008 stopped on faults of the test itself. The           either reset, checks no latency for an event
   model missed the level change of the samples it          after a reset in the same burst and brings a
   was given before a system reset, the latency             due stale condition in after each kick. The
   check expected a pin fall after a reset had              model records only conditions still present
   already dropped the pins, the model recorded a           once the record leaves reset and refuses a
   condition that ended while the record was held           recovery at the stage-two tick
   in reference reset, a kick opened a window
   before a stale condition already due had
   reached the model, and the model accepted a
   recovery at the stage-two tick
14 A rst_sys_ni pulse that meets fewer than two    High     The reset synchronizer reports its held      test_short_system_reset_while_armed,
   clk_sys edges, also one while clk_sys pauses,            request, and every flop on the raw pin loads test_nmi_stage_rise_in_long_system_reset,
   drops brake_en_o and chain_en_o, which rise              its reset value from the fall until the      test_nmi_stage_rise_after_reset_between_edges,
   again at the next edge with no ARM. The driver,          domain has left reset. The NMI edge detector test_nmi_stage_rise_after_reset_across_edge,
   armed and NMI flops on the raw pin could leave           holds over the same time. The request flop   test_nmi_system_reset_after_nmi,
   their clear with D = 1 at any phase, and the             is cleared only while both synchronizer      test_nmi_reference_reset_early_in_system_reset,
   constraints timed that release against an input          stages are low, which mask its release for a test_nmi_reference_reset_late_in_system_reset,
   delay an asynchronous pin never has. A second            cycle. rst_sys_ni has a minimum low time of  test_nmi_reference_reset_after_system_reset,
   pulse ending at the exit edge could release the          1 ns, and the fall's path to the D pins is   test_reset_pulse_pairs_while_armed,
   request flop unmasked, and a pulse shorter than          timed against it instead of a clock          make synth and make pnr (rst_sys_ni fall check)
   the fall's path to the D pins could still
   reload the drivers
15 PRDATA follows PADDR while PSEL is low and in   Medium   The read data of the system bank is gated    test_prdata_zero_while_idle,
   the setup phase, so an interconnect that ORs             with PSEL and PENABLE at the final AND,      test_prdata_in_system_reads,
   the read data of its slaves returns wrong data           after the read mux                           test_prdata_zero_in_writes_and_refused_reads,
                                                                                                         test_prdata_in_bridged_reads, test_prdata_back_to_back
== =============================================== ======== ============================================ ==============================================

Lockstep Checker Plan Review
============================

The plan of ``tks_lockstep`` was given, with the requirements alone, to a
reviewer who had no part in it. The reviewer worked ordinary operation,
limits, errors and the budgets through it. Each finding below held for the
plan as written, and the plan was changed before the units were designed.
Test names refer to the cocotb tests in dv/tests/tb_ls_*.py, run by the pytest
entries dv/tests/test_ls_top.py and dv/tests/test_ls_checks.py on every
shipped lockstep build, and formal jobs to the SymbiYosys jobs in
formal/lockstep/.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
L1 A store corrupted by the same fault is          High     From the flag until the trail core restarts, test_requests_in_flag_cycle (store and device
   presented in the flag cycle. The request stage           the request readies of both cores are low.   read in the flag cycle and the cycle after,
   takes it after the flush has dropped the                 The flush empties the request stage and      system writes equal to the fault-free run),
   uncommitted entries, and after the restart               restarts the request-to-retire link from     pipeline model ls_dport_pipe (flag-cycle
   every commit is paired one entry off                     zero                                         request, stage kept across the flush),
                                                                                                         formal job tks_ls_dport
L2 An instruction writes two state entries. The    High     MAX_BEATS in the core contract. Beats are    test_last_beat_of_multibeat (multi-beat
   first beat compares equal and reaches the                held per instruction and reach the shadow    instruction and trap entry, final state equal
   shadow, the last beat mismatches, and the                state only after the last beat compared      to the fault-free run)
   instruction runs again on half-updated state             equal. A flush discards an incomplete one
L3 The shadow resets to zeros while the cores      High     STATE_RESET parameter tied to the cores'     test_first_beat_after_reset (nonzero
   reset a register to a nonzero value, so a                reset state, loaded into the shadow state    STATE_RESET in every build)
   fault on the first instruction restores a                in START
   state the fault-free run never had
L4 R1 owed, W2 posted, R3 follows, and the system  High     Responses in request order, one per cycle,   test_answers_back_to_back_with_posted_write,
   answers R1 and R3 back to back. R3's data has            posted answers wait their turn, read data    test_responses_in_order_random, pipeline model
   nowhere to go and the core waits forever                 waits in a read-response buffer of           ls_dport_pipe (required case), formal job
                                                                                                         tks_ls_dport (answers in request order)
                                                            MAX_OUTSTANDING entries bypassed when empty
L5 A one-entry stage needs a combinational ready   Medium   Two-entry request stage with a registered    test_budget_throughput (one read per cycle,
   from the system, and a queue of 8 stalls                 ready, retire within two cycles of the       back-to-back writes at SKEW 4 without a
   back-to-back writes one cycle in nine at SKEW 4          answer in the core contract, QUEUE_DEPTH     stall, both measured)
                                                            default 12
L6 A flush makes the core withdraw a fetch the     Medium   A request presented to a system bus stays    test_flush_with_system_ready_low (bus protocol
   system has not accepted, and the pass-through            until accepted, held by the checker across   checkers on both system ports), formal job
                                                                                                         tks_ls_dport (presented request held)
   withdraws it from the system bus                         a flush, its response dropped
L7 The comparators tap the core ports, so an       High     Parity on every checker register on the      test_upset_request_stage,
   upset in the request stage, queue or read                lead's path to the system and on the         test_upset_queue_not_committed,
   buffer sends wrong data to the system or to              response path, SECDED before staging. An     test_upset_queue_committed,
   both cores unseen                                        error on an uncommitted request or a         test_upset_held_fetch, test_upset_read_buffer,
                                                            response rolls back, on a committed write    test_upset_staging_data,
                                                            is fatal QUEUE                               test_upset_staging_index,
                                                                                                         test_upset_shadow_single,
                                                                                                         test_upset_shadow_double
== =============================================== ======== ============================================ ==============================================

The reviewer recomputed the detection bound (SKEW + 2 cycles), the rollback
time (about NSTATE + 5 cycles after the last response, within the stated
bound with MAX_BEATS added) and the size (about 5,000 flops at the defaults),
and found them to hold.

Lockstep Protocol Models
========================

The data port's ordering and replay rules were model-checked in Murphi before
its RTL was written (datasheet section "Data Port Protocol Models"). No
counterexample was found against the rules as finally stated. The first
versions of the pipeline model failed on the cases M1 to M3 below, which
became rules of the datasheet and are replayed by top-level tests. The data
port's own testbench then found case M4, which the models were too small to
show.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
M1 Two device reads are released before the first  High     The DEVICE_READ span lasts until the last    test_device_read_in_flight,
   retires. A flag after the first read's beat              beat of the youngest released device read    test_device_read_last_beat_and_flag,
   compared equal but before the second's was               has compared equal                           ls_dport_pipe
   taken as a rollback and repeated the second
   device read
M2 A device read waits for the system's ready      High     A device read counts as released when it is  test_device_read_in_flight,
   when a flag is raised. The flush keeps it on             first presented to the system bus            test_release_and_flag_in_one_cycle,
   the bus, so it is performed once and then                                                             ls_dport_pipe
   again after the restart
M3 A fault hits the store that follows a released  Medium   Every flag in the DEVICE_READ span is        test_device_read_in_flight, ls_message
   device read before the read's beat compared.             fatal, whichever instruction it concerns
   A rollback would repeat the device read
M4 The models' read limit (fewer than              High     A read is issued only while the requests     test_reads_behind_posted_answers (data port
   MAX_OUTSTANDING requests awaiting a response)            awaiting a response and the read data held   unit testbench),
   holds at MAX_OUTSTANDING = 2 only. At 4, a               in the buffer are together fewer than        test_answers_back_to_back_with_posted_write
   read answered late, seven posted writes and              MAX_OUTSTANDING (datasheet, rule 6 of the
   ten quick reads overflow the read-response               rules fixed by the models)
   buffer, found by the data port testbench
== =============================================== ======== ============================================ ==============================================

Review of the Landed Lockstep RTL
=================================

The RTL and tests of the complete checker were read against the datasheet
before release. The findings, their fixes and the tests that cover them are
listed below.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
R1 The checker alone is reset while the system     High     A response with nothing outstanding is       test_fetch_answers_owed_across_reset,
   still owes answers. The first answer after the           dropped and sets CAUSE.FETCH_STRAY or        test_data_answers_owed_across_reset
   reset wraps the outstanding count of its port,           CAUSE.DATA_STRAY, which raise irq_o. The
   so the port never reads as idle again and the            count stays at zero
   next drain ends in a fatal TIMEOUT
R2 The checkpoint unit drives its parity error     Low      Port and its term at the top removed         make lint, make elab
   output as a constant zero, because its staged
   data is checked by SECDED at the restore read
R3 The cover point of a read and a write of one    Low      Left out of the lockstep cover count, with   make coverage BLOCK=lockstep
   address in one cycle of the RAM wrapper can              its reason, in scripts/coverage_report.py
   never be hit, because the checkpoint reads the
   shadow state only in RESTORE, when nothing
   writes it (asserted)
== =============================================== ======== ============================================ ==============================================

Review of the FOC Current Controller Plan
=========================================

The plan of the field-oriented current controller was given, with the
requirements alone, to a reviewer who had no part in it. The five findings F1
to F5 below were checked against the plan and the plan was changed. F6 was
found after the first synthesis and went through the same review. Test names
refer to the cocotb tests in dv/tests/tb_foc_*.py and dv/unit/foc, the pytest
items in dv/unit/foc/test_foc_model_accuracy.py and the SymbiYosys jobs in
formal/foc/.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
F1 PERIOD 1000, DEADTIME 60, MIN_PULSE 100. C =    High     The high side is asked for below C on the    test_min_pulse_single, test_min_pulse_double,
   PERIOD still asks for the low side in the one            way up and at or below C on the way down,    test_duty_zero_and_full, test_duty_single_256,
   peak cycle, so the high switch is off for 61             so each half holds exactly C high cycles. C  test_duty_double_256 (every pulse at the
   cycles at every peak. An old C = 90 followed by          and PERIOD - C are each 0 or at least        pins against the cycle model), formal job
   C = 0 at the valley leaves an 89-cycle request,          MIN_PULSE, and PERIOD below 2 x MIN_PULSE    tks_foc_pwm (every reference stretch 0 or at
   so the high switch is on for 29 cycles                   is refused                                   least MIN_PULSE), test_min_pulse_edges
F2 PERIOD changes from 1000 to 2000 after an       High     Each pending set carries the PERIOD and      test_period_double_change,
   update has read it, so its compare values run            DOUBLE of its update, and both change only   test_period_write_at_valley, closed_loop
   against the new carrier. Speed in angle units            at a valley with a set that carries them.    (PERIOD and DOUBLE changed in CURRENT mode
   per update doubles the feed-forward and the              Speed is in angle units per 2^16 cycles and  under the motor model), formal job
   advance when DOUBLE is set                               the advance is scaled by the cycles per      tks_foc_pwm, test_advanced_angle
                                                            update
F3 TRIP_FILTER 16, trip_ni low for 17 cycles. The  High     The cut flop is cleared by trip_ni without   test_trip_pulse_lengths (1 to TRIP_FILTER + 4
   pin cut lifts when trip_ni rises, but the                a clock and released only after the          cycles at random carrier phases),
   latched OFF reaches the gate flops only three            synchronized trip_ni has been high and       test_trip_clock_stopped, test_trip_in_deadtime,
   cycles later, so a high switch comes back on             either the filter rejected the pulse or the  test_trip_in_active_short, budget_hardware_trip,
   into the fault                                           gate flops hold OFF                          formal job tks_foc_trip
F4 DOUBLE, PERIOD 400, SAMPLE_TIMEOUT 1000, and    High     The time-out counts from the oldest          test_adc_stops_answering,
   the ADC stops answering. A time-out restarted            unanswered trigger, a trigger while a        test_trigger_while_pending,
   by every trigger never fires, and the PWM runs           conversion is pending trips at once, and     test_overcurrent_in_overrun_set,
   the last compare values at a frozen angle                the checks run on dropped sets too           test_overcurrent_in_stray_set
F5 With 18-bit voltages and a 16-bit advanced      High     24-bit datapath from Clarke to the compare   test_current_accuracy, test_compare_accuracy
   angle, one voltage LSB is one compare count at           values, rotator X and Y of 27 bits with 20   (20,000 points at each shipped ADC_W, worst
   PERIOD 65535 and the rounded advance moves a             micro-rotations, a 20-bit advanced angle     error and every miss printed),
   compare value by up to 1.8 counts, so neither            with a 26-bit residual, and register values  test_rotator_random_gaps, run_updates (RTL
   accuracy figure can be met                               rounded to 18 bits                           equal to the model)
F6 The plan's rotator took one vector per cycle.   High     An iterative rotator with one micro-rotation `make synth BLOCK=foc` (cells below 40,000,
   An update sends it two vectors, the second only          per cycle and the same micro-rotation        no negative slack), test_rotator_back_to_back
   after the PI and the limit, so the 20-stage              sequence, rounding, saturation and 20-cycle  (20,000 vectors, each as soon as the rotator
   pipeline was busy for 2 of every 128 or more             latency, so its results and the update       is ready), test_rotator_flush, run_updates,
   cycles and held 16,502 of the block's 49,009             schedule are unchanged. It takes a vector    budget_update_latency, test_current_accuracy,
   cells, against a budget of 40,000                        only when ready, and leaving RUNNING drops   test_compare_accuracy
                                                            the vector in flight
== =============================================== ======== ============================================ ==============================================

Changes During the FOC Design
=============================

Working the datasheet through the model and the RTL found the cases below.
Each changed the datasheet and the design.

== =============================================== ======== ============================================ ==============================================
#  Failing case                                    Severity Fix                                          Test or run
== =============================================== ======== ============================================ ==============================================
D1 vd just inside V_max. The q limit               Medium   Both limits are taken from the unrounded     test_compare_accuracy at ADC_W 10 (one miss of
   sqrt(V_max^2 - vd^2) changes by V_max / L_q              product vdc x MOD_LIMIT, and a clamped d     2.61 counts in 20,000 points before the fix)
   times the rounding error of V_max, so compare            axis leaves no room for the q axis
   values miss the 2-count figure about 25 times
   in a million points
D2 The random flop state before reset meets a      Low      No assertion is checked at time zero, and    Every top-level test at several seeds
   clock edge in Verilator's first evaluation, so           no unique case decodes flop bits that are
   assertions and a one-hot unique case fire at             not one-hot before reset
   time zero
D3 A trip_ni glitch shorter than a cycle is never  Medium   The release of the cut also waits for        test_trip_pulse_lengths, formal job
   seen by the synchronizer, so a release on the            trip_ni to pass a reset synchronizer of its  tks_foc_trip
   synchronized level alone could meet the                  own
   asynchronous clear's recovery time
D4 PERIOD raised from 1000 to 2000 and TRIG_DELAY  Medium   The update copies TRIG_DELAY with PERIOD and test_trigger_period_changes (PERIOD raised
   raised to 1500 right after. The carrier runs             DOUBLE, the pending set carries it, and the  and lowered with TRIG_DELAY written before and
   at 1000 until the valley that loads the new              carrier takes it at every update point that  after, DOUBLE on and off, one trigger per
   set, so the register delay lies beyond its               loads a set, so the delay in effect always   update point), formal job tks_foc_pwm
   PERIOD and that update point gets no trigger             lies below the carrier's PERIOD
D5 PERIOD 256 with DOUBLE, TRIG_DELAY lowered      Medium   The block cannot know the ADC's conversion   test_trigger_delay_lowered (steps within and
   from 255 to 0 while RUNNING, ADC conversion              time, so the datasheet asks software to      beyond the rule, SAMPLE_TIMEOUT only beyond
   time 20 cycles. The point that loads the new             lower the delay in steps no larger than the  it), test_trigger_period_changes
   delay triggers one cycle after the last                  update interval less that time, and
   trigger, while its conversion is pending, so             CMP_TRIG_DELAY shows the delay in effect
   SAMPLE_TIMEOUT trips
D6 The rules left open which PERIOD the carrier    Low      The datasheet states that a stopping valley  test_stop_at_valley_with_set,
   takes at a valley where the block stops with             still loads the set, that a write used at u  test_trigger_write_cutoff,
   a set pending, the last write cycle used at an           completes by u - 2, that a trigger decided   test_trigger_after_leaving_running
   update point, and whether a trigger can show             in the last RUNNING cycle shows in the next
   after the block leaves RUNNING                           one, and when a set copied between two
                                                            writes carries which
D7 Trip, clear and ENABLE written back to back     Low      Software waits at least the ADC's            test_restart_after_trip (fastest restart with
   just before a valley while a conversion is               conversion time before the restart valley.   a vector in the rotator, next update equal to
   pending. The set converted before the trip               Leaving RUNNING drops the rotator's vector   the model)
   answers the first trigger of the new run                 in flight, so a fast restart cannot meet an
                                                            old vector there
== =============================================== ======== ============================================ ==============================================
