# Melfi-TSU

Melfi-TSU is a receive timestamping and time-transfer subsystem for up to
four 100GBASE-R ports, written in SystemVerilog. Every frame is stamped with
the instant at which its start crossed the receive PMA, taken in the clock
domain of the lane that carried it and corrected for PCS-lane skew, and is
delivered on a 256-bit AXI4-Stream with the stamp in TUSER. The block's own
time of day is disciplined by a step-or-slew servo from a 1PPS input or from
offsets that a host PTP stack writes into a mailbox.

```
          per port (1 to 4)
 lane 0 ─► lane front end ─► marker lock ─┐
 lane 1 ─► lane front end ─► marker lock ─┤   deskew    descrambler    frame     AXI4-Stream
 lane 2 ─► lane front end ─► marker lock ─┼─► buffers ─► and decoder ─► output ───► 256 bit
 lane 3 ─► lane front end ─► marker lock ─┘                  │  start      ▲         + TUSER stamp
   │ Gray lane cycle counts                                  ▼  records    │ stamps
   └─────────────► lane-time trackers ─────────────────► stamp calculator ─┘
                                                              ▲
                                                              │ time of day, time base, epoch
 1PPS in + TDC code ─► reference capture ─► servo ─► time-of-day counter ──► 1PPS output and delay code
 AXI4-Lite ─► registers, counters, interrupts, mailbox ─┘   rate, steps
```

## Features

| Feature | State |
|---|---|
| 100GBASE-R receive PCS without FEC: block lock, marker lock from a 20-entry table, deskew up to the build's depth, x^58 descrambling, 64b/66b decoding | built |
| Stamp in the lane's clock domain, mapped to core time by a per-lane tracker, corrected for deskew against the earliest marker of each round | built |
| Time of day with rate word, rate clamp, atomic steps with epochs, coherent snapshot, 1PPS output with delay-line code that keeps every tick across a step | built |
| Frame output with whole-frame drops, truncation, parity poisoning and stamp pairing by start number, outputs from flops | built |
| Reference capture: PPS sampled on both clock edges with the TDC code choosing the sample, code-density calibration, validation anchored in the time base, host mailbox with sequence checks | built |
| Servo: fixed-point PI loop, step after N samples over the threshold with the frequency term replaced, outlier rejection, holdover, updates on a grid of the update interval | built |
| AXI4-Lite registers, counters and interrupts, C header in `sw/` | built |
| RAMs over 4,096 bits on the platform's 1R1W register-file macros | built |

Build parameters are the fields of `mtsu_pkg::cfg_t`: ports (1 to 4,
default 2), deskew depth (16 to 128 blocks, default 64), frame buffer words
and descriptor queue depth. The specification is `doc/interface.rst`, the
microarchitecture `doc/design.rst`.

## Use

```
make ci            # lint, test, elab, formal, mutants and coverage, as CI runs them (.ci/run)
make lint          # Verilator -Wall and slang on every shipped build
make test          # unit and top-level tests in both simulators
make elab          # synthesis reads the design: no latch, loop or bad net
make formal        # unit proofs and their simulator runs
make mutants       # the mutant table against the unit tests
make coverage      # line, branch and cover point coverage
make synth-units   # synthesis and timing of each unit
make synth         # synthesis and timing of the default build
make gls           # top-level tests on the synthesized netlist, from unknown state
make pnr           # layout of the default build and of each unit, then the equivalence check
make pnr-reduced   # layout and equivalence check of the reduced build (1 port, depth 16)
```

The commands of the simulator, synthesis, the router and the equivalence
check are kept in `tools/`, whose README lists the tools and versions behind
each target. Layout settings are in `syn/layout/`. `make gls`, `make synth`
and the layout targets run outside CI.

## Measured results

