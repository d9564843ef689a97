# Team tool commands, included by the top-level Makefile.

# ELABORATION
# $(1) top module, $(2) file list. The macro models are trusted sources
# whose modules stay black boxes.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --threads 2 \
	$(foreach file,$(MACRO_FILES),--ours $(file)) \
	$(foreach macro,$(MACRO_NAMES),--blackbox $(macro)) \
	-f $(2)

# SIMULATION
# $(1) top module, $(2) sources, $(3) work folder shared by one build. The
# first $error or failed assertion ends the run, and cocotb then fails the
# test that was running. INIT=random starts the top module's registers and
# memories from values drawn from the seed instead of X.
SIM_INIT_unknown :=
SIM_INIT_random = --two-state=random:$(SEED) --two-state-module $(1)
SIM_CMD = poppy sim --timescale 1ns/1ps \
	-vpi $$(cocotb-config --lib-name-path vpi icarus) \
	--top $(1) --seed $(SEED) --threads 1 --build-threads 2 \
	--stop-after-errors 1 --cache $(3) $(SIM_INIT_$(INIT)) \
	$(2)

# SYNTHESIS
# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder. A
# constraint that the tool could not apply (SDC-002) fails the step, since
# the timing would then be judged without it.
SYNTH_THREADS ?= 4
SYNTH_CMD = mkdir -p $(4) && \
	gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) 2>&1 | tee $(4)/synth.log && \
	! grep -n 'SDC-002' $(4)/synth.log

# NETLISTS FOR EQUIVALENCE AND GATE-LEVEL SIMULATION
# $(1) top module, $(2) file list, $(3) constraints, $(4) output folder,
# $(5) parameter NAME=VALUE of the top module (may be empty), $(6) folder of
# the synthesis stages, which guide the equivalence checker (may be empty),
# $(7) module kept as a black box (may be empty). The run writes no timing
# reports.
NETLIST_CMD = mkdir -p $(4) && \
	gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) \
		$(if $(5),-parameter $(5)) $(if $(7),-blackbox $(7)) $(if $(6),-stages $(6)) \
		-netlist_only > $(4)/synth.log 2>&1 && \
	! grep -n 'SDC-002' $(4)/synth.log

# EQUIVALENCE
# $(1) module, $(2) netlist, $(3) run folder, $(4) further words for
# eqcheck.sh. The reference is $(1) from the layout file list with
# EQ_PARAMETER. Physical-only cells of a routed netlist are passed over.
EQ_THREADS ?= 2
EQ_BUDGET ?= 7200
EQ_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
	DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R
EQCHECK_CMD = tools/eqcheck.sh --top $(1) --netlist $(2) --out $(3) \
	--files $(LAYOUT_F) --macros $(MACROS_F) --parameter $(EQ_PARAMETER) \
	--threads $(EQ_THREADS) --budget $(EQ_BUDGET) $(4)
# $(1) top module, $(2) netlist, $(3) run folder, $(4) file list, $(5) module
# that stays a black box in both designs, $(6) further words. The top takes
# no parameter.
EQCHECK_BOXES_CMD = tools/eqcheck.sh --top $(1) --netlist $(2) --out $(3) \
	--files $(4) --macros $(MACROS_F) --box $(5) \
	--threads $(EQ_THREADS) --budget $(EQ_BUDGET) $(6)
EQCHECK_PHYSICAL_ARGS = $(foreach cell,$(EQ_PHYSICAL_CELLS),--ignore-cell $(cell))

# GATE-LEVEL SIMULATION
# $(1) top module, $(2) sources, $(3) work folder. As SIM_CMD, with the
# specify blocks of the cell models left out, so the netlist runs without
# delays or timing checks, from X.
GATE_SIM_THREADS ?= 2
GATE_SIM_CMD = poppy sim --timescale 1ns/1ps -nospecify \
	-vpi $$(cocotb-config --lib-name-path vpi icarus) \
	--top $(1) --seed $(SEED) --threads $(GATE_SIM_THREADS) --build-threads 2 \
	--stop-after-errors 1 --cache $(3) \
	$(2)

# PLACE AND ROUTE
# Synthesis of one unit of the layout build for the layout flow, on the slow
# corner with the memory macros as library cells. $(1) unit module, $(2) file
# list, $(3) constraints, $(4) netlist, $(5) folder of the stages that the
# equivalence check takes as hints. Registers keep their polarity and constants
# come from tie cells, as the router expects.
PNR_THREADS ?= 3
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS = $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS = $(sort $(wildcard $(PNR_LIB_DIR)/fakeram*.lib))
PNR_LIB_FLAGS = $(foreach lib,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS),--lib $(lib))
PNR_SYNTH_CMD = gatesyn --top $(1) -G Cfg=$(PNR_CFG) -f $(2) $(PNR_LIB_FLAGS) \
	--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	--sdc $(3) --same-polarity --reset rst_n --mem-max-bits 8192 \
	--tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
	--stages $(5) --threads $(PNR_THREADS) --stat $(dir $(4))synth_stat.txt -o $(4) \
	> $(dir $(4))synth.log 2>&1 && \
	! grep -n 'SDC-002' $(dir $(4))synth.log

# The stock flow, with the router in place of OpenROAD. $(1) flow target,
# $(2) results folder, then the flow's variables. The synthesized netlist and
# constraints are already in the results folder, and -o keeps the flow's own
# synthesis from running again. Timing is repaired once more on the routed
# layout (pnr_routed_repair.tcl), and the sign-off hook runs the router's
# wiring check (pnr_wiring.tcl).
PNR_FLOW_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	OPENROAD_EXE=$$(command -v laypnr) WIRING_CHECK_TCL=$(CURDIR)/tools/pnr_wiring.tcl \
	POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl \
	-o $(2)/1_2_yosys.v -o $(2)/1_2_yosys.sdc $(3) $(1)
