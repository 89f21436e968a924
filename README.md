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
| Time of day with rate word, rate clamp, atomic steps with epochs, coherent snapshot, 1PPS output with delay-line code | built |
| Frame output with whole-frame drops, truncation, parity poisoning and stamp pairing by start number, outputs from flops | built |
| Reference capture: PPS sampled on both clock edges with the TDC code choosing the sample, code-density calibration, validation anchored in the time base, host mailbox with sequence checks | built |
| Servo: fixed-point PI loop, step after N samples over the threshold with the frequency term replaced, outlier rejection, holdover | built |
| AXI4-Lite registers, counters and interrupts, C header in `sw/` | built |
| RAMs over 4,096 bits on the platform's 1R1W register-file macros | built |

Build parameters are the fields of `mtsu_pkg::cfg_t`: ports (1 to 4,
default 2), deskew depth (16 to 128 blocks, default 64), frame buffer words
and descriptor queue depth. The specification is `doc/interface.rst`, the
microarchitecture `doc/design.rst`.

## Use

```
make ci          # everything below but synthesis, as CI runs it (.ci/run)
make lint        # Verilator -Wall and slang on every shipped build
make test        # unit and top-level tests in both simulators
make elab        # synthesis reads the design: no latch, loop or bad net
make formal      # unit proofs
make mutants     # the mutant table against the unit tests
make coverage    # line, branch and cover point coverage
make synth-units # synthesis and timing of each unit
make synth       # synthesis and timing of the default build
```

The commands of the simulator and of synthesis are kept in `tools/`, whose
README lists the tools and versions behind each target.

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it. Targets are those of the requirements. The full tables
are in `doc/verification.rst`, `doc/coverage.rst`, `doc/formal.rst`,
`doc/mutants.rst` and `tools/README.rst`.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Stamp accuracy, 2 ports, lane clocks at +100 and -100 ppm with 3 ps rms edge jitter and 50 ppm of wander, skew up to 64 blocks, after 65,536 settling cycles | 99.9 % within 400 ps, none valid beyond 800 ps | 10,604 stamps, 100 % within 400 ps, worst valid 32 ps | `make test` (`stamp_accuracy`) |
| Throughput, back-to-back 64-byte frames on every port, TREADY low one cycle in four | every frame once with one stamp | every frame delivered once with its stamp, no drop, at 2 and 3 ports | `make test` (`throughput`) |
| Lane fault recovery, one physical lane lost for 1,000 blocks, also at +100 ppm | valid stamps within two marker intervals (26.2 us at 1,024 blocks) | 7.4 us | `make test` (`lane_fault_recovery`) |
| Servo convergence, 20 us offset and 50 ppm error, 1 us step threshold, +/-2 ns reference noise, PPS period and update interval 1 ms | one step, then under 5 ns within 20 updates, no second step | one step, error under 5 ns from the first update after it, worst 1.73 ns, frequency term -50.2 ppm (both simulators) | `make test` (`servo_convergence`) |
| PPS capture against the true pulse instant | within 50 ps (interface specification, section 8.8) | worst 3.4 ps with an ideal converter, 5.2 ps after calibrating a converter with unequal bins (173.5 ps before) | `make test` (`pps_train`, `tdc_calibration`) |
| Tests, unit and top level, in both simulators | all pass | 160 passed, 0 failed (16 unit and 64 top-level tests, each in both simulators) | `make test` |
| Line and branch coverage of the RTL, passing runs | 90 % lines and branches, every cover point of the test plan | 98.9 % of lines (4,084 of 4,128) and 98.7 % of branches (4,664 of 4,725), all 16 cover points hit | `make coverage` |
| Unit proofs | all proved | 5 of 5 proved, unbounded (k-induction to depth 16 for the dual-clock FIFO), and the same properties pass in the simulator | `make formal` |
| Mutants, one-line RTL faults | every one killed or proved equivalent | 36 killed of 36 | `make mutants` |
| Setup slack per unit at 575 MHz, ASAP7 slow corner, ideal clocks, register to register | 0 ps or more | 11 of 11 units met (worst +28 ps, time-of-day counter); alone, two units miss on paths from input ports timed with half a cycle of outside delay (deskew -105 ps, frame output -66 ps) | `make synth-units` |
| Whole design, default build, RAMs on register-file macros | 0 ps or more | 358,195 cells, 88,762 um2 with 104 macros, setup -25 ps (ideal clocks), -19 ps (layout estimate), hold +3 ps | `make synth` |

Place and route, the equivalence check of a routed netlist and gate-level
simulation were not run, so the block is not signed off for release.

## Known issues

Each line gives an issue and its reason.

- Timing at 575 MHz is missed by 25 ps in the whole design after two rounds of fixes, on the lane tracker's nibble-by-byte products of its period multiply (`mul_f_q` to `nibble_q`), whose operand register drives about 40 loads. The layout estimate meets every tracker path but misses by 19 ps on the AXI4-Lite ready outputs, which are gated by the synchronized core reset.
- Synthesized alone, the deskew unit (-105 ps, `out_ready` to the ring read pointer) and the frame output (-66 ps, decoder word into the writer) miss on paths from their input ports, which the SDC gives half a cycle of outside delay. In the whole design both inputs come from flops and meet.
- Place and route, the equivalence check and gate-level simulation have not been run (`make pnr` does not exist yet).
- The elaboration check warns that reads in the deskew reader and ring, the frame writer, the flop FIFO and marker lock can index past the end of arrays whose size is not a power of two. Their control is meant to keep those indexes in range, but the arrays are not padded yet, as the register block's now are.
- The macro models assume that a set bit of the register-file write mask writes its bit, which the macros' library files do not state.
- Servo updates use every ceil(3k / 4)-th sample when the update interval is k reference periods (k of 2 or more), as the interface specification, section 8.5, states. Software should set the update interval to the reference period.
- The frame check sequence is not checked. A lane slip between two markers delivers frames without `err` until the slipped lane's next marker position, as the interface specification, section 1, states.
- A tick of the PPS output that falls within 200 core cycles after a reset release or a step of nonzero size may be skipped.
- Local parameters are not aligned in columns where the formatter's output differs from the house style.
