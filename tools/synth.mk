# Synthesis and static timing commands

SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium
SYNTH_PATHS ?= 1000

# Run the synthesis script on a top, an output folder and a file list
SYNTH_RUN = gatesyn tools/synth.tcl -top $(1) -out $(2) -f $(3) -sdc $(SYN_SDC) \
	$(addprefix -lib ,$(SYN_LIBS)) $(addprefix -lef ,$(SYN_LEFS)) -rc $(SYN_RC) \
	-threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -paths $(SYNTH_PATHS) \
	> $(2)/synth.log 2>&1 || (tail -n 20 $(2)/synth.log; false)
