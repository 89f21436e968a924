=====================================
Melfi-TSU Gate-Level Simulation
=====================================

1. Method
=========

The netlist of the default build (2 ports, deskew depth 64, frame buffer of
512 words, descriptor queue of 256 frames) is simulated in place of the RTL
with the top-level testbench ``tb_top``. ``make synth`` writes it as one flat
module, ``mtsu_build``, through the scalar-parameter wrapper in ``syn/``.
``make gls`` runs the simulator on that netlist, the ASAP7 platform's RVT
cell models, the macro models in ``rtl/models`` and the C reference model,
and synthesizes first when the netlist is older than the RTL.

The run has four states and zero delays. No flop is given an initial value,
so every flop and every macro word starts unknown and only the resets clear
them. Path delays and timing checks of the cell models are off.

The testbench is the one of the RTL runs. The define ``MTSU_GATE_LEVEL``,
which the file list ``dv/gls/gls.f`` sets, makes it instantiate the netlist
shell in place of ``mtsu_top`` and leaves out the paths that reach inside the
design. An RTL build never sets the define, so RTL runs check what they
checked before. The following table lists the files of the gate-level build.

================================== ============================================
File                               Contents
================================== ============================================
``dv/gls/gls.f``                   Define, package, testbench and shell files
``dv/gls/mtsu_gls_top.sv``         Shell with the ports and parameters of
                                   ``mtsu_top``, which holds the netlist, an
                                   idle time-of-day bus and the control-output
                                   check
``dv/gls/mtsu_gls_servo_idle.sv``  Servo names that the testbench reads, held
                                   in reset
``dv/gls/mtsu_gls_known.sv``       Control-output check (section 2.2)
``dv/tb/tb_hooks.svh``             Design under test and internal paths, by
                                   define
================================== ============================================

The shell stops the run at time zero when the testbench parameters differ
from the build of the netlist, because the netlist has its parameters fixed.

2. Checks
=========

2.1 Test checks
---------------

The tests keep every check that they make at the ports in RTL runs. The
scoreboard takes each frame once, in order, compares its bytes, TKEEP, TLAST
and TUSER with the frame that the C model sent, and holds each stamp against
the model's wire time of that frame with the same bounds as in RTL runs. The
time of day is read through the snapshot registers and compared with the
model, and the port counters are compared with the scoreboard at the end.
The testbench also checks that AWREADY, WREADY, ARREADY and every TVALID are
low in reset and until the second rising edge after its release, and that
TLAST is low whenever TVALID is low.

2.2 Control outputs from reset
------------------------------

The shell checks that every control output is known (neither x nor z) at
every falling edge of the core clock from the second rising edge of the
first core reset to the end of the run. The check starts in reset, not at
the release, because the Melfi-TSU Interface Specification (section 3.1)
gives the READY and TVALID outputs their values while ``rst_n`` is low. The
following table lists the outputs checked.

================ ==============================================================
Output           Bits
================ ==============================================================
Stream, per port TVALID, TLAST
Register port    AWREADY, WREADY, BVALID, ARREADY, RVALID
Interrupt        ``irq``
Time output      ``pps_out``
================ ==============================================================

At the release of the reset the shell prints the first falling edge at
which all these outputs were known and the number of TDATA bits still
unknown. TDATA comes from flops without reset, so a count above zero shows
that the run did start from unknown flops.

3. Races
========

The cell models have no delay, so a flop's output changes in the same time
step as the clock edge that loads it. The run is free of races for the
following reasons:

- Every flop and macro clock pin of the netlist is on a clock port net
  (``clk`` or one ``lane_clk`` bit), with no buffer or clock gate. The only
  derived clock is the inverted core clock of the two falling-edge flops
  that synchronize ``pps_in``.
- The testbench drives the register requests and TREADY with nonblocking
  assignments after the rising edge, so they change after every flop of that
  edge has loaded. Lane words change at the lane clock's falling edge and
  the core reset is released at a falling edge of the core clock.
- Outputs are sampled at the falling edge, where every path has settled.

The macro models load their inputs when the clock edge wakes them and
update read data with nonblocking assignments. The order between a macro and
the flop tables on one edge is not fixed by the language, so the frame,
stamp and snapshot figures of each gate-level run were compared with the
RTL run of the same test and seed (section 4).

