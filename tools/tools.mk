# Commands of the synthesis and simulation tools, kept apart so the flow can change tools

GATESYN ?= gatesyn
SIMULATOR ?= poppy

# Refuse to run without the tools the checks call
tools-check:
	@for tool in verilator slang $(SIMULATOR) $(GATESYN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "tools-check: $$tool is not installed, so the checks cannot run" >&2; exit 1; }; \
	done

# Elaborate each build and refuse latches, loops, undriven and multiply driven nets
elab:
	@for build in $(BUILDS); do \
	  echo "elab: ACO_BUILD=$$build"; \
	  $(GATESYN) lint --top $(TOP) -G ACO_BUILD=$$build --rules chip --no-latches \
	    --ours syn/macro_ports.v --empty-blackboxes -I rtl -F $(RTL_LIST) || exit 1; \
	done
