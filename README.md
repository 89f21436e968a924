# Melfi-TSU

Melfi-TSU is a receive timestamping and time-transfer subsystem for up to
four 100GBASE-R ports, written in SystemVerilog. Every frame is stamped with
the instant at which its start crossed the receive PMA, taken in the clock
domain of the lane that carried it and corrected for PCS-lane skew, and is
delivered on a 256-bit AXI4-Stream with the stamp in TUSER.

```
          per port (1 to 4)
 lane 0 ─► lane front end ─► marker lock ─┐
 lane 1 ─► lane front end ─► marker lock ─┤   deskew    descrambler    frame     AXI4-Stream
 lane 2 ─► lane front end ─► marker lock ─┼─► buffers ─► and decoder ─► output ───► 256 bit
 lane 3 ─► lane front end ─► marker lock ─┘                  │  start      ▲         + TUSER stamp
   │ Gray lane cycle counts                                  ▼  records    │ stamps
   └─────────────► lane-time trackers ─────────────────► stamp calculator ─┘
                                                              ▲
 AXI4-Lite ─► registers, counters, interrupts                 │ time of day, time base, epoch
                      └──────────────► time-of-day counter ───┴──► 1PPS output and delay code
```

## Features

| Feature | State |
|---|---|
| 100GBASE-R receive PCS without FEC: block lock, marker lock from a 20-entry table, deskew up to the build's depth, x^58 descrambling, 64b/66b decoding | built |
| Stamp in the lane's clock domain, mapped to core time by a per-lane tracker, corrected for deskew against the earliest marker of each round | built |
| Time of day with rate word, rate clamp, atomic steps with epochs, coherent snapshot, 1PPS output with delay-line code | built |
| Frame output with whole-frame drops, truncation, parity poisoning and stamp pairing by start number | built |
| AXI4-Lite registers, counters and interrupts, C header in `sw/` | built |
| Reference capture (PPS input, TDC calibration, mailbox) and servo | not built |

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
| Stamp accuracy, 2 ports, lane clocks at +100 and -100 ppm, skew up to 64 blocks, after 65,536 settling cycles | 99.9 % within 400 ps, none valid beyond 800 ps | 10,603 stamps, 100 % within 400 ps, worst valid 28 ps, rms 5 to 8 ps | `make test` (`stamp_accuracy`) |
| Stamp accuracy, two PCS-to-physical lane assignments with unequal lane delays | as above | 3,320 stamps per seed, 100 % within 400 ps, worst 26 ps | `make test` (`lane_assign`) |
| Throughput, back-to-back 64-byte frames on both ports, TREADY low one cycle in four | every frame once with one stamp | every frame delivered once with its stamp, no drop | `make test` (`throughput`) |
| Lane fault recovery, one physical lane lost for 1,000 blocks, also at +100 ppm | valid stamps within two marker intervals (26.2 us at 1,024 blocks) | 7.4 us | `make test` (`lane_fault_recovery`) |
| Servo convergence | one step, then under 5 ns within 20 updates | not measured, the servo is not built | none |
| Tests, unit and top level, in both simulators | all pass | 98 passed, 0 failed (12 unit and 37 top-level runs, each in both) | `make test` |
| Line and branch coverage of the RTL, passing runs | 90 % lines and branches, every cover point of the test plan | 99.3 % of lines (2,656 of 2,675) and 99.2 % of branches (3,039 of 3,062), all 14 cover points hit | `make coverage` |
| Unit proofs | all proved | 5 of 5 proved, unbounded (k-induction to depth 16 for the dual-clock FIFO) | `make formal` |
| Mutants, 30 one-line RTL faults | every one killed or proved equivalent | 30 killed | `make mutants` |
| Setup slack per unit at 575 MHz, ASAP7 slow corner, ideal clocks | 0 ps or more | 7 of 9 units met, lane tracker -26 ps, frame output -2 ps | `make synth-units` |
| Whole design, default build | 0 ps or more | 322,331 cells, 53,157 um2, setup -155 ps (ideal clocks), -23 ps (layout estimate), hold +22 ps | `make synth` |

Place and route, the equivalence check of a routed netlist and gate-level
simulation were not run, so the block is not signed off for release.

## Known issues

Each line gives an issue and its reason.

- Reference capture (PPS input, time-to-digital calibration, mailbox) and the servo are not built. `pps_in` and `pps_code_in` are unused, and the rate and step registers are written by software only. The rules that bind these units are in the interface specification, section 8.
- Timing at 575 MHz is not met everywhere after two rounds of fixes. The lane tracker misses by 26 ps at its increment stage (`adv2_q` to `inc3_q`), and the frame output's stamp FIFO head, through the start-number compare, misses by 2 ps alone and by 155 ps in the whole design. The layout estimate meets both units but misses the whole design by 23 ps, on the stream output driven from the reader's FIFO multiplexer.
- The stream outputs are driven from a FIFO multiplexer, not from a register, so they use part of the output budget.
- Place and route, the equivalence check and gate-level simulation have not been run (`make pnr` does not exist yet).
- Top-level runs in Verilator start from a zero state. The synchronized core reset reaches the units only at the first clock edge when its synchronizer starts at its reset value, so assertions without a reset condition see a random state at that edge. The four-state simulator starts the same tests from X. Unit tests start Verilator from a random state.
- The cover points of the test plan are counted by the testbench and printed, not written as covergroups.
- The frame check sequence is not checked. A lane slip between two markers delivers frames without `err` until the slipped lane's next marker position, as the interface specification, section 1, states.
- A tick of the PPS output that falls within 200 core cycles after a reset release or a step of nonzero size may be skipped.
- Local parameters are not aligned in columns where the formatter's output differs from the house style.