4. Results
==========

The following table gives the runs of ``make gls`` on two netlists of
``make synth``: that of the revision with the rate history (427,273 cells,
release 1.0) and that of the revision with RS-FEC receive (677,885 cells),
whose ports stay in PCS mode in both tests. The run time is wall time, with
other jobs beside it, and includes the netlist compile. The whole test runs
in each case, without a shortened traffic phase.

============ ==== ======== ====== ===================== =============== ============== ========
Test         Seed Netlist  Result Frames, port 0 and 1  Same as RTL run Cycles checked Run time
============ ==== ======== ====== ===================== =============== ============== ========
throughput   6    1.0      pass   7,026 and 7,024       yes             43,243         112 s
end_to_end   3    1.0      pass   1,237 and 1,234       yes             63,368         191 s
throughput   6    RS-FEC   pass   7,026 and 7,024       yes             43,243         326 s
end_to_end   3    RS-FEC   pass   1,237 and 1,234       yes             63,368         252 s
============ ==== ======== ====== ===================== =============== ============== ========

No gate-level run on those two netlists puts a port in RS-FEC mode.

``make gls`` now also runs ``fec_throughput`` (seed 206) and
``fec_end_to_end`` (seed 203), which put both ports in RS-FEC mode. The
following table gives the four runs on the netlist of ``make synth`` of the
revision with one restart per port (d52373f, 669,016 cells, high effort),
two at a time.

============== ==== ====== ===================== =============== ============== ========
Test           Seed Result Frames, port 0 and 1  Same as RTL run Cycles checked Run time
============== ==== ====== ===================== =============== ============== ========
throughput     6    pass   7,026 and 7,024       yes             43,243         266 s
end_to_end     3    pass   1,237 and 1,234       yes             63,368         359 s
fec_throughput 206  pass   7,026 and 7,018       yes             43,347         307 s
fec_end_to_end 203  pass   6,868 and 6,881       yes             113,423        685 s
============== ==== ====== ===================== =============== ============== ========

In the RS-FEC runs the stamp counts by status, the worst stamp errors (8 ps
and 16 ps in ``fec_throughput``, 12 ps and 17 ps in ``fec_end_to_end``) and
the snapshots checked (19 and 50) are the same as in the RTL runs.

Both runs start from unknown flops (all 512 TDATA bits are unknown at the
release of the reset). Every control output is known from the falling edge
that follows the first rising edge in reset (2.6 ns), and none is unknown in
any checked cycle. The frame counts, the stamp counts by status, the worst
stamp errors (14 ps and 12 ps in ``throughput``, 17 ps and 25 ps in
``end_to_end``) and the number of time-of-day snapshots checked (19 and 28)
are the same as in the RTL runs of the same test and seed.

An earlier netlist failed the control-output check: TLAST was unknown in
reset and until the first beat of each port, because the head register of
the output FIFO has no reset. TLAST is now gated by TVALID, as section 6.1
of the Melfi-TSU Interface Specification states, and the testbench checks
this in every run.

5. Limits
=========

A gate-level run checks the design at its ports only. The following table
lists the checks of the RTL runs that it cannot make.

=============================== ===============================================
Check                           Reason
=============================== ===============================================
Design assertions               Synthesis drops the assertions at the end of
                                every module.
Time-of-day monitor, each cycle The monitor reads the published time-of-day
                                bus, which the flat netlist does not keep. It
                                sees a zero time base and stays idle. The
                                snapshot checks over the register port still
                                run.
Servo against the model         The checks read the servo's ports, which the
                                netlist does not keep. They see a servo held
                                in reset and compare nothing, so no servo test
                                is run at gate level.
Parity injection                The hooks flip bits through the RAM wrappers,
                                whose instances and word mapping the netlist
                                does not keep. The hooks are left out, and the
                                parity tests report a failure if run.
Timing                          The models have no delay and no timing checks.
                                Setup and hold are checked by the timing
                                reports of ``make synth``.
Coverage                        The four-state simulator counts no coverage,
                                and Verilator, which does, has no unknown
                                state to start from.
Random initial state            Runs start from unknown flops, so a start
                                from random values is left to the RTL runs.
Other builds                    Only the default build is synthesized.
=============================== ===============================================
