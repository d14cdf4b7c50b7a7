# =============================================================================
# flow.mk : tool commands for simulation and elaboration checks
# =============================================================================

# Simulation of one cocotb test module
SIM_RUN      := $(ROOT)/tools/cocotb_poppy.sh

# Elaboration check of one build: no latch, loop, undriven or multiply driven net
ELAB_CMD      = gatesyn lint --top nnq_top --rules chip --no-latches -D NNQ_BUILD=$(1) -f rtl/nnq.f
CDC_ELAB_CMD  = gatesyn lint --top nnq_cdc_top --rules chip --no-latches -D NNQ_CDC_BUILD=$(1) \
                -f rtl/cdc/cdc.f

TOOL_VERSIONS = gatesyn --version; poppy --version 2>&1 | head -n 1

# Every tool the checks need must be present; a missing one fails the run
TOOLS_NEEDED := gatesyn poppy verilator verilator_coverage slang verible-verilog-format sby yosys yosys-abc bitwuzla eqy

tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(TOOL_VERSIONS)
