# =============================================================================
# tools.mk
# Commands of the simulator, synthesis, router and equivalence tools
# =============================================================================

# Simulation: LOG FILELIST TOP SEED PLUSARGS
SIM_RUN     := tools/run_test.sh

# Design read by the synthesis tool: LOG FILELIST TOP PARAMETERS
# Macro models are read as trusted black boxes and stay out of FILELIST.
MACRO_MODELS := rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_128x64.sv
ELAB_RUN     = gatesyn lint --rules chip --no-latches --top $(3) \
               $(addprefix --ours ,$(MACRO_MODELS)) \
               $(foreach p,$(4),-G $(p)) -f $(2) > $(1) 2>&1

# Synthesis
# The flow scripts and their ASAP7 platform, where the machine keeps them
FLOW_HOME   ?= /opt/orfs/flow
export FLOW_HOME

SYN         ?= gatesyn
SYN_THREADS ?= 8
