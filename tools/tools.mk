# simulator, synthesis lint and their options; the rest of the build names no tool of these

SIM := poppy
SIM_VERSION_CMD := poppy --version

# one run: $(call sim_run,FILE_LIST_ARGUMENTS,EXTRA_FILES,TOP,SEED,PLUSARGS)
sim_run = poppy sim $(1) $(2) --top $(3) --seed $(4) $(5)
SIM_FILE_LIST_FLAG := -f

# random start state for the design under test
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# the runner fills {seed}, {params} and {plusargs} itself
SIM_TEST_TEMPLATE = poppy sim -f dv/tb/tb.f -f rtl/checkers.f $(TB_C_SOURCES) --top tb_edg --seed {seed} --two-state=random:{seed} --two-state-module edg_top {params} {plusargs}
SIM_PARAM_FORMAT = -G{name}={value}

# chip rules: no latch, loop, undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top edg_top -f rtl/edg.f
