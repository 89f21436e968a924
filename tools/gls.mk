# ============================================================================
# gls.mk : gate-level runs of the synthesized default build
# ============================================================================

GLS_DIR     := build/gls
GLS_NETLIST := $(SYNTH_DIR)/full/mtsu_build/mtsu_build.v
GLS_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MODEL   := dv/model/mtsu_model.c dv/model/mtsu_model_ref.c dv/model/mtsu_model_servo.c \
               dv/model/mtsu_model_fcs.c dv/model/mtsu_model_fec.c dv/model/mtsu_model_rs.c
GLS_TESTS   := throughput:6 end_to_end:3 fec_throughput:206 fec_end_to_end:203
GLS_THREADS := 1

# Four states from unknown flops: neither -initreg nor --x-initial is given,
# so every sequential table starts at x. -nospecify drops the cells' paths
# and timing checks, and ties each flop's delayed clock and data to its pins.
GLS_SIM := poppy sim -nospecify --threads $(GLS_THREADS) $(GLS_CELLS) $(GLS_NETLIST) \
           -f dv/gls/gls.f $(GLS_MODEL) --top tb_top -G NPORTS=2 -G DESKEW=64

.PHONY: gls

$(GLS_NETLIST): $(shell cat $(SYNTH_LIST)) syn/mtsu_build.sv
	$(MAKE) synth

# Each run passes on the test's own verdict and on the control-output check
# of the netlist shell.
gls: $(GLS_NETLIST)
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR); status=0; \
	for job in $(GLS_TESTS); do \
	  test=$${job%%:*}; seed=$${job#*:}; log=$(GLS_DIR)/$${test}_s$$seed.log; \
	  start=$$(date +%s); \
	  $(GLS_SIM) --seed $$seed +TEST=$$test +SEED=$$seed > $$log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); verdict=PASS; \
	  grep -q "^TEST PASSED" $$log || verdict=FAIL; \
	  ! grep -q "ERROR\|FATAL\|Assertion failed" $$log || verdict=FAIL; \
	  [ $$rc = 0 ] || verdict=FAIL; \
	  grep -q "^control outputs: [1-9][0-9]* cycles checked .*, 0 with an unknown bit" $$log || \
	    verdict=FAIL; \
	  [ $$verdict = PASS ] || status=1; \
	  printf "%-5s %-12s seed %-3s %5d s  exit %s  %s\n" $$verdict $$test $$seed $$secs $$rc $$log; \
	  grep "^port .: delivered\|^control outputs" $$log | sed 's/^/      /'; \
	done; exit $$status
