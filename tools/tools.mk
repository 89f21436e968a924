# ============================================================================
# tools.mk : commands of the simulator and synthesis tools
# ============================================================================

# event-driven four-state simulator
SIM_CMD  := poppy sim

# synthesis elaboration check of the default build
ELAB_CMD := gatesyn lint --top mtsu_build --rules chip --no-latches \
            --blackbox mtsu_clk_gate -f rtl/mtsu.f syn/mtsu_build.sv

# synthesis and its timing reports
include tools/synth.mk