The figures below were measured on this tree unless the row says otherwise.
Each names the make target that produced it. Targets are those of the
requirements. The full tables are in `doc/verification.rst`,
`doc/coverage.rst`, `doc/formal.rst`, `doc/mutants.rst`,
`doc/gate_level.rst`, `doc/signoff.rst` and `tools/README.rst`.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Stamp accuracy, 2 ports, lane clocks at +100 and -100 ppm with 3 ps rms edge jitter and 50 ppm of wander, skew up to 64 blocks, after 65,536 settling cycles | 99.9 % within 400 ps, none valid beyond 800 ps | 10,604 stamps, 100 % within 400 ps, worst valid 32 ps | `make test` (`stamp_accuracy`) |
| Throughput, back-to-back 64-byte frames on every port, TREADY low one cycle in four | every frame once with one stamp | every frame delivered once with its stamp, no drop, at 2 and 3 ports | `make test` (`throughput`) |
| Lane fault recovery, one physical lane lost for 1,000 blocks, also at +100 ppm | valid stamps within two marker intervals (26.2 us at 1,024 blocks) | 7.4 us, also at +100 ppm | `make test` (`lane_fault_recovery`) |
| Servo convergence, 20 us offset and 50 ppm error, 1 us step threshold, +/-2 ns reference noise, PPS period and update interval 1 ms | one step, then under 5 ns within 20 updates, no second step | one step, error under 5 ns from the first update after it, worst 1.73 ns, frequency term -50.2 ppm (both simulators) | `make test` (`servo_convergence`) |
| Servo update grid, PPS source at k = 1 to 4 reference periods, one pulse missing, mailbox | one update per interval on the grid (interface specification, section 8.5) | 12, 6, 4 and 3 updates in 12 periods at k = 1 to 4, each one interval apart, a missing pulse moves only its own update, mailbox at 20 and 100 us as the model gives; k up to 400,000 and the mailbox at 4 x 10^9 ns in the servo unit test | `make test` (`servo_grid`, `servo`) |
| PPS output across steps of both signs landing 1, 50, 150 and 250 cycles before a tick | every tick reached gives one pulse with its code (interface specification, section 7.4) | 51 steps, no pulse missing or extra, each on its edge with the model's code to within one step and the width of the specification (the width of the pulse during a width change is not checked) | `make test` (`pps_step`) |
| PPS capture against the true pulse instant | within 50 ps (interface specification, section 8.8) | worst 3.3 ps with an ideal converter, 4.9 ps after calibrating a converter with unequal bins | `make test` (`pps_train`, `tdc_calibration`) |
| Tests, unit and top level, in both simulators | all pass | 168 passed, 0 failed (16 unit and 68 top-level tests, each in both simulators); 5 directed unit cases of known faults fail in both, as listed below | `make test` |
| Line and branch coverage of the RTL, passing runs | 90 % lines and branches, every cover point of the test plan | 99.1 % of lines (4,227 of 4,267) and 98.8 % of branches (4,833 of 4,890), all 16 cover points hit | `make coverage` |
| Proofs | all proved | 6 of 6 proved: 5 unbounded (k-induction to depth 16 for the dual-clock FIFO), the frame output bounded at 17 cycles, its unbounded form not closed (k-induction fails its step); the same properties pass in the simulator | `make formal` |
| Mutants, one-line RTL faults | every one killed or proved equivalent | 36 killed of 36 | `make mutants` |
| CI time, clean clone, empty HOME | about 30 min on 8 cores, under 90 min on 2 | 8 cores: passed in 34 min 50 s (an earlier revision, with the stages side by side); 2 cores: a run of this revision was started on 2026-12-21 and its time is not entered yet; the CPU time of each stage and build is in the verification document, section 8 | `.ci/run` |
| Whole design, default build, RAMs on register-file macros, ASAP7 slow corner | 0 ps or more | 369,543 cells, 89,936 um2 with 106 macros; setup -71 ps with ideal clocks (69 endpoints below zero), +7 ps by the layout estimate, hold +3 ps; Gray-coded crossings timed and met (+1,552 ps setup, +31 ps hold) | `make synth` |
| Gate-level runs of the default build from unknown state, `throughput` and `end_to_end` at 2 ports | pass, every control output known from reset | both pass, control outputs known from the second clock edge in reset (netlist of an earlier revision, before the servo grid, the PPS output across steps and the last timing changes) | `make gls` |
| Layout of the reduced build (1 port, deskew depth 16), ASAP7, 575 MHz core and 402.83 MHz lane clocks, WC and BC, platform's register-file views | every net routed, no DRC violation, no negative slack | 242,269 of 242,269 nets routed, 0 violations, WC setup +166 ps and hold +26 ps, BC setup +522 ps and hold +7 ps, 78 register-file macros (RTL and constraints of this change before the frame output invariants, which add assertions only); the earlier clean figures read a modified abstract and are withdrawn | `make pnr-reduced` |
| Layout of every unit alone, same settings | as above | reference capture laid out again on the platform's views (same RTL): 15,630 of 15,630 nets routed, 0 violations, WC setup +248 ps and hold +54 ps, BC setup +634 ps and hold +6 ps; deskew likewise: 43,919 of 43,919 nets, 0 violations, WC +454 ps and +62 ps, BC +643 ps and +14 ps; frame output likewise: 39,135 of 39,135 nets, 0 violations, WC +422 ps and +75 ps, BC +630 ps and +12 ps; the other 9 units routed with 0 violations and no negative slack on earlier revisions | `make pnr` |
| Equivalence of the routed netlists | proved | reduced build (170 s), reference capture, deskew and frame output equivalent on their new layouts; the other 9 units on their earlier layouts; the whole default build undecided | `make lec`, `make pnr-reduced` |

