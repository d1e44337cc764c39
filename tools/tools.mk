# simulator: {filelist} {seed} {plusargs} are filled in per test, and every run of one testbench
# reuses its compiled image from SIM_CACHE
SIM_CMD = poppy sim --threads 1 --stop-after-errors 20 --cache $(SIM_CACHE) --top tb -f {filelist} --seed {seed} {plusargs}
SIM_BUILD_CMD = poppy sim --lint-only --top tb -f {filelist} {plusargs}

# elaboration check: $(call ELAB_CMD,top,file list)
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# synthesis: $(call SYNTH_CMD,top,output folder,sdc,file list,parameters)
SYNTH_THREADS ?= 2
SYNTH_CMD = SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5)

TOOL_COMMANDS = poppy gatesyn
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
