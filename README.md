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
| PPS output across steps, REF_PERIOD and PPS_WIDTH changes, and steps in the first cycles after the core reset | every tick reached gives one pulse with its code and width, steps land at w + 59, new periods and widths take effect as the interface specification, sections 7.2 and 7.4, states | every rise, fall and code equal to the cycle model: 51 steps of both signs (30 pulses, 0 mismatches), steps 1 to 20 cycles after the release (6 cases, 0 mismatches), 36 steps with period changes around them (20 pulses), width changes near rises (24 pulses) | `make test` (`pps_step`, `step_after_reset`, `pps_period_change`, `pps_width_change`) |
| PPS capture against the true pulse instant | within 50 ps (interface specification, section 8.8) | worst 3.3 ps with an ideal converter, 4.9 ps after calibrating a converter with unequal bins | `make test` (`pps_train`, `tdc_calibration`) |
| Tests, unit and top level, in both simulators | all pass | 194 passed, 0 failed (22 unit and 75 top-level tests, each in both simulators); no known failures | `make test` |
| Line and branch coverage of the RTL, passing runs | 90 % lines and branches, every cover point of the test plan | 99.0 % of lines (4,271 of 4,313) and 98.8 % of branches (4,902 of 4,961), all 16 cover points hit | `make coverage` |
| Proofs | all proved | 6 of 6 proved: 5 unbounded (k-induction to depth 16 for the dual-clock FIFO), the frame output bounded at 17 cycles, its unbounded form not closed (k-induction fails its step); the same properties pass in the simulator | `make formal` |
| Mutants, one-line RTL faults | every one killed or proved equivalent | 36 killed of 36 | `make mutants` |
| CI time, clean clone, empty HOME | about 30 min on 8 cores, under 90 min on 2 | 6 cores (`taskset -c 2-7`, 2026-12-21, this revision): passed in 25 min 42 s; 2 cores (`taskset -c 0,1`, 2026-12-21, the same tests one commit earlier, run beside the 6-core runs): 68 min 12 s, with every stage passing except the coverage report, which failed on an exclusion range fixed in the next commit and passes over that run's data; 8 cores not measured | `.ci/run` |
| Whole design, default build, RAMs on register-file macros, ASAP7 slow corner | 0 ps or more | 373,022 cells, 109,832 um2 with 214 register files; setup +9 ps with ideal clocks (no endpoint below zero), +103 ps by the layout estimate, hold +14 ps; crossings timed and met (+1,433 ps setup, +31 ps hold); synthesized against the clocks less 100 ps of margin, reported against the plain clocks | `make synth` |
| Gate-level runs of the default build from unknown state, `throughput` and `end_to_end` at 2 ports | pass, every control output known from reset | both pass on the netlist of this revision with the frame and stamp figures of the RTL runs, control outputs known from the second clock edge in reset | `make gls` |
| Layout of the reduced build (1 port, deskew depth 16), ASAP7, 575 MHz core and 402.83 MHz lane clocks, WC and BC, platform's register-file views | every net routed, no DRC violation, no negative slack | 243,540 of 243,540 nets routed, 0 violations, WC setup +231 ps and hold +27 ps, BC setup +556 ps and hold +11 ps, 78 register-file macros | `make pnr-reduced` |
| Layout of every unit alone, same settings | as above | 12 of 12 units routed with 0 violations and no negative slack at WC and BC; worst WC setup +144 ps (register block), worst hold +12 ps (deskew and frame output at BC) | `make pnr-layout`, `make pnr-report` |
| Equivalence of the routed netlists | proved | reduced build (160 s) and all 12 units equivalent to their RTL | `make lec`, `make pnr-reduced` |

The requirements allow a block past 40,000 cells to be laid out at a reduced
size or unit by unit, so the reduced build (1 port, deskew depth 16) and the
twelve units alone are the layouts of record, and the default build is
synthesized and timed only. Every figure of the table above was measured on
the RTL and tests of this revision. Release 1.0 is not named, because one
known issue below (the frames delivered after a lane slip) passes corrupted
data without `err`.

## Known issues

Each line gives an issue and its reason.

- `make synth` meets 575 MHz with ideal clocks (+9 ps) only because synthesis aims at the clocks less 100 ps, which absorbs the redraw of the gate order that any RTL change causes (up to 146 ps of worst slack on one unit across seeds). Without the margin the revision before the time-path fixes missed by 39 ps.
- The equivalence check of the whole default build was undecided after 1,500 s, on an earlier revision, and was not run again. The reduced build and the units are checked instead.
- `fakeregfile_128x64` is not used, because its platform abstract puts the supply rails 24 nm from the signal pins and no layout that held it routed clean (287 violations at best). Arrays deeper than 64 words take 64x64 tiles instead, which doubles the macro count of the reduced build (78 against 38) and raises its macro area from 10,674 um2 to 17,731 um2 (`make pnr-reduced`). A real macro's abstract must be checked for the same fault.
- The frame output proof is bounded at 17 cycles from reset, after two attempts at an unbounded one. Delivery in order of a frame that follows the one tracked is reached only in the simulator run of the same properties. k-induction fails its step from an unreachable state, because the content of the frame stores (write queue, buffer, end records, descriptors, output FIFO) has no invariants yet, and the prover reads no word of a memory (formal proofs, section 5).
- The AXI4-Lite ready outputs are a room flop gated by the synchronized core reset, one AND gate from the pin, because the specification has them rise on the second edge after the release. TLAST is likewise gated by TVALID, so it is known from reset.
- The Gray-coded crossings and the storage paths of the lane FIFOs are bounded with `set_max_delay -ignore_clock_latency`, because neither synthesis nor the timing tool accepts `-datapath_only`.
- The macro models assume that a set bit of the register-file write mask writes its bit, which the macros' library files do not state.
- The reference model of the PPS output assumes the nominal rate, the mailbox sweep of `servo_step_sweep` leaves out requests within 4 edges of the MBX_SEQ write, and no test checks that a stale sample restarts the holdover timer.
- The frame check sequence is not checked. A lane slip between two markers delivers frames without `err` until the slipped lane's next marker position, as the interface specification, section 1, states.
- Local parameters are not aligned in columns where the formatter's output differs from the house style.