The default build was placed and routed whole once, on an earlier revision
whose RAMs used `fakeregfile_128x64`. Setup and hold were met at both
corners after global routing, but detailed routing did not converge (7,764
violations at the register-file pins), which the platform abstract of that
macro causes (section 3.2 of the sign-off document). The RAMs now use the
64x64 and 32x46 register files, and the default build has not been laid out
since. The block is therefore not signed off, and this tree is not a release.

## Known issues

Each line gives an issue and its reason.

- Synthesis of the whole default build misses 575 MHz at the slow corner with ideal clocks after two rounds of fixes in this change: -71 ps on the PPS output's step search (`moved_q` to `part_q`), -46 ps on the stamp calculator's deskew offset minimum, -29 ps in the register block's marker register, and under 8 ps in the servo adders and PPS validation, 69 endpoints in all, while the layout estimate meets (+7 ps) (`make synth`). Its figures move by up to about 100 ps from run to run on the same RTL. The routed reduced build, whose repair resizes such paths, meets at both corners.
- The default build has not been placed and routed since its RAMs moved to the 64x64 and 32x46 register files, so its routing, its routed timing and the equivalence of its routed netlist are not shown. The equivalence check of its synthesized netlist was undecided after 1,500 s.
- `fakeregfile_128x64` is not used, because its platform abstract puts the supply rails 24 nm from the signal pins and no layout that held it routed clean (287 violations at best). Arrays deeper than 64 words take 64x64 tiles instead, which doubles the macro count of the reduced build (78 against 38) and raises its macro area from 10,674 um2 to 17,731 um2 (`make pnr-reduced`). A real macro's abstract must be checked for the same fault.
- The layout, equivalence and gate-level figures were measured on earlier revisions of this change. The servo grid, the PPS output across steps and the last timing changes in the time-of-day counter, PPS output, stamp mapping, lane tracker, frame writer, servo and reference capture came after some or all of them (the sign-off and gate-level documents say which).
- A software step in the handshake cycle of a sample does not cancel a step that the update of that sample decides, so the offset is corrected twice (design review 4.8, `servo_step_at_sample` fails).
- Samples captured between a software step request and its landing carry the old offset and are used as the first sample after the step. With SERVO_STEP_COUNT of 1 such a sample can cause a second step.
- The frame output proof is bounded at 17 cycles from reset. Delivery in order of a frame that follows the one tracked is reached only in the simulator run of the same properties. Its unbounded form is not closed: k-induction fails its step from an unreachable state, because the content of the frame stores has no invariants yet (formal proofs, section 5).
- The AXI4-Lite ready outputs are a room flop gated by the synchronized core reset, one AND gate from the pin, because the specification has them rise on the second edge after the release. TLAST is likewise gated by TVALID, so it is known from reset.
- The Gray-coded crossings and the storage paths of the lane FIFOs are bounded with `set_max_delay -ignore_clock_latency`, because neither synthesis nor the timing tool accepts `-datapath_only`.
- The macro models assume that a set bit of the register-file write mask writes its bit, which the macros' library files do not state.
- CI may miss its two-core target. Before this change a two-core run had not finished after 80 minutes. The stages now run one after another with the longest chains first and six of the eight top-level models at -O0, but no two-core run of this revision had ended when this was written, and the eight-core time of the new order was not measured either. Each top-level build still costs 5 to 11 CPU minutes, nearly all of it the C++ compiler on the testbench's initial block, which Verilator emits as one coroutine of about 220,000 lines.
- The frame check sequence is not checked. A lane slip between two markers delivers frames without `err` until the slipped lane's next marker position, as the interface specification, section 1, states.
- Local parameters are not aligned in columns where the formatter's output differs from the house style.
