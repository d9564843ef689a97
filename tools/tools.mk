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
